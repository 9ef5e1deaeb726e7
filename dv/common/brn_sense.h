// ============================================================================
// brn_sense.h : current-sense ADC model with latch-up injection
// ============================================================================

#ifndef BRN_SENSE_H
#define BRN_SENSE_H

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <random>
#include <vector>

namespace brn {

struct SenseDrive {
  bool     strobe = false;
  uint8_t  rail   = 0;
  uint16_t data   = 0;
};

struct Latchup {
  int      rail        = 0;
  uint64_t tick        = 0;      // the latch-up starts here, if the rail is powered
  double   extra       = 0.0;    // codes
  uint64_t first_over  = 0;      // strobe tick of the first sample that carries it
  uint64_t rail_off    = 0;      // first tick with the rail enable low afterwards
  bool     active      = false;
  bool     done        = false;
};

// Four rails at 1 MS/s, rail r strobed at tick 64 i + 16 r + phase.
class CurrentSense {
 public:
  explicit CurrentSense(uint64_t seed = 3) : rng_(seed) {
    base_.fill(600.0);
    channel_current_.fill(0.0);
  }

  void reseed(uint64_t seed) {
    rng_.seed(seed);
    normal_.reset();
  }
  void set_base(int rail, double codes) { base_[rail] = codes; }
  void set_channel_current(int channel, double codes) { channel_current_[channel] = codes; }
  void set_noise(double sigma) { noise_ = sigma; }
  void set_chmask(int rail, uint16_t mask) { chmask_[rail] = mask; }
  void add_load_step(int rail, uint64_t tick, double codes) { steps_.push_back({rail, tick, codes}); }
  int inject_latchup(int rail, uint64_t tick, double extra) {
    Latchup latchup;
    latchup.rail  = rail;
    latchup.tick  = tick;
    latchup.extra = extra;
    latchups_.push_back(latchup);
    return static_cast<int>(latchups_.size()) - 1;
  }
  const Latchup& latchup(int index) const { return latchups_.at(index); }

  SenseDrive drive(uint64_t tick, uint8_t rail_en, uint16_t chan_en) {
    SenseDrive out;
    for (Latchup& latchup : latchups_) {
      const bool powered = (rail_en >> latchup.rail) & 1;
      if (latchup.active && !powered) {
        latchup.active = false;
        latchup.done   = true;
        if (latchup.rail_off == 0) latchup.rail_off = tick;
      }
      if (!latchup.done && !latchup.active && powered && tick >= latchup.tick) latchup.active = true;
    }

    const uint64_t phase = (tick + 64 - phase_) % 64;
    if (phase % 16 != 0) return out;
    const int rail = static_cast<int>(phase / 16);
    out.strobe     = true;
    out.rail       = static_cast<uint8_t>(rail);

    double level = 2.0;
    if ((rail_en >> rail) & 1) {
      level = base_[rail];
      for (int channel = 0; channel < 16; ++channel) {
        if (((chmask_[rail] >> channel) & 1) && ((chan_en >> channel) & 1)) level += channel_current_[channel];
      }
      for (const auto& step : steps_) {
        if (step.rail == rail && tick >= step.tick) level += step.codes;
      }
      for (Latchup& latchup : latchups_) {
        if (latchup.rail == rail && latchup.active) {
          level += latchup.extra;
          if (latchup.first_over == 0) latchup.first_over = tick;
        }
      }
    }
    level += noise_ * normal_(rng_);
    out.data = static_cast<uint16_t>(std::clamp<long>(std::lround(level), 0, 4095));
    return out;
  }

 private:
  struct Step {
    int      rail;
    uint64_t tick;
    double   codes;
  };

  std::mt19937_64                  rng_;
  std::normal_distribution<double> normal_{0.0, 1.0};
  std::array<double, 4>            base_{};
  std::array<double, 16>           channel_current_{};
  std::array<uint16_t, 4>          chmask_{0x003F, 0x0FC0, 0x3000, 0xC000};
  std::vector<Step>                steps_;
  std::vector<Latchup>             latchups_;
  double                           noise_ = 1.5;
  uint64_t                         phase_ = 5;
};

}  // namespace brn

#endif  // BRN_SENSE_H
