// ============================================================================
// shaper_bench.h : shaper harness, stimulus sources and checks
// ============================================================================

#ifndef BRN_SHAPER_BENCH_H
#define BRN_SHAPER_BENCH_H

#include <cerrno>
#include <cmath>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "Vbrn_shaper.h"
#include "Vbrn_shaper___024root.h"
#include "shaper_model.h"
#include "test_runner.h"
#include "verilated.h"

namespace shaper {

// ---- Internal signals for upset injection ------------------------------------------

// Flattened names of lane L and channel C (literals), the same in both simulators
#define SHAPER_LANE(top, L, path) (top).brn_shaper__DOT__g_lane__BRA__##L##__KET____DOT__u_lane__DOT__##path
#define SHAPER_COPY(top, L, C, reg, copy)                                                 \
  (top).brn_shaper__DOT__g_lane__BRA__##L##__KET____DOT__u_lane__DOT__u_filter__DOT__## \
      g_channel__BRA__##C##__KET____DOT__u_##reg##__DOT__copy_##copy##_reg

// Runs `action` with `signal` bound to `path` of the lane chosen at run time
#define SHAPER_ON_LANE(top, lane, path, action)         \
  switch (lane) {                                       \
    case 0: {                                           \
      auto& signal = SHAPER_LANE(top, 0, path);         \
      action;                                           \
    } break;                                            \
    case 1: {                                           \
      auto& signal = SHAPER_LANE(top, 1, path);         \
      action;                                           \
    } break;                                            \
    case 2: {                                           \
      auto& signal = SHAPER_LANE(top, 2, path);         \
      action;                                           \
    } break;                                            \
    default: {                                          \
      auto& signal = SHAPER_LANE(top, 3, path);         \
      action;                                           \
    } break;                                            \
  }


constexpr uint32_t kTableUeEntry = 0x41000001u;
constexpr uint64_t kInitBudget = 520;

// ---- Pulse sources ----------------------------------------------------------------

// Preamplifier pulses: exponential decay tau with a finite rise time constant.
struct Pulse {
  double start = 0.0;
  double amplitude = 0.0;
};

struct ChannelSource {
  double tau = 40.0;
  double tau_rise = 1.0;
  double noise = 0.0;
  double offset = 0.0;
  std::vector<Pulse> pulses;
  std::set<int64_t> triggers;
  int64_t index = 0;

  double shape(double t) const {
    if (t <= 0.0) return 0.0;
    return std::exp(-t / tau) * (1.0 - std::exp(-t / tau_rise));
  }

  double ideal(int64_t n) const {
    double value = offset;
    for (auto it = pulses.rbegin(); it != pulses.rend(); ++it) {
      const double t = double(n) - it->start;
      if (t > 30.0 * tau) break;
      value += it->amplitude * shape(t);
    }
    return value;
  }
};

inline int quantize(double value) {
  const double rounded = std::floor(value + 0.5);
  return int(std::clamp(rounded, -16383.0, 16383.0));
}

// ---- Harness ---------------------------------------------------------------------

struct TickInput {
  bool valid = true;
  int slot = 0;
  int value[kLanes] = {0, 0, 0, 0};
  bool trigger[kLanes] = {false, false, false, false};
  uint64_t tag = 0;
};

struct CfgWrite {
  int bank = 0;
  int table = 1;
  int address = 0;
  uint32_t data = 0;
};

class Bench {
 public:
  Bench() : context_(fresh_context()), dut_(std::make_unique<Vbrn_shaper>(context_.get())) {
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->eval();
  }

  ~Bench() {
    dut_->final();
    brn::write_coverage(*context_);
  }

  // The simulator's plusarg parser reads errno without clearing it, and an exp()
  // underflow in the pulse sources leaves ERANGE behind
  static std::shared_ptr<VerilatedContext> fresh_context() {
    errno = 0;
    return brn::make_context();
  }

  Vbrn_shaper& dut() { return *dut_; }
  Vbrn_shaper___024root& root() { return *dut_->rootp; }

