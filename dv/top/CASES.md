# Top-level failing cases

Each case below is a failure seen by the top-level testbench, written as the stimulus,
the value that the reference model or the specification gives, and the value seen. The
named test reproduces it with `build/top/tb_top/tb_top +verilator+rand+reset+2
+verilator+seed+1 +seed=1 NAME` (or `tb_upset` for the public-access cases). A case stays
listed until its test passes.

## Timing details of the reference model

The dead-time rules of the reference model follow the Coincidence and Classifier
sections and the unit details of the coincidence and classifier units. The details
below decide whether a trigger near a slot or queue edge ends as dead time, and in which
order raw events are taken. Each is given with the section of the Interface
Specification that the model follows, or with the difference listed below.

| Detail | Value taken by the model | Source |
|---|---|---|
| Queue entry read from the head | taken for an arrival in the tick of the read, free from the next tick | section 15.8.2 (Event flow), table Queue and staging timing |
| Tick of the head read | the tick after the record's transfer when the staging registers are empty, otherwise the tick of row 0 of the event that left them | sections 15.8.2 (Event flow) and 15.8.3 (Pass) |
| Lone record to its row 0 | 7 ticks, 6 from the head read | section 15.8.2 (Event flow) |
| Event ending without a pass (ENABLE 0) | next head read 6 ticks after its own | section 15.8.2 (Event flow) |
| Shaper results behind others of the same lane | one tick later per result ahead, in sample order, an ended capture ahead of the new result of the same sample | sections 15.3.2 (Pipeline), 15.3.8 (Capture and pile-up) and 15.3.9 (Result queue) |
| Event link of the coincidence unit | the oldest decided event is held until the feature unit takes it, and the next one is chosen in that tick | section 15.4.7 (Outputs) |
| Order of raw events | order of the event link transfers | section 10.1 (Raw events) |
| Fate link of the coincidence unit | one fate every two ticks, with no further wait for the histogram arbiter | differs from the design, see below |
| Event link to the feature unit | taken again `max(14, N + 7)` ticks after the previous transfer, record at the classifier `N + 20` ticks (15 for `N = 0`) after the transfer | section 15.7.2 (Processing) for a lone event, differs from the design for a short event behind another, see below |
| Classifier pause during a region reload | not modelled | model limit, see below |
| Anomaly result of an event | every event whose classifier pass starts with ANOM_ENABLE set gets its score and flag, so no ANOM_MISSED, cancel or uncorrectable anomaly row is predicted | model limit, Interface Specification, Anomaly network, and classifier details, Anomaly link |

### Differences between the model and the design

These were found by reading the RTL. The feature unit case was also run on the unit
testbench. No top-level case reproduces them yet, so each stays listed here until the
model follows the design or the specification fixes the timing.

| Case | Stimulus | Model | Design |
|---|---|---|---|
| Fate link wait | two fates of the coincidence unit in a row while the histogram arbiter grants a pending count, a classifier fate, the scrub or a readout | the second fate is taken 2 ticks after the first, and its slot is free from the next tick | the first fate waits in the histogram unit's hold register until its grant (up to 16 ticks, section 15.9.4), so the second is taken later. With all 16 slots busy, a trigger in that gap goes to the overflow tracker and ends as DEADTIME, where the model gives it a slot |
| Short event behind another | two events back to back on the event link, the first with 14 gained channels (hits on channels 0 to 13) and the second with none (channels 14 and 15 only), or two with 1 gained channel each | 14 then 0: the second is taken 21 ticks after the first and its record is at the classifier 15 ticks after its transfer. 1 then 1: the second is taken 14 ticks after the first and its record comes 21 ticks after its transfer | 14 then 0: taken 21 ticks after the first, record 27 ticks after its transfer, 12 ticks later than the model. 1 then 1: taken 8 ticks after the first, so its slot is free 6 ticks before the model's, and its record comes 27 ticks after its transfer, the same tick as the model's. The unit takes an event in the tick after it hands the previous one to its second stage, 13 ticks before that record, and its records are at least 14 ticks apart |
| Classifier pause | an uncorrectable network row, CLASSIFIER word or parameter word pauses a bank while events are queued | the queue keeps starting one pass every 143 ticks, and an arrival that finds 16 entries ends as DEADTIME | the staged event of the paused bank waits and holds every event behind it. An arrival that finds 16 entries while the pause lasts ends as RELOAD, and after the pause the queue drains later than the model's |

