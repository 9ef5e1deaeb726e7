// ============================================================================
// tb_rails.cpp : top-level cases of the latch-up supervisor
// ============================================================================

#include <cstdio>
#include <string>

#include "brn_bench.h"
#include "brn_model_rails.h"
#include "brn_tb_regs_tlm.h"

using namespace brn;

namespace {

constexpr uint64_t kSpacing      = 24000;  // ticks between driven PPS edges
constexpr uint64_t kSamplePeriod = 64;     // ticks between two samples of one rail
constexpr uint64_t kOffBound     = 132;    // first over-threshold strobe to rail_en low
constexpr uint64_t kTicksPerMs   = 64000;
constexpr double   kRailBase     = 600.0;  // sense model level of a powered rail
constexpr double   kLatchExtra   = 800.0;
constexpr uint16_t kNewVersion   = 0x0A33;

constexpr uint8_t  kLogRailTrip    = 0x20;
constexpr uint8_t  kLogRailRepower = 0x21;
constexpr uint8_t  kLogRailPermOff = 0x22;

constexpr uint32_t kStateOn      = 3;
constexpr uint32_t kStateHoldoff = 4;
constexpr uint32_t kStateDead    = 5;

constexpr std::array<uint16_t, 4> kChmask{0x003F, 0x0FC0, 0x3000, 0xC000};

uint32_t rail_state(uint32_t status, int rail) { return (status >> (4 * rail)) & 7; }

uint32_t all_on() {
  uint32_t status = 0;
  for (int rail = 0; rail < 4; ++rail) status |= kStateOn << (4 * rail);
  return status;
}

uint32_t with_state(uint32_t status, int rail, uint32_t state) {
  return (status & ~(7u << (4 * rail))) | state << (4 * rail);
}

// ---- Rail watch ---------------------------------------------------------------

// Records every current-sense sample and every edge of rail_en. Edges are stored as
// the first tick that carries the new value.
struct RailWatch {
  struct Sample {
    uint64_t tick;
    uint16_t data;
  };

  std::array<std::vector<Sample>, 4>   samples;
  std::array<std::vector<uint64_t>, 4> rises;
  std::array<std::vector<uint64_t>, 4> falls;
  uint8_t                              last = 0;
  std::function<void(uint64_t, int)>   on_fall;

  void attach(TopEnv& env) {
    last = env.outputs().rail_en;
    env.add_hook([this, &env](uint64_t tick) {
      Vbrn_top& top = env.top();
      if (top.sense_strobe) samples[top.sense_rail & 3].push_back({tick, static_cast<uint16_t>(top.sense_data)});
      const uint8_t now = env.outputs().rail_en;
      for (int rail = 0; rail < 4; ++rail) {
        const bool was = (last >> rail) & 1;
        const bool is  = (now >> rail) & 1;
        if (is && !was) rises[rail].push_back(tick + 1);
        if (was && !is) {
          falls[rail].push_back(tick + 1);
          if (on_fall) on_fall(tick, rail);
        }
      }
      last = now;
    });
  }

  std::optional<uint16_t> sample_at(int rail, uint64_t tick) const {
    for (auto it = samples[rail].rbegin(); it != samples[rail].rend(); ++it) {
      if (it->tick == tick) return it->data;
      if (it->tick < tick) break;
    }
    return std::nullopt;
  }

