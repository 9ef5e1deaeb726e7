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
  slow-pass flag and saturating error counts per kind; the ECC RAM wrappers give a
  waiting scrub access the port after 16 cycles.

The specification is `doc/interface.rst` (it includes the unit sections in `doc/spec/`).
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
make synth    # full-size synthesis at 64 MHz, slow corner, proved equal to the RTL (outside CI)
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
top-level testbenches link one of three models in `build/top/model/` instead of
verilating `brn_top` each. There is one model for each set of public-access flags
(none, every signal, the top level only), and it is verilated and compiled once.

`dv/tests/fixtures/` holds a reference configuration image and its field values, both
written by `gen_image.py` from the image layout of the interface specification.
`make test-fixtures` checks that the generator still writes the committed files, and
that the image builder and parser of the testbenches read every field, rebuild the same
bytes and report each header, region and image fault as the boot does.

The formal proofs, their cuts and depths are described in `dv/formal/proofs.rst`.

`.ci/run` installs the packages the project uses (Debian packages and a Python virtual
environment with numpy, onnx and onnxruntime) and runs lint, elab, formal, mutants and
test.

### CI time

The project aims at ten minutes for CI. `.ci/run` on a clean clone, with an empty
HOME and an empty compiler cache on an 8-core machine, took 2,439 s: about 1 minute of
packages, 2 minutes of lint, elaboration and proofs, 10 minutes of mutants and 24
minutes of `make test`. The seconds of each test target in that run are given in the
table below. The targets run side by side, so the longest top-level target sets the
test time.

| Target | Seconds | Target | Seconds |
|---|---|---|---|
| `test-bnn` | 306 | `test-top` | 741 |
| `test-shaper` | 281 | `test-top-scrub` | 1,337 |
| `test-cfg` | 165 | `test-top-telemetry` | 1,233 |
| `test-lib` | 167 | `test-top-upset` | 866 |
| `test-coinc` | 151 | `test-top-upload` | 750 |
| `test-feat` | 129 | `test-top-upload-reload` | 960 |
| `test-ingress` | 112 | `test-top-rails` | 301 |
| `test-sel` | 109 | `formal-conservation` | 85 |

The top-level testbenches share three `brn_top` models (one for each set of
public-access flags) instead of six builds. A mutant run stops at the first FAIL line
when its baseline printed none, so a killed mutant ends sooner, and a survivor still
runs every case. The test runner prints the seconds of every case ahead of its PASS or
FAIL line.

## Measured results

The figures below were measured in this repository by the make target named beside
each.

