Ingress details
---------------

``brn_ingress`` takes the four ADC streams, splits them into sixteen channels and runs
the baseline and fast trigger of the Ingress section on every sample. Each of the four
lanes serves the four channels of its stream in slot order, and the per-channel state is
kept in small flop arrays indexed by the slot. The samples leave on the sample link to the
shaper and the triggers on the trigger link, both exactly four ticks after the sample was
on ``adc_data``.

Ports
~~~~~

The ports below are those of the module as built. Widths use the include file names.

.. table:: brn_ingress ports

   ======================= ===== ====== ================================================================
   Port                    Dir   Width  Function
   ======================= ===== ====== ================================================================
   clk, rst_n              in    1      clock, synchronous reset
   adc_data                in    56     four samples, stream ``s`` in bits ``14s+13:14s``
   adc_frame               in    1      slot 0 marker
   local_tick              in    32     system bus
   cur_parity              in    1      system bus
   cur_bank                in    1      system bus
   processing_en           in    1      system bus
   chan_active             in    16     system bus
   cfg_wr_valid            in    1      configuration write bus
   cfg_wr_ready            out   1      high for table 0 once the table is initialized
   cfg_wr_bank             in    1
   cfg_wr_table            in    4
   cfg_wr_addr             in    13
   cfg_wr_data             in    32
   smp_valid               out   1      sample link to the shaper
   smp_slot                out   2
   smp_value               out   60     lane ``l`` in bits ``15l+14:15l``, signed
   smp_trigger             out   4
   smp_tag                 out   34
   trig_valid              out   4      trigger link, equal to ``smp_trigger``
   trig_slot               out   2      equal to ``smp_slot``
   trig_tag                out   34     equal to ``smp_tag``
   m_log_valid             out   1      event log entry
   m_log_ready             in    1
   m_log_data              out   32
   log_drop_pulse          out   1      an entry was dropped while one was waiting
   init_done               out   1      every table memory is initialized
   s_scrub_valid           in    1      scrub client of memory kind 0 (INGRESS)
   s_scrub_ready           out   1
   s_scrub_addr            in    12     flat word index, see Scrub client
   scrub_rsp_valid         out   1
   scrub_rsp_corrected     out   1
   scrub_rsp_uncorrectable out   1
   fn_corrected            out   3      functional reads that corrected a word, this tick
   fn_uncorrectable        out   3      functional reads that found an uncorrectable word, this tick
   param_ue                out   2      bit b: a word of bank b was found uncorrectable
   ======================= ===== ====== ================================================================

Timing
~~~~~~

The sample on ``adc_data`` in tick ``t`` appears on the sample and trigger links in tick
``t + 4``, with the tag ``{cur_bank, cur_parity, local_tick}`` of tick ``t``. The latency
is fixed and does not depend on the parameters or the frame markers. ``smp_valid`` is high
in every tick from the fourth tick after reset on. The tag time is formed at the output as
``local_tick - 3``, which relies on ``local_tick`` counting up by one every tick as the
specification requires.

The stages are listed below.

.. table:: Ingress pipeline

   ===== ==================================================================================
   Tick  Work
   ===== ==================================================================================
   t     slot counter, parameter read of the slot's four channels, sample registered
   t+1   wait for the parameters
   t+2   parameters decoded and clamped, baseline read
   t+3   difference, trigger rules and baseline step, state other than ``B`` written back
   t+4   outputs, ``B`` written back
   ===== ==================================================================================

The baseline is read a tick ahead and written back a tick late, which keeps the add off
the subtract and shift. Frame markers at unexpected slots can give a channel samples on
consecutive ticks. The read in tick ``t + 2`` therefore takes the value being written
back in that tick, and a sample in tick ``t + 3`` whose channel has an update pending
takes the pending seed, or the read baseline plus the pending step. Every sample sees the
baseline left by the channel's previous sample, whatever the spacing of the samples.

Parameter table
~~~~~~~~~~~~~~~

