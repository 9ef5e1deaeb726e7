Unit interfaces
===============

The units below are connected only in ``brn_top``. Every unit has ``rst_n`` and takes
the free-running clock, at ``clk`` in an ungated unit and at ``clk_free`` in a gated
one. Widths use the names of the include file
(``BRN_TAG_W`` is 34: bit 33 bank, bit 32 parity, bits 31:0 time). Streaming links have
no ready and never stall; every other link is valid/ready and transfers when both are
high. A fate is ``{parity, counter index}`` (``BRN_FATE_W`` = 7). A log entry is
``{code[7:0], argument[23:0]}``.

System bus
----------

``brn_sys`` drives these to every unit that needs them.

.. table:: System bus

   ==================== ===== =========================================================
   Signal               Width Meaning
   ==================== ===== =========================================================
   local_tick           32    local tick counter
   mission_time         64    mission time
   second_tick          1     one-tick pulse on every second tick
   cur_parity           1     parity of the period in force this tick
   cur_bank             1     bank in force this tick
   processing_en        1     high from the first activation on
   boundary_pulse       1     high in the boundary tick (``cur_parity`` already new)
   bank_usable          2     bank b holds a usable image (A or B, not bad)
   chan_active          16    ``CHAN_EN & ~LATCHUP_MASK``
   ==================== ===== =========================================================

Configuration write bus
-----------------------

``brn_cfg`` drives ``cfg_wr_valid``, ``cfg_wr_bank``, ``cfg_wr_table`` (4),
``cfg_wr_addr`` (13) and ``cfg_wr_data`` (32) to every table owner. The owner of the
table raises ``cfg_wr_ready`` only for its own table ids; ``brn_top`` ORs the readies.
Parameter tables use the word index as address. The network and anomaly tables use
``{row[7:0], word[4:0]}``, with words 0 to 17 of a row sent in order (words 0 to 15
weights, 16 and 17 thresholds ``TH0 | TH1 << 16`` and ``TH2 | TH3 << 16``); the row is
written to the network memory when word 17 is accepted. The anomaly table sends words 0
to 5 of a row (0 to 3 weights, 4 and 5 thresholds) and writes the row when word 5 is
accepted.

.. table:: Table owners

   ================== ================================
   Unit               Tables
   ================== ================================
   brn_ingress        INGRESS (0)
   brn_shaper         SHAPER (1)
   brn_coinc          WINDOW (2), RULE (3)
   brn_feat           GAIN (4), THERMO (5)
   brn_bnn            CLASSIFIER (6), NETWORK (8)
   brn_tlm            PRESCALE (7)
   brn_anom           ANOMALY (9)
   ================== ================================

Event links
-----------

.. table:: Event links

   ================================ ====== ====================== ==========================================
   Signal                           Width  From, to               Meaning
   ================================ ====== ====================== ==========================================
   smp_valid                        1      ingress to shaper      samples of this tick are valid
   smp_slot                         2                             slot, channel of lane l is 4l + slot
   smp_value                        60                            lane l in bits 15l+14:15l, signed ``v``
   smp_trigger                      4                             lane l triggered on this sample
   smp_tag                          34                            tag of this tick's samples; the shaper takes its bank from it
   trig_valid                       4      ingress to coinc, hist channel trigger on lane l (same tick as smp)
   trig_slot                        2
   trig_tag                         34
   pk_valid                         4      shaper to coinc        result on lane l
   pk_channel                       16                            4 bits a lane
   pk_tag                           136                           34 bits a lane, the trigger's tag
   pk_height                        64                            16 bits a lane
   pk_pileup, pk_settle             4, 4
   m_evt_valid/ready/data           313    coinc to feat          event, below
   m_fate_valid/ready/data          7      coinc to hist          fate (or NOCOINC, which is no fate)
   created_valid, created_parity    1, 1   coinc to hist          a trigger was created (at most one a tick)
   created_deadtime                 1                             that trigger is an overflow-tracker trigger with fate dead time
   holds_parity                     2      coinc to hist          a slot or the tracker holds parity p
   m_feat_valid/ready/data          542    feat to bnn            {active[15:0], raw[363:0], features[127:0], tag[33:0]}
   m_fate_valid/ready/data          8      bnn to hist            {anomalous, fate}
   m_cls_valid/ready/data           449    bnn to tlm             {anomalous, anomaly score[7:0], raw[363:0], runner-up score[17:0], winning score[17:0],
                                                                  class[4:0], ambiguous, tag[33:0]}
   anom_start_valid/ready/data      268    bnn to anom            {threshold[7:0], pass[2:0], bank, care[127:0], features[127:0]}
   anom_result_valid/ready/data     13     anom to bnn            {uncorrectable, flag, score[7:0], pass[2:0]}, in pass order
   anom_cancel_valid, _pass         1, 3   bnn to anom            cancel that pass or its held result, no ready
   anom_ue_valid                    1      anom to bnn            an uncorrectable anomaly row was found, no ready
   anom_ue_from_pass, _bank         1, 1                          found by a pass (1) or the scrub (0), its bank
   anom_ue_row                      6                             its row
   anom_recover_pulse               1      anom to bnn            the anomaly sequencer left an illegal state
   raw_cnt_valid                    1      tlm to hist            a raw event was sent or dropped, always taken
   raw_cnt_parity, raw_cnt_sent     1, 1                          its half, sent (1) or dropped (0)
   raw_holds_parity                 2      tlm to hist            the raw-event sampler holds an event of parity p
   queue_high_water                 5      bnn to sys             largest queue occupancy since the last snapshot
   slot_high_water                  5      coinc to sys           largest number of busy slots since the last snapshot
   hk_snapshot_pulse                1      tlm to bnn, coinc      restart the high-water marks
   ================================ ====== ====================== ==========================================

