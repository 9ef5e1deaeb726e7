// ============================================================================
// shaper_model.h : shaper reference models, exact integer and double
// ============================================================================

#ifndef BRN_SHAPER_MODEL_H
#define BRN_SHAPER_MODEL_H

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <vector>

namespace shaper {

constexpr int kLanes = 4;
constexpr int kChannels = 4;
constexpr int kHistory = 161;

// ---- Settings ---------------------------------------------------------------

// Lane setting as written on the configuration bus (words 4l to 4l+2).
struct Words {
  uint32_t shape = 0;
  uint32_t pz = 0;
  uint32_t norm = 0;
};

struct Settings {
  int rise_raw = 0;
  int flat_raw = 0;
  int pileup_pre = 0;
  int64_t pz = 0;
  int64_t gain = 0;
  int shift = 0;

  static Settings from(const Words& words) {
    Settings s;
    s.rise_raw = words.shape & 0x7f;
    s.flat_raw = (words.shape >> 8) & 0x3f;
    s.pileup_pre = (words.shape >> 16) & 0xff;
    s.pz = words.pz & 0xffffff;
    s.gain = words.norm & 0xffff;
    s.shift = (words.norm >> 16) & 0x3f;
    return s;
  }

  int k() const { return std::clamp(rise_raw, 8, 64); }
  int m() const { return std::clamp(flat_raw, 4, 32); }
  int l() const { return k() + m(); }
  int pre() const { return std::max(pileup_pre, l()); }
  bool same_shape(const Settings& other) const {
    return rise_raw == other.rise_raw && flat_raw == other.flat_raw && pz == other.pz;
  }
};

inline Words make_words(int rise, int flat, int pileup_pre, int64_t pz, int64_t gain, int shift) {
  Words words;
  words.shape = (uint32_t(rise) & 0x7f) | ((uint32_t(flat) & 0x3f) << 8) |
                ((uint32_t(pileup_pre) & 0xff) << 16);
  words.pz = uint32_t(pz) & 0xffffff;
  words.norm = (uint32_t(gain) & 0xffff) | ((uint32_t(shift) & 0x3f) << 16);
  return words;
}

// H = min(65535, max(0, (Q G + 2^(S-1)) >> S))
inline int normalize(int64_t peak, int64_t gain, int shift) {
  __int128 value = __int128(peak) * gain;
  if (shift > 0) value += __int128(1) << (shift - 1);
  value >>= shift;
  if (value < 0) return 0;
  if (value > 65535) return 65535;
  return int(value);
}

// ---- Results ----------------------------------------------------------------

struct Result {
  int slot = 0;
  uint64_t tag = 0;
  int height = 0;
  bool pileup = false;
  bool settle = false;

  bool operator==(const Result& other) const {
    return slot == other.slot && tag == other.tag && height == other.height &&
           pileup == other.pileup && settle == other.settle;
  }
};

// ---- Exact model --------------------------------------------------------------

// Written from the interface specification (Shaper) and the shaper details:
// settings come from the bank in the sample tag, a change of RISE, FLAT or PZ (or an
// uncorrectable settings word) restarts each channel of the lane at its next sample.
class Model {
 public:
  Model() { reset(); }

  // Reset also clears the table, because the memories are zero-initialized after reset
  void reset() {
    for (auto& bank : table_)
      for (auto& words : bank) words = Words{};
    for (auto& lane : lanes_) {
      lane.in_force = Settings{};
      lane.pending.fill(true);
      for (auto& channel : lane.channels) channel = Channel{};
    }
  }

  void write(int bank, int address, uint32_t data) {
    if (address >= 16) return;
    const int lane = address >> 2;
    switch (address & 3) {
      case 0: table_[bank][lane].shape = data; break;
      case 1: table_[bank][lane].pz = data; break;
      case 2: table_[bank][lane].norm = data; break;
      default: break;
    }
  }

  const Words& words(int bank, int lane) const { return table_[bank][lane]; }

