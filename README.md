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
make format-check   # Verible format check of every RTL file, one file at a time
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
`make test-fixtures` checks that the generator still writes the committed files, and
that the image builder and parser of the testbenches read every field, rebuild the same
bytes and report each header, region and image fault as the boot does.

The formal proofs, their cuts and depths are described in `dv/formal/proofs.rst`.

`.ci/run` installs the packages the project uses (Debian packages and a Python virtual
environment with numpy, onnx and onnxruntime) and runs lint, elab, formal, test with
mutants beside it, and coverage. The unit-test models carry line, branch and
cover-point counters and the two `brn_top` models cover-point counters only, so one run
of the suite serves both test and coverage. The mutant run takes a test's passing
result of the same sources as its baseline.

### CI time

The project aims at half an hour for CI. `.ci/run` on a clean clone, with an empty
HOME and an empty compiler cache on the 8-core machine, took 3,882 s: 33 s of
packages, 28 s of lint, 2 s of elaboration, 61 s of proofs, 3,750 s of `make test`
with `make mutants` beside it, and 8 s of coverage. The proofs ran on the proof file
lists before three of them were corrected, and three cases were still listed as known
failures although they passed, so that run ended with test, formal and coverage
failed; the proofs were run again on their own, and the lists were corrected
afterwards. No second full run was made. The seconds of each top-level target in
that run are given below. The targets run side by side with the mutant builds, so the
longest target sets the test time.

| Target | Seconds | Processor seconds in cases |
|---|---|---|
| `test-top` | 1,863 | 1,584 |
| `test-top-scrub` | 2,956 | 3,782 |
| `test-top-robust` | 2,920 | 3,197 |
| `test-top-telemetry` | 2,801 | 2,484 |
| `test-top-recovery` | 2,662 | 1,622 |
| `test-top-upload` | 2,477 | 1,696 |
| `test-top-upset` | 2,115 | 783 |
| `test-top-upload-reload` | 1,678 (time-out, see below) | 0 |
| `test-top-rails` | 969 | 174 |

In that run `upload_reload_during_stage` reached the old limit of 1,200 s a case
under the load of the mutant builds, so every top-level target now allows 3,600 s a
case. The cases of all targets used 15,934 processor seconds, about 33 minutes of the
eight cores for the top-level cases alone, so the suite cannot meet the half-hour aim
without shorter top-level cases. No case was moved out of CI.

The top-level testbenches share three `brn_top` models (one for each set of
public-access flags). The test runner prints the seconds and processor seconds of
every case ahead of its PASS or FAIL line, and the summary adds them up per target.

## Measured results