The INGRESS table is held in eight two-port ECC memories, one for each lane and word
(THRESH and REARM in one, BASE_SHIFT, GAP and HOLD in the other). Each memory has eight
words addressed by ``{bank, slot}``, so one read on port A in tick ``t`` returns the
parameters of all four channels of the slot, from the bank in ``cur_bank`` of tick ``t``.
Only the used bits are stored (28 and 24 bits). Port B takes configuration writes,
scrub reads and scrub write-backs.

The memories are built from the two-bank table primitive ``brn_table_2bank``, which the
shaper uses as well. It holds ``MEMS`` two-port ECC memories of ``DEPTH`` words of
``DATA_W`` bits, reads all of them at one address on port A, writes one of them on port B,
and contains the scrub client, the error counts and the reporting of uncorrectable words
described below. The bank of a word is the most significant bit of its word address. The
INGRESS table uses two instances, one with the four 28-bit limit memories and one with
the four 24-bit timing memories, eight words each.

A write is taken in any tick once ``init_done`` is high, whatever the read port does,
except a tick in which the scrub holds the port (see Scrub client). A word written in tick
``w`` is used for samples on the port from tick ``w + 1`` on. Writes to addresses 32 and
above are taken and ignored. ``cfg_wr_ready`` is high only while ``cfg_wr_table`` is 0.

Scrub client
~~~~~~~~~~~~

The unit is scrub client 0. The flat scrub address ``a`` selects the memory and word
listed below, so the client has 64 words.

.. table:: INGRESS scrub address map

   ================== ============================== ==========================
   ``a``              Memory                         Word
   ================== ============================== ==========================
   ``8 l + w``        lane ``l``, THRESH and REARM   ``w = {bank, slot}``
   ``32 + 8 l + w``   lane ``l``, timing word        ``w = {bank, slot}``
   64 and above       none                           answered with no flag set
   ================== ============================== ==========================

A request is taken in a tick in which the addressed memory grants its scrub port, that is
in a tick without a configuration write to that memory and while no earlier scrub access
of that memory or its write-back is outstanding. An address of 64 or above is taken at
once. Every taken request is answered exactly two ticks later on ``scrub_rsp_valid`` with
the flags of the word. Responses therefore come in request order, one a tick at most. A
corrected word is written back by the memory in the first tick after the response without
a configuration write to it, and a configuration write to the word between the scrub read
and the write-back cancels the write-back, so the configuration data stands.

Configuration writes are the only other users of port B. When a scrub access has waited
``BRN_SCRUB_MAX_WAIT`` (16) ticks behind them, ``cfg_wr_ready`` is held low for one tick
and the scrub takes the port, so no scrub access waits more than 16 ticks. The
configuration engine writes parameter words far less often than once a tick except while
it writes the safe set, so the stall is seldom taken.

``fn_corrected`` and ``fn_uncorrectable`` count, two ticks after the read response,
the memory words of that response that were flagged corrected or uncorrectable, saturated
at 7. A corrected word is flagged once per upset, by the first read that finds it, and
the memory writes it back (error counting in the section on the shared primitives), so
an upset that a read finds before the scrub reaches the word counts once in
``MEM_ERR0``, and the scrub then finds the word clean. After an uncorrectable read the
word is not counted again until it is rewritten.

Uncorrectable words
~~~~~~~~~~~~~~~~~~~

When a parameter word of the sample's channel reads as uncorrectable, that sample raises
no trigger and leaves ``B``, ``armed``, ``h`` and the seed state unchanged. Only the
difference history moves on. The channel stays frozen in this way until the word is
rewritten. Its singles and triggers are therefore not counted for that time.

The first uncorrectable read of a word, and every uncorrectable scrub response, raise
bit b of ``param_ue`` for one tick, where b is the bank of the word, one tick after the
read or scrub response. The classifier then pauses that bank and asks the configuration engine to
reload region 0 of it, which rewrites the word (see the Classifier details section). A
word of the shadow bank found by the scrub is reported the same way, and the
configuration engine decides by the bank's use. A report that meets a reload of its bank
is handled as the Classifier details section specifies.

Rules not stated in the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The slot counter starts at 3 after reset, so the first tick after reset carries slot 0
unless ``adc_frame`` says otherwise.

