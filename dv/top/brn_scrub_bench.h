// ============================================================================
// brn_scrub_bench.h : scrub monitor and memory word access at the top
// ============================================================================

#ifndef BRN_SCRUB_BENCH_H
#define BRN_SCRUB_BENCH_H

#include <algorithm>
#include <array>
#include <cstdio>
#include <memory>
#include <regex>
#include <string>
#include <vector>

#include "brn_bench.h"
#include "brn_model_scrub.h"
#include "brn_probe.h"

namespace brn {

// Public names from +names, or from the testbench's own build folder.
inline bool load_public_names(Probe& probe, const std::string& fallback) {
  std::string path;
  if (!plusarg_value("names", path)) path = fallback;
  const bool loaded = probe.load_names(path);
  if (!loaded) FAIL_CHECK("no public names in " << path);
  return loaded;
}

// First public name matching the pattern, preferring the shortest.
inline std::string find_name(const Probe& probe, const std::string& pattern) {
  auto found = probe.matching(pattern);
  if (found.empty()) return {};
  std::sort(found.begin(), found.end(),
            [](const std::string& a, const std::string& b) { return a.size() != b.size() ? a.size() < b.size() : a < b; });
  return found.front();
}

// ---- Scrub monitor -------------------------------------------------------------------

// Watches the ports of brn_scrub through public access: pass starts, the requests and
// responses of every kind, and the tick of each pass end.
class ScrubMonitor {
 public:
  struct Request {
    uint64_t tick = 0;
    int      kind = 0;
    uint32_t word = 0;
  };

  bool attach(TopEnv& env, const Probe& probe) {
    probe_ = &probe;
    const char* const ports[kPorts] = {"scrub_pass_pulse", "init_done", "scrub_req_valid", "scrub_req_ready",
                                       "scrub_req_addr",   "scrub_rsp_valid"};
    bool found = true;
    for (int port = 0; port < kPorts; ++port) {
      const std::string name = find_name(probe, std::string("\\.u_scrub\\.") + ports[port] + "$");
      vpiHandle handle = name.empty() ? nullptr : probe.handle(name);
      if (!handle) {
        FAIL_CHECK("no public signal for brn_scrub port " << ports[port]);
        found = false;
      }
      handles_[port] = handle;
    }
    if (!found) return false;
    env.add_hook([this, &env](uint64_t tick) { sample(env, tick); });
    return true;
  }

  void keep_requests(bool keep) { keep_requests_ = keep; }

  const std::vector<uint64_t>& starts() const { return starts_; }
  const std::vector<uint64_t>& ends() const { return ends_; }
  const std::vector<Request>& requests() const { return requests_; }
  uint64_t first_init_done() const { return first_init_done_; }
  bool running() const { return running_; }
  uint64_t responses() const { return responses_; }
  int protocol_errors() const { return protocol_errors_; }

  // Clears what was seen, at a reset.
  void restart() {
    starts_.clear();
    ends_.clear();
    requests_.clear();
    first_init_done_ = 0;
    running_         = false;
    outstanding_     = 0;
    end_candidate_   = 0;
  }

 private:
  // The ports are read in every tick, so their handles are kept in port order.
  enum Port { kPassPulse, kInitDone, kReqValid, kReqReady, kReqAddr, kRspValid, kPorts };

  uint64_t get(Port port) const { return probe_->get(handles_[port]); }

  void sample(TopEnv& env, uint64_t tick) {
    if (env.in_reset()) {
      restart();
      return;
    }
    if (!first_init_done_ && get(kInitDone)) first_init_done_ = tick;
    if (get(kPassPulse)) {
      starts_.push_back(tick);
      running_ = true;
    }
    // The pass ended with the last response if no request follows it in the next tick.
    const uint64_t presented = get(kReqValid);
    if (end_candidate_) {
      if (!presented) {
        ends_.push_back(end_candidate_);
        running_ = false;
      }
      end_candidate_ = 0;
    }
    const uint64_t valid = presented & get(kReqReady);
    if (valid) {
      const int kind = __builtin_ctzll(valid);
      if (__builtin_popcountll(valid) != 1 || outstanding_ != 0) ++protocol_errors_;
      ++outstanding_;
      last_kind_ = kind;
      last_word_ = static_cast<uint32_t>(get(kReqAddr));
      if (keep_requests_) requests_.push_back({tick, kind, last_word_});
    }
    const uint64_t response = get(kRspValid);
    if (response) {
      ++responses_;
      if (outstanding_ == 0) ++protocol_errors_;
      outstanding_ = outstanding_ ? outstanding_ - 1 : 0;
      if (last_kind_ >= 0 && last_word_ == uint32_t(model::kScrubWords[last_kind_] - 1)) end_candidate_ = tick;
    }
  }

