Telemetry details
-----------------

``brn_tlm`` sends one packet at a time on ``m_axis``. A packetizer loads the words of
the packet, one a tick, into a two-entry output buffer whose head drives the stream,
and updates the CRC with every word it loads. The unit is built from ``brn_tlm`` (the
packetizer), ``brn_tlm_payload`` (period record and raw-event payload words),
``brn_tlm_log`` (event-log intake and FIFO), ``brn_tlm_prescale`` (the PRESCALE table),
``brn_tlm_raw`` (raw-event sampler and raw buffer) and ``brn_tlm_hk`` (housekeeping
request and snapshot). A value "in tick n" is the value seen between the clock edge that
starts tick n and the edge that ends it.

Ports
~~~~~

The ports below are those of ``brn_tlm``. Ports that the unit interfaces do not list
are marked as added. The links from the histogram unit arrive on ``s_`` ports.

.. table:: brn_tlm ports

   =================================== === ============ ======================================================
   Port                                Dir Width        Function
   =================================== === ============ ======================================================
   clk_free, rst_n                     in  1, 1         free-running clock, synchronous reset
   gate_request                        in  1            enable of the telemetry clock gate
   init_done                           out 1            PRESCALE memory initialized
   busy                                out 1            the unit holds work (gate request)
   mission_time                        in  64           system bus
   log_en                              in  1            ``CTRL.LOG_EN``
   local_tick                          in  32           system bus (added)
   raw_en, raw_rate, raw_burst         in  1, 16, 8     ``CTRL.RAW_EN``, ``RAW_RATE``, ``RAW_BURST`` (added)
   bank_records                        in  40           bank record b in bits 20b+19:20b (added)
   raw_cnt_valid                       out 1            a raw event was sent or dropped, always taken (added)
   raw_cnt_parity, raw_cnt_sent        out 1, 1         its half, and 1 for sent or 0 for dropped (added)
   raw_holds_parity                    out 2            the sampler holds an event of parity p (added)
   hk_due                              in  1            a housekeeping packet is due (added)
   hk_data                             in  1344         housekeeping payload word w in bits 32w+31:32w (added)
   hk_snapshot_pulse                   out 1            tick after a housekeeping packet starts (added)
   hk_skip_pulse                       out 1            a housekeeping packet was skipped (added)
   s_scrub_valid, _ready, _addr        --  1, 1, 12     scrub client of memory kind 8 (added)
   scrub_rsp_valid                     out 1            scrub result (added)
   scrub_rsp_corrected, _uncorrectable out 1, 1         (added)
   fn_corrected, fn_uncorrectable      out 3, 3         functional PRESCALE reads with an error this tick (added)
   param_ue                            out 2            an uncorrectable PRESCALE word of bank b was read (added)
   m_axis_tvalid, _tready              --  1, 1         packet stream
   m_axis_tdata, m_axis_tlast          out 32, 1        word, last word of a packet
   s_half_valid, _ready                --  1, 1         ``m_half_*`` of ``brn_hist``
   s_half_parity, s_half_flush         in  1, 1
   s_cnt_valid, _ready, _data          --  1, 1, 32     ``m_cnt_*`` of ``brn_hist``
   s_cnt_last, s_cnt_invalid           in  1, 64
   hdr_parity                          out 1            parity of the period record to show
   hdr_record, hdr_chan_mask           in  224, 16      period record from ``brn_sys``
   s_cls_valid, _ready, _data          --  1, 1, 449    ``m_cls_*`` of ``brn_bnn``
   s_log_valid, s_log_ready            --  9, 9         log entries, bit s from log source s
   s_log_data                          in  288          entry of source s in bits 32s+31:32s
   log_drop_pulse                      out 1            a log entry was dropped (added)
   hist_sent                           out 1            a histogram packet was sent in full (added)
   cfg_wr_valid, _bank, _table         in  1, 1, 4      configuration write bus
   cfg_wr_addr, cfg_wr_data            in  13, 32
   cfg_wr_ready                        out 1            a PRESCALE write is taken
   =================================== === ============ ======================================================

The unit is clocked by the output of its own clock gate, which gates ``clk_free`` with
``gate_request`` and is forced on while ``rst_n`` is low.

Packet assembly
~~~~~~~~~~~~~~~

