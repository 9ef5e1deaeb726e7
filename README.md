# Beroun-BNN

Beroun-BNN is the radiation-tolerant event processor of a space-weather particle
spectrometer. It takes sixteen 14-bit detector channels of a silicon telescope through
trapezoidal shapers and coincidence logic into a 128-256-128-32 binarized neural
network, and counts every trigger in one of 32 species-and-energy classes or in a named
counter. A second binarized network, a 128-32-128 autoencoder, flags events unlike its
training set, and flagged events are counted once more and sampled for telemetry at
their own prescale. It also supervises four front-end power rails against latch-up and boots its
configuration from SPI flash. The RTL is Verilog-2005 with bound SystemVerilog checkers,
for one 64 MHz clock on IHP SG13G2.

```
 adc_data ─► brn_ingress ─► brn_shaper ─► brn_coinc ─► brn_feat ─► brn_bnn ─► brn_hist ─► brn_tlm ─► m_axis
 adc_frame   baseline,      4 lanes,      16 slots,    gain,        16-event   2 halves x  packets,
             fast trigger   trapezoid,    overflow     log code,    queue,     64 counters CRC-32,
                 │          pile-up       tracker,     thermometer  3 layers,  read-and-   event log
                 │                        rule table                argmax     clear
                 │                                                  ▲   │
                 │                                          result  │   │ start, cancel
                 │                                                  │   ▼
                 │                                                 brn_anom  128-32-128 autoencoder,
                 │                                                           care mask, score, flag
                 └──────── singles ───────────────────────────────────────────►│
 spi_* ◄──► brn_cfg   boot A, else B, else safe set; banks; configuration write bus to every table
 sense_* ─► brn_sel   four rails: trip, hold-off, repower, permanent off ─► rail_en, chan_en
           brn_scrub paced pass over every SECDED memory, error counts per memory kind
 s_axil_* ◄─► brn_sys triplicated registers, time and PPS, periods, watchdog, activity counters
```

## Status

Main holds release 1.0 and the first later feature of the requirements, the anomaly
network: the twelfth unit `brn_anom` beside the classifier, with its changes to the
feature, classifier, histogram, telemetry, configuration, scrub and system units,
image format version 2 and the register map of format 1.1. It runs in every top-level
test and has top-level tests of its own against the reference model, and its link to
the classifier is proved (`make formal-anom`).

This version also repairs four faults that a review of that RTL found (design review
record, findings C10 to C13). The boot runs at the reset values of `SPI_DIV` and
`FLASH_TIMEOUT` whatever is written to them before `BOOT_DONE`. No bound checker
fires after a reset of one tick. The housekeeping trip count counts refused
acquisitions. The clock gates sit inside the six gated units, so each unit's clock
tree starts at the free-running clock at its own pin and its layout times the gate
path with the rest of the tree. The supervisor's
baseline step is now formed in one sum, because the change of the trip count moved
the synthesized rail state to -0.18 ns, and the two forms are proved equal
(`make formal-baseline-step`).

On the RTL of this README, `make synth` (every unit and `brn_top` proved equal),
`synth-tmr`, `test-netlist`, `test-netlist-x`, `port-paths`, a plain `make pnr` of all
twelve units with `pnr-table`, `port-paths-routed`, `gate-latency`,
`measure-activity`, `measure-activity-raw` and `.ci/run` on a clean clone (lint, elab,
formal, test, mutants and coverage) were run, and their rows below are marked "this
RTL". Every unit's layout meets setup and hold at both corners, with every net routed,
no router DRC and every routed netlist proved equal to its RTL. Rows marked "repaired
RTL" were measured after the other repairs but with the clock gates still in
`brn_sys`, and were not run again: `sel-railoff`, whose unit did not change. Rows
marked "new RTL" were measured on the anomaly network's RTL before the repairs and
were not run again. The repairs change what those runs see only where they write
`SPI_DIV` or `FLASH_TIMEOUT` during a boot, which none does, in the trip count and in
the place of the clock gates, which keep their enables and edges. The baseline step
gives the same values, and a guarded checker property skips only the ticks whose
look-back crosses a reset. `make review-results` was not run on this RTL, so
`doc/review_results.rst` gives the results of the anomaly network's RTL and has no
entry for C10 to C13. `measure-loss`, `measure-loss-swaps` and `measure-stress` were
not run on the anomaly network's RTL either, so their rows give the release 1.0
figures, and the release of this version is not named yet (known issues).

Release 1.0 had every feature of the first release. Apart from
the effect of one upset on the item passing a register rewritten for every item, which
the specification gives unit by unit, the known issues below hold no data corruption,
lost count or hang under one upset at a time. For the release every target behind a figure of this README was run again on the
release RTL: `make synth`, `synth-tmr`, `test-netlist`, `test-netlist-x`, `pnr-UNIT`
for all eleven units with `pnr-table`, `port-paths`, `port-paths-routed`,
`measure-loss`, `measure-loss-swaps`, `measure-stress` (seeds 1, 2 and 3),
`measure-activity`, `measure-activity-raw`, `measure-scrub`, `measure-stage`,
`shaper-accuracy`, `sel-railoff`, and `.ci/run` on clean clones (lint, elab, formal,
test, mutants and coverage). `make review-results` then gave the result of every
covering test of the design review record (`doc/review_results.rst`). Not run for the
release: a layout of `brn_top` as a whole, which is laid out unit by unit, so the glue
cells of `brn_top` are not laid out.

## Features

- One 64 MHz clock and one synchronous active-low reset; every ECC memory is cleared to
  the zero codeword after reset.
- Four interleaved ADC streams, per-channel baseline held during pulses, difference-filter
  fast trigger with re-arm hysteresis and hold.
- Four time-shared trapezoidal shapers with pole-zero correction (rise 0.5 to 4 us, flat
  top 0.25 to 2 us), flat-top peak capture, pile-up inspection, triplicated running sums.
- Coincidence assembly in 16 slots with same-tick grouping, a slotless overflow tracker
  and a rule table indexed by the layer pattern.
- 128-bit thermometer feature vector; 512 XNOR-popcount lanes; argmax with tie rule and
  margin test; network rows protected as four (137,128) and one (72,64) SECDED codewords.
- Ping-pong 32-bit counters in SECDED memory with a read-modify-write pipeline,
  read-and-clear readout and a half-closing rule that loses no event at a boundary.
- Histogram, raw-event, housekeeping and event-log packets on AXI4-Stream with CRC-32.
  Raw events are selected by a per-class prescale from the image and a token bucket,
  and every outcome is counted in the event's half. AXI4-Lite register file in
  self-correcting triplicated registers, with upload commands and the page buffer
  passed to the configuration engine.