``active`` in the feature record is ``chan_active`` in the tick the feature unit starts
the event, the mask from which it takes ``hit``. The classifier builds the care mask
from it. The anomalous bit of a fate is set only on a class or ``AMBIGUOUS`` fate of a
flagged event, and the anomaly score and flag of a class record are 0 when the event
got no result.

The event is packed as bits 33:0 tag, 49:34 hit mask, 55:50 pattern, 311:56 heights (channel c at
``56 + 16c``), 312 pile-up (double hit) flag. Only events with the classify rule and no
earlier fate leave the coincidence unit, so the flag is always 0 on the link and is kept
for checking.

Histogram and telemetry
-----------------------

.. table:: Histogram and telemetry links

   ================================ ====== ======================================================
   Signal                           Width  Meaning
   ================================ ====== ======================================================
   half_free                        2      hist to sys: half p is read out and cleared
   half_closed_valid, _parity       1, 1   hist to sys and cfg: pulse when half p closes
   classifier_paused                1      bnn to hist: close time-out does not count
   m_half_valid/ready               1      hist to tlm: a closed half is ready; ready starts readout
   m_half_parity                    1
   m_half_flush                     1      the half was closed by the time-out
   m_cnt_valid/ready/data/last      32     counters 0 to 63 in order, last on counter 63
   m_cnt_invalid                    64     invalid map, valid with the last counter
   hdr_parity                       1      tlm to sys: record to show
   hdr_record                       224    sys to tlm, below
   ================================ ====== ======================================================

The period record ``hdr_record`` (224 bits) and ``hdr_chan_mask`` (16) describe the
period of parity ``hdr_parity``. Lengths are valid once the period has ended.

.. table:: Period record

   ============ =========
   Field        Bits
   ============ =========
   period_num   31:0
   start_mtime  95:32
   start_tick   127:96
   length_sec   159:128
   length_ticks 191:160
   version      207:192
   source       209:208
   safe         210
   mask_changed 211
   reserved     223:212
   ============ =========

Configuration, banks and the classifier
---------------------------------------

