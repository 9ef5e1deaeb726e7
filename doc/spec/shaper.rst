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
``scrub_rsp_uncorrectable``, ``fn_corrected``, ``fn_uncorrectable``, ``param_ue``), and the input ``scrub_pass_pulse``, which is high for one tick when a
scrub pass starts.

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

The running sums are triplicated, but the pipeline registers that feed them (ticks
``a+5`` to ``a+10``) are not, and the recursion keeps any error made there. Every channel
is therefore restarted once per scrub pass while it is quiet. ``scrub_pass_pulse`` sets a
heal request on all sixteen channels, which applies to every sample that arrives at the
lane from two ticks before the pulse on. A channel with a heal request restarts at its
first such sample that raises no trigger and comes more than ``l + 1`` samples after the
channel's last trigger, so that no capture is open, and the request then clears. The
count of samples since the last trigger saturates at 255 and is 255 after reset. If no
sample of the channel qualifies, the 256th sample after the pulse restarts it, and a
capture open at that moment ends at once with the settle flag. The restart is the filter
start of the Restart and settle rules, so a trigger on one of the first ``2k + m``
samples after it is flagged settle and ends as reload pause.

An upset in a pipeline register therefore lasts until the first heal of the channel after
it, which is at most one scrub pass interval (50 ms at most) plus 256 samples (16 us)
later. The reference model must restart each channel at the same samples.

Capture and pile-up
~~~~~~~~~~~~~~~~~~~

A channel holds at most one open capture with its trigger's tag, the distance from the
trigger, the running maximum of ``q`` over ``nt + k <= n <= nt + l``, the settle flag of
the trigger, and the trigger's NORM_GAIN and NORM_SHIFT, which are used for its height
even if a bank switch changes them without a restart. The distance to the channel's last
trigger is counted to 256 for the pre interval.

On one sample the capture logic can end the open capture (normally, by a trigger on
samples ``nt + 1`` to ``nt + l``, or by a restart) and also end a new trigger at once (pre
interval pile-up). The ended capture comes first. A capture that ended normally gets its
normalized height; every other result has height 0.

Result queue
~~~~~~~~~~~~

Each lane queues its results in an eight-entry FIFO whose entries hold the one or two
results of one sample, and sends one result a tick. Results of one lane leave in the order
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
``fn_uncorrectable`` are the sums over the four lanes, saturated at 7.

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
   self_heal                             upset in ``e`` and in the ``q`` read value of one channel,
                                         repaired at the first heal, heal of a busy channel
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

A single upset in a pipeline register between the delay memories and the running sums
(ticks ``a+5`` to ``a+10``, including the values of ``p`` and ``q`` read for the update)
offsets that channel's heights until the next heal, at most one scrub pass interval
later. The heal itself flags the triggers of its settle time, about 10 us per channel and
pass at the longest setting.
