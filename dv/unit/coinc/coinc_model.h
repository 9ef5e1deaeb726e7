// ============================================================================
// coinc_model.h : reference model of the coincidence rules
// ============================================================================

#pragma once

#include <algorithm>
#include <cstdio>
#include <array>
#include <cstdint>
#include <map>
#include <set>
#include <string>
#include <tuple>
#include <vector>

namespace coinc {

// ---- Constants of the specification -----------------------------------------

constexpr int kChannels   = 16;
constexpr int kLayers     = 6;
constexpr int kSlots      = 16;
constexpr int kCntVeto    = 32;
constexpr int kCntPileup  = 33;
constexpr int kCntReload  = 36;
constexpr int kCntNocoinc = 54;
constexpr int kRuleNone     = 0;
constexpr int kRuleClassify = 1;
constexpr int kRuleVeto     = 2;

inline int layer_of(int channel) {
  if (channel < 6) return 0;
  if (channel < 12) return 1;
  return channel - 10;
}

inline int pattern_of(uint16_t members) {
  int pattern = 0;
  for (int channel = 0; channel < kChannels; ++channel)
    if (members >> channel & 1) pattern |= 1 << layer_of(channel);
  return pattern;
}

// ---- Tables ---------------------------------------------------------------------

struct Tables {
  uint16_t window[2][kLayers] = {};
  uint32_t rule[2][4]         = {};

  int wmax(int bank) const {
    int largest = 0;
    for (int layer = 0; layer < kLayers; ++layer) largest = std::max<int>(largest, window[bank][layer]);
    return largest;
  }

  int rule_of(int bank, int pattern) const {
    return (rule[bank][pattern / 16] >> (2 * (pattern % 16))) & 3;
  }

  void set_rule(int bank, int pattern, int action) {
    uint32_t& word = rule[bank][pattern / 16];
    const int shift = 2 * (pattern % 16);
    word = (word & ~(3u << shift)) | (uint32_t(action & 3) << shift);
  }
};

// ---- Transactions ---------------------------------------------------------------

struct Result {
  uint16_t height = 0;
  bool pileup     = false;
  bool settle     = false;
};

// Event as carried on the event link.
struct EventData {
  uint32_t t0      = 0;
  int bank         = 0;
  int parity       = 0;
  uint16_t members = 0;
  int pattern      = 0;
  std::array<uint16_t, kChannels> heights{};
  bool double_hit = false;

  auto key() const { return std::make_tuple(t0, bank, parity, members, pattern, heights, double_hit); }
  bool operator<(const EventData& other) const { return key() < other.key(); }
  bool operator==(const EventData& other) const { return key() == other.key(); }
};

inline std::string describe(const EventData& event) {
  char text[160];
  std::snprintf(text, sizeof text, "t0=0x%08x bank=%d parity=%d members=0x%04x pattern=0x%02x dbl=%d",
                event.t0, event.bank, event.parity, event.members, event.pattern, event.double_hit);
  return text;
}

// Expected outcome of a whole run, compared as multisets because events
// may leave in any order.
struct Outcome {
  std::multiset<EventData> events;
  std::map<std::pair<int, int>, int> fates;    // (parity, counter index)
  std::map<std::pair<int, int>, int> created;  // (parity, dead time)
};

// ---- Model ------------------------------------------------------------------------

class Model {
 public:
  struct Event {
    uint32_t t0 = 0;
    int bank = 0, parity = 0, wmax = 0;
    uint16_t members = 0;
    std::array<uint32_t, kChannels> member_time{};
    bool double_hit = false;
  };

  struct Tracker {
    uint32_t t0 = 0;
    int bank = 0, parity = 0, wmax = 0, pattern = 0;
  };

  Tables tables;
  bool usable[2] = {true, true};

  // Slots held: one per event opened, one fewer per slot output transfer seen.
  int live = 0;
  int lost_triggers = 0;
  int tracker_triggers = 0;

  std::vector<Event> events;
  std::vector<Tracker> trackers;

  void reset() {
    live = 0;
    lost_triggers = 0;
    tracker_triggers = 0;
    events.clear();
    trackers.clear();
    open_.clear();
    tracker_open_ = false;
    results_.clear();
  }

  void slot_released() { --live; }

  void result(int channel, uint32_t time, const Result& value) { results_[{channel, time}] = value; }

