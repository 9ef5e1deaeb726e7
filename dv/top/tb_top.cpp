// ============================================================================
// tb_top.cpp : top-level cases of brn_top against the reference model
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <set>
#include <string>

#include "brn_bench.h"
#include "brn_spec_regs.h"

using namespace brn;

namespace {

constexpr uint64_t kSpacing = 24000;  // ticks between driven PPS edges

void boot_log_checks(TopEnv& env, const model::BootPrediction& expected) {
  const auto entries = log_entries(env.epoch());
  if (expected.result_a != kBootGood && expected.result_a != kBootNotTried) {
    const LogEntry* bad = first_code(entries, reg::kLogImageBad);
    CHECK(bad != nullptr);
    if (bad) CHECK_EQ(bad->argument, uint32_t(kSourceA) | uint32_t(expected.result_a) << 2);
  }
  if (expected.safe) {
    CHECK_EQ(count_code(entries, reg::kLogSafeMode), 1);
    CHECK_EQ(count_code(entries, reg::kLogBootGood), 0);
  } else {
    const LogEntry* good = first_code(entries, reg::kLogBootGood);
    CHECK(good != nullptr);
    if (good) CHECK_EQ(good->argument, uint32_t(expected.source) | uint32_t(expected.version) << 8);
  }
  const LogEntry* activate = first_code(entries, reg::kLogActivate);
  CHECK(activate != nullptr);
  if (activate) CHECK_EQ(activate->argument, uint32_t(expected.source) << 1);
}

// Flash commands of one boot: status polls, then one continuous read per slot tried.
void boot_flash_checks(TopEnv& env, const model::BootPrediction& expected, std::size_t first = 0) {
  std::vector<const FlashCommand*> reads;
  const auto& commands = env.flash().commands();
  for (std::size_t index = first; index < commands.size(); ++index) {
    const FlashCommand& command = commands[index];
    if (command.opcode == 0x03) reads.push_back(&command);
    CHECK(command.opcode == 0x03 || command.opcode == 0x05);
  }
  const std::size_t slots = expected.result_a == kBootGood || expected.result_a == kBootTimeout ? 1 : 2;
  const std::size_t wanted = expected.result_a == kBootTimeout ? (expected.result_b == kBootTimeout ? 0 : 1) : slots;
  CHECK_EQ(reads.size(), wanted);
  if (!reads.empty() && expected.result_a != kBootTimeout) {
    CHECK_EQ(reads[0]->address, kImageAAddress);
    if (expected.result_a == kBootGood) CHECK_GE(reads[0]->bytes_out, uint64_t(kImageBytes));
  }
  if (expected.source == kSourceB) {
    CHECK_EQ(reads.back()->address, kImageBAddress);
    CHECK_GE(reads.back()->bytes_out, uint64_t(kImageBytes));
  }
  if (!commands.empty()) CHECK_EQ(int(commands[first].opcode), 0x05);
  // Chip select high for at least four SCLK periods between commands
  for (std::size_t index = first + 1; index < commands.size(); ++index) {
    if (commands[index].max_half > 0) CHECK_GE(commands[index].cs_high_before, 8 * commands[index].max_half);
  }
}

BenchOptions traffic_options(double rate, const std::array<ShaperSetting, 4>& lanes,
                             const Backpressure& backpressure = {0.8, 2e-4, 50, 1500}) {
  BenchOptions options;
  options.rate         = rate;
  options.lanes        = lanes;
  options.backpressure = backpressure;
  return options;
}

std::array<ShaperSetting, 4> mixed_lanes() {
  std::array<ShaperSetting, 4> lanes = lanes_of(8, 4, 60);
  lanes[1] = ShaperSetting{24, 12, 0, 120.0};
  lanes[2] = ShaperSetting{64, 32, 0, 300.0};
  lanes[3] = ShaperSetting{12, 20, 50, 80.0};
  return lanes;
}

// Poisson traffic on a booted bench, every histogram packet compared.
void traffic_case(Bench& bench, int periods, uint64_t spacing) {
  bench.check_boot_registers();
  bench.periods(periods, spacing);
  const int compared = bench.compare();
  CHECK_GE(compared, periods - 1);
  check_lengths(bench.env(), bench.env().epoch());
  bench.summary("traffic");
  const auto& stats = bench.env().epoch().model->stats();
  std::printf("  model: %llu triggers, %llu events, %d slots at most, queue at most %d\n",
              static_cast<unsigned long long>(stats.triggers), static_cast<unsigned long long>(stats.events),
              stats.max_open_slots, stats.max_queue);
  bench.env().check_clean();
}

}  // namespace

// ---- Registers ---------------------------------------------------------------------