| Item | Requirement | Measured | Make target |
|---|---|---|---|
| Loss to queues and histogram swaps at 200,000 Poisson coincident events/s | at most 0.1 % | 0 of 209,575 events lost (three seeds of 350.1 ms, 1,050 ms at 199,600 events/s, resolution 0.0005 %) | `make measure-loss` |
| Loss with an image swap at every boundary (22 swaps, periods of 7 ms) at 200,000 coincident events/s | at most 0.1 % | 0 of 32,077 events lost (161.1 ms at 199,151 events/s, resolution 0.0031 %), 68 of them in the 1,000 ticks before a swap | `make measure-loss-swaps` |
| Stress at 400,000 particles/s with bursts that fill the slots and the queue | every trigger in one counter, dead time as the model predicts | TRIGGER equal to counters 0 to 36 in all 13 packets (7,765 triggers, 24.1 ms) and no checker assertion, all 16 slots busy for 253 ticks, queue full for 9,371 ticks, 344 dead-time fates (34 from the overflow tracker, 310 from the full queue), every counter of every packet equal to the model | `make measure-stress` |
| Feature, classifier, histogram gates at 1,000 events/s | at most 1 % of ticks | 0.03 %, 0.19 %, 0.16 % | `make measure-activity` |
| Network, queue, counter SRAM selects at 1,000 events/s | at most 1 % of ticks | 0.16 %, 0.002 %, 0.02 % | `make measure-activity` |
| Feature, classifier, histogram gates at 1,000 events/s with raw events and housekeeping on | at most 1 % of ticks | 0.03 %, 0.22 %, 0.04 % (44 raw-event and 8 housekeeping packets in 50 ms) | `make measure-activity-raw` |
| Network, queue, counter SRAM selects at 1,000 events/s with raw events and housekeeping on | at most 1 % of ticks | 0.19 %, 0.003 %, 0.02 % | `make measure-activity-raw` |
| Scrub pass at 200,000 events/s, SCRUB_PERIOD 2, a boundary and its readout placed on every pass start | full pass within 50 ms (3,200,000 ticks) | longest of 6 passes 4,442 ticks (0.069 ms) at 200,284 events/s | `make measure-scrub` |
| Scrub pass at 400,000 events/s, same schedule | full pass within 50 ms (3,200,000 ticks) | longest of 6 passes 5,129 ticks (0.080 ms) at 400,949 events/s | `make measure-scrub` |
| Word revisit at SCRUB_PERIOD 40 (40 x 65,536 ticks plus the longest pass measured) | at most 50 ms | 2,625,882 ticks (41.03 ms) at 200,000 events/s, 2,626,569 ticks (41.04 ms) at 400,000 events/s | `make measure-scrub` |
| Feature, classifier, histogram gates at 1,000 events/s with the scrub at its reset period | at most 1 % of ticks | 0.05 %, 0.27 %, 0.22 % (one scrub pass in 50 ms) | `make measure-scrub` |
| Network, queue, counter SRAM selects at 1,000 events/s with the scrub at its reset period | at most 1 % of ticks | 0.21 %, 0.004 %, 0.03 % | `make measure-scrub` |
| Stage of a full 10,524-byte image at SPI_DIV 1 (16 MHz SCLK), STAGE execution to interrupt | none (boot budget about 6 ms) | 337,002 ticks (5.27 ms) | `make measure-stage` |
| Rail-off from the first over-threshold sample | at most 320 ticks | worst 130 ticks over 120 latch-ups | `make sel-railoff` |
| Rail-off bound from the third over-threshold sample | 4 ticks (specified) | proved by k-induction, depth 8 | `make formal` |
| No period mixes images (period scheduler and bank release tracking) | proved | proved by k-induction, depth 12, 9 s | `make formal-period` |
| Counter conservation at two channels (coincidence unit) | proved | proved by k-induction, depth 1, 99 s | `make formal-conservation` |
| Mutants M023, M027 and M030 equivalent to the design | proved | proved by k-induction, depth 4 (13 s, 16 s, 72 s) | `make formal-mutants` |
| Planted mutants of the mutant table, each against its catching test | every row killed, proved equivalent or waived | 31 killed, 3 equivalent (proofs passed), 2 waived, no survivor | `make mutants` |
| Peak height against a floating-point model of the same filter, noiseless pulses, every setting | 0.5 LSB RMS, 2 LSB max | 0.288 LSB RMS, 0.500 LSB max over 1,653 settings | `make shaper-accuracy` |
| Classifier throughput | about 146 ticks an event | 143 ticks, 447,552 events/s | `make test-bnn` (case throughput) |
| Boot of a 10,524-byte image at 16 MHz SCLK | about 6 ms | 336,994 ticks (5.27 ms) | `make test-cfg` (case boot_time_div1) |
| Full-size synthesis, slow corner, units kept as modules | 64 MHz | worst slack +0.28 ns at 15.625 ns, 547,157 cells, 89,181 registers, 19 SRAM macros (synthesis and equivalence 12 minutes) | `make synth` |
| Equivalence of the synthesized netlist and the RTL, unit by unit | every unit and the top level proved | all 11 units and `brn_top` proved equivalent (`brn_cfg` with the check of a single clock off, because it runs on two) | `make synth` |
| Copies and voters of triplicated registers in the synthesized netlist | all | 157 registers, 4,601 bits: 13,803 of 13,803 copies and 4,601 of 4,601 majority voters | `make synth-tmr` |
| Single upsets in triplicated copies, synthesized netlist (rail state, period parity and bank in force, bank records) | no output changes | 4,404 upsets over 533 bits and 5 periods: outputs equal to the run without upsets in every tick, histograms equal to the model (run on the netlist of the previous synthesis, before the padded array reads and the classifier drop count) | `make test-netlist` |

