# Beroun-BNN

Beroun-BNN is the radiation-tolerant event processor of a space-weather particle
spectrometer. It takes sixteen 14-bit detector channels of a silicon telescope through
trapezoidal shapers and coincidence logic into a 128-256-128-32 binarized neural
network, and counts every trigger in one of 32 species-and-energy classes or in a named
counter. It also supervises four front-end power rails against latch-up and boots its
configuration from SPI flash. The RTL is Verilog-2005 with bound SystemVerilog checkers,
for one 64 MHz clock on IHP SG13G2.

```
 adc_data ─► brn_ingress ─► brn_shaper ─► brn_coinc ─► brn_feat ─► brn_bnn ─► brn_hist ─► brn_tlm ─► m_axis
 adc_frame   baseline,      4 lanes,      16 slots,    gain,        16-event   2 halves x  packets,
             fast trigger   trapezoid,    overflow     log code,    queue,     64 counters CRC-32,
                 │          pile-up       tracker,     thermometer  3 layers,  read-and-   event log
                 │                        rule table                argmax     clear
                 └──────── singles ───────────────────────────────────────────►│
 spi_* ◄──► brn_cfg   boot A, else B, else safe set; banks; configuration write bus to every table
 sense_* ─► brn_sel   four rails: trip, hold-off, repower, permanent off ─► rail_en, chan_en
           brn_scrub paced pass over every SECDED memory, error counts per memory kind
 s_axil_* ◄─► brn_sys triplicated registers, time and PPS, periods, watchdog, clock gates, activity
```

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
  This includes the control of the coincidence close pipeline, the histogram close
  state and the shaper's result queues. The configuration engine's copies run on the
  free-running clock, so they are repaired while its gate is closed. The shaper
  compares its filter stages with shadow copies and restarts only a channel whose
  stages were upset.
- Every unit drives its outputs to other units from registers, apart from the ready of
  a handshake and the clock requests, so each unit is laid out and timed on its own.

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
make test-netlist-x # synthesized netlist from unknown state: control outputs in and after reset (outside CI)
make synth-tmr      # copies and voters of every triplicated register in the netlist
make test-netlist   # netlist top-level test with upsets in triplicated copies (outside CI)
make measure-top  # loss, stress and activity measurements at the top level (outside CI)
make measure-scrub  # scrub pass time at 200,000 and 400,000 events/s, activity with the scrub on (outside CI)
make measure-stage         # stage of a full image at the reset value of SPI_DIV (outside CI)
make measure-activity-raw  # activity at 1,000 events/s with raw events and housekeeping on (outside CI)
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
`dv/top/public.vlt`, and only those they write are writable. A case that looks up a
design signal that the model does not make public fails.

`dv/tests/fixtures/` holds a reference configuration image and its field values, both
written by `gen_image.py` from the image layout of the interface specification.
`make review-results` reads the "Covered by" entry of every row of the design review
record and looks up each named target and case in the results that make test, make
formal, the measurement targets and `make record-run-TARGET` left in the build folder.
It runs nothing itself, so it is run after those, with the targets outside CI (such as
`synth-tmr` and `test-netlist`) recorded through `make record-run-TARGET`. It writes
`doc/review_results.rst`, which the record includes, and fails if an entry cannot be
parsed or if a named case failed, was not found or was recorded before the last RTL change.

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

The formal proofs, their cuts and depths are described in `dv/formal/proofs.rst`.

`.ci/run` installs the packages the project uses (Debian packages and a Python virtual
environment with numpy, onnx and onnxruntime) and runs lint, elab, formal, test with
mutants beside it, and coverage. The unit-test models carry line, branch and
cover-point counters and the two `brn_top` models cover-point counters only, so one run
of the suite serves both test and coverage. The mutant run takes a test's passing
result of the same sources as its baseline.

### CI time

The project aims at half an hour for CI on eight cores, and at a run that a two-core
machine finishes inside CI's two-hour limit, so the whole run is held to about 8,000
processor seconds. `.ci/run` prints the wall and processor seconds (user and system,
of every process it waited for) of each step and of the whole run. The figures below
come from clean clones with an empty HOME and an empty compiler cache.