  const Probe*                     probe_ = nullptr;
  std::array<vpiHandle, kPorts>    handles_{};
  std::vector<uint64_t>            starts_;
  std::vector<uint64_t>            ends_;
  std::vector<Request>             requests_;
  bool                             keep_requests_   = false;
  uint64_t                         first_init_done_ = 0;
  bool                             running_         = false;
  int                              outstanding_     = 0;
  int                              last_kind_       = -1;
  uint64_t                         end_candidate_   = 0;
  uint32_t                         last_word_       = 0;
  uint64_t                         responses_       = 0;
  int                              protocol_errors_ = 0;
};

// ---- Memory words ----------------------------------------------------------------------

// One word of a behavioral RAM array, with its memory kind and its address in the flat
// scrub space of that kind.
struct MemoryWord {
  std::string       label;
  std::string       array;
  int               index = 0;
  int               kind  = 0;
  uint32_t          flat  = 0;
  vpiHandle         handle = nullptr;
  int               width = 0;
  std::vector<bool> original;
};

inline bool resolve(const Probe& probe, MemoryWord& word) {
  vpiHandle array = word.array.empty() ? nullptr : probe.handle(word.array);
  if (!array) {
    FAIL_CHECK(word.label << ": no memory array found");
    return false;
  }
  word.handle = probe.word(array, word.index);
  if (!word.handle) {
    FAIL_CHECK(word.label << ": no word " << word.index << " in " << word.array);
    return false;
  }
  word.width = probe.width(word.handle);
  word.original.resize(static_cast<std::size_t>(word.width));
  for (int bit = 0; bit < word.width; ++bit) word.original[bit] = probe.get_bit(word.handle, bit);
  return true;
}

inline bool unchanged(const Probe& probe, const MemoryWord& word) {
  for (int bit = 0; bit < word.width; ++bit) {
    if (probe.get_bit(word.handle, bit) != word.original[bit]) return false;
  }
  return true;
}

// Codewords of a stored word, by the geometry of the specification: the network row has
// five, the anomaly row two, any other memory one codeword filling the stored width.
inline std::vector<model::CodewordField> codeword_fields(const MemoryWord& word) {
  if (word.kind == model::kMemNetwork) return model::network_word_fields();
  if (word.kind == model::kMemAnomaly) return model::anomaly_word_fields();
  for (int data = 1; data < word.width; ++data) {
    if (model::secded_code_width(data) == word.width) return {{0, data}};
  }
  return {};
}

// Whether every codeword of the word decodes clean with the reference code.
inline bool valid_codeword(const MemoryWord& word) {
  const auto fields = codeword_fields(word);
  if (fields.empty()) return false;
  for (const model::CodewordField& field : fields) {
    const int width = model::secded_code_width(field.data_width);
    if (field.first + width > word.width) return false;
    model::CodeBits code(word.original.begin() + field.first, word.original.begin() + field.first + width);
    const model::SecdedResult result = model::secded_decode(code, field.data_width);
    if (result.corrected || result.uncorrectable) return false;
  }
  return true;
}

// Whether every codeword of the word as stored now decodes without an error.
inline bool decodes_clean(const Probe& probe, const MemoryWord& word) {
  const auto fields = codeword_fields(word);
  if (fields.empty()) return false;
  for (const model::CodewordField& field : fields) {
    const int width = model::secded_code_width(field.data_width);
    model::CodeBits code(static_cast<std::size_t>(width));
    for (int bit = 0; bit < width; ++bit) code[bit] = probe.get_bit(word.handle, field.first + bit);
    const model::SecdedResult result = model::secded_decode(code, field.data_width);
    if (result.corrected || result.uncorrectable) return false;
  }
  return true;
}

// Flips one bit, or two bits of the first codeword for an uncorrectable word.
inline bool upset(const Probe& probe, const MemoryWord& word, bool twice, int first_bit = 3) {
  const auto fields = codeword_fields(word);
  if (fields.empty()) {
    FAIL_CHECK(word.label << ": stored width " << word.width << " is no SECDED codeword");
    return false;
  }
  const int code = model::secded_code_width(fields.front().data_width);
  const int bit  = fields.front().first + first_bit % code;
  bool flipped   = probe.flip_bit(word.handle, bit);
  if (twice) flipped = probe.flip_bit(word.handle, fields.front().first + (first_bit + 5) % code) && flipped;
  return flipped;
}

// Behavioral arrays below a unit, in name order, each with its depth.
inline std::vector<std::string> arrays_under(const Probe& probe, const std::string& pattern) {
  std::vector<std::string> result;
  const std::regex array("\\.mem$");
  for (const std::string& name : probe.matching(pattern)) {
    if (std::regex_search(name, array)) result.push_back(name);
  }
  std::sort(result.begin(), result.end());
  return result;
}

// Array and word of a flat scrub address, by the address maps of the unit sections.
// The arrays are found by the instance names of the build.
class WordMap {
 public:
  explicit WordMap(const Probe& probe) : probe_(probe) {}

