// ============================================================================
// sel_model.h : tick model of the latch-up supervisor
// ============================================================================

#ifndef SEL_MODEL_H
#define SEL_MODEL_H

#include <algorithm>
#include <array>
#include <cstdint>

namespace sel {

constexpr int kRails    = 4;
constexpr int kChannels = 16;

enum State : int { kOff = 0, kSettle = 1, kAcquire = 2, kOn = 3, kHoldoff = 4, kDead = 5 };

constexpr uint32_t kLogFsmRecover  = 0x05;
constexpr uint32_t kLogTrip        = 0x20;
constexpr uint32_t kLogRepower     = 0x21;
constexpr uint32_t kLogPermOff     = 0x22;
constexpr uint32_t kLogCleared     = 0x23;
constexpr uint32_t kLogAcquireFail = 0x24;
constexpr uint32_t kUnitCode       = 2;
constexpr int64_t  kTicksPerMs     = 64000;

struct Config {
  std::array<int, kRails>      delta{200, 200, 200, 200};
  std::array<int, kRails>      on_step{0, 0, 0, 0};
  std::array<uint16_t, kRails> chmask{0x003F, 0x0FC0, 0x3000, 0xC000};
  std::array<int, kChannels>   chan_step{};
  int tol        = 32;
  int holdoff_ms = 10;
  int settle     = 200;
  int mask_time  = 500;
  int window     = 60;
  int base_shift = 4;
};

struct Inputs {
  bool     strobe      = false;
  int      rail        = 0;
  int      data        = 0;
  uint8_t  rail_en_req = 0;
  uint16_t chan_en_req = 0;
  bool     clear       = false;
  bool     notice      = false;
  int      cmd_rail    = 0;
  int      cmd_value   = 0;
  bool     second_tick = false;
  bool     log_ready   = true;
};

struct Outputs {
  uint8_t  rail_en      = 0;
  uint16_t chan_en      = 0;
  uint16_t latchup_mask = 0;
  uint32_t rail_status  = 0;
  bool     dead_pulse   = false;
  bool     log_valid    = false;
  uint32_t log_data     = 0;
  bool     log_drop     = false;
  uint32_t rail_trips   = 0;
};

// One rail as the specification states it: baseline with 8 fractional bits,
// reference = baseline + outstanding expected steps, ages of the last two trips
// in second ticks (255 = none), trips of either cause since reset (saturating).
struct Rail {
  bool    rail_en     = false;
  int     state       = kOff;
  bool    masked      = false;
  int     over        = 0;
  int64_t acc         = 0;
  int     outstanding = 0;
  int     hold        = 0;
  int     acq_count   = 0;
  int     acq_sum     = 0;
  int64_t holdoff     = 0;
  int     age_new     = 255;
  int     age_old     = 255;
  int     trips       = 0;
};

struct Events {
  bool recover = false, trip = false, acquire_fail = false, perm_off = false, repower = false,
       cleared = false;
  int  mean = 0;
};

class Model {
 public:
  Config config;

  void reset() {
    rails_ = {};
    sample_valid_ = false;
    sample_rail_ = sample_data_ = 0;
    chan_seen_ = chan_held_ = chan_out_ = 0;
    changed_ = captured_changed_ = {};
    step_sum_ = captured_sum_ = {};
    pending_ = 0;
    trip_arg_ = mean_arg_ = {};
    log_valid_ = false;
    log_data_ = 0;
    drop_pending_ = 0;
    dead_pulse_ = false;
    chmask_seen_.fill(0);
  }

  const Rail& rail(int index) const { return rails_[index]; }
  Rail& rail_mut(int index) { return rails_[index]; }
  uint32_t pending() const { return pending_; }

  Outputs outputs() const {
    Outputs out;
    for (int r = 0; r < kRails; ++r) {
      if (rails_[r].rail_en) out.rail_en |= 1u << r;
      out.rail_status |= static_cast<uint32_t>(rails_[r].state & 7) << (4 * r);
      out.rail_trips |= static_cast<uint32_t>(rails_[r].trips & 0xFF) << (8 * r);
      if (rails_[r].state == kDead) {
        out.rail_status |= 1u << (16 + r);
        out.latchup_mask |= chmask_seen_[r];
      }
    }
    out.chan_en    = chan_out_;
    out.dead_pulse = dead_pulse_;
    out.log_valid  = log_valid_;
    out.log_data   = log_data_;
    out.log_drop   = drop_pending_ != 0;
    return out;
  }