| Run | Tree | Wall seconds | Processor seconds |
|---|---|---|---|
| Eight cores, nothing else running | this version | 1,111 | 7,496 |
| Eight cores, nothing else running, with a case per core in every top-level target | this version before the last change of `.ci/run` | 1,302 | 8,021 |
| Two cores (`taskset -c 0,1`), while synthesis, layout and the netlist runs used the other six cores | this version before the last `brn_cfg` and `.ci/run` changes | 4,371 | 8,278 |
| Eight cores, previous version | previous version | 3,882 | not recorded (15,934 in the top-level cases alone) |

Every run in the table passed. Processor time grows when the cores are crowded: with a
case per core in each of the nine top-level targets and the mutant builds beside them,
the load average reached 41 on eight cores, and the same work took 8,021 processor
seconds. `.ci/run` now lets each top-level target run a quarter of the cores' worth of
cases at once (one case on two cores), which brought the load to about 14 and the run
to 7,496 processor seconds. The two-core run was made on an earlier tree of this
version, with other work on the remaining cores, and was not repeated on the last one.
The steps of the first eight-core run in the table are given below.

| Step | Wall seconds | Processor seconds |
|---|---|---|
| packages | 14 | 15 |
| lint | 15 | 47 |
| elab | 1 | 2 |
| formal | 36 | 125 |
| test (beside the mutants) | 1,043 | 5,402 |
| mutants (beside the test) | 965 | 1,904 |
| coverage | 2 | 1 |
| total | 1,111 | 7,496 |

The time of a top-level case was split by building variants of the `brn_top` model and
running case `event_path_50k` of tb_top on each, with the same seed and
`/usr/bin/time`, on the shared 8-core machine, where runs of one binary varied by about
8 %. The variants were built with the same make rules and linked through
`scripts/link_model.mk`.

| Model of the same case | Processor seconds |
|---|---|
| Plain, line, branch and cover-point counters | 29.1 to 31.4 |
| Plain, no counters (`make COVERAGE=0`) | 12.1 |
| Plain, counters, without `--assert` | 29.6 |
| Public as in `dv/top/public.vlt`, counters | 51.5 |
| Every signal public (`--public-flat-rw --vpi`), counters | 97.2 |

The line and branch counters took about 60 % of a plain case. A profile of the model
without counters (`perf record` on the same case) gives 84 % to model evaluation, 11 %
to `VerilatedContext::assertCtlGet` and about 3 % to the harness and the reference
model. Without `--assert` the time did not change measurably, because the checker logic
and the cover points stay in the model; a model without the checkers was not built.
Public access cost 22 s with the signals of `public.vlt` and 68 s with every signal
public. Logic that reads a signal the testbench may write is evaluated again on every
call of the model, so only the signals the testbenches write are writable.

From these figures the top-level models count the cover points only. The unit tests
alone gave 99.11 % of lines and 97.78 % of branches on the previous version, against
99.11 % and 98.12 % with the top-level counters, because `brn_top` itself is wiring.
The public access to every signal was replaced by `dv/top/public.vlt`, and the model
with top-level public signals only was dropped, since the upload cases run on the public
model. With these models `event_path_50k` takes about 13 s and `upset_tmr_copies` about
35 s of processor time.

The longest cases were shortened where the same rule is checked with fewer ticks. No
case was removed or moved out of CI, and no check was weakened. The cases and their
processor seconds before and after, on the old models, are given below.

| Case | Target | Before | After | Change |
|---|---|---|---|---|
| scrub_sequencer_upset_mid_pass | test-top-robust | 345 | 158 | three upsets of different registers a pass, 8 passes instead of 20 |
| scrub_sequencer_upset_between_passes | test-top-robust | 344 | 154 | as above |
| shaper_heal_no_upset | test-top-robust | 206 | 160 | 6 passes instead of 8 |
| raw_every_event_1k | test-top-telemetry | 312 | 262 | PPS edges 350,000 ticks apart instead of 500,000 |
| scrub_double_shadow_words | test-top-scrub | 126 | 115 | 2 passes instead of 3 |
| event_path_1k | test-top | 66 | 48 | PPS edges 250,000 ticks apart instead of 400,000 |
| upload_during_traffic_200k | test-top-upload | 224 | 120 | flash at the fastest SCLK, page program of 4,000 ticks |
| upload_corrupt_page | test-top-upload | 251 | 129 | as above |
| upload_latchup_during_swap | test-top-upload | 264 | 122 | as above |
| upload_refusals | test-top-upload | 103 | 77 | fastest SCLK, sector erase of 40,000 ticks |
| upload_stage_while_swap_pending | test-top-upload | 122 | 80 | fastest SCLK |
| upload_reset_during_erase | test-top-upload | 113 | 76 | sector erase of 40,000 ticks |