- Boot from SPI NOR image A with fallback to image B and a rates-only safe mode; reboot
  into the shadow bank for the next boundary; region reload after an uncorrectable
  network word.
- Uploads of image A through a SECDED page buffer with sector erase, page program and
  flash CRC commands, and a stage into the shadow bank that swaps at the next boundary.
- Latch-up supervisor with expected-step masking of commanded load steps and permanent
  rail-off; all of its state triplicated.
- Background scrub sequencer over ten memory kinds with paced passes, pass timing, a
  slow-pass flag and saturating error counts per kind, in triplicated state with a
  response time-out and a walk restart. A corrected functional read writes its word
  back, so each single-bit upset is counted once.
- Every long-lived control register is triplicated, recovers from an illegal state or
  ends its wait by a time-out (table of long-lived control state in the specification).
  This includes the control of the coincidence close pipeline and overflow tracker, the
  histogram close with its readout and flush fields, the shaper's result queues, the
  error reports of every unit and the count stages of the scrub unit. The configuration
  engine's copies run on the free-running clock, so they are repaired while its gate is
  closed. The shaper compares its filter stages with shadow copies and restarts only a
  channel whose stages were upset.
- Each gated unit holds its own clock gate on the free-running clock, so its clock
  tree starts at its own pin like that of every other unit. The gate holds its enable
  in three latches and votes the three gated clocks, so one upset latch adds or
  removes no clock edge. The housekeeping snapshot
  carries SECDED check bits per word while its packet is sent.
- A parameter word that fails while the region 0 reload of its bank runs is held, and
  region 0 is reloaded again once that reload closes, so no failed word waits for the
  next scrub pass.
- Every unit drives its outputs to other units from registers, apart from the ready of
  a handshake and the clock requests, so each unit is laid out and timed on its own.
- Anomaly network (`brn_anom`): a 128-32-128 binarized autoencoder on every classified
  event of a bank with `ANOM_ENABLE` set, one 128-bit row a tick through its own XNOR
  and popcount lanes, about 70 ticks a pass beside the classifier's 143. The score is
  the count of differing feature bits under a care mask that leaves out every bit a
  masked channel forces or shifts, and an event is flagged at `ANOM_THRESH` or above.
  Starts, results and cancels carry pass numbers, the classifier never waits for the
  unit, and a result held 256 ticks is dropped. A flagged event counts in `ANOMALOUS`
  (counter 58) beside its class, and raw events are selected by the class or the
  ANOMALY prescale. The anomaly memory (two banks of 64 rows as one (137,128) and one
  (72,64) codeword each) is scrubbed as memory kind 10, reloaded by region (regions 18
  to 25 of the image) and reports an uncorrectable row in the tick after its decode.
- The initialization flag of every ECC memory primitive is triplicated, so one upset
  never restarts the zero pass over a loaded memory.

The specification is `doc/interface.rst` (it includes the unit sections in `doc/spec/`).
The test plan with its coverage gates and cover points is `doc/test_plan.rst`.
The design review record is `doc/design_review.rst`. The C register header is
`sw/include/brn_regs.h`. The commands of the team's synthesis, layout, simulator and
equivalence tools are kept in `tools/` (see `tools/README.rst`).

## Building and testing

```
make test     # unit and top-level tests: the test command
make lint     # Verilator -Wall and slang on every shipped file list
make elab     # synthesis elaboration check: no latch, loop, undriven or multiply driven net
make formal   # formal proofs, including the equivalence proofs of mutants
make mutants  # planted one-line faults against their catching tests
make coverage # line, branch and cover-point coverage of the last make test run
make synth    # full-size synthesis at 64 MHz, slow corner, proved equal to the RTL (outside CI)
make pnr      # synthesis, then layout of each unit at 64 MHz, routed netlists proved equal (outside CI)
make pnr-table      # one row per unit from the layout reports (part of make pnr)
make port-paths     # paths from a unit input to a unit output with no register (outside CI)
make port-paths-routed # the same on the routed netlists of make pnr, with extracted wires (outside CI)
make gate-latency   # clock pins of the units in brn_top, clock trees of the routed gated units (outside CI)
make test-netlist-x # synthesized netlist from unknown state: control outputs in and after reset (outside CI)
make synth-tmr      # copies and voters of every triplicated register in the netlist
make test-netlist   # netlist top-level test with upsets in triplicated copies (outside CI)
make measure-top  # loss, stress and activity measurements at the top level (outside CI)
make measure-scrub  # scrub pass time at 200,000 and 400,000 events/s, activity with the scrub on (outside CI)
make measure-stage         # stage of a full image at the reset value of SPI_DIV (outside CI)
make measure-activity-raw  # activity at 1,000 events/s with raw events and housekeeping on (outside CI)
make sim-TARGET     # a test target under the team simulator instead of Verilator (outside CI)
make test-fixtures  # image builder and parser against the reference image (part of make test)
make check-spec     # RTL, register headers and system model against the specification (part of make test)
make format-check   # Verible format check of every RTL file, one file at a time
make record-run-TARGET # run TARGET and keep its log and exit status in build/results/run (outside CI)
make review-results # result of every covering target and case of the design review record (outside CI)
```

Each top-level target runs the cases listed in its file in `dv/tests/cases/`, one name
a line. The test summary fails a listed case that printed no PASS or FAIL line. The
top-level testbenches link one of two models in `build/top/model/` instead of
verilating `brn_top` each. The plain model makes no signal public. The public model
makes public only the signals that the testbenches reach by name, listed in
`dv/top/public.vlt`, and only those they write are writable. It runs at about half
the speed of the plain model. A case that looks up a design signal that the model does
not make public fails.

The anomaly, telemetry and upload testbenches are linked against both models (for
example `tb_anom` and `tb_anom_plain`). Their targets list the cases that reach a
design signal by name in a second file, `TARGET-public.txt`, and the others in
`TARGET.txt`. The cases of `TARGET.txt` run first on the plain model, which
`make TARGET-plain` also does alone, and the cases of `TARGET-public.txt` follow on
the public model. The log and status of the target cover both, in that order. Make
stops if a case is listed in both files. The other top-level testbenches link the
one model that all their cases need.

A top-level case declares the boot it starts from: the options that decide the state at
the end of the boot (images and their faults, channel mask, control, period length,
flash busy time, anomaly settings, monitors attached from reset). The testbench runs
the listed cases itself, `TOP_JOBS` processes at once. It boots once for every key that
two or more cases share, and forks each of those cases from the booted process. The
forked case reseeds its random sources from its own seed and then applies the options
that act only after the boot (event rate, sink backpressure, cycle budget). Images of a
shared boot are drawn from a seed of the boot key, so a case run alone starts from the
same images. Checks made in the boot count in every case that starts from it. Every
other case runs in a fresh process and boots itself. A case still stops after 1,200 s,
less the wall time of the boot it shares. Each case log names its shared boot with the
boot's processor seconds, and the target log gives each shared boot's seconds once.