A test disagrees with the model on the first two cases only when the timing moves a
trigger across a slot or queue edge, that is when all 16 slots are busy or the queue
holds 16 events. It disagrees on the third whenever the queue reaches 16 entries while
a bank is paused or before the events held by the pause have left it. The pause lasts
from the uncorrectable read to the end of the region reload, whose length the model
would have to take from the configuration engine's flash timing, so it is not modelled.

## Shaper heal timing of the reference model

The model restarts a shaper channel only when a test reports a compared stage register
upset, never at a scrub pass start (section 15.3.1, the shaper does not use the pass
start). A register of stage `a + X` that differs from its shadow in tick `t` holds the
sample that reached the lane in tick `t - X` (section 15.3.7, rule 1), which was on the
ADC port in tick `t - X - 4` (section 15.2.2, Timing). A data register flags the
channel of that sample and a select register all four channels of the lane (rules 1 and
2). Each flagged channel restarts at its first sample that reaches the lane in tick `t`
or later (rule 4), which is on the ADC port in tick `t - 4` or later. A SCRUB_PERIOD
write counts for the pass start decision from the third tick after the later of its
address and data handshakes, because the register shows it two ticks after that
handshake (section 15.1.2, Bus slave) and the scrub unit applies a change from the
tick after (section 15.11.4, Pass order and pacing).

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
| `scrub_walk_restart` | all copies of the walk kind set to 11 and 14, and of the walk word to 4,000, mid-pass while not waiting, and the kind once between passes | pass start kept, pass ends within 100,780 ticks of the upset, three FSM_RECOVER 0x208 entries, pass registers equal to the ports, no error count, scrub port protocol clean after the recoveries (a monitor attached then, because the first one saw the request withdrawn in the forced tick), every packet equal to the model |
| `scrub_response_timeout` | the page-buffer scrub response cleared in its tick | one FSM_RECOVER 0x108, the pass and the next one end, pass registers equal to the ports, no error count |
| `bus_write_state_illegal` | all copies of the bus write channel state set to 5, 6 and 7 | three FSM_RECOVER 0x100 entries, writes and reads answered afterwards |
| `page_buffer_read_timeout` | all copies of the page-read issued flag set in the execution tick of a PAGE_BUFFER read | SLVERR with data 0 no earlier than 256 ticks after execution, the next read OKAY with the written word |
| `coinc_slot_lookup_lost` | 100,000 events/s, three times a coincidence slot in WAIT forced to LOOKUP | one FSM_RECOVER entry of unit 7 per forced slot, every packet equal to the model |
| `single_copy_control_upsets` | every bit of one copy of the flash engine, flash sequencer and upload stepping registers during the boot, then of the packet number, both drop counts, the activity tick count and the bus ready flag | boot result as predicted, no FSM_RECOVER, packet numbers continuous, every packet equal to the model |
| `classifier_and_close_idle_states` | twice, the classifier fetch state forced to 2 while idle with the queue empty, and the histogram close state forced to 7 while idle | both back to idle within 8 and 20 ticks, two FSM_RECOVER entries each of units 4 and 3, every packet equal to the model |
| `classifier_finish_flag_upset` | the classifier finish flag inverted while an event waits for its argmax | against the model, RELOAD one higher and one class bin one lower, nothing else, one FSM_RECOVER entry of unit 4 |

## Gated clock cases

Each gated unit holds its own clock gate (`u_gate` of the feature, classifier,
histogram, telemetry, configuration and anomaly units, gates 0 to 5 in that order).
The testbenches take the instance of a gate from `gate_instance` in `brn_bench.h`. The
case below runs in `tb_upset` (target `test-top-upset`) and compares each gated clock
with the request that brn_top forms for its gate.

| Case | Stimulus | Checks |
|---|---|---|
| `clock_gates_follow_requests` | reset, settings writes and boot of image A with the anomaly network on, then two periods at 20,000 events/s | in every tick each gated clock is low in the low phase, and high in the high phase exactly when its bit of `gate_request` at brn_top was high in the low phase before or `rst_n` was low, every gate opens from closed and closes again after the boot, no `.gclk` name outside the six gates, every packet equal to the model |

