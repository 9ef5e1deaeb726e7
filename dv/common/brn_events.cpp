// ============================================================================
// brn_events.cpp : particle event generator and detector sample streams
// ============================================================================

#include "brn_events.h"

#include <algorithm>
#include <cmath>

namespace brn {

namespace {

constexpr double kTicksPerSecond = 64e6;
constexpr double kPi             = 3.14159265358979323846;

}  // namespace

EventGenerator::EventGenerator(const GeneratorConfig& config) : config_(config), rng_(config.seed) {
  for (int channel = 0; channel < 16; ++channel) noise_rng_[channel].seed(config.seed * 7919 + channel);
}

int EventGenerator::baseline_code() const { return static_cast<int>(std::lround(config_.baseline)); }

void EventGenerator::start(uint64_t tick) {
  started_      = true;
  start_tick_   = tick;
  next_arrival_ = static_cast<double>(tick);
  if (config_.rate > 0) {
    std::exponential_distribution<double> gap(config_.rate / kTicksPerSecond);
    next_arrival_ += gap(rng_);
  }
}

void EventGenerator::add_particle(double tick, const std::array<double, 16>& amplitude,
                                  const std::array<double, 16>& delay, double rise) {
  Particle particle;
  particle.index     = particles_.size();
  particle.tick      = tick;
  particle.species   = Species::kProton;
  particle.amplitude = amplitude;
  particle.delay     = delay;
  for (int channel = 0; channel < 16; ++channel) {
    if (amplitude[channel] > 0) {
      const int layer = channel < 6 ? 0 : channel < 12 ? 1 : channel - 10;
      particle.pattern = static_cast<uint8_t>(particle.pattern | (1u << layer));
    }
  }
  particles_.push_back(particle);
  place(particle, rise < 0 ? config_.rise : rise);
}

// ---- Physics ----------------------------------------------------------------------

Particle EventGenerator::random_particle(double tick) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  Particle particle;
  particle.index = particles_.size();
  particle.tick  = tick;

  const double pick = unit(rng_);
  if (pick < config_.side_fraction) {
    particle.species = Species::kSide;
  } else if (pick < config_.side_fraction + config_.single_fraction) {
    particle.species = Species::kSingle;
  } else {
    const double kind = unit(rng_);
    particle.species = kind < 0.60   ? Species::kProton
                       : kind < 0.80 ? Species::kElectron
                       : kind < 0.92 ? Species::kHelium
                       : kind < 0.98 ? Species::kCno
                                     : Species::kIron;
  }

  double charge = 1.0;
  switch (particle.species) {
    case Species::kHelium: charge = 2.0; break;
    case Species::kCno:    charge = 7.0; break;
    case Species::kIron:   charge = 26.0; break;
    default:               break;
  }

  // Energy per nucleon, log-uniform; deposits fall as about 1/E (Bethe-like).
  particle.energy = std::exp(std::log(1.0) + unit(rng_) * (std::log(400.0) - std::log(1.0)));
  auto landau = [&]() { return std::max(0.3, 1.0 + 0.15 * normal_(rng_) + 0.1 * std::fabs(normal_(rng_))); };
  auto front_deposit = [&]() {
    if (particle.species == Species::kElectron) return 150.0 * landau();
    return std::min(config_.max_amplitude, 2400.0 * charge * charge / std::pow(particle.energy, 0.8) * landau() + 90.0);
  };

  std::uniform_int_distribution<int> pad(0, 5);
  std::uniform_real_distribution<double> jitter(0.0, config_.jitter_ticks);
  const int first_pad = pad(rng_);
  int second_pad      = first_pad;
  if (unit(rng_) < 0.2) second_pad = std::clamp(first_pad + (unit(rng_) < 0.5 ? -1 : 1), 0, 5);

  auto hit = [&](int channel, double amplitude) {
    particle.amplitude[channel] = std::min(config_.max_amplitude, amplitude);
    particle.delay[channel]     = jitter(rng_);
  };

