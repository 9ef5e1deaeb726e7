Classifier details
------------------

``brn_bnn`` takes feature records from the feature unit into a 16-event queue,
runs each event through the three network layers one network row a tick, picks
the winning class and sends the fate to the histogram unit and the class record to
the telemetry unit. It starts the anomaly pass of each event in ``brn_anom`` and
adds its score and flag to the fate and the class record. It owns the network
memory and the CLASSIFIER table, requests region reloads after uncorrectable
weight and anomaly words, and pauses the banks being reloaded. The unit is built from
the ten modules listed below.

.. table:: Classifier modules

   ==================== =========================================================================
   Module               Function
   ==================== =========================================================================
   ``brn_bnn``          arrivals, network scrub port and error counts, activity, queue high-water mark
   ``brn_bnn_reload``   reload requests, held parameter reports, bank pause and bad marks
   ``brn_bnn_result``   fate FIFO and class record output
   ``brn_bnn_log``      event log entries, drop count, WEIGHT_UE pulse
   ``brn_bnn_queue``    16-event input queue on three ECC flop arrays
   ``brn_bnn_seq``      staging of the next event, row sequencer, anomaly link, event completion
   ``brn_row_mem``      network memory with row SECDED, initialization, port sharing, scrub
                        (a library primitive, shared with the anomaly memory)
   ``brn_bnn_datapath`` XNOR and popcount lanes, hidden layers, class scores
   ``brn_bnn_argmax``   streaming winner and runner-up
   ``brn_bnn_tables``   CLASSIFIER table and network row assembly from the write bus
   ==================== =========================================================================

Ports
~~~~~

The ports of ``brn_bnn`` are listed below. Ports that the unit interfaces do not
list are marked as added.

.. table:: brn_bnn ports

   ============================ === ====== ===============================================================
   Port                         Dir Width  Function
   ============================ === ====== ===============================================================
   clk_free, rst_n              in  1, 1   free-running clock, synchronous reset
   gate_request                 in  1      enable of the classifier clock gate
   init_done                    out 1      network memory, queue and CLASSIFIER table initialized
   busy                         out 1      the unit holds work (gate request)
   s_feat_valid, _ready         --  1, 1   feature records from ``brn_feat``
   s_feat_data                  in  542    {active[15:0], raw[363:0], features[127:0], tag[33:0]}
   s_feat_table_ue              in  2      with ``s_feat_data``: GAIN (bit 0) or THERMO (bit 1) word failed (added)
   m_fate_valid, _ready         --  1, 1   fates to ``brn_hist``
   m_fate_data                  out 8      {anomalous, parity, counter index}
   m_cls_valid, _ready          --  1, 1   class records to ``brn_tlm``
   m_cls_data                   out 449    {anomalous, anomaly score[7:0], raw, runner-up score, winning score,
                                           class, ambiguous, tag}
   m_anom_start_valid, _ready   --  1, 1   anomaly pass start to ``brn_anom``, offered in the pass start tick only
   m_anom_start_data            out 268    {threshold[7:0], pass[2:0], bank, care[127:0], features[127:0]}
   s_anom_result_valid, _ready  --  1, 1   anomaly results from ``brn_anom``
   s_anom_result_data           in  13     {uncorrectable, flag, score[7:0], pass[2:0]}
   anom_cancel_valid, _pass     out 1, 3   cancel the anomaly pass of that number (no ready)
   anom_ue_valid                in  1      an uncorrectable anomaly row was found
   anom_ue_from_pass, _bank     in  1, 1   found by a pass (1) or by the scrub (0), and its bank
   anom_ue_row                  in  6      anomaly row, region ``18 + row / 8``
   anom_recover_pulse           in  1      the anomaly sequencer left an illegal state
   cfg_wr_*                     --  --     configuration write bus, tables 6 and 8
   bank_usable                  in  2      bank b holds a usable image
   reload_req_valid, _ready     --  1, 1   region reload request to ``brn_cfg``
   reload_req_bank, _region     out 1, 5   bank and region (row / 8 + 1)
   reload_done_valid, _ok       in  1, 1   reload finished, good or bank marked bad
   classifier_paused            out 1      a bank waits for a reload
   m_log_valid, _ready          --  1, 1   event-log entries
   m_log_data                   out 32     {code, argument}
   log_drop_pulse               out 1      an entry was dropped (added)
   weight_ue_pulse              out 1      an uncorrectable network, anomaly or table word was read (added)
   network_select               out 1      network memory chip select of the tick before (``sram_select`` bit 0)
   queue_select                 out 1      queue memory chip select of the tick before (``sram_select`` bit 1)
   param_ue                     in  2      a parameter word of bank b was found uncorrectable elsewhere (added)
   s_scrub_valid, _ready        --  3, 3   scrub clients 4, 5 and 6 in bits 0, 1 and 2 (added)
   s_scrub_addr                 in  12     flat word index, shared by the three clients (added)
   scrub_rsp_valid              out 3      response of client 4, 5 or 6 (added)
   scrub_rsp_corrected          out 3      (added)
   scrub_rsp_uncorrectable      out 3      (added)
   fn_corrected                 out 9      3 bits a client, client 4 in bits 2:0 (added)
   fn_uncorrectable             out 9      (added)
   ============================ === ====== ===============================================================