  MemoryWord word(int kind, uint32_t flat, const std::string& label = {}) const {
    MemoryWord word;
    word.kind  = kind;
    word.flat  = flat;
    word.label = label.empty() ? "kind " + std::to_string(kind) + " word " + std::to_string(flat) : label;
    switch (kind) {
      case model::kMemIngress: {
        const auto arrays = sized(arrays_under(probe_, "u_ingress\\."), 8);
        const std::size_t memory = flat >> 3;
        if (memory < arrays.size()) word.array = arrays[ingress_order(arrays, memory)];
        word.index = static_cast<int>(flat & 7);
        break;
      }
      case model::kMemShaper: {
        const uint32_t lane = flat >> 3, entry = (flat >> 1) & 3;
        const char* const names[] = {"shape", "pz", "norm"};
        if (entry < 3) {
          const std::string lane_pattern = "u_shaper\\.g_lane\\[" + std::to_string(lane) + "\\]\\.u_lane\\.u_table\\.";
          word.array = find_name(probe_, lane_pattern + ".*g_mem\\[" + std::to_string(entry) + "\\].*\\.mem$");
          if (word.array.empty()) word.array = find_name(probe_, lane_pattern + ".*" + names[entry] + ".*\\.mem$");
        }
        word.index = static_cast<int>(flat & 1);
        break;
      }
      case model::kMemCoinc:
        word.array = find_name(probe_, flat < 16 ? "u_coinc\\..*window.*\\.mem$" : "u_coinc\\..*rule.*\\.mem$");
        word.index = static_cast<int>(flat < 16 ? flat : flat - 16);
        break;
      case model::kMemFeat:
        if (flat < 32) {
          word.array = find_name(probe_, "u_feat\\..*gain.*\\.mem$");
          word.index = static_cast<int>(flat);
        } else {
          word.array = find_name(probe_, "u_feat\\..*thermo.*\\[" + std::to_string((flat >> 4) - 2) + "\\].*\\.mem$");
          word.index = static_cast<int>(flat & 15);
        }
        break;
      case model::kMemClass:
        word.array = find_name(probe_, "u_bnn\\..*classifier.*\\.mem$");
        word.index = static_cast<int>(flat);
        break;
      case model::kMemNetwork:
        word.array = find_name(probe_, "u_bnn\\..*netmem.*\\.mem$");
        word.index = static_cast<int>(flat);
        break;
      case model::kMemQueue:
        word.array = find_name(probe_, flat < 16   ? "u_bnn\\..*queue.*feature.*\\.mem$"
                                       : flat < 32 ? "u_bnn\\..*queue.*meta_low.*\\.mem$"
                                                   : "u_bnn\\..*queue.*meta_high.*\\.mem$");
        word.index = static_cast<int>(flat & 15);
        break;
      case model::kMemCounters:
        word.array = find_name(probe_, "u_hist\\..*counters.*\\.mem$");
        word.index = static_cast<int>(flat);
        break;
      case model::kMemPrescale:
        word.array = find_name(probe_, "u_tlm\\..*prescale.*\\.mem$");
        word.index = static_cast<int>(flat);
        break;
      case model::kMemCfg: {
        const auto arrays = sized(arrays_under(probe_, "u_cfg\\."), flat < 64 ? 64 : 18);
        if (!arrays.empty()) word.array = arrays.front();
        word.index = static_cast<int>(flat < 64 ? flat : flat - 64);
        break;
      }
      case model::kMemAnomaly:
        word.array = find_name(probe_, "u_anom\\..*\\.mem$");
        word.index = static_cast<int>(flat);
        break;
      default:
        break;
    }
    return word;
  }