  std::size_t falls_after(int rail, uint64_t tick) const {
    std::size_t count = 0;
    for (uint64_t fall : falls[rail]) count += fall > tick;
    return count;
  }
};

// ---- Set-up -------------------------------------------------------------------------

struct RailSetup {
  uint32_t holdoff_ms = 10;
  uint32_t period_len = 1;
};

// Reset, then every setting is presented from the first tick after reset, the rails
// last. CHAN_EN goes first so that its step reaches the rails while they are still off.
void reset_with_rails(Bench& bench, const RailSetup& setup) {
  TopEnv& env = bench.env();
  env.reset();
  const uint64_t origin = env.epoch().origin;

  std::vector<int> ids;
  ids.push_back(env.axil().write(reg::kChanEn, 0xFFFF, 0xF, true));
  ids.push_back(env.axil().write(reg::kPeriodLen, setup.period_len));
  ids.push_back(env.axil().write(reg::kCtrl, reg::kCtrlLogEn));
  ids.push_back(env.axil().write(reg::kIrqEnable, reg::kIrqRailOff));
  for (int rail = 0; rail < 4; ++rail) {
    ids.push_back(env.axil().write(reg::kRailOnStep0 + 4 * rail, static_cast<uint32_t>(kRailBase)));
  }
  ids.push_back(env.axil().write(reg::kRailHoldoff, setup.holdoff_ms));
  ids.push_back(env.axil().write(reg::kRailEn, 0xF));
  env.run_until([&] { return env.axil().idle(); }, 8000);

  for (int id : ids) {
    const AxilResult& result = env.axil().result(id);
    CHECK(result.done);
    CHECK_EQ(int(result.resp), int(kRespOkay));
  }
  const AxilResult& first = env.axil().result(ids.front());
  CHECK_EQ(first.offer_tick, origin);
  CHECK_LE(first.accept_tick, origin + kInitTicks + 2);
}

bool wait_rail_status(TopEnv& env, uint32_t wanted, uint64_t limit, uint32_t mask = 0xFFFFFFFF) {
  const uint64_t end = env.now() + limit;
  while (env.now() < end) {
    if ((env.read(reg::kRailStatus) & mask) == wanted) return true;
    env.run(512);
  }
  return (env.read(reg::kRailStatus) & mask) == wanted;
}

// Injects a latch-up at the given tick, runs until the rail is off and checks the
// rail-off bound and the sample that the RAIL_TRIP entry must carry. Returns the
// expected entry argument, or nothing if the trip was not seen.
std::optional<uint32_t> latch_and_trip(TopEnv& env, const RailWatch& watch, int rail, uint64_t at, int& index) {
  index = env.sense().inject_latchup(rail, at, kLatchExtra);
  const bool off = env.run_until([&] { return env.sense().latchup(index).done; }, at - env.now() + 2000);
  if (!off) {
    FAIL_CHECK("rail " << rail << " still powered 2,000 ticks after a latch-up at tick " << at);
    return std::nullopt;
  }
  const Latchup& latchup = env.sense().latchup(index);
  REQUIRE(latchup.first_over != 0);
  const uint64_t delay = latchup.rail_off - latchup.first_over;
  std::printf("  rail %d latch-up: first over-threshold strobe %llu, rail_en low %llu ticks later\n", rail,
              static_cast<unsigned long long>(latchup.first_over), static_cast<unsigned long long>(delay));
  CHECK_LE(delay, kOffBound);
  CHECK_GT(delay, 2 * kSamplePeriod);

  const auto third = watch.sample_at(rail, latchup.first_over + 2 * kSamplePeriod);
  if (!third) {
    FAIL_CHECK("no sample of rail " << rail << " at the third strobe after tick " << latchup.first_over);
    return std::nullopt;
  }
  for (uint64_t step = 0; step < 3; ++step) {
    const auto sample = watch.sample_at(rail, latchup.first_over + step * kSamplePeriod);
    CHECK(sample.has_value());
    if (sample) CHECK_GT(double(*sample), kRailBase + 200.0);
  }
  return uint32_t(*third) << 12 | uint32_t(rail);
}

// The hold-off lasts RAIL_HOLDOFF x 64,000 ticks, then the rail re-powers.
void check_repower(TopEnv& env, const RailWatch& watch, int rail, uint64_t rail_off, uint32_t holdoff_ms) {
  const uint64_t holdoff = holdoff_ms * kTicksPerMs;
  const bool back = env.run_until(
      [&] {
        for (uint64_t rise : watch.rises[rail]) {
          if (rise > rail_off) return true;
        }
        return false;
      },
      rail_off + holdoff + 4000 - std::min(env.now(), rail_off + holdoff));
  REQUIRE(back);
  uint64_t rise = 0;
  for (uint64_t tick : watch.rises[rail]) {
    if (tick > rail_off) {
      rise = tick;
      break;
    }
  }
  CHECK_GE(rise - rail_off, holdoff);
  CHECK_LE(rise - rail_off, holdoff + 8);
}

std::vector<uint32_t> arguments_of(const std::vector<LogEntry>& entries, uint8_t code) {
  std::vector<uint32_t> result;
  for (const LogEntry& entry : entries) {
    if (entry.code == code) result.push_back(entry.argument);
  }
  return result;
}

// Every entry of the code names the rail, count times in all.
void check_rail_entries(const std::vector<LogEntry>& entries, uint8_t code, std::size_t count, int rail) {
  const auto arguments = arguments_of(entries, code);
  CHECK_EQ(arguments.size(), count);
  for (uint32_t argument : arguments) CHECK_EQ(argument, uint32_t(rail));
}

void check_conservation(TopEnv& env) {
  for (const HistogramPacket& hist : env.histograms(env.epoch())) {
    uint64_t sum = 0;
    for (int index = 0; index <= model::kCntReload; ++index) sum += hist.counters[index];
    CHECK_EQ(sum, uint64_t(hist.counters[model::kCntTrigger]));
  }
}

}  // namespace

