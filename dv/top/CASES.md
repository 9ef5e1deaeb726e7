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

The heal request of the Self-heal rules applies to samples that arrive at the lane from
two ticks before `scrub_pass_pulse`, which with the ingress latency of 4 ticks is every
sample on the ADC port from 6 ticks before the pass start. In the pass measurements at
SCRUB_PERIOD 2 the heal signal of each lane was high in the first four ticks after every
pass start that was checked, once for each channel that was quiet, which agrees with
that edge. The details below are not fixed by the specification. For the first two the
measurements do not show which value the design takes.

| Detail | Value taken by the model |
|---|---|
| Distance from the last trigger that counts as quiet | more than `l + 1` samples, counted from the trigger sample (the first quiet sample is `nt + l + 2`) |
| First of the 256 samples before a forced heal | the first sample that takes the request, which can arrive at the lane up to two ticks before the pulse |
| Tick from which a SCRUB_PERIOD write counts for the start decision | the tick in which the write is accepted on the register bus |

The last detail fails `tb_scrub measure_scrub_pass_200k` (SCRUB_PERIOD 2, seed 1). The
design starts every pass after the write 2 ticks later than the model (340,930 against
340,928, then every 131,072 ticks). At the pass of 996,290 the model's earlier heal edge
reaches the sample of channel 3 on the port at 996,283, which is quiet, so the model heals
it there and flags the trigger on its next sample (996,287) settle. The design heals the
channel later, and the event of period 5 is CLASS11 in the packet where the model gives
RELOAD.

## Upset recovery cases

The cases of `tb_robust` (target `test-top-robust`) inject upsets through public access
and take every expected value from the reference model. A pass start that the model's
schedule did not predict is accepted only inside the window from an upset to the end of
its recovery bound; the model then follows the start seen at the ports.

| Case | Stimulus | Checks |
|---|---|---|
| `scrub_sequencer_upset_mid_pass` | SCRUB_PERIOD 1, 50,000 events/s, two single-bit upsets in each pass sequencer register of the scrub unit, each in a running pass | a full pass starts and ends within the recovery bound of each upset, SCRUB_PASS_TICKS and SCRUB_PASSES equal the pass ports, passes one period apart afterwards, no error count, every packet equal to the model |
| `scrub_sequencer_upset_between_passes` | as above, each upset 9,000 ticks or more before the next pass start | as above |
| `one_count_per_upset_200k` | 200,000 events/s, one single-bit upset in network row 5, counter TRIGGER and an INGRESS word of the bank in force, planted after a pass end | each MEM_ERRk and SCRUB_STATUS rise by the model's detections, each word clean again by the second pass end, every packet equal to the model |
| `shaper_heal_no_upset` | 100,000 events/s, eight scrub passes at SCRUB_PERIOD 1 | RELOAD 0 in every packet, every packet equal to the model |
