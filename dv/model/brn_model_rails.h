// ============================================================================
// brn_model_rails.h : reference model of the latch-up supervisor
// ============================================================================

#ifndef BRN_MODEL_RAILS_H
#define BRN_MODEL_RAILS_H

#include <algorithm>
#include <array>
#include <cstdint>
#include <iterator>
#include <map>
#include <vector>

namespace brn::model {

// ---- Settings and results -------------------------------------------------------

constexpr int     kSupervisedRails   = 4;
constexpr int64_t kHoldoffTicksPerMs = 64000;

constexpr int kRailOff     = 0;
constexpr int kRailSettle  = 1;
constexpr int kRailAcquire = 2;
constexpr int kRailOn      = 3;
constexpr int kRailHoldoff = 4;
constexpr int kRailDead    = 5;

constexpr uint8_t kLogRailTrip    = 0x20;
constexpr uint8_t kLogRailRepower = 0x21;
constexpr uint8_t kLogRailPermOff = 0x22;
constexpr uint8_t kLogRailCleared = 0x23;
constexpr uint8_t kLogAcquireFail = 0x24;

// Register values as the supervisor takes them.
struct RailSettings {
  std::array<int, 4>      delta{200, 200, 200, 200};
  std::array<int, 4>      on_step{};
  std::array<uint16_t, 4> chmask{0x003F, 0x0FC0, 0x3000, 0xC000};
  int                     tol        = 32;
  int                     holdoff_ms = 10;
  int                     settle     = 200;
  int                     mask_time  = 500;
  int                     window     = 60;
  int                     base_shift = 4;
};

// A log event of the supervisor, in the tick of the sample or count that caused it.
struct RailLogEvent {
  uint64_t tick     = 0;
  uint8_t  code     = 0;
  uint32_t argument = 0;
};

// Housekeeping words 6 to 12 as the supervisor's state gives them in one tick.
struct RailWords {
  std::array<uint32_t, 7> words{};

  bool operator==(const RailWords& other) const { return words == other.words; }
};

constexpr int kHkFirstRailWord = 6;

// An edge of rail_en, stored as the first tick that carries the new value.
struct RailEdge {
  uint64_t tick = 0;
  int      rail = 0;
  bool     rise = false;
};

// ---- Model ------------------------------------------------------------------------

// Inputs are given by tick in any order. A query of tick t runs the model up to t, so
// every input before t must have been given by then, and queries come in tick order.
class RailModel {
 public:
  explicit RailModel(const RailSettings& settings) : settings_(settings) {}

  // A sample strobed in tick t is judged in tick t+1.
  void sample(uint64_t strobe_tick, int rail, uint16_t data) {
    Inputs& in           = input(strobe_tick + 1);
    in.sample[rail]      = true;
    in.sample_data[rail] = data;
  }

  // rail_en_req from this tick on.
  void request(uint64_t tick, uint8_t mask) {
    late_ += tick < now_;
    requests_[tick] = mask & 0xF;
  }

  // A commanded step that reaches the rail in this tick (RAIL_NOTICE or channel step).
  void step(uint64_t tick, int rail, int value) {
    Inputs& in = input(tick);
    in.step[rail] = true;
    in.step_value[rail] += value;
  }

  void clear(uint64_t tick, int rail) { input(tick).clear[rail] = true; }
  void second(uint64_t tick) { input(tick).second = true; }

  // Inputs and queries of a tick that the model had already run past. Such an input is
  // never applied, and such a query gets a later state.
  int out_of_order() const { return late_; }

  // State in tick t, with the sample data of the housekeeping words as the last
  // sample judged before t.
  RailWords words_at(uint64_t tick) {
    run_to(tick);
    RailWords result;
    uint32_t status = 0;
    uint32_t mask   = 0;
    uint32_t trips  = 0;
    for (int rail = 0; rail < kSupervisedRails; ++rail) {
      const Rail& state = rails_[rail];
      status |= uint32_t(state.state) << (4 * rail);
      if (state.state == kRailDead) {
        status |= 1u << (16 + rail);
        mask |= settings_.chmask[rail];
      }
      trips |= uint32_t(state.trips) << (8 * rail);
    }
    result.words[0] = status;
    result.words[1] = mask;
    for (int pair = 0; pair < 2; ++pair) {
      const Rail& low  = rails_[2 * pair];
      const Rail& high = rails_[2 * pair + 1];
      result.words[2 + pair] = uint32_t(low.current) | uint32_t(high.current) << 16;
      result.words[4 + pair] = uint32_t(baseline(low)) | uint32_t(baseline(high)) << 16;
    }
    result.words[6] = trips;
    return result;
  }