TEST_CASE(registers_access) {
  BenchOptions options;
  options.rate = 0;
  Bench bench(options);
  TopEnv& env = bench.env();
  env.reset();

  // Presented in the first tick after reset, taken after initialization.
  const int first = env.axil().read(reg::kStatus, true);
  env.run_until([&] { return env.axil().done(first); }, 2000);
  const AxilResult& status = env.axil().result(first);
  CHECK(status.done);
  CHECK_EQ(status.offer_tick, env.epoch().origin);
  CHECK_LE(status.accept_tick, env.epoch().origin + kInitTicks + 2);
  CHECK(status.data & reg::kStatusInitDone);

  CHECK_EQ(env.read(reg::kId), reg::kIdValue);
  CHECK_EQ(env.read(reg::kVersion), reg::kVersionValue);

  // The reset value of every register is read by register_reset_values.

  // Refused accesses answer SLVERR and change nothing
  uint8_t response = 0;
  env.read(0x3F0, &response);
  CHECK_EQ(int(response), int(kRespSlverr));
  env.read(0x174, &response);
  CHECK_EQ(int(response), int(kRespSlverr));
  env.read(0x500, &response);
  CHECK_EQ(int(response), int(kRespSlverr));

  // The page buffer is mapped and holds its zero initialization
  CHECK_EQ(env.read(0x400, &response), 0u);
  CHECK_EQ(int(response), int(kRespOkay));
  CHECK_EQ(env.read(0x4FC, &response), 0u);
  CHECK_EQ(int(response), int(kRespOkay));
  CHECK_EQ(int(env.write(0x3F0, 1)), int(kRespSlverr));
  CHECK_EQ(int(env.write(reg::kId, 0)), int(kRespSlverr));
  CHECK_EQ(int(env.write(reg::kCtrl, 3, 0x7)), int(kRespSlverr));
  CHECK_EQ(env.read(reg::kCtrl), 0u);
  CHECK_EQ(int(env.write(reg::kPeriodLen, 0)), int(kRespSlverr));
  CHECK_EQ(int(env.write(reg::kPeriodLen, 61)), int(kRespSlverr));
  CHECK_EQ(env.read(reg::kPeriodLen), 10u);
  CHECK_EQ(int(env.write(reg::kPeriodLen, 60)), int(kRespOkay));
  CHECK_EQ(env.read(reg::kPeriodLen), 60u);
  CHECK_EQ(int(env.write(reg::kPpsTol, 0)), int(kRespSlverr));
  CHECK_EQ(int(env.write(reg::kPpsTol, 1000001)), int(kRespSlverr));
  CHECK_EQ(int(env.write(reg::kFlashTimeout, 0)), int(kRespSlverr));
  CHECK_EQ(int(env.write(reg::kWdogLimit, 0)), int(kRespSlverr));
  CHECK_EQ(int(env.write(reg::kRailHoldoff, 101)), int(kRespSlverr));
  CHECK_EQ(int(env.write(reg::kRailBaseShift, 9)), int(kRespSlverr));
  CHECK_EQ(int(env.write(reg::kCommand, 0x7F)), int(kRespSlverr));
  CHECK_EQ(int(env.write(reg::kCommand, reg::kCmdRailClear | 0 << 8)), int(kRespSlverr));
  CHECK_EQ(int(env.write(reg::kCommand, reg::kCmdRailNotice | 4 << 8)), int(kRespSlverr));

  // The boot runs now, so a REBOOT is refused
  CHECK(env.read(reg::kStatus) & reg::kStatusCfgBusy);
  CHECK_EQ(int(env.write(reg::kCommand, reg::kCmdReboot)), int(kRespSlverr));

  // Free-running time
  const uint32_t first_tick = env.read(reg::kLocalTick);
  env.run(1000);
  const uint32_t second_tick = env.read(reg::kLocalTick);
  CHECK_GE(second_tick - first_tick, 1000u);
  CHECK_LE(second_tick - first_tick, 1100u);
  const uint32_t low  = env.read(reg::kMtimeLo);
  const uint32_t high = env.read(reg::kMtimeHi);
  CHECK_EQ(high, 0u);
  CHECK_GE(low, second_tick);
  CHECK_LE(low - second_tick, 200u);
  env.check_clean();
}

// Reads every word of the 12-bit space after reset while the boot runs. Mapped words
// must read the reset value of the specification's register map, unmapped ones SLVERR.
TEST_CASE(register_reset_values) {
  BenchOptions options;
  options.rate = 0;
  Bench bench(options);
  TopEnv& env = bench.env();
  env.reset();

  std::set<uint32_t> mapped;
  uint64_t           mission_at_latch = 0;
  int                counted          = 0;
  for (const spec::RegisterReset& item : spec::kRegisterResets) {
    mapped.insert(item.offset);
    const int id = env.axil().read(item.offset);
    if (!env.run_until([&] { return env.axil().done(id); }, 20000)) {
      FAIL_CHECK(item.name << ": read did not complete");
      continue;
    }
    const AxilResult& result = env.axil().result(id);

    // The read takes the value of its execution tick, the tick after the address handshake.
    const uint64_t executed = result.accept_tick + 1;
    const uint32_t ticks    = env.local(executed);
    uint32_t       want     = item.value;
    switch (item.kind) {
      case spec::ReadKind::Ticks:
        want = ticks;
        break;
      case spec::ReadKind::Latched:
        want = static_cast<uint32_t>(mission_at_latch >> 32);
        break;
      case spec::ReadKind::Counted:
        // Initialization only, since nothing has woken the unit yet
        ++counted;
        break;
      case spec::ReadKind::WriteOnly:
      case spec::ReadKind::Value:
        break;
    }
    if (item.offset == reg::kMtimeLo) mission_at_latch = ticks;

    if (result.resp != kRespOkay) FAIL_CHECK(item.name << ": response " << int(result.resp));
    else note_check();
    if (result.data != want)
      FAIL_CHECK(item.name << " (0x" << std::hex << item.offset << ") reads 0x" << result.data << ", spec 0x" << want);
    else note_check();
  }
  CHECK_GT(mapped.size(), 0u);
  CHECK_GT(counted, 0);

  // ACT_CFG follows ACT_TICKS only while the boot holds the configuration gate.
  CHECK(env.read(reg::kStatus) & reg::kStatusCfgBusy);

  // Every other word of the 12-bit space is unmapped.
  int unmapped = 0;
  for (uint32_t address = 0; address < 0x1000; address += 4) {
    if (mapped.count(address)) continue;
    ++unmapped;
    uint8_t        response = kRespOkay;
    const uint32_t data     = env.read(static_cast<uint16_t>(address), &response);
    if (response != kRespSlverr || data != 0)
      FAIL_CHECK("unmapped 0x" << std::hex << address << " answers " << int(response) << " with 0x" << data);
    else note_check();
  }
  std::printf("  %zu mapped words, %d unmapped words read\n", mapped.size(), unmapped);
  env.check_clean();
}

// ---- Boot and event path ---------------------------------------------------------------

BENCH_CASE(boot_good, BenchOptions{.rate = 20000}) {
  bench.check_boot_registers();
  CHECK_EQ(bench.env().read(reg::kBank1Record), 0u);
  CHECK_EQ(bench.env().read(reg::kPeriodNum), 0u);
  boot_flash_checks(bench.env(), bench.prediction());
  bench.periods(2, kSpacing);
  CHECK_EQ(bench.env().read(reg::kPeriodNum), 2u);
  bench.compare();
  boot_log_checks(bench.env(), bench.prediction());
  const auto hists = bench.env().histograms(bench.env().epoch());
  REQUIRE(!hists.empty());
  CHECK_EQ(hists[0].period, 0u);
  CHECK_EQ(hists[0].version, bench.image_a().version);
  CHECK_EQ(hists[0].source, int(kSourceA));
  CHECK_EQ(hists[0].length_sec, 1u);
  CHECK(bench.env().read(reg::kIrqStatus) & reg::kIrqHistReady);
  bench.summary("boot_good");
  bench.env().check_clean();
}