`dv/tests/fixtures/` holds a reference configuration image and its field values, both
written by `gen_image.py` from the image layout of the interface specification.
`make test-fixtures` checks that the generator still writes the committed files, and
that the image builder and parser of the testbenches read every field, rebuild the same
bytes and report each header, region and image fault as the boot does.

`make check-spec` reads the top-level port table, the register map and the field, opcode
and code tables of the interface specification, and fails on any table line it cannot
parse. It compares them with the ports of `brn_top`, the address constants, decode,
read fields and range checks of `brn_sys`, the shared definitions, the register header,
the testbench register header and the register map of the system model. The register
header test of `test-sys` and the case `register_reset_values` of `test-top` take their
expected values from tables that `scripts/gen_reg_table.py` writes into the build
folder from the same parse.

`make review-results` reads the "Covered by" entry of every row of the design review
record and looks up each named target and case in the results that make test, make
formal, the measurement targets and `make record-run-TARGET` left in the build folder.
It runs nothing itself, so it is run after those, with the targets outside CI (such as
`synth-tmr` and `test-netlist`) recorded through `make record-run-TARGET`. It writes
`doc/review_results.rst`, which the record includes, and fails if an entry cannot be
parsed or if a named case failed, was not found or was recorded before the last RTL change.

The formal proofs, their cuts and depths are described in `dv/formal/proofs.rst`.

`.ci/run` installs the packages the project uses (Debian packages and a Python virtual
environment with numpy, onnx and onnxruntime) and runs lint, elab, formal, test with
mutants beside it, and coverage. The unit-test models carry line, branch and
cover-point counters and the two `brn_top` models cover-point counters only, so one run
of the suite serves both test and coverage. The mutant run takes a test's passing
result of the same sources as its baseline.

### CI time

The project aims at half an hour for CI on eight cores and at 8,000 processor seconds,
so that a two-core machine finishes inside CI's two-hour limit. `.ci/run` prints the
wall and processor seconds (user and system, of every process it waited for) of each
step and of the whole run, and the test summary gives the processor seconds of each
target, in all and in its cases, and the cases of most processor time. The figures
below come from clean clones with an empty HOME and an empty compiler cache.

| Run | Tree | Wall seconds | Processor seconds | Result |
|---|---|---|---|---|
| Eight cores, nothing else running | this version | 1,206 | 8,699 | passed |
| Eight cores, nothing else running | this version, before the sharing of the activity sampler, a telemetry bench loop and the timing scripts' library reading | 1,053 | 7,398 | passed |
| Eight cores, nothing else running, an earlier run | this version, before the clock gates moved into the gated units | 783 | 5,509 | passed |
| Two cores (`taskset -c 0,1`), beside the layout runs, an earlier run | this version, before the clock gates moved, the proof of the baseline step and the layout setting of `brn_hist` | 3,034 | 5,940 | passed |
| Eight cores, nothing else running | anomaly network, before the repairs | 1,080 | 5,665 | passed but for one case and the coverage gate, both mended before it landed |
| Eight cores, nothing else running | release 1.0, another machine | 1,151 | 7,563 | passed |

The run of this version meets the aim of half an hour (1,206 s on eight cores) but
misses the aim of 8,000 processor seconds with 8,699 (known issues). At that figure a
two-core machine would take about 73 minutes, inside CI's two-hour limit; the run was
not repeated on two cores. It passed lint, elab, formal (10 of 10 targets), `make test`
with 726 passed and none failed, the mutants with 45 killed, 3 equivalent and 2
waived, and coverage with 99.19 % of lines, 98.02 % of branches and 87 of 87 cover
points.

The two runs of this version in the first rows differ in three commits that changed
no RTL, no case and no build flag: the telemetry unit bench shares one loop, the two
activity measurements (which run outside CI) share their sampler, and two timing
scripts (outside CI) share their reading of the cell libraries. The targets that they do not touch took 10 to 30 % more processor time in the
second run (`test-lib` 182 and 214 s, `test-top` 722 and 811 s, in all), so the
difference is the machine's. The case `reboot_spi_div_15` of `test-top` took 156 and
177 processor seconds in the two runs and 142 s alone on the idle machine, built from
the same tree. The rise from 5,509 processor seconds in the earlier run comes from
the speed of the machine too, not from the RTL: that case, built from this RTL and
from the RTL before the clock gates moved and run alone side by side, took 153 and
158 processor seconds, and the cases of `test-shaper`, whose RTL did not change,
took 84 s in the run of this version against 50 s in the earlier run.

The steps of the run of this version are given below. The mutant run builds its
mutants beside `make test`, so the two overlap in wall time.

| Step | Wall seconds | Processor seconds |
|---|---|---|
| packages | 17 | 18 |
| lint | 18 | 64 |
| elab | 2 | 1 |
| formal | 47 | 235 |
| test (beside the mutants) | 1,119 | 6,509 |
| mutants (beside the test) | 635 | 1,869 |
| coverage | 3 | 3 |
| total | 1,206 | 8,699 |

Processor seconds of `make test` in that run, by target: in all (builds, shared boots
and cases) and in the cases alone. A model shared by several targets is built by the
first target that needs it, which is the reason for the larger build of
`test-top-anom`.

| Target | In all | In cases | Target | In all | In cases |
|---|---|---|---|---|---|
| `test-top-anom` | 1,024 | 510 | `test-cfg` | 382 | 331 |
| `test-top` | 811 | 776 | `test-lib` | 214 | 0 |
| `test-top-upload` | 659 | 624 | `test-shaper` | 179 | 84 |
| `test-top-scrub` | 623 | 603 | `test-bnn` | 112 | 14 |
| `test-top-telemetry` | 468 | 404 | `test-scrub` | 104 | 83 |
| `test-top-robust` | 433 | 416 | `test-hist` | 91 | 44 |
| `test-top-upset` | 352 | 329 | `test-sel` | 91 | 64 |
| `test-top-recovery` | 219 | 172 | `test-coinc` | 75 | 8 |
| `test-top-upload-reload` | 217 | 198 | `test-sys`, `test-anom` | 73, 62 | 3, 4 |
| `test-top-rails` | 139 | 127 | `test-feat`, `test-ingress` | 62, 57 | 3, 3 |
| top-level targets | 4,945 | 4,159 | `test-tlm`, `test-fixtures` | 44, 9 | 11, 0 |
| | | | `test-flash`, `check-spec` | 5, 1 | 0, 0 |
| | | | unit targets | 1,561 | 652 |