A packet starts in a tick in which the packetizer is idle and the memory is
initialized. The packet type is chosen in that tick by the order below.

#. A histogram half offered on ``s_half_valid`` (``s_half_ready`` is high in every idle
   tick).
#. A pending housekeeping packet.
#. A raw-event packet (the raw buffer holds an event) or an event-log packet
   (``log_en`` high and at least one entry in the log FIFO). When both wait, the type
   that was not sent last of the two goes first.

Word 0 is loaded in the tick after the start, and the next packet can start in the tick
after the CRC word of the current one is loaded.

A word is loaded when the output buffer has room. The buffer holds a word until it is
taken, so ``m_axis_tdata`` and ``m_axis_tlast`` stay fixed while the stream is stalled.
With ``m_axis_tready`` high the stream carries one word a tick.

The CRC register is set to 0xFFFFFFFF in idle and takes the zlib CRC-32 update of every
word loaded from word 0 to the last payload word, bit 0 first, which is the byte order
of the stream. The CRC word is the complement of the register. The sequence number is 0
after reset and counts up when a CRC word is loaded. It is kept in a self-correcting
triplicated register, so an upset never leaves the numbering offset.

Words 2 and 3 carry the mission time in the first tick in which word 0 is at the head of
the buffer with ``m_axis_tvalid`` high. Word 2 is not loaded before that tick has
passed. The flag that records this tick is cleared in every idle tick, so the rule also
holds for a packet that the packetizer enters by an upset.

Histogram packet
~~~~~~~~~~~~~~~~

The ``s_half`` handshake starts the packet and, in ``brn_hist``, the readout.
``hdr_parity`` takes ``s_half_parity`` in the next tick and keeps it until the next
histogram packet. Payload words 0 to 7 are read from ``hdr_record`` and ``hdr_chan_mask``
as they are loaded, five ticks after the handshake at the earliest, so the system unit
must show the record of ``hdr_parity`` by then and hold it until word 7 is loaded. The
payload words are listed below.

.. table:: Histogram payload words as built

   ======= ==========================================================================
   Word    Source
   ======= ==========================================================================
   0 to 5  ``hdr_record`` bits 31:0, 63:32, 95:64, 127:96, 159:128, 191:160
   6       ``hdr_record[207:192]`` in 15:0, ``[209:208]`` in 17:16, ``[210]`` in 24,
           ``[211]`` in 25, ``s_half_flush`` of the handshake in 26, others 0
   7       ``hdr_chan_mask`` in 15:0, others 0
   8 to 71 ``s_cnt_data``, one counter per transfer
   72, 73  ``s_cnt_invalid`` bits 31:0 and 63:32, as presented with counter 63
   ======= ==========================================================================

``s_cnt_ready`` is high only while a counter word can be loaded, so the counter stream
advances with the packet stream and a stalled stream never loses a counter.
``hist_sent`` is high in the tick after the transfer of the CRC word of a histogram
packet that was not cut short by the source time-out (see below).

Raw-event sampler
~~~~~~~~~~~~~~~~~

The sampler handles one event at a time. ``s_cls_ready`` is high in an idle tick once
the memory is initialized. With ``raw_en`` low an event is taken and discarded and the
sampler stays idle, and every idle tick sets the bucket level to
``raw_burst x 64,000,000`` and clears ``t_last``. With ``raw_en`` high the event of
take tick T is handled as listed, and ``s_cls_ready`` is low from T + 1 to T + 6. The
classifier offers at most one record in 146 ticks, so it never waits.

.. table:: Sampler timing, from take tick T

   ====== ===================================================================
   Tick   Step
   ====== ===================================================================
   T      record, ``mission_time`` and ``local_tick`` registered
   T + 1  PRESCALE read of word ``{bank, c/2}`` (word 16 if ambiguous), trigger
          mission time formed
   T + 2  PRESCALE read of word ``{bank, 16}`` for a flagged class event
   T + 3  first read data, class or ambiguous prescale registered, ``d`` formed
   T + 4  second read data, prescale decision, both counts ``P`` updated, credit
          ``d x raw_rate`` registered
   T + 5  level plus credit, capped at ``raw_burst x 64,000,000``
   T + 6  decision, ``raw_cnt_valid`` for a selected event, raw buffer write,
          ``B`` and ``t_last`` updated
   ====== ===================================================================

