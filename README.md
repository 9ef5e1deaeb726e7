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
- Histogram and event-log packets on AXI4-Stream with CRC-32; AXI4-Lite register file in
  self-correcting triplicated registers.
- Boot from SPI NOR image A with fallback to image B and a rates-only safe mode; reboot
  into the shadow bank for the next boundary; region reload after an uncorrectable
  network word.
- Uploads of image A through a SECDED page buffer with sector erase, page program and
  flash CRC commands, and a stage into the shadow bank that swaps at the next boundary.
- Latch-up supervisor with expected-step masking of commanded load steps and permanent
  rail-off; all of its state triplicated.

The specification is `doc/interface.rst` (it includes the unit sections in `doc/spec/`).
The design review record is `doc/design_review.rst`. The C register header is
`sw/include/brn_regs.h`. The commands of the team's synthesis, layout, simulator and
equivalence tools are kept in `tools/` (see `tools/README.rst`).

## Building and testing

```
make test     # unit and top-level tests: the test command
make lint     # Verilator -Wall and slang on every shipped file list
make elab     # synthesis elaboration check: no latch, loop, undriven or multiply driven net
make formal   # formal proofs
make mutants  # planted one-line faults against their catching tests
make synth    # full-size synthesis at 64 MHz, slow corner (outside CI)
make measure-top  # loss and activity measurements at the top level
make measure-stage         # stage of a full image at the reset value of SPI_DIV
make measure-activity-raw  # activity at 1,000 events/s with raw events and housekeeping on
```

`.ci/run` installs the packages the project uses (Debian packages and a Python virtual
environment with numpy, onnx and onnxruntime) and runs lint, elab, formal, mutants and
test.

## Measured results

The figures below were measured in this repository by the make target named beside
each.

| Item | Requirement | Measured | Make target |
|---|---|---|---|
| Loss to queues and histogram swaps at 200,000 Poisson coincident events/s | at most 0.1 % | 0 of 11,274 events lost (60 periods, 59 ms of simulated time) | `make measure-loss` |
| Feature, classifier, histogram gates at 1,000 events/s | at most 1 % of ticks | 0.03 %, 0.19 %, 0.16 % | `make measure-activity` |
| Network, queue, counter SRAM selects at 1,000 events/s | at most 1 % of ticks | 0.16 %, 0.002 %, 0.02 % | `make measure-activity` |
| Rail-off from the first over-threshold sample | at most 320 ticks | worst 130 ticks over 120 latch-ups | `make sel-railoff` |
| Rail-off bound from the third over-threshold sample | 4 ticks (specified) | proved by k-induction, depth 8 | `make formal` |
| Peak height against a floating-point model of the same filter, noiseless pulses, every setting | 0.5 LSB RMS, 2 LSB max | 0.288 LSB RMS, 0.500 LSB max over 1,653 settings | `make shaper-accuracy` |
| Classifier throughput | about 146 ticks an event | 143 ticks, 447,552 events/s | `make test-bnn` (case throughput) |
| Boot of a 10,524-byte image at 16 MHz SCLK | about 6 ms | 336,994 ticks (5.27 ms) | `make test-cfg` (case boot_time_div1) |
| Stage of a 10,524-byte image at 16 MHz SCLK, command to end | none stated | 337,001 ticks (5.27 ms) | `make test-cfg` (case stage_time_div1) |
| Full-size synthesis, slow corner | 64 MHz | worst slack +0.57 ns at 15.625 ns, 392,699 cells, 61,936 registers, 19 SRAM macros | `make synth` |

The shaper figure compares the design with a double-precision model of the same filter
fed with the same ADC samples. Fed with the pulse before ADC rounding, the same
filter gives 0.539 LSB RMS and 2.457 LSB maximum; that comparison is printed for
information by `make shaper-accuracy` and is not the gated figure.

Not run: layout (`make pnr`), equivalence of the netlist, gate-level simulation, line
and branch coverage.

## Known issues

