=====================================
Beroun-BNN Design Review Record
=====================================

.. sectnum::

Scope
=====

The plan was reviewed twice before unit design, by reviewers who had only the
requirements and the plan. Each finding below was shown with a concrete failing case.
The tables give the case, its severity, the fix that is now part of the Interface
Specification, and the tests that cover it.

A covering entry names make targets, each followed by a colon and the cases it must
pass where the target runs several cases (``test-hist: guard_late_event,
boundary_full_rate``). Several groups are separated by semicolons, and a case name
that ends in ``*`` stands for every case that starts with it, such as the builds of one
library case at several widths (``fifo_pointer_upset_realigns_*``). A target named without
cases, such as a proof or ``synth-tmr``, covers the finding by its whole run. Text in
parentheses is a note. An entry ``not run:`` followed by a reason names a check that
does not exist yet, and the finding is then listed among the known issues of the README.
The result of every entry is given in the results section at the end.

First review
============

The first review worked through ordinary operation, limits and mode changes, and the
budgets. Its findings are listed below.

.. list-table:: First review findings
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by

   * - R1
     - A trigger stamped just before a boundary is created after it. The half closes early, the late fate lands in a cleared half, and the bank is released while still read.
     - high
     - Half p closes only after a guard of 4,112 ticks, with no slot, tracker or pending count of p, and with created triggers equal to retired fates. The close releases the bank.
     - test-hist: guard_late_event, boundary_full_rate; test-top: boundary_burst, boundary_defer

   * - R2
     - Three hits of one proton in one tick open three events.
     - high
     - Triggers of one tick that join no open event open one event, and a slot opened at tick t is bypassed into the match at t+1.
     - test-coinc: same_tick_one_event, next_tick_joins; test-top: same_tick_triggers

   * - R3
     - Per-tick table reads starve configuration writes and scrub.
     - high
     - Tables read every tick have a read port of their own and a second port for writes and scrub.
     - test-ingress: cfg_write_shadow_bank; test-coinc: cfg_other_bank_during_traffic

   * - R4
     - A header built from the bank at readout names an image loaded after the period ended.
     - medium
     - Source and version are copied into the period's triplicated record at the boundary, and the header uses the copy.
     - test-sys: bank_switch_records; test-top: reboot_flash_timeout

   * - R5
     - Nothing clears a half, and a clear outside the counter pipeline races the scrub write-back.
     - medium
     - Readout is a read-and-clear through the counter pipeline, and a half is free when its last clear retires.
     - test-hist: readout_scrub_race

   * - R6
     - A bank whose flash copy is gone reads a bad word. The classifier pauses for good and histograms stop.
     - high
     - Events of a bank marked bad end as reload pause without a pass.
     - test-bnn: bank_marked_bad

   * - R7
     - A latch-up inside a mask window is taken as the new baseline.
     - high
     - Through mask and settle the reference is the held baseline plus the expected steps, and re-acquisition is accepted only within the tolerance.
     - test-sel: latchup_in_settle_and_acquire, latchup_after_notice_window; test-top-rails: latchup_during_boot

   * - R8
     - A reset during a sector erase makes both images read bad.
     - medium
     - Every flash read sequence polls the status until the part is idle, with a time-out.
     - test-cfg: flash_busy_longer_than_timeout, flash_busy_shorter_than_timeout, reset_during_erase_boots_b, reset_during_program_boots_b; test-top: boot_flash_busy

   * - R9
     - With all slots held, one proton counts three dead-time fates and a lone anticoincidence hit counts one. Up to four such fates in one tick also overrun the counter port.
     - high
     - One overflow tracker applies the rule table to slotless triggers and adds one dead-time count per classify or veto pattern, held as a pending count of its parity.
     - test-coinc: slots_full_tracker; test-hist: forwarding_same_word

   * - R10
     - Rows never written decode as uncorrectable and start reloads that can never clear them.
     - high
     - Every ECC memory writes the zero codeword to every word after reset, before scrub or event processing.
     - test-lib: ecc1p_zero_init_and_no_early_accept_*, ecc2p_zero_init_and_no_early_accept_*; test-bnn: init_and_first_tick

   * - R11
     - A second stage overwrites a staged bank just before the boundary, which then activates a mixed image.
     - high
     - Starting a stage clears the pending swap, only a fully good stage sets it, and the flag is triplicated with bank and parity.
     - test-cfg: reboot_stages_shadow_bank, stage_while_swap_pending; test-sys: bank_switch_records; test-top: reboot_flash_timeout; test-top-rails: latchup_during_swap

   * - R12
     - Threshold bits carried no check bits.
     - high
     - Each network row is four (137,128) codewords and one (72,64) codeword, 620 bits in ten 64-bit macros.
     - test-bnn: weight_ue_mid_event, correctable_upsets

   * - R13
     - The three-trip window compared 32-bit ticks modulo 2^32, and windows over 33.5 s could not be set.
     - medium
     - Intervals of a second or more are counted in second ticks by saturating counters.
     - test-sel: trip_window_long_intervals, trip_window_edge

