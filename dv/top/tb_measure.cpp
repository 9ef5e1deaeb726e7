// ============================================================================
// tb_measure.cpp : loss and activity measurements of brn_top
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <regex>
#include <string>

#include "brn_activity.h"
#include "brn_bench.h"
#include "brn_loss.h"
#include "brn_probe.h"

using namespace brn;

// ---- Stress at 400,000 events per second ------------------------------------------------------

// Windows of 4 ticks let single-channel particles 6 ticks apart open events of their
// own, so 16 of them hold every slot while they wait for their shaper results. Pairs
// on F1 and F2 pads every 20 ticks reuse a channel only after 120 ticks, clear of the
// 96-tick pile-up interval, and arrive seven times faster than the classifier takes them.
TEST_CASE(measure_stress_400k) {
  const int periods      = static_cast<int>(plusarg_number("periods", 20));
  const uint64_t spacing = plusarg_number("spacing", 128000);
  BenchOptions options;
  options.rate   = 400000;
  options.budget = 4000000000ull;
  Bench bench(options);
  TopEnv& env = bench.env();
  Image image = bench.image_a();
  for (auto& window : image.params.window) window = 4;
  env.flash().load(kImageAAddress, build_image(image));
  bench.set_prediction(model::predict_boot(env.flash().memory(), false, false));
  REQUIRE(bench.prediction().image.params.window[0] == 4);
  bench.reset_and_configure();
  REQUIRE(bench.boot());

  // Slot and queue occupancy through public access
  Probe probe;
  std::string path;
  if (!plusarg_value("names", path)) path = "build/top/tb_measure/names.txt";
  REQUIRE(probe.load_names(path));
  std::vector<vpiHandle> slot_free;
  for (const std::string& name : probe.matching("u_coinc\\..*u_slot\\.is_free$")) slot_free.push_back(probe.handle(name));
  const auto queue_names = probe.matching("u_bnn\\..*u_queue\\.count_reg$");
  REQUIRE(slot_free.size() == 16);
  REQUIRE(queue_names.size() == 1);
  const vpiHandle queue_count = probe.handle(queue_names.front());
  uint64_t slots_full = 0, queue_full = 0;
  uint32_t most_slots = 0, most_queued = 0;
  env.add_hook([&](uint64_t) {
    uint32_t busy = 0;
    for (vpiHandle signal : slot_free) busy += probe.get(signal) == 0;
    const uint32_t queued = probe.get(queue_count);
    most_slots  = std::max(most_slots, busy);
    most_queued = std::max(most_queued, queued);
    slots_full += busy == 16;
    queue_full += queued == 16;
  });

  // Bursts
  uint64_t next_pps = env.now() + 1000;
  for (int period = 0; period < periods; ++period) {
    const uint64_t base = env.now() + 2000;
    for (int channel = 0; channel < 16; ++channel) sharp_particle(env.generator(), base + 6 * channel, {channel});
    for (int pad = 0; pad < 4; ++pad) sharp_particle(env.generator(), base + 96 + 6 * pad, {pad, 6 + pad});
    for (int index = 0; index < 60; ++index) {
      const int pad = index % 6;
      sharp_particle(env.generator(), base + 3000 + 20 * index, {pad, 6 + pad});
    }
    env.pps_at(next_pps);
    env.run(next_pps + 4 - env.now());
    next_pps += spacing;
    env.run(next_pps - 1000 - env.now());
  }
  env.pps_at(next_pps);
  env.run(next_pps + 4 - env.now());
  env.run(40000);

  CHECK_GE(bench.compare(), periods);
  check_conservation(env);

  // Dead time of the packets against the model's slot, tracker and queue limits
  const auto hists        = env.histograms(env.epoch());
  const auto model_counts = env.epoch().model->counters(env.boundaries(env.epoch()), {});
  uint64_t deadtime = 0, model_deadtime = 0, triggers = 0, conserved = 0;
  for (const HistogramPacket& hist : hists) {
    uint64_t sum = 0;
    for (int index = 0; index <= model::kCntReload; ++index) sum += hist.counters[index];
    conserved += sum == hist.counters[model::kCntTrigger];
    deadtime += hist.counters[model::kCntDeadtime];
    triggers += hist.counters[model::kCntTrigger];
    const auto found = model_counts.find(hist.period);
    if (found != model_counts.end()) model_deadtime += found->second[model::kCntDeadtime];
  }
  uint64_t ticks = 0;
  for (const HistogramPacket& hist : hists) ticks += hist.length_ticks;
  std::printf("TARGET stress_400k: %llu triggers in %zu periods over %.1f ms, TRIGGER equal to counters 0 to 36 "
              "in %llu of them; dead time %llu, model %llu\n",
              static_cast<unsigned long long>(triggers), hists.size(), double(ticks) / 64000.0,
              static_cast<unsigned long long>(conserved), static_cast<unsigned long long>(deadtime),
              static_cast<unsigned long long>(model_deadtime));
  std::printf("  slots busy at most %u (%llu ticks with all 16), queue at most %u (%llu ticks full)\n", most_slots,
              static_cast<unsigned long long>(slots_full), most_queued, static_cast<unsigned long long>(queue_full));
  const model::ModelStats& stats = env.epoch().model->stats();
  std::printf("  model: %llu tracker dead-time triggers, %llu queue-full dead-time triggers, %llu lost triggers\n",
              static_cast<unsigned long long>(stats.tracker_deadtime),
              static_cast<unsigned long long>(stats.queue_deadtime),
              static_cast<unsigned long long>(stats.lost_triggers));
  std::printf("  %llu ticks simulated\n", static_cast<unsigned long long>(env.now()));
  CHECK_EQ(model_deadtime, deadtime);
  CHECK_EQ(most_slots, 16u);
  CHECK_EQ(most_queued, 16u);
  CHECK_GT(deadtime, 0u);
  env.check_clean();
}

