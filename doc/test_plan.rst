===========================
Beroun-BNN Test Plan
===========================

.. sectnum::
   :depth: 2

Verification flow
=================

Every unit and top-level test binary is verilated with line, branch and user coverage
(``make test`` builds them so), and every model writes its counts when its testbench
ends. The instrumented top-level models take about 1.5 times the processor time of
plain ones, which is less than a second run of the suite. ``make coverage`` merges the counts of the last ``make test`` with the
simulator's own merge tool, runs any test target that has no recorded result, and
prints the line and branch figures of each unit and of the whole design, followed by
the hit count of every cover point below.

The figures count the shipped RTL of the simulation file list and its include files.
The bound checkers and the testbench modules are not counted. A line or branch may be
left out only through the exclusion list ``dv/coverage/exclusions.tsv``, which holds one
line or span of lines and its reason a row. The constant functions of the SECDED code
geometry are excluded, because they run only during elaboration. The simulator places
no line or branch point in a file of continuous assignments and instances only (such
as ``brn_top``), so such a file is listed as wiring, and its unit must show data
elsewhere. Illegal-state recovery and upset handling are never excluded, because the
upset cases reach them.

``make coverage`` fails on any of the conditions below.

.. table:: Coverage gates

   ========================================== ======================================
   Condition                                  Limit
   ========================================== ======================================
   line coverage of the whole design          below 90 %
   branch coverage of the whole design        below 90 %
   a shipped RTL file or a unit with no data  any
   a count file the script cannot parse       any
   an exclusion whose text is not found once  any
   a cover point of this plan not hit         any
   ========================================== ======================================

Each cover point is a labelled ``cover property`` in a checker file
``rtl/checkers/brn_cover_*.sv``, bound into the unit named in its section, so that the
unit testbench and the top-level tests both count it. A point counts the ticks in
which its condition holds. The case names in the tables are the cases written for the
situation; any other case that reaches it counts as well.

Corner cases of the requirements
================================

The five corner cases of the requirements are covered at the top level (``brn_top``).

.. table:: Corner-case cover points

   ============================== ============================================================ ==============================
   Point                          Condition                                                    Cases
   ============================== ============================================================ ==============================
   c_latchup_during_swap          a rail trips while a swap to the shadow bank is pending      latchup_during_swap
   c_weight_ue_mid_event          an uncorrectable network word is read while the classifier   weight_ue_mid_event
                                  processes an event
   c_boundary_in_burst            a period boundary while an event is offered to the feature   boundary_burst
                                  unit and the classifier is busy
   c_rail_dead_while_counting     a rail goes off for good while a period is counting          rail_dead_while_counting
   c_pps_jump_logged              a PPS_JUMP entry enters the event log                        pps_jump_and_time_load
   c_local_tick_rollover          the local tick counter passes from 0xFFFFFFFF to 0           local_tick_rollover
   ============================== ============================================================ ==============================

The case upload_latchup_during_swap lets the rail trip in the first sample period after
the boundary that takes the uploaded image, so it tests the other side of the swap and
does not reach c_latchup_during_swap.

Memory errors
=============

Every action that the interface specification gives for a memory error has a point at
the top level.

.. table:: Memory-error cover points

   ================================== ======================================================= ==============================
   Point                              Condition                                               Cases
   ================================== ======================================================= ==============================
   c_functional_read_corrected        a functional read corrects a single error               upset_memory_words
   c_functional_read_uncorrectable    a functional read finds an uncorrectable word           weight_word_uncorrectable
   c_scrub_ce_logged                  a SCRUB_CE entry enters the event log                   scrub_single_in_use_words
   c_scrub_ue_logged                  a SCRUB_UE entry enters the event log                   scrub_double_shadow_words
   c_counter_ue_logged                a COUNTER_UE entry enters the event log                 counter_ue_during_readout
   c_counter_sent_invalid             a counter is read out with its invalid flag             counter_ue_during_readout
   c_weight_ue_logged                 a WEIGHT_UE entry enters the event log                  weight_ue_mid_event
   c_classifier_paused                the classifier is paused for a reload                   weight_ue_mid_event
   c_network_region_reload            a reload of a network region is taken                   weight_ue_mid_event
   c_table_ue_logged                  a TABLE_UE entry enters the event log                   table_ue_bank_in_force
   c_parameter_region_reload          a reload of region 0 is taken                           table_ue_bank_in_force
   c_queue_ue_logged                  a QUEUE_UE entry enters the event log                   queue_ue_under_traffic
   c_reload_good                      a region reload ends good (``brn_cfg``)                 ue_during_region_reload
   c_reload_failed                    a region reload ends bad (``brn_cfg``)                  test-cfg reload cases
   ================================== ======================================================= ==============================

Meetings on one register or resource
====================================