The flash busy times of these cases are settings of the flash model, and the engine
polls the flash status until each busy period ends, as at any busy time. The other SPI clock
settings are still run by the top-level REBOOT cases (`reboot_spi_div_0`,
`reboot_spi_div_15`). `upload_during_traffic_200k` now overlaps 2,528 triggers with
the upload instead of 5,663. Every top-level target stops a case after 1,200 s.

## Measured results

The figures below were measured in this repository by the make target named beside
each. The last column names the design. "Current" is the RTL of this version.
"Earlier" is the design before the control-state hardening of the previous version
(scrub sequencer, one count per upset, shaper heal and the audit fixes), and those
figures were not measured again. This version registered the unit port paths,
triplicated the control of the coincidence close pipeline and the histogram close
state, moved the configuration engine's copies to the free-running clock and
registered the functional error counts and the memory selects of the units.

| Item | Requirement | Measured | Make target | Design |
|---|---|---|---|---|
| Loss to queues and histogram swaps at 200,000 Poisson coincident events/s | at most 0.1 % | 0 of 209,575 events lost (three seeds of 350.1 ms, 1,050 ms at 199,600 events/s, resolution 0.0005 %) | `make measure-loss` | earlier |
| Loss with an image swap at every boundary (22 swaps, periods of 7 ms) at 200,000 coincident events/s | at most 0.1 % | 0 of 32,077 events lost (161.1 ms at 199,151 events/s, resolution 0.0031 %), 68 of them in the 1,000 ticks before a swap | `make measure-loss-swaps` | earlier |
| Stress at 400,000 particles/s with bursts that fill the slots and the queue | every trigger in one counter, dead time as the model predicts | TRIGGER equal to counters 0 to 36 in all 13 packets (7,765 triggers, 24.1 ms) and no checker assertion, all 16 slots busy for 253 ticks, queue full for 9,371 ticks, 344 dead-time fates (34 from the overflow tracker, 310 from the full queue), every counter of every packet equal to the model | `make measure-stress` | earlier |
| Feature, classifier, histogram gates at 1,000 events/s | at most 1 % of ticks | 0.03 %, 0.19 %, 0.16 % | `make measure-activity` | earlier |
| Network, queue, counter SRAM selects at 1,000 events/s | at most 1 % of ticks | 0.16 %, 0.002 %, 0.02 % | `make measure-activity` | earlier |
| Feature, classifier, histogram gates at 1,000 events/s with raw events and housekeeping on | at most 1 % of ticks | 0.03 %, 0.22 %, 0.04 % (44 raw-event and 8 housekeeping packets in 50 ms) | `make measure-activity-raw` | earlier |
| Network, queue, counter SRAM selects at 1,000 events/s with raw events and housekeeping on | at most 1 % of ticks | 0.19 %, 0.003 %, 0.02 % | `make measure-activity-raw` | earlier |
| Scrub pass at 200,000 events/s, SCRUB_PERIOD 2, a boundary and its readout placed on every pass start | full pass within 50 ms (3,200,000 ticks) | longest of 6 passes 4,442 ticks (0.069 ms) at 200,284 events/s | `make measure-scrub` | earlier |
| Scrub pass at 400,000 events/s, same schedule | full pass within 50 ms (3,200,000 ticks) | longest of 6 passes 5,129 ticks (0.080 ms) at 400,949 events/s | `make measure-scrub` | earlier |
| Word revisit at SCRUB_PERIOD 40 (40 x 65,536 ticks plus the longest pass measured) | at most 50 ms | 2,625,882 ticks (41.03 ms) at 200,000 events/s, 2,626,569 ticks (41.04 ms) at 400,000 events/s | `make measure-scrub` | earlier |
| Feature, classifier, histogram gates at 1,000 events/s with the scrub at its reset period | at most 1 % of ticks | 0.05 %, 0.27 %, 0.22 % (one scrub pass in 50 ms) | `make measure-scrub` | earlier |
| Network, queue, counter SRAM selects at 1,000 events/s with the scrub at its reset period | at most 1 % of ticks | 0.21 %, 0.004 %, 0.03 % | `make measure-scrub` | earlier |
| Stage of a full 10,524-byte image at SPI_DIV 1 (16 MHz SCLK), STAGE execution to interrupt | none (boot budget about 6 ms) | 337,002 ticks (5.27 ms) | `make measure-stage` | earlier |
| Rail-off from the first over-threshold sample | at most 320 ticks | worst 130 ticks over 120 latch-ups | `make sel-railoff` | current |
| Rail-off bound from the third over-threshold sample | 4 ticks (specified) | proved by k-induction, depth 8 | `make formal-sel` | current |
| No period mixes images (period scheduler and bank release tracking) | proved | proved by k-induction, depth 12 | `make formal-period` | current |
| Counter conservation at two channels (coincidence unit) | proved | proved by k-induction, depth 1 | `make formal-conservation` | current |
| Every event that enters the feature unit leaves exactly once | proved | proved by k-induction, depth 2 | `make formal-feat` | current |
| Every event that enters the classifier ends in exactly one fate, through the 16-entry queue, pause and region reload | proved | proved by k-induction, depth 2, over both halves together | `make formal-bnn` | current |
| Every fate that enters the histogram unit is counted once in its half, across swap, guard, close time-out flush and readout | proved | proved by k-induction, depth 4 (fate links) and depth 8 (counter words), with boundaries possible | `make formal-hist` | current |
| Ingress tag rule (bank, parity and time of the trigger tick) | proved | proved by k-induction, depth 6 | `make formal-tag` | current |
| Mutants M023, M027 and M030 equivalent to the design | proved | proved by k-induction, depth 4 | `make formal-mutants` | current |
| Planted mutants of the mutant table (20 control, 20 data rows), each against its catching test | every row killed, proved equivalent or waived | 35 killed, 3 equivalent (proofs passed), 2 waived, no survivor | `make mutants` | current |
| Peak height against a floating-point model of the same filter, noiseless pulses, every setting | 0.5 LSB RMS, 2 LSB max | 0.288 LSB RMS, 0.500 LSB max over 1,653 settings | `make shaper-accuracy` | current |
| Classifier throughput | about 146 ticks an event | 143 ticks, 447,552 events/s | `make test-bnn` (case throughput) | current |
| Boot of a 10,524-byte image at 16 MHz SCLK | about 6 ms | 336,994 ticks (5.27 ms) | `make test-cfg` (case boot_time_div1) | current |
| One single-bit upset in a network row, a counter word and a table word of the bank in force at 200,000 events/s | each kind counted exactly once, packets equal to the model | network row, counter word and table word each counted once (MEM_ERR5, MEM_ERR7 and MEM_ERR0 rose by 1), every packet equal to the model | `make test-top-robust` (case one_count_per_upset_200k) | current |
| Shaper heal over 6 scrub passes with no upset | no reload-pause count from the heal | 6 passes, 494 triggers, 0 reload pauses, every packet equal to the model | `make test-top-robust` (case shaper_heal_no_upset) | current |
| One upset in each copy of every histogram close state during period closes at 200,000 events/s | every period's packet sent exactly once and equal to the model | IDLE, GUARD, WAIT, OFFER, READOUT and CLEAR each upset in every copy, and 12 copy upsets each of the close timer and the flush flag: every packet sent once and equal to the model, no state recovery logged | `make test-top-upset` (case hist_close_state_upsets_200k) | current |
| Line and branch coverage of the shipped RTL, counted in the unit-test models | at least 90 % each | lines 99.12 % (3,950 of 3,985), branches 97.79 % (1,457 of 1,490); every unit above 95 % of lines and 90 % of branches | `make coverage` | current |
| Cover points of the test plan | every point hit | 72 of 72 points hit | `make coverage` | current |
| Full-size synthesis, slow corner, units kept as modules | 64 MHz | worst slack +0.444 ns at 15.625 ns (ingress baseline write-back step), 595,231 cells, 93,737 registers, 19 SRAM macros | `make synth` | current |
| Equivalence of the synthesized netlist and the RTL, unit by unit | every unit and the top level proved | all 11 units and `brn_top` proved equivalent (`brn_cfg` with both clocks named and the data between them not checked, see Team tools, section 5) | `make synth` | current |
| Copies and voters of triplicated registers in the synthesized netlist | all | 231 registers, 5,650 bits: 16,950 of 16,950 copies and 5,650 of 5,650 majority voters | `make synth-tmr` | current |
| Single upsets in triplicated copies, synthesized netlist (rail state, period parity and bank in force, bank records) | no output changes | 4,404 upsets over 533 bits and 5 periods: outputs equal to the run without upsets at all 121 trace points, histograms equal to the model | `make test-netlist` | current |
| Synthesized netlist started from unknown state, no timing | every control output as specified in reset and known after it | 31 control output bits as specified in reset and known for 1,024 ticks after it | `make test-netlist-x` | current |
| Layout unit by unit at 64 MHz, slow and fast corners, full size | every net routed, no router DRC, no negative slack | 11 of 11 units pass (table below) | `make pnr-UNIT`, `make pnr-table` | current |
| Equivalence of each routed netlist and its RTL, macros at their pins | every unit proved | 11 of 11 proved (`brn_cfg` with the data between its two clocks not checked) | `make pnr-UNIT` | current |
| Paths from a unit input to a unit output with no register, routed and timed with extracted wires | none within 0.3 ns of failing, apart from a handshake ready | handshake readies and one clock request remain; every pair that is not the ready of its own request has at least +0.337 ns (table below) | `make port-paths` (routed netlists, see below) | current |

