Shaper details
--------------

``brn_shaper`` holds four identical lanes. Each lane filters one sample a tick, time-shared
over the four channels of its stream, with the exact integer trapezoid of the Shaper
section. A lane contains its settings table, the sample delay lines, the running sums, the
peak capture with pile-up inspection, one normalizing multiplier and a small result queue.
Lanes do not share any resource, so results of the four lanes are independent.

Ports
~~~~~

The ports below are those of the module as built.

.. table:: brn_shaper ports

   ================== ===== ====== ================================================================
   Port               Dir   Width  Function
   ================== ===== ====== ================================================================
   clk, rst_n         in    1      clock, synchronous reset
   smp_valid          in    1      sample link from ingress
   smp_slot           in    2
   smp_value          in    60     lane ``l`` in bits ``15l+14:15l``, signed
   smp_trigger        in    4
   smp_tag            in    34
   cfg_wr_valid       in    1      configuration write bus
   cfg_wr_ready       out   1      high for table 1 once every lane memory is initialized
   cfg_wr_bank        in    1
   cfg_wr_table       in    4
   cfg_wr_addr        in    13
   cfg_wr_data        in    32
   pk_valid           out   4      result on lane ``l``
   pk_channel         out   16     4 bits a lane, ``4l + slot``
   pk_tag             out   136    34 bits a lane, the trigger's tag
   pk_height          out   64     16 bits a lane
   pk_pileup          out   4
   pk_settle          out   4
   m_log_valid        out   1      event log entry
   m_log_ready        in    1
   m_log_data         out   32
   log_drop_pulse     out   1      an entry was dropped while one was waiting
   init_done          out   1      every settings and delay memory is initialized
   ================== ===== ====== ================================================================

The unit also has the scrub client ports of memory kind 1, with the names, widths and
timing of the Ingress details section (``s_scrub_valid``, ``s_scrub_ready``,
``s_scrub_addr``, ``scrub_rsp_valid``, ``scrub_rsp_corrected``,
``scrub_rsp_uncorrectable``, ``fn_corrected``, ``fn_uncorrectable``, ``param_ue``). The
shaper does not use the scrub pass start.

The shaper needs no system bus signal. The bank of its settings is the bank bit of each
sample's tag, which is ``cur_bank`` of the tick the sample was on the ADC port.

Pipeline
~~~~~~~~

A sample that arrives in tick ``a`` passes the stages below. The age, ``p`` and ``q`` of a
channel are read one tick before the tick that updates them. When the sample in the
update stage belongs to the same channel, its new value is forwarded in place of the
stored one, so samples of one channel may follow each other on consecutive ticks. The
bound checker asserts that every update that does not restart the channel starts from
the value the store holds at that moment.

.. table:: Lane pipeline

   ========= ============================================================================
   Tick      Work
   ========= ============================================================================
   a         settings read from the bank in the tag
   a+2       settings decoded
   a+3       settings in force, restart decision, sample count, both delay reads
   a+4       ``v[n]`` written into the v line
   a+5       delay words decoded
   a+6       ``v[n] - v[n-k]`` and ``v[n] - v[n-k] - u[n-l]``, age and ``p`` read, restart
             decided
   a+7       taps masked, ``e``, ``p`` and the channel age updated
   a+8       ``u[n]`` written into the u line, ``M e``
   a+9       ``r = 256 p + M e``, ``q`` read
   a+10      ``q`` updated
   a+11      peak capture, pile-up and settle
   a+12      three 16 x 16 partial products of ``Q G``, rounding term decoded
   a+13      sum with the rounding term
   a+14      shift and saturation
   a+15      result queue
   a+17      ``pk_*`` when the queue was empty
   ========= ============================================================================

A result therefore appears 17 ticks after the sample that ends it: the trigger sample
for a result that ends at once, and sample ``nt + l`` for a completed capture. The second
result of one sample, or a result behind others in the queue, comes one tick later per
result ahead of it.

Delay lines
~~~~~~~~~~~