// ---- Latch-up while the boot runs -------------------------------------------------------

TEST_CASE(latchup_during_boot) {
  constexpr int kRail = 0;
  BenchOptions options;
  options.rate = 20000;
  Bench bench(options);
  TopEnv& env = bench.env();
  RailSetup setup;
  setup.holdoff_ms = 2;
  reset_with_rails(bench, setup);
  RailWatch watch;
  watch.attach(env);

  REQUIRE(wait_rail_status(env, all_on(), 60000));
  CHECK_EQ(int(env.outputs().rail_en), 0xF);
  CHECK(env.read(reg::kStatus) & reg::kStatusCfgBusy);

  int index = -1;
  const auto argument = latch_and_trip(env, watch, kRail, env.now() + 200, index);
  const uint64_t rail_off = env.sense().latchup(index).rail_off;
  CHECK(env.read(reg::kStatus) & reg::kStatusCfgBusy);
  CHECK(!(env.read(reg::kBootStatus) & reg::kBootDone));
  CHECK_EQ(env.read(reg::kRailStatus), with_state(all_on(), kRail, kStateHoldoff));
  CHECK_EQ(int(env.outputs().rail_en), 0xF & ~(1 << kRail));

  check_repower(env, watch, kRail, rail_off, setup.holdoff_ms);
  CHECK(env.read(reg::kStatus) & reg::kStatusCfgBusy);
  CHECK(wait_rail_status(env, all_on(), 40000));

  REQUIRE(bench.boot());
  bench.check_boot_registers();
  bench.periods(2, kSpacing);
  CHECK_GE(bench.compare(), 2);
  const auto hists = env.histograms(env.epoch());
  REQUIRE(!hists.empty());
  CHECK_EQ(hists[0].period, 0u);
  CHECK_EQ(hists[0].version, bench.image_a().version);
  CHECK_EQ(hists[0].source, int(kSourceA));
  check_conservation(env);

  const auto entries = log_entries(env.epoch());
  const auto trips   = arguments_of(entries, kLogRailTrip);
  CHECK_EQ(trips.size(), std::size_t{1});
  if (!trips.empty() && argument) CHECK_EQ(trips[0], *argument);
  check_rail_entries(entries, kLogRailRepower, 1, kRail);
  CHECK_EQ(count_code(entries, kLogRailPermOff), 0);
  CHECK_EQ(count_code(entries, reg::kLogBootGood), 1);

  CHECK_EQ(env.read(reg::kRailStatus), all_on());
  CHECK_EQ(env.read(reg::kLatchupMask), 0u);
  CHECK(!(env.read(reg::kIrqStatus) & reg::kIrqRailOff));
  CHECK_EQ(watch.falls[kRail].size(), std::size_t{1});
  for (int rail = 1; rail < 4; ++rail) CHECK(watch.falls[rail].empty());
  bench.summary("latchup_during_boot");
  env.check_clean();
}

// ---- Rail off for good while events are counted ----------------------------------------

