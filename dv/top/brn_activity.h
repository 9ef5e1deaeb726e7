// ============================================================================
// brn_activity.h : clock gate enables and memory selects sampled in every tick
// ============================================================================

#ifndef BRN_ACTIVITY_H
#define BRN_ACTIVITY_H

#include <algorithm>
#include <cstdint>
#include <set>
#include <string>
#include <vector>

#include "brn_bench.h"
#include "brn_probe.h"

namespace brn {

// Counts, through public access, the ticks in which each clock gate is enabled
// (enable or force_on, in the gate order of the include file) and each memory is
// selected (any of its chip selects or read enables), beside the activity registers
// that the design counts itself.
class ActivitySampler {
 public:
  struct Sampled {
    std::string            name;
    std::vector<vpiHandle> signals;
    uint64_t               active = 0;
  };

  // Every port of every gate must be public in the model, or the case ends.
  explicit ActivitySampler(const Probe& probe) : probe_(probe) {
    for (int index = 0; index < kGateCount; ++index) {
      Sampled entry{gate_instance(index), {}, 0};
      for (const char* port : {".enable", ".force_on"}) {
        const vpiHandle signal = probe.handle(entry.name + port);
        REQUIRE(signal != nullptr);
        entry.signals.push_back(signal);
      }
      gates.push_back(entry);
    }
    const std::set<std::string> names(probe.names().begin(), probe.names().end());
    for (const std::string& name : probe.matching("\\.mem$")) {
      const std::string base = name.substr(0, name.size() - 4);
      Sampled entry{base, {}, 0};
      for (const char* port : {".cs", ".a_rd_en", ".b_cs"}) {
        if (names.count(base + port)) entry.signals.push_back(probe.handle(base + port));
      }
      if (!entry.signals.empty()) selects.push_back(entry);
    }
  }

  // Samples at the end of every tick of the environment from now on.
  void attach(TopEnv& env) {
    env.add_hook([this](uint64_t) { sample(); });
  }

  double percent(const Sampled& entry) const {
    return 100.0 * entry.active / std::max<uint64_t>(sampled, 1);
  }

  std::vector<Sampled> gates;
  std::vector<Sampled> selects;
  uint64_t             sampled = 0;

 private:
  void sample() {
    ++sampled;
    for (auto* group : {&gates, &selects}) {
      for (Sampled& entry : *group) {
        bool on = false;
        for (vpiHandle signal : entry.signals) on = on || probe_.get(signal) != 0;
        entry.active += on;
      }
    }
  }

  const Probe& probe_;
};

}  // namespace brn

#endif  // BRN_ACTIVITY_H