The three taps of ``e[n] = v[n] - v[n-k] - v[n-l] + v[n-k-l]`` are served by two delay
lines, because ``e[n] = u[n] - u[n-l]`` with ``u[n] = v[n] - v[n-k]``. The v line delays
``v`` by ``k`` samples and the u line delays ``u`` by ``l`` samples. Each line takes one
read and one write per tick, which a two-port memory with one read and one write port
sustains at one sample a tick. Three separate lines, or three copies of one 160-sample
line, would need a third memory per lane.

.. table:: Delay memories of one lane

   ======== ============== ======== ======== ================================== ===============
   Line     Words          Data     Codeword Address                            Macro
   ======== ============== ======== ======== ================================== ===============
   v line   4 x 64 = 256   15 bits  21 bits  ``{slot, n mod 64}``               256 x 32
   u line   4 x 128 = 512  16 bits  22 bits  ``{slot, n mod 128}``              512 x 32
   ======== ============== ======== ======== ================================== ===============

``n`` is the channel's sample count. Both reads of a sample are issued in tick ``a+3``,
the v write in ``a+4`` and the u write in ``a+8``. Because ``k >= 8`` and ``l >= 12``,
a word is written at least seven ticks before it is read, and a read and a write never
meet on one address in one tick. The lines are not scrubbed, because every word is
rewritten within 128 samples of its channel.

A tap that reaches back before the channel's filter start is taken as 0, as the
specification requires. The age of each channel (samples since the start, saturating at
255) decides this in tick ``a+6``. The memory is not cleared.

Arithmetic
~~~~~~~~~~

All values are exact for every input in range. The widths are listed below.

.. table:: Filter widths

   ========== ====== ===========================================================
   Value      Bits   Bound
   ========== ====== ===========================================================
   v          15     ``|v| <= 16383``
   u          16     ``|u| <= 32766``
   e          17     ``|e| <= 65532``
   p          22     ``|p| <= 2 k 16383 < 2^21``
   M e        42     ``< 2^40``, M is 24 bits unsigned
   r          42     ``< 2^40 + 2^29``
   q          48     ``|q| <= 16383 (256 k l + 2 k M) < 2^46``
   ========== ====== ===========================================================

``M e`` has a stage of its own, and ``e -> p``, ``r`` and ``q`` are each one addition in
their own stage. The restart zeroing of ``p`` and ``q`` is applied to the value read in the
stage before, so the update stages hold the addition alone. The height
``H = min(65535, max(0, (Q G + 2^(S-1)) >> S))`` is computed from ``max(Q, 0)`` (47 bits)
as three 16 x 16 products, a 64-bit sum with the rounding term, and a shift with
saturation, one stage each. The rounding term is decoded from ``S`` beside the products.

The running sums ``p`` and ``q``, the sample count and the age of each channel are
triplicated registers with voting and self-correction. The count and the age are included
because a flipped count misaligns the taps and a flipped age masks or unmasks them, and
either would offset the sums for good.

Settings
~~~~~~~~

Each lane holds its SHAPER words 0 to 2 in three two-port ECC memories of two words, one
per bank, and reads all three for every sample on port A. The memories are one instance
of the two-bank table primitive of the Ingress details section, with 24-bit words, of
which only the used bits are written. Port B takes configuration writes, scrub reads and
write-backs; address ``4l + w`` is word ``w`` of lane ``l``. Word 3
and addresses 16 and above are taken and ignored. A word written in tick ``w`` applies to
samples arriving from tick ``w + 1`` on. The clamped values are ``k`` = RISE in 8 to 64,
``m`` = FLAT in 4 to 32, ``l = k + m`` and ``P = max(PILEUP_PRE, l)``.

The lane keeps the settings in force, those of its last good read. A sample whose RISE,
FLAT or PZ field differs from the settings in force restarts the lane. At a boundary that
switches banks this is exactly the condition of the specification, because the first
sample tagged with the new bank compares the new bank's fields with the old bank's.

Restart and settle
~~~~~~~~~~~~~~~~~~

A lane restart takes effect on the sample that found the change for its own channel, and
on the next sample of each of the other three channels. A restart of a channel clears
``p`` and ``q`` and starts a new filter, in which taps before the start are 0. A capture
open at the restart ends at once with height 0 and the settle flag (and the pile-up flag
if the restart sample also triggers). A trigger on one of the first ``2k + m`` samples of
a filter start is flagged settle.