TEST_CASE(rail_dead_while_counting) {
  constexpr int kRail = 1;
  BenchOptions options;
  options.rate = 50000;
  Bench bench(options);
  bench.check_mask = false;
  TopEnv& env = bench.env();
  RailSetup setup;
  setup.holdoff_ms = 1;
  reset_with_rails(bench, setup);
  RailWatch watch;
  watch.attach(env);
  REQUIRE(bench.boot());
  REQUIRE(wait_rail_status(env, all_on(), 60000));
  bench.periods(1, kSpacing, 8000);

  // The system unit registers the channel mask and the ingress registers it again, so
  // the ingress masks the rail's channels from the second tick after LATCHUP_MASK
  // rises, which is the tick rail_en falls. The model takes the mask from there.
  uint64_t dead_tick = 0;
  watch.on_fall = [&](uint64_t tick, int rail) {
    if (rail != kRail || watch.falls[kRail].size() != 3) return;
    dead_tick = tick + 2;
    env.epoch().model->set_enable(tick + 3, uint16_t(0xFFFF & ~kChmask[kRail]));
  };

  std::vector<uint32_t> expected_trips;
  for (int trip = 0; trip < 3; ++trip) {
    REQUIRE(wait_rail_status(env, kStateOn << (4 * kRail), 120000, 7u << (4 * kRail)));
    const uint64_t at = env.now() + 6000;
    if (trip == 2) env.generator().pause(env.now(), at + 8000);
    int index = -1;
    const auto argument = latch_and_trip(env, watch, kRail, at, index);
    if (argument) expected_trips.push_back(*argument);
    const uint64_t rail_off = env.sense().latchup(index).rail_off;
    if (trip < 2) {
      CHECK_EQ(env.read(reg::kRailStatus), with_state(all_on(), kRail, kStateHoldoff));
      CHECK_EQ(env.read(reg::kLatchupMask), 0u);
      CHECK(!(env.read(reg::kIrqStatus) & reg::kIrqRailOff));
      CHECK(!env.outputs().irq);
      check_repower(env, watch, kRail, rail_off, setup.holdoff_ms);
    }
  }
  REQUIRE(dead_tick != 0);

  const uint32_t dead_status = with_state(all_on(), kRail, kStateDead) | 1u << (16 + kRail);
  CHECK_EQ(env.read(reg::kRailStatus), dead_status);
  CHECK_EQ(env.read(reg::kLatchupMask), env.read(reg::kRailChmask0 + 4 * kRail));
  CHECK_EQ(env.read(reg::kLatchupMask), uint32_t(kChmask[kRail]));
  CHECK(env.read(reg::kIrqStatus) & reg::kIrqRailOff);
  CHECK(env.outputs().irq);
  CHECK_EQ(int(env.outputs().rail_en), 0xF & ~(1 << kRail));

  // A DEAD rail stays off whatever RAIL_EN says.
  CHECK(env.write_ok(reg::kRailEn, 0xF));
  env.run(40000);
  CHECK_EQ(env.read(reg::kRailStatus), dead_status);
  CHECK_EQ(watch.rises[kRail].size(), std::size_t{2});

  bench.periods(4, kSpacing);
  CHECK_GE(bench.compare(), 5);
  check_conservation(env);

  int later = 0;
  uint64_t others = 0;
  for (const HistogramPacket& hist : env.histograms(env.epoch())) {
    const uint64_t start = env.epoch().bench_tick(hist.start_tick, env.now());
    if (start <= dead_tick) continue;
    ++later;
    for (int channel = 0; channel < 16; ++channel) {
      const uint32_t singles = hist.counters[model::kCntSingles0 + channel];
      if ((kChmask[kRail] >> channel) & 1) {
        if (singles != 0) FAIL_CHECK("period " << hist.period << " SINGLES" << channel << " is " << singles);
        note_check();
      } else {
        others += singles;
      }
    }
  }
  CHECK_GE(later, 3);
  CHECK_GT(others, uint64_t{0});

  const auto entries = log_entries(env.epoch());
  const auto trips   = arguments_of(entries, kLogRailTrip);
  CHECK_EQ(trips.size(), std::size_t{3});
  CHECK_EQ(trips.size(), expected_trips.size());
  for (std::size_t index = 0; index < std::min(trips.size(), expected_trips.size()); ++index) {
    CHECK_EQ(trips[index], expected_trips[index]);
  }
  check_rail_entries(entries, kLogRailRepower, 2, kRail);
  check_rail_entries(entries, kLogRailPermOff, 1, kRail);
  int order = 0;
  for (const LogEntry& entry : entries) {
    if (entry.code == kLogRailTrip) ++order;
    if (entry.code == kLogRailPermOff) CHECK_EQ(order, 3);
  }
  for (int rail = 0; rail < 4; ++rail) {
    if (rail != kRail) CHECK(watch.falls[rail].empty());
  }
  bench.summary("rail_dead_while_counting");
  env.check_clean();
}

// ---- Latch-up around the boundary that takes a staged image -------------------------------