BENCH_CASE(event_path_1k, traffic_options(1000.0, lanes_of(16, 8, 100))) { traffic_case(bench, 3, 250000); }

BENCH_CASE(event_path_50k, traffic_options(50000.0, lanes_of(32, 16, 200, 60))) { traffic_case(bench, 4, kSpacing); }

BENCH_CASE(event_path_200k, traffic_options(200000.0, mixed_lanes())) { traffic_case(bench, 6, kSpacing); }

BENCH_CASE(event_path_backpressure,
           traffic_options(100000.0, lanes_of(16, 8, 100), Backpressure{0.3, 1e-3, 200, 6000})) {
  traffic_case(bench, 5, 30000);
}

// ---- Same-tick triggers (R2) ------------------------------------------------------------

BENCH_CASE(same_tick_triggers, BenchOptions{.rate = 0}) {
  TopEnv& env = bench.env();

  // Slot 0 of streams 0, 2 and 3 (F1 pad 0, F2 pad 2, B1) in one tick; F1 pad 4 and F2
  // pad 3 one tick apart; F1, F2 and AC1 in one tick (veto); two F1 pads with F2.
  const uint64_t base = (env.now() + 4000) & ~uint64_t{3};
  int particles = 0;
  for (int repeat = 0; repeat < 12; ++repeat) {
    const uint64_t at = base + 12000 * repeat;
    sharp_particle(env.generator(), at, {0, 8, 12});
    sharp_particle(env.generator(), at + 3000, {4, 9});
    sharp_particle(env.generator(), at + 6002, {2, 6, 14});
    sharp_particle(env.generator(), at + 9000, {0, 4, 8});
    particles += 4;
  }
  env.run(base + 12000 * 12 - env.now());
  bench.periods(2, 20000);

  CHECK_GT(bench.compare(), 0);
  uint32_t triggers = 0, nocoinc = 0, veto = 0;
  for (const HistogramPacket& hist : env.histograms(env.epoch())) {
    triggers += hist.counters[model::kCntTrigger];
    nocoinc += hist.counters[model::kCntNocoinc];
    veto += hist.counters[model::kCntVeto];
  }
  CHECK_EQ(triggers, uint32_t(particles));
  CHECK_EQ(nocoinc, 0u);
  CHECK_EQ(veto, uint32_t(particles / 4));
  env.check_clean();
}

// ---- Channel mask ------------------------------------------------------------------------

// Channels 3 and 14 are disabled in mid-period, away from any particle: they raise no
// trigger from then on, feature vectors lose them, and the headers report the change.
BENCH_CASE(channel_mask_change, BenchOptions{.rate = 100000}) {
  bench.check_mask = false;
  TopEnv& env = bench.env();
  bench.periods(1, kSpacing, 8000);

  const uint16_t mask = 0xFFFF & ~((1u << 3) | (1u << 14));
  env.generator().pause(env.now(), env.now() + 6000);
  env.run(3000);
  CHECK(env.write_ok(reg::kChanEn, mask));
  CHECK(env.run_until([&] { return env.outputs().chan_en == mask; }, 100));
  env.run(3000);
  bench.periods(2, kSpacing);

  CHECK_GE(bench.compare(), 3);
  const auto hists = env.histograms(env.epoch());
  REQUIRE(hists.size() >= 3);
  CHECK_EQ(hists[0].chan_mask, 0xFFFF);
  CHECK(!hists[0].mask_changed);
  CHECK_EQ(hists[1].chan_mask, 0xFFFF);
  CHECK(hists[1].mask_changed);
  CHECK_EQ(hists[2].chan_mask, mask);
  CHECK(!hists[2].mask_changed);
  CHECK_EQ(hists[2].counters[model::kCntSingles0 + 3], 0u);
  CHECK_EQ(hists[2].counters[model::kCntSingles0 + 14], 0u);
  CHECK_GT(hists[2].counters[model::kCntSingles0 + 2], 0u);
  env.check_clean();
}

// ---- Period boundaries (R1) -----------------------------------------------------------

BENCH_CASE(boundary_burst, BenchOptions{.rate = 400000}) {
  TopEnv& env = bench.env();
  env.run(2000);

  // Besides the Poisson burst, a prompt particle straddles each boundary: F1 opens the
  // event a few ticks before the boundary tick and F2 joins after it.
  for (int index = 0; index < 6; ++index) {
    const uint64_t edge     = env.now() + 1000;
    const uint64_t boundary = edge + 4;
    const int offset        = index - 3;
    sharp_particle(env.generator(), boundary + offset - 2, {1});
    sharp_particle(env.generator(), boundary + offset + 2, {7});
    env.pps_at(edge);
    env.run(kSpacing);
  }
  env.run(30000);
  CHECK_GE(bench.compare(), 5);
  check_lengths(env, env.epoch());
  bench.summary("burst");
  env.check_clean();
}

BENCH_CASE(boundary_defer, BenchOptions{.rate = 50000, .backpressure = Backpressure{1.0, 0.0, 0, 0}}) {
  TopEnv& env = bench.env();

  // Period 0 ends; its packet is held back until after the fourth of the next five
  // second ticks, so the boundaries at the first three are deferred.
  env.pps_train(1, kSpacing);
  const uint64_t hold_from = env.now();
  env.sink().hold_off(hold_from, hold_from + 3 * kSpacing + 8000);
  bool deferred_seen = false;
  for (int index = 0; index < 5; ++index) {
    const uint64_t edge = hold_from + 10000 + index * kSpacing;
    env.pps_at(edge);
    env.run(edge + kSpacing / 2 - env.now());
    deferred_seen = deferred_seen || (env.read(reg::kStatus) & reg::kStatusDeferred);
  }
  env.run(40000);

  // Half 0 is free again only after the hold, so period 1 takes four second ticks and
  // period 2 the fifth.
  CHECK(deferred_seen);
  CHECK_GE(bench.compare(), 3);
  check_lengths(env, env.epoch());
  const auto hists = env.histograms(env.epoch());
  REQUIRE(hists.size() >= 3);
  CHECK_EQ(hists[1].length_sec, 4u);
  CHECK_EQ(hists[2].length_sec, 1u);
  const auto entries = log_entries(env.epoch());
  CHECK_EQ(count_code(entries, reg::kLogBoundaryDefer), 1);  // once per deferred boundary
  for (const LogEntry& entry : entries) {
    if (entry.code == reg::kLogBoundaryDefer) CHECK_EQ(entry.argument, 1u);
  }
  env.check_clean();
}