The unit is clocked by the output of its own clock gate, which gates ``clk_free`` with
``gate_request`` and is forced on while ``rst_n`` is low.

``param_ue`` is the OR of the ``param_ue`` reports of the ingress,
shaper, coincidence, feature and telemetry units. The gate request of the unit includes it and
must include ``s_scrub_valid``, ``anom_ue_valid`` and ``anom_recover_pulse``, because these
pulses leave the anomaly unit while the classifier may be idle.

``queue_high_water`` (added port, 5 bits) holds the largest queue count (0 to 16) seen
since reset or since the tick of the last ``hk_snapshot_pulse`` (added input). In the
tick after that pulse it restarts from the count of that tick.

Event flow
~~~~~~~~~~

An arriving record is written into the queue in the tick of its transfer. The
queue holds 16 events, and three more can be in the unit beyond it: one staged,
one in its pass and one finishing its argmax. The head of the queue is read into
the staging registers as soon as they are free. Once the queue word has arrived
the CLASSIFIER word of the event's bank is read, so MARGIN, ENABLE, ANOM_ENABLE and
ANOM_THRESH travel with the staged event. CLASSIFIER words are therefore taken when the event leaves the
queue. Writes go only to a bank that is not in use, so the value cannot change
before the pass.

The staged event is then handled by the first matching rule below.

.. table:: Start of an event

   ======================================== ================================================
   Condition                                Action
   ======================================== ================================================
   bank not usable or marked bad            end as RELOAD without a pass
   ENABLE = 0                               end as RELOAD without a pass
   CLASSIFIER word uncorrectable            end as RELOAD without a pass, ``TABLE_UE`` 6
   GAIN or THERMO flag of the record set    end as RELOAD without a pass, ``TABLE_UE`` 4 or 5
   queue word uncorrectable                 end as RELOAD without a pass, ``QUEUE_UE``
   bank paused for a reload                 wait in the staging registers
   otherwise                                start the pass when no other pass is reading
   ======================================== ================================================

Events leave the staging registers in queue order. An event of a paused bank
therefore also holds the events behind it, whatever their bank, until its bank is
resumed or marked bad.

The first rule reads ``bank_usable`` through a register, so it sees the record of the
tick before. The anomaly start leaves the unit in the start tick, and no input may reach
it in that tick. A bank's record changes only while no event of the bank is in the unit
or while the bank is paused for its reload, so the delay changes no fate.

The timing of an event on its way to the pass is listed below, with A the tick of its
transfer on ``s_feat`` and P the tick in which it is read from the head of the queue. The
staging registers are empty from the tick after their event starts its pass or offers its
fate without one, and the head is read in the first tick from A + 1 on in which they are
empty. While a pass runs, the staged event starts in the handoff tick of the Pass
section, so the next head is read in the tick of that event's row 0.