The cases of most processor time were `reboot_spi_div_15` of `test-top` (177 s, two
boots at the slowest SPI clock), the two upload cases `upload_stage_and_reboot_same_tick`
and `upload_boundary_at_stage_end` (103 and 95 s, a stage of the whole image each),
`upload_during_traffic_200k` (91 s), `upload_reload_during_stage` (86 s),
`upload_latchup_during_swap` (83 s) and `reset_mid_anomaly_pass` of `test-top-anom`
(83 s). Every other case took under 70 s.

The processor time is kept down as follows:

- A top-level case declares the boot it starts from. Cases of one boot key start from
  one boot, forked from the process that booted (Building and testing). The boot of the
  12,092-byte image is about 390,000 ticks.
- Cases that reach no design signal run on the plain model, which runs 1.3 to 2.5 times
  faster than the public one (`test-top-anom`, `test-top-telemetry`,
  `test-top-upload`).
- The `brn_top` models compile their code at -O1 and the simulator's runtime at -O3,
  which unrolls an assertion control call made twice for every cover point in every
  evaluation. The top-level bench looks up its PPS level, its scrub monitor ports and
  its public names once instead of in every tick.
- The unit models compile at -O1 with their start-up code unoptimised.
- Each mutant row names the case of its unit target that fails first on it, so a mutant
  builds only the binary of that case and runs that case alone, and the mutant copies
  link every file but `rtl/` from the repository, so the compiler cache serves the
  files that a mutant leaves unchanged.

## Measured results

Every figure below was measured by the make target named beside it. Rows marked
"this RTL" were measured on the RTL of this README, rows marked "repaired RTL" on the
RTL with the clock gates still in `brn_sys` (Status), and rows marked "new RTL" on the
RTL with the anomaly network before the repairs. Every other row was
measured on the release 1.0 RTL and has not been run again; the closure of the anomaly
network will repeat them. The synthesizable RTL of the measurement, synthesis and
layout runs is that of release 1.0. The loss, stress, activity, scrub and stage runs were made one commit before the
last change of the classifier checker, whose older rule was stricter, and with every
checker bound.