// ---- Resets -------------------------------------------------------------------------------

BENCH_CASE(reset_mid_traffic, BenchOptions{.rate = 100000, .backpressure = Backpressure{0.5, 0.0, 0, 0}}) {
  TopEnv& env = bench.env();
  bench.periods(2, kSpacing, 4000);

  // Reset while a packet is on the stream.
  CHECK(env.run_until([&] { return env.sink().mid_packet(); }, 200000));
  const std::size_t before = env.epoch().packets.size();
  CHECK_GE(bench.compare(), 1);
  bench.reset_and_configure();
  CHECK_EQ(env.epochs().size(), 2u);
  REQUIRE(bench.boot());
  bench.check_boot_registers();
  CHECK_EQ(env.read(reg::kPeriodNum), 0u);
  bench.periods(2, kSpacing);
  CHECK_GE(bench.compare(), 2);

  // Reset right after a boundary, with events in every stage.
  env.pps_at(env.now() + 1000);
  env.run(1100);
  bench.reset_and_configure();
  CHECK_EQ(env.epochs().size(), 3u);
  REQUIRE(bench.boot());
  bench.periods(2, kSpacing);
  CHECK_GE(bench.compare(), 2);
  CHECK_GT(before, 0u);
  env.check_clean();
}

// ---- Time --------------------------------------------------------------------------------

BENCH_CASE(pps_jump_and_time_load, BenchOptions{.rate = 30000}) {
  TopEnv& env = bench.env();
  env.pps_train(1, kSpacing);
  env.run(10000);

  // Load mission time just below a carry into the high word, at the next edge.
  const uint64_t load = 0x1FFFFF000ull;
  CHECK(env.write_ok(reg::kTimeLoadLo, static_cast<uint32_t>(load)));
  CHECK(env.write_ok(reg::kTimeLoadHi, static_cast<uint32_t>(load >> 32)));
  CHECK(env.write_ok(reg::kTimeCtrl, 1));
  CHECK_EQ(env.read(reg::kTimeCtrl), 1u);
  const uint64_t load_edge = env.now() + 2000;
  env.pps_at(load_edge);
  env.run(load_edge + 3000 - env.now());
  CHECK_EQ(env.read(reg::kTimeCtrl), 0u);
  const uint64_t load_tick = load_edge + 3;

  // An edge inside the tolerance only re-aligns; the two after it are jumps again.
  const uint64_t realign_edge = env.now();
  env.pps_at(realign_edge, false);
  const uint64_t realign = realign_edge + 3;
  env.run(12000);
  env.pps_at(env.now());
  env.run(kSpacing);
  env.pps_at(env.now());
  env.run(30000);

  const uint32_t low  = env.read(reg::kMtimeLo);
  const uint64_t read_tick = env.now();
  const uint32_t high = env.read(reg::kMtimeHi);
  const uint64_t mtime = uint64_t{high} << 32 | low;
  CHECK_EQ(high, 2u);
  const int64_t lag = static_cast<int64_t>(load + (read_tick - load_tick)) - static_cast<int64_t>(mtime);
  CHECK_GE(lag, 0);
  CHECK_LE(lag, 40);

  const uint32_t pps = env.read(reg::kPpsStatus);
  CHECK_EQ(pps & 0xFFFF, 4u);
  CHECK(pps & (1u << 16));
  CHECK(env.read(reg::kIrqStatus) & reg::kIrqPpsJump);

  // Headers and packet times follow the loaded time.
  const Epoch& epoch = env.epoch();
  for (const HistogramPacket& hist : env.histograms(epoch)) {
    const uint64_t start = epoch.bench_tick(hist.start_tick);
    if (start >= load_tick) CHECK_EQ(hist.start_mtime, load + (start - load_tick));
  }
  for (const Packet& packet : epoch.packets) {
    if (packet.offer_tick > load_tick) CHECK_EQ(packet.mtime, load + (packet.offer_tick - load_tick));
  }
  CHECK(env.compare_with_model(epoch) >= 3);
  env.check_period_starts(epoch);

  // PPS_JUMP arguments are the flywheel count in each edge tick: 0 in the tick after a
  // second tick or a re-alignment, and 0 in the first tick after reset.
  const auto entries = log_entries(epoch);
  CHECK_EQ(count_code(entries, reg::kLogTimeLoaded), 1);
  std::vector<uint32_t> jumps;
  for (const LogEntry& entry : entries) {
    if (entry.code == reg::kLogPpsJump) jumps.push_back(entry.argument);
  }
  REQUIRE(jumps.size() == 4u);
  const auto& seconds = epoch.second_ticks;
  CHECK_EQ(jumps[0], static_cast<uint32_t>(seconds[0] - epoch.origin) & 0xFFFFFF);
  CHECK_EQ(jumps[1], static_cast<uint32_t>(seconds[1] - seconds[0] - 1) & 0xFFFFFF);
  CHECK_EQ(jumps[2], static_cast<uint32_t>(seconds[2] - realign - 1) & 0xFFFFFF);
  CHECK_EQ(jumps[3], static_cast<uint32_t>(seconds[3] - seconds[2] - 1) & 0xFFFFFF);
  env.check_clean();
}

// ---- Boot fallbacks ----------------------------------------------------------------------------