.. table:: Configuration links

   ================================== ====== ========================================================
   Signal                             Width  Meaning
   ================================== ====== ========================================================
   init_done                          1      all ECC memories initialized (AND of the units' flags)
   rec_wr_valid                       1      cfg to sys: write a bank record
   rec_wr_bank                        1
   rec_wr_source, _version            2, 16
   rec_wr_intact, rec_wr_bad          1, 1
   activate_valid                     1      cfg to sys: activate bank ``activate_bank`` now (forced boundary)
   activate_bank, activate_safe       1, 1
   activate_ready                     1      sys to cfg: the forced boundary has happened
   swap_set_valid, swap_clear_valid   1, 1   cfg to sys: set or clear the pending swap to the shadow bank
   reboot_req                         1      sys to cfg: REBOOT command or watchdog expiry (pulse)
   boot_done_pulse                    1      cfg to sys: a boot or stage ended (IRQ BOOT_DONE)
   weight_ue_pulse                    1      bnn to sys: an uncorrectable network or table word was read (IRQ WEIGHT_UE)
   cfg_busy                           1      cfg to sys: a flash sequence runs
   boot_status                        10     cfg to sys: BOOT_STATUS bits 9:0
   spi_div, flash_timeout             4, 16  sys to cfg: registers
   reload_req_valid/ready             1      bnn to cfg: reload a network region
   reload_req_bank, reload_req_region 1, 5
   reload_done_valid, reload_done_ok  1, 1   cfg to bnn: the region was rewritten (ok) or the bank was marked bad
   ================================== ====== ========================================================

Uploads
-------

``brn_sys`` decodes the upload commands and forwards page-buffer accesses to
``brn_cfg`` over the links below. The AXI4-Lite slave holds a page-buffer access
until ``pb_req_ready`` and a read until its response.

.. table:: Upload links

   ================================== ====== ==========================================================
   Signal                             Width  Meaning
   ================================== ====== ==========================================================
   upl_cmd_valid                      1      sys to cfg: pulse in the tick a COMMAND write with opcode 0x20 to 0x23 is accepted
   upl_cmd_op, upl_cmd_value          8, 16  sys to cfg: opcode and value of that write
   upl_cmd_accept                     1      cfg to sys: combinational, the command in ``upl_cmd_op`` and ``upl_cmd_value`` is accepted
   pb_req_valid, pb_req_we            1, 1   sys to cfg: page-buffer access, write when ``pb_req_we``
   pb_req_addr, pb_req_wdata          6, 32  sys to cfg: word address and write data
   pb_req_ready                       1      cfg to sys: the access is taken
   pb_rsp_valid, pb_rsp_data          1, 32  cfg to sys: read data, 2 ticks after a read is taken
   upload_status, flash_crc           32, 32 cfg to sys: UPLOAD_STATUS and FLASH_CRC values
   upload_busy                        1      cfg to sys: STATUS bit 12
   upload_done_pulse                  1      cfg to sys: IRQ_STATUS bit 9
   ================================== ====== ==========================================================

``sys`` answers OKAY and pulses ``upl_cmd_valid`` only when ``upl_cmd_accept`` is high,
and SLVERR otherwise. The gate request of the configuration clock includes
``upl_cmd_valid``, ``pb_req_valid`` and the scrub request of memory kind 9.

The page buffer is scrub client 9 of ``brn_scrub``. The engine connects its
``s_scrub_valid``, ``s_scrub_ready``, ``s_scrub_addr``, ``scrub_rsp_valid``,
``scrub_rsp_corrected``, ``scrub_rsp_uncorrectable``, ``fn_corrected`` and
``fn_uncorrectable`` to bit 9 (or field 9) of the scrub vectors of ``brn_top``.

Latch-up supervisor
-------------------

``brn_sel`` gets ``sense_data``, ``sense_rail`` and ``sense_strobe`` from the ports, and
from ``brn_sys`` the register values ``rail_en_req`` (4), ``chan_en_req`` (16),
``rail_delta`` (48), ``rail_on_step`` (48), ``rail_chmask`` (64), ``chan_step`` (192),
``rail_tol`` (12), ``rail_holdoff_ms`` (7), ``rail_settle`` (12), ``rail_mask_time`` (12),
``rail_window`` (8), ``rail_base_shift`` (4), the commands ``cmd_clear_valid``,
``cmd_notice_valid``, ``cmd_rail`` (2), ``cmd_value`` (12), and ``second_tick``. It drives
``rail_en`` (4), ``chan_en`` (16, the port value, equal to ``chan_en_req``),
``latchup_mask`` (16), ``rail_status`` (32, the RAIL_STATUS layout) and ``rail_dead_pulse``.

Event log and activity
----------------------

Each unit that logs has ``m_log_valid``, ``m_log_ready`` and ``m_log_data`` (32). The
telemetry unit takes ``BRN_NUM_LOG_SOURCES`` of them, in source order of the include
file (system, configuration, latch-up supervisor, histogram, classifier, ingress,
shaper, coincidence, scrub), with fixed priority to the lowest source. The ACTIVATE
entry is written by the system unit in the forced-boundary tick. A unit that cannot hand over an entry
keeps at most one waiting and counts the rest as dropped (``log_drop_pulse`` to sys).

Each of feat, bnn, hist, tlm, cfg and anom holds its own clock gate (``brn_clock_gate``)
on the free-running clock at its ``clk_free`` pin, and the gated clock at the gate's
output runs the rest of the unit. ``brn_top`` forms ``gate_request`` (6, in gate order of
the include file), each bit the unit's ``busy`` ORed with every valid arriving at it. Bit
i goes to the ``gate_request`` input of its unit, or to ``tick_en`` of the configuration
engine. Every gate is forced open while ``rst_n`` is low, and a request raised in a tick
passes the clock edge that ends that tick. The gate is the triplicated one of the shared
primitives, so one latch upset neither drops nor adds a clock edge of its unit.

``brn_sys`` takes ``gate_request`` and ``sram_select`` (4, the network, queue, counter and
anomaly chip selects) only to count them in the activity registers.

Scrub clients
-------------

Every SECDED memory belongs to one memory kind, and each kind is one scrub client of
``brn_scrub``. The kinds are listed below with the index used by ``MEM_ERRk``, the client
vectors and the log arguments.

.. table:: Memory kinds

   ==== ================== ========================================== ===========
   Kind Include name       Memories                                   Owner
   ==== ================== ========================================== ===========
   0    BRN_MEM_INGRESS    INGRESS table, both banks                  brn_ingress
   1    BRN_MEM_SHAPER     SHAPER table, both banks                   brn_shaper
   2    BRN_MEM_COINC      WINDOW and RULE tables                     brn_coinc
   3    BRN_MEM_FEAT       GAIN and THERMO tables                     brn_feat
   4    BRN_MEM_CLASSIFIER CLASSIFIER table                           brn_bnn
   5    BRN_MEM_NETWORK    network memory, a row's five codewords     brn_bnn
   6    BRN_MEM_QUEUE      event queue                                brn_bnn
   7    BRN_MEM_COUNTERS   counters, both halves                      brn_hist
   8    BRN_MEM_PRESCALE   PRESCALE table                             brn_tlm
   9    BRN_MEM_CFG        page buffer and region CRC store           brn_cfg
   10   BRN_MEM_ANOMALY    anomaly memory, a row's two codewords      brn_anom
   ==== ================== ========================================== ===========

A unit has one client port per kind that it owns, with the signals below.
``brn_top`` joins them into vectors indexed by kind (``scrub_req_valid``,
``scrub_req_ready``, ``scrub_rsp_valid``, ``scrub_rsp_corrected``,
``scrub_rsp_uncorrectable``, ``scrub_req_pending``, and the ``BRN_ERR_COUNT_W``-bit
fields of ``mem_fn_corrected`` and ``mem_fn_uncorrectable``). ``scrub_req_addr`` is shared.

.. table:: Scrub client port (unit view)

   ======================= === ================ =================================================
   Signal                  Dir Width            Meaning
   ======================= === ================ =================================================
   s_scrub_valid           in  1                scrub asks for word ``s_scrub_addr``
   s_scrub_ready           out 1                request taken
   s_scrub_addr            in  BRN_SCRUB_ADDR_W word index in the client's flat word space
   scrub_rsp_valid         out 1                result of the oldest taken request
   scrub_rsp_corrected     out 1                a single error was found and is written back
   scrub_rsp_uncorrectable out 1                the word is uncorrectable
   fn_corrected            out BRN_ERR_COUNT_W  functional reads that corrected a word, registered
   fn_uncorrectable        out BRN_ERR_COUNT_W  functional reads that were uncorrectable, registered
   ======================= === ================ =================================================

A corrected functional read is counted only when its word takes the write-back slot of
its memory (section on the shared primitives), so one single-bit upset is counted once.
A network row counts once for its five codewords and an anomaly row once for its two
(uncorrectable when any codeword is, else corrected when any codeword is). A unit that reads more than seven words with
errors in one tick reports seven. Both counts leave a register at the unit's output,
reset to 0, so that no unit input reaches them in the same tick. The unit sections give
the tick of each count, and the scrub section gives each client's word map and the
bounds on its answers.

``brn_scrub`` also drives ``scrub_pass_pulse``, high in the first tick of every scrub
pass. No unit uses it since the shaper heals only on a detected upset.