TEST_CASE(latchup_during_swap) {
  constexpr int kRail = 2;
  BenchOptions options;
  options.rate   = 20000;
  options.budget = 40000000;
  Bench bench(options);
  TopEnv& env = bench.env();
  const Image staged = default_image(kNewVersion, rng(), options.lanes);
  env.set_model_image(bench.image_a(), &staged);
  RailSetup setup;
  setup.holdoff_ms = 1;
  reset_with_rails(bench, setup);
  RailWatch watch;
  watch.attach(env);
  REQUIRE(bench.boot());
  env.epoch().image_slots[uint32_t(kSourceA) << 16 | kNewVersion] = 1;
  REQUIRE(wait_rail_status(env, all_on(), 60000));
  bench.periods(1, kSpacing, 8000);

  // Stage
  env.flash().load(kImageAAddress, build_image(staged));
  CHECK_EQ(int(env.write(reg::kCommand, reg::kCmdReboot)), int(kRespOkay));
  bool finished = false;
  for (int poll = 0; poll < 200 && !finished; ++poll) {
    env.run(4096);
    finished = !(env.read(reg::kStatus) & reg::kStatusCfgBusy);
  }
  REQUIRE(finished);
  CHECK(env.read(reg::kStatus) & reg::kStatusSwapPending);
  CHECK(!(env.read(reg::kStatus) & reg::kStatusBank));
  CHECK_EQ(env.read(reg::kBank1Record), uint32_t(kSourceA) | 1u << 2 | uint32_t(kNewVersion) << 16);
  CHECK_EQ(env.read(reg::kRailStatus), all_on());

  // The third over-threshold strobe falls in the 131 ticks before the boundary tick, so
  // the rail trips and is off while the swap is still pending.
  const uint64_t pps      = env.now() + 20000;
  const uint64_t boundary = pps + 4;
  env.pps_at(pps);
  int index = -1;
  const auto argument = latch_and_trip(env, watch, kRail, boundary - 258, index);
  const Latchup& latchup = env.sense().latchup(index);
  CHECK_LT(latchup.first_over + 2 * kSamplePeriod, boundary);
  CHECK_GE(latchup.first_over + 2 * kSamplePeriod + 131, boundary);
  CHECK_LT(latchup.rail_off, boundary);
  const uint32_t pending = env.read(reg::kStatus);
  CHECK_EQ(env.read(reg::kRailStatus), with_state(all_on(), kRail, kStateHoldoff));
  CHECK_LT(env.now(), boundary);
  CHECK(pending & reg::kStatusSwapPending);
  CHECK(!(pending & reg::kStatusBank));
  env.run(boundary + 8 - env.now());

  const uint32_t status = env.read(reg::kStatus);
  CHECK(status & reg::kStatusBank);
  CHECK(!(status & reg::kStatusSwapPending));
  check_repower(env, watch, kRail, latchup.rail_off, setup.holdoff_ms);
  bench.periods(2, kSpacing);
  CHECK_GE(bench.compare(), 3);
  check_conservation(env);

  bool seen = false;
  for (const HistogramPacket& hist : env.histograms(env.epoch())) {
    const uint64_t start = env.epoch().bench_tick(hist.start_tick, env.now());
    if (start < boundary) {
      CHECK_EQ(hist.version, bench.image_a().version);
    } else {
      CHECK_EQ(hist.version, kNewVersion);
      CHECK_EQ(hist.source, int(kSourceA));
    }
    if (start == boundary) seen = true;
  }
  CHECK(seen);

  const auto entries = log_entries(env.epoch());
  const auto trips   = arguments_of(entries, kLogRailTrip);
  CHECK_EQ(trips.size(), std::size_t{1});
  if (!trips.empty() && argument) CHECK_EQ(trips[0], *argument);
  check_rail_entries(entries, kLogRailRepower, 1, kRail);
  CHECK_EQ(count_code(entries, kLogRailPermOff), 0);
  bench.summary("latchup_during_swap");
  env.check_clean();
}

// ---- Cases against the supervisor model ---------------------------------------------------