The figures below were measured in this repository by the make target named beside
each. The last column names the design: "current" is the RTL of this version, and
"earlier" is the design before the control-state hardening of this version (scrub
sequencer, one count per upset, shaper heal and the audit fixes), whose figures were
not measured again. The synthesis, equivalence, layout and rail-off proof rows marked
current were measured after the unit port paths were registered (layout section
below). The other rows marked current were measured just before that change, which delays the upload
command, the channel mask, the period record, some housekeeping words, the scrub
start and a RAIL_CHMASK write to the latch-up mask by one tick, and they were not run
again on it.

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
| Rail-off from the first over-threshold sample | at most 320 ticks | worst 130 ticks over 120 latch-ups | `make sel-railoff` | earlier |
| Rail-off bound from the third over-threshold sample | 4 ticks (specified) | proved by k-induction, depth 8 | `make formal` | current |
| No period mixes images (period scheduler and bank release tracking) | proved | proved by k-induction, depth 12, 9 s | `make formal-period` | current |
| Counter conservation at two channels (coincidence unit) | proved | proved by k-induction, depth 1, 60 s | `make formal-conservation` | current |
| Mutants M023, M027 and M030 equivalent to the design | proved | proved by k-induction, depth 4 (13 s, 16 s, 72 s) | `make formal-mutants` | current |
| Planted mutants of the mutant table (20 control, 20 data rows), each against its catching test | every row killed, proved equivalent or waived | 35 killed, 3 equivalent (proofs passed), 2 waived, no survivor | `make mutants` | current |
| Peak height against a floating-point model of the same filter, noiseless pulses, every setting | 0.5 LSB RMS, 2 LSB max | 0.288 LSB RMS, 0.500 LSB max over 1,653 settings | `make shaper-accuracy` | current |
| Classifier throughput | about 146 ticks an event | 143 ticks, 447,552 events/s | `make test-bnn` (case throughput) | current |
| Boot of a 10,524-byte image at 16 MHz SCLK | about 6 ms | 336,994 ticks (5.27 ms) | `make test-cfg` (case boot_time_div1) | current |
| Full-size synthesis, slow corner, units kept as modules | 64 MHz | worst slack +0.570 ns at 15.625 ns (latch-up supervisor rail state), 582,783 cells, 93,498 registers, 19 SRAM macros | `make synth` | current |
| Equivalence of the synthesized netlist and the RTL, unit by unit | every unit and the top level proved | all 11 units and `brn_top` proved equivalent (`brn_cfg` with both clocks named and the data between them not checked, see Team tools, section 5) | `make synth` | current |
| Copies and voters of triplicated registers in the synthesized netlist | all | 207 registers, 5,457 bits: 16,371 of 16,371 copies and 5,457 of 5,457 majority voters | `make synth-tmr` | earlier |
| Single upsets in triplicated copies, synthesized netlist (rail state, period parity and bank in force, bank records) | no output changes | 4,404 upsets over 533 bits and 5 periods: outputs equal to the run without upsets in every tick, histograms equal to the model | `make test-netlist` | earlier |
| One single-bit upset in a network row, a counter word and a table word of the bank in force at 200,000 events/s | each kind counted exactly once, packets equal to the model | network row, counter word and table word each counted once (MEM_ERR5, MEM_ERR7 and MEM_ERR0 rose by 1), every packet equal to the model | `make test-top-robust` (case one_count_per_upset_200k) | current |
| Shaper heal over 8 scrub passes with no upset | no reload-pause count from the heal | 8 passes, 666 triggers, 0 reload pauses, every packet equal to the model | `make test-top-robust` (case shaper_heal_no_upset) | current |
| Every event that enters the feature unit leaves exactly once | proved | proved by k-induction, depth 2 | `make formal-feat` | current |
| Every event that enters the classifier ends in exactly one fate, through the 16-entry queue, pause and region reload | proved | base case passes, induction step fails at depths 2 and 6 (see the known issues); proved at depth 2 on the earlier design | `make formal-bnn` | current |
| Every fate that enters the histogram unit is counted once in its half, across swap, guard, close time-out flush and readout | proved | proved by k-induction, depth 4 (fate links) and depth 8 (counter words) | `make formal-hist` | current |
| Ingress tag rule (bank, parity and time of the trigger tick) | proved | proved by k-induction, depth 6 | `make formal-tag` | current |
| Line and branch coverage of the shipped RTL, whole design | at least 90 % each | lines 99.11 % (3,909 of 3,944), branches 98.12 % (1,458 of 1,486); every unit above 95 % of lines and 91 % of branches | `make coverage` | current |
| Cover points of the test plan | every point hit | 69 of 72 points hit; c_upload_command_refused, c_latchup_during_swap and c_boundary_takes_swap not hit (known issues) | `make coverage` | current |
| Layout unit by unit at 64 MHz, slow and fast corners, full size | every net routed, no router DRC, no negative slack | `brn_sys`, `brn_scrub` and `brn_sel` pass, `brn_cfg` misses slow setup by 0.031 ns (table below) | `make pnr-UNIT`, `make pnr-table` | current |
| Layout of the other seven units | as above | 7 of 7 pass (table below) | `make pnr-UNIT`, `make pnr-table` | earlier |
| Equivalence of each routed netlist and its RTL, macros at their pins | every unit proved | `brn_sys`, `brn_scrub`, `brn_sel` and `brn_cfg` proved (`brn_cfg` as in synthesis) | `make pnr-UNIT` | current |
| Equivalence of the other seven routed netlists | as above | 7 of 7 proved | `make pnr-UNIT` | earlier |
| Synthesized netlist started from unknown state, no timing | every control output as specified in reset and known after it | 31 control output bits as specified in reset and known for 1,024 ticks after it | `make test-netlist-x` | current |

The layout table below was measured with `make synth`, then `make pnr-UNIT` for each
unit and `make pnr-table`. The rows of `brn_cfg`, `brn_scrub`, `brn_sel` and `brn_sys`
were measured on the current design. `brn_cfg`, `brn_scrub` and `brn_sys` came from
the synthesis run made before the latch-up mask was registered, which changed none of
them, and `brn_sel` from the last run. The other rows were measured on the earlier
design. The port paths below come from the last synthesis run. Every unit was
laid out whole, at full size. Slacks are in ns at the slow (1.08 V) and fast (1.32 V) corners, area in
um2, and cells include buffers, clock tree, taps and hold cells.