namespace {

void fallback_case(const BenchOptions& options, bool timeout_a = false, bool timeout_b = false) {
  Bench bench(options);
  TopEnv& env = bench.env();
  if (timeout_a || timeout_b) bench.set_prediction(model::predict_boot(env.flash().memory(), timeout_a, timeout_b));
  bench.reset_and_configure();
  REQUIRE(bench.boot());
  bench.check_boot_registers();
  boot_flash_checks(env, bench.prediction());
  CHECK_EQ(env.read(reg::kBank1Record), 0u);
  bench.periods(2, kSpacing);
  boot_log_checks(env, bench.prediction());
  CHECK_GE(bench.compare(), 2);
  if (bench.prediction().safe) {
    // The safe set keeps triggers and singles; every created trigger is reload pause.
    uint32_t triggers = 0;
    for (const HistogramPacket& hist : env.histograms(env.epoch())) {
      CHECK_EQ(hist.counters[model::kCntReload], hist.counters[model::kCntTrigger]);
      triggers += hist.counters[model::kCntTrigger];
    }
    CHECK_GT(triggers, 0u);
    CHECK(env.read(reg::kStatus) & reg::kStatusSafeMode);
  }
  env.check_clean();
}

}  // namespace

TEST_CASE(boot_a_bad_header) {
  BenchOptions options;
  options.corrupt_a = Corruption::kMagic;
  fallback_case(options);
}

TEST_CASE(boot_a_bad_format) {
  BenchOptions options;
  options.corrupt_a = Corruption::kFormat;
  fallback_case(options);
}

TEST_CASE(boot_a_bad_length) {
  BenchOptions options;
  options.corrupt_a = Corruption::kLength;
  fallback_case(options);
}

TEST_CASE(boot_a_bad_image_crc) {
  BenchOptions options;
  options.corrupt_a = Corruption::kImageCrc;
  fallback_case(options);
}

TEST_CASE(boot_a_bad_region_crc) {
  BenchOptions options;
  options.corrupt_a      = Corruption::kRegionCrc;
  options.corrupt_region = 9;
  fallback_case(options);
}

TEST_CASE(boot_a_bad_region_data) {
  BenchOptions options;
  options.corrupt_a      = Corruption::kRegionData;
  options.corrupt_region = 0;
  fallback_case(options);
}

TEST_CASE(boot_both_bad_safe_mode) {
  BenchOptions options;
  options.corrupt_a = Corruption::kImageCrc;
  options.corrupt_b = Corruption::kLength;
  fallback_case(options);
}

TEST_CASE(boot_flash_busy) {
  BenchOptions options;
  options.flash_busy = 150000;
  Bench bench(options);
  TopEnv& env = bench.env();
  bench.reset_and_configure();
  REQUIRE(bench.boot());
  bench.check_boot_registers();
  boot_flash_checks(env, bench.prediction());
  bool busy_seen = false;
  for (const FlashCommand& command : env.flash().commands()) {
    busy_seen = busy_seen || command.busy_seen;
    if (command.opcode == 0x03) CHECK_GE(command.start_tick, env.epoch().origin + 150000);
  }
  CHECK(busy_seen);
  bench.periods(2, kSpacing);
  CHECK_GE(bench.compare(), 2);
  env.check_clean();
}

TEST_CASE(reboot_flash_timeout) {
  // A REBOOT with FLASH_TIMEOUT = 1 (65,536 ticks) while the part stays busy for 100,000
  // ticks: A times out, B is staged into bank 1 and swapped in at the next boundary.
  BenchOptions options;
  options.rate   = 30000;
  options.budget = 40000000;
  Bench bench(options);
  TopEnv& env = bench.env();
  env.set_model_image(bench.image_a(), &bench.image_b());
  bench.reset_and_configure();
  REQUIRE(bench.boot());
  env.epoch().image_slots[uint32_t(kSourceB) << 16 | bench.image_b().version] = 1;
  bench.periods(1, kSpacing, 8000);

  CHECK(env.write_ok(reg::kFlashTimeout, 1));
  CHECK(env.write_ok(reg::kIrqStatus, reg::kIrqBootDone));
  const std::size_t first = env.flash().commands().size();
  env.flash().set_busy_until(env.now() + 100000);
  CHECK_EQ(int(env.write(reg::kCommand, reg::kCmdReboot)), int(kRespOkay));
  bool finished = false;
  for (int poll = 0; poll < 200 && !finished; ++poll) {
    env.run(4096);
    finished = !(env.read(reg::kStatus) & reg::kStatusCfgBusy);
  }
  REQUIRE(finished);

  const uint32_t expected_status = uint32_t(kBootTimeout) | uint32_t(kBootGood) << 4 | reg::kBootDone;
  CHECK_EQ(env.read(reg::kBootStatus), expected_status);
  CHECK_EQ(env.read(reg::kBank1Record), uint32_t(kSourceB) | 1u << 2 | uint32_t(bench.image_b().version) << 16);
  CHECK(env.read(reg::kStatus) & reg::kStatusSwapPending);
  CHECK(env.read(reg::kIrqStatus) & reg::kIrqBootDone);
  int reads = 0;
  for (std::size_t index = first; index < env.flash().commands().size(); ++index) {
    const FlashCommand& command = env.flash().commands()[index];
    if (command.opcode != 0x03) continue;
    ++reads;
    CHECK_EQ(command.address, kImageBAddress);
    CHECK_GE(command.start_tick, env.epoch().origin);
  }
  CHECK_EQ(reads, 1);

  bench.periods(3, kSpacing);
  CHECK(env.read(reg::kStatus) & reg::kStatusBank);
  const auto entries = log_entries(env.epoch());
  CHECK_EQ(count_code(entries, reg::kLogFlashTimeout), 1);
  const LogEntry* bad = first_code(entries, reg::kLogImageBad);
  CHECK(bad != nullptr);
  if (bad) CHECK_EQ(bad->argument, uint32_t(kSourceA) | uint32_t(kBootTimeout) << 2);
  CHECK_EQ(count_code(entries, reg::kLogBootGood), 2);

  // Every period names one image, B from the first boundary after the stage.
  int on_b = 0;
  for (const HistogramPacket& hist : env.histograms(env.epoch())) {
    if (hist.source == kSourceB) {
      ++on_b;
      CHECK_EQ(hist.version, bench.image_b().version);
    }
  }
  CHECK_GE(on_b, 2);
  CHECK_GE(bench.compare(), 4);
  env.check_clean();
}