.. table:: Queue and staging timing

   ====================================================== ===============================
   Item                                                   Tick
   ====================================================== ===============================
   record written into the queue                          A
   head read, staging registers empty                     P = A + 1 at the earliest
   queue entry free for an arrival                        P + 1
   CLASSIFIER word in the staging registers               P + 5
   pass started, no other pass reading                    P + 5
   row 0 read                                             P + 6 (A + 7 for a lone event)
   fate offered by an event that ends without a pass      P + 5
   ====================================================== ===============================

An arrival in a tick in which the head is read still finds that entry taken. When the
queue held 16 entries, the arrival therefore ends at once.

``s_feat_ready`` is low only while reset or initialization runs and while the fate
FIFO (four entries) is full. A full FIFO means the histogram unit has not taken a
fate for at least four transfers, so the link is held only as long as the
histogram unit holds the fates. An arrival that finds the queue full is accepted
and ends at once. Its fate is RELOAD when the classifier is paused or the event's
bank is not usable or marked bad, and DEADTIME otherwise.

Pass
~~~~

A pass reads rows 0 to 135 of the event's bank in order, one row a tick. The
first row of layer 2 (row 64) and of layer 3 (row 128) waits until the last row
of the layer before it has been decoded, which leaves two idle ticks at each
layer boundary. Row 128 also waits until the previous event has handed its
result on, so the argmax never holds two events. The next event starts in the
tick in which the last row of the current one is decoded without error, and its
row 0 is read in the tick after. A pass thus occupies 136 read ticks, 4 bubble
ticks and 3 ticks between events.

.. table:: Pass timing in steady state

   =================================== ============================
   Item                                Value
   =================================== ============================
   ticks from row 0 to row 0           143
   events per second at 64 MHz         447,552
   lone event, transfer to ``m_cls``   156 ticks
   =================================== ============================

The fate enters the fate FIFO in the tick the class record is first offered,
unless an arrival fate takes the FIFO in that tick, and appears on ``m_fate`` one
tick later when the FIFO was empty.

The row pipeline is listed below, with t the tick of the row read. The memory
output is registered before the decoders, and the decoded row is registered
before the XNOR stage.

.. table:: Row pipeline

   ====== ==================================================================================
   Tick   Work
   ====== ==================================================================================
   t      address and chip select to the 640-bit memory
   t+1    macro output registered
   t+2    five SECDED decoders, decoded row and error flag registered
   t+3    XNOR with the layer input, 32 counts of 16 bits registered
   t+4    four group counts of 128 bits registered
   t+5    layer 1: four neurons, layer 2: two neurons (sum of two groups), layer 3: four
          scores, written into the hidden registers or the score register
   t+6    score pairs compared (layer 3)
   t+7    winner and runner-up of the row
   t+8    merged into the running winner and runner-up, final after row 135
   ====== ==================================================================================

The layer input is the feature vector for rows 0 to 63, the 256 layer-1 outputs
(twice) for rows 64 to 127, and the 128 layer-2 outputs for rows 128 to 135.
A hidden neuron gives ``(pc >= TH[14:0]) XOR TH[15]``, and a class score is
``pc + TH`` with ``TH`` sign-extended to 18 bits. Scores lie between -32,768 and
32,895.

The argmax takes the four scores of each class row. Within a row and against the
running result, the lower class wins on equal scores, which gives the lowest class
among equal maxima. The runner-up is the largest score of the other classes, so
it equals the winning score when two classes tie. The event is ambiguous when the
winning score minus the runner-up is below MARGIN. The class record carries both
scores as 18-bit two's complement numbers.

Anomaly link
~~~~~~~~~~~~

The classifier starts the anomaly pass of an event in the tick it starts the
event's classifier pass (tick S, the tick before row 0 is read), when ``ANOM_ENABLE``
of the staged CLASSIFIER word is set. The start carries the feature vector, the care
mask built from the record's ``active`` mask, the bank, ``ANOM_THRESH`` and a 3-bit
pass number, which counts the starts taken since reset. The classifier never waits
for ``brn_anom``. The start is offered in that one tick only, and the rules below keep
the two units in step.