The layout table below was measured with `make synth`, then `make pnr-UNIT` for each
unit and `make pnr-table`, on the RTL of this version. Ten units were laid out from
one synthesis run. The last change of this version touched only `brn_cfg` (its release
wait reaches the clock request through a register), so synthesis was run again and
`brn_cfg` laid out again from that run. The RTL of the other ten units is the same in
both runs. Every unit was laid out whole, at full size. Slacks are in ns at the slow
(1.08 V) and fast (1.32 V) corners, area in um2, and cells include buffers, clock tree,
taps and hold cells.

| Unit | Cells | Area | Slow setup | Slow hold | Fast setup | Fast hold | DRC | Unrouted | Equivalence | Result |
|---|---|---|---|---|---|---|---|---|---|---|
| `brn_ingress` | 53,059 | 844,415 | +1.017 | +0.464 | +2.942 | +0.180 | 0 | 0 | proved | pass |
| `brn_shaper` | 169,643 | 3,623,680 | +0.454 | +0.700 | +2.684 | +0.120 | 0 | 0 | proved | pass |
| `brn_coinc` | 103,313 | 1,517,956 | +0.656 | +0.532 | +2.769 | +0.144 | 0 | 0 | proved | pass |
| `brn_feat` | 63,370 | 975,694 | +0.613 | +0.413 | +2.759 | +0.147 | 0 | 0 | proved | pass |
| `brn_bnn` | 153,187 | 3,885,309 | +0.013 | +0.763 | +2.684 | +0.218 | 0 | 0 | proved | pass |
| `brn_hist` | 18,871 | 326,063 | +1.331 | +0.419 | +3.060 | +0.157 | 0 | 0 | proved | pass |
| `brn_tlm` | 75,065 | 1,184,402 | +0.377 | +0.522 | +1.847 | +0.169 | 0 | 0 | proved | pass |
| `brn_cfg` | 45,251 | 685,226 | +0.183 | +0.347 | +2.534 | +0.160 | 0 | 0 | proved, crossings between clocks not checked | pass |
| `brn_scrub` | 16,678 | 224,149 | +0.475 | +0.464 | +2.674 | +0.188 | 0 | 0 | proved | pass |
| `brn_sel` | 71,669 | 806,842 | +0.814 | +0.460 | +2.806 | +0.176 | 0 | 0 | proved | pass |
| `brn_sys` | 53,752 | 780,070 | +0.061 | +0.561 | +2.479 | +0.114 | 0 | 0 | proved | pass |

