// ============================================================================
// brn_loss.h : loss figures and conservation of histogram packets
// ============================================================================

#ifndef BRN_LOSS_H
#define BRN_LOSS_H

#include <cstdio>

#include "brn_bench.h"

namespace brn {

struct LossFigures {
  uint64_t coincident = 0;
  uint64_t lost       = 0;
  uint64_t triggers   = 0;
  uint64_t from       = 0;
  uint64_t to         = 0;

  double percent() const { return coincident ? 100.0 * double(lost) / double(coincident) : 100.0; }
  double resolution() const { return coincident ? 100.0 / double(coincident) : 100.0; }
  double milliseconds() const { return double(to - from) / 64000.0; }
  double rate() const { return to > from ? double(coincident) * 64e6 / double(to - from) : 0.0; }
};

// An event is lost when it ends as dead time or flushed, as a reload pause the model
// does not predict, or when the half holds fewer triggers than the model created.
inline LossFigures loss_of(Bench& bench) {
  TopEnv& env        = bench.env();
  const Epoch& epoch = env.epoch();
  const auto hists   = env.histograms(epoch);
  LossFigures figures;
  if (hists.empty()) return figures;
  const auto bounds       = env.boundaries(epoch);
  const auto model_counts = epoch.model->counters(bounds, {});
  for (const HistogramPacket& hist : hists) {
    const auto& expected = model_counts.at(hist.period);
    figures.lost += hist.counters[model::kCntDeadtime] + hist.counters[model::kCntFlushed];
    if (hist.counters[model::kCntReload] > expected[model::kCntReload]) {
      figures.lost += hist.counters[model::kCntReload] - expected[model::kCntReload];
    }
    if (expected[model::kCntTrigger] > hist.counters[model::kCntTrigger]) {
      figures.lost += expected[model::kCntTrigger] - hist.counters[model::kCntTrigger];
    }
    figures.triggers += hist.counters[model::kCntTrigger];
    figures.to += hist.length_ticks;
  }

  // Coincident events of the generator: particles whose layer pattern the rule table
  // classifies or vetoes, inside the counted periods.
  figures.from = epoch.bench_tick(hists.front().start_tick);
  figures.to += figures.from;
  for (const Particle& particle : env.generator().particles()) {
    if (particle.tick < double(figures.from) || particle.tick >= double(figures.to)) continue;
    const int rule = bench.prediction().image.params.rule[particle.pattern];
    figures.coincident += rule == 1 || rule == 2;
  }
  return figures;
}

inline void print_loss(const char* target, const LossFigures& figures, double events_per_second) {
  std::printf("TARGET %s: %.4f %% lost of %llu coincident events (%llu lost, %llu triggers), "
              "%.1f ms at %.0f coincident events/s (%.0f particles/s), resolution %.5f %%, limit 0.1 %%\n",
              target, figures.percent(), static_cast<unsigned long long>(figures.coincident),
              static_cast<unsigned long long>(figures.lost), static_cast<unsigned long long>(figures.triggers),
              figures.milliseconds(), figures.rate(), events_per_second, figures.resolution());
}

// DEADTIME of the counted periods in the packets and in the model. The model's totals
// cover the whole run, counted periods or not.
struct DeadTimeFigures {
  uint64_t packets = 0;
  uint64_t model   = 0;
  uint64_t tracker = 0;
  uint64_t queue   = 0;
};

inline DeadTimeFigures dead_time_of(Bench& bench) {
  TopEnv& env        = bench.env();
  const Epoch& epoch = env.epoch();
  epoch.model->drain();
  const auto model_counts = epoch.model->counters(env.boundaries(epoch), {});
  DeadTimeFigures figures;
  for (const HistogramPacket& hist : env.histograms(epoch)) {
    figures.packets += hist.counters[model::kCntDeadtime];
    const auto found = model_counts.find(hist.period);
    if (found != model_counts.end()) figures.model += found->second[model::kCntDeadtime];
  }
  figures.tracker = epoch.model->stats().tracker_deadtime;
  figures.queue   = epoch.model->stats().queue_deadtime;
  return figures;
}

// Dead time is part of the loss figure, and the packets must carry exactly the dead
// time the model predicts.
inline void report_dead_time(const DeadTimeFigures& figures, uint64_t ticks) {
  std::printf("  dead time: %llu triggers in the packets, model %llu (run totals %llu tracker, %llu queue full), "
              "%llu ticks simulated\n",
              static_cast<unsigned long long>(figures.packets), static_cast<unsigned long long>(figures.model),
              static_cast<unsigned long long>(figures.tracker), static_cast<unsigned long long>(figures.queue),
              static_cast<unsigned long long>(ticks));
  CHECK_EQ(figures.packets, figures.model);
}

// Every half holds as many triggers as its counters 0 to 36 add up to.
inline void check_conservation(TopEnv& env) {
  for (const HistogramPacket& hist : env.histograms(env.epoch())) {
    uint64_t sum = 0;
    for (int index = 0; index <= model::kCntReload; ++index) sum += hist.counters[index];
    CHECK_EQ(sum, uint64_t(hist.counters[model::kCntTrigger]));
  }
}

}  // namespace brn

#endif  // BRN_LOSS_H