## Anomaly network cases

The cases of `tb_anom` (target `test-top-anom`) boot image A with a network whose
decoder is tied to the encoder, and a threshold taken from an offline run of the
generator through the model so that the given share of events is flagged. The sink
never stalls, so a raw event is dropped only by the token bucket. Every case compares
every histogram packet with the model and every raw record (event fields, heights,
score and flag) with the model's sent outcome of the same trigger time. PPS edges are
16,000 ticks apart, and 24,000 in the network row, rail and prescale cases, whose counts
are thin.

| Case | Stimulus | Checks |
|---|---|---|
| `flagged_mix_200k` | 200,000 events/s, about half flagged, prescale 1 for every class, ambiguous and ANOMALY, RAW_BURST 16 | more than 20 flagged and 20 unflagged records, some drops, RAW_SENT_TOTAL and RAW_DROPPED_TOTAL equal to the model, no ANOM_MISSED |
| `flagged_mix_burst_33` | as above with RAW_BURST 33 | as above |
| `onnx_cross_check` | 100,000 events/s, about 40 % flagged | more than 40 records, whose features are rebuilt from their heights and hit masks and scored by onnxruntime as plus-or-minus-one MatMuls with thresholds and a masked XOR count, every score and flag equal |
| `a1_ue_network_row` | 20,000 events/s, two bits of network row 40 flipped in the tick an event reads row 0 | one WEIGHT_UE 40, one region reload, the event as RELOAD and its record missing, every other record and count equal to the model, more than 5 flagged records, no ANOM_MISSED |
| `a1_upset_result_valid` | the result valid register of the anomaly unit set with the particles paused, assertions off for 1,500 ticks | ANOM_MISSED only inside the window, every count but ANOMALOUS equal to the model, ANOMALOUS lower by at most the ANOM_MISSED entries, records in the window either equal or with score and flag 0 |
| `a1_upset_pass_number` | bit 2 of the pass number flipped while a pass reads anomaly row 10 | as above |
| `a2_rails_off` | 50,000 events/s, three latch-ups of rail 0 and then of rail 1, each rail DEAD | LATCHUP_MASK of both rails, no model event hits a dead channel, more than 30 events after rail 0 went off and fewer flagged than without the care mask, more than 100 records equal to the model |
| `a3_prescale_8` | Fe-like particles through the four inner layers every 2,000 ticks, prescale 1 for even classes and 0 for odd ones, ANOMALY prescale 8 | at least 4 flagged odd-class events and 3 picks by the ANOMALY count, every odd-class record flagged and their number equal to the model, token drops and the totals equal to the model |
| `a3_prescale_0` | as above with ANOMALY prescale 0 | no odd-class record |
| `a3_class_16_anomaly_1` | 150,000 events/s, about half flagged, prescale 16 for every class and for ambiguous events, ANOMALY prescale 1, RAW_RATE 40,000 and RAW_BURST 4 | at least 10 records of events that the model selects by the ANOMALY count alone (the class counts alone would not), each flagged and their number equal to the model, no record missing, RAW_SENT_TOTAL and RAW_DROPPED_TOTAL equal to the model, no ANOM_MISSED |
| `a3_class_16_anomaly_4` | as above with ANOMALY prescale 4 | at least 3 such records, at least 3 flagged events selected by neither count, as above |
| `a4_ue_anomaly_row` | two bits of anomaly row 20 flipped when a pass reads row 0 | one WEIGHT_UE with bit 9 and row 20, one reload of the region of row 20 in bank 0 within 200 ticks of the failed read, no row 0 of bank 0 read from 8 ticks after the failed read until the reload ends, the event as RELOAD |
| `scrub_ue_anomaly_word` | SCRUB_PERIOD 1, two bits of anomaly row 45 flipped with the particles paused | one SCRUB_UE of kind 10 and row 45, no WEIGHT_UE, MEM_ERR10 uncorrectable count one higher, one reload of the region of row 45, the word clean afterwards |
| `corrected_anomaly_word` | SCRUB_PERIOD 1, one bit of anomaly row 5 flipped | MEM_ERR10 and SCRUB_STATUS corrected counts one higher, the word clean afterwards, no WEIGHT_UE, no record changed |
| `anom_enable_clear` | 100,000 events/s, ANOM_ENABLE clear | SEL_ANOMALY and SCRUB_PASSES unchanged while events run, more than 30 records, every score and flag 0, ANOMALOUS 0 in every packet |
| `swap_anomaly_networks` | REBOOT of an image with another network and threshold, swapped in at a boundary | more than 2 events on either side that the two networks flag differently, every record scored by the network of its period and carrying that image's version |
| `reset_mid_anomaly_pass` | a reset while a pass reads anomaly row 30, then a second boot | two epochs, the second equal to a fresh model, more than 5 flagged records, no ANOM_MISSED |
| `classifier_event_ends_early` | the classifier finish flag inverted while an event waits for its argmax | one FSM_RECOVER of unit 4, the event as RELOAD and its record missing, no ANOM_MISSED |
| `measure_anom_timing` | 12 lone events 4,000 ticks apart, then 200 events 40 ticks apart | lone transfer to m_cls 156 ticks, anomaly pass start to result 71 ticks, at least 8 of each, row 0 to row 0 of back-to-back passes 143 ticks in more than 50 pairs, the pass under load at most 143 ticks over more than 50 passes |