 private:
  // Arrays of a given depth
  std::vector<std::string> sized(const std::vector<std::string>& arrays, int depth) const {
    std::vector<std::string> result;
    for (const std::string& name : arrays) {
      vpiHandle handle = probe_.handle(name);
      if (handle && probe_.depth(handle) == depth) result.push_back(name);
    }
    return result;
  }

  // Memory m of the INGRESS map: limits of lane m below 4, timing of lane m - 4 above,
  // among arrays named by lane and kind or numbered in that order.
  static std::size_t ingress_order(const std::vector<std::string>& arrays, std::size_t memory) {
    const std::string lane = "[" + std::to_string(memory & 3) + "]";
    const char* kind       = (memory & 4) ? "timing" : "limit";
    for (std::size_t index = 0; index < arrays.size(); ++index) {
      if (arrays[index].find(lane) != std::string::npos && arrays[index].find(kind) != std::string::npos) return index;
    }
    return memory;
  }

  const Probe& probe_;
};

// ---- Register helpers -------------------------------------------------------------------

inline uint16_t mem_err_register(int kind) { return reg::mem_err(kind); }

inline std::array<uint32_t, model::kNumMemKinds> read_mem_errors(TopEnv& env) {
  std::array<uint32_t, model::kNumMemKinds> values{};
  for (int kind = 0; kind < model::kNumMemKinds; ++kind) values[kind] = env.read(mem_err_register(kind));
  return values;
}

inline bool flash_read_of(const TopEnv& env, std::size_t from, uint32_t address, uint64_t bytes) {
  const auto& commands = const_cast<TopEnv&>(env).flash().commands();
  for (std::size_t index = from; index < commands.size(); ++index) {
    const FlashCommand& command = commands[index];
    if (command.opcode == 0x03 && command.address == address && command.bytes_out >= bytes) return true;
  }
  return false;
}

inline int flash_reads_since(const TopEnv& env, std::size_t from) {
  const auto& commands = const_cast<TopEnv&>(env).flash().commands();
  int count = 0;
  for (std::size_t index = from; index < commands.size(); ++index) count += commands[index].opcode == 0x03;
  return count;
}

// MEM_ERRk and SCRUB_STATUS against the model's totals.
inline void check_mem_errors(TopEnv& env, const model::ScrubCounts& expected) {
  const auto counts = read_mem_errors(env);
  for (int kind = 0; kind < model::kNumMemKinds; ++kind) {
    if (counts[kind] != expected.mem_err(kind)) {
      FAIL_CHECK("MEM_ERR" << kind << " 0x" << std::hex << counts[kind] << ", expected 0x" << expected.mem_err(kind)
                           << std::dec);
    }
  }
  CHECK_EQ(env.read(reg::kScrubStatus), expected.status());
}

// MEM_ERRk and SCRUB_STATUS against the model's counts on top of a baseline.
inline void check_added_counts(TopEnv& env, const std::array<uint32_t, model::kNumMemKinds>& before,
                               uint32_t status_before, const model::ScrubCounts& added) {
  const auto after = read_mem_errors(env);
  for (int kind = 0; kind < model::kNumMemKinds; ++kind) {
    const uint32_t corrected     = (after[kind] & 0xFFFF) - (before[kind] & 0xFFFF);
    const uint32_t uncorrectable = (after[kind] >> 16) - (before[kind] >> 16);
    note_check();
    if (corrected != added.corrected(kind) || uncorrectable != added.uncorrectable(kind)) {
      FAIL_CHECK("MEM_ERR" << kind << " rose by " << corrected << " corrected and " << uncorrectable
                           << " uncorrectable, model " << added.corrected(kind) << " and "
                           << added.uncorrectable(kind));
    }
  }
  const uint32_t status = env.read(reg::kScrubStatus);
  CHECK_EQ((status & 0xFFFF) - (status_before & 0xFFFF), added.status() & 0xFFFF);
  CHECK_EQ((status >> 16) - (status_before >> 16), added.status() >> 16);
}

// ---- Scrub runs ---------------------------------------------------------------------------

// A booted bench with the scrub monitor attached, and the SCRUB_PERIOD in force.
struct ScrubRun {
  Probe                  probe;
  ScrubMonitor           monitor;
  std::unique_ptr<Bench> bench;
  uint32_t               period  = model::kScrubPeriodReset;
  uint64_t               spacing = 24000;