The enable of a channel is bit ``c`` of ``chan_active`` as it was in the tick before the
sample was on the port. ``processing_en`` is taken from the tick the sample was on the
port.

A channel that is disabled, or any channel while ``processing_en`` is low, raises no
trigger, has ``armed`` forced to 1 and counts its hold counter down to 0. Its baseline
follows the normal rule, so it keeps tracking while ``armed`` is set and ``h`` is 0.

Until the table memories are initialized, no sample raises a trigger, ``armed`` and ``h``
behave as on a disabled channel, and BASE_SHIFT 4 and GAP 1 are used.

A seed is the baseline update of its sample, so ``v`` of a seeding sample uses ``B`` from
before the seed. ``B`` and the difference history are 0 after reset, so the first sample
after reset gives ``v = x`` and ``d = x``.

Single upsets
~~~~~~~~~~~~~

The ingress state is not triplicated. Every register is either rewritten for each sample
or brought back by the normal rules, so a single upset never stops a channel. The effect of
an upset in each part of the state is given in the table below.

.. table:: Effect of a single upset in the ingress state

   ============================== ===================================================================
   State                          Effect and recovery
   ============================== ===================================================================
   slot counter                   samples go to the wrong channels until the next ``adc_frame``,
                                  which sets the counter again
   difference history             the difference of the next 8 samples of the channel may be wrong
   ``armed``                      one trigger too many or too few; the rules set it again at the
                                  next sample below REARM or while the channel is not allowed
   hold counter ``h``             tracking stops or resumes early, for at most 65,535 samples
   seed flags                     one seed too many or too few, after which ``B`` behaves as
                                  after a baseline upset
   baseline ``B``                 ``v`` is offset while the tracking rule reduces the error; the
                                  update never widens the difference to the undisturbed value, so
                                  with input noise the two values meet again
   pipeline and parameter stages  one sample of one tick
   ============================== ===================================================================

Triggers come from the difference ``d``, not from ``B``, so a baseline error does not change
which samples trigger. It offsets the heights of the channel while it decays, as an input
offset of the same size would.

Event log
~~~~~~~~~

The first uncorrectable read of a table word raises a TABLE_UE entry with argument 0. The
word is not reported again until it has been rewritten. One entry can wait for
``m_log_ready``, and ``m_log_data`` stays stable while it waits.

A read can find several new bad words in one tick (in both tables, or in several lanes).
Each of them raises its own entry. One entry is logged if the port is free, and every other
entry of the tick is counted as dropped. Dropped entries are held in a count that saturates
at 63 and is signalled on ``log_drop_pulse``, one pulse a tick while the count is not zero.
The words of the two tables are summed at full width for this, so all eight words of a slot
are counted exactly even though ``fn_uncorrectable`` saturates at 7.

Verification
~~~~~~~~~~~~

The testbench compares every output tick with a model written from the Ingress section
and the rules above. Its cases are listed below; all pass.

.. table:: Ingress test cases

   ===================================== =================================================================
   Case                                  Content
   ===================================== =================================================================
   deinterleave_frames                   regular frames, markers at random slots and on ten ticks in a row
   baseline_seed_hold                    seed on enable, baseline held from the trigger to the end of HOLD
   trigger_rearm_hold_random             60,000 ticks, random parameters, bank and enable changes
   enable_from_next_tick                 enable rising with a step, and one tick before it; processing off
   tags_of_port_tick                     parity and bank changes against the tag of every sample
   cfg_write_shadow_bank                 writes into the bank not in force, other tables, bad addresses
   table_word_uncorrectable              two planted words, log entry, drop while waiting, repair
   table_words_uncorrectable_same_read   both words of a channel bad in one read, with the log
                                         port free and with it taken, exact entries and drop pulses
   scrub_client                          every address read, single and double errors, write-back,
                                         a configuration write between read and write-back, counts
   scrub_starvation                      configuration writes on every tick, scrub waits at most 16 ticks
   reset_mid_traffic                     reset under traffic, a write in the first tick after reset
   state_upsets                          slot counter, hold counter, ``armed`` and ``B`` flipped under
                                         traffic, the model's state flipped at the matching sample
   ===================================== =================================================================