namespace {

// Both images are bad, so the boot ends in the safe set after two header reads. The
// sink never stalls, so a housekeeping packet is offered as soon as it starts.
BenchOptions short_boot() {
  BenchOptions options;
  options.rate         = 5000;
  options.corrupt_a    = Corruption::kMagic;
  options.load_b       = false;
  options.backpressure = Backpressure{1.0, 0.0, 0, 0};
  return options;
}

constexpr int      kNotice         = 96;  // 3 x RAIL_TOL
constexpr uint64_t kSnapshotWindow = 12;  // ticks before the first offer that may hold the snapshot

model::RailSettings quick_rails() {
  model::RailSettings settings;
  settings.on_step.fill(static_cast<int>(kRailBase));
  settings.holdoff_ms = 1;
  settings.settle     = 16;
  settings.mask_time  = 16;
  return settings;
}

// The sense model runs without noise here, so a powered rail reads kRailBase in every
// sample and the rail words of a housekeeping packet hold still between rail events.
struct ModelledRails {
  ModelledRails(TopEnv& env, const model::RailSettings& settings) : env(env), settings(settings), model(settings) {}
  ModelledRails(const ModelledRails&) = delete;
  ModelledRails& operator=(const ModelledRails&) = delete;

  TopEnv&             env;
  model::RailSettings settings;
  model::RailModel    model;
  RailWatch           watch;
};

// Tick in which a register write takes effect, two ticks after the later handshake.
uint64_t write_tick(TopEnv& env, uint16_t address, uint32_t data) {
  const int id = env.axil().write(address, data);
  REQUIRE(env.run_until([&] { return env.axil().done(id); }, 2000));
  const AxilResult& result = env.axil().result(id);
  CHECK_EQ(int(result.resp), int(kRespOkay));
  return std::max(result.accept_tick, result.data_tick) + 2;
}

// Settings of the model written to the registers, then RAIL_EN for every rail.
void power_rails(ModelledRails& rails) {
  TopEnv& env = rails.env;
  const model::RailSettings& settings = rails.settings;
  env.sense().set_noise(0.0);
  for (int rail = 0; rail < 4; ++rail) {
    CHECK(env.write_ok(reg::kRailDelta0 + 4 * rail, settings.delta[rail]));
    CHECK(env.write_ok(reg::kRailOnStep0 + 4 * rail, settings.on_step[rail]));
    CHECK_EQ(env.read(reg::kRailChmask0 + 4 * rail), uint32_t(settings.chmask[rail]));
  }
  CHECK(env.write_ok(reg::kRailTol, settings.tol));
  CHECK(env.write_ok(reg::kRailHoldoff, settings.holdoff_ms));
  CHECK(env.write_ok(reg::kRailSettle, settings.settle));
  CHECK(env.write_ok(reg::kRailMaskTime, settings.mask_time));
  CHECK(env.write_ok(reg::kRailWindow, settings.window));
  CHECK(env.write_ok(reg::kRailBaseShift, settings.base_shift));

  rails.watch.attach(env);
  env.add_hook([&rails](uint64_t tick) {
    Vbrn_top& top = rails.env.top();
    if (top.sense_strobe) rails.model.sample(tick, top.sense_rail & 3, static_cast<uint16_t>(top.sense_data));
  });
  rails.model.request(write_tick(env, reg::kRailEn, 0xF), 0xF);
  REQUIRE(wait_rail_status(env, all_on(), 20000));
}

// The notice is written a quarter of a sample period after a strobe of its rail, so it
// reaches the rail between two of the rail's samples, where the model places it,
// whatever the bus delay.
void notice(ModelledRails& rails, int rail, int value) {
  TopEnv& env = rails.env;
  REQUIRE(!rails.watch.samples[rail].empty());
  uint64_t target = rails.watch.samples[rail].back().tick + 16;
  while (target < env.now()) target += kSamplePeriod;
  env.run(target - env.now());

  const uint32_t command = reg::kCmdRailNotice | uint32_t(rail) << 8 | (uint32_t(value) & 0xFFF) << 16;
  const uint64_t tick    = write_tick(env, reg::kCommand, command);
  const uint64_t strobe  = rails.watch.samples[rail].back().tick;
  CHECK_GE(tick, strobe + 6);
  CHECK_LE(tick, strobe + 56);
  rails.model.step(tick, rail, value);
}

bool wait_falls(ModelledRails& rails, int rail, std::size_t count, uint64_t limit) {
  return rails.env.run_until([&] { return rails.watch.falls[rail].size() >= count; }, limit);
}

std::vector<Packet> housekeeping_packets(const Epoch& epoch) {
  std::vector<Packet> result;
  for (const Packet& packet : epoch.packets) {
    if (packet.type == kPacketHousekeep && packet.words.size() == std::size_t(kHousekeepPayload + 5)) {
      result.push_back(packet);
    }
  }
  return result;
}

// A PPS edge with HK_PERIOD at 1 brings one housekeeping packet.
Packet housekeeping_after_edge(ModelledRails& rails) {
  TopEnv& env = rails.env;
  const std::size_t before = housekeeping_packets(env.epoch()).size();
  const uint64_t edge = env.now() + 1000;
  env.pps_at(edge);
  rails.model.second(edge + 3);
  REQUIRE(env.run_until([&] { return housekeeping_packets(env.epoch()).size() > before; }, 20000));
  return housekeeping_packets(env.epoch()).back();
}

// Rail words 6 to 12 against the model. The trip count goes first, so that it gives
// the FAIL line when it is wrong.
void check_rail_words(ModelledRails& rails, const Packet& packet, const char* label) {
  REQUIRE(packet.offer_tick > kSnapshotWindow);
  const model::RailWords expected = rails.model.words_at(packet.offer_tick - kSnapshotWindow);
  for (uint64_t tick = packet.offer_tick - kSnapshotWindow + 1; tick < packet.offer_tick; ++tick) {
    if (rails.model.words_at(tick) != expected) {
      FAIL_CHECK(label << ": the model's rail words change at tick " << tick << ", inside the snapshot window");
      return;
    }
  }
  const int order[] = {12, 6, 7, 8, 9, 10, 11};
  for (int word : order) {
    const uint32_t wanted = expected.words[word - model::kHkFirstRailWord];
    const uint32_t seen   = packet.payload(word);
    note_check();
    if (seen != wanted) {
      FAIL_CHECK(label << " word " << word << ": model 0x" << std::hex << wanted << ", packet 0x" << seen << std::dec);
    }
  }
  std::printf("  %s: trips 0x%08x, status 0x%08x, latch-up mask 0x%04x\n", label, packet.payload(reg::kHkRailTrips),
              packet.payload(reg::kHkRailStatus), packet.payload(reg::kHkLatchupMask));
}

// Supervisor entries of the event log, in order, against the model's events.
void check_rail_log(ModelledRails& rails) {
  TopEnv& env = rails.env;
  std::vector<std::pair<uint8_t, uint32_t>> seen;
  for (const LogEntry& entry : log_entries(env.epoch())) {
    if (entry.code >= model::kLogRailTrip && entry.code <= model::kLogAcquireFail) {
      seen.push_back({entry.code, entry.argument});
    }
  }
  std::vector<std::pair<uint8_t, uint32_t>> wanted;
  for (const model::RailLogEvent& event : rails.model.log_events(env.now())) {
    wanted.push_back({event.code, event.argument});
  }
  CHECK_EQ(seen.size(), wanted.size());
  for (std::size_t index = 0; index < std::min(seen.size(), wanted.size()); ++index) {
    note_check();
    if (seen[index] != wanted[index]) {
      FAIL_CHECK("rail log entry " << index << ": model code 0x" << std::hex << int(wanted[index].first)
                                   << " argument 0x" << wanted[index].second << ", log code 0x"
                                   << int(seen[index].first) << " argument 0x" << seen[index].second << std::dec);
    }
  }
}

// rail_en edges against the model. The first rise of each rail follows the RAIL_EN
// write, whose path through the register file is not the supervisor's, so it may lie
// a few ticks from the model's. Every later edge is exact.
void check_rail_edges(ModelledRails& rails) {
  constexpr uint64_t kFirstRiseSlack = 6;
  TopEnv& env = rails.env;
  std::array<std::vector<uint64_t>, 4> rises;
  std::array<std::vector<uint64_t>, 4> falls;
  for (const model::RailEdge& edge : rails.model.edges(env.now())) {
    (edge.rise ? rises : falls)[edge.rail].push_back(edge.tick);
  }
  for (int rail = 0; rail < 4; ++rail) {
    CHECK_EQ(rails.watch.rises[rail].size(), rises[rail].size());
    CHECK_EQ(rails.watch.falls[rail].size(), falls[rail].size());
    for (std::size_t index = 0; index < std::min(rises[rail].size(), rails.watch.rises[rail].size()); ++index) {
      const uint64_t seen = rails.watch.rises[rail][index];
      if (index == 0) {
        CHECK_LE(seen, rises[rail][index] + kFirstRiseSlack);
        CHECK_GE(seen + kFirstRiseSlack, rises[rail][index]);
      } else {
        CHECK_EQ(seen, rises[rail][index]);
      }
    }
    for (std::size_t index = 0; index < std::min(falls[rail].size(), rails.watch.falls[rail].size()); ++index) {
      CHECK_EQ(rails.watch.falls[rail][index], falls[rail][index]);
    }
  }
}

}  // namespace