  TopEnv& env() { return bench->env(); }
};

struct ScrubStart {
  std::string names;
  uint32_t    period          = 1;
  uint64_t    schedule_offset = 0;  // added to the monitor's first start for the model
  bool        traffic_period  = true;
};

// Boots image A with the monitor attached from the reset on.
inline bool boot_scrub_run(ScrubRun& run, const BenchOptions& options, const ScrubStart& settings) {
  if (!load_public_names(run.probe, settings.names)) return false;
  run.bench = std::make_unique<Bench>(options);
  if (!run.monitor.attach(run.env(), run.probe)) return false;
  run.bench->reset_and_configure();
  return run.bench->boot(false);
}

// Starts the traffic on a booted run, sets SCRUB_PERIOD (0 keeps the reset value) and
// runs one period. The model's pass schedule takes the first pass start seen, which the
// specification ties to init_done.
inline bool resume_scrub_run(ScrubRun& run, const ScrubStart& settings) {
  TopEnv& env = run.env();
  env.start_stimulus();
  CHECK_GE(run.monitor.starts().size(), 1u);
  if (!run.monitor.starts().empty()) {
    CHECK_EQ(run.monitor.starts().front(), run.monitor.first_init_done() + 1);
    env.epoch().model->set_scrub_schedule(
        model::ScrubSchedule(run.monitor.starts().front() + settings.schedule_offset, model::kScrubPeriodReset));
  }
  // A refused write fails the case, which then goes on at the reset period.
  if (settings.period && env.write_ok(reg::kScrubPeriod, settings.period)) run.period = settings.period;
  if (settings.traffic_period) run.bench->periods(1, run.spacing, 10000);
  return true;
}

inline bool start_scrub_run(ScrubRun& run, const BenchOptions& options, const ScrubStart& settings) {
  return boot_scrub_run(run, options, settings) && resume_scrub_run(run, settings);
}

// A scrub run booted once for the cases of equal boot options and names.
struct ScrubBoot {
  using Run = ScrubRun;
  BenchOptions options;
  ScrubStart   settings;

  std::string key() const { return "scrub " + settings.names + " " + boot_key(options); }

  void boot(std::unique_ptr<ScrubRun>& slot) const {
    slot = std::make_unique<ScrubRun>();
    REQUIRE(boot_scrub_run(*slot, boot_options(options), settings));
  }