  void step(const Inputs& in) {
    // Channel steps of the first stage
    std::array<bool, kRails> changed_next{};
    std::array<int, kRails>  sum_next{};
    const uint16_t on  = in.chan_en_req & ~chan_seen_;
    const uint16_t off = ~in.chan_en_req & chan_seen_;
    for (int r = 0; r < kRails; ++r) {
      changed_next[r] = ((on | off) & config.chmask[r]) != 0;
      for (int c = 0; c < kChannels; ++c) {
        if (!((config.chmask[r] >> c) & 1)) continue;
        if ((on >> c) & 1) sum_next[r] += config.chan_step[c];
        if ((off >> c) & 1) sum_next[r] -= config.chan_step[c];
      }
    }

    std::array<Events, kRails> events{};
    std::array<Rail, kRails>   next = rails_;
    for (int r = 0; r < kRails; ++r) {
      const bool notice = in.notice && in.cmd_rail == r;
      const int  value  = (in.cmd_value & 0x800) ? in.cmd_value - 4096 : in.cmd_value;
      const bool step_valid = changed_[r] || notice;
      const int  step_value = (changed_[r] ? step_sum_[r] : 0) + (notice ? value : 0);
      next[r] = rail_step(r, sample_valid_ && sample_rail_ == r, sample_data_,
                          (in.rail_en_req >> r) & 1, step_valid, step_value,
                          in.clear && in.cmd_rail == r, in.second_tick, events[r]);
    }

    log_step(events, in.log_ready);

    bool any_perm = false;
    for (const Events& e : events) any_perm = any_perm || e.perm_off;
    dead_pulse_ = any_perm;

    rails_        = next;
    chan_out_        = chan_held_;
    chan_held_       = chan_seen_;
    chan_seen_       = in.chan_en_req;
    changed_         = captured_changed_;
    step_sum_        = captured_sum_;
    captured_changed_ = changed_next;
    captured_sum_     = sum_next;
    sample_valid_ = in.strobe;
    sample_rail_  = in.rail;
    sample_data_  = in.data;
  }

 private:
  static int clamp_out(int value) { return std::clamp(value, -8192, 8191); }
  static int at_least_one(int value) { return value == 0 ? 1 : value; }

  Rail rail_step(int r, bool sample, int data, bool req, bool step_valid, int step_value,
                 bool clear, bool second, Events& ev) {
    const Rail& cur = rails_[r];
    Rail n = cur;
    const int settle    = at_least_one(config.settle);
    const int mask_time = at_least_one(config.mask_time);
    const int window    = at_least_one(config.window);
    const int shift     = std::clamp(config.base_shift, 1, 8);
    const int holdoff_ms = at_least_one(config.holdoff_ms);

    auto aged = [&](int age) { return (second && age != 255) ? age + 1 : age; };
    n.age_new = aged(cur.age_new);
    n.age_old = aged(cur.age_old);

    const int  baseline  = static_cast<int>(cur.acc >> 8);
    const bool masked    = cur.state == kSettle || cur.state == kAcquire ||
                           (cur.state == kOn && cur.masked);
    const int  reference = baseline + cur.outstanding;
    const bool over = masked ? data > reference + config.tol + config.delta[r]
                             : data > baseline + config.delta[r];

    switch (cur.state) {
      case kOff:
        if (req) {
          n.state = kSettle;
          n.masked = false;
          n.over = 0;
          n.acc = 0;
          n.outstanding = clamp_out(config.on_step[r]);
          n.hold = settle;
        }
        break;
      case kSettle:
      case kAcquire:
      case kOn: {
        const bool trip = sample && over && cur.over >= 2;
        bool acq_done = false;
        bool acq_fail = false;
        int  sum = cur.acq_sum + data;
        if (sample && cur.state == kAcquire && cur.acq_count == 15) {
          acq_done = true;
          const int mean = sum >> 4;
          ev.mean = mean & 0xFFF;
          acq_fail = !trip && (mean < reference - config.tol || mean > reference + config.tol);
        }
        if (trip || acq_fail) {
          ev.trip = trip;
          ev.acquire_fail = acq_fail;
          n.masked = false;
          n.over = 0;
          n.holdoff = holdoff_ms * kTicksPerMs - 1;
          n.trips = std::min(cur.trips + 1, 255);
          if (cur.age_old < window) {
            n.state = kDead;
            ev.perm_off = true;
          } else {
            n.state = kHoldoff;
            n.age_old = aged(cur.age_new);
            n.age_new = 0;
          }
          break;
        }
        if (!req) {
          n.state = kOff;
          n.masked = false;
          n.over = 0;
          break;
        }
        if (sample) {
          n.over = over ? std::min(cur.over + 1, 3) : 0;
          if (cur.state == kSettle) {
            if (cur.hold <= 1) {
              n.state = kAcquire;
              n.hold = 0;
              n.acq_count = 0;
              n.acq_sum = 0;
            } else {
              n.hold = cur.hold - 1;
            }
          } else if (cur.state == kAcquire) {
            if (acq_done) {
              n.state = kOn;
              n.masked = false;
              n.acc = static_cast<int64_t>(sum) << 4;
              n.outstanding = 0;
            } else {
              n.acq_count = cur.acq_count + 1;
              n.acq_sum = sum;
            }
          } else if (cur.masked) {
            if (cur.hold <= 1) {
              n.state = kAcquire;
              n.masked = false;
              n.hold = 0;
              n.acq_count = 0;
              n.acq_sum = 0;
            } else {
              n.hold = cur.hold - 1;
            }
          } else if (!over) {
            // Arithmetic shift rounds toward minus infinity
            const int64_t diff = (static_cast<int64_t>(data) << 8) - cur.acc;
            const int64_t move = diff >= 0 ? (diff >> shift) : -((-diff + (1 << shift) - 1) >> shift);
            n.acc = cur.acc + move;
          }
        }
        if (step_valid) {
          if (acq_done || !masked) {
            n.outstanding = clamp_out(step_value);
          } else {
            n.outstanding = clamp_out(cur.outstanding + step_value);
          }
          if (n.state == kSettle) {
            n.hold = std::max(cur.hold, mask_time);
          } else {
            n.state = kOn;
            n.masked = true;
            n.hold = mask_time;
          }
        }
        break;
      }
      case kHoldoff:
        if (step_valid) n.outstanding = clamp_out(cur.outstanding + step_value);
        if (cur.holdoff == 0) {
          if (req) {
            n.state = kSettle;
            n.hold = settle;
            ev.repower = true;
          } else {
            n.state = kOff;
          }
        } else {
          n.holdoff = cur.holdoff - 1;
        }
        break;
      case kDead:
        if (clear) {
          n.state = kOff;
          n.age_new = n.age_old = 255;
          ev.cleared = true;
        }
        break;
      default:
        n.state = kOff;
        n.masked = false;
        n.over = 0;
        ev.recover = true;
        break;
    }
    n.rail_en = req && (n.state == kSettle || n.state == kAcquire || n.state == kOn);
    return n;
  }