// ---- A refused acquisition before a housekeeping packet ---------------------------------

// The notice announces a load that never comes, so the mean after the mask window lies
// 3 x RAIL_TOL under the reference and the acquisition is refused.
BENCH_CASE(refused_acquisition_before_housekeeping, short_boot()) {
  constexpr int kRail = 2;
  TopEnv& env = bench.env();
  ModelledRails rails(env, quick_rails());
  power_rails(rails);

  notice(rails, kRail, kNotice);
  REQUIRE(wait_falls(rails, kRail, 1, 8000));
  CHECK_EQ(env.read(reg::kRailStatus), with_state(all_on(), kRail, kStateHoldoff));

  CHECK(env.write_ok(reg::kHkPeriod, 1));
  const Packet packet = housekeeping_after_edge(rails);
  check_rail_words(rails, packet, "housekeeping packet after the refused acquisition");
  const model::RailWords after = rails.model.words_at(env.now());
  CHECK_EQ(after.words[6], 1u << (8 * kRail));

  env.run(6000);
  CHECK_EQ(rails.model.state_at(env.now(), kRail), model::kRailHoldoff);
  check_rail_log(rails);
  check_rail_edges(rails);
  CHECK_EQ(rails.model.out_of_order(), 0);
  CHECK(!(env.read(reg::kIrqStatus) & reg::kIrqRailOff));
  CHECK_EQ(env.read(reg::kLatchupMask), 0u);
  CHECK_GE(bench.compare(), 1);
  bench.summary("refused_acquisition_before_housekeeping");
  env.check_clean();
}