  if (particle.species == Species::kSingle) {
    hit(unit(rng_) < 0.5 ? first_pad : 6 + first_pad, front_deposit());
  } else if (particle.species == Species::kSide) {
    hit(unit(rng_) < 0.5 ? 14 : 15, 800.0 * landau());
    const double where = unit(rng_);
    if (where < 0.4) {
      hit(12, 1200.0 * landau());
    } else if (where < 0.7) {
      hit(6 + second_pad, front_deposit());
    } else {
      hit(first_pad, front_deposit());
      hit(6 + second_pad, front_deposit());
    }
  } else {
    hit(first_pad, front_deposit());
    hit(6 + second_pad, front_deposit());
    const double range = particle.species == Species::kElectron ? 30.0 : 12.0 * std::sqrt(charge);
    if (particle.energy > range) hit(12, 5.0 * front_deposit() * landau());
    if (particle.energy > 3.0 * range) hit(13, 5.0 * front_deposit() * landau());
  }

  for (int channel = 0; channel < 16; ++channel) {
    if (particle.amplitude[channel] > 0) {
      const int layer = channel < 6 ? 0 : channel < 12 ? 1 : channel - 10;
      particle.pattern = static_cast<uint8_t>(particle.pattern | (1u << layer));
    }
  }
  return particle;
}

void EventGenerator::place(const Particle& particle, double rise) {
  for (int channel = 0; channel < 16; ++channel) {
    if (particle.amplitude[channel] <= 0) continue;
    Pulse pulse;
    pulse.start     = particle.tick + particle.delay[channel];
    pulse.amplitude = particle.amplitude[channel];
    pulse.rise      = rise;
    auto& list = pulses_[channel];
    list.insert(std::upper_bound(list.begin(), list.end(), pulse,
                                 [](const Pulse& a, const Pulse& b) { return a.start < b.start; }),
                pulse);
  }
}

void EventGenerator::generate_until(double tick) {
  if (!started_ || config_.rate <= 0) return;
  std::exponential_distribution<double> gap(config_.rate / kTicksPerSecond);
  while (next_arrival_ <= tick && next_arrival_ < static_cast<double>(stop_tick_)) {
    bool paused = false;
    for (const auto& pause : pauses_) {
      paused = paused || (next_arrival_ >= static_cast<double>(pause.first) &&
                          next_arrival_ < static_cast<double>(pause.second));
    }
    if (!paused) {
      Particle particle = random_particle(next_arrival_);
      particles_.push_back(particle);
      place(particle, config_.rise);
    }
    next_arrival_ += gap(rng_);
  }
}

uint64_t EventGenerator::particles_between(uint64_t from_tick, uint64_t to_tick) const {
  uint64_t count = 0;
  for (const Particle& particle : particles_) {
    if (particle.tick >= static_cast<double>(from_tick) && particle.tick < static_cast<double>(to_tick)) ++count;
  }
  return count;
}

// ---- Samples --------------------------------------------------------------------------

uint16_t EventGenerator::sample(int channel, uint64_t tick) {
  if (!started_ || tick < start_tick_) return static_cast<uint16_t>(baseline_code());
  generate_until(static_cast<double>(tick) + 16.0);

  const double since = static_cast<double>(tick - start_tick_);
  double value = config_.baseline + config_.drift * std::sin(2.0 * kPi * since / config_.drift_period);
  value += config_.noise_sigma * normal_(noise_rng_[channel]);

  const double tau = config_.tau[channel / 4];
  auto& list = pulses_[channel];
  std::size_t expired = 0;
  for (const Pulse& pulse : list) {
    const double age = (static_cast<double>(tick) - pulse.start) / 4.0;
    if (age <= 0) break;
    if (age < pulse.rise) {
      value += pulse.amplitude * age / pulse.rise;
    } else {
      const double decay = (age - pulse.rise) / tau;
      if (decay > 14.0 && expired == static_cast<std::size_t>(&pulse - list.data())) ++expired;
      value += pulse.amplitude * std::exp(-decay);
    }
  }
  if (expired) list.erase(list.begin(), list.begin() + static_cast<long>(expired));

  const long code = std::lround(value);
  return static_cast<uint16_t>(std::clamp<long>(code, 0, 16383));
}

}  // namespace brn