Second review
=============

The second review read the plan against the requirements again. The cases below held
for the plan.

.. list-table:: Second review findings
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by

   * - S1
     - An upset in the classifier sequencer loses one event, so created and counted triggers never match. The half never closes and every later period is deferred.
     - high
     - A half that has not closed 2^20 unpaused ticks after its guard closes anyway. The difference goes to RELOAD and FLUSHED and is logged.
     - test-hist: close_timeout_flush; test-bnn: fsm_recover

   * - S2
     - A rail's maximum step must cover power-up, so a latch-up during a small channel-enable step stays under the masked limit and becomes the baseline.
     - high
     - Expected steps are programmed per rail turn-on, channel enable and notice. The masked limit and the acceptance use their sum plus a small tolerance.
     - test-sel: small_step_latchup

   * - S3
     - Synthesis merges the three copies of a triplicated register, and no planned check notices.
     - high
     - The copies and the voter carry keep attributes.
     - synth-tmr (every copy and voter of every triplicated register counted in the netlist); test-netlist (single upsets in one copy at a time on the synthesized netlist)

   * - S4
     - An upset in a shaper running sum offsets every later height of that channel until the next setting change.
     - medium
     - The running sums are triplicated with voting. An uncorrectable delay word restarts the channel and flags its triggers settle.
     - test-shaper: running_sum_upset, delay_word_uncorrectable_v_line

   * - S5
     - A bank marked bad just after a swap leaves the other bank's queued events unclassified, and the old period never closes.
     - high
     - After a bank is marked bad its events end as reload pause, and the classifier resumes for the other bank.
     - test-bnn: bank_marked_bad

   * - S6
     - A particle split between the overflow tracker and a freed slot is counted nowhere.
     - medium
     - While its window is open, the tracker takes every trigger that joins no open slot, even when a slot has become free.
     - test-coinc: split_particle

Code review
===========

The reviews of the RTL found the faults below, which the plan did not cover.