A filter start also happens at the first sample of every channel after reset. Samples
that arrive before ``init_done`` are not filtered; a trigger on such a sample gives a result
at once with height 0 and the settle flag.

When a live tap (one that reaches a sample after the filter start) reads an uncorrectable
delay word, the channel restarts with that sample as its first, so its tap values are
taken as 0. When a settings word reads as uncorrectable, the lane restarts as for a
change but keeps the settings in force. While the word stays bad every sample restarts
the lane, so every trigger of that lane is flagged settle and ends as reload pause until
the word is rewritten. The word is reported to the classifier as in the Ingress details
section (``param_ue``), so region 0 of the bank is reloaded and the
word is rewritten.

Self-heal
~~~~~~~~~

The running sums, the sample count and the age are triplicated, but the stage registers
between the delay memories and the running sums are not, and the recursion would keep an
error made there for good. Each of these registers therefore has a shadow register that is
loaded from the same input in the same tick, and every register is compared with its
shadow in every tick. A channel is restarted only when a compare fails, so the heal costs
no trigger while nothing is upset. The product register ``s9_product_reg`` is the one
exception. It is checked by its residue modulo 3, which is predicted from the residues of
PZ and ``e`` in tick ``a+8``, so the multiplier output drives nothing but its register. Every
single bit flip changes the residue, because no power of 2 is a multiple of 3.

The filter of a lane (``u_filter``) holds the stage registers, the running state and the
stage data that is compared. Three blocks are placed inside it: the two ECC delay lines
(``u_delay``), the shadow registers with their compares (``u_shadow``) and the residue
prediction and check of the product register (``u_residue``).

The compared registers of each lane are listed below by the tick of the sample they hold.
Data registers carry values of one sample. Select registers decide which channel's state
and delay words a sample reaches.

.. table:: Compared filter registers (``u_filter`` of each lane)

   ====== ================================================================ ================================
   Tick   Data registers                                                   Select registers
   ====== ================================================================ ================================
   a+4    ``s4_value_reg``, ``s4_count_reg``, ``s4_rise_reg``,             ``s4_run_reg``, ``s4_slot_reg``
          ``s4_span_reg``, ``s4_pz_reg``, ``s4_restart_reg``
   a+5    the same six registers of stage 5                                ``s5_run_reg``, ``s5_slot_reg``
   a+6    the same six registers of stage 6, ``s6_v_tap_reg``,             ``s6_run_reg``, ``s6_slot_reg``,
          ``s6_u_tap_reg``, ``s6_v_ue_reg``, ``s6_u_ue_reg``               ``s6_forward_reg``
   a+7    ``s7_value_reg``, ``s7_count_reg``, ``s7_pz_reg``,               ``s7_run_reg``, ``s7_slot_reg``,
          ``s7_restart_reg``, ``s7_diff_k_reg``, ``s7_diff_kl_reg``,       ``s7_write_reg``
          ``s7_tap_k_reg``, ``s7_tap_l_reg``, ``s7_age_reg``,
          ``s7_p_base_reg`` (the ``p`` read value)
   a+8    ``s8_count_reg``, ``s8_pz_reg``, ``s8_restart_reg``,             ``s8_run_reg``, ``s8_slot_reg``
          ``s8_u_reg``, ``s8_e_reg`` (``e``), ``s8_p_reg``
   a+9    ``s9_restart_reg``, ``s9_product_reg`` (``M e``), ``s9_p_reg``   ``s9_run_reg``, ``s9_slot_reg``,
                                                                           ``s9_forward_reg``
   a+10   ``s10_r_reg``, ``s10_q_base_reg`` (the ``q`` read value)         ``s10_write_reg``
   ====== ================================================================ ================================

A stage holds a filtered sample when the sample in it arrived after ``init_done`` was set.
Let ``t`` be a tick in which a register of tick ``a+X`` differs from its shadow (or the
product from its predicted residue). The rules
are as follows:

1. A data register flags the channel of the sample in its stage, the sample that arrived
   in tick ``t - X``, when that sample is a filtered one. In a stage without a filtered
   sample the mismatch has no effect.
2. A select register flags all four channels of the lane, because the update may have
   reached any of them. A slot register is compared only while its stage holds a filtered
   sample.
3. An upset in a shadow register is found in the same way and has the same effect.
4. A flagged channel restarts at its first sample that arrives at the lane in tick ``t``
   or later. The restart is the filter start of the Restart and settle rules. A capture
   open at that sample ends at once with height 0 and the settle flag (and the pile-up
   flag if the sample triggers), and a trigger on the restart sample or one of the next
   ``2k + m - 1`` samples is flagged settle and ends as reload pause.

Every stage register is reloaded in every tick, so an upset register differs from its
shadow for exactly one tick and is found in that tick. The flagged channels are known two
ticks later and are held with the channels waiting for a lane restart in one triplicated
mask, so a single upset cannot lose a restart. With regular frames the restart sample
arrives within four ticks of the upset. Results of a flagged channel that end on its
samples that arrived from tick ``t - X`` to ``t - 1`` were computed from the upset sums, and their
heights and settle flags are not defined. A run or slot register also reaches the capture
stage, which then misses the sample in that stage or takes it for another channel, so the
distance to the last trigger can be wrong for the lane's channels. The pile-up decision of
each channel's first trigger from tick ``t`` on is therefore not defined after such an
upset either. Every other result is exact.

Capture and pile-up
~~~~~~~~~~~~~~~~~~~

A channel holds at most one open capture with its trigger's tag, the distance from the
trigger, the running maximum of ``q`` over ``nt + k <= n <= nt + l``, the settle flag of
the trigger, and the trigger's NORM_GAIN and NORM_SHIFT, which are used for its height
even if a bank switch changes them without a restart. The distance to the channel's last
trigger is counted to 256 for the pre interval.

The open flags of the four captures are triplicated, because a lost flag would leave a
trigger without a result. The other capture fields are rewritten by every trigger and are
kept within range, so a single upset changes one result at most. A distance from the
trigger that has passed ``l`` ends the capture at that sample, and a distance to the last
trigger above 256 counts as 256. Neither value occurs without an upset.

On one sample the capture logic can end the open capture (normally, by a trigger on
samples ``nt + 1`` to ``nt + l``, or by a restart) and also end a new trigger at once (pre
interval pile-up). The ended capture comes first. A capture that ended normally gets its
normalized height; every other result has height 0.

Result queue
~~~~~~~~~~~~

Each lane queues its results in an eight-entry FIFO whose entries hold the one or two
results of one sample, and sends one result a tick. The queue is the shared ``brn_fifo``
with ``TMR`` = 1, so its pointers, its count and its not-full flag are triplicated and an
upset in one copy changes no result. The lane does not look at ``s_ready``, because the
queue cannot overflow, so a single not-full flop would drop the results of a sample
pushed in the tick of its upset. Results of one lane leave in the order
of the samples that produced them. The queue cannot overflow: every result belongs to a
trigger, and at most one trigger arrives per lane and tick, so from the moment the queue
becomes non-empty the results pushed exceed the results sent by at most the captures that
were open at that moment, four, plus one. The bound checker asserts that no entry is pushed
into a full queue, that no result appears without a trigger, and that no trigger is still
without a result 40 ticks after every channel of the lane has had 97 samples since its
last trigger.

Event log
~~~~~~~~~

The first uncorrectable read of a settings word raises a TABLE_UE entry with argument 1.
The word is not reported again until it has been rewritten. One entry can wait for
``m_log_ready``. Uncorrectable delay words are not logged or counted.

Several lanes can find new bad settings words in the same tick, and each word raises its
own entry. One entry is logged if the port is free, and every other entry of the tick is
counted as dropped. Dropped entries are held in a count that saturates at 63 and is
signalled on ``log_drop_pulse``, one pulse a tick while the count is not zero. The lane
counts are summed at full width for this, so up to 12 words in one tick are counted exactly.

