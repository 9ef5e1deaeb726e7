// ============================================================================
// ingress_model.h : ingress reference model from the specification
// ============================================================================

#ifndef BRN_INGRESS_MODEL_H
#define BRN_INGRESS_MODEL_H

#include <algorithm>
#include <array>
#include <cstdint>

namespace ingress {

constexpr int kLanes = 4;
constexpr int kChannels = 16;
constexpr int kLatency = 4;

// Inputs of one tick at the ports.
struct PortTick {
  int sample[kLanes] = {0, 0, 0, 0};
  bool frame = false;
  uint32_t local_tick = 0;
  int parity = 0;
  int bank = 0;
  bool processing = false;
  uint16_t active = 0;
};

// What the sample link carries for the samples of one port tick.
struct Output {
  int slot = 0;
  int value[kLanes] = {0, 0, 0, 0};
  bool trigger[kLanes] = {false, false, false, false};
  uint64_t tag = 0;
};

class Model {
 public:
  Model() { reset(); }

  // Reset also clears the table, because the memories are zero-initialized after reset
  void reset() {
    slot_ = 3;
    active_before_ = 0;
    for (auto& channel : channels_) channel = Channel{};
    for (auto& bank : table_) bank.fill(0);
    for (auto& bank : ue_) bank.fill(false);
  }

  void write(int bank, int address, uint32_t data) {
    if (address >= 32) return;
    table_[bank][address] = data;
    ue_[bank][address] = false;
  }

  // A planted uncorrectable word, seen by reads from the next tick on
  void mark_ue(int bank, int address) { ue_[bank][address] = true; }

  // One port tick; table_ready tells whether the table was initialized in this tick.
  Output step(const PortTick& in, bool table_ready) {
    slot_ = in.frame ? 0 : (slot_ + 1) & 3;
    Output out;
    out.slot = slot_;
    out.tag = (uint64_t(in.bank & 1) << 33) | (uint64_t(in.parity & 1) << 32) | in.local_tick;
    for (int lane = 0; lane < kLanes; ++lane) {
      const int c = 4 * lane + slot_;
      Channel& ch = channels_[c];
      const int x = in.sample[lane];
      const bool enabled = (active_before_ >> c) & 1;

      int thresh = 0;
      int rearm = 0;
      int shift = 4;
      int gap = 1;
      int hold = 0;
      bool ue = false;
      if (table_ready) {
        const uint32_t limits = table_[in.bank][2 * c];
        const uint32_t timing = table_[in.bank][2 * c + 1];
        thresh = limits & 0x3fff;
        rearm = (limits >> 16) & 0x3fff;
        shift = std::clamp(int(timing & 0xf), 4, 12);
        gap = std::clamp(int((timing >> 4) & 0xf), 1, 8);
        hold = (timing >> 8) & 0xffff;
        ue = ue_[in.bank][2 * c] || ue_[in.bank][2 * c + 1];
      }

      const int d = x - ch.history[gap - 1];
      out.value[lane] = x - int(ch.baseline >> 8);
      const bool allowed = enabled && in.processing && table_ready;

      if (!ue) {
        // B := B + (((x << 8) - B) >>> BASE_SHIFT), seeded or held
        int64_t baseline = ch.baseline;
        if (ch.fresh || (enabled && !ch.was_enabled)) {
          baseline = int64_t(x) << 8;
        } else if (ch.armed && ch.hold == 0) {
          const int64_t error = (int64_t(x) << 8) - ch.baseline;
          baseline = ch.baseline + (error >> shift);
        }
        bool armed = ch.armed;
        int h = ch.hold;
        if (!allowed) {
          armed = true;
          if (h > 0) --h;
        } else if (ch.armed && d >= thresh) {
          out.trigger[lane] = true;
          armed = false;
        } else if (!ch.armed && d < rearm) {
          armed = true;
          h = hold;
        } else if (h > 0) {
          --h;
        }
        ch.baseline = baseline;
        ch.armed = armed;
        ch.hold = h;
        ch.fresh = false;
        ch.was_enabled = enabled;
      }
      for (int index = 7; index > 0; --index) ch.history[index] = ch.history[index - 1];
      ch.history[0] = x;
    }
    active_before_ = in.active;
    return out;
  }

  int slot() const { return slot_; }

  // Single upsets of the state, applied where the design's register holds the same state
  void flip_slot(int mask) { slot_ ^= mask & 3; }
  void flip_hold(int channel, int mask) { channels_[channel].hold ^= mask; }
  void flip_armed(int channel) { channels_[channel].armed = !channels_[channel].armed; }
  void flip_baseline(int channel, int64_t mask) { channels_[channel].baseline ^= mask; }
  int64_t baseline(int channel) const { return channels_[channel].baseline; }

 private:
  struct Channel {
    std::array<int, 8> history{};
    int64_t baseline = 0;
    bool armed = true;
    int hold = 0;
    bool fresh = true;
    bool was_enabled = false;
  };

  int slot_ = 3;
  uint16_t active_before_ = 0;
  std::array<Channel, kChannels> channels_;
  std::array<std::array<uint32_t, 32>, 2> table_{};
  std::array<std::array<bool, 32>, 2> ue_{};
};

}  // namespace ingress

#endif  // BRN_INGRESS_MODEL_H