.. list-table:: Code review findings
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by

   * - C1
     - One upset in the created or retired trigger count of a half, both plain registers in the histogram unit, keeps that half from closing until the close time-out and changes the flush amount, a telemetered count.
     - high
     - Both counts of each parity are triplicated registers with voters, repaired on the next clock edge. The close rule and the flush use the voted value.
     - test-hist: count_copy_upset (each copy of both counts of both parities); test-top-scrub: hist_count_copy_upset

   * - C2
     - One upset in a shaper pipeline register between the delay memories and the running sums offsets that channel's heights until its next filter restart, which may be months away.
     - medium
     - Every stage register between the delay memories and the running sums has a shadow copy that is compared every tick (the product register a residue check), and only a channel with a mismatch restarts, at its next sample.
     - test-shaper: no_upset_no_restart, upset_each_stage_register

   * - C3
     - The configuration engine's triplicated records are repaired only while its gated clock runs, so two upsets in different copies of one bit between wake-ups change the value.
     - high
     - The long-lived state of the engine is triplicated on the free-running clock and written only in ticks with the gate's enable, so every copy is repaired in every tick.
     - test-cfg: tmr_repair_while_gated, single_state_upset_outvoted

   * - C4
     - An illegal state in one of the engine's state machines can leave an erase or a program half done on the flash, and cuts a 02h command between bytes so that the part programs a partial page.
     - high
     - Every state machine recovers to idle and logs FSM_RECOVER. Chip select rises only inside a byte of a 02h or 20h command, so the part discards it, and filler bytes keep the byte engine running until then.
     - test-cfg: illegal_state_recovers, illegal_upload_state_discards_program, illegal_sequencer_state_discards_program, illegal_reload_state_restarts_reload

   * - C5
     - Several event-log entries lost in one tick by the coincidence, histogram or supervisor unit count as one in LOG_DROPPED.
     - medium
     - Each unit keeps its lost entries in a saturating count and gives one drop pulse a tick until the count is empty.
     - test-coinc, test-hist, test-sel: log_drops_same_tick; test-top-telemetry: log_drops_one_tick

   * - C6
     - The log FIFO is not ready in the first tick after reset, so an entry offered then would be lost.
     - medium
     - A source holds its entry until the FIFO takes it, as the port rule of the telemetry unit requires.
     - test-tlm: log_first_tick_after_reset; test-top-telemetry: log_entry_first_tick

   * - C7
     - RAW_BURST is raised while RAW_EN is 0 and the telemetry clock is gated. The sampler fills its bucket only on a clocked idle tick and dropped its clock request after the first fill, so the bucket kept the reset burst of 16 tokens and sampling started from it. At 200,000 events per second with RAW_BURST 33, 66 raw events were sent where the bucket rule sends 83.
     - medium
     - The sampler keeps its clock request while sampling is off and the bucket was last filled at another burst, so a burst write costs one wake-up tick.
     - test-tlm: raw_burst_raised_while_gated; test-top-anom: flagged_mix_burst_33

   * - C8
     - The classifier decided in the same tick whether it took an anomaly result, from the result's pass number, and sent a time-out cancel only when no result was used, while its anomaly start waited on the live ``bank_usable``. So ``s_anom_result_valid`` and ``s_anom_result_data`` reached ``s_anom_result_ready`` and ``anom_cancel_valid``, and ``bank_usable`` reached ``m_anom_start_valid``, with no register. The link budget of a unit port leaves such a path no time, and the synthesized paths missed it by up to 1.96 ns (1.55 ns once routed).
     - medium
     - The classifier takes each offered result into a one-entry result register, with a ready decoded from registers only, and applies the link rules to the held copy. The time-out cancel looks at the held copy, and the staging decision reads a registered copy of ``bank_usable``.
     - test-bnn: anom_link_outputs_registered, anom_result_window, anom_result_missing, anom_cancel_on_weight_ue; test-top-anom: measure_anom_timing

   * - C9
     - With the registered result of C8, a finish time-out cancel of pass P that meets a cancel of the event in its pass is held back one tick. The result of P could be taken in the time-out tick, so P ended by its taken result and again by the held cancel a tick later, against the rule that only a pass whose result was not taken is cancelled.
     - low
     - The classifier takes no result in the tick of a time-out cancel or of its held copy.
     - formal-anom (the cancel rule fails the induction step without the fix); test-bnn: anom_cancel_on_finish_timeout

   * - C10
     - ``SPI_DIV`` or ``FLASH_TIMEOUT`` is written in the first ticks after initialization, while the boot polls the flash. The engine took the divider at every chip select fall and the time-out at every request, so the rest of the boot ran at SCLK half periods of 1 tick with 10 ticks of chip select high, or polled image B for 65,536 ticks only and ended it with IMAGE_BAD {B, 5} where the reset value reads B once the part is idle.
     - medium
     - The engine takes the reset values of both settings in place of the registers until ``BOOT_DONE`` is set, read from the voted flag. The register file takes both reset values from the shared definitions.
     - test-cfg: spi_div_write_during_boot_0, spi_div_write_during_boot_2, flash_timeout_write_during_boot; test-top: boot_spi_div_write_during_boot, boot_flash_timeout_write_during_boot

   * - C11
     - ``rst_n`` is low for exactly one edge after the boot, or while a flash command runs with SCLK high. The bound properties ``boot_done_kept`` and ``select_with_sclk_low`` compared ``$past`` values from before the reset with the reset values, and fired at the first edge after it, though the engine behaves as specified.
     - low
     - Every checker property whose sampled history reaches back across a reset edge takes a registered copy of ``rst_n`` (as deep as its look-back) into its antecedent, so only the ticks whose look-back crosses a reset are skipped.
     - test-cfg: one_tick_reset_after_boot, one_tick_reset_in_flash_command_with_sclk_high; test-sel: one_tick_reset_with_rails_on; test-top: reset_one_tick_after_boot, reset_one_tick_mid_command

   * - C12
     - A rail's acquisition after a commanded notice is refused, which is a trip. The supervisor took it into the trip window and logged ACQUIRE_FAIL, but counted only over-threshold trips in ``rail_trips``, so housekeeping word 12 read 0 for that rail.
     - medium
     - The trip count takes a trip of either cause.
     - test-sel: trip_count_both_causes, refused_acquisition_meets_rail_en_clear; test-top-rails: refused_acquisition_before_housekeeping, trip_and_refused_acquisition_in_window

   * - C13
     - The gated clocks leave ``brn_sys`` behind its clock tree, three ICG cells and the vote, so they reach a unit 0.5 to 1.4 ns after the free-running clock. The unit constraints timed every clock pin, ``clk_free`` of the configuration engine included, as the one clock with no latency, so no layout bounded the skew on paths between the two clocks of the engine or across a border between a free-running and a gated unit.
     - medium
     - The clock gates sit inside the gated units, and ``brn_sys`` drives no clock. Every unit's clock tree starts at its free clock pin (``clk_free`` in a gated unit), so the layout times the gate path as part of that tree, together with the paths between the free and gated clocks of the configuration engine. Every port delay is given against the clock at the pins of ``brn_top``, and the unit constraints give each unit one free clock at its clock pin with no source latency. ``make gate-latency`` checks the clock pin of every unit in ``brn_top`` against the constraints and times the clock tree of each routed gated unit at both corners.
     - gate-latency; pnr-table; test-top-upset: clock_gates_follow_requests