Scrub client
~~~~~~~~~~~~

The unit is scrub client 1 and follows the client rules of the Ingress details section,
lane by lane. The flat address ``a = 8 l + 2 w + b`` selects word ``w`` (0 to 2) of bank
``b`` in lane ``l``, so the client has 32 addresses, of which the eight with ``w`` = 3
hold no word and are answered with no flag set. The delay lines are not scrubbed, because
every word is rewritten within 128 samples of its channel. ``fn_corrected`` and
``fn_uncorrectable`` are the sums over the four lanes, saturated at 7, two ticks after
the read response.

Verification
~~~~~~~~~~~~

The testbench drives the sample link directly and compares every result with an integer
model written from the Shaper section and the rules above, which computes ``e`` with the
three taps of the specification. Its cases are listed below; all pass.

.. table:: Shaper test cases

   ===================================== ===========================================================
   Case                                  Content
   ===================================== ===========================================================
   accuracy_all_settings                 noiseless pulses at all 57 x 29 settings, see below
   exact_random                          60,000 ticks, noise, pile-up, random settings and bank switches
   exact_irregular_slots                 frame markers at random slots, channels on consecutive ticks
   pileup_edges                          trigger pairs at ``P - 1``, ``P``, ``P + 1``, ``l`` and ``l + 1``
   setting_change_settle                 RISE, FLAT, PZ or only gain changed at a bank switch
   delay_word_uncorrectable_v_line       double errors planted in a channel's v line words
   delay_word_uncorrectable_u_line       double errors planted in a channel's u line words
   four_lanes_one_tick                   triggers on all four lanes in one tick, result latency
   reset_mid_traffic                     reset under traffic, writes in the first tick after reset
   running_sum_upset                     40 single-copy flips of ``p``, ``q``, count and age
   table_word_uncorrectable              double error in a PZ word, log entry, repair
   table_words_uncorrectable_same_read   two and three lanes with a bad settings word in one read,
                                         log port free and taken, exact entries and drop pulses
   scrub_client                          every address of all lanes, single and double errors
   no_upset_no_restart                   240,000 ticks of traffic with fixed settings, no channel
                                         flagged or restarted, no late settle flag
   upset_each_stage_register             every compared register and three shadows flipped twice,
                                         flagged channels, restart sample and settle flags
   capture_and_queue_upsets              single copies of the open flags and of the queue pointers,
                                         count and not-full flag, capture distances flipped past the
                                         window and above 256
   ===================================== ===========================================================

The accuracy case sends two pulses on each channel at every RISE and FLAT setting, four
settings at a time, with a decay between 12 and 64 samples, a rise time constant of 0.3
to 1.5 samples, amplitudes of 50 to 12,000 codes and a normalization that maps the flat
top to about four times the amplitude. The reference is the same filter in double
precision with ``M = PZ / 256``, the same window, and ``H = Q G / 2^S`` as a real number,
fed with the same samples. The figures measured are given below.

.. table:: Peak height against the double-precision filter

   =========================================== ============ =========== ===========
   Reference input                             Pulses       RMS (LSB)   Max (LSB)
   =========================================== ============ =========== ===========
   same samples (the requirement)              13,248       0.288       0.500
   pulse before ADC rounding (information)     13,248       0.539       2.457
   =========================================== ============ =========== ===========

Because the integer filter is exact, the first figure is the rounding of the final shift
alone. The second includes the rounding of the samples to integer codes, which belongs to
the ADC rather than to the filter.

Limitations
~~~~~~~~~~~

Registers that carry only the fate of one sample are not compared. These are the settle
flags of ticks ``a+7`` to ``a+11``, the side band (trigger, tag and normalization), ``q``
of tick ``a+11``, the capture fields other than the open flags, the normalization stages,
the queue entries and the output stage. An upset in one of them changes the result of at
most the captures open at that moment. A trigger flag flipped in the side band gives a
result without a trigger, or a trigger without a result, which the coincidence unit ends
by its result time-out.

An upset in a settings word in force (the lane copy of RISE, FLAT or PZ) is seen by the
next sample as a change and restarts the lane, which reloads the word.