  void resume(ScrubRun& run) const {
    run.bench->resume(options);
    REQUIRE(resume_scrub_run(run, settings));
  }
};

// Runs until the pass after the current one has ended.
inline bool next_pass_end(ScrubRun& run, uint64_t limit = 0) {
  if (!limit) limit = (run.period + 2) * model::kScrubPeriodUnit;
  const std::size_t seen = run.monitor.ends().size();
  const bool ended = run.env().run_until([&] { return run.monitor.ends().size() > seen; }, limit);
  if (!ended) FAIL_CHECK("no scrub pass ended within " << limit << " ticks");
  return ended;
}

// Predicted start of the next pass from the last one seen.
inline uint64_t next_start(const ScrubRun& run) {
  const uint64_t start = run.monitor.starts().back();
  const uint64_t end   = run.monitor.ends().empty() ? start : run.monitor.ends().back();
  return std::max(start + run.period * model::kScrubPeriodUnit, end + 1);
}

// PPS edges over a number of periods, a drain, and every packet against the model.
inline void finish(ScrubRun& run, int periods, int minimum_packets, bool check_protocol = false) {
  run.bench->periods(periods, run.spacing);
  CHECK_GE(run.bench->compare(), minimum_packets);
  if (check_protocol) CHECK_EQ(run.monitor.protocol_errors(), 0);
  run.env().check_clean();
}

// ---- Control registers -------------------------------------------------------------------

// The three copies of a triplicated register by its instance name.
inline std::vector<vpiHandle> register_copies(const Probe& probe, const std::string& base) {
  std::vector<vpiHandle> result;
  for (const char* suffix : {".copy_a_reg", ".copy_b_reg", ".copy_c_reg"}) {
    vpiHandle handle = probe.handle(base + suffix);
    if (handle) result.push_back(handle);
    else FAIL_CHECK("no public handle for " << base << suffix);
  }
  return result;
}

// A register by the public name of its flop, or the three copies of a triplicated one.
struct ControlRegister {
  std::string            label;
  std::vector<vpiHandle> copies;
  int                    width = 0;
};

inline bool resolve_register(const Probe& probe, const std::string& pattern, ControlRegister& result) {
  result.label = pattern;
  const std::string copy_a = find_name(probe, pattern + "\\.copy_a_reg$");
  if (!copy_a.empty()) {
    result.label  = copy_a.substr(0, copy_a.size() - std::string(".copy_a_reg").size());
    result.copies = register_copies(probe, result.label);
  } else {
    const std::string name = find_name(probe, pattern + "(_reg)?$");
    if (vpiHandle handle = name.empty() ? nullptr : probe.handle(name)) result.copies.push_back(handle);
    result.label = name;
  }
  if (result.copies.empty()) {
    FAIL_CHECK("no public register for " << pattern);
    return false;
  }
  result.width = probe.width(result.copies.front());
  return true;
}

// Flips one bit of one copy; a plain register has the one copy.
inline bool upset_register(const Probe& probe, const ControlRegister& target, int bit, int copy) {
  return probe.flip_bit(target.copies[copy % target.copies.size()], bit % target.width);
}

// Sets every copy of a triplicated register, or the plain register, to a value.
inline void force_register(const Probe& probe, const ControlRegister& target, uint64_t value) {
  for (vpiHandle copy : target.copies) probe.put(copy, value);
}

// Assertions off for a few ticks around a write that breaks a checked encoding.
inline void force_quietly(TopEnv& env, const Probe& probe, const std::vector<vpiHandle>& targets, uint64_t value,
                          uint64_t ticks = 4) {
  env.context().assertOn(false);
  for (vpiHandle target : targets) probe.put(target, value);
  env.run(ticks);
  env.context().assertOn(true);
}

// FSM_RECOVER entries of one unit
inline std::vector<LogEntry> recoveries_of(const Epoch& epoch, uint32_t unit) {
  std::vector<LogEntry> result;
  for (const LogEntry& entry : entries_with(epoch, reg::kLogFsmRecover)) {
    if ((entry.argument & 0xFF) == unit) result.push_back(entry);
  }
  return result;
}

}  // namespace brn

// SCRUB_CASE(name, BenchOptions{...}, ScrubStart{...}) gets the booted ScrubRun as run.
#define SCRUB_CASE(name, ...) BOOTED_CASE(name, ::brn::ScrubBoot, run, __VA_ARGS__)

#endif  // BRN_SCRUB_BENCH_H