  // One sample of one lane. table_ue: the lane's settings read was uncorrectable.
  // force_restart: an uncorrectable delay word restarts this channel at this sample.
  void sample(int lane_index, bool run, int slot, int value, bool trigger, uint64_t tag,
              bool table_ue, bool force_restart, std::vector<Result>& out) {
    if (!run) {
      if (trigger) out.push_back({slot, tag, 0, false, true});
      return;
    }
    Lane& lane = lanes_[lane_index];
    const int bank = int((tag >> 33) & 1);
    Settings settings = Settings::from(table_[bank][lane_index]);
    bool change;
    if (table_ue) {
      settings = lane.in_force;
      change = true;
    } else {
      change = !settings.same_shape(lane.in_force);
      lane.in_force = settings;
    }
    Channel& channel = lane.channels[slot];
    const int k = settings.k();
    const int l = settings.l();

    // Self-heal: a channel flagged by an upset restarts at its next sample
    const bool heal = channel.heal_pending;
    channel.heal_pending = false;
    if (heal) ++heals;

    const bool restart = lane.pending[slot] || change || force_restart || heal;
    if (change) lane.pending.fill(true);
    lane.pending[slot] = false;

    if (restart) {
      if (channel.open) {
        out.push_back({slot, channel.tag, 0, trigger, true});
        channel.open = false;
      }
      channel.history.clear();
      channel.age = 0;
      channel.p = 0;
      channel.q = 0;
    }

    // e[n] = v[n] - v[n-k] - v[n-l] + v[n-k-l], samples before the start are 0
    auto tap = [&](int delay) -> int64_t {
      if (channel.age < delay) return 0;
      return channel.history[channel.history.size() - delay];
    };
    const int64_t e = value - tap(k) - tap(l) + tap(k + l);
    channel.p += e;
    const int64_t r = 256 * channel.p + settings.pz * e;
    channel.q += r;
    const bool settle_now = channel.age < 2 * k + (l - k);
    channel.history.push_back(value);
    if (channel.history.size() > kHistory) channel.history.pop_front();
    ++channel.age;

    const int64_t n = channel.count++;
    if (channel.open && trigger) {
      out.push_back({slot, channel.tag, 0, true, channel.cap_settle});
      channel.open = false;
    } else if (channel.open) {
      const int64_t distance = n - channel.start;
      if (distance == k) channel.peak = channel.q;
      else if (distance > k) channel.peak = std::max(channel.peak, channel.q);
      if (distance == l) {
        out.push_back({slot, channel.tag, normalize(channel.peak, channel.gain, channel.shift),
                       false, channel.cap_settle});
        channel.open = false;
      }
    }

    if (trigger) {
      const bool piled = channel.has_last && (n - channel.last) <= settings.pre();
      if (piled) {
        out.push_back({slot, tag, 0, true, settle_now});
      } else {
        channel.open = true;
        channel.start = n;
        channel.cap_settle = settle_now;
        channel.tag = tag;
        channel.gain = settings.gain;
        channel.shift = settings.shift;
      }
      channel.has_last = true;
      channel.last = n;
    }
  }

  // An upset in the filter stages flags the channels in `mask` of one lane. Each restarts
  // at its next sample given to sample(), as the shaper details say.
  void heal(int lane, unsigned mask) {
    for (int slot = 0; slot < kChannels; ++slot)
      if ((mask >> slot) & 1) lanes_[lane].channels[slot].heal_pending = true;
  }

  uint64_t heals = 0;

  // Samples of a channel since the current filter start.
  int64_t age(int lane, int slot) const { return lanes_[lane].channels[slot].age; }
  int64_t count(int lane, int slot) const { return lanes_[lane].channels[slot].count; }

 private:
  struct Channel {
    std::deque<int64_t> history;
    int64_t age = 0;
    int64_t p = 0;
    int64_t q = 0;
    int64_t count = 0;
    bool has_last = false;
    int64_t last = 0;
    bool open = false;
    int64_t start = 0;
    int64_t peak = 0;
    bool cap_settle = false;
    uint64_t tag = 0;
    int64_t gain = 0;
    int shift = 0;
    bool heal_pending = false;
  };

  struct Lane {
    Settings in_force;
    std::array<bool, kChannels> pending{};
    std::array<Channel, kChannels> channels;
  };

  Words table_[2][kLanes]{};
  std::array<Lane, kLanes> lanes_;
};

// ---- Double-precision filter ------------------------------------------------------

// The same e, p, r, q recursion in double with M = PZ / 256, so q is the integer q / 256.
class DoubleFilter {
 public:
  void restart() {
    history_.clear();
    age_ = 0;
    p_ = 0.0;
    q_ = 0.0;
  }

  double step(double value, int k, int l, double m) {
    auto tap = [&](int delay) -> double {
      if (age_ < delay) return 0.0;
      return history_[history_.size() - delay];
    };
    const double e = value - tap(k) - tap(l) + tap(k + l);
    p_ += e;
    q_ += p_ + m * e;
    history_.push_back(value);
    if (history_.size() > kHistory) history_.pop_front();
    ++age_;
    return q_;
  }

 private:
  std::deque<double> history_;
  int64_t age_ = 0;
  double p_ = 0.0;
  double q_ = 0.0;
};

}  // namespace shaper

#endif  // BRN_SHAPER_MODEL_H
