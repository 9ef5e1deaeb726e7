=====================================
Beroun-BNN Design Review Record
=====================================

.. sectnum::

Scope
=====

The plan was reviewed twice before unit design, by reviewers who had only the
requirements and the plan. Each finding below was shown with a concrete failing case.
The tables give the case, its severity, the fix that is now part of the Interface
Specification, and the tests that cover it (make target and test case). A covering entry
marked "not run" names a check that does not exist yet; the case is listed among the
known issues of the README.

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
     - With all slots held, one proton counts three dead-time fates and a lone anticoincidence hit counts one.
     - high
     - One overflow tracker applies the rule table to slotless triggers and adds one dead-time count per classify or veto pattern.
     - test-coinc: slots_full_tracker

   * - R10
     - Rows never written decode as uncorrectable and start reloads that can never clear them.
     - high
     - Every ECC memory writes the zero codeword to every word after reset, before scrub or event processing.
     - test-lib: ecc1p_w64, ecc2p_w32; test-bnn: init_and_first_tick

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

The first review of the RTL found the faults below, which the plan did not cover.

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
     - Every channel restarts its filter once per scrub pass, at a quiet sample or at the 256th sample after the pass start, so an offset lasts at most one pass interval plus 256 samples.
     - test-shaper: self_heal; test-top-scrub: shaper_pipeline_upset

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