  Model& model() { return model_; }
  uint64_t ticks() const { return ticks_; }

  // Results seen at the ports and predicted by the model, per lane
  std::vector<Result> got[kLanes];
  std::vector<Result> want[kLanes];
  std::vector<uint32_t> log_entries;
  int log_drops = 0;
  double log_ready_rate = 1.0;
  bool table_ue[kLanes] = {false, false, false, false};

  // Scrub client, driven by the tests
  struct ScrubRecord {
    uint64_t tick;
    uint32_t addr;
    int corrected;
    int uncorrectable;
  };
  bool scrub_valid = false;
  uint32_t scrub_addr = 0;
  std::vector<ScrubRecord> scrub_taken;
  std::vector<ScrubRecord> scrub_responses;
  uint64_t fn_corrected = 0;
  uint64_t fn_uncorrectable = 0;
  int param_ue_pulses[2] = {0, 0};
  std::function<bool(int lane, int slot)> force_restart;
  std::function<void(int lane, int slot, int64_t index, int value, bool trigger, uint64_t tag)>
      on_sample;
  std::function<void(const CfgWrite& write)> on_write_taken;
  uint64_t triggers_sent[kLanes] = {0, 0, 0, 0};
  std::function<void(int lane, const Result& result, uint64_t tick)> on_result;

  void queue_write(const CfgWrite& write) { writes_.push_back(write); }
  void queue_words(int bank, int lane, const Words& words) {
    queue_write({bank, 1, 4 * lane + 0, words.shape});
    queue_write({bank, 1, 4 * lane + 1, words.pz});
    queue_write({bank, 1, 4 * lane + 2, words.norm});
  }
  bool writes_pending() const { return !writes_.empty(); }

  // Hold reset for `ticks`, then run until the memories are initialized.
  // Outputs seen while reset is held come from the random start state and are dropped.
  void reset(int ticks = 4) {
    for (int index = 0; index < ticks; ++index) step(TickInput{false}, false);
    model_.reset();
    clear_results();
    log_entries.clear();
    log_drops = 0;
  }

  void wait_init() {
    uint64_t waited = 0;
    while (!dut_->init_done) {
      step(TickInput{false});
      if (++waited > kInitBudget) {
        FAIL_CHECK("init_done not set " << kInitBudget << " ticks after reset");
        throw brn::TestAbort();
      }
    }
  }