  int state_at(uint64_t tick, int rail) {
    run_to(tick);
    return rails_[rail].state;
  }

  const std::vector<RailLogEvent>& log_events(uint64_t until) {
    run_to(until);
    return log_;
  }

  const std::vector<RailEdge>& edges(uint64_t until) {
    run_to(until);
    return edges_;
  }

 private:
  struct Inputs {
    std::array<bool, 4>     sample{};
    std::array<uint16_t, 4> sample_data{};
    std::array<bool, 4>     step{};
    std::array<int, 4>      step_value{};
    std::array<bool, 4>     clear{};
    bool                    second = false;
  };

  struct Rail {
    int      state     = kRailOff;
    bool     window    = false;  // mask window of a rail in ON
    int      remaining = 0;      // samples left of SETTLE or of the mask window
    int      over      = 0;
    int64_t  acc       = 0;
    int      steps     = 0;  // S
    int      acquired  = 0;
    int      sum       = 0;
    int64_t  holdoff   = 0;
    int      age_new   = 255;
    int      age_old   = 255;
    int      trips     = 0;
    uint16_t current   = 0;
    bool     enable    = false;
  };

  static int at_least_one(int value) { return value < 1 ? 1 : value; }
  static int saturate_steps(int value) { return std::clamp(value, -8192, 8191); }
  static int baseline(const Rail& rail) { return static_cast<int>(rail.acc >> 8) & 0xFFF; }

  static int64_t floor_shift(int64_t value, int shift) {
    const int64_t divisor = int64_t{1} << shift;
    return value >= 0 ? value / divisor : -((-value + divisor - 1) / divisor);
  }

  Inputs& input(uint64_t tick) {
    late_ += tick < now_;
    return inputs_[tick];
  }

  void run_to(uint64_t tick) {
    late_ += tick < now_;
    while (now_ < tick) {
      tick_once(now_);
      ++now_;
    }
  }

  void log(uint64_t tick, uint8_t code, uint32_t argument) { log_.push_back({tick, code, argument}); }

  // Inputs of tick t give the state of tick t+1.
  void tick_once(uint64_t tick) {
    auto request = requests_.upper_bound(tick);
    const uint8_t req_mask = request == requests_.begin() ? 0 : std::prev(request)->second;
    const auto found = inputs_.find(tick);
    const Inputs none{};
    const Inputs& in = found == inputs_.end() ? none : found->second;

    // Events of one tick go out rail by rail, in the order of the log entry priority.
    for (int rail = 0; rail < kSupervisedRails; ++rail) {
      const bool req = (req_mask >> rail) & 1;
      Rail& state = rails_[rail];
      if (in.sample[rail]) state.current = in.sample_data[rail];
      advance(tick, rail, state, req, in);

      const bool enable = req && (state.state == kRailSettle || state.state == kRailAcquire || state.state == kRailOn);
      if (enable != state.enable) edges_.push_back({tick + 1, rail, enable});
      state.enable = enable;
    }
    if (found != inputs_.end()) inputs_.erase(found);
  }