.. table:: Anomaly link rules

   ================================================================ ===============================================================
   Case                                                             Action
   ================================================================ ===============================================================
   ``ANOM_ENABLE`` of the event's bank is clear                     no start is sent, no result is expected, score and flag are 0
   ``m_anom_start_ready`` is low in the pass start tick             the pass runs alone, the event is counted without the flag,
                                                                    and ``ANOM_MISSED`` is logged with bit 8 set and the number
                                                                    offered, which the next start takes again
   the event ends early, before its result is taken                 the pass is cancelled by its number (uncorrectable network row,
                                                                    finish time-out, sequencer recovery)
   the event ends early, after its result is taken                  no cancel is sent, and the held result is dropped
   the held result has the number of the event in its pass          the result stays in the result register
   the held result has the number of the finishing event            the result is used: score and flag go to the class record,
                                                                    and an uncorrectable result ends the event as RELOAD
   the held result has any other number                             the result is dropped, so a result older than the finishing
                                                                    event never holds the link
   no result of its number is used when the fate is handed on       the event is counted without the flag, and ``ANOM_MISSED`` is
                                                                    logged with the pass number
   ================================================================ ===============================================================

The classifier takes the offered result into a one-entry result register whenever the
register is free or its result leaves in that tick, so ``s_anom_result_ready`` is
decoded from registers only. It takes no result in the tick of a finish time-out cancel
and in the tick in which a held time-out cancel is sent, so no pass ends both by its
taken result and by a later cancel. The rules above apply to the held result in the tick after
it is taken. Only the result of the event in its pass stays longer, and it stays at most
until that event's fate is handed on, so no result holds the link for good. The
finishing event looks at the result register from the tick after its handoff until the
tick in which the fate and class record are handed to the output register, so its
result is used when it is offered up to the tick before that last tick. An uncorrectable
result is neither logged nor reported as a reload by the classifier, since ``brn_anom``
reports the failed row on ``anom_ue_valid``.

The link timing of a lone event is listed below, with A the tick of its transfer on
``s_feat`` and S = A + 6 the tick of the start. The result of a lone event is taken
into the result register 71 ticks after the start and waits there for its window, so the
transfer to ``m_cls`` stays 156 ticks.

.. table:: Anomaly link timing of a lone event

   ====================================================== ===============================
   Item                                                   Tick
   ====================================================== ===============================
   start offered, classifier pass started                 S = A + 6
   row 0 read                                             S + 1
   result offered and taken into the result register      S + 71
   handoff, next event may start                          S + 143
   result register looked at                              S + 144 to S + 149
   last tick in which an offered result is still used     S + 148
   fate and class record handed on, last tick of use      S + 149
   class record on ``m_cls``                              S + 150 = A + 156
   ====================================================== ===============================

A cancel is sent in the tick the event's end is known. For an uncorrectable row this is
the tick in which the failed row reaches the sequencer, the tick before
``weight_ue_pulse``. For a finish time-out it is the time-out tick, and for a sequencer
recovery the tick in which the illegal state is seen. A finish time-out in the tick of
a cancel of the event in its pass is sent one tick later. Only a number that was started
and whose result was not taken is cancelled. When the result is taken in the tick of its
cancel, the anomaly unit ignores the cancel and the classifier drops the result in the
tick after. The start, the cancel and the result ready are decoded from registers only.

The anomalous bit of the fate is set on a class or ``AMBIGUOUS`` fate of a flagged event.
The class record carries the flag as ``anomalous`` and the score, both 0 when the event
got no result.

An anomaly report (``anom_ue_valid``) is handled like an uncorrectable network row
found by the scrub. It pauses its bank with a request for region ``18 + row / 8`` when
the bank is usable, not marked bad and not already waiting for a reload, and it is
dropped otherwise. A report from a pass also logs ``WEIGHT_UE`` with bit 9 set and the
anomaly memory row ``{bank, row}`` in bits 6:0, and raises ``weight_ue_pulse``, whether
or not the report is dropped. ``anom_recover_pulse`` logs ``FSM_RECOVER`` with the unit
code 10.

Network memory
~~~~~~~~~~~~~~