The PRESCALE reads have priority over a configuration write, so a write waits one tick,
or two for a flagged class event. A flagged ambiguous event finds its ANOMALY prescale
in bits 31:16 of the word it reads in T + 1 and needs no second read. An uncorrectable
word read in either tick gives ``N = 0`` for the prescales it holds.

The unit keeps 34 prescale counts: one per class, one for ambiguous events and one for
flagged events. The class counts are indexed by the 5-bit class number, so no index can
pass the end of the array. In T + 4 the class or ambiguous count of the event and, for a
flagged event, the anomaly count advance together by the rule of the Raw events
section, and the event is selected when either of them selects it. A selected event
then meets the token bucket once in T + 6, whichever count selected it, and is counted
once in ``RAW_SENT`` or ``RAW_DROPPED``. The next event sees both counts updated.
``raw_en``, ``raw_rate`` and ``raw_burst`` are those of tick T.

``raw_holds_parity[p]`` is high from T + 1 to T + 6 for an event of parity p. The
histogram unit does not close half p in such a tick, and ``raw_cnt_valid`` of T + 6
adds to the pending count of ``RAW_SENT`` or ``RAW_DROPPED`` of p, which holds the close
from T + 7 until the count is written. The classifier must offer an event's record no
later than the tick in which it offers the event's fate, so the class counter of an
event never retires before the sampler holds it.

Raw-event packet
~~~~~~~~~~~~~~~~

The raw buffer holds two events. An event leaves it when the last payload word of its
packet is loaded, and a buffer entry written in T + 6 can start a packet in T + 7.
Every raw-event packet carries one event. The payload words are formed from the
buffer entry as they are loaded. Word 7 carries the anomaly score of the class record
in bits 25:18 and its anomalous bit in bit 26, as the record gives them, with bits 31:27
at 0.

Housekeeping packet
~~~~~~~~~~~~~~~~~~~

``hk_due`` sets the pending flag, and the start of a housekeeping packet clears it. When
``hk_due`` is high while the flag is set and no housekeeping packet starts in that
tick, ``hk_skip_pulse`` is high in the next tick. In the start tick all 42 words of
``hk_data`` are registered with their check bits, and the payload is sent from those
registers (see the upset protection below). ``hk_snapshot_pulse`` is high in the tick
after the start tick.

Event-log packet
~~~~~~~~~~~~~~~~

An event-log packet carries ``K`` entries, the number in the FIFO in its start tick but
at most 16, as ``N = 3K`` payload words: the entry, then the mission time of the entry,
low word first. An entry leaves the FIFO when its third word is loaded.

The log FIFO holds 32 entries of 96 bits (entry and mission time). In every tick at most
one entry is taken, in this order:

#. a ``LOG_OVERFLOW`` entry with the number of entries dropped since the last one, when
   that number is not zero and the FIFO has room;
#. an entry of this unit (``FSM_RECOVER``);
#. the entry of the lowest source with ``s_log_valid`` high.

No entry is taken in the first tick after reset, while the FIFO is not yet ready, so a
source holds an entry offered then. From the second tick on, an entry is taken in
every tick in which one is offered.

An entry is stamped with the mission time of the tick in which it is taken. When the
FIFO holds 32 entries at the start of the tick, the entry is still taken from its
source but dropped, the drop count (24 bits, saturating) counts it and
``log_drop_pulse`` is high in the next tick. A ``LOG_OVERFLOW`` entry therefore always
follows the entries kept before the drops and comes before any entry kept after them.

PRESCALE table
~~~~~~~~~~~~~~

The unit owns the PRESCALE table (id 7). ``cfg_wr_ready`` is high in a tick with
``cfg_wr_valid``, table id 7, the memory initialized and no sampler read. Words 0 to 16 of each bank are
written into a SECDED memory of 64 words addressed ``{bank, address[4:0]}``; writes to
higher addresses are taken and ignored. The sampler reads it as described above.

The table is scrub client 8, with 64 words: word ``a`` of the client is memory word
``a`` (bank ``a[5]``, table word ``a[4:0]``), so words 17 to 31 of each bank are scrubbed
although never written. A scrub request is granted in a tick without a functional
request and answered two ticks later. ``fn_corrected`` and ``fn_uncorrectable`` count
the sampler read answered in the previous tick (0 or 1). An uncorrectable word is not written
back and reads as ``N = 0``. Every uncorrectable read, by the sampler or the scrub, sets
bit ``b`` of ``param_ue`` in the next tick for one tick, where ``b`` is the bank of the
word. The classifier then pauses bank ``b`` and asks for region 0, whose reload rewrites
the word, as for every other parameter table.

