// ============================================================================
// brn_bench.h : standard bring-up and checks for top-level cases
// ============================================================================

#ifndef BRN_BENCH_H
#define BRN_BENCH_H

#include <cstdio>
#include <functional>
#include <memory>
#include <sstream>
#include <stdexcept>
#include <string>

#include "Vbrn_top.h"
#include "brn_env.h"

namespace brn {

using TopEnv = Env<Vbrn_top>;

struct BenchOptions {
  double                        rate          = 50000.0;
  std::array<ShaperSetting, 4>  lanes{};
  Backpressure                  backpressure{0.8, 2e-4, 50, 1500};
  uint64_t                      budget        = 30000000;
  uint32_t                      chan_en       = 0xFFFF;
  uint32_t                      ctrl          = reg::kCtrlLogEn;
  uint32_t                      period_len    = 1;
  Corruption                    corrupt_a     = Corruption::kNone;
  Corruption                    corrupt_b     = Corruption::kNone;
  int                           corrupt_region = 3;
  bool                          load_b        = true;
  uint64_t                      flash_busy    = 0;  // ticks of write in progress after reset release
  bool                          anomaly       = false;  // image A runs a random anomaly network
  int                           anomaly_threshold = -1;   // below 0, drawn by enable_anomaly
};

// The options that decide the state at the end of the boot, as text. Rate, backpressure
// and budget act only after it.
inline std::string boot_key(const BenchOptions& options) {
  std::ostringstream key;
  key << "lanes";
  for (const ShaperSetting& lane : options.lanes) {
    key << " " << lane.rise << "/" << lane.flat << "/" << lane.pileup_pre << "/" << lane.tau << "/" << lane.norm_gain
        << "/" << lane.norm_shift;
  }
  key << std::hex << " chan_en " << options.chan_en << " ctrl " << options.ctrl << std::dec << " period "
      << options.period_len << " corrupt " << int(options.corrupt_a) << "/" << int(options.corrupt_b) << "/"
      << options.corrupt_region << " load_b " << options.load_b << " busy " << options.flash_busy << " anomaly "
      << options.anomaly << "/" << options.anomaly_threshold;
  return key.str();
}

// A shared boot runs under the default sink and budget, which the case then replaces.
inline BenchOptions boot_options(BenchOptions options) {
  const BenchOptions defaults;
  options.backpressure = defaults.backpressure;
  options.budget       = defaults.budget;
  return options;
}

class Bench {
 public:
  explicit Bench(const BenchOptions& options) : options_(options), env_(make_config(options)) {
    image_a_ = default_image(0x0A11, rng(), options.lanes);
    image_b_ = default_image(0x0B22, rng(), options.lanes);
    if (options.anomaly) enable_anomaly(image_a_, rng(), options.anomaly_threshold);
    env_.flash().load(kImageAAddress, build_image(image_a_, {options.corrupt_a, options.corrupt_region}));
    if (options.load_b) {
      env_.flash().load(kImageBAddress, build_image(image_b_, {options.corrupt_b, options.corrupt_region}));
    }
    prediction_ = model::predict_boot(env_.flash().memory(), false, false);
    env_.set_model_image(prediction_.safe ? safe_set_image() : prediction_.image);
  }

  TopEnv& env() { return env_; }
  const BenchOptions& options() const { return options_; }
  int                 first_write() const { return first_write_; }  // AXI-Lite id of the first write after reset
  const Image& image_a() const { return image_a_; }
  const Image& image_b() const { return image_b_; }
  model::BootPrediction& prediction() { return prediction_; }
  // Image A replaced in the flash before the reset, with the boot it predicts.
  void replace_image_a(const Image& image) {
    image_a_ = image;
    env_.flash().load(kImageAAddress, build_image(image, {options_.corrupt_a, options_.corrupt_region}));
    set_prediction(model::predict_boot(env_.flash().memory(), false, false));
  }

  void set_prediction(const model::BootPrediction& prediction) {
    prediction_ = prediction;
    env_.set_model_image(prediction_.safe ? safe_set_image() : prediction_.image);
  }

  // Queues the settings of the options as register writes, CHAN_EN first and presented
  // in this tick if immediate, and returns the id of the CHAN_EN write.
  int write_settings(bool immediate) {
    const int chan_en = env_.axil().write(reg::kChanEn, options_.chan_en, 0xF, immediate);
    env_.axil().write(reg::kPeriodLen, options_.period_len);
    env_.axil().write(reg::kCtrl, options_.ctrl);
    return chan_en;
  }

  // A register write that a case presents ahead of the settings of the options
  struct LeadWrite {
    uint16_t address;
    uint32_t value;
  };