The first layout of `brn_bnn` missed fast-corner hold by 0.015 ns, on a path from a
row buffer register to a network memory macro. Its hold repair now aims at 0.3 ns
instead of 0.2 ns (`syn/pnr/config.mk`), and the second layout above passes. No
constraint was changed for it.

Ports that reach the block's pins take the specification's budget. Between units a
handshake request is due at 30 % of the period and its ready at 60 % (65 % for the
ORed table-write ready), and a signal that leaves a register at 30 %, each edge the
same on both sides of the border, with its reason in `syn/pnr/brn_unit.sdc`. The
upload command and the page-buffer request of `brn_sys` now leave registers and take
the request edge, and the engine's accept the ready edge. The glue cells of `brn_top`
are not laid out.

In this version every path from a unit input to a unit output that was not the ready
of a handshake was registered, or built from registered state: the upload command,
page-buffer request, channel mask, period record and housekeeping words of `brn_sys`,
the scrub start of `brn_scrub`, the latch-up mask of `brn_sel`, the functional error
counts of every unit that reports to the scrub unit, the memory selects and the
half-free flag of `brn_hist` and `brn_bnn`, and the release wait of `brn_cfg`.
`make port-paths` lists the pairs of an input and an output joined by logic with no
register in the synthesized netlist, and `make port-paths-routed` the same pairs in
the routed netlists, timed with their extracted wires at both corners. The pairs that
remain are given below, with the smallest routed slack of each group in ns over both
corners, setup and hold.