The synthesis, equivalence, triplicated-register count and netlist upset figures were
measured on the design before the held parameter reports, the PRESCALE reload, the
exact log drop counts (which widen the supervisor's triplicated state), the
page-buffer write refusal and the classifier split. `make synth`, `make synth-tmr` and
`make test-netlist` were not run again after those changes.

The loss and swap runs were built before the top-level period and conservation checkers
were added, so they ran without them. The stress run and `make test-top` ran with them.

The shaper figure compares the design with a double-precision model of the same filter
fed with the same ADC samples. Fed with the pulse before ADC rounding, the same
filter gives 0.539 LSB RMS and 2.457 LSB maximum; that comparison is printed for
information by `make shaper-accuracy` and is not the gated figure.

The netlist test runs outside CI (about 5 minutes after `make synth`). Its two cases
drive the same stimulus, one with single upsets injected into one copy at a time, and
their output traces are compared tick by tick. A double upset at the end shows that
the injected values reach the logic.

The raw-event activity run drives a PPS edge every 6.25 ms to give housekeeping
packets, with 60-second periods so that the edges end no period. With a period ending
at every edge the histogram gate read 1.14 %, about 4,500 ticks a boundary.

The scrub pass time is taken from the pass start and end ticks at the scrub unit's
ports and checked against `SCRUB_PASS_TICKS`. The revisit figure adds the longest pass
measured to the longest start interval that `SCRUB_PERIOD` allows. Both pass cases meet
the time limits. The 400,000 events/s case also matches the model in every packet,
and the 200,000 events/s case fails on one event (see the known issues).
The target now sets a four-hour time-out, since each case needs more than the default
1,200 s on a loaded machine (the figures come from a run with `TEST_TIMEOUT=4800`).
The scrub, activity-with-scrub and stage figures were measured on the design before
the last changes (held parameter reports, the PRESCALE reload, exact log drop
counts, the classifier split and the page-buffer write refusal) and were not run again
after them; the two pass cases were run again after the model's scrub schedule was
corrected. The pass cases
were run a second time after their load check was corrected to count particles from
the start of the stimulus rather than from `init_done`, with the same pass figures.

Not run: layout (`make pnr`), equivalence of a routed netlist, line and branch
coverage.

## Known issues

- `make measure-scrub` fails in its 200,000 events/s case although every pass-time
  figure is within its limit. One event of period 5 is CLASS11 in the packet where the
  model gives RELOAD. The model's pass starts after the SCRUB_PERIOD write are 2 ticks
  earlier than the design's, so its heal request reaches one more sample, which heals
  channel 3 just before a trigger and flags that trigger settle. The specification
  gives the tick in which a SCRUB_PERIOD write reaches the start decision only through
  the bus timing of the system section (the register holds a write from the second
  tick after its last handshake), and the model takes the tick of the address
  handshake, so the model is 2 ticks early. The model is not yet corrected. The
  400,000 events/s case passes.
- `MEM_ERRk` and `SCRUB_STATUS` count detections, not distinct words. A word with a
  single upset is counted by every functional read that finds it before the scrub
  writes it back, and once more by the scrub, because the wrappers write back only
  after a scrub read.
- The shaper's self-heal restarts every channel once per scrub pass, so the triggers of
  each channel's settle time after the restart (up to 2k + m samples, 10 us at the
  longest setting, once every 32.8 ms at the reset pass period) end as reload pause.