  // One tick with the given inputs. Outputs are sampled before the edge.
  void step(const TickInput& in, bool run_reset = true) {
    dut_->rst_n = run_reset ? 1 : 0;
    dut_->smp_valid = in.valid;
    dut_->smp_slot = in.slot;
    uint64_t packed = 0;
    for (int lane = 0; lane < kLanes; ++lane)
      packed |= (uint64_t(in.value[lane]) & 0x7fff) << (15 * lane);
    dut_->smp_value = packed;
    uint8_t triggers = 0;
    for (int lane = 0; lane < kLanes; ++lane)
      if (in.trigger[lane]) triggers |= uint8_t(1u << lane);
    dut_->smp_trigger = triggers;
    dut_->smp_tag = in.tag & ((uint64_t(1) << 34) - 1);

    const bool write_valid = !writes_.empty();
    if (write_valid) {
      dut_->cfg_wr_valid = 1;
      dut_->cfg_wr_bank = writes_.front().bank;
      dut_->cfg_wr_table = writes_.front().table;
      dut_->cfg_wr_addr = writes_.front().address;
      dut_->cfg_wr_data = writes_.front().data;
    } else {
      dut_->cfg_wr_valid = 0;
      dut_->cfg_wr_bank = rng_() & 1;
      dut_->cfg_wr_table = rng_() & 15;
      dut_->cfg_wr_addr = rng_() & 0x1fff;
      dut_->cfg_wr_data = uint32_t(rng_());
    }
    const bool log_ready = std::uniform_real_distribution<double>(0, 1)(rng_) < log_ready_rate;
    dut_->m_log_ready = log_ready;
    dut_->s_scrub_valid = scrub_valid;
    dut_->s_scrub_addr = scrub_addr;

    dut_->clk = 0;
    dut_->eval();

    // ---- Outputs of this tick ----
    for (int lane = 0; lane < kLanes; ++lane) {
      if (!((dut_->pk_valid >> lane) & 1)) continue;
      Result result;
      result.slot = (dut_->pk_channel >> (4 * lane)) & 3;
      const int lane_bits = (dut_->pk_channel >> (4 * lane + 2)) & 3;
      CHECK_EQ(lane_bits, lane);
      uint64_t tag = 0;
      for (int bit = 0; bit < 34; ++bit) {
        const int index = 34 * lane + bit;
        if ((dut_->pk_tag[index / 32] >> (index % 32)) & 1) tag |= uint64_t(1) << bit;
      }
      result.tag = tag;
      result.height = int((dut_->pk_height >> (16 * lane)) & 0xffff);
      result.pileup = (dut_->pk_pileup >> lane) & 1;
      result.settle = (dut_->pk_settle >> lane) & 1;
      got[lane].push_back(result);
      if (on_result) on_result(lane, result, ticks_);
    }
    if (dut_->m_log_valid && log_ready) log_entries.push_back(dut_->m_log_data);
    if (dut_->log_drop_pulse) ++log_drops;
    const bool write_taken = write_valid && dut_->cfg_wr_ready;
    if (run_reset) {
      if (scrub_valid && dut_->s_scrub_ready) {
        scrub_taken.push_back({ticks_, scrub_addr, 0, 0});
        scrub_valid = false;
      }
      if (dut_->scrub_rsp_valid)
        scrub_responses.push_back({ticks_, 0, dut_->scrub_rsp_corrected, dut_->scrub_rsp_uncorrectable});
      else if (dut_->scrub_rsp_corrected || dut_->scrub_rsp_uncorrectable)
        FAIL_CHECK("scrub flag without a response at tick " << ticks_);
      fn_corrected += dut_->fn_corrected;
      fn_uncorrectable += dut_->fn_uncorrectable;
      for (int bank = 0; bank < 2; ++bank)
        if ((dut_->param_ue >> bank) & 1) ++param_ue_pulses[bank];
    }

    // ---- Model of this tick ----
    arrivals_[ticks_ % kArrivals] = {run_reset && in.valid && dut_->init_done, in.slot};
    if (run_reset && in.valid) {
      const bool run = dut_->init_done;
      for (int lane = 0; lane < kLanes; ++lane) {
        const bool forced = force_restart ? force_restart(lane, in.slot) : false;
        if (in.trigger[lane]) ++triggers_sent[lane];
        if (on_sample && run)
          on_sample(lane, in.slot, model_.count(lane, in.slot), in.value[lane], in.trigger[lane],
                    in.tag);
        model_.sample(lane, run, in.slot, in.value[lane], in.trigger[lane], in.tag,
                      table_ue[lane], forced, want[lane]);
      }
    }
    if (write_taken) {
      model_.write(writes_.front().bank, writes_.front().address, writes_.front().data);
      if (on_write_taken) on_write_taken(writes_.front());
      writes_.pop_front();
    }

    dut_->clk = 1;
    dut_->eval();
    ++ticks_;
  }

  // Idle ticks with valid zero samples in the given bank, so captures can close.
  void idle(int ticks, int bank, int& slot) {
    for (int index = 0; index < ticks; ++index) {
      TickInput in;
      in.slot = slot;
      in.tag = (uint64_t(bank) << 33) | (ticks_ & 0xffffffffu);
      step(in);
      slot = (slot + 1) & 3;
    }
  }