Clock request and recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~

``busy`` is high during memory initialization, while a packet is being loaded, while the
output buffer holds a word, while the sampler holds an event or the raw buffer an entry,
while ``raw_en`` is low and the bucket has not been filled at the present ``raw_burst``
(after a reset, when sampling stops and when ``raw_burst`` changes), while a
housekeeping packet is pending, for four ticks after a scrub grant or a
corrected scrub result (counting only ticks without a functional request, so that the
write-back runs), while the log FIFO holds an entry (also with ``log_en``
low, so that setting ``CTRL.LOG_EN`` needs no other wake-up), while a drop count or an
own entry waits, and in the tick of a ``hist_sent`` or ``log_drop_pulse`` pulse. The
gate request must also include ``s_half_valid``, ``s_cnt_valid``, ``s_cls_valid``, every
``s_log_valid`` bit, ``hk_due``, ``s_scrub_valid`` and ``cfg_wr_valid``.

Reset
~~~~~

Every state of the unit is reset. A packet being sent ends without ``tlast`` and the
output buffer is emptied, so the stream carries no word of it after the reset. The
sampler, the raw buffer and a pending housekeeping packet are cleared without a count,
so an event in the sampler at the reset is counted neither sent nor dropped. The bucket
is empty after a reset, and because ``CTRL.RAW_EN`` resets to 0 it is filled before
sampling can start again.

The packetizer recovers from an illegal state to idle in the next tick and logs
``FSM_RECOVER`` with argument 9, the unit code of the telemetry unit, which has no log
source number of its own. The packet in progress is cut short and fails its CRC check
on the ground. In idle, ``s_cnt_ready`` is high and counters are discarded, so a
histogram readout cut short by the recovery still runs to its end in ``brn_hist``.

A packet is also cut short when its word source stays silent. When the packetizer is
away from idle and the output buffer has room, but no word can be loaded, for 1,024
consecutive ticks, the CRC word of the words sent so far is loaded with ``tlast`` in the
next tick, and ``FSM_RECOVER`` with argument 9 is logged. This ends a packet whose state
or count was upset, for example one that waits for counters while no readout runs, so
the stream never stops. In normal operation the source is silent for at most a few tens
of ticks (the readout gives a counter at least every 16 ticks), so the time-out never
fires.

A packet cut short by the source time-out has a good CRC but fewer words than its
length field. Its words 0 to 3 are those of a complete packet, and its sequence number
is counted. Words 2 and 3, if they were loaded before the time-out, hold the mission
time of the first offer of its own word 0, as for every packet. A histogram packet cut
short this way gives no ``hist_sent`` pulse, so ``HIST_READY`` is not set by it. The
ground recognizes the packet by its length and by the ``FSM_RECOVER`` entry with
argument 9. The counts of its half are lost to the ground, but the readout in
``brn_hist`` still runs to its end and clears them, so the next period of that half
starts from zero.

Upset protection
~~~~~~~~~~~~~~~~

The packet number is a self-correcting triplicated register, and the packetizer state
is covered by the recovery and the source time-out above. The housekeeping snapshot is
held from the start tick of its packet until its last word is loaded, which can take
many ticks while the output is stalled.

Each snapshot word is held as a (39,32) SECDED codeword written by the library encoder
in the start tick. At every payload word loaded, the words move one place towards the
front. The front word and the one behind it are each corrected by a library decoder,
and the word to be loaded next is registered one tick ahead, so the payload word comes
from a register and the packet is the same, word for word and tick for tick, as
without the check bits. One upset anywhere in the snapshot therefore changes no payload
word. The registered word is rewritten in every tick, so an upset there changes one
word of one packet only when it falls in the tick before that word is loaded, as in the
output buffer.

Two upsets in the same codeword before it is sent are not corrected. The decoder then
passes the stored data bits unchanged, so the packet carries a wrong copy of that one
count with a good CRC. Nothing reports it. The count itself is not changed, and the
next housekeeping packet carries it again.