| Item | Requirement | Measured | Make target |
|---|---|---|---|
| Loss to queues and histogram swaps at 200,000 Poisson coincident events/s | at most 0.1 % | 0 of 209,575 events lost (three seeds of 350.1 ms, 1,050 ms at about 199,600 events/s, resolution 0.0005 %), dead time 0 in the packets and in the model | `make measure-loss` |
| Loss with an image swap at every boundary (22 swaps, periods of 7 ms) at 200,000 coincident events/s | at most 0.1 % | 0 of 32,077 events lost (161.1 ms at 199,151 events/s, resolution 0.0031 %), dead time 0 in the packets and in the model | `make measure-loss-swaps` |
| Stress at 400,000 particles/s with bursts that fill the slots and the queue, seeds 1, 2 and 3 | every trigger in one counter, dead time as the model predicts | TRIGGER equal to counters 0 to 36 in all 39 packets (23,393 triggers, 72.3 ms), no checker assertion, 1,038 dead-time fates equal to the model's (84 from the overflow tracker, 954 from the full queue); all 16 slots busy for 253, 173 and 218 ticks and the queue full for 9,371, 9,667 and 9,054 ticks | `make measure-stress` |
| Feature, classifier, histogram and anomaly gates at 1,000 events/s (this RTL) | at most 1 % of ticks | 0.04 %, 0.24 %, 0.18 %, 0.10 % | `make measure-activity` |
| Network, queue, counter and anomaly SRAM selects at 1,000 events/s (this RTL) | at most 1 % of ticks | 0.18 %, 0.004 %, 0.03 %, 0.08 % | `make measure-activity` |
| Feature, classifier, histogram gates at 1,000 events/s with raw events and housekeeping on (this RTL) | at most 1 % of ticks | 0.05 %, 0.27 %, 0.06 % (44 raw-event and 8 housekeeping packets in 50 ms); anomaly gate 0.01 %, with the anomaly network off in this run | `make measure-activity-raw` |
| Network, queue, counter SRAM selects at 1,000 events/s with raw events and housekeeping on (this RTL) | at most 1 % of ticks | 0.20 %, 0.004 %, 0.03 % | `make measure-activity-raw` |
| Scrub pass at 200,000 events/s, SCRUB_PERIOD 2, a boundary and its readout placed on every pass start (new RTL) | full pass within 50 ms (3,200,000 ticks) | longest of 6 passes 4,826 ticks (0.075 ms) | `make measure-scrub` |
| Scrub pass at 400,000 events/s, same schedule (new RTL) | full pass within 50 ms (3,200,000 ticks) | longest of 6 passes 5,512 ticks (0.086 ms) | `make measure-scrub` |
| Word revisit at SCRUB_PERIOD 40 (40 x 65,536 ticks plus the longest pass measured, new RTL) | at most 50 ms | 2,626,266 ticks (41.04 ms) at 200,000 events/s, 2,626,952 ticks (41.05 ms) at 400,000 events/s | `make measure-scrub` |
| Feature, classifier, histogram and anomaly gates at 1,000 events/s with the scrub at its reset period (new RTL) | at most 1 % of ticks | 0.05 %, 0.27 %, 0.19 %, 0.11 % (one scrub pass in 50 ms) | `make measure-scrub` |
| Network, queue, counter and anomaly SRAM selects at 1,000 events/s with the scrub at its reset period (new RTL) | at most 1 % of ticks | 0.21 %, 0.004 %, 0.03 %, 0.09 % | `make measure-scrub` |
| Stage of a full 12,092-byte format 2 image at SPI_DIV 1 (16 MHz SCLK), STAGE execution to interrupt (new RTL) | about 6.1 ms (boot budget of the anomaly network) | 387,179 ticks (6.05 ms) | `make measure-stage` |
| Classifier throughput | about 146 ticks an event | 143 ticks, 447,552 events/s | `make test-bnn` (case throughput) |
| Classifier capacity with the anomaly network, row 0 to row 0 of back-to-back passes (new RTL) | 143 ticks (447,552 events/s) | closest spacing 143 ticks, 72 pairs at 143 | `make test-top-anom` (case measure_anom_timing) |
| Lone event, feature link to `m_cls`, with the anomaly network (new RTL) | 156 ticks | 156 ticks for each of 12 events | `make test-top-anom` (case measure_anom_timing) |
| Anomaly pass, start to result (new RTL) | about 70 ticks, at most 143 | 71 ticks for each of 12 lone passes, at most 71 over 73 passes under load | `make test-top-anom` (case measure_anom_timing) |
| Boot of the 12,092-byte format 2 image at 16 MHz SCLK (new RTL) | about 6.1 ms | 387,170 ticks (6.05 ms) | `make test-cfg` (case boot_time_div1) |
| Stage of the format 2 image at SPI_DIV 1, command to end (new RTL) | about 6.1 ms | 387,177 ticks (6.05 ms) | `make test-cfg` (case stage_time_div1) |
| Rail-off from the first over-threshold sample (repaired RTL) | at most 320 ticks | worst 130 ticks over 120 latch-ups | `make sel-railoff` |
| Peak height against a floating-point model of the same filter, noiseless pulses, every setting (new RTL) | 0.5 LSB RMS, 2 LSB max | 0.288 LSB RMS, 0.500 LSB max over 1,653 settings | `make shaper-accuracy` |
| Rail-off bound from the third over-threshold sample | 4 ticks (specified) | proved by k-induction, depth 8 | `make formal-sel` |
| No period mixes images (period scheduler and bank release tracking) | proved | proved by k-induction, depth 12 | `make formal-period` |
| Counter conservation at two channels (coincidence unit) | proved | proved by k-induction, depth 1 | `make formal-conservation` |
| Every event that enters the feature unit leaves exactly once | proved | proved by k-induction, depth 2 | `make formal-feat` |
| Every event that enters the classifier ends in exactly one fate, through the 16-entry queue, pause and region reload | proved | proved by k-induction, depth 2, over both halves together | `make formal-bnn` |
| Every anomaly pass started ends once, by its result taken, a cancel or the 256-tick drop, with results in pass order (classifier sequencer and anomaly unit) | proved | proved by k-induction, depth 2, with the anomaly memory cut and a live pass number assumed not started again | `make formal-anom` |
| Every fate that enters the histogram unit is counted once in its half, across swap, guard, close time-out flush and readout | proved | proved by k-induction, depth 4 (fate links) and depth 8 (counter words), with boundaries possible | `make formal-hist` |
| Ingress tag rule (bank, parity and time of the trigger tick) | proved | proved by k-induction, depth 6 | `make formal-tag` |
| Mutants M023, M027 and M030 equivalent to the design | proved | proved by k-induction, depth 4 | `make formal-mutants` |
| Planted mutants of the mutant table (26 control, 24 data rows, deliberate test bugs applied to a copy), each against its catching case (this RTL) | every row killed, proved equivalent or waived | 45 killed (M043 to M052 of the anomaly network among them), 3 equivalent (proofs passed), 2 waived, no survivor | `make mutants` |
| Unit and top-level tests (this RTL) | every test passes | 726 passed, 0 failed, no known failure of a test | `make test` |
| Line and branch coverage of the shipped RTL, counted in the unit-test models (this RTL) | at least 90 % each | lines 99.19 %, branches 98.02 %; `brn_anom` 98.39 % of lines (183 of 186) and 98.68 % of branches (75 of 76); every unit above 95 % of lines and 90 % of branches | `make coverage` |
| Cover points of the test plan (this RTL) | every point hit | 87 of 87 points hit, the 15 of the anomaly network included (`c_boundary_in_burst` by `upset_tmr_copies` alone, known issues) | `make coverage` |
| Formal proofs (this RTL) | every proof passes | 10 of 10 targets pass | `make formal` |
| Full-size synthesis, slow corner, units kept as modules (this RTL) | 64 MHz | worst slack +0.150 ns at 15.625 ns, 690,115 cells, 100,121 registers | `make synth` |
| Equivalence of the synthesized netlist and the RTL, unit by unit (this RTL) | every unit and the top level proved | all 12 units and `brn_top` proved equivalent, the six gated units with the glitch rule off (Team tools, section 5) | `make synth` |
| Copies and voters of triplicated registers in the synthesized netlist (this RTL) | all | 364 registers, 6,523 bits: 19,569 of 19,569 copies and 6,523 voters | `make synth-tmr` |
| Clock-gate cells in the synthesized netlist (this RTL) | three per gate | 18 ICG cells for the 6 gates, three in each gated unit | `make synth` (netlist) |
| Single upsets in triplicated copies, synthesized netlist (rail state, period parity and bank in force, bank records) (this RTL) | no output changes | 4,404 upsets over 533 bits and 5 periods: outputs equal to the run without upsets at all 133 trace points, histograms equal to the model | `make test-netlist` |
| Synthesized netlist started from unknown state, no timing (this RTL) | every control output as specified in reset and known after it | 31 control output bits as specified in reset and known for 1,024 ticks after it | `make test-netlist-x` |
| Layout unit by unit at 64 MHz, slow and fast corners, full size (this RTL) | every net routed, no router DRC, no negative slack | 12 of 12 units pass: smallest slacks +0.177 ns slow setup (`brn_sys`), +0.332 ns slow hold (`brn_bnn`), +1.787 ns fast setup (`brn_tlm`) and +0.051 ns fast hold (`brn_cfg`); every net routed, no router DRC, every routed netlist proved equal to its RTL (layout section) | `make pnr` |
| Paths from a unit input to a unit output with no register, routed and timed with extracted wires (this RTL) | none within 0.3 ns of failing, apart from a handshake ready | every pair meets setup and hold at both corners; one pair that is not the ready of its own request comes within 0.3 ns (`brn_tlm` `raw_en` to `busy`, +0.215 ns of fast hold, layout section) | `make port-paths-routed` |
| Clock tree of each routed gated unit, both corners, extracted wires (this RTL) | the clock pin of every unit on the clock of `brn_top`, every register of a gated unit but the engine's free-clock state behind its gate | clock pins of all 12 units on the clk pin of `brn_top`; with the PDK's cell libraries, gate path from `clk_free` to the vote of the three ICG cells 0.384 to 1.690 ns at the slow corner and 0.170 to 0.738 ns at the fast one, latency at the registers behind the gate 0.621 to 3.112 ns and 0.272 to 1.351 ns; no register bypasses a gate but the engine's 1,135 registers on `clk_free` | `make gate-latency` |

The loss runs link the same model as `tb_top`, with every checker bound. Each run
prints the dead time of its packets beside the model's and fails unless the two are
equal, and the dead time stays part of the loss figure. `make measure-stress` runs one
process per seed of `STRESS_SEEDS` (at least three, 1 2 3 by default), prints the
figures of each seed and a total line, and fails unless every seed passes.

The shaper figure compares the design with a double-precision model of the same filter
fed with the same ADC samples. Fed with the pulse before ADC rounding, the same filter
gives 0.539 LSB RMS and 2.457 LSB maximum. That comparison is printed for information
by `make shaper-accuracy` and is not the gated figure.