  void advance(uint64_t tick, int rail, Rail& state, bool req, const Inputs& in) {
    const int settle     = at_least_one(settings_.settle);
    const int mask_time  = at_least_one(settings_.mask_time);
    const int window     = at_least_one(settings_.window);
    const int shift      = std::clamp(settings_.base_shift, 1, 8);
    const int holdoff_ms = at_least_one(settings_.holdoff_ms);

    // Ages before this tick's second tick decide the window
    const int age_old_before = state.age_old;
    auto aged = [&](int age) { return in.second && age < 255 ? age + 1 : age; };
    state.age_new = aged(state.age_new);
    state.age_old = aged(state.age_old);

    const bool step = in.step[rail];
    const int  value = in.step_value[rail];

    switch (state.state) {
      case kRailOff:
        if (req) {
          state.state     = kRailSettle;
          state.window    = false;
          state.remaining = settle;
          state.over      = 0;
          state.acc       = 0;
          state.steps     = saturate_steps(settings_.on_step[rail]);
        }
        return;

      case kRailHoldoff:
        if (step) state.steps = saturate_steps(state.steps + value);
        if (--state.holdoff == 0) {
          if (req) {
            state.state     = kRailSettle;
            state.remaining = settle;
            log(tick, kLogRailRepower, uint32_t(rail));
          } else {
            state.state = kRailOff;
          }
        }
        return;

      case kRailDead:
        if (in.clear[rail]) {
          state.state   = kRailOff;
          state.age_new = 255;
          state.age_old = 255;
          log(tick, kLogRailCleared, uint32_t(rail));
        }
        return;

      default:
        break;
    }

    // SETTLE, ACQUIRE and ON: the sample first, then the step
    bool tripped = false;
    if (in.sample[rail]) {
      const int  data      = in.sample_data[rail];
      const int  level     = static_cast<int>(state.acc >> 8);
      const int  reference = level + state.steps;
      const bool masked    = state.state != kRailOn || state.window;
      const bool over = masked ? data > reference + settings_.tol + settings_.delta[rail]
                               : data > level + settings_.delta[rail];
      const int  run       = over ? state.over + 1 : 0;
      const bool third     = over && run >= 3;

      const bool completes = state.state == kRailAcquire && state.acquired == 15;
      const int  sum       = state.sum + data;
      const int  mean      = sum >> 4;
      const bool outside   = mean < reference - settings_.tol || mean > reference + settings_.tol;
      const bool refused   = completes && !third && outside;

      if (third || refused) {
        tripped     = true;
        state.trips = std::min(state.trips + 1, 255);
        if (third) {
          log(tick, kLogRailTrip, uint32_t(data & 0xFFF) << 12 | uint32_t(rail));
        } else {
          log(tick, kLogAcquireFail, uint32_t(mean & 0xFFF) << 12 | uint32_t(rail));
        }
        state.over   = 0;
        state.window = false;
        if (age_old_before < window) {
          state.state = kRailDead;
          log(tick, kLogRailPermOff, uint32_t(rail));
        } else {
          state.state   = kRailHoldoff;
          state.holdoff = int64_t{holdoff_ms} * kHoldoffTicksPerMs;
          state.age_old = state.age_new;
          state.age_new = 0;
        }
      } else if (req) {
        state.over = std::min(run, 3);
        if (state.state == kRailSettle) {
          if (--state.remaining == 0) enter_acquire(state);
        } else if (state.state == kRailAcquire) {
          if (completes) {
            state.state = kRailOn;
            state.acc   = int64_t{sum} << 4;
            state.steps = 0;
          } else {
            ++state.acquired;
            state.sum = sum;
          }
        } else if (state.window) {
          if (--state.remaining == 0) enter_acquire(state);
        } else if (!over) {
          state.acc += floor_shift((int64_t{data} << 8) - state.acc, shift);
        }
      }
    }

    if (!tripped && !req) {
      state.state  = kRailOff;
      state.window = false;
      state.over   = 0;
      return;
    }

    if (!step) return;
    switch (state.state) {
      case kRailHoldoff:
        state.steps = saturate_steps(state.steps + value);
        break;
      case kRailSettle:
        state.steps     = saturate_steps(state.steps + value);
        state.remaining = std::max(state.remaining, mask_time);
        break;
      case kRailAcquire:
        state.steps     = saturate_steps(state.steps + value);
        state.state     = kRailOn;
        state.window    = true;
        state.remaining = mask_time;
        break;
      case kRailOn:
        state.steps     = saturate_steps(state.window ? state.steps + value : value);
        state.window    = true;
        state.remaining = mask_time;
        break;
      default:
        break;
    }
  }

  static void enter_acquire(Rail& state) {
    state.state    = kRailAcquire;
    state.window   = false;
    state.acquired = 0;
    state.sum      = 0;
  }

  RailSettings                   settings_;
  std::array<Rail, 4>            rails_{};
  std::map<uint64_t, Inputs>     inputs_;
  std::map<uint64_t, uint8_t>    requests_;
  std::vector<RailLogEvent>      log_;
  std::vector<RailEdge>          edges_;
  uint64_t                       now_  = 0;
  int                            late_ = 0;
};

}  // namespace brn::model

#endif  // BRN_MODEL_RAILS_H