  // Triggers of one tick, in tick order, as the select stage sees them.
  void group(uint32_t time, int bank, int parity, const std::vector<int>& channels) {
    // Windows that can no longer be joined
    std::vector<size_t> still_open;
    for (size_t index : open_)
      if (uint32_t(time - events[index].t0) <= uint32_t(events[index].wmax)) still_open.push_back(index);
    open_.swap(still_open);
    if (tracker_open_ && uint32_t(time - tracker_.t0) > uint32_t(tracker_.wmax)) {
      trackers.push_back(tracker_);
      tracker_open_ = false;
    }

    std::vector<int> openers;
    for (int channel : channels) {
      const int layer = layer_of(channel);
      long best = -1;
      uint32_t best_age = 0;
      for (size_t index : open_) {
        const Event& event = events[index];
        const uint32_t age = time - event.t0;
        if (age > tables.window[event.bank][layer]) continue;
        if (best < 0 || age > best_age) {
          best = long(index);
          best_age = age;
        }
      }
      if (best >= 0) {
        Event& event = events[size_t(best)];
        if (event.members >> channel & 1) {
          event.double_hit = true;
        } else {
          event.members |= uint16_t(1u << channel);
          event.member_time[channel] = time;
        }
      } else if (tracker_open_ && uint32_t(time - tracker_.t0) <= tables.window[tracker_.bank][layer]) {
        tracker_.pattern |= 1 << layer;
        ++tracker_triggers;
      } else {
        openers.push_back(channel);
      }
    }
    if (openers.empty()) return;

    if (live < kSlots) {
      Event event;
      event.t0 = time;
      event.bank = bank;
      event.parity = parity;
      event.wmax = tables.wmax(bank);
      for (int channel : openers) {
        event.members |= uint16_t(1u << channel);
        event.member_time[channel] = time;
      }
      events.push_back(event);
      open_.push_back(events.size() - 1);
      ++live;
    } else if (!tracker_open_) {
      tracker_ = Tracker{time, bank, parity, tables.wmax(bank), 0};
      for (int channel : openers) tracker_.pattern |= 1 << layer_of(channel);
      tracker_open_ = true;
      tracker_triggers += int(openers.size());
    } else {
      lost_triggers += int(openers.size());
    }
  }

  // Fate rules applied to every event and tracker opened so far.
  Outcome outcome() const {
    Outcome expected;
    for (const Event& event : events) {
      const int pattern = pattern_of(event.members);
      const int rule = tables.rule_of(event.bank, pattern);
      if (rule != kRuleClassify && rule != kRuleVeto) {
        ++expected.fates[{event.parity, kCntNocoinc}];
        continue;
      }
      ++expected.created[{event.parity, 0}];
      bool settle = false, pileup = event.double_hit, missing = false;
      EventData data;
      for (int channel = 0; channel < kChannels; ++channel) {
        if (!(event.members >> channel & 1)) continue;
        auto found = results_.find({channel, event.member_time[channel]});
        if (found == results_.end()) {
          missing = true;
          continue;
        }
        settle |= found->second.settle;
        pileup |= found->second.pileup;
        data.heights[size_t(channel)] = found->second.height;
      }
      if (!usable[event.bank] || settle || missing) {
        ++expected.fates[{event.parity, kCntReload}];
      } else if (rule == kRuleVeto) {
        ++expected.fates[{event.parity, kCntVeto}];
      } else if (pileup) {
        ++expected.fates[{event.parity, kCntPileup}];
      } else {
        data.t0 = event.t0;
        data.bank = event.bank;
        data.parity = event.parity;
        data.members = event.members;
        data.pattern = pattern;
        expected.events.insert(data);
      }
    }
    std::vector<Tracker> all = trackers;
    if (tracker_open_) all.push_back(tracker_);
    for (const Tracker& tracker : all) {
      const int rule = tables.rule_of(tracker.bank, tracker.pattern);
      if (rule != kRuleClassify && rule != kRuleVeto) continue;
      if (usable[tracker.bank]) {
        ++expected.created[{tracker.parity, 1}];
      } else {
        ++expected.created[{tracker.parity, 0}];
        ++expected.fates[{tracker.parity, kCntReload}];
      }
    }
    return expected;
  }

  const Event* find_event(uint32_t t0, int bank) const {
    for (const Event& event : events)
      if (event.t0 == t0 && event.bank == bank) return &event;
    return nullptr;
  }

  bool tracker_open() const { return tracker_open_; }

 private:
  std::vector<size_t> open_;
  Tracker tracker_;
  bool tracker_open_ = false;
  std::map<std::pair<int, uint32_t>, Result> results_;
};

}  // namespace coinc