// Particles while the boot runs reach no counter: processing starts with the activation.
TEST_CASE(boot_traffic_ignored) {
  BenchOptions options;
  options.rate = 200000;
  Bench bench(options);
  TopEnv& env = bench.env();
  bench.reset_and_configure();
  env.generator().start(env.now());
  env.generator().pause(env.now() + 250000, ~uint64_t{0});
  REQUIRE(bench.boot(false));
  CHECK_GT(env.generator().particles().size(), 500u);
  bench.periods(2, kSpacing);
  const auto hists = env.histograms(env.epoch());
  CHECK_GE(hists.size(), 2u);
  for (const HistogramPacket& hist : hists) {
    uint64_t total = 0;
    for (uint32_t count : hist.counters) total += count;
    CHECK_EQ(total, 0u);
  }
  env.check_clean();
}

TEST_CASE(boot_reset_during_boot) {
  BenchOptions options;
  Bench bench(options);
  TopEnv& env = bench.env();
  bench.reset_and_configure();
  env.run(120000);
  CHECK(env.read(reg::kStatus) & reg::kStatusCfgBusy);
  const std::size_t first = env.flash().commands().size();
  bench.reset_and_configure();
  REQUIRE(bench.boot());
  bench.check_boot_registers();
  boot_flash_checks(env, bench.prediction(), first);
  bool cut = false;
  for (std::size_t index = 0; index < first; ++index) {
    const FlashCommand& command = env.flash().commands()[index];
    cut = cut || (command.opcode == 0x03 && command.bytes_out < uint64_t(kImageBytes));
  }
  CHECK(cut);
  bench.periods(2, kSpacing);
  CHECK_GE(bench.compare(), 2);
  env.check_clean();
}

namespace {

void reboot_case(Bench& bench, uint32_t divider) {
  TopEnv& env = bench.env();
  bench.periods(1, kSpacing, 8000);

  CHECK(env.write_ok(reg::kSpiDiv, divider));
  CHECK(env.write_ok(reg::kIrqStatus, reg::kIrqBootDone));
  CHECK(!(env.read(reg::kIrqStatus) & reg::kIrqBootDone));
  const std::size_t first = env.flash().commands().size();
  CHECK_EQ(int(env.write(reg::kCommand, reg::kCmdReboot)), int(kRespOkay));
  env.run(100);
  CHECK(env.read(reg::kStatus) & reg::kStatusCfgBusy);
  const uint64_t limit = 2ull * kImageBytes * 8 * 2 * (divider + 1) + 400000;
  bool finished = false;
  for (uint64_t waited = 0; waited < limit && !finished; waited += 8192) {
    env.run(8192);
    finished = !(env.read(reg::kStatus) & reg::kStatusCfgBusy);
  }
  REQUIRE(finished);

  const FlashCommand* read = nullptr;
  for (std::size_t index = first; index < env.flash().commands().size(); ++index) {
    if (env.flash().commands()[index].opcode == 0x03) read = &env.flash().commands()[index];
  }
  REQUIRE(read != nullptr);
  CHECK_EQ(read->address, kImageAAddress);
  CHECK_GE(read->bytes_out, uint64_t(kImageBytes));
  CHECK_EQ(read->min_half, uint64_t(divider + 1));
  CHECK_EQ(read->max_half, uint64_t(divider + 1));

  const uint32_t expected_record = uint32_t(kSourceA) | 1u << 2 | uint32_t(bench.image_a().version) << 16;
  CHECK_EQ(env.read(reg::kBank1Record), expected_record);
  CHECK(env.read(reg::kStatus) & reg::kStatusSwapPending);
  CHECK(env.read(reg::kIrqStatus) & reg::kIrqBootDone);

  bench.periods(2, kSpacing);
  const uint32_t status = env.read(reg::kStatus);
  CHECK(status & reg::kStatusBank);
  CHECK(!(status & reg::kStatusSwapPending));
  CHECK_GE(bench.compare(), 3);
  env.check_clean();
}

}  // namespace

BENCH_CASE(reboot_spi_div_0, BenchOptions{.rate = 20000, .budget = 60000000}) { reboot_case(bench, 0); }

BENCH_CASE(reboot_spi_div_15, BenchOptions{.rate = 20000, .budget = 60000000}) { reboot_case(bench, 15); }

// ---- Writes during the boot ------------------------------------------------------------

namespace {

constexpr uint32_t spec_reset(uint16_t offset) {
  for (const spec::RegisterReset& item : spec::kRegisterResets) {
    if (item.offset == offset) return item.value;
  }
  return ~0u;
}

constexpr uint32_t kBootSpiDiv    = spec_reset(reg::kSpiDiv);
constexpr uint64_t kPartBusyTicks = 100000;

// Reset with the given write presented in the first tick after it, ahead of the
// settings of the options.
void reset_with_first_write(Bench& bench, uint16_t address, uint32_t value) {
  TopEnv&                env = bench.env();
  const Bench::LeadWrite lead{address, value};
  bench.reset_and_configure(&lead);

  const AxilResult& result = env.axil().result(bench.first_write());
  REQUIRE(result.done);
  const uint64_t executed = std::max(result.accept_tick, result.data_tick) + 1;
  const auto&    commands = env.flash().commands();
  if (!commands.empty()) {
    std::printf("  write of 0x%03x executed in tick %llu, chip select of the first flash command low from tick %llu\n",
                address, static_cast<unsigned long long>(executed),
                static_cast<unsigned long long>(commands[0].start_tick - 1));
  }
}

// Half periods and chip-select gaps of flash commands [first, last) at one divider
void check_spi_timing(TopEnv& env, std::size_t first, std::size_t last, uint32_t divider) {
  const uint64_t half     = divider + 1;
  const auto&    commands = env.flash().commands();
  CHECK_LE(last, commands.size());
  for (std::size_t index = first; index < last && index < commands.size(); ++index) {
    const FlashCommand& command = commands[index];
    if (command.min_half != half || command.max_half != half || command.cs_high_before < 8 * half) {
      FAIL_CHECK("flash command " << index << " (" << std::hex << int(command.opcode) << "h at 0x" << command.address
                                  << std::dec << ", tick " << command.start_tick << "): half periods "
                                  << command.min_half << " to " << command.max_half << " ticks, chip select high "
                                  << command.cs_high_before << " ticks before it; SPI_DIV " << divider << " gives "
                                  << half << " and at least " << 8 * half);
    } else {
      note_check();
    }
  }
}

// IMAGE_BAD of A, then of B, as the prediction gives
void check_image_bad_entries(const Epoch& epoch, const model::BootPrediction& expected) {
  std::vector<uint32_t> wanted;
  if (expected.result_a != kBootGood) wanted.push_back(uint32_t(kSourceA) | uint32_t(expected.result_a) << 2);
  if (expected.result_a != kBootGood && expected.result_b != kBootGood) {
    wanted.push_back(uint32_t(kSourceB) | uint32_t(expected.result_b) << 2);
  }
  std::vector<uint32_t> seen;
  for (const LogEntry& entry : entries_with(epoch, reg::kLogImageBad)) seen.push_back(entry.argument);
  CHECK_EQ(seen.size(), wanted.size());
  for (std::size_t index = 0; index < seen.size() && index < wanted.size(); ++index) {
    CHECK_EQ(seen[index], wanted[index]);
  }
}

}  // namespace