Upset review
============

A review of the scrub, upload and telemetry work, and an audit of every control register
that is neither triplicated nor rewritten for each event, found the faults below. The
audit's result is the table of long-lived control state in the Interface Specification.

.. list-table:: Upset review findings
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by

   * - U1
     - One upset in the scrub sequencer's waiting flag while no request is outstanding, or in its kind to a code of no memory (10 to 15), stops every later scrub pass, so upsets pile up in every memory.
     - high
     - The sequencer state is triplicated. An illegal kind or word restarts the walk, and a response missing 16 ticks after its request is given up, so a pass ends within the bound of the scrub section.
     - test-scrub: upset_each_copy_of_each_register, illegal_kind_*, word_past_end_of_kind, lost_responses; test-top-robust: scrub_sequencer_upset_mid_pass, scrub_sequencer_upset_between_passes, scrub_walk_restart, scrub_response_timeout

   * - U2
     - Every event reads a network row with one single-bit upset until the scrub reaches it, so ``MEM_ERR5`` counts that one upset up to some 20,000 times in one pass at 400,000 events/s.
     - medium
     - A corrected functional read writes the word back through the scrub write-back slot, and only the read that takes the slot is counted. A functional write to the word cancels the write-back.
     - test-lib: ecc1p_upset_read_many_times_flagged_once_*, ecc1p_read_meets_scrub_flagged_once_*, ecc1p_random_upsets_flagged_once_*, ecc1p_read_writeback_cancelled_by_write_*, ecc2p_upset_read_many_times_flagged_once_*, ecc2p_read_meets_scrub_flagged_once_*, ecc2p_random_upsets_flagged_once_*, ecc2p_read_writeback_cancelled_by_write_*, table_upset_read_every_tick_counted_once, table_two_memories_counted_once_each, table_read_meets_scrub_counted_once, table_writeback_cancelled_by_write, table_random_upsets_counted_once; test-bnn: netmem_upset_read_many_times_counted_once, netmem_random_upsets_counted_once; test-hist: counter_upset_counted_once; test-top-robust: one_count_per_upset_200k; test-top-scrub: scrub_single_in_use_words, scrub_single_shadow_words

   * - U3
     - The shaper heal restarts every channel once per scrub pass, so each channel loses up to 10 us of triggers to reload pause in every pass although nothing was upset.
     - medium
     - The heal acts only on a detected stage upset (row C2), so no trigger is lost when nothing was upset.
     - test-shaper: no_upset_no_restart, upset_each_stage_register; test-top-robust: shaper_heal_no_upset, shaper_stage_upsets

   * - U4
     - A flip of the system unit's page-read flag, or an answer of the page buffer lost in the configuration engine, holds the AXI4-Lite read channel for ever.
     - high
     - The flag is triplicated, and a page-buffer access ends with SLVERR 255 ticks after its execution tick.
     - test-sys: page_buffer_timeout, tmr_upsets; test-top-robust: page_buffer_read_timeout, bus_write_state_illegal; test-top-recovery: bus_read_state_illegal, bus_ready_all_copies_cleared

   * - U5
     - A flip of an activity counter, the activity tick count or the held write address or data of the system unit leaves a count wrong until cleared, or turns a register write into a command.
     - medium
     - These registers are triplicated.
     - test-sys: tmr_upsets, clock_gates_activity

   * - U6
     - An upset moves a coincidence slot into LOOKUP outside the close pipeline. The slot never gets a decision, its half never closes and histogram packets stop.
     - high
     - A slot in LOOKUP for a third tick returns to WAIT and logs FSM_RECOVER.
     - test-coinc: lookup_lost_recovers; test-top-robust: coinc_slot_lookup_lost

   * - U7
     - An upset in the slot age order forms a cycle among requesting slots, so the close, output and join arbiters grant nothing and every slot stays busy.
     - high
     - The age order is kept as one register per slot pair, and the grant falls back to the lowest request when age gives none.
     - test-coinc: age_order_cycle_drains; test-top-recovery: coinc_age_order_cycle

   * - U8
     - An upset moves the telemetry packetizer into a histogram packet with no readout behind it, so it waits for ever and the AXI4-Stream output stops.
     - high
     - After 1,024 ticks without a word to load the packet is closed with its CRC word and FSM_RECOVER is logged. The packet number is triplicated.
     - test-tlm: counters_never_come_recover, sequence_upsets_voted; test-top-recovery: tlm_packet_without_source

   * - U9
     - An upset in the SPI byte engine or the flash sequencer during a read of image B turns it into an erase, or moves an erase or program into B's slot. An upset in the upload stepping leaves the engine waiting with chip select low, so reloads wait for ever. An upset in the parser writes a wrong table word behind a good region CRC.
     - high
     - The byte engine, the sequencer control, the upload stepping and the parser control are triplicated.
     - test-cfg: control_upsets_during_boot, program_with_control_upsets; test-top-robust: single_copy_control_upsets

   * - U10
     - An upset in a classifier queue pointer or count loses or repeats queue entries for good. An upset in the staging state or the finish entry holds every later event.
     - high
     - Pointers and count are triplicated. Staging gives up after 4 ticks and the finish entry after 256 ticks, with FSM_RECOVER, and the event ends as reload pause.
     - test-bnn: control_upsets_recover; test-top-robust: classifier_finish_flag_upset, classifier_and_close_idle_states

   * - U11
     - An upset of the classifier's outstanding-reload flag or bad mark pauses the classifier for good.
     - high
     - The reload requests, regions and bad marks are kept in one triplicated word.
     - test-top-upset: upset_tmr_copies

   * - U12
     - An upset enters the histogram close sequencer's clear state without a clear, and packets stop. An upset of the active or closing half closes the wrong half.
     - high
     - The clear state gives up after 16 ticks with FSM_RECOVER, and the half flags are triplicated.
     - test-hist: close_control_upsets; test-top-robust: classifier_and_close_idle_states

   * - U13
     - A response of the threshold memory lost to an upset leaves the feature unit waiting for ever.
     - high
     - The compare step gives up after 16 ticks.
     - test-feat: compare_timeout; test-top-recovery: feat_thermo_reading_lost

   * - U14
     - An upset of a FIFO pointer or count misorders, loses or repeats words for good in every later transfer (event log, classifier fates, histogram readout).
     - medium
     - Both pointers return to slot 0 whenever the FIFO empties.
     - test-lib: fifo_upset_realigned_when_empty_*, fifo_pointer_upset_realigns_*; test-top-recovery: tlm_log_pointer_realign

   * - U15
     - A lost pending-restart bit or capture open flag of a shaper lane leaves a channel's sums wrong for good or a trigger without a result. The lane's result queue count and pointers can disagree for good.
     - medium
     - The pending mask and the open flags are triplicated, and the lane's result queue is the shared FIFO with its pointers and count triplicated.
     - test-shaper: capture_and_queue_upsets; test-top-recovery: shaper_capture_limit, shaper_pileup_gap_limit, shaper_settings_compare

   * - U16
     - The classifier queue is full and the oldest entry's meta word is uncorrectable. An arrival in the tick after its pop refills that entry before its response, so the reload-pause fate goes to the new arrival's half and bank.
     - medium
     - The bank and parity of an entry are read in the pop tick with its data words.
     - test-bnn: queue_meta_ue_refill

   * - U17
     - An upset clears the registered not-full flag of a shaper lane's result queue in a tick with a push. The lane ignores ``s_ready`` because the queue cannot overflow, so the results of that sample are lost and their triggers never answered.
     - medium
     - With TMR the shared FIFO triplicates its not-full flag as well, and the shaper's queue uses TMR.
     - test-lib: fifo_tmr_copy_upset_masked_*; test-shaper: capture_and_queue_upsets

   * - U18
     - The byte engine, the sequencer control, the parser, the upload stepping and the state registers of the configuration engine are triplicated on its gated clock. A copy upset while the engine is idle is repaired only when the gate next opens, at the next boundary or when the scrub pass reaches the page buffer, and a second upset in another copy of the same bit before then changes the value. An idle byte engine can then pull chip select low or start a command, and a sequencer address or opcode can change.
     - high
     - Every triplicated register of the engine is clocked by the free-running clock and takes a new value only in ticks with the gate's enable, so each copy is repaired in the next tick. This moves 756 flops to the free-running clock.
     - test-cfg: upsets_repaired_while_gated; test-top-upset: cfg_upsets_while_gated

   * - U19
     - One upset in the histogram close sequencer state adds or loses one packet, and a lost packet loses the counts of a whole period. An upset of the close timer can take the close time-out early and flush a half that would have closed normally.
     - high
     - The close state, the close timer and the flush flag are triplicated, with the voters in front of the next-state logic. The illegal-state recovery and the clear time-out remain for upsets in two copies.
     - test-hist: close_state_copy_upsets; test-top-upset: hist_close_state_upsets_200k

   * - U20
     - A histogram packet cut short by the telemetry source time-out still sets HIST_READY, although the ground gets no histogram from it. A packet that the packetizer enters by an upset from idle carries the time stamp of the packet before it.
     - medium
     - A packet closed by the source time-out gives no hist_sent pulse, so HIST_READY is not set. The time flag is cleared in every idle tick, so words 2 and 3 always hold the first offer of the packet's own word 0.
     - test-tlm: counters_never_come_recover, counter_index_upset_cut_short; test-top-upset: hist_packet_cut_short

   * - U21
     - One upset in the slot number of the coincidence close pipeline decides another slot or none. The slot left without a decision is recovered by the lookup time-out and closed again, so its event creates two triggers. An upset in the presented event slot or fate frees a second slot or moves a fate to another counter, and one in the tracker's open or record flag adds or loses a tracker trigger.
     - high
     - The valid, tracker flag, slot number and parity of both close stages, the created trigger with its parity and dead-time flag, the presented event slot and fate, the tracker reload counts and the tracker's open flag, record flag and record parity are triplicated registers with voters.
     - test-coinc: close_slot_upsets, output_register_upsets, tracker_control_upsets

   * - U22
     - The histogram proof assumed that a boundary finds its half free in the boundary tick itself. The flag was always low in that tick, so the proof never saw a boundary, and the swap, guard and close paths were proved only in runs without one.
     - medium
     - The assumption asks for the half to be free in the decision tick, as the period scheduler requires, and the free flag is built from registered state. Both proof tasks pass with boundaries possible.
     - formal-hist; formal-period

   * - U23
     - The registered error reports of the units and of the two-bank tables, the flags of the counter pipeline and both stages of the scrub count pipeline were single registers rewritten every tick. One upset there added or removed the detections of one tick in ``MEM_ERRk`` and ``SCRUB_STATUS``, which only a reset clears. An upset in a table's map of counted uncorrectable words counted such a word twice or not at all.
     - medium
     - Every unit and table registers its counts in the shared error report primitive, two triplicated registers written every tick (in the configuration engine on the free-running clock, in its gated ticks). The counter pipeline flags, the table's counted map and both stages of the scrub count pipeline are triplicated registers written every tick. No client registers its scrub response flags.
     - test-lib: err_report_upset_one_copy, err_report_hold_upset_repaired, table_report_and_map_copy_upsets; test-scrub: upset_each_copy_of_count_stages; test-top-upset: error_report_upsets, cfg_upsets_while_gated

   * - U24
     - The readout index, flush step and flush amount of the histogram close are single registers held through a readout or a flush. One upset in the index during a readout repeats or skips counters in the packet, and a skipped counter keeps its count into the next packet of that half. One upset in the flush step or amount adds the flushed triggers to the wrong counter or adds a wrong number, and the ``CLOSE_FLUSH`` entry carries it.
     - high
     - The three registers are triplicated with voters in front of the next-state logic and the outputs, which keep their timing.
     - test-hist: close_field_copy_upsets; test-top-upset: hist_close_state_upsets_200k

   * - U25
     - The triplicated registers of the classifier, histogram and telemetry units run on gated clocks, so a copy upset while the unit is idle is repaired only when its gate next opens. Without a bound on that wait, a second upset in another copy of the same bit would change the value.
     - medium
     - Each of these gates opens while the scrub unit has a request pending for the unit's memory, so a copy is repaired at the latest by the end of the next scrub pass. Two upsets in different copies of one register within one pass interval are the stated limit. The feature unit holds no triplicated register.
     - test-top-upset: gated_copies_repaired_by_scrub

   * - U26
     - One upset in the coincidence tracker's tag closes its window early or late or moves it to the other half. One in the tracker or record pattern, the record bank or the rule index of a tracker close picks another rule. Each adds or loses one dead-time trigger or counts it in the other half.
     - medium
     - The tracker's tag, pattern and bad-table flag, the record's pattern, bank and bad-table flag and the rule index of both close stages are triplicated registers with voters. The bank and event flags of the close stages stay single, because an upset there changes only the fate of one trigger in its own half.
     - test-coinc: tracker_field_upsets, tracker_record_upsets, close_index_upsets; test-top-upset: coinc_tracker_field_upsets

   * - U27
     - An upset of a clock-gate enable latch while clk is high and the gate closed gives the gated unit an extra rising edge in mid-period, while its inputs may be changing or already carry the next tick's request, so a transfer can be taken twice or a register can capture an unsettled value. An upset of an open gate's latch cuts the high phase short.
     - high
     - Each clock gate holds its enable in three latches (three ICG cells in the synthesis version) loaded from the same enable, and gclk is the majority of the three gated clocks. The majority is positive unate, so it gives no glitch while the copies switch together, and an upset copy is outvoted until it is reloaded in the next low phase.
     - test-lib: clock_gate_latch_upsets; test-top-upset: clock_gate_latch_upsets

   * - U28
     - The housekeeping snapshot was held in plain flops from the start of its packet until each word was loaded, so one upset changed the copy of a count that the packet carried.
     - medium
     - Each snapshot word is held with its own SECDED check bits. The words move to the front as they are sent, and the two front words are decoded, so the corrected word is registered a tick ahead and the packet keeps its timing. This adds 305 flops (check bits and the word register) where triplication would add 2,496 flops and 1,248 voters, and the shift replaces the 39-way word select. Two upsets in one word still give one wrong word, as the telemetry section specifies.
     - test-tlm: hk_snapshot_upsets; test-top-telemetry: housekeeping_snapshot_upsets

   * - U29
     - A parameter word reported uncorrectable while a region 0 reload of its bank was accepted and running started no new reload. The running reload may already have rewritten the word before the new upset, so the word stayed failed until the next scrub pass, up to one scrub revisit. A failed INGRESS word keeps its channel from counting singles and triggers for that time, and a failed WINDOW word changes how events are grouped. A row failed by a pass that was running when its bank paused also replaced a waiting region 0 request with its own region, with the same result, and a held report let its bank resume for one tick, in which an event could start a pass.
     - high
     - A waiting region 0 reload, or one whose request is not yet accepted, still covers the report, and so does the tick of acceptance. A report from the tick after acceptance up to and including the tick of the close is held and asks for region 0 when the reload closes good. A row that takes a waiting region 0 request holds the parameter report in the same way, and a held report keeps its bank paused. A report of a word that the running reload had not yet reached costs one further region 0 reload, and the held reports of a bank are one flag, so the reloads cannot repeat without a new failed word.
     - test-bnn: param_ue_region0_ticks, param_ue_displaced_by_row, param_ue_reload, param_ue_held, disabled_and_table_errors; test-top-scrub: window_ue_during_region0_reload

   * - U30
     - The bound classifier checker failed every network row read of a paused bank. A pass that was running when a parameter report or a scrub row report paused its bank keeps reading its rows, as the classifier section specifies, so any such report stopped a correct run although no count changed. No test paused a bank during a pass.
     - medium
     - The checker takes a pass to start in the tick before its row 0 request and fails the pass if its bank was paused in that tick. A read of a paused bank is allowed only as the next row of a pass that started before the pause, up to row 135 or the first row of that pass that fails ECC.
     - test-bnn: pause_during_pass

   * - U31
     - One upset of the initialization done flag of ``brn_ecc_ram_1p``, ``brn_ecc_ram_2p`` or ``brn_row_mem`` restarts the zero pass over a loaded memory. Every word is overwritten with the zero codeword, which decodes without an error, so weights, thresholds or counts are lost unreported, and requests are refused while the pass runs.
     - high
     - The flag is a triplicated register (``u_init_done``) whose copies reload from the vote every tick. An upset of one copy is repaired in the next tick, and the pass runs only after reset.
     - test-lib: ecc1p_init_done_upset_keeps_words_*, ecc2p_init_done_upset_keeps_words_*; test-bnn: netmem_init_done_upset_keeps_rows