| Unit | Input | Output | Smallest routed slack | Why it stays |
|---|---|---|---|---|
| `brn_ingress`, `brn_shaper`, `brn_coinc`, `brn_feat`, `brn_bnn`, `brn_hist` | `s_scrub_valid`, `s_scrub_addr` | `s_scrub_ready` | +0.191 | ready of its own request, timed at the handshake edges |
| every table client (`brn_ingress`, `brn_shaper`, `brn_coinc`, `brn_feat`, `brn_bnn`, `brn_tlm`) | `cfg_wr_valid`, `cfg_wr_table` | `cfg_wr_ready` | +0.314 | ready of its own request, timed at the handshake edges |
| `brn_tlm` | `s_log_valid` | `s_log_ready` | +0.456 | ready of its own request |
| `brn_cfg` | `upl_cmd_op`, `upl_cmd_value` | `upl_cmd_accept` | +0.409 | accept of its own command |
| every table client | `cfg_wr_valid`, `cfg_wr_addr`, `cfg_wr_table` | `s_scrub_ready` | +0.350 | the scrub waits while a table write holds the memory, because a functional access always wins the port |
| `brn_bnn` | `s_feat_valid` | `s_scrub_ready` | +0.723 | the scrub waits while an arriving event is written into the queue |
| `brn_cfg` | `pb_req_valid` | `s_scrub_ready` | +0.510 | the scrub waits for a page-buffer access |
| `brn_coinc` | `rst_n` | `cfg_wr_ready` | +0.617 | the ready is low in reset, as every handshake requires |
| `brn_tlm` | `raw_en` | `busy` | +0.337 | `busy` requests the unit's clock in the tick that needs it |

Every pair that is not the ready of its own request has more than 0.3 ns of routed
slack at both corners. `brn_scrub`, `brn_sel` and `brn_sys` have no such pair left.

The loss and swap figures above were measured before the top-level period and
conservation checkers were added, so they ran without them. The stress run and
`make test-top` ran with them. `tb_loss` now links the same model as `tb_top`, with
every checker bound, and each loss run prints the dead time of its packets beside the
model's and fails unless the two are equal. The dead time stays part of the loss figure.
`make measure-stress` runs one process per seed of `STRESS_SEEDS` (at least three,
1 2 3 by default), prints the figures of each seed and a total line, and fails unless
every seed passes.

The shaper figure compares the design with a double-precision model of the same filter
fed with the same ADC samples. Fed with the pulse before ADC rounding, the same
filter gives 0.539 LSB RMS and 2.457 LSB maximum; that comparison is printed for
information by `make shaper-accuracy` and is not the gated figure.

The netlist test runs outside CI. Its two cases drive the same stimulus, one with
single upsets injected into one copy at a time, and their output traces are compared
tick by tick. The control outputs of the run from unknown state are the AXI4-Lite
ready and valid outputs, the AXI4-Stream valid and last, the SPI chip select, clock
and data out, the rail and channel enables and the interrupt.

The raw-event activity run drives a PPS edge every 6.25 ms to give housekeeping
packets, with 60-second periods so that the edges end no period. With a period ending
at every edge the histogram gate read 1.14 %, about 4,500 ticks a boundary.

The scrub pass time is taken from the pass start and end ticks at the scrub unit's
ports and checked against `SCRUB_PASS_TICKS`. The revisit figure adds the longest pass
measured to the longest start interval that `SCRUB_PERIOD` allows. The target sets a
four-hour time-out, since each case runs for many passes.

