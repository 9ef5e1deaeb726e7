// ============================================================================
// brn_events.h : particle event generator and detector sample streams
// ============================================================================

#ifndef BRN_EVENTS_H
#define BRN_EVENTS_H

#include <array>
#include <cstdint>
#include <deque>
#include <random>
#include <vector>

namespace brn {

enum class Species { kProton, kElectron, kHelium, kCno, kIron, kSide, kSingle };

struct GeneratorConfig {
  double   rate          = 1000.0;  // particles per second, Poisson
  double   noise_sigma   = 2.0;     // ADC codes
  double   baseline      = 1000.0;  // ADC codes
  double   drift         = 3.0;     // ADC codes, amplitude of the slow drift
  double   drift_period  = 1 << 20; // ticks
  double   rise          = 3.0;     // samples
  std::array<double, 4> tau{100.0, 100.0, 100.0, 100.0};  // decay per lane, samples
  double   side_fraction   = 0.08;  // side entries through an anticoincidence channel
  double   single_fraction = 0.05;  // particles that touch one layer only
  double   jitter_ticks    = 1.5;   // spread of layer arrival times
  double   max_amplitude   = 12000.0;
  uint64_t seed            = 1;
};

struct Particle {
  uint64_t                 index   = 0;
  double                   tick    = 0.0;
  Species                  species = Species::kProton;
  double                   energy  = 0.0;
  std::array<double, 16>   amplitude{};
  std::array<double, 16>   delay{};
  uint8_t                  pattern = 0;
};

// Preamplifier pulses on every channel: a linear rise over a few samples, then an
// exponential decay. Samples are asked for in increasing tick order per channel.
class EventGenerator {
 public:
  explicit EventGenerator(const GeneratorConfig& config);

  // Noise, drift and Poisson particles begin at this tick; before it every channel
  // holds its constant baseline.
  void start(uint64_t tick);
  void stop(uint64_t tick) { stop_tick_ = tick; }
  // Back to the constant baseline until the next start; pulses in flight are dropped.
  void quiet() {
    started_ = false;
    for (auto& list : pulses_) list.clear();
  }
  void set_rate(double rate) { config_.rate = rate; }
  // Random sources as a new generator of this seed has them.
  void reseed(uint64_t seed) {
    config_.seed = seed;
    rng_.seed(seed);
    for (int channel = 0; channel < 16; ++channel) noise_rng_[channel].seed(seed * 7919 + channel);
    normal_.reset();
  }
  // No Poisson particle arrives in [from, to).
  void pause(uint64_t from, uint64_t to) { pauses_.push_back({from, to}); }
  bool active(uint64_t tick) const { return started_ && tick >= start_tick_; }

  // A chosen particle: amplitudes in ADC codes, delays in ticks after the given tick.
  void add_particle(double tick, const std::array<double, 16>& amplitude, const std::array<double, 16>& delay,
                    double rise = -1.0);

  uint16_t sample(int channel, uint64_t tick);
  int baseline_code() const;

  const std::vector<Particle>& particles() const { return particles_; }
  uint64_t particles_between(uint64_t from_tick, uint64_t to_tick) const;

 private:
  struct Pulse {
    double start     = 0.0;  // tick
    double amplitude = 0.0;
    double rise      = 3.0;  // samples
  };

  void generate_until(double tick);
  Particle random_particle(double tick);
  void place(const Particle& particle, double rise);

  GeneratorConfig                           config_;
  std::mt19937_64                           rng_;
  std::array<std::mt19937_64, 16>           noise_rng_;
  std::normal_distribution<double>          normal_{0.0, 1.0};
  bool                                      started_    = false;
  uint64_t                                  start_tick_ = 0;
  uint64_t                                  stop_tick_  = ~uint64_t{0};
  double                                    next_arrival_ = 0.0;
  std::array<std::vector<Pulse>, 16>        pulses_;
  std::vector<Particle>                     particles_;
  std::vector<std::pair<uint64_t, uint64_t>> pauses_;
};

}  // namespace brn

#endif  // BRN_EVENTS_H