// ---- Both kinds of trip in one window ---------------------------------------------------

// A latch-up trips the rail, the re-powered rail is accepted, and a notice with no load
// behind it gives a refused acquisition. The rail then re-powers with that notice still
// in its reference, so its next acquisition is refused too, and that third trip of the
// window turns the rail off for good.
BENCH_CASE(trip_and_refused_acquisition_in_window, short_boot()) {
  constexpr int kRail = 1;
  TopEnv& env = bench.env();
  bench.check_mask = false;
  ModelledRails rails(env, quick_rails());
  const uint16_t others = uint16_t(0xFFFF & ~rails.settings.chmask[kRail]);
  rails.watch.on_fall = [&](uint64_t tick, int rail) {
    if (rail == kRail && rails.watch.falls[kRail].size() == 3) env.epoch().model->set_enable(tick + 3, others);
  };
  power_rails(rails);
  const uint64_t holdoff = uint64_t(rails.settings.holdoff_ms) * kTicksPerMs;

  env.sense().inject_latchup(kRail, env.now() + 200, kLatchExtra);
  REQUIRE(wait_falls(rails, kRail, 1, 2000));
  REQUIRE(wait_rail_status(env, kStateOn << (4 * kRail), holdoff + 8000, 7u << (4 * kRail)));

  notice(rails, kRail, kNotice);
  REQUIRE(wait_falls(rails, kRail, 2, 8000));
  CHECK(env.write_ok(reg::kHkPeriod, 1));
  const Packet first = housekeeping_after_edge(rails);
  check_rail_words(rails, first, "housekeeping packet after two trips");
  const model::RailWords after = rails.model.words_at(env.now());
  CHECK_EQ(after.words[6], 2u << (8 * kRail));

  REQUIRE(wait_falls(rails, kRail, 3, holdoff + 8000));
  const Packet second = housekeeping_after_edge(rails);
  check_rail_words(rails, second, "housekeeping packet after the third trip");
  CHECK_EQ(rails.model.state_at(env.now(), kRail), model::kRailDead);

  env.run(6000);
  check_rail_log(rails);
  check_rail_edges(rails);
  CHECK_EQ(rails.model.out_of_order(), 0);
  CHECK(env.read(reg::kIrqStatus) & reg::kIrqRailOff);
  CHECK_EQ(env.read(reg::kLatchupMask), uint32_t(rails.settings.chmask[kRail]));
  CHECK_GE(bench.compare(), 2);
  bench.summary("trip_and_refused_acquisition_in_window");
  env.check_clean();
}

int main(int argc, char** argv) { return brn::run(argc, argv); }
