// ============================================================================
// tb_loss.cpp : event loss of brn_top at 200,000 events per second
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <set>
#include <vector>

#include "brn_bench.h"
#include "brn_loss.h"

using namespace brn;

namespace {

constexpr uint16_t kStagedVersion = 0x0C44;

}  // namespace

// ---- Loss at 200,000 events per second ----------------------------------------------------

// The measurement runs as three cases of their own seeds in parallel, and the make
// target adds their counts.
void loss_part(const char* target) {
  const int periods      = static_cast<int>(plusarg_number("periods", 20));
  const uint64_t spacing = plusarg_number("spacing", 64000);
  const uint64_t events  = plusarg_number("events", 1000);
  BenchOptions options;
  options.rate   = double(plusarg_number("rate", 200000));
  options.budget = 40000000000ull;
  Bench bench(options);
  TopEnv& env = bench.env();
  bench.reset_and_configure();
  REQUIRE(bench.boot());
  bench.periods(periods, spacing);
  CHECK_GE(bench.compare(), periods - 1);
  check_conservation(env);

  const LossFigures figures = loss_of(bench);
  print_loss(target, figures, options.rate);
  report_dead_time(dead_time_of(bench), env.now());
  CHECK_GE(figures.coincident, events);
  CHECK_LE(figures.percent(), 0.1);
  env.check_clean();
}

TEST_CASE(measure_loss_200k_1) { loss_part("loss_200k part 1"); }

TEST_CASE(measure_loss_200k_2) { loss_part("loss_200k part 2"); }

TEST_CASE(measure_loss_200k_3) { loss_part("loss_200k part 3"); }

// ---- Loss with an image swap at every boundary ----------------------------------------------

// Each period starts and ends with a swap. The staged image goes into the shadow bank
// right after a boundary, and the next PPS comes only once the swap is pending.
TEST_CASE(measure_loss_swaps) {
  const int swaps        = static_cast<int>(plusarg_number("swaps", 22));
  const uint64_t spacing = plusarg_number("spacing", 448000);
  BenchOptions options;
  options.rate   = double(plusarg_number("rate", 200000));
  options.budget = 4000000000ull;
  Bench bench(options);
  TopEnv& env = bench.env();
  const Image staged = default_image(kStagedVersion, rng(), options.lanes);
  env.set_model_image(bench.image_a(), &staged);
  bench.reset_and_configure();
  REQUIRE(bench.boot());
  env.epoch().image_slots[uint32_t(kSourceA) << 16 | kStagedVersion] = 1;
  bench.periods(1, spacing, 2000);

  // Stage and swap
  std::vector<uint64_t> swap_ticks;
  uint64_t last_pps = env.epoch().pps_first_high.back();
  uint64_t longest  = 0;
  for (int swap = 0; swap < swaps; ++swap) {
    const Image& next = swap % 2 == 0 ? staged : bench.image_a();
    env.flash().load(kImageAAddress, build_image(next));
    const uint64_t issued = env.now();
    REQUIRE(env.write(reg::kCommand, reg::kCmdReboot) == kRespOkay);
    bool pending = false;
    while (!pending && env.now() < last_pps + spacing - 2000) {
      env.run(2048);
      pending = (env.read(reg::kStatus) & (reg::kStatusSwapPending | reg::kStatusCfgBusy)) == reg::kStatusSwapPending;
    }
    REQUIRE(pending);
    longest = std::max(longest, env.now() - issued);
    last_pps += spacing;
    env.pps_at(last_pps);
    env.run(last_pps + 8 - env.now());
    CHECK_EQ(bool(env.read(reg::kStatus) & reg::kStatusBank), swap % 2 == 0);
    swap_ticks.push_back(last_pps + 4);
  }
  last_pps += spacing;
  env.pps_at(last_pps);
  env.run(last_pps + 40000 - env.now());
  CHECK_GE(bench.compare(), swaps + 1);
  check_conservation(env);

  // Headers name the image each period ran with, and every swap starts a period.
  std::set<uint64_t> starts;
  for (const HistogramPacket& hist : env.histograms(env.epoch())) {
    const uint64_t start = env.epoch().bench_tick(hist.start_tick, env.now());
    starts.insert(start);
    const auto after = std::upper_bound(swap_ticks.begin(), swap_ticks.end(), start);
    const auto count = after - swap_ticks.begin();
    if (count > 0 && count <= swaps) {
      CHECK_EQ(hist.version, count % 2 == 1 ? kStagedVersion : bench.image_a().version);
    }
  }
  for (uint64_t tick : swap_ticks) CHECK(starts.count(tick));

  // Coincident events that arrived in the 1,000 ticks before a swap, most of them still
  // in the shaper, the assembly slots or the queue at the swap
  uint64_t in_flight = 0;
  for (const Particle& particle : env.generator().particles()) {
    for (uint64_t tick : swap_ticks) {
      if (particle.tick + 1000.0 >= double(tick) && particle.tick < double(tick)) {
        const int rule = bench.prediction().image.params.rule[particle.pattern];
        in_flight += rule == 1 || rule == 2;
      }
    }
  }

  const LossFigures figures = loss_of(bench);
  print_loss("loss_swaps", figures, options.rate);
  report_dead_time(dead_time_of(bench), env.now());
  std::printf("  %zu swaps, %llu coincident events in the 1,000 ticks before a swap, stage to pending at most %llu ticks\n",
              swap_ticks.size(), static_cast<unsigned long long>(in_flight), static_cast<unsigned long long>(longest));
  CHECK_GE(swap_ticks.size(), std::size_t{20});
  CHECK_GT(in_flight, 0u);
  CHECK_LE(figures.percent(), 0.1);
  env.check_clean();
}

int main(int argc, char** argv) { return brn::run(argc, argv); }