The netlist test runs outside CI. Its two cases drive the same stimulus, one with
single upsets injected into one copy at a time, and their output traces are compared
tick by tick. The control outputs of the run from unknown state are the AXI4-Lite
ready and valid outputs, the AXI4-Stream valid and last, the SPI chip select, clock
and data out, the rail and channel enables and the interrupt.

The raw-event activity run drives a PPS edge every 6.25 ms to give housekeeping
packets, with 60-second periods so that the edges end no period. The scrub pass time is
taken from the pass start and end ticks at the scrub unit's ports and checked against
`SCRUB_PASS_TICKS`. The revisit figure adds the longest pass measured to the longest
start interval that `SCRUB_PERIOD` allows.

## Layout

Each unit was laid out whole, at full size, by a plain `make pnr` (`make synth`, then
`make pnr-UNIT` for all twelve units and `make pnr-table`) on a clean clone of the RTL
of this README, as a new layout run (no ECO). `make synth` and then `make pnr` took 48
minutes together on eight cores, beside other runs. Slacks are in ns at the slow (1.08 V)
and fast (1.32 V) corners, area in um2, and cells include buffers, clock tree, taps
and hold cells.

| Unit | Cells | Area | Slow setup | Slow hold | Fast setup | Fast hold | DRC | Unrouted | Equivalence | Result |
|---|---|---|---|---|---|---|---|---|---|---|
| `brn_ingress` | 59,149 | 917,689 | +0.705 | +0.411 | +2.804 | +0.171 | 0 | 0 | proved | pass |
| `brn_shaper` | 176,610 | 3,718,992 | +0.525 | +0.837 | +2.719 | +0.140 | 0 | 0 | proved | pass |
| `brn_coinc` | 109,818 | 1,584,058 | +0.951 | +0.597 | +3.165 | +0.152 | 0 | 0 | proved | pass |
| `brn_feat` | 72,157 | 1,086,564 | +0.580 | +0.405 | +2.769 | +0.158 | 0 | 0 | proved, glitch rule off | pass |
| `brn_bnn` | 187,719 | 4,346,125 | +0.328 | +0.332 | +2.741 | +0.166 | 0 | 0 | proved, glitch rule off | pass |
| `brn_anom` | 32,495 | 862,948 | +0.252 | +0.397 | +2.761 | +0.153 | 0 | 0 | proved, glitch rule off | pass |
| `brn_hist` | 35,087 | 483,706 | +0.319 | +0.416 | +2.602 | +0.184 | 0 | 0 | proved, glitch rule off | pass |
| `brn_tlm` | 90,499 | 1,397,975 | +0.456 | +0.478 | +1.787 | +0.194 | 0 | 0 | proved, glitch rule off | pass |
| `brn_cfg` | 49,130 | 740,419 | +0.276 | +0.467 | +2.552 | +0.051 | 0 | 0 | proved, glitch rule off | pass |
| `brn_scrub` | 20,599 | 282,640 | +0.468 | +0.446 | +2.668 | +0.182 | 0 | 0 | proved | pass |
| `brn_sel` | 71,407 | 807,455 | +0.663 | +0.466 | +2.782 | +0.179 | 0 | 0 | proved | pass |
| `brn_sys` | 57,231 | 818,583 | +0.177 | +0.389 | +2.534 | +0.129 | 0 | 0 | proved | pass |

Each of `brn_feat`, `brn_bnn`, `brn_anom`, `brn_hist`, `brn_tlm` and `brn_cfg` holds
its own clock gate, the vote of three ICG cells, on the free-running clock at its
`clk_free` pin. Every unit's clock pin takes the clock at the clk pin of `brn_top`
with no source latency, and every port budget is given against that clock
(`clk_ref`). The clock tree of a gated unit starts at its pin and passes the gate, so
the layout times the gate path as part of the tree, with the paths between the free
and the gated registers of the configuration engine. `make gate-latency` checks in
the synthesized `brn_top` that the clock pin of every unit is on its clk pin, and
times the gate path and the latency at the registers of each routed gated unit at
both corners. It fails if a register of a gated unit bypasses the gate, apart from
the engine's triplicated state and bank-release wait, which run on `clk_free` by
design and whose count it reports without a limit.

`brn_feat` and `brn_tlm` keep 0.3 ns of setup slack in hand during repair
(`SETUP_SLACK_MARGIN` in `syn/pnr/config.mk`), as `brn_shaper`, `brn_bnn`,
`brn_cfg` and `brn_hist` do, so the hold cells on their inputs cost no setup.
`brn_bnn` keeps its 20 um macro halos and its hold repair target of 0.25 ns from the
release. Its core is filled to 50 %, like the units without macros, because in a core
filled to 35 % its clock tree reached the registers about 3.4 ns late at the slow
corner and the hold repair ran out of room. No period, clock margin, corner, port
budget or handshake edge was changed. The range of source latency of the gated
clocks left the constraints with the gates, together with the gate-path and wiring
budgets that bounded it, because the gate path is now part of each unit's own clock
tree. The six gated units are proved equal to their RTL with
the glitch rule off, because each gated clock is the vote of three ICG cells (Team
tools, section 5).

Ports that reach the block's pins take the specification's budget. Between units a
handshake request is due at 30 % of the period and its ready at 60 % (65 % for the
ORed table-write ready), and a signal that leaves a register at 30 %, each edge the
same on both sides of the border, with its reason in `syn/pnr/brn_unit.sdc`. The raw
burst size (`raw_burst`) is such a register of `brn_sys`, as the raw enable is, and is
timed so. The glue cells of `brn_top` are not laid out.

`make port-paths` lists the pairs of a unit input and a unit output joined by logic
with no register in the synthesized netlist, and `make port-paths-routed` the same
pairs in the routed netlists, timed with their extracted wires at both corners. The
pairs that remain are given below, with the smallest routed slack of each group in ns
over both corners, setup and hold.