TEST_CASE(measure_activity_1k) {
  BenchOptions options;
  options.rate    = 1000;
  options.budget  = 400000000;
  options.anomaly = true;
  Bench bench(options);
  TopEnv& env = bench.env();
  REQUIRE(bench.image_a().params.anom_enable);
  bench.reset_and_configure();
  REQUIRE(bench.boot());
  env.run(20000);

  // Gate enables (enable or force_on of every clock gate) and RAM selects, sampled
  // through public access alongside the activity registers.
  Probe probe;
  std::string path;
  if (!plusarg_value("names", path)) path = "build/top/tb_measure/names.txt";
  REQUIRE(probe.load_names(path));
  ActivitySampler activity(probe);
  CHECK_GE(activity.selects.size(), 4u);

  const uint64_t window = plusarg_number("window", 3200000);
  CHECK(env.write_ok(reg::kActClear, 1));
  activity.attach(env);
  env.run(window / 2);
  env.pps_at(env.now() + 10);
  env.run(window / 2);
  const uint32_t ticks = env.read(reg::kActTicks);

  // Gates in the order of the include file (feat, bnn, hist, tlm, cfg, anom) and the
  // memories of the units under the target; the front-end tables and delay lines run
  // every tick.
  const std::regex limited("u_feat|u_bnn|u_hist|u_anom");
  const auto sampled = static_cast<unsigned long long>(activity.sampled);
  for (std::size_t gate = 0; gate < activity.gates.size(); ++gate) {
    const bool target    = gate < 3 || gate == 5;
    const double percent = activity.percent(activity.gates[gate]);
    std::printf("TARGET activity_1k public %s: %.4f %% of %llu ticks%s\n", activity.gates[gate].name.c_str(),
                percent, sampled, target ? ", limit 1 %" : "");
    if (target) CHECK_LE(percent, 1.0);
  }
  for (const ActivitySampler::Sampled& entry : activity.selects) {
    if (!std::regex_search(entry.name, limited)) continue;
    const double percent = activity.percent(entry);
    std::printf("TARGET activity_1k public %s select: %.4f %% of %llu ticks, limit 1 %%\n", entry.name.c_str(),
                percent, sampled);
    CHECK_LE(percent, 1.0);
  }
  struct Item {
    const char* name;
    uint16_t    address;
  };
  const Item items[] = {{"feature gate", reg::kActFeat},       {"classifier gate", reg::kActBnn},
                        {"histogram gate", reg::kActHist},     {"network select", reg::kSelNetwork},
                        {"queue select", reg::kSelQueue},      {"counter select", reg::kSelCounters},
                        {"anomaly gate", reg::kActAnom},            {"anomaly select", reg::kSelAnomaly},
                        {"telemetry gate", reg::kActTlm},      {"configuration gate", reg::kActCfg}};
  CHECK_GE(ticks, uint32_t(window));
  CHECK_LE(ticks, uint32_t(window + 400));
  for (const Item& item : items) {
    const uint32_t active = env.read(item.address);
    const double percent  = 100.0 * active / std::max<uint32_t>(ticks, 1);
    const bool limited    = item.address != reg::kActTlm && item.address != reg::kActCfg;
    std::printf("TARGET activity_1k %s: %.4f %% of %u ticks%s\n", item.name, percent, ticks,
                limited ? ", limit 1 %" : "");
    if (limited) CHECK_LE(percent, 1.0);
  }
  const auto events = env.generator().particles_between(env.now() - window, env.now());
  std::printf("  %llu particles in the window\n", static_cast<unsigned long long>(events));
  CHECK_GT(events, 0u);
  env.check_clean();
}

int main(int argc, char** argv) { return brn::run(argc, argv); }