Anomaly network review
======================

The anomaly network was reviewed before its design by one reviewer who had only the
requirements, the plan and the specification of release 1.0. Each finding was shown
with a concrete failing case and fixed in the plan before the specification of the
anomaly unit was written.

.. list-table:: Anomaly network review findings
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by

   * - A1
     - An event reads an uncorrectable network row and ends as reload pause while its anomaly pass runs on. Nothing takes that result, so every later event takes the result of the event before it, ANOMALOUS stays 0, a failed anomaly word reaches no reload and the held result keeps the anomaly gate on. A sequencer recovery or one upset of the result valid starts the same state, and a classifier that waited for the anomaly unit would deadlock with it.
     - high
     - Starts and results carry a 3-bit pass number. The classifier cancels the pass of an event that ends early, drops results older than its event, never waits for the anomaly unit and expects a result only for a start it sent. The anomaly unit drops a result held 256 ticks, and an uncorrectable report stands even when its result is dropped.
     - test-anom: cancel_every_tick, cancel_held_results, stale_results, uncorrectable_words; test-bnn: anom_cancel_on_weight_ue, anom_cancel_on_finish_timeout, anom_cancel_on_recovery, anom_older_result_dropped, anom_result_missing; test-top-anom: a1_ue_network_row, a1_upset_result_valid, a1_upset_pass_number, classifier_event_ends_early

   * - A2
     - Rail 0 off for good masks channels 0 to 5. A proton through F2 and B1 then has E0 at 0 and E4 and E5 shifted, but only the hit bits leave the care mask, so about 13 bits differ on every event and every later event is flagged.
     - medium
     - The care mask leaves out the levels of every energy sum that includes a masked channel (E0 to E5 by their channels) and the hit bit of each masked channel, taken from the channel mask in the tick the feature unit starts the event.
     - test-feat: active_mask_of_accept_tick; test-bnn: anom_start_tick_and_data; test-top-anom: a2_rails_off

   * - A3
     - Fe events at class prescale 1 and ANOMALY prescale 8, all flagged. With the ANOMALY prescale used instead of the class one, one in eight is sent instead of all, and an ANOMALY prescale of 0 sends no flagged event at all.
     - medium
     - A flagged event is selected when its class (or ambiguous) prescale or the ANOMALY prescale selects it, both counts advance, and one token test applies.
     - test-tlm: raw_flagged_class_prescale_one, raw_flagged_both_counts_advance, raw_flagged_class_prescale_zero, raw_flagged_one_token_test; test-top-anom: a3_prescale_8, a3_prescale_0, a3_class_16_anomaly_1, a3_class_16_anomaly_4

   * - A4
     - An uncorrectable anomaly row reported only with the in-order result pauses the bank about 140 ticks late, after the next event of that bank has started. That event reads the same bad row, ends as reload pause although it was queued, and can start a second reload of the same region.
     - low
     - The anomaly unit reports the bank and row in the tick after the decode, apart from the result, and the classifier pauses the bank with a request for region 18 + row / 8. A report of a bank whose reload already waits or runs is dropped.
     - test-anom: uncorrectable_words; test-bnn: anom_reports; test-top-anom: a4_ue_anomaly_row

Results
=======

The covering runs were made on the RTL named below. A finding counts as covered only
when every target and case of its entry passed.

.. include:: review_results.rst