| Unit | Input | Output | Smallest routed slack | Why it stays |
|---|---|---|---|---|
| `brn_ingress`, `brn_shaper`, `brn_coinc`, `brn_feat`, `brn_bnn`, `brn_anom`, `brn_hist` | `s_scrub_valid`, `s_scrub_addr` | `s_scrub_ready` | +0.254 (fast hold, `brn_ingress`) | ready of its own request, timed at the handshake edges |
| `brn_ingress`, `brn_shaper`, `brn_coinc`, `brn_feat`, `brn_bnn`, `brn_anom`, `brn_tlm` | `cfg_wr_valid`, `cfg_wr_table` | `cfg_wr_ready` | +0.245 (fast hold, `brn_feat`) | ready of its own request, timed at the handshake edges |
| `brn_tlm` | `s_log_valid` | `s_log_ready` | +0.419 (fast hold) | ready of its own request |
| `brn_cfg` | `upl_cmd_op`, `upl_cmd_value` | `upl_cmd_accept` | +0.458 (fast hold) | accept of its own command |
| `brn_ingress`, `brn_shaper`, `brn_coinc`, `brn_feat`, `brn_bnn`, `brn_tlm` | `cfg_wr_valid`, `cfg_wr_addr`, `cfg_wr_table` | `s_scrub_ready` | +0.248 (fast hold, `brn_feat`) | the scrub waits while a table write holds the memory, because a functional access always wins the port |
| `brn_bnn` | `s_feat_valid` | `s_scrub_ready` | +0.614 (slow setup) | the scrub waits while an arriving event is written into the queue |
| `brn_cfg` | `pb_req_valid` | `s_scrub_ready` | +0.262 (fast hold) | the scrub waits for a page-buffer access |
| `brn_coinc` | `rst_n` | `cfg_wr_ready` | +0.457 (fast hold) | the ready is low in reset, as every handshake requires |
| `brn_tlm` | `raw_en`, `raw_burst` | `busy` | +0.215 (fast hold, `raw_en`) | `busy` requests the unit's clock in the tick that needs it |

`brn_scrub`, `brn_sel` and `brn_sys` have no such pair. Every pair meets setup and hold
at both corners. `brn_anom` takes `cancel_valid` and `cancel_pass` into registers
before its result buffer reads them, as the specification gives, so no pair joins its
cancel to `m_result_valid`. The anomaly link of `brn_bnn` first had five pairs, from
`s_anom_result_valid` and `s_anom_result_data` to `s_anom_result_ready` and
`anom_cancel_valid` and from `bank_usable` to `m_anom_start_valid`, which missed the
link budget by up to 1.96 ns in the synthesized netlist and 1.55 ns once routed. The
start, the cancel and the result ready now leave registers (classifier unit section),
and none of these pairs remains. The script keeps the 64 worst paths to each output,
so a pair whose paths are all better than those of another pair to the same output
can be left out of a report. One pair that is not the ready of its own request comes
within 0.3 ns of failing: `brn_tlm`'s `raw_en` to `busy` (+0.215 ns of fast hold).
`raw_burst` to `busy` has +0.311 ns.

## Known issues

Each entry below is a limit of the design or of its verification. One upset in a
register rewritten for every item changes only the item in flight, as the table of
long-lived control state in the specification gives unit by unit. Apart from that, no
entry loses a count, corrupts data or hangs the block with one upset at a time.

- The triplicated registers of the classifier, anomaly, histogram and telemetry units,
  and the initialization flags of the memories of every gated unit, run on their gated
  clocks, so an upset copy is repaired when the gate next opens. The scrub opens each of
  these gates once a pass, so a copy is repaired at the latest by the end of the next
  pass (case `gated_copies_repaired_by_scrub`, which does not take the anomaly unit's
  registers). Two upsets in different copies of one register within one pass interval
  can change its value. The configuration engine's other copies run on the
  free-running clock.
- A corrected PRESCALE or page-buffer word found by a functional read is written back in
  the unit's next clocked tick, at the latest when the scrub next visits that memory.
  Until then every read is corrected and the upset is counted once. Only a second upset
  of the same word in that wait would make it uncorrectable.
- An upset in the read stage of a memory wrapper (a stage valid or the codeword held in
  front of the decoder) is seen as an error of that read. It is counted once as a
  corrected error of that memory kind, like an upset of the word itself, or it delays a
  detection to the next read of the word.
- Two upsets in one word of the housekeeping snapshot before it is sent give one wrong
  word in that packet, with a good CRC. The word register in front of the packet is
  rewritten for every word, like the other output registers.
- A network row that the scrub finds uncorrectable while its bank is paused for a
  reload is not kept. The next event that reads the row ends as RELOAD, which is
  counted, and asks for the row's region, or the scrub reports the row again in its next
  pass. No event is classified with a failed row.
- After an upset of a channel's baseline, the design's and the model's baselines can
  stay apart on a noiseless input by up to 2^(BASE_SHIFT-8) LSB until noise or a
  re-enable brings them together. Triggers and counts are unaffected, and the trapezoid
  removes a constant offset.
- The reference model differs from the design in two timing details that decide dead
  time at a slot or queue edge. Its fate link sends a fate every two ticks without the
  wait for the histogram arbiter. For an event with fewer than seven gained channels
  that closely follows another, it takes the event from the link up to 12 ticks late or
  places its feature record up to 12 ticks early. It has no classifier pause either, so
  it never predicts RELOAD for a full queue. The conditions under which a test would
  disagree are listed in `dv/top/CASES.md`. No top-level case reaches them.
- Conservation through the classifier is proved over both halves together. Per half it
  is checked by the bound conservation checker in the unit and top-level simulations
  only, because the parity returns from the queue's ECC meta memory, which the proof
  cuts. The links still covered only by simulation are listed in `dv/formal/proofs.rst`.
- The bound classifier checker takes a pass to start in the tick before its row 0
  request. That a pass running when its bank pauses completes with its class is checked
  by the unit case `pause_during_pass` only, and no top-level case pauses a bank during
  a pass.
- At the top level the exact meeting of a scrub write-back and a configuration write is
  tested on a network row written by a stage only. The other memory kinds meet their
  configuration writes exactly in the unit tests alone.
- At the top level no unit raises a log entry in the first tick after reset, so the case
  `log_entry_first_tick` writes the output registers of the histogram and classifier
  units through public access.
- A raw event whose trigger comes more than 2^31 ticks (33.5 s) after the previous
  selected one gets no token credit, as specified.
- Verilator 5.052 takes the `disable iff` condition at the start of an assertion
  attempt from its sampled value. A public `rst_n` that a C++ testbench changes in the
  same evaluation as the rising edge is sampled with its old value, so the attempt
  that starts at the edge of a one-cycle reset is not disabled and can fire a cycle
  later. The `test-lib` case `fifo_checker_one_cycle_reset_at_edge_public` shows this
  on the FIFO checker alone and fails once Verilator disables that attempt. The lib
  FIFO testbench therefore changes `rst_n` in the low phase of the clock, with an
  evaluation before the edge, and keeps it public. Other testbenches with a public
  `rst_n` must drive it the same way.
- The synthesis self-check reports "simulated", not "proved", for some of its checks.
  `make synth` does not take that as a proof: it proves the netlist equal to the RTL
  unit by unit with the equivalence checker and fails unless every unit and the top
  level pass.
- The top-level tests run about 30,000 ticks a second, so each top-level case is short
  (periods are ended by PPS jumps) and `LOCAL_TICK` rollover is reached by writing the
  counter's copies through public signal access.