  // Reset with the first register writes presented in the first tick after reset: the
  // case's lead write if it gives one, then the settings of the options.
  void reset_and_configure(const LeadWrite* lead = nullptr) {
    env_.reset();
    if (options_.flash_busy) env_.flash().set_busy_until(env_.now() + options_.flash_busy);
    if (lead) first_write_ = env_.axil().write(lead->address, lead->value, 0xF, true);
    const int chan_en = write_settings(!lead);
    if (!lead) first_write_ = chan_en;
    env_.run_until([&] { return env_.axil().idle(); }, 5000);
    const AxilResult& first = env_.axil().result(first_write_);
    CHECK(first.done);
    CHECK_EQ(int(first.resp), int(kRespOkay));
    CHECK_EQ(first.offer_tick, env_.epoch().origin);
    CHECK_LE(first.accept_tick, env_.epoch().origin + kInitTicks + 2);
  }

  // Settings of a case that starts from a booted bench: its own random sources and the
  // options that act after the boot.
  void resume(const BenchOptions& options) {
    options_ = options;
    env_.reseed(seed(), seed() ^ 0x1234);
    env_.generator().set_rate(options.rate);
    env_.sink().set_backpressure(options.backpressure);
    env_.set_budget(options.budget);
  }

  // Waits for the boot result and the activation, then starts the stimulus.
  bool boot(bool start = true) {
    const auto status = env_.wait_boot();
    if (!status) return false;
    boot_status_ = *status;
    for (int poll = 0; poll < 100; ++poll) {
      if (env_.read(reg::kStatus) & reg::kStatusActive) break;
      env_.run(1000);
    }
    if (start) env_.start_stimulus();
    return true;
  }

  void check_boot_registers() {
    const model::BootPrediction& expected = prediction_;
    CHECK_EQ(boot_status_, expected.boot_status());
    const uint32_t record = env_.read(reg::kBank0Record);
    CHECK_EQ(record, expected.bank_record());
    const uint32_t status = env_.read(reg::kStatus);
    CHECK(status & reg::kStatusInitDone);
    CHECK(status & reg::kStatusActive);
    CHECK_EQ(bool(status & reg::kStatusSafeMode), expected.safe);
    CHECK_EQ(int((status >> reg::kStatusSourceShift) & 3), expected.source);
    CHECK_EQ(int((status >> 8) & 1), 0);
    const uint32_t irq = env_.read(reg::kIrqStatus);
    CHECK(irq & reg::kIrqBootDone);
    CHECK_EQ(bool(irq & reg::kIrqSafeMode), expected.safe);
  }

  // Drives count PPS edges spacing ticks apart, then lets the last packets drain.
  void periods(int count, uint64_t spacing, uint64_t drain = 30000) {
    env_.pps_train(count, spacing);
    env_.run(drain);
  }

  // Counters, headers and period starts of the current epoch against the model. With
  // LOCAL_TICK moved through public access, mission time no longer equals it.
  int compare(bool local_moved = false) {
    const bool require_packets = true;
    Epoch& epoch = env_.epoch();
    std::array<model::BankState, 2> banks{};
    if (prediction_.safe) banks = {model::BankState{true, true}, model::BankState{true, true}};
    const int compared = env_.compare_with_model(epoch, banks);
    if (require_packets) CHECK_GT(compared, 0);
    env_.check_period_starts(epoch);
    uint32_t expected_period = 0;
    for (const HistogramPacket& hist : env_.histograms(epoch)) {
      CHECK_EQ(hist.period, expected_period);
      ++expected_period;
      if (epoch.slot_of(hist.source, hist.version) == 0) {
        CHECK_EQ(hist.version, prediction_.safe ? uint16_t{0} : prediction_.version);
        CHECK_EQ(hist.source, prediction_.source);
      }
      CHECK_EQ(hist.safe, prediction_.safe);
      if (check_mask) CHECK_EQ(hist.chan_mask, uint16_t(options_.chan_en));
      CHECK(!hist.flushed);
      if (!local_moved) CHECK_EQ(uint32_t(hist.start_mtime), hist.start_tick);
    }
    // A packet cut short by a recovery carries the header it was upset into.
    for (const Packet& packet : epoch.packets) {
      if (packet.words.size() != std::size_t(packet.length + 5)) continue;
      CHECK_EQ(packet.mtime, packet.offer_tick - epoch.origin);
    }
    return compared;
  }

