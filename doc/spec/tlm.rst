Telemetry details
-----------------

``brn_tlm`` sends one packet at a time on ``m_axis``. A packetizer loads the words of
the packet, one a tick, into a two-entry output buffer whose head drives the stream,
and updates the CRC with every word it loads. The unit is built from ``brn_tlm`` (the
packetizer), ``brn_tlm_log`` (event-log intake and FIFO) and ``brn_tlm_prescale`` (the
PRESCALE table). A value "in tick n" is the value seen between the clock edge that
starts tick n and the edge that ends it.

Ports
~~~~~

The ports below are those of ``brn_tlm``. Ports that the unit interfaces do not list
are marked as added. The links from the histogram unit arrive on ``s_`` ports.

.. table:: brn_tlm ports

   =================================== === ============ ======================================================
   Port                                Dir Width        Function
   =================================== === ============ ======================================================
   clk, rst_n                          in  1, 1         gated clock, synchronous reset
   init_done                           out 1            PRESCALE memory initialized
   busy                                out 1            the unit holds work (gate request)
   mission_time                        in  64           system bus
   log_en                              in  1            ``CTRL.LOG_EN``
   m_axis_tvalid, _tready              --  1, 1         packet stream
   m_axis_tdata, m_axis_tlast          out 32, 1        word, last word of a packet
   s_half_valid, _ready                --  1, 1         ``m_half_*`` of ``brn_hist``
   s_half_parity, s_half_flush         in  1, 1
   s_cnt_valid, _ready, _data          --  1, 1, 32     ``m_cnt_*`` of ``brn_hist``
   s_cnt_last, s_cnt_invalid           in  1, 64
   hdr_parity                          out 1            parity of the period record to show
   hdr_record, hdr_chan_mask           in  224, 16      period record from ``brn_sys``
   s_cls_valid, _ready, _data          --  1, 1, 184    ``m_cls_*`` of ``brn_bnn``
   s_log_valid, s_log_ready            --  6, 6         log entries, bit s from log source s
   s_log_data                          in  192          entry of source s in bits 32s+31:32s
   log_drop_pulse                      out 1            a log entry was dropped (added)
   hist_sent                           out 1            a histogram packet was sent (added)
   cfg_wr_valid, _bank, _table         in  1, 1, 4      configuration write bus
   cfg_wr_addr, cfg_wr_data            in  13, 32
   cfg_wr_ready                        out 1            a PRESCALE write is taken
   =================================== === ============ ======================================================

Packet assembly
~~~~~~~~~~~~~~~

A packet starts in a tick in which the packetizer is idle and the memory is
initialized. A histogram half offered on ``s_half_valid`` starts a histogram packet
(``s_half_ready`` is high in every idle tick). Otherwise, with ``log_en`` high and at
least one entry in the log FIFO, an event-log packet starts. Raw-event and
housekeeping packets will take their turn between the two. Word 0 is loaded in the
tick after the start, and the next packet can start once the CRC word of the current
one is loaded.

A word is loaded when the output buffer has room. The buffer holds a word until it is
taken, so ``m_axis_tdata`` and ``m_axis_tlast`` stay fixed while the stream is stalled.
With ``m_axis_tready`` high the stream carries one word a tick.

The CRC register is set to 0xFFFFFFFF in idle and takes the zlib CRC-32 update of every
word loaded from word 0 to the last payload word, bit 0 first, which is the byte order
of the stream. The CRC word is the complement of the register. The sequence number is 0
after reset and counts up when a CRC word is loaded.

Words 2 and 3 carry the mission time in the first tick in which word 0 is at the head of
the buffer with ``m_axis_tvalid`` high. Word 2 is not loaded before that tick has
passed.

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
packet.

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

An entry is stamped with the mission time of the tick in which it is taken. When the
FIFO holds 32 entries at the start of the tick, the entry is still taken from its
source but dropped, the drop count (24 bits, saturating) counts it and
``log_drop_pulse`` is high in the next tick. A ``LOG_OVERFLOW`` entry therefore always
follows the entries kept before the drops and comes before any entry kept after them.

Other inputs
~~~~~~~~~~~~

Classified events on ``s_cls`` are taken (``s_cls_ready`` high once the memory is
initialized) and discarded until raw-event packets exist.

The unit owns the PRESCALE table (id 7). ``cfg_wr_ready`` is high in a tick with
``cfg_wr_valid``, table id 7 and the memory initialized. Words 0 to 16 of each bank are
written into a SECDED memory of 64 words addressed ``{bank, address[4:0]}``; writes to
higher addresses are taken and ignored. The table is not read until raw-event sampling
exists, and its scrub port is tied off.

Clock request and recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~

``busy`` is high during memory initialization, while a packet is being loaded, while the
output buffer holds a word, while the log FIFO holds an entry (also with ``log_en``
low, so that setting ``CTRL.LOG_EN`` needs no other wake-up), while a drop count or an
own entry waits, and in the tick of a ``hist_sent`` or ``log_drop_pulse`` pulse. The
gate request must also include ``s_half_valid``, ``s_cnt_valid``, ``s_cls_valid``, every
``s_log_valid`` bit and ``cfg_wr_valid``.

The packetizer recovers from an illegal state to idle in the next tick and logs
``FSM_RECOVER`` with argument 6, the unit code of the telemetry unit, which has no log
source number of its own. The packet in progress is cut short and fails its CRC check
on the ground. In idle, ``s_cnt_ready`` is high and counters are discarded, so a
histogram readout cut short by the recovery still runs to its end in ``brn_hist``.