- The scrub unit (`brn_scrub`) is not built: no background scrub runs, `SCRUB_STATUS`
  reads 0 and every wrapper's scrub port is tied off. The 50 ms scrub pass is not met.
- The register side of uploads is not connected in this tree: `brn_top` ties the upload
  links idle until the register file decodes opcodes 0x20 to 0x23, forwards page-buffer
  accesses and shows FLASH_CRC, UPLOAD_STATUS, STATUS bit 12 and IRQ bit 9. The upload
  path is tested at unit level only; the top-level upload tests are not run.
- The scrub vectors of memory kind 9 (the page buffer) are declared in `brn_top` with
  every request idle, so the page buffer is scrubbed only in its unit test.
- A reload request for the shadow bank that arrives while a stage loads that bank waits
  for the stage, and is then answered as a released bank: the freshly staged swap is
  cancelled although the stage has rewritten the word.
- If a recovery from an illegal state finds the byte engine stopped between bytes of a
  02h command for 32 SCLK halves, chip select rises at a byte boundary and the part
  programs a partial page; the command ends with result 7.
- Raw-event and housekeeping packets are not built; RAW_SENT and RAW_DROPPED read 0 and
  the PRESCALE table is loaded but unused.
- The top-level upload cases (`make test-top-upload`) and the stage-time measurement
  (`make measure-stage`) have not been run against a top level in which both the upload
  path of the configuration engine and the register side of uploads are connected; the
  cases are listed in `dv/known_failures.txt` until they are.
- Meetings that need a region reload (a reload request while a stage loads, during its
  release wait or in the tick an upload command is accepted) and a scrub access to the
  page buffer in the tick of a register access are not tested at the top level.
- The raw-event model takes events in the order in which their last member result
  arrives; two events completed in the same tick are taken in trigger order, which the
  specification does not fix.
- Coverage, layout (`make pnr`), equivalence of the routed netlist, the netlist
  top-level test and the start-from-X reset check are not built.
- Formal proofs cover only the rail-off bound. The proofs that no period mixes images and
  of counter conservation at two channels are not written.
- The keep attributes of the triplicated registers hold in synthesis (all copies and
  voters were counted in one synthesized netlist by hand), but no make target counts
  them and no netlist simulation injects upsets.
- The synthesis self-check reports "simulated", not "proved", for 137 words, 64
  registers and 24 logic checks; the make gate accepts it.
- Loss at 200,000 events per second was measured over 11,274 events, so one lost event
  would read 0.009 %. In these runs at most 5 assembly slots were busy and the classifier
  queue never filled, so the reference model's dead-time prediction for full slots and a
  full queue is not exercised at the top level (it is at unit level).
- The top-level tests run about 25,000 ticks a second, so each top-level case is short
  (periods are ended by PPS jumps) and `LOCAL_TICK` rollover is reached by writing the
  counter's copies through public signal access.
- Mutants: the draw gave 20 control and 10 data rows rather than 15 and 15. M016 is
  waived (a reset value seen only in the first tick after reset). M023, M027 and M030
  were proved equivalent by k-induction on copies of their units outside the repository
  with SymbiYosys rather than eqy or mcy; those proofs are not re-run in CI.
- CI takes longer than the ten-minute aim (mainly the shaper accuracy test and the
  mutant builds).
- A single upset in a shaper pipeline register between the delay memories and the
  running sums offsets that channel's heights until its next filter restart.
- An uncorrectable INGRESS or SHAPER table word freezes the channel or flags its lane
  settle until the word is rewritten; nothing requests a reload of the parameter region
  from those units.
- Corrected ECC errors found by functional reads are corrected but not counted.
- Several drops of event-log entries in one tick count as one in `LOG_DROPPED`. The log
  FIFO is not ready in the first tick after reset, so an entry offered then is counted as
  dropped.
- The created and retired trigger counts of the histogram unit are not triplicated; an
  upset there delays that half's close until the close time-out, which the packet flags.
- An uncorrectable queue word that holds an event's tag drops the event; the close
  time-out accounts for it.
- `brn_sys_regs.v` (711 lines) is longer than the team's 600-line guide.