The register meetings of the interface specification are covered in ``brn_sys``, those
of the configuration engine in ``brn_cfg``, and the one that spans units in ``brn_top``.

.. table:: Register meeting cover points (``brn_sys``)

   ============================== =============================================================
   Point                          Condition
   ============================== =============================================================
   c_irq_clear_meets_set          a W1C write of an IRQ_STATUS bit in the tick the bit is set
   c_read_meets_write             a read and a write of one register in one tick
   c_arm_meets_pps                a TIME_CTRL.ARM write in the tick of a PPS edge
   c_period_len_in_period         a PERIOD_LEN write while a period runs
   c_act_clear_meets_active       an ACT_CLEAR write while a gate is enabled
   c_reboot_while_busy            a REBOOT command while CFG_BUSY
   c_kick_meets_expiry            a WDOG_KICK in the tick the watchdog expires
   c_log_dropped_meets_drop       a LOG_DROPPED write in the tick of a drop
   c_page_write_during_program    a page-buffer write while a PROGRAM runs
   c_upload_command_refused       an upload command written while the engine cannot take it
   c_hk_period_meets_second       an HK_PERIOD write in the tick of a second tick
   c_hk_due_while_pending         a housekeeping packet due while one is pending
   c_pps_jump                     a PPS edge outside the tolerance
   c_time_loaded                  a mission time load taken at a PPS edge
   c_watchdog_expiry              the watchdog expires
   ============================== =============================================================

The engine points follow its table of meeting requests.

.. table:: Engine meeting cover points (``brn_cfg``)

   ============================== =============================================================
   Point                          Condition
   ============================== =============================================================
   c_reboot_queued_while_busy     a ``reboot_req`` pulse while a sequence runs
   c_reload_held                  a reload request held while the engine is busy
   c_reload_meets_command         a reload request taken in the tick an upload command is taken
   c_stage_meets_reboot           a STAGE taken in the tick of a ``reboot_req`` pulse
   c_scrub_meets_page_access      a scrub request waits for a page-buffer access of the same tick
   c_page_access_first_tick       a page-buffer request in the first tick after reset
   c_reset_during_upload          a reset while an upload command runs
   c_swap_cancelled               a SWAP_CANCELLED entry is logged
   c_upload_done                  an UPLOAD_DONE entry is logged
   ============================== =============================================================

The meeting of a boundary with a swap involves two units. The meeting of a RAIL_EN
write with a trip is counted in ``brn_sel``, where the cleared request meets the trip.

.. table:: Meeting cover points across units (``brn_top``)

   ============================== ===================================================================
   Point                          Condition
   ============================== ===================================================================
   c_boundary_takes_swap          a scheduled boundary decided in the tick ``swap_set_valid`` pulses
   ============================== ===================================================================

Packets
=======

Each packet type is counted at its first word on ``m_axis`` (``brn_tlm``).

.. table:: Packet cover points

   ============================== =============================================================
   Point                          Condition
   ============================== =============================================================
   c_packet_histogram             a histogram packet starts
   c_packet_raw_event             a raw-event packet starts
   c_packet_housekeeping          a housekeeping packet starts
   c_packet_event_log             an event-log packet starts
   c_packet_backpressure          a word waits for ``m_axis_tready``
   c_packet_cut_by_reset          a reset inside a packet
   c_housekeeping_skipped         a housekeeping packet is skipped
   ============================== =============================================================

Boot outcomes
=============

The boot outcomes are counted at the event-log port of ``brn_cfg``.

.. table:: Boot cover points

   ============================== =============================================================
   Point                          Condition
   ============================== =============================================================
   c_boot_good_a                  BOOT_GOOD from image A
   c_boot_good_b                  BOOT_GOOD from image B
   c_boot_image_a_bad             IMAGE_BAD for image A
   c_boot_image_b_bad             IMAGE_BAD for image B
   c_boot_safe_mode               SAFE_MODE, both images bad
   c_boot_flash_timeout           FLASH_TIMEOUT, the flash stayed busy
   ============================== =============================================================

Rail states
===========

Every transition of the rail transition table is counted in ``brn_sel`` for any of the
four rails, together with the two causes of a trip and the meeting of a cleared
RAIL_EN with a trip.