  // Compare the result lists of every lane, all of them or a prefix.
  void compare(const std::string& what) {
    for (int lane = 0; lane < kLanes; ++lane) {
      CHECK_EQ(got[lane].size(), want[lane].size());
      const size_t count = std::min(got[lane].size(), want[lane].size());
      for (size_t index = 0; index < count; ++index) {
        if (!(got[lane][index] == want[lane][index])) {
          FAIL_CHECK(what << ": lane " << lane << " result " << index << " got "
                          << describe(got[lane][index]) << " want " << describe(want[lane][index]));
          break;
        }
      }
    }
  }

  static std::string describe(const Result& result) {
    std::ostringstream out;
    out << "{slot " << result.slot << " tag 0x" << std::hex << result.tag << std::dec << " h "
        << result.height << (result.pileup ? " pileup" : "") << (result.settle ? " settle" : "")
        << "}";
    return out.str();
  }

  void clear_results() {
    for (int lane = 0; lane < kLanes; ++lane) {
      got[lane].clear();
      want[lane].clear();
    }
  }

  std::mt19937_64& rng() { return rng_; }

  // The sample that arrived in `tick`, which must be one of the last kArrivals ticks
  struct Arrival {
    bool run = false;
    int slot = 0;
  };
  static constexpr uint64_t kArrivals = 32;
  Arrival arrival(uint64_t tick) const { return arrivals_[tick % kArrivals]; }

 private:
  Arrival arrivals_[kArrivals];
  std::shared_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbrn_shaper> dut_;
  Model model_;
  std::deque<CfgWrite> writes_;
  std::mt19937_64 rng_{brn::seed()};
  uint64_t ticks_ = 0;
};

// ---- Stream of samples over the four lanes -------------------------------------------

// Drives the slot sequence of a frame counter and the sources of all sixteen channels.
class Stream {
 public:
  explicit Stream(Bench& bench) : bench_(bench) {}

  ChannelSource source[kLanes][kChannels];
  int bank = 0;
  int slot = 0;
  double frame_jump_rate = 0.0;
  double gap_rate = 0.0;

  // Samples given to a channel so far, the index of its next sample.
  int64_t index(int lane, int channel) const { return source[lane][channel].index; }

  void tick() {
    auto& rng = bench_.rng();
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    TickInput in;
    in.valid = !(gap_rate > 0.0 && unit(rng) < gap_rate);
    if (frame_jump_rate > 0.0 && unit(rng) < frame_jump_rate) slot = 0;
    in.slot = slot;
    in.tag = (uint64_t(bank & 1) << 33) | (uint64_t(parity_ & 1) << 32) |
             (bench_.ticks() & 0xffffffffu);
    if (in.valid) {
      for (int lane = 0; lane < kLanes; ++lane) {
        ChannelSource& src = source[lane][slot];
        const double ideal = src.ideal(src.index);
        const double noise = src.noise > 0.0 ? std::normal_distribution<double>(0.0, src.noise)(rng) : 0.0;
        in.value[lane] = quantize(ideal + noise);
        in.trigger[lane] = src.triggers.count(src.index) != 0;
        ++src.index;
      }
    }
    bench_.step(in);
    slot = (slot + 1) & 3;
  }

  void run(int ticks) {
    for (int count = 0; count < ticks; ++count) tick();
  }

  void toggle_parity() { parity_ ^= 1; }

 private:
  Bench& bench_;
  int parity_ = 0;
};

// Gain and shift that map a flat top of amplitude A to a height of about scale * A.
inline void norm_for(int k, int64_t pz, double scale, int64_t& gain, int& shift) {
  const double flat = double(k) * double(pz + 256);
  for (shift = 0; shift < 63; ++shift) {
    const double g = scale * std::ldexp(1.0, shift) / flat;
    if (g >= 32768.0) break;
  }
  gain = std::min<int64_t>(65535, int64_t(std::llround(scale * std::ldexp(1.0, shift) / flat)));
}

// M = 256 / (exp(1/tau) - 1), the PZ value that cancels a decay of tau samples
inline int64_t pz_for_tau(double tau) { return std::llround(256.0 / (std::exp(1.0 / tau) - 1.0)); }

}  // namespace shaper

#endif  // BRN_SHAPER_BENCH_H