| Unit | Cells | Area | Slow setup | Slow hold | Fast setup | Fast hold | DRC | Unrouted | Equivalence | Result |
|---|---|---|---|---|---|---|---|---|---|---|
| `brn_ingress` | 52,800 | 840,561 | +0.609 | +0.400 | +2.933 | +0.188 | 0 | 0 | proved | pass |
| `brn_shaper` | 156,579 | 3,411,379 | +0.699 | +0.471 | +2.828 | +0.122 | 0 | 0 | proved | pass |
| `brn_coinc` | 96,413 | 1,459,382 | +1.187 | +0.557 | +2.991 | +0.117 | 0 | 0 | proved | pass |
| `brn_feat` | 64,375 | 987,139 | +0.119 | +0.439 | +2.560 | +0.174 | 0 | 0 | proved | pass |
| `brn_bnn` | 152,945 | 3,876,407 | +0.291 | +0.321 | +1.655 | +0.041 | 0 | 0 | proved | pass |
| `brn_hist` | 15,131 | 292,219 | +0.068 | +0.438 | +1.601 | +0.183 | 0 | 0 | proved | pass |
| `brn_tlm` | 75,319 | 1,182,541 | +1.225 | +0.668 | +2.093 | +0.133 | 0 | 0 | proved | pass |
| `brn_cfg` | 44,459 | 678,451 | -0.031 | +0.347 | +1.581 | +0.120 | 0 | 0 | proved, crossings between clocks not checked | fail |
| `brn_scrub` | 16,726 | 225,299 | +0.235 | +0.454 | +2.594 | +0.183 | 0 | 0 | proved | pass |
| `brn_sel` | 71,266 | 805,759 | +0.563 | +0.480 | +2.711 | +0.179 | 0 | 0 | proved | pass |
| `brn_sys` | 52,935 | 774,212 | +0.435 | +0.497 | +2.655 | +0.138 | 0 | 0 | proved | pass |

Ports that reach the block's pins take the specification's budget. Between units a
handshake request is due at 30 % of the period and its ready at 60 % (65 % for the
ORed table-write ready), and a signal that leaves a register at 30 %, each edge the
same on both sides of the border, with its reason in `syn/pnr/brn_unit.sdc`. The 861
glue cells of `brn_top` are not laid out.

`make port-paths` times each unit's module of the synthesized netlist with the unit
constraints at both corners, without wires, and lists every pair of an input and an
output port joined by logic with no register. For this release the upload command,
the page-buffer request, the channel mask, the period record and the housekeeping
words of `brn_sys`, the scrub start of `brn_scrub` and the latch-up mask of `brn_sel`
were registered, so these three units have no such path left. The pairs that remain
are given in the following table, with the worst slack of each group in ns before
layout. Hold before layout counts no port buffer and no wire, so it is pessimistic.
With the extracted wires of the routed `brn_cfg`, every port-to-port path of that unit
held at least +0.307 ns at the fast corner, while two of them missed slow setup (known
issues). The other units were not laid out again.

| Unit | Input | Output | Slow setup | Fast hold | Why it stays |
|---|---|---|---|---|---|
| `brn_ingress`, `brn_shaper`, `brn_coinc`, `brn_feat`, `brn_bnn`, `brn_hist` | `s_scrub_valid`, `s_scrub_addr` | `s_scrub_ready` | +2.98 | -0.31 | ready of its own request, timed at the handshake edges |
| every table client (`brn_ingress`, `brn_shaper`, `brn_coinc`, `brn_feat`, `brn_bnn`, `brn_tlm`) | `cfg_wr_valid`, `cfg_wr_table` | `cfg_wr_ready` | +3.44 | -0.33 | ready of its own request, timed at the handshake edges |
| every table client | `cfg_wr_valid`, `cfg_wr_addr`, `cfg_wr_table` | `s_scrub_ready` | +1.62 | -0.18 | the scrub waits while a table write holds the memory, both requests leave registers at 30 % and the ready goes to a register at 60 % |
| `brn_coinc` | `rst_n` | `cfg_wr_ready` | +3.41 | -0.19 | the ready is low in reset, as every handshake requires |
| `brn_tlm` | `s_log_valid` | `s_log_ready` | +2.92 | -0.32 | ready of its own request, timed at the handshake edges |
| `brn_cfg` | `upl_cmd_op`, `upl_cmd_value` | `upl_cmd_accept` | +2.82 | -0.19 | accept of its own command, timed at the handshake edges |
| `brn_cfg` | `pb_req_valid` | `s_scrub_ready` | +3.83 | -0.30 | the scrub waits for a page-buffer access, both requests are timed at the handshake edges |
| `brn_cfg` | `cur_bank` | `busy` | +1.72 | -0.09 | not changed here (unit of another owner) |
| `brn_tlm` | `raw_en` | `busy` | +1.88 | -0.20 | not changed: `busy` requests the unit's clock, and a tick of delay there was not analysed |
| `brn_bnn` | `s_feat_valid` | `s_scrub_ready` | +2.43 | not listed | not changed here (unit of another owner) |
| `brn_cfg`, `brn_tlm`, `brn_bnn` | `rst_n`, `s_scrub_valid`, `s_scrub_addr`, the table write or page-buffer request, `s_feat_valid` (`brn_bnn`) | `fn_corrected` | -1.12 | -0.24 | fails before layout in `brn_bnn` and `brn_tlm`, and after layout in `brn_cfg` (known issues). The count leaves the ECC memory wrapper with no register (library and units of other owners, not changed here) |
| `brn_bnn` | `rst_n`, `s_feat_valid`, `s_scrub_valid`, `s_scrub_addr` | `queue_select`, `network_select` | +0.63 | -0.14 | SRAM selects for the activity counters, not changed here (unit of another owner) |
| `brn_hist` | `boundary_pulse`, `cur_parity`, `rst_n`, `s_scrub_valid`, `s_scrub_addr` | `sram_select` | -1.12 | -0.02 | fails before layout. SRAM select for the activity counters, not changed here (unit of another owner) |
| `brn_hist` | `boundary_pulse`, `cur_parity` | `half_free` | +2.04 | -0.23 | not changed here (unit of another owner) |
| `brn_hist` | `boundary_pulse`, `cur_parity` | `s_scrub_ready` | +1.52 | +0.12 | not changed here (unit of another owner) |

