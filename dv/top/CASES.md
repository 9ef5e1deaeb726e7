# Top-level failing cases

Each case below is a failure seen by the top-level testbench, written as the stimulus,
the value that the reference model or the specification gives, and the value seen. The
named test reproduces it with `build/top/tb_top/tb_top +verilator+rand+reset+2
+verilator+seed+1 +seed=1 NAME` (or `tb_upset` for the public-access cases). A case stays
listed until its test passes.

## Scrub registers missing from the register file

- Stimulus: read `SCRUB_PERIOD` (0x138) after reset, write it with 1, read `MEM_ERR5`
  and `MEM_ERR7` (0x124, 0x12C) after an uncorrectable network row and counter word.
- Expected: `SCRUB_PERIOD` reads 32 and takes 1 to 40; `MEM_ERR5` and `MEM_ERR7` read
  1 in bits 31:16 (one functional detection each).
- Seen: `SCRUB_PERIOD` reads 0 and the write is not taken, so the cases run at the
  reset period; `MEM_ERR5` and `MEM_ERR7` read 0. The rest of both cases passes: the
  event moves to RELOAD, region 13 is read again and the row repaired, and the counter
  is flagged invalid with `COUNTER_UE` {half, 61}.
  With two bits planted in queue feature words at 300,000 events/s, the two events that
  met them end as RELOAD (two `QUEUE_UE` entries, RELOAD two above the model, nothing
  lost), but `MEM_ERR6` reads 0 where it should count those two reads.
- Tests: `tb_scrub scrub_pass_timing`, `weight_ue_mid_event`,
  `counter_ue_during_readout`, `queue_ue_under_traffic` (`tb_scrub` runs with
  `+names=build/top/tb_scrub/names.txt`).

## PRESCALE table and page buffer left out of the scrub pass

- Stimulus: one bit flipped in PRESCALE word 35 (bank 1, word 3) a few thousand ticks
  before a pass starts, with no particle and no boundary until the pass has ended.
- Expected: every kind is visited in the pass (`CLIENT_EN` is all ones in the product),
  so the word is corrected, written back and logged as `SCRUB_CE` {word 35, kind 8}.
- Seen: the word keeps its flipped bit and no `SCRUB_CE` entry of kind 8 is logged. The
  page buffer (kind 9) has no memory in this build, so its word could not be planted.
- Test: `tb_scrub scrub_single_shadow_words`.

## INGRESS scrub words logged under another map

- Stimulus: one bit flipped in the INGRESS THRESH word of lane 2, bank 1, slot 1, and in
  the timing word of lane 1, bank 1, slot 2, before a pass.
- Expected: by the scrub map of the ingress section (`16 l + 8 t + w`), `SCRUB_CE` with
  words 37 and 30 of kind 0.
- Seen: neither entry; the words are corrected and written back, so the scrub reaches
  them under other addresses. The scrub unit section gives a different map (`w[5]`
  memory, `w[4:3]` lane), which yields 21 and 46, so one of the two sections must change.
  The feature and shaper maps of the two sections differ in the same way.
- Test: `tb_scrub scrub_single_shadow_words`.
No case is open.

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