  // Short summary line for the log.
  void summary(const char* label) {
    const auto hists = env_.histograms(env_.epoch());
    uint64_t triggers = 0, classes = 0, singles = 0;
    for (const HistogramPacket& hist : hists) {
      triggers += hist.counters[model::kCntTrigger];
      for (int cls = 0; cls < 32; ++cls) classes += hist.counters[cls];
      for (int channel = 0; channel < 16; ++channel) singles += hist.counters[model::kCntSingles0 + channel];
    }
    std::printf("  %s: %zu histogram packets, %llu triggers, %llu classified, %llu singles, tick %llu\n", label,
                hists.size(), static_cast<unsigned long long>(triggers), static_cast<unsigned long long>(classes),
                static_cast<unsigned long long>(singles), static_cast<unsigned long long>(env_.now()));
  }

  uint32_t boot_status() const { return boot_status_; }
  bool     check_mask = true;  // headers carry the mask of the options

 private:
  static EnvConfig make_config(const BenchOptions& options) {
    EnvConfig config;
    config.generator.rate = options.rate;
    config.generator.seed = seed() ^ 0x1234;
    for (int lane = 0; lane < 4; ++lane) config.generator.tau[lane] = options.lanes[lane].tau;
    config.backpressure = options.backpressure;
    config.budget       = options.budget;
    return config;
  }

  BenchOptions          options_;
  TopEnv                env_;
  Image                 image_a_{};
  Image                 image_b_{};
  model::BootPrediction prediction_{};
  uint32_t              boot_status_ = 0;
  int                   first_write_ = -1;
};

// ---- Shared boots -------------------------------------------------------------------

// A case declares the boot it starts from by a setup type with key(), boot(slot), which
// builds the state in the slot and boots it, and resume(state), which applies the case's
// own settings. The state lives in a slot of its type until the case ends.
template <class Run>
std::unique_ptr<Run>& booted() {
  static std::unique_ptr<Run> run;
  return run;
}

template <class Setup>
Boot boot_of(const Setup& setup) {
  using Run = typename Setup::Run;
  Boot boot;
  boot.key     = setup.key();
  boot.run     = [setup] { setup.boot(booted<Run>()); };
  boot.release = [](bool coverage) {
    coverage_muted() = !coverage;
    booted<Run>().reset();
    coverage_muted() = false;
  };
  return boot;
}

template <class Setup>
void run_booted(const Setup& setup, void (*body)(typename Setup::Run&)) {
  auto& run = booted<typename Setup::Run>();
  REQUIRE(run != nullptr);
  setup.resume(*run);
  body(*run);
}

// A change of image A before the boot, named for the boot key.
struct ImageEdit {
  const char* name  = nullptr;
  void (*apply)(Image&) = nullptr;
};

// A bench booted with the options and image A as edited, the stimulus started unless
// start is false.
struct BenchBoot {
  using Run = Bench;
  BenchOptions options;
  bool         start = true;
  ImageEdit    edit{};

  std::string key() const { return "bench " + boot_key(options) + (edit.name ? std::string(", ") + edit.name : ""); }

  void boot(std::unique_ptr<Bench>& slot) const {
    slot = std::make_unique<Bench>(boot_options(options));
    if (edit.apply) {
      Image image = slot->image_a();
      edit.apply(image);
      slot->replace_image_a(image);
    }
    slot->reset_and_configure();
    REQUIRE(slot->boot(false));
  }