The setup figures of the failing groups came out better after layout in the earlier
design, where `brn_bnn`, `brn_hist` and `brn_tlm` passed, but they were not laid out
again on the current design.

The loss and swap runs were built before the top-level period and conservation checkers
were added, so they ran without them. The stress run and `make test-top` ran with them.

The shaper figure compares the design with a double-precision model of the same filter
fed with the same ADC samples. Fed with the pulse before ADC rounding, the same
filter gives 0.539 LSB RMS and 2.457 LSB maximum; that comparison is printed for
information by `make shaper-accuracy` and is not the gated figure. The shaper figure
was measured again on the shaper's final filter with its stage compare, with the same
result.

The netlist test runs outside CI. Its two cases drive the same stimulus, one with
single upsets injected into one copy at a time, and their output traces are compared
tick by tick. It was run again on the netlist of the earlier design. The control
outputs of the run from unknown state are the AXI4-Lite ready and valid outputs, the
AXI4-Stream valid and last, the SPI chip select, clock and data out, the rail and
channel enables and the interrupt.

The raw-event activity run drives a PPS edge every 6.25 ms to give housekeeping
packets, with 60-second periods so that the edges end no period. With a period ending
at every edge the histogram gate read 1.14 %, about 4,500 ticks a boundary.

The scrub pass time is taken from the pass start and end ticks at the scrub unit's
ports and checked against `SCRUB_PASS_TICKS`. The revisit figure adds the longest pass
measured to the longest start interval that `SCRUB_PERIOD` allows. The 200,000 events/s
case was run again after the reference model was corrected to take a `SCRUB_PERIOD`
write two ticks after its last handshake, and it now matches the model in every packet.
The target sets a four-hour time-out, since each case needs more than the default
1,200 s on a loaded machine.

Not run on the current design: the loss, swap, stress, activity, scrub, stage and
rail-off measurements, `make test-netlist`, `make synth-tmr` and the layout of seven
units.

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
- A reload request during the release wait of a stage or in the tick an upload command
  is accepted, and a scrub access to the page buffer in the tick of a register access,
  are not tested at the top level. At the top level a scrub write-back meets a
  configuration write to the same row only by chance; the exact meetings are covered by
  the unit tests.
- At the top level no unit raises a log entry in the first tick after reset, so the case
  `log_entry_first_tick` writes the output registers of the histogram and classifier
  units through public access.
- The raw-event model takes events in the order in which their last member result
  arrives; two events completed in the same tick are taken in trigger order, which the
  specification does not fix. A raw event whose trigger comes more than 2^31 ticks
  (33.5 s) after the previous selected one gets no token credit, as specified.
- The housekeeping snapshot is held in plain flops from the start of its packet until
  each word is loaded, so an upset in that window changes the copy of a count that the
  packet carries, though never the count itself.
- The dead-time rules of the reference model rest on a few timing details that the
  specification leaves open (queue entry freed in the staging tick, lone-event start,
  fate link spacing, feature unit spacing), listed in `dv/top/CASES.md`. The model has
  no classifier pause, so it never predicts RELOAD for a full queue. The stress run was
  made with seed 1 only, and the loss runs were made before the model had dead time.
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
- Only the top-level testbenches have case lists in `dv/tests/cases/`. The unit
  testbenches run every case they register.