The network memory is one 640-bit one-port RAM of 512 words, which synthesis
builds from ten 512x64 macros. Word ``256 b + r`` holds row ``r`` of bank ``b``.
Each word holds five SECDED codewords as listed below, and the decoders correct
each codeword on its own. A row is uncorrectable when any of its five codewords
is.

.. table:: Network memory word

   ============= =======================================================
   Bits          Content
   ============= =======================================================
   136:0         weights 0 to 127, (137,128) codeword
   273:137       weights 128 to 255
   410:274       weights 256 to 383
   547:411       weights 384 to 511
   619:548       ``TH3 TH2 TH1 TH0`` (TH0 in the low bits), (72,64) codeword
   639:620       zero, never read
   ============= =======================================================

After reset every word is written with zeros, one a tick from the second tick
after reset, so the network memory sets its part of ``init_done`` 513 ticks after
reset ends. The zero word is a valid codeword in every field. The write pass
starts from a register rather than from ``rst_n``, so the reset input never
reaches the macro address and data pins.

Rows arrive on the write bus as 18 words at address ``{row, word}``. Words 0 to
15 carry weights 32w to 32w + 31, and words 16 and 17 carry ``TH0 | TH1 << 16``
and ``TH2 | TH3 << 16``. The words collect in a row buffer, and word 17 starts the
write of row ``{cfg_wr_bank, row}``. Until that write has its port tick,
``cfg_wr_ready`` stays low for table 8. Words 18 to 31 of a row are accepted and
dropped. Rows 136 to 255 can be written and are never read by a pass.

Reads of the pass own the memory port. A row write, a scrub read or a scrub
write-back takes the first tick without a read. When it has waited 15 ticks
behind reads, the next tick is given to it and the pass stalls for one tick, so a
write or scrub access waits at most 16 ticks for its port tick, which is the
``BRN_SCRUB_MAX_WAIT`` bound of the shared wrappers kept by the unit itself. A scrub
read is not granted while a write-back is pending, so a scrub read that meets the
write-back of a corrected row found by a pass is granted at most 32 ticks after it is
presented, inside the 64-tick client bound of the scrub section. The scrub port follows the
scrub rules of the shared ECC wrappers: one access in flight, response two ticks
after the grant with the row's corrected and uncorrectable flags, write-back of a
corrected row only when no codeword of the row is uncorrectable and no write to
that row came after the read. A pass read that finds a corrected row loads the same
write-back slot by the rules of the shared wrappers. The bound checker of the
network memory asserts the write-back rules of the shared wrappers.

Queue and tables
~~~~~~~~~~~~~~~~

The queue is split into three ECC flop arrays of 16 words, so that each stays below
4,096 bits. The feature word has 128 data bits (137-bit codeword, 2,192 bits in
all). The meta word holds the ``active`` mask, the two table flags of the feature
unit, the raw record with every channel's height and the tag, 416 data bits, kept as
two halves of 208 bits (217-bit codewords, 3,472 bits each). An error in either half
counts as an error of the meta word. Beside the arrays, a
flop array holds the bank and period parity of each entry, written with the arrival.

An event whose feature or meta word reads as uncorrectable ends as RELOAD without a
pass and is counted, never dropped. When the meta word failed, the event takes its
bank and parity from the flop array, because the tag itself may be in the bad word,
and its table flags are taken as clear. ``QUEUE_UE`` is logged with the entry in bits 3:0, and the
read counts in ``fn_uncorrectable`` of client 6. The bank is not paused, since
a queue word belongs to no image.

The CLASSIFIER table is a two-word ECC flop array (32 data bits, 39-bit codewords).
Word 0 of a bank is stored whole, including its reserved bits 23:18, because 26 data
bits would fill the range of the SECDED syndrome exactly. Words 1 to 3 are accepted
and dropped.

Scrub clients
~~~~~~~~~~~~~

The unit holds three scrub clients, which follow the client rules of the Ingress
details section with the maps below. Each answers a taken request exactly two ticks
later. Addresses beyond the last word are taken at once and answered with no flag
set.

