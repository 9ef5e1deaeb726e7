// ============================================================================
// tb_measure.cpp : loss and activity measurements of brn_top
// ============================================================================

#include <cstdio>
#include <set>
#include <regex>
#include <string>

#include "brn_bench.h"
#include "brn_probe.h"

using namespace brn;

// ---- Loss at 200,000 events per second ----------------------------------------------------

TEST_CASE(measure_loss_200k) {
  const int periods = static_cast<int>(plusarg_number("periods", 20));
  BenchOptions options;
  options.rate   = 200000;
  options.budget = 4000000000ull;
  Bench bench(options);
  TopEnv& env = bench.env();
  bench.reset_and_configure();
  REQUIRE(bench.boot());
  bench.periods(periods, 64000);
  const Epoch& epoch = env.epoch();
  CHECK_GE(bench.compare(), periods - 1);

  const auto hists  = env.histograms(epoch);
  REQUIRE(hists.size() >= 2);
  const auto bounds = env.boundaries(epoch);
  const auto model_counts = epoch.model->counters(bounds, {});
  uint64_t lost = 0, created = 0;
  for (const HistogramPacket& hist : hists) {
    const auto& expected = model_counts.at(hist.period);
    lost += hist.counters[model::kCntDeadtime] + hist.counters[model::kCntFlushed];
    if (hist.counters[model::kCntReload] > expected[model::kCntReload]) {
      lost += hist.counters[model::kCntReload] - expected[model::kCntReload];
    }
    if (expected[model::kCntTrigger] > hist.counters[model::kCntTrigger]) {
      lost += expected[model::kCntTrigger] - hist.counters[model::kCntTrigger];
    }
    created += hist.counters[model::kCntTrigger];
  }

  // Coincident events of the generator: particles whose layer pattern the rule table
  // classifies or vetoes, inside the counted periods.
  const uint64_t from = epoch.bench_tick(hists.front().start_tick);
  const uint64_t to   = from + [&] {
    uint64_t total = 0;
    for (const HistogramPacket& hist : hists) total += hist.length_ticks;
    return total;
  }();
  uint64_t coincident = 0;
  for (const Particle& particle : env.generator().particles()) {
    if (particle.tick < static_cast<double>(from) || particle.tick >= static_cast<double>(to)) continue;
    const int rule = bench.prediction().image.params.rule[particle.pattern];
    coincident += rule == 1 || rule == 2;
  }
  const double loss = coincident ? 100.0 * static_cast<double>(lost) / static_cast<double>(coincident) : 100.0;
  std::printf("TARGET loss_200k: %.4f %% of %llu coincident events (%llu lost, %llu triggers, %.1f ms), limit 0.1 %%\n",
              loss, static_cast<unsigned long long>(coincident), static_cast<unsigned long long>(lost),
              static_cast<unsigned long long>(created), (to - from) / 64000.0);
  CHECK_GT(coincident, 1000u);
  CHECK_LE(loss, 0.1);
  env.check_clean();
}

TEST_CASE(measure_activity_1k) {
  BenchOptions options;
  options.rate   = 1000;
  options.budget = 400000000;
  Bench bench(options);
  TopEnv& env = bench.env();
  bench.reset_and_configure();
  REQUIRE(bench.boot());
  env.run(20000);

  // Gate enables (enable or force_on of every clock gate) and RAM selects, sampled
  // through public access alongside the activity registers.
  Probe probe;
  std::string path;
  if (!plusarg_value("names", path)) path = "build/top/tb_measure/names.txt";
  REQUIRE(probe.load_names(path));
  std::set<std::string> names(probe.names().begin(), probe.names().end());
  struct Sampled {
    std::string            name;
    std::vector<vpiHandle> signals;
    uint64_t               active = 0;
  };
  std::vector<Sampled> gates;
  for (const std::string& name : probe.matching("\\.gclk$")) {
    const std::string base = name.substr(0, name.size() - 5);
    Sampled entry{base, {}, 0};
    for (const char* port : {".enable", ".force_on"}) {
      if (names.count(base + port)) entry.signals.push_back(probe.handle(base + port));
    }
    if (!entry.signals.empty()) gates.push_back(entry);
  }
  std::vector<Sampled> selects;
  for (const std::string& name : probe.matching("\\.mem$")) {
    const std::string base = name.substr(0, name.size() - 4);
    Sampled entry{base, {}, 0};
    for (const char* port : {".cs", ".a_rd_en", ".b_cs"}) {
      if (names.count(base + port)) entry.signals.push_back(probe.handle(base + port));
    }
    if (!entry.signals.empty()) selects.push_back(entry);
  }
  CHECK_GE(gates.size(), 5u);
  CHECK_GE(selects.size(), 3u);

  const uint64_t window = plusarg_number("window", 3200000);
  CHECK(env.write_ok(reg::kActClear, 1));
  uint64_t sampled = 0;
  auto sample = [&](uint64_t) {
    ++sampled;
    for (auto* group : {&gates, &selects}) {
      for (Sampled& entry : *group) {
        bool on = false;
        for (vpiHandle signal : entry.signals) on = on || probe.get(signal) != 0;
        entry.active += on;
      }
    }
  };
  env.add_hook(sample);
  env.run(window / 2);
  env.pps_at(env.now() + 10);
  env.run(window / 2);
  const uint32_t ticks = env.read(reg::kActTicks);

  // Gates in the order of the include file (feat, bnn, hist, tlm, cfg) and the memories of
  // the units under the target; the front-end tables and delay lines run every tick.
  const std::regex limited("u_feat|u_bnn|u_hist");
  for (std::size_t gate = 0; gate < gates.size(); ++gate) {
    const double percent = 100.0 * gates[gate].active / std::max<uint64_t>(sampled, 1);
    std::printf("TARGET activity_1k public %s: %.4f %% of %llu ticks%s\n", gates[gate].name.c_str(), percent,
                static_cast<unsigned long long>(sampled), gate < 3 ? ", limit 1 %" : "");
    if (gate < 3) CHECK_LE(percent, 1.0);
  }
  for (const Sampled& entry : selects) {
    if (!std::regex_search(entry.name, limited)) continue;
    const double percent = 100.0 * entry.active / std::max<uint64_t>(sampled, 1);
    std::printf("TARGET activity_1k public %s select: %.4f %% of %llu ticks, limit 1 %%\n", entry.name.c_str(),
                percent, static_cast<unsigned long long>(sampled));
    CHECK_LE(percent, 1.0);
  }
  struct Item {
    const char* name;
    uint16_t    address;
  };
  const Item items[] = {{"feature gate", reg::kActFeat},       {"classifier gate", reg::kActBnn},
                        {"histogram gate", reg::kActHist},     {"network select", reg::kSelNetwork},
                        {"queue select", reg::kSelQueue},      {"counter select", reg::kSelCounters},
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