- A parameter word reported uncorrectable during a region 0 reload of its bank starts
  no new reload, because that reload rewrites it. If the word is upset again after the
  running reload has already rewritten it, only the next scrub pass reports it again.
  A network row found while its bank waits for a reload is likewise left to the next
  pass, as the classifier section specifies.
- A reload request for the bank in force while a stage loads the shadow bank is tested
  at the top level (`make test-top-upload-reload`). A reload request during the release
  wait of a stage or in the tick an upload command is accepted, and a scrub access to
  the page buffer in the tick of a register access, are not tested at the top level.
  At the top level a scrub write-back meets a configuration write to the same row only
  by chance; the exact meetings are covered by the unit tests. A register write meeting a
  page-buffer write-back is directed (`writeback_meets_functional_write`).
- At the top level no unit raises a log entry in the first tick after reset, so the case
  `log_entry_first_tick` writes the output registers of the histogram and classifier units
  through public access. The coincidence unit's checker forbids an entry in that tick, so
  that unit is not used.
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
- Two details of the shaper heal are not fixed by the specification: whether the
  trigger sample counts in the distance of more than l + 1 samples that makes a channel
  quiet, and which sample is the first of the 256 before a forced heal. The values the
  model takes are listed in `dv/top/CASES.md`.
- The proof that no period mixes images covers the period scheduler and the bank release
  tracking. A region reload lies outside its cut (it rewrites the same image), and the
  tag rule of the ingress is assumed, not proved. The conservation proof covers only
  the coincidence unit at two channels; the queue, the classifier pause and the close
  time-out flush are checked by the top-level conservation checker in simulation.
- The synthesis self-check reports "simulated", not "proved", for some of its checks.
  `make synth` does not take that as a proof: it proves the netlist equal to the RTL
  unit by unit with the equivalence checker and fails unless every unit and the top
  level pass. A proof of the whole netlist at once gave no answer within 50 minutes, so
  units are kept as modules in synthesis. The worst path (+0.28 ns) runs inside the
  triplicated state of a latch-up rail, from the vote of the baseline accumulator
  through about 50 gates to the next accumulator value.
- The top-level tests run about 25,000 ticks a second, so each top-level case is short
  (periods are ended by PPS jumps) and `LOCAL_TICK` rollover is reached by writing the
  counter's copies through public signal access.
- Mutants: the table holds 20 control and 16 data rows rather than half and half. The
  first draw gave 20 control and 10 data rows. M022 and M026 left the table when the
  two-bank table logic moved into a shared primitive, and the draw that replaced them
  (M037, M038) gave two more control rows. The scrub unit's six rows were drawn from
  data lines only. M016 is waived (a reset value seen only in the first tick after
  reset), and M037 is waived (a limit value that is never read while it differs); these
  are the two waivers allowed. M023, M027 and M030 count as equivalent only when their
  proofs (`make formal-mutants`, SymbiYosys, see `dv/formal/proofs.rst`) pass. The M023
  and M027 proofs compare the mutated unit with the design's own value of the mutated
  register, so the claim that nothing else reads that register rests on the code.
- CI takes 2,439 s, four times the ten-minute aim. The long parts are the top-level
  scrub and telemetry cases (about 22 and 20 minutes, with `raw_every_event_1k` alone
  about 12 minutes) and the mutant run (10 minutes).
- `formal-conservation` and the test runs have wall-clock limits (300 s for the proof,
  1,200 s for a test binary or top-level case), so on a loaded machine they can fail
  without a design fault. Under a load of about 30 on 8 cores the conservation proof
  used 26 s of process time in 300 s. The configuration engine's cases now run as
  separate processes, each under the limit, and the top-level telemetry cases have a
  one-hour limit because `raw_every_event_1k` alone takes about 12 minutes.
- Only the top-level testbenches have case lists in `dv/tests/cases/`. The unit
  testbenches run every case they register.
- `brn_top.v` is 919 lines long, past the team's 600-line guide, because it holds only
  the wiring of the eleven units and splitting it would add a level of hierarchy
  without a function of its own.