.. table:: Rail cover points

   ============================== =============================================================
   Point                          Condition
   ============================== =============================================================
   c_rail_off_to_settle           OFF to SETTLE
   c_rail_settle_to_acquire       SETTLE to ACQUIRE
   c_rail_acquire_to_on           ACQUIRE to ON
   c_rail_mask_end_to_acquire     ON to ACQUIRE at the end of a mask window
   c_rail_trip_to_holdoff         SETTLE, ACQUIRE or ON to HOLDOFF
   c_rail_trip_to_dead            SETTLE, ACQUIRE or ON to DEAD
   c_rail_request_low_to_off      SETTLE, ACQUIRE or ON to OFF
   c_rail_holdoff_to_settle       HOLDOFF to SETTLE (re-power)
   c_rail_holdoff_to_off          HOLDOFF to OFF
   c_rail_dead_to_off             DEAD to OFF (RAIL_CLEAR)
   c_rail_illegal_to_off          state 6 or 7 to OFF
   c_rail_trip_over_threshold     a trip by three over-threshold samples
   c_rail_trip_acquire_refused    a trip by a refused acquisition
   c_rail_en_clear_meets_trip     ``rail_en_req`` low in the tick the rail trips (RAIL_EN write)
   ============================== =============================================================

Anomaly network
===============

The anomaly network is counted at the top level (``brn_top``), where the classifier
link, the anomaly unit and the histogram unit can be seen together. The points of the
link follow the rules of the classifier's anomaly link table.

.. table:: Anomaly link cover points (``brn_top``)

   =================================== ========================================================= ===============================
   Point                               Condition                                                 Cases
   =================================== ========================================================= ===============================
   c_anom_enable_clear                 a classifier pass starts with ``ANOM_ENABLE`` of its      anom_enable_clear
                                       bank clear, so no start is offered
   c_anom_cancel                       a pass is cancelled because its event ended before its    a1_ue_network_row
                                       result was taken
   c_anom_result_taken                 the held result with the pass number of the finishing     flagged_mix_200k
                                       event is used
   =================================== ========================================================= ===============================

The error cases of the anomaly memory and the count of flagged events are listed below.

.. table:: Anomaly error and flag cover points (``brn_top``)

   =================================== ========================================================= ===============================
   Point                               Condition                                                 Cases
   =================================== ========================================================= ===============================
   c_anom_pass_ue_reported             a pass read finds an uncorrectable anomaly row, which     a4_ue_anomaly_row
                                       is reported with ``anom_ue_from_pass`` set
   c_anom_pass_ue_reload_fate          the event of that pass is handed on as RELOAD because     a4_ue_anomaly_row
                                       of its uncorrectable result
   c_anom_scrub_ue_reported            the scrub finds an uncorrectable anomaly row, which is    scrub_ue_anomaly_word
                                       reported with ``anom_ue_from_pass`` clear
   c_anom_corrected_counted            a corrected anomaly row is counted by a pass read or on   corrected_anomaly_word
                                       the scrub response
   c_anom_corrected_written_back       a corrected anomaly row is written back                   corrected_anomaly_word
   c_anom_anomalous_counted            a flagged fate writes ``ANOMALOUS``                       flagged_mix_200k
   =================================== ========================================================= ===============================

The other rules are reached by the unit testbenches, which drive the far side of the
link or the class record themselves, so their points are counted in the unit named in
the table. The top-level upset cases a1_upset_result_valid and a1_upset_pass_number
reach the dropped result and the missing result as well, but they turn assertions off
while the upset passes, and the cover points with them.

.. table:: Anomaly cover points in the units

   =================================== ============= =========================================== =================================
   Point                               Unit          Condition                                   Cases
   =================================== ============= =========================================== =================================
   c_anom_start_refused                ``brn_bnn``   ``m_anom_start_ready`` is low in the pass   test-bnn anom_start_refused
                                                     start tick
   c_anom_older_result_dropped         ``brn_bnn``   a held result that names neither the event  test-bnn anom_older_result_dropped
                                                     in its pass nor the finishing event is
                                                     dropped
   c_anom_result_missing               ``brn_bnn``   a fate is handed on with no result of its   test-bnn anom_result_missing
                                                     pass number (``ANOM_MISSED``)
   c_anom_report_dropped_waiting       ``brn_bnn``   an anomaly report of a usable bank that     test-bnn anom_reports
                                                     already waits for a reload is dropped
   c_anom_result_held_dropped          ``brn_anom``  a result held for 256 ticks is dropped      test-anom stale_results
   c_anom_selected_by_anomaly_prescale ``brn_tlm``   a flagged event is selected by the ANOMALY  test-tlm
                                                     prescale count while its class count does   raw_flagged_class_prescale_zero,
                                                     not select it                               test-top-anom
                                                                                                 a3_class_16_anomaly_1,
                                                                                                 a3_class_16_anomaly_4
   =================================== ============= =========================================== =================================

The case classifier_event_ends_early ends its event by the finish time-out after the
anomaly result was taken, so it sends no cancel. In the case a3_prescale_8 the picks of the ANOMALY count fall on events of even classes,
which their class count selects as well, so it does not reach
c_anom_selected_by_anomaly_prescale. The cases a3_class_16_anomaly_1 and
a3_class_16_anomaly_4 reach it at the top level, because a class prescale of 16 leaves
most flagged events to the ANOMALY count.