.. table:: Classifier scrub address maps

   ====== ================= ======= ================================================
   Client Memory            Words   Word at flat address ``a``
   ====== ================= ======= ================================================
   4      CLASSIFIER table  2       word of bank ``a[0]``
   5      network memory    512     memory word ``a[8:0]``, that is row ``{bank, row}``
   6      event queue       48      feature word (``a[5:4]`` = 0) or low (1) or high (2) meta half of entry ``a[3:0]``
   ====== ================= ======= ================================================

The CLASSIFIER table is a two-bank table primitive. The queue arrays take scrub
accesses on their write port, which is otherwise used only by arrivals, at most one
per transfer, so a queue scrub access waits one tick at most when the feature unit
sends one record every 14 ticks or fewer.

A corrected word of every classifier memory counts once per upset, by the first read
that finds it, and is written back (error counting in the section on the shared
primitives). A network row is one word of five codewords, so a row with one or more
corrected codewords counts once, and the events that read it before the write-back
lands count nothing. A CLASSIFIER word with an uncorrectable error counts once until
it is written again. An uncorrectable row counts at every read, since the event that
reads it pauses its bank until the row is rewritten. Queue words are written by every
arrival, so each uncorrectable read of a queue word counts. The counts of client 4 come
two ticks after the read response, those of clients 5 and 6 one tick after it.

A write-back of a network row takes a tick without a pass read like a scrub access,
and after 15 waiting ticks the pass stalls for one tick. One upset therefore costs the
pass at most one tick, and no event.

An uncorrectable scrub response acts as a read of the same word by an event: a
CLASSIFIER word pauses its bank with a request for region 0, and a network row
``r`` below 136 of bank ``b`` pauses bank ``b`` with a request for region
``r / 8 + 1``, by the rules below. Rows 136 to 255 belong to no region and are only
counted. An uncorrectable queue word found by the scrub needs no action: an event in
that entry meets it when it leaves the queue, and a free entry is rewritten by its
next arrival.

Uncorrectable words and reloads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a row of the current event decodes as uncorrectable, the rows read after it
are dropped, no further row of the event is read, and the event ends as RELOAD
without a class record. ``WEIGHT_UE`` is logged with the 9-bit memory row
``{bank, row}``, and the bank is paused. A reload request for region
``row / 8 + 1`` of that bank is raised when no other request is waiting or
outstanding. Requests of both banks are served one after the other, bank 0 first.

.. table:: Reload outcome

   ========================= ========================================================================
   ``reload_done``           Result
   ========================= ========================================================================
   ``ok`` = 1                the bank is resumed and its waiting events run
   ``ok`` = 0                the bank is marked bad and resumed: its staged, queued and arriving events end as RELOAD without a pass, and the events of the other bank run
   ========================= ========================================================================

The local bad mark of a bank clears while ``bank_usable`` of that bank is low.
The system record then carries the state, and a later usable image brings the
bank back. ``classifier_paused`` is high while a reload of either bank is needed,
requested or outstanding. ``reload_done`` without an outstanding request is
ignored.

Uncorrectable CLASSIFIER words, and records flagged by the feature unit, end as
RELOAD without a pass. They are logged as ``TABLE_UE`` with the table id (6, or 4
for GAIN and 5 for THERMO, GAIN first when both are set). The event's bank is then
paused with a reload request for region 0, the parameter section, unless the bank
is not usable or already waits for a reload. Further flagged events of a waiting
bank end as RELOAD without a new request, and an event after the reload that still
finds a failed word asks again. ``weight_ue_pulse`` is high for one tick, one tick after an
uncorrectable network, CLASSIFIER, GAIN or THERMO word ends an event or an anomaly report
from a pass arrives, whether or not its log entry is kept. Queue words raise no pulse.

A ``param_ue`` report, or an uncorrectable CLASSIFIER or network word found by the
scrub, pauses its bank with a reload request under the same conditions: the bank is
usable, not marked bad and not already waiting for a reload. A network row report that
fails these conditions is dropped. The next event that reads the row ends as RELOAD and
asks for its region, or the scrub finds the row again in its next pass. No log entry is
written for these reports, because the reporting unit or the scrub logs them.