`flagged_mix_burst_33` found that a RAW_BURST written while sampling was off and the
telemetry clock gated never reached the bucket, so sampling started at the reset burst
of 16 tokens (66 records sent and 32 dropped where the model sent 83 and dropped 15).
The sampler now requests its clock until the bucket is filled at the present burst,
and the case passes.

The model gives every event whose classifier pass starts with ANOM_ENABLE set its score
and flag. It predicts no ANOM_MISSED entry, no cancel and no uncorrectable anomaly
row. These are checked by the expectations of the cases themselves, which are taken
from the Anomaly network section of the Interface Specification and the Anomaly link
subsection of the classifier details: the one event that an error ends is excused
from the record comparison and moved from its class bin to RELOAD, and after an upset
of the anomaly unit a flag may be lost only inside the upset window.

## Latch-up supervisor cases

The two cases below of `tb_rails` (target `test-top-rails`) start from one shared boot
in which both images are bad, so the safe set is active a few thousand ticks after
reset. They set RAIL_SETTLE and RAIL_MASK_TIME to 16 samples, RAIL_HOLDOFF to 1 ms and
RAIL_ON_STEP to 600 codes, power all four rails and run the sense model without noise,
so that a powered rail reads 600 in every sample. The supervisor model
(`dv/model/brn_model_rails.h`) follows the latch-up supervisor details of the Interface
Specification tick by tick from the sense samples, the RAIL_EN write, the notices and
the second ticks. It predicts the rail words 6 to 12 of every housekeeping packet, the
supervisor's log entries in order and every edge of `rail_en`. The first rise of each
rail may lie up to 6 ticks from the model's, because the model places the RAIL_EN write
two ticks after its handshake. Every other edge must fall on the model's tick.

| Case | Stimulus | Checks |
|---|---|---|
| `refused_acquisition_before_housekeeping` | rail 2 ON, RAIL_NOTICE of 96 codes (3 x RAIL_TOL) with no load behind it, then HK_PERIOD 1 and a PPS edge while the rail holds off | housekeeping words 6 to 12 equal to the model (word 12 first), one ACQUIRE_FAIL with the mean 600, rail 2 in HOLDOFF, no RAIL_OFF interrupt, `rail_en` edges and histogram packets equal to the model |
| `trip_and_refused_acquisition_in_window` | a latch-up of rail 1, the re-powered rail accepted, then a notice of 96 codes, a housekeeping packet, the re-power that is refused again and a second housekeeping packet | trips 2 and then 3 in byte 1 of word 12, the third trip inside RAIL_WINDOW turns the rail off for good (ACQUIRE_FAIL and RAIL_PERM_OFF, LATCHUP_MASK 0x0FC0, RAIL_OFF interrupt), words 6 to 12, log entries, edges and histogram packets equal to the model |