  void resume(Bench& bench) const {
    bench.resume(options);
    if (start) bench.env().start_stimulus();
  }
};

// ---- Helpers ------------------------------------------------------------------------

inline std::vector<LogEntry> log_entries(const Epoch& epoch) {
  std::vector<LogEntry> entries;
  for (const Packet& packet : epoch.packets) {
    if (packet.type != kPacketLog) continue;
    for (const LogEntry& entry : decode_log(packet)) entries.push_back(entry);
  }
  return entries;
}

inline int count_code(const std::vector<LogEntry>& entries, uint8_t code) {
  int count = 0;
  for (const LogEntry& entry : entries) count += entry.code == code;
  return count;
}

inline const LogEntry* first_code(const std::vector<LogEntry>& entries, uint8_t code) {
  for (const LogEntry& entry : entries) {
    if (entry.code == code) return &entry;
  }
  return nullptr;
}

inline std::vector<LogEntry> entries_with(const Epoch& epoch, uint8_t code) {
  std::vector<LogEntry> result;
  for (const LogEntry& entry : log_entries(epoch)) {
    if (entry.code == code) result.push_back(entry);
  }
  return result;
}

// Counter differences to the model, summed over the periods that start at or after
// from (bench tick). Each compared packet goes to check first. Returns the number of
// periods compared.
inline int model_difference(TopEnv& env, std::array<int64_t, 64>& difference, uint64_t from = 0,
                            const std::function<void(const HistogramPacket&)>& check = {}) {
  Epoch& epoch = env.epoch();
  epoch.model->drain();
  const auto predicted = epoch.model->counters(env.boundaries(epoch), {});
  difference.fill(0);
  int compared = 0;
  for (const HistogramPacket& hist : env.histograms(epoch)) {
    if (epoch.bench_tick(hist.start_tick, env.now()) < from) continue;
    const auto found = predicted.find(hist.period);
    if (found == predicted.end()) continue;
    ++compared;
    if (check) check(hist);
    for (int index = 0; index < 64; ++index) difference[index] += int64_t{hist.counters[index]} - found->second[index];
  }
  return compared;
}

inline uint64_t plusarg_number(const char* name, uint64_t fallback) {
  std::string text;
  return plusarg_value(name, text) ? std::strtoull(text.c_str(), nullptr, 0) : fallback;
}

// Second ticks of the epoch from the boundary tick start up to the next boundary tick end;
// the second tick that decides a boundary belongs to the ending period.
inline uint32_t seconds_between(const Epoch& epoch, uint64_t start, uint64_t end) {
  uint32_t count = 0;
  for (uint64_t tick : epoch.second_ticks) count += tick >= start && tick < end;
  return count;
}

inline void check_lengths(TopEnv& env, const Epoch& epoch) {
  for (const HistogramPacket& hist : env.histograms(epoch)) {
    const uint64_t start    = epoch.bench_tick(hist.start_tick, env.now());
    const uint64_t end      = epoch.bench_tick(hist.start_tick + hist.length_ticks, env.now());
    const uint32_t expected = seconds_between(epoch, start, end);
    note_check();
    if (hist.length_sec != expected) {
      std::ostringstream seconds;
      for (uint64_t tick : epoch.second_ticks) {
        if (tick + 1 >= start && tick < end) seconds << " " << static_cast<int64_t>(tick - start);
      }
      FAIL_CHECK("period " << hist.period << " from bench tick " << start << " for " << hist.length_ticks
                           << " ticks: length " << hist.length_sec << " s, expected " << expected
                           << " (second ticks at offsets" << seconds.str() << ")");
    }
  }
}

// ---- Unit clock gates ------------------------------------------------------------------

constexpr int kGateCount = 6;

// Unit of each clock gate, by its BRN_GATE index
inline std::string gate_unit(int index) {
  static const char* const kUnits[kGateCount] = {"brn_top.u_feat", "brn_top.u_bnn", "brn_top.u_hist",
                                                 "brn_top.u_tlm",  "brn_top.u_cfg", "brn_top.u_anom"};
  if (index < 0 || index >= kGateCount) throw std::out_of_range("no clock gate " + std::to_string(index));
  return kUnits[index];
}

inline std::string gate_instance(int index) { return gate_unit(index) + ".u_gate"; }

inline std::array<ShaperSetting, 4> lanes_of(int rise, int flat, double tau, int pre = 0) {
  std::array<ShaperSetting, 4> lanes{};
  for (auto& lane : lanes) {
    lane.rise       = rise;
    lane.flat       = flat;
    lane.tau        = tau;
    lane.pileup_pre = pre;
  }
  return lanes;
}

// One step per listed channel, landing on that channel's sample at tick (slot-aligned).
inline void sharp_particle(EventGenerator& generator, uint64_t tick, std::initializer_list<int> channels,
                    double amplitude = 2500.0) {
  std::array<double, 16> amplitudes{};
  std::array<double, 16> delays{};
  for (int channel : channels) {
    amplitudes[channel] = amplitude;
    const uint64_t slot_tick = tick + ((channel % 4) - tick % 4 + 4) % 4;
    delays[channel] = static_cast<double>(slot_tick - tick) - 0.5;
  }
  generator.add_particle(static_cast<double>(tick), amplitudes, delays, 0.1);
}

}  // namespace brn

// ---- Case macros ----------------------------------------------------------------------

// BOOTED_CASE(name, Setup, state, setup arguments...) registers a case whose body gets
// the booted state as its parameter; BENCH_CASE(name, BenchOptions{...}) gets bench.
#define BOOTED_CASE(name, Setup, state, ...)                                                          \
  static void BRN_CONCAT(booted_body_, name)(Setup::Run & state);                                     \
  static const ::brn::Registrar BRN_CONCAT(test_registrar_, name)(                                    \
      #name, [] { ::brn::run_booted(Setup{__VA_ARGS__}, BRN_CONCAT(booted_body_, name)); },           \
      [] { return ::brn::boot_of(Setup{__VA_ARGS__}); });                                             \
  static void BRN_CONCAT(booted_body_, name)(Setup::Run & state)

#define BENCH_CASE(name, ...) BOOTED_CASE(name, ::brn::BenchBoot, bench, __VA_ARGS__)

#endif  // BRN_BENCH_H