Row reports of one bank that arrive in the same tick set one region. A failed row of
the event in its pass wins over an anomaly report, which wins over a network row found
by the scrub. The row that loses is found again by its next read.

A ``param_ue`` or CLASSIFIER report for a usable bank that waits for a reload of
another region, or that meets a network or anomaly row request for the bank in the same
tick, is held. Region 0 of that bank is requested once that reload has closed good, and a failed
reload drops the held report. The bank stays paused while a report is held, so no event
starts a pass in the tick between the close and the new request.

A report that meets a region 0 reload of the same bank that still waits, or whose
request is not yet accepted, needs no new request, because that reload rewrites the
word. This includes the tick in which the request is accepted. A report from the next
tick up to and including the tick of ``reload_done`` is held, because that reload may
have rewritten the word before it was upset again. A report of a word that the running reload had not
yet reached therefore costs one further region 0 reload. The held reports of a bank are
one flag, so one reload is followed by at most one further region 0 reload, and that
one asks for no other unless a word is found failed again while it runs.

Events of a paused bank wait in the staging registers, and an event that was
already in its pass completes with the words it read, which were good. A failed row
of such an event takes the place of a waiting region 0 request of its bank, and the
parameter report is then held in the same way.

The bound checker asserts on the network memory output and the datapath that no
event is classified with a weight word that failed ECC. The uncorrectable flag of a
decoded row reaches the datapath with the row, a flagged row never enters the
popcount, no later row of its event is counted, and no class record is made for the
event. It also asserts that no pass starts while its bank is paused, and that a paused
bank is read only by a pass that started before the pause, in row order.

Event log
~~~~~~~~~

The unit keeps one entry waiting for the telemetry unit. Of several entries
raised in one tick the first in the order below is kept.

#. ``WEIGHT_UE`` of a network row
#. ``TABLE_UE``
#. ``QUEUE_UE``
#. ``WEIGHT_UE`` of an anomaly row
#. ``ANOM_MISSED`` of a missing result
#. ``ANOM_MISSED`` of a refused start
#. ``FSM_RECOVER`` of the classifier (unit code 4)
#. ``FSM_RECOVER`` of the anomaly unit (unit code 10)

An entry that finds the register full, or loses in that order, is dropped. Every
dropped entry gives one tick of ``log_drop_pulse``. The drops wait in a count of up
to 63 and leave one a tick, from the tick after the drop.

Sequencer recovery
~~~~~~~~~~~~~~~~~~

The row sequencer has three states (idle, reading, draining). Its fourth encoding
returns it to idle and logs ``FSM_RECOVER`` with the argument 4 (the log source
number of the unit). The event in its pass is lost without a fate, and its rows
still in flight carry the old event number, so they can reach no later event.
The histogram close time-out accounts for the lost fate.

Two waits of the sequencer would last for good if an upset removed what they wait
for, so each is bounded. Both bounds log ``FSM_RECOVER`` like the illegal state.

* The staging reads of the queue and of the CLASSIFIER table answer two ticks after
  they are made. A staging state that waits for a read response for 4 ticks returns
  to empty. An event whose response was lost is dropped without a fate.
* A finish entry waits for the argmax result with its event number. An entry that has
  waited 256 ticks without a matching result ends its event as RELOAD, so a lost
  result or an upset event number never holds later events.

The queue write and read pointers and the entry count are one triplicated register
(``brn_tmr_reg``), so an upset in one copy is outvoted and repaired on the next edge
and no entry is lost or repeated.

Activity
~~~~~~~~

``busy`` is high during initialization and whenever the unit holds an event, a
fate, a class record, a log entry, a pending pulse, a held anomaly cancel or result, a row write,
a scrub access or response still due, a reload that is needed or outstanding, a held
parameter report, or a select output high. ``network_select`` is high in the tick after every tick with a network
memory access (initialization, row read, row write, scrub read, write-back).
``queue_select`` is high in the tick after every tick with a queue access, including
its initialization. Both are registered, so no input reaches them in the same tick.