// SPI_DIV 0 is written as the boot's first status poll starts. The boot keeps the reset
// divider, and the REBOOT after it runs at the written one.
TEST_CASE(boot_spi_div_write_during_boot) {
  BenchOptions options;
  options.rate      = 0;
  options.corrupt_a = Corruption::kMagic;
  options.corrupt_b = Corruption::kMagic;
  Bench bench(options);
  TopEnv& env = bench.env();
  reset_with_first_write(bench, reg::kSpiDiv, 0);
  REQUIRE(bench.boot(false));
  env.run(3000);

  // Boot at the reset divider
  bench.check_boot_registers();
  CHECK_EQ(bench.boot_status(), uint32_t(kBootBadHeader) | uint32_t(kBootBadHeader) << 4 | reg::kBootSafe |
                                    reg::kBootDone);
  CHECK_EQ(env.read(reg::kSpiDiv), 0u);
  const std::size_t boot_commands = env.flash().commands().size();
  CHECK_EQ(boot_commands, 4u);
  boot_flash_checks(env, bench.prediction());
  check_spi_timing(env, 0, boot_commands, kBootSpiDiv);
  if (boot_commands) CHECK_GE(env.flash().commands()[0].start_tick, env.epoch().origin + 8 * (kBootSpiDiv + 1));
  boot_log_checks(env, bench.prediction());
  check_image_bad_entries(env.epoch(), bench.prediction());

  // REBOOT at the written divider
  CHECK(!(env.read(reg::kStatus) & reg::kStatusCfgBusy));
  CHECK(env.write_ok(reg::kIrqStatus, reg::kIrqBootDone));
  CHECK_EQ(int(env.write(reg::kCommand, reg::kCmdReboot)), int(kRespOkay));
  bool finished = false;
  for (int poll = 0; poll < 40 && !finished; ++poll) {
    env.run(500);
    finished = !(env.read(reg::kStatus) & reg::kStatusCfgBusy);
  }
  REQUIRE(finished);
  const auto& commands = env.flash().commands();
  CHECK_EQ(commands.size(), boot_commands + 4);
  check_spi_timing(env, boot_commands, commands.size(), 0);
  const uint32_t results = uint32_t(kBootBadHeader) | uint32_t(kBootBadHeader) << 4 | reg::kBootDone;
  CHECK_EQ(env.read(reg::kBootStatus) & ~reg::kBootSafe, results);
  CHECK(env.read(reg::kIrqStatus) & reg::kIrqBootDone);
  CHECK_EQ(env.read(reg::kBank1Record), 0u);
  std::printf("  %zu boot and %zu REBOOT flash commands, tick %llu\n", boot_commands, commands.size() - boot_commands,
              static_cast<unsigned long long>(env.now()));
  env.check_clean();
}

// FLASH_TIMEOUT 1 is written as the boot starts, and the part is busy for 100,000 ticks
// from the end of the read of A. The polls of B run under the reset time-out, so B is
// read once the part is idle and fails at its length.
TEST_CASE(boot_flash_timeout_write_during_boot) {
  BenchOptions options;
  options.rate      = 0;
  options.corrupt_a = Corruption::kMagic;
  options.corrupt_b = Corruption::kLength;
  Bench bench(options);
  TopEnv& env = bench.env();

  uint64_t busy_until = 0;
  env.add_hook([&](uint64_t tick) {
    const auto& commands = env.flash().commands();
    if (busy_until || commands.empty()) return;
    const FlashCommand& last = commands.back();
    if (last.opcode == 0x03 && last.address == kImageAAddress && last.end_tick) {
      busy_until = tick + kPartBusyTicks;
      env.flash().set_busy_until(busy_until);
    }
  });
  reset_with_first_write(bench, reg::kFlashTimeout, 1);
  REQUIRE(bench.boot(false));
  env.run(3000);

  REQUIRE(busy_until != 0);
  bench.check_boot_registers();
  CHECK_EQ(bench.boot_status(), uint32_t(kBootBadHeader) | uint32_t(kBootBadLength) << 4 | reg::kBootSafe |
                                    reg::kBootDone);
  CHECK_EQ(env.read(reg::kFlashTimeout), 1u);
  boot_flash_checks(env, bench.prediction());
  check_spi_timing(env, 0, env.flash().commands().size(), kBootSpiDiv);

  // Busy polls, then the read of B
  const auto& commands = env.flash().commands();
  REQUIRE(commands.size() >= 4);
  const FlashCommand& read_b = commands.back();
  CHECK_EQ(int(read_b.opcode), 0x03);
  CHECK_EQ(read_b.address, kImageBAddress);
  CHECK_GE(read_b.start_tick, busy_until);
  int busy_polls = 0;
  for (std::size_t index = 2; index + 1 < commands.size(); ++index) {
    CHECK_EQ(int(commands[index].opcode), 0x05);
    busy_polls += commands[index].busy_seen;
  }
  CHECK_GT(busy_polls, 0);

  // Log
  const auto entries = log_entries(env.epoch());
  CHECK_EQ(count_code(entries, reg::kLogFlashTimeout), 0);
  CHECK_EQ(count_code(entries, reg::kLogSafeMode), 1);
  check_image_bad_entries(env.epoch(), bench.prediction());
  boot_log_checks(env, bench.prediction());
  std::printf("  %d polls saw the part busy, read of B from tick %llu, BOOT_STATUS 0x%x\n", busy_polls,
              static_cast<unsigned long long>(read_b.start_tick), bench.boot_status());
  env.check_clean();
}