Not run on this version: the loss, swap, stress, activity, scrub and stage
measurements (`make measure-top`, `make measure-scrub`, `make measure-stage`,
`make measure-activity-raw`). This version delays the upload command, the channel
mask, some housekeeping words, the scrub start, the functional error counts and the
memory selects by one tick. None of these figures should move by more than that tick,
but this was not checked by a run.

## Known issues

- The error-count pipeline of the scrub unit and the corrected and uncorrectable flags
  of the clients are rewritten every tick and not triplicated. An upset there adds or
  removes the detections of one tick in `MEM_ERRk` and `SCRUB_STATUS`, which only a
  reset clears.
- An upset in a clock-gate latch can drop or add one clock edge of a gated unit. Its
  effect on that unit's handshakes has not been analysed.
- The triplicated registers of the feature, classifier, histogram and telemetry units
  run on their gated clocks, so an upset copy is repaired only when the gate next
  opens. Each of these gates opens while the scrub unit has a request pending for the
  unit's memory (the gate request terms of `brn_top`), so a copy is repaired at the
  latest once a scrub pass, as a memory word is. This was found by reading the RTL and
  is not tested. The configuration engine's copies run on the free-running clock.
- A functional write-back in a gated unit (PRESCALE, page buffer) can wait for the
  unit's next clock, because the unit's busy flag covers only scrub write-backs. The
  upset is still counted once and repaired at the latest by the next scrub read.
- The readout index, flush step and flush amount of the histogram close are single
  registers rewritten at every close. An upset there can put wrong counters into one or
  two packets of one half, or give one wrong flush count. The tag, pattern and record
  fields of the coincidence overflow tracker are single registers too, so an upset in
  the tracker tag can add or lose one dead-time trigger or count it in the other half.
  The control-state table of the specification lists both.
- After an upset of a channel's baseline, the design's and the model's baselines meet
  again only with noise on the input. On a noiseless flat input a difference below one
  LSB can remain until the channel is enabled again.
- Conservation through the classifier is proved over both halves together. Per half it
  is checked by the bound conservation checker in the unit and top-level simulations
  only, because the parity returns from the queue's ECC meta memory, which the proof
  cuts. The links still covered only by simulation are listed in `dv/formal/proofs.rst`.
- The lib FIFO testbench keeps `rst_n` private. With `rst_n` public, the cases that
  start with a one-cycle reset fail on FIFO checker assertions that span that reset
  cycle, although `disable iff` should cancel them. With two-cycle resets every case
  passes with every signal public, so the simulator, not the RTL, is at fault.
- A parameter word reported uncorrectable during a region 0 reload of its bank starts
  no new reload, because that reload rewrites it. If the word is upset again after the
  running reload has already rewritten it, only the next scrub pass reports it again.
  A network row found while its bank waits for a reload is likewise left to the next
  pass, as the classifier section specifies.
- At the top level the exact meeting of a scrub write-back and a configuration write is
  tested on a network row written by a stage only. The other memory kinds meet their
  configuration writes exactly in the unit tests alone.
- At the top level no unit raises a log entry in the first tick after reset, so the case
  `log_entry_first_tick` writes the output registers of the histogram and classifier
  units through public access.
- A raw event whose trigger comes more than 2^31 ticks (33.5 s) after the previous
  selected one gets no token credit, as specified.
- The housekeeping snapshot is held in plain flops from the start of its packet until
  each word is loaded, so an upset in that window changes the copy of a count that the
  packet carries, though never the count itself.
- The reference model differs from the design in two timing details that decide dead
  time at a slot or queue edge. Its fate link sends a fate every two ticks without the
  wait for the histogram arbiter. For an event with fewer than seven gained channels
  that closely follows another, it takes the event from the link up to 12 ticks late or
  places its feature record up to 12 ticks early. It has no classifier pause either, so
  it never predicts RELOAD for a full queue. The cases and the conditions under which a
  test would disagree are listed in `dv/top/CASES.md`.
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
- `brn_top.v` is 921 lines long, past the team's 600-line guide. It holds only the
  wiring of the eleven units.
- Only the top-level testbenches, `test-fixtures` and `check-spec` have case lists in
  `dv/tests/cases/`. The unit testbenches run every case they register.
