# Top-level failing cases

Each case below is a failure seen by the top-level testbench, written as the stimulus,
the value that the reference model or the specification gives, and the value seen. The
named test reproduces it with `build/top/tb_top/tb_top +verilator+rand+reset+2
+verilator+seed+1 +seed=1 NAME` (or `tb_upset` for the public-access cases). A case stays
listed until its test passes.

## Parameter table word found uncorrectable by the scrub

- Stimulus: with traffic paused, two bits flipped in one word of bank 0 (in force) of the
  SHAPER, WINDOW, RULE, GAIN, THERMO or CLASSIFIER table before a scrub pass.
- Expected: the scrub reports the word uncorrectable, the classifier pauses bank 0 and
  requests region 0, the engine reads region 0 again from image A, the word is rewritten
  and the classifier resumes (`STATUS.PAUSED` low).
- Seen: the word is reported and counted, but region 0 is not read again from the flash
  and `STATUS.PAUSED` stays set.
- Test: `tb_scrub table_ue_bank_in_force`; the INGRESS word of `ingress_ue_bank_in_force`
  gives the same missing read.

## One detection too many in the coincidence and network counts

- Stimulus: a single upset (and, in the second case, a double upset) in a WINDOW or RULE
  word of the shadow bank before a pass; two uncorrectable network rows, the second
  found during the reload that the first one started.
- Expected: `MEM_ERR2` and `SCRUB_STATUS` count one detection per reading of the word by
  the rules of the scrub section; `MEM_ERR5` counts two uncorrectable detections.
- Seen: `MEM_ERR2` one above the model in both cases; `MEM_ERR5` and the `SCRUB_UE`
  entries three instead of two. Not yet analysed whether a second functional read of
  the word or the model's reading of the counting rule is wrong.
- Tests: `tb_scrub scrub_single_shadow_words`, `scrub_double_shadow_words`,
  `ue_during_region_reload`.

## Uncorrectable queue reads under traffic

- Stimulus: two bits flipped in queue feature words at 300,000 events/s.
- Expected (by the case): at least three uncorrectable queue reads in `MEM_ERR6`.
- Seen: two. The two events that met the bad words end as RELOAD and nothing is lost;
  whether the case's bound of three is right is not yet analysed.
- Test: `tb_scrub queue_ue_under_traffic`.

## Reset in the middle of a scrub pass

- Stimulus: reset in the middle of a scrub pass, then an access offered in the first
  tick after the reset ends.
- Expected (by the case): the access is offered in the first tick after reset and the
  following periods give packets equal to the model.
- Seen: the offer is recorded two ticks after the epoch origin and no packet is
  compared. Not yet analysed whether the case or the design is wrong.
- Test: `tb_scrub reset_mid_pass`.

## Upload meetings at the top level

- Stimulus: a page-buffer write while a PROGRAM reads the buffer; a STAGE arranged to end
  in the tick of a scheduled boundary; a STAGE written in the tick of a watchdog REBOOT.
- Expected (by the cases): the write completes within 5,000 ticks; the swap is set in
  the boundary tick; the STAGE write is answered OKAY.
- Seen: the write is not completed within 5,000 ticks; the swap is set 4 ticks after the
  arranged tick; the STAGE write is answered SLVERR. None is analysed yet, so it is open
  whether the cases or the design must change.
- Tests: `tb_upload upload_buffer_write_during_program`, `upload_boundary_at_stage_end`,
  `upload_stage_and_reboot_same_tick`.

## Event-log entries lost with the log FIFO full

- Stimulus: traffic off and `m_axis` held low. Forty single `FSM_RECOVER` entries from the
  coincidence unit, 20 ticks apart, fill the log FIFO. Then, twice with one tick between,
  every coincidence slot, the histogram close sequencer and the classifier row sequencer
  are given an illegal state through public access in the same tick, which raises
  36 entries.
- Expected: `LOG_DROPPED` reads 8 after the fill and 44 after the two bursts, because the
  FIFO holds 32 entries and every entry that is lost counts once, however many are lost
  in one tick.
- Seen: 8 after the fill, 14 after the bursts. The coincidence unit gave one drop pulse
  for the 31 entries it lost in the two burst ticks. The 32 kept entries and the
  `LOG_OVERFLOW` entry after them are as specified.
- Test: `tb_telemetry log_drops_one_tick`.

## Timing details the reference model assumes

The dead-time rules of the reference model follow the Coincidence and Classifier
sections and the unit details of the coincidence and classifier units. The details
below are not fixed by the specification, but they decide whether a trigger near a
slot or queue edge ends as dead time. The model takes the values in the table.

| Detail | Value taken by the model |
|---|---|
| Queue entry freed by the head moving to the staging registers | counts as taken for an arrival in the same tick, free from the next tick |
| Tick in which the head moves to the staging registers | one tick after its own arrival when the unit is idle, otherwise the tick in which the staged event starts its pass (the tick before its row 0) |
| Arrival of a lone record to its row 0 | 8 ticks, from the 156-tick lone-event latency less 148 ticks from row 0 to the class record |
| Fate link of the coincidence unit | one fate every two ticks, with no further wait for the histogram arbiter |
| Event link to the feature unit | taken again `max(14, N + 7)` ticks after the previous transfer, record at the classifier `N + 20` ticks (15 for `N = 0`) after the transfer |
| Shaper results behind others of the same lane | one tick later per result ahead, in the order the model produces them |