// ---- One-tick resets -------------------------------------------------------------------

namespace {

// rst_n low for one rising edge. Each change of rst_n is evaluated on its own right
// after the previous edge, because the simulator takes the disable condition of an
// assertion from the value before the evaluation that holds the edge.
void one_tick_reset(TopEnv& env) {
  env.top().rst_n = 0;
  env.top().eval();
  env.reset(1);
  env.top().rst_n = 1;
  env.top().eval();
}

// Outputs after the reset edge, and accesses presented in the first tick after it
void after_one_tick_reset(Bench& bench) {
  TopEnv& env = bench.env();
  const TopOutputs& out = env.outputs();
  CHECK(out.cs_n);
  CHECK(!out.sclk);
  CHECK(!out.mosi);
  CHECK(!out.axil.awready && !out.axil.wready && !out.axil.arready && !out.axil.bvalid && !out.axil.rvalid);
  CHECK(!out.tvalid);
  CHECK_EQ(int(out.rail_en), 0);
  CHECK_EQ(int(out.chan_en), 0);
  CHECK(!out.irq);

  const int status = env.axil().read(reg::kBootStatus, true);
  const int write  = bench.write_settings(true);
  env.run_until([&] { return env.axil().idle(); }, 5000);
  for (const int id : {status, write}) {
    const AxilResult& result = env.axil().result(id);
    REQUIRE(result.done);
    CHECK_EQ(int(result.resp), int(kRespOkay));
    CHECK_EQ(result.offer_tick, env.epoch().origin);
    CHECK_LE(result.accept_tick, env.epoch().origin + kInitTicks + 2);
  }
  CHECK_EQ(env.axil().result(status).data, 0u);
  const uint32_t flags = env.read(reg::kStatus);
  CHECK(flags & reg::kStatusInitDone);
  CHECK(flags & reg::kStatusCfgBusy);
}

// The boot after the reset with its flash commands from first, then two periods
void boot_after_one_tick_reset(Bench& bench, std::size_t first) {
  TopEnv& env = bench.env();
  REQUIRE(bench.boot());
  bench.check_boot_registers();
  const auto& commands = env.flash().commands();
  REQUIRE(commands.size() > first);
  boot_flash_checks(env, bench.prediction(), first);
  check_spi_timing(env, first, commands.size(), kBootSpiDiv);
  CHECK_GE(commands[first].start_tick, env.epoch().origin + 8 * (kBootSpiDiv + 1));

  // An edge within PPS_TOL of the reset would only re-align the flywheel.
  const uint64_t first_edge_from = env.epoch().origin + spec_reset(reg::kPpsTol);
  if (env.now() < first_edge_from) env.run(first_edge_from - env.now());
  bench.periods(2, kSpacing);
  boot_log_checks(env, bench.prediction());
  check_image_bad_entries(env.epoch(), bench.prediction());
  CHECK_GE(bench.compare(), 2);
  CHECK_EQ(env.epochs().size(), 2u);
}

}  // namespace

TEST_CASE(reset_one_tick_after_boot) {
  BenchOptions options;
  options.rate      = 20000;
  options.corrupt_a = Corruption::kMagic;
  options.corrupt_b = Corruption::kFormat;
  Bench bench(options);
  TopEnv& env = bench.env();
  bench.reset_and_configure();
  REQUIRE(bench.boot(false));
  bench.check_boot_registers();
  env.run(3000);
  boot_log_checks(env, bench.prediction());
  CHECK(!env.sink().mid_packet());

  const std::size_t first = env.flash().commands().size();
  one_tick_reset(env);
  after_one_tick_reset(bench);
  boot_after_one_tick_reset(bench, first);
  env.check_clean();
}

// The reset edge comes with SCLK high inside an address byte of the read of A.
TEST_CASE(reset_one_tick_mid_command) {
  BenchOptions options;
  options.rate      = 20000;
  options.corrupt_a = Corruption::kMagic;
  options.corrupt_b = Corruption::kFormat;
  Bench bench(options);
  TopEnv& env = bench.env();
  bench.reset_and_configure();
  const auto& commands = env.flash().commands();
  REQUIRE(env.run_until(
      [&] {
        const TopOutputs& out = env.outputs();
        const int bits = env.flash().bits_taken();
        return !out.cs_n && out.sclk && bits >= 1 && bits <= 6 && !commands.empty() &&
               commands.back().opcode == 0x03 && commands.back().bytes_out == 0;
      },
      5000));

  const std::size_t first    = commands.size();
  const uint64_t    reset_at = env.now();
  const int         bits     = env.flash().bits_taken();
  one_tick_reset(env);
  after_one_tick_reset(bench);
  CHECK_EQ(commands[first - 1].end_tick, reset_at + 1);
  boot_after_one_tick_reset(bench, first);

  // The cut inside a byte is the one flash error allowed
  const std::string cut = "chip select rose inside a byte at tick " + std::to_string(reset_at + 1);
  int cut_seen = 0;
  for (const std::string& text : env.flash().errors()) {
    if (text == cut) ++cut_seen;
    else FAIL_CHECK("flash: " << text);
  }
  for (const std::string& text : env.errors()) FAIL_CHECK(text);
  for (const std::string& text : env.sink().errors()) FAIL_CHECK("stream: " << text);
  for (const std::string& text : env.axil().errors()) FAIL_CHECK("AXI4-Lite: " << text);
  CHECK_EQ(cut_seen, 1);
  CHECK(env.errors().empty());
  std::printf("  reset in tick %llu, %d bits of an address byte taken\n", static_cast<unsigned long long>(reset_at),
              bits);
}

int main(int argc, char** argv) { return brn::run(argc, argv); }