  // Pending events, rail-major, in the order recover, trip, acquire fail,
  // permanent off, repower, cleared; the lowest is sent first.
  void log_step(const std::array<Events, kRails>& events, bool ready) {
    uint32_t arrive = 0;
    for (int r = 0; r < kRails; ++r) {
      const Events& e = events[r];
      const bool bits[6] = {e.recover, e.trip, e.acquire_fail, e.perm_off, e.repower, e.cleared};
      for (int k = 0; k < 6; ++k) {
        if (bits[k]) arrive |= 1u << (6 * r + k);
      }
    }
    const bool     load  = !log_valid_ || ready;
    const uint32_t pick  = pending_ & (~pending_ + 1);
    const uint32_t taken = load ? pick : 0;

    uint32_t entry = 0;
    if (pick) {
      const int index = __builtin_ctz(pick);
      const uint32_t r = index / 6;
      switch (index % 6) {
        case 0: entry = (kLogFsmRecover << 24) | (r << 8) | kUnitCode; break;
        case 1: entry = (kLogTrip << 24) | (static_cast<uint32_t>(trip_arg_[r]) << 12) | r; break;
        case 2: entry = (kLogAcquireFail << 24) | (static_cast<uint32_t>(mean_arg_[r]) << 12) | r; break;
        case 3: entry = (kLogPermOff << 24) | r; break;
        case 4: entry = (kLogRepower << 24) | r; break;
        default: entry = (kLogCleared << 24) | r; break;
      }
    }
    const int lost = __builtin_popcount(arrive & pending_ & ~taken);
    drop_pending_ = std::min(63, drop_pending_ + lost - (drop_pending_ != 0 ? 1 : 0));
    if (load) {
      log_valid_ = pending_ != 0;
      log_data_  = entry;
    }
    for (int r = 0; r < kRails; ++r) {
      const uint32_t trip_bit = 1u << (6 * r + 1);
      const uint32_t mean_bit = 1u << (6 * r + 2);
      if (events[r].trip && !((pending_ & trip_bit) && !(taken & trip_bit))) {
        trip_arg_[r] = sample_data_;
      }
      if (events[r].acquire_fail && !((pending_ & mean_bit) && !(taken & mean_bit))) {
        mean_arg_[r] = events[r].mean;
      }
    }
    pending_ = (pending_ & ~taken) | arrive;
    chmask_seen_ = config.chmask;
  }

  std::array<Rail, kRails> rails_{};
  bool     sample_valid_ = false;
  int      sample_rail_  = 0;
  int      sample_data_  = 0;
  uint16_t chan_seen_    = 0;
  uint16_t chan_held_    = 0;
  uint16_t chan_out_     = 0;
  std::array<bool, kRails> captured_changed_{};
  std::array<int, kRails>  captured_sum_{};
  std::array<bool, kRails> changed_{};
  std::array<int, kRails>  step_sum_{};
  uint32_t pending_ = 0;
  std::array<int, kRails> trip_arg_{};
  std::array<int, kRails> mean_arg_{};
  bool     log_valid_  = false;
  uint32_t log_data_   = 0;
  int      drop_pending_ = 0;
  bool     dead_pulse_ = false;
  // RAIL_CHMASK as the latch-up mask sees it, a tick late
  std::array<uint16_t, kRails> chmask_seen_{};
};

}  // namespace sel

#endif  // SEL_MODEL_H
