# Top-level failing cases

Each case below is a failure seen by the top-level testbench, written as the stimulus,
the value that the reference model or the specification gives, and the value seen. The
named test reproduces it with `build/top/tb_top/tb_top +verilator+rand+reset+2
+verilator+seed+1 +seed=1 NAME` (or `tb_upset` for the public-access cases). A case stays
listed until its test passes.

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

## Shaper heal timing the reference model assumes

The model restarts a shaper channel only when a test reports a compared stage register
upset (Self-heal rules of the shaper section), never at a scrub pass start. A register of
stage `a + X` that differs from its shadow in tick `t` holds the sample that reached the
lane in tick `t - X`, which was on the ADC port in tick `t - X - 4` (ingress latency 4).
A data register flags the channel of that sample, a select register all four channels of
the lane. Each flagged channel restarts at its first sample on the ADC port in tick
`t - 4` or later. A SCRUB_PERIOD write counts for the pass start decision from the second
tick after the later of its address and data handshakes, as the bus timing of the system
section gives.

## Upset recovery cases

The cases of `tb_robust` (target `test-top-robust`) inject upsets through public access
and take every expected value from the reference model or from the bounds of the
specification. Each case boots image A once and runs at SCRUB_PERIOD 1.

| Case | Stimulus | Checks |
|---|---|---|
| `scrub_sequencer_upset_mid_pass` | SCRUB_PERIOD 1, 50,000 events/s, one copy of each of the nine triplicated sequencer registers of the scrub unit, once one bit and once every bit, three upsets of different registers in each running pass | every pass visits every word once in order, starts where the model's schedule puts it and stays within the pass bound, SCRUB_PASS_TICKS and SCRUB_PASSES equal the pass ports, no scrub FSM_RECOVER, no SCRUB_SLOW, no error count, every packet equal to the model |
| `scrub_sequencer_upset_between_passes` | as above, three upsets 9,000 ticks or more before each pass start | as above |
| `one_count_per_upset_200k` | 200,000 events/s, one single-bit upset in network row 5, counter TRIGGER and an INGRESS word of the bank in force, planted after a pass end | each MEM_ERRk and SCRUB_STATUS rise by the model's count (one per repaired word), each word clean again by the second pass end, every packet equal to the model |
| `shaper_heal_no_upset` | 100,000 events/s, six scrub passes at SCRUB_PERIOD 1 | RELOAD 0 in every packet, every packet equal to the model (no heal at pass starts) |
| `shaper_stage_upsets` | one bit of a data and a select register of each compared stage (a+4 to a+10) of lane 1 and of two shadow registers, each in a quiet stretch, particles on the lane 40 and 3,000 ticks later | every packet equal to the model, which restarts the flagged channels at the specified samples, and at least one reload pause per upset |
| `scrub_walk_restart` | all copies of the walk kind set to 10 and 12, and of the walk word to 4,000, mid-pass while not waiting, and the kind once between passes | pass start kept, pass ends within 90,412 ticks of the upset, three FSM_RECOVER 0x208 entries, pass registers equal to the ports, no error count, scrub port protocol clean after the recoveries (a monitor attached then, because the first one saw the request withdrawn in the forced tick), every packet equal to the model |
| `scrub_response_timeout` | the page-buffer scrub response cleared in its tick | one FSM_RECOVER 0x108, the pass and the next one end, pass registers equal to the ports, no error count |
| `bus_write_state_illegal` | all copies of the bus write channel state set to 5, 6 and 7 | three FSM_RECOVER 0x100 entries, writes and reads answered afterwards |
| `page_buffer_read_timeout` | all copies of the page-read issued flag set in the execution tick of a PAGE_BUFFER read | SLVERR with data 0 no earlier than 256 ticks after execution, the next read OKAY with the written word |
| `coinc_slot_lookup_lost` | 100,000 events/s, three times a coincidence slot in WAIT forced to LOOKUP | one FSM_RECOVER entry of unit 7 per forced slot, every packet equal to the model |
| `single_copy_control_upsets` | every bit of one copy of the flash engine, flash sequencer and upload stepping registers during the boot, then of the packet number, both drop counts, the activity tick count and the bus ready flag | boot result as predicted, no FSM_RECOVER, packet numbers continuous, every packet equal to the model |
| `classifier_and_close_idle_states` | twice, the classifier fetch state forced to 2 while idle with the queue empty, and the histogram close state forced to 7 while idle | both back to idle within 8 and 20 ticks, two FSM_RECOVER entries each of units 4 and 3, every packet equal to the model |
| `classifier_finish_flag_upset` | the classifier finish flag inverted while an event waits for its argmax | against the model, RELOAD one higher and one class bin one lower, nothing else, one FSM_RECOVER entry of unit 4 |
