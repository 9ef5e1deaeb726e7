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
- Tests: `tb_scrub scrub_pass_timing`, `weight_ue_mid_event`,
  `counter_ue_during_readout` (`tb_scrub` runs with `+names=build/top/tb_scrub/names.txt`).