- Mutants: M016 is waived (a reset value seen only in the first tick after reset), and
  M037 is waived (a limit value that is never read while it differs); these are the two
  waivers allowed. M023, M027 and M030 count as equivalent only when their proofs
  (`make formal-mutants`) pass.
- `brn_top` is not laid out, so the wiring of its clock to the clock pins of the units
  is not measured. The unit constraints take the same clock at every unit's pin, and
  the difference between two units' clock wiring must stay within the 0.40 ns clock
  margin that every path already carries. `make gate-latency` and
  `make port-paths-routed` time with the PDK's cell libraries and the layout flow with
  its own, an older revision; the two differ by up to 0.18 ns of slow setup on a path.
- One unregistered port pair that is not the ready of its own request comes within
  0.3 ns of failing in the routed units, though it meets timing: `brn_tlm`'s `raw_en`
  to `busy` (+0.215 ns of fast hold). The layout section gives the pairs.
- The gate requests that `brn_top` forms from the outputs of other units reach the
  gate of their unit through the OR in `brn_top`, which no unit budget gives a share
  of the period. The gate's enable is timed in each unit against the link budget of
  half the period.
- The proofs of the feature, classifier, histogram and anomaly units read a cut of the
  clock gate that passes the clock unchanged, and their harnesses hold the request
  high, which the cut asserts (proof notes). The gate itself is checked in simulation only: by its unit bench, by
  one case in each gated unit's bench with its request low, and at the top level by
  `clock_gates_follow_requests` and `clock_gate_latch_upsets`.
- A boot whose status polls time out is not simulated. At the reset value of
  `FLASH_TIMEOUT`, which the boot uses, a poll phase lasts 33.5 million ticks. The
  time-out is tested in stages at `FLASH_TIMEOUT` 1 (`make test-cfg`, case
  flash_busy_longer_than_timeout), and the boot and the stage share the sequencer's
  time-out logic.
- The supervisor model of the top-level rail cases places the RAIL_EN write two ticks
  after its handshake, so the first rise of each rail's `rail_en` is allowed 6 ticks
  from the model's. Every other edge is checked to the tick.
- The equivalence checks of the six gated units run with the glitch rule off, at
  synthesis and after layout, because each gated clock is the vote of three ICG cells.
  The function is proved, and one upset latch is shown to move no clock edge by
  simulation only.
- `make check-spec` compares the top-level ports, the register map and its fields with
  the RTL. The port tables of the unit sections use shorthand (wildcards, shared and
  symbolic widths) and are not compared with the unit RTL, and a few header definitions
  are skipped with a reason given in the script.
- `make review-results` judges a result fresh by its time against the newest file under
  `rtl/`, so a checkout that touches RTL files makes earlier results count as not run.
- `brn_top.v` is 995 lines long, past the team's 600-line guide. It holds only the
  wiring of the twelve units.
- The closure of the anomaly network is not complete. `measure-loss`,
  `measure-loss-swaps` and `measure-stress` were not run on the new RTL (each loss part
  runs for up to an hour), so their rows give the release 1.0 figures, and the release
  is not named 1.1 yet.
- The reference model gives every anomaly pass a result. It predicts no `ANOM_MISSED`
  entry, no cancel and no uncorrectable anomaly row, so the top-level cases check those
  by expectations of their own taken from the specification (`dv/top/CASES.md`).
- One upset of a held anomaly result's pass number costs its event the flag, which is
  logged as `ANOM_MISSED`. The classifier takes that result and drops it in the next
  tick, so it holds no result behind it. No count of a fate changes. Three cancels in
  one tick, which takes two upsets, lose one of them, and the classifier drops that
  pass's result when it is offered.
- The top-level upset cases of the anomaly link (`a1_upset_result_valid`,
  `a1_upset_pass_number`) turn assertions and cover points off for 1,500 ticks after
  the upset, so the dropped result, the missing result and the 256-tick drop are
  counted as cover points in the unit testbenches of `brn_bnn` and `brn_anom` only.
- Boot and stage of the format 2 image (12,092 bytes) take 387,170 and 387,177 ticks at
  SPI_DIV 1 (6.05 ms), within the anomaly network's boot budget of about 6.1 ms and
  above the first release's figure of about 6 ms, which a 12,092-byte image cannot meet
  at a 16 MHz SCLK (`make test-cfg`, cases boot_time_div1 and stage_time_div1).
- The library testbenches read `rtl/lib/lib.f` with its repository paths, so
  `RTL_ROOT` does not reach them. No mutant row lies in the library.
- `brn_anom` registers the cancel before it masks the head result of the cancelled
  pass, so that head is still offered in the tick of the cancel. The classifier can
  take it in that tick; the anomaly unit then ignores the cancel, and the classifier
  drops the result in the tick after.
- In the simulator (`make sim`), `test-sel` and `test-coinc` do not compile, because
  their testbenches include the module headers that only Verilator writes. The case
  `illegal_kind_with_slow_clients` of `test-scrub` failed there because it forced kind
  16 into the 4-bit kind field. The case now forces kinds 11 to 15 and passes in
  Verilator, and it has not been run in the simulator again. Seven top-level targets
  have not been run in the simulator (Team tools, section 6).
- The proof of the anomaly link counts a cancel against the passes ended in earlier
  ticks only. A cancel of the event in its pass in the tick in which the classifier
  takes that pass's result, which the specification allows and the anomaly unit then
  ignores, is not covered by that property (proof notes, anomaly link).
- `make measure-activity-raw` runs with the anomaly network off, so it gives the
  anomaly gate (0.01 %) without a limit and no anomaly memory select. The anomaly gate
  and select with the network on are measured by `measure-activity` and
  `measure-scrub` only.
- The cover point `c_boundary_in_burst` is reached by one case, `upset_tmr_copies`, by
  the timing of the random stimulus of its own seed. The case written for it,
  `boundary_burst`, places six boundaries in a 400,000 events/s burst, but none of its
  events leaves the coincidence unit in a boundary tick. A case that places an event's
  close on a boundary tick is still to be written.
- Only the top-level testbenches, `test-fixtures` and `check-spec` have case lists in
  `dv/tests/cases/`. The unit testbenches run every case they register.
- The last run of `.ci/run` took 8,699 processor seconds on eight cores, over the
  aim of 8,000, and the run before it, of a tree with the same RTL, cases and build
  flags, took 7,398. On this machine the processor time of the unchanged targets
  differed by 10 to 30 % between those two runs, and eight cases at once take more
  processor time each than one case alone (`reboot_spi_div_15`: 156 and 177 s in the two runs, 142 s
  alone). No case, assertion or mutant row was taken out to lower it (CI time).
