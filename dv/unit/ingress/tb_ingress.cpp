// ============================================================================
// tb_ingress.cpp : ingress unit tests against the specification model
// ============================================================================

#include <algorithm>
#include <cerrno>
#include <cmath>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <type_traits>
#include <vector>

#include "Vbrn_ingress.h"
#include "Vbrn_ingress___024root.h"
#include "ingress_model.h"
#include "test_runner.h"
#include "verilated.h"

using namespace ingress;

namespace {

constexpr uint32_t kTableUeEntry = 0x41000000u;
constexpr uint64_t kInitBudget = 520;

struct CfgWrite {
  int bank = 0;
  int table = 0;
  int address = 0;
  uint32_t data = 0;
};

inline uint32_t limit_word(int thresh, int rearm) { return uint32_t(thresh & 0x3fff) | (uint32_t(rearm & 0x3fff) << 16); }
inline uint32_t timing_word(int shift, int gap, int hold) {
  return uint32_t(shift & 0xf) | (uint32_t(gap & 0xf) << 4) | (uint32_t(hold & 0xffff) << 8);
}

// ---- ADC channel sources ---------------------------------------------------------

// Baseline with drift and noise, plus preamplifier pulses.
struct Source {
  double level = 2000.0;
  double drift = 0.0;
  double noise = 2.0;
  double tau = 30.0;
  std::vector<std::pair<double, double>> pulses;
  int64_t index = 0;

  int next(std::mt19937_64& rng) {
    double value = level + drift * double(index);
    for (auto it = pulses.rbegin(); it != pulses.rend(); ++it) {
      const double t = double(index) - it->first;
      if (t > 20.0 * tau) break;
      if (t > 0.0) value += it->second * std::exp(-t / tau) * (1.0 - std::exp(-t / 0.7));
    }
    if (noise > 0.0) value += std::normal_distribution<double>(0.0, noise)(rng);
    ++index;
    return int(std::clamp(std::floor(value + 0.5), 0.0, 16383.0));
  }
};

// ---- Harness -------------------------------------------------------------------------

class Bench {
 public:
  Bench() : context_(fresh_context()), dut_(std::make_unique<Vbrn_ingress>(context_.get())) {
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->eval();
  }
  ~Bench() {
    dut_->final();
    brn::write_coverage(*context_);
  }

  static std::shared_ptr<VerilatedContext> fresh_context() {
    errno = 0;  // the plusarg parser reads errno without clearing it
    return brn::make_context();
  }

  Vbrn_ingress& dut() { return *dut_; }
  Vbrn_ingress___024root& root() { return *dut_->rootp; }
  VerilatedContext& context() { return *context_; }
  Model& model() { return model_; }
  std::mt19937_64& rng() { return rng_; }
  uint64_t ticks() const { return ticks_; }

  // Port values, changed by the tests between ticks
  PortTick port;
  Source source[kChannels];
  bool drive_sources = true;
  double log_ready_rate = 1.0;

  // Observations
  std::vector<uint32_t> log_entries;
  int log_drops = 0;
  uint64_t compared = 0;
  uint64_t triggers = 0;
  uint64_t mismatches = 0;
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
  std::function<void(const CfgWrite&)> on_write_taken;
  std::function<void(const Output& got)> on_output;
  std::function<void(const PortTick& in, int slot)> on_port;

  void queue_write(const CfgWrite& write) { writes_.push_back(write); }
  bool writes_pending() const { return !writes_.empty(); }

  void reset(int ticks = 3) {
    for (int index = 0; index < ticks; ++index) step(false);
    model_.reset();
    expected_.clear();
    since_reset_ = 0;
    log_entries.clear();
    log_drops = 0;
  }

  void wait_init() {
    while (!dut_->init_done) {
      step();
      if (since_reset_ > kInitBudget) {
        FAIL_CHECK("init_done not set " << kInitBudget << " ticks after reset");
        throw brn::TestAbort();
      }
    }
  }

  void run(int ticks) {
    for (int index = 0; index < ticks; ++index) step();
  }

  // One tick. The model sees what the ports carry; the outputs of this tick are
  // compared with the model's output of the tick four ticks earlier.
  void step(bool run_reset = true) {
    dut_->rst_n = run_reset ? 1 : 0;
    port.local_tick = uint32_t(since_reset_);
    if (drive_sources) {
      const int slot = port.frame ? 0 : (model_.slot() + 1) & 3;
      for (int lane = 0; lane < kLanes; ++lane) port.sample[lane] = source[4 * lane + slot].next(rng_);
    }
    uint64_t adc = 0;
    for (int lane = 0; lane < kLanes; ++lane) adc |= uint64_t(port.sample[lane] & 0x3fff) << (14 * lane);
    dut_->adc_data = adc;
    dut_->adc_frame = port.frame;
    dut_->local_tick = port.local_tick;
    dut_->cur_parity = port.parity;
    dut_->cur_bank = port.bank;
    dut_->processing_en = port.processing;
    dut_->chan_active = port.active;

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
    if (run_reset) {
      if (dut_->m_log_valid && log_ready) log_entries.push_back(dut_->m_log_data);
      if (dut_->log_drop_pulse) ++log_drops;
      check_outputs();
      observe_scrub();
    } else {
      CHECK(!dut_->s_scrub_ready);
    }
    const bool write_taken = write_valid && dut_->cfg_wr_ready;
    // A write for another table is not taken here; the unit that owns it takes it
    const bool foreign = write_valid && writes_.front().table != 0;
    if (foreign) CHECK(!dut_->cfg_wr_ready);

    // ---- Model of this tick ----
    if (run_reset) {
      const Output out = model_.step(port, dut_->init_done);
      expected_.push_back(out);
      if (on_port) on_port(port, out.slot);
    }
    if (write_taken) {
      model_.write(writes_.front().bank, writes_.front().address, writes_.front().data);
      if (on_write_taken) on_write_taken(writes_.front());
      writes_.pop_front();
    } else if (foreign && run_reset) {
      writes_.pop_front();
    }

    dut_->clk = 1;
    dut_->eval();
    ++ticks_;
    if (run_reset) ++since_reset_;
    port.frame = false;
  }

  // Frame marker on the next tick
  void frame() { port.frame = true; }

  void program_channel(int bank, int channel, uint32_t limits, uint32_t timing) {
    queue_write({bank, 0, 2 * channel, limits});
    queue_write({bank, 0, 2 * channel + 1, timing});
  }

  void finish_writes() {
    while (writes_pending()) step();
  }

 private:
  void observe_scrub() {
    if (scrub_valid && dut_->s_scrub_ready) {
      scrub_taken.push_back({ticks_, scrub_addr, 0, 0});
      scrub_valid = false;
    }
    if (dut_->scrub_rsp_valid) {
      scrub_responses.push_back({ticks_, 0, dut_->scrub_rsp_corrected, dut_->scrub_rsp_uncorrectable});
    } else if (dut_->scrub_rsp_corrected || dut_->scrub_rsp_uncorrectable) {
      FAIL_CHECK("scrub flag without a response at tick " << ticks_);
    }
    fn_corrected += dut_->fn_corrected;
    fn_uncorrectable += dut_->fn_uncorrectable;
    for (int bank = 0; bank < 2; ++bank)
      if ((dut_->param_ue >> bank) & 1) ++param_ue_pulses[bank];
  }

  void check_outputs() {
    const bool valid = dut_->smp_valid;
    if (since_reset_ < uint64_t(kLatency)) {
      CHECK(!valid);
      return;
    }
    REQUIRE(valid);
    const Output want = expected_.front();
    expected_.pop_front();
    Output got;
    got.slot = dut_->smp_slot;
    got.tag = dut_->smp_tag;
    for (int lane = 0; lane < kLanes; ++lane) {
      int value = int((dut_->smp_value >> (15 * lane)) & 0x7fff);
      if (value & 0x4000) value -= 0x8000;
      got.value[lane] = value;
      got.trigger[lane] = (dut_->smp_trigger >> lane) & 1;
      if (got.trigger[lane]) ++triggers;
    }
    ++compared;
    bool same = got.slot == want.slot && got.tag == want.tag;
    for (int lane = 0; lane < kLanes; ++lane)
      same = same && got.value[lane] == want.value[lane] && got.trigger[lane] == want.trigger[lane];
    same = same && dut_->trig_valid == dut_->smp_trigger;
    if (dut_->trig_valid) same = same && dut_->trig_slot == dut_->smp_slot && dut_->trig_tag == dut_->smp_tag;
    if (!same) {
      ++mismatches;
      if (mismatches <= 3) {
        std::ostringstream text;
        text << "tick " << ticks_ << " slot " << got.slot << "/" << want.slot << " tag 0x" << std::hex
             << got.tag << "/0x" << want.tag << std::dec;
        for (int lane = 0; lane < kLanes; ++lane)
          text << " lane" << lane << " v " << got.value[lane] << "/" << want.value[lane] << " t "
               << got.trigger[lane] << "/" << want.trigger[lane];
        FAIL_CHECK(text.str());
      }
    }
    if (on_output) on_output(got);
  }

  std::shared_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbrn_ingress> dut_;
  Model model_;
  std::deque<Output> expected_;
  std::deque<CfgWrite> writes_;
  std::mt19937_64 rng_{brn::seed()};
  uint64_t ticks_ = 0;
  uint64_t since_reset_ = 0;
};

void start(Bench& bench) {
  bench.reset();
  bench.wait_init();
}

void finish(Bench& bench) {
  CHECK_EQ(bench.mismatches, uint64_t(0));
  CHECK_GT(bench.compared, uint64_t(100));
}

// Random parameters over the legal range, sometimes outside it (clamped by the design).
void random_table(Bench& bench, int bank) {
  auto& rng = bench.rng();
  for (int channel = 0; channel < kChannels; ++channel) {
    const int thresh = 40 + int(rng() % 400);
    const int rearm = int(rng() % (thresh + 20));
    const int shift = rng() % 5 == 0 ? int(rng() % 16) : 4 + int(rng() % 9);
    const int gap = rng() % 5 == 0 ? int(rng() % 16) : 1 + int(rng() % 8);
    const int hold = rng() % 3 == 0 ? 0 : int(rng() % 200);
    bench.program_channel(bank, channel, limit_word(thresh, rearm), timing_word(shift, gap, hold));
  }
}

void random_sources(Bench& bench, int64_t samples, double rate) {
  auto& rng = bench.rng();
  for (int channel = 0; channel < kChannels; ++channel) {
    Source& src = bench.source[channel];
    src.level = std::uniform_real_distribution<double>(200.0, 6000.0)(rng);
    src.drift = std::uniform_real_distribution<double>(-0.02, 0.02)(rng);
    src.noise = std::uniform_real_distribution<double>(0.0, 6.0)(rng);
    src.tau = std::uniform_real_distribution<double>(10.0, 80.0)(rng);
    std::exponential_distribution<double> gap(rate);
    for (double t = double(src.index) + gap(rng); t < double(src.index + samples); t += gap(rng))
      src.pulses.push_back({t, std::uniform_real_distribution<double>(20.0, 5000.0)(rng)});
  }
}

}  // namespace

// ---- Deinterleave and frame markers -------------------------------------------------------

TEST_CASE(deinterleave_frames) {
  Bench bench;
  start(bench);
  auto& rng = bench.rng();
  random_sources(bench, 20000, 0.01);
  bench.port.processing = true;
  bench.port.active = 0xffff;
  random_table(bench, 0);
  bench.finish_writes();

  // Regular frames, then markers at every slot and on consecutive ticks
  std::vector<int> slots_after_marker;
  bench.on_output = [&](const Output& got) { slots_after_marker.push_back(got.slot); };
  for (int tick = 0; tick < 4000; ++tick) {
    if (tick < 1000) {
      if (bench.model().slot() == 3) bench.frame();
    } else if (rng() % 7 == 0) {
      bench.frame();
    }
    if (tick >= 2000 && tick < 2010) bench.frame();
    bench.step();
  }
  finish(bench);
  int zeros = 0;
  for (int slot : slots_after_marker) zeros += slot == 0;
  CHECK_GT(zeros, 1000);
}

// ---- Baseline seed and hold ------------------------------------------------------------------

TEST_CASE(baseline_seed_hold) {
  Bench bench;
  // Channel 5 is lane 1 slot 1; its port samples and link values line up one to one
  const int channel = 5;
  std::vector<int> samples;
  std::vector<int> values;
  std::vector<bool> fired;
  bench.on_port = [&](const PortTick& in, int slot) {
    if (slot == 1) samples.push_back(in.sample[1]);
  };
  bench.on_output = [&](const Output& got) {
    if (got.slot == 1) {
      values.push_back(got.value[1]);
      fired.push_back(got.trigger[1]);
    }
  };
  start(bench);
  bench.port.processing = true;
  for (int index = 0; index < kChannels; ++index) {
    bench.source[index].level = 1000.0 + 100.0 * index;
    bench.source[index].noise = 0.0;
  }
  for (int index = 0; index < kChannels; ++index)
    bench.program_channel(0, index, limit_word(200, 50), timing_word(6, 2, 40));
  bench.finish_writes();
  bench.run(200);

  // The level moves while the channel is disabled; the enable seeds B with the sample
  bench.source[channel].level = 3000.0;
  bench.run(40);
  bench.port.active = uint16_t(1u << channel);
  bench.run(4 * 20);
  const size_t pulse_at = samples.size();
  Source& src = bench.source[channel];
  src.pulses.push_back({double(src.index) + 3.3, 2500.0});
  bench.run(4 * 3000);
  finish(bench);

  // Flat input after the seed gives v = 0. The trigger sample still updates B (it was
  // armed with h = 0), then B is held to the end of HOLD; much later v = 0 again.
  REQUIRE(values.size() + 2 >= samples.size());
  REQUIRE(samples.size() > pulse_at + 400);
  int trigger_index = -1;
  for (size_t index = 0; index < fired.size(); ++index)
    if (fired[index]) {
      CHECK_EQ(trigger_index, -1);
      trigger_index = int(index);
    }
  REQUIRE(trigger_index > int(pulse_at));
  for (size_t index = pulse_at - 10; index < pulse_at; ++index) CHECK_EQ(values[index], 0);
  CHECK_EQ(values[trigger_index], samples[trigger_index] - 3000);
  const int64_t seed = int64_t(3000) << 8;
  const int64_t updated = seed + (((int64_t(samples[trigger_index]) << 8) - seed) >> 6);
  int held = 0;
  for (int index = trigger_index + 1; index < trigger_index + 40; ++index) {
    CHECK_EQ(values[index], samples[index] - int(updated >> 8));
    held += values[index] > 100;
  }
  CHECK_GT(held, 20);
  for (size_t index = values.size() - 10; index < values.size(); ++index) CHECK_EQ(values[index], 0);
}

// ---- Trigger, re-arm and hold against the model ----------------------------------------------

TEST_CASE(trigger_rearm_hold_random) {
  Bench bench;
  start(bench);
  auto& rng = bench.rng();
  random_sources(bench, 40000, 0.02);
  random_table(bench, 0);
  random_table(bench, 1);
  bench.finish_writes();
  bench.port.processing = true;
  bench.port.active = 0xffff;
  bench.log_ready_rate = 0.5;
  for (int tick = 0; tick < 60000; ++tick) {
    if (bench.model().slot() == 3) bench.frame();
    if (rng() % 5000 == 0) bench.port.bank ^= 1;
    if (rng() % 3000 == 0) bench.port.active ^= uint16_t(1u << (rng() % 16));
    bench.step();
  }
  finish(bench);
  CHECK_GT(bench.triggers, uint64_t(500));
  CHECK(bench.log_entries.empty());
}

// ---- Enables and processing from the right tick -------------------------------------------------

TEST_CASE(enable_from_next_tick) {
  Bench bench;
  start(bench);
  for (int channel = 0; channel < kChannels; ++channel) {
    bench.source[channel].noise = 0.0;
    bench.program_channel(0, channel, limit_word(100, 20), timing_word(4, 1, 0));
  }
  bench.finish_writes();
  bench.port.processing = true;
  while (bench.model().slot() != 3) bench.step();
  bench.run(4 * 30);

  // A step on channel 2 in the tick its enable rises: no trigger. A step on
  // channel 3 one tick after its enable rose: trigger.
  std::vector<Output> outputs;
  bench.on_output = [&](const Output& got) { outputs.push_back(got); };
  bench.run(2);                      // slots 0 and 1 done, next is slot 2
  bench.source[2].level += 500.0;    // lane 0 slot 2
  bench.source[3].level += 500.0;    // lane 0 slot 3
  bench.port.active = 0x000c;        // both enables rise with the slot 2 sample
  bench.step();
  bench.step();
  bench.run(40);

  // Processing off: nothing triggers, channels keep armed
  bench.port.processing = false;
  bench.source[1].level += 800.0;
  bench.port.active = 0xffff;
  bench.run(40);
  bench.port.processing = true;
  bench.run(40);
  finish(bench);

  int triggers2 = 0;
  int triggers3 = 0;
  int triggers1 = 0;
  for (const Output& got : outputs) {
    if (got.slot == 2) triggers2 += got.trigger[0];
    if (got.slot == 3) triggers3 += got.trigger[0];
    if (got.slot == 1) triggers1 += got.trigger[0];
  }
  CHECK_EQ(triggers2, 0);
  CHECK_EQ(triggers3, 1);
  CHECK_EQ(triggers1, 0);
}

// ---- Tags ------------------------------------------------------------------------------------------

TEST_CASE(tags_of_port_tick) {
  Bench bench;
  start(bench);
  auto& rng = bench.rng();
  random_sources(bench, 20000, 0.05);
  for (int channel = 0; channel < kChannels; ++channel)
    bench.program_channel(channel & 1, channel, limit_word(60, 10), timing_word(5, 2, 3));
  for (int channel = 0; channel < kChannels; ++channel)
    bench.program_channel(1 - (channel & 1), channel, limit_word(80, 20), timing_word(7, 3, 10));
  bench.finish_writes();
  bench.port.processing = true;
  bench.port.active = 0xffff;
  uint64_t tag_changes = 0;
  for (int tick = 0; tick < 20000; ++tick) {
    if (bench.model().slot() == 3) bench.frame();
    if (rng() % 97 == 0) {
      bench.port.parity ^= 1;
      ++tag_changes;
    }
    if (rng() % 131 == 0) bench.port.bank ^= 1;
    bench.step();
  }
  finish(bench);
  CHECK_GT(tag_changes, uint64_t(100));
  CHECK_GT(bench.triggers, uint64_t(200));
}

// ---- Writes into the bank not in force ----------------------------------------------------------------

TEST_CASE(cfg_write_shadow_bank) {
  Bench bench;
  start(bench);
  auto& rng = bench.rng();
  random_sources(bench, 30000, 0.03);
  random_table(bench, 0);
  bench.finish_writes();
  bench.port.processing = true;
  bench.port.active = 0xffff;

  // Bank 1 is rewritten word by word while bank 0 is read every tick; writes for
  // other tables are refused (checked in the harness)
  for (int round = 0; round < 4; ++round) {
    for (int channel = 0; channel < kChannels; ++channel) {
      bench.queue_write({1, 0, 2 * channel, limit_word(50 + int(rng() % 300), int(rng() % 40))});
      bench.queue_write({1, 3, 2 * channel, uint32_t(rng())});
      bench.queue_write({1, 0, 2 * channel + 1, timing_word(4 + int(rng() % 9), 1 + int(rng() % 8), int(rng() % 100))});
    }
    bench.queue_write({1, 0, 40 + round, 0xffffffffu});
    for (int tick = 0; tick < 3000; ++tick) {
      if (bench.model().slot() == 3) bench.frame();
      if (bench.writes_pending() && rng() % 3 == 0) bench.step();
      bench.step();
    }
    bench.port.bank ^= 1;
  }
  finish(bench);
  CHECK_GT(bench.triggers, uint64_t(200));
}

// ---- Uncorrectable table word ---------------------------------------------------------------------------

TEST_CASE(table_word_uncorrectable) {
  Bench bench;
  start(bench);
  random_sources(bench, 30000, 0.03);
  for (int channel = 0; channel < kChannels; ++channel)
    bench.program_channel(0, channel, limit_word(80, 20), timing_word(5, 2, 5));
  bench.finish_writes();
  bench.port.processing = true;
  bench.port.active = 0xffff;
  bench.run(3000);
  const uint64_t before = bench.triggers;

  // Channel 6 is lane 1 slot 2; its THRESH word lives at {bank 0, slot 2}
  bench.log_ready_rate = 0.0;
  bench.root().brn_ingress__DOT__u_table__DOT__u_limits__DOT__g_mem__BRA__1__KET____DOT__u_ram__DOT__u_ram__DOT__mem[2] ^= 0x11u;
  bench.model().mark_ue(0, 12);
  int lane1_slot2 = 0;
  bench.on_output = [&](const Output& got) {
    if (got.slot == 2 && got.trigger[1]) ++lane1_slot2;
  };
  bench.run(400);
  CHECK(bench.dut().m_log_valid);
  CHECK_EQ(bench.dut().m_log_data, kTableUeEntry);

  // A second bad word while the first entry waits is dropped and counted
  bench.root().brn_ingress__DOT__u_table__DOT__u_timing__DOT__g_mem__BRA__3__KET____DOT__u_ram__DOT__u_ram__DOT__mem[1] ^= 0x6u;
  bench.model().mark_ue(0, 27);
  bench.run(400);
  CHECK_EQ(bench.log_drops, 1);
  bench.log_ready_rate = 0.5;
  bench.run(2000);
  CHECK_EQ(lane1_slot2, 0);
  CHECK_GT(bench.triggers, before);

  // Rewriting the words repairs them and clears the reports
  bench.program_channel(0, 6, limit_word(80, 20), timing_word(5, 2, 5));
  bench.program_channel(0, 13, limit_word(80, 20), timing_word(5, 2, 5));
  bench.run(3000);
  finish(bench);
  CHECK_EQ(bench.log_entries.size(), size_t(1));
  if (!bench.log_entries.empty()) CHECK_EQ(bench.log_entries[0], kTableUeEntry);
  CHECK_GT(lane1_slot2, 0);

  // Each bad word asked once for a reload of bank 0 and counted once
  CHECK_EQ(bench.param_ue_pulses[0], 2);
  CHECK_EQ(bench.param_ue_pulses[1], 0);
  CHECK_EQ(bench.fn_uncorrectable, uint64_t(2));
  CHECK_EQ(bench.fn_corrected, uint64_t(0));
}

// ---- Reset in mid-traffic -----------------------------------------------------------------------------------

TEST_CASE(reset_mid_traffic) {
  Bench bench;
  start(bench);
  random_sources(bench, 30000, 0.03);
  random_table(bench, 0);
  bench.finish_writes();
  bench.port.processing = true;
  bench.port.active = 0xffff;
  bench.run(3001);
  const uint64_t triggers_before = bench.triggers;
  CHECK_GT(triggers_before, uint64_t(20));

  // During reset the sample link is idle and no write is taken
  for (int tick = 0; tick < 4; ++tick) {
    bench.step(false);
    if (tick > 0) {
      CHECK(!bench.dut().smp_valid);
      CHECK(!bench.dut().trig_valid);
      CHECK(!bench.dut().m_log_valid);
      CHECK(!bench.dut().cfg_wr_ready);
    }
  }
  bench.model().reset();
  bench.reset(0);

  // A write in the first tick after reset is taken once the table is initialized
  uint64_t taken_at = 0;
  bench.on_write_taken = [&](const CfgWrite&) {
    if (taken_at == 0) taken_at = bench.ticks();
  };
  const uint64_t released = bench.ticks();
  random_table(bench, 0);
  uint64_t ready_at = 0;
  while (bench.writes_pending()) {
    bench.step();
    if (ready_at == 0 && bench.dut().init_done) ready_at = bench.ticks();
  }
  CHECK_EQ(taken_at, ready_at);
  CHECK_LE(ready_at - released, kInitBudget);
  bench.run(4000);
  finish(bench);
  CHECK_GT(bench.triggers, triggers_before);
}

// ---- Scrub client -----------------------------------------------------------------------------------------

namespace {

// Memory word behind flat scrub address a: limits of lane a/8 below 32, timing words above
template <typename Visit>
void visit_word(Bench& bench, int addr, Visit visit) {
  auto& root = bench.root();
  const int word = addr & 7;
  switch (addr >> 3) {
    case 0: visit(root.brn_ingress__DOT__u_table__DOT__u_limits__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[word]); break;
    case 1: visit(root.brn_ingress__DOT__u_table__DOT__u_limits__DOT__g_mem__BRA__1__KET____DOT__u_ram__DOT__u_ram__DOT__mem[word]); break;
    case 2: visit(root.brn_ingress__DOT__u_table__DOT__u_limits__DOT__g_mem__BRA__2__KET____DOT__u_ram__DOT__u_ram__DOT__mem[word]); break;
    case 3: visit(root.brn_ingress__DOT__u_table__DOT__u_limits__DOT__g_mem__BRA__3__KET____DOT__u_ram__DOT__u_ram__DOT__mem[word]); break;
    case 4: visit(root.brn_ingress__DOT__u_table__DOT__u_timing__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[word]); break;
    case 5: visit(root.brn_ingress__DOT__u_table__DOT__u_timing__DOT__g_mem__BRA__1__KET____DOT__u_ram__DOT__u_ram__DOT__mem[word]); break;
    case 6: visit(root.brn_ingress__DOT__u_table__DOT__u_timing__DOT__g_mem__BRA__2__KET____DOT__u_ram__DOT__u_ram__DOT__mem[word]); break;
    default: visit(root.brn_ingress__DOT__u_table__DOT__u_timing__DOT__g_mem__BRA__3__KET____DOT__u_ram__DOT__u_ram__DOT__mem[word]); break;
  }
}

uint64_t word_value(Bench& bench, int addr) {
  uint64_t value = 0;
  visit_word(bench, addr, [&](auto& word) { value = word; });
  return value;
}

void flip_bits(Bench& bench, int addr, uint64_t mask) {
  visit_word(bench, addr, [&](auto& word) { word ^= static_cast<std::remove_reference_t<decltype(word)>>(mask); });
}

// Flat address of a channel word: limits (word 0) or timing (word 1) of {bank, slot}
int flat_address(int bank, int channel, int word) { return 32 * word + 8 * (channel / 4) + 4 * bank + channel % 4; }

void scrub_one(Bench& bench, uint32_t addr) {
  bench.scrub_valid = true;
  bench.scrub_addr = addr;
  int waited = 0;
  while (bench.scrub_valid) {
    bench.step();
    REQUIRE(++waited < 100);
  }
}

}  // namespace

// Every address read by the scrub during traffic, with single and double errors, the
// write-back, and a configuration write between the scrub read and its write-back.
TEST_CASE(scrub_client) {
  Bench bench;
  start(bench);
  random_sources(bench, 60000, 0.03);
  random_table(bench, 0);
  random_table(bench, 1);
  bench.finish_writes();
  bench.port.processing = true;
  bench.port.active = 0xffff;
  bench.run(2000);

  // Bank 0 is in force. A single error in a word read by traffic, one in bank 1, and a
  // double error in bank 1, which only the scrub reads.
  const int read_single = flat_address(0, 1, 1);
  const int idle_single = flat_address(1, 10, 0);
  const int idle_double = flat_address(1, 15, 1);
  const uint64_t clean_read = word_value(bench, read_single);
  const uint64_t clean_idle = word_value(bench, idle_single);
  flip_bits(bench, read_single, uint64_t(1) << 9);
  flip_bits(bench, idle_single, uint64_t(1) << 30);
  flip_bits(bench, idle_double, 0x81);
  bench.model().mark_ue(1, 2 * 15 + 1);
  bench.run(50);
  CHECK_EQ(bench.fn_corrected, uint64_t(1));
  // The read that counted the word in force also wrote it back
  CHECK_EQ(word_value(bench, read_single), clean_read);

  std::vector<uint32_t> addresses;
  for (uint32_t addr = 0; addr < 64; ++addr) addresses.push_back(addr);
  addresses.push_back(64);
  addresses.push_back(100);
  addresses.push_back(4095);
  auto& rng = bench.rng();
  for (uint32_t addr : addresses) {
    // Writes to the other tables and to bank 1 words that hold no planted error
    if (rng() % 3 == 0) bench.queue_write({1, 0, 2 * int(rng() % 8), limit_word(60, 10)});
    if (rng() % 4 == 0) bench.queue_write({0, 5, int(rng() % 64), uint32_t(rng())});
    scrub_one(bench, addr);
    bench.run(int(rng() % 4));
  }
  bench.finish_writes();
  bench.run(10);

  REQUIRE(bench.scrub_taken.size() == addresses.size());
  REQUIRE(bench.scrub_responses.size() == addresses.size());
  for (size_t index = 0; index < addresses.size(); ++index) {
    const auto& taken = bench.scrub_taken[index];
    const auto& response = bench.scrub_responses[index];
    const int addr = int(addresses[index]);
    CHECK_EQ(response.tick, taken.tick + 2);
    CHECK_EQ(response.corrected, int(addr == idle_single));
    CHECK_EQ(response.uncorrectable, int(addr == idle_double));
  }
  CHECK_EQ(word_value(bench, read_single), clean_read);
  CHECK_EQ(word_value(bench, idle_single), clean_idle);
  CHECK_EQ(bench.fn_corrected, uint64_t(1));
  CHECK_EQ(bench.fn_uncorrectable, uint64_t(0));
  CHECK_EQ(bench.param_ue_pulses[0], 0);
  CHECK_EQ(bench.param_ue_pulses[1], 1);

  // A configuration write in the tick after the scrub read wins over the write-back
  const int target = flat_address(1, 5, 0);
  bench.queue_write({1, 0, 2 * 5, limit_word(111, 22)});
  bench.finish_writes();
  bench.run(3);
  const uint64_t newer = word_value(bench, target);
  bench.queue_write({1, 0, 2 * 5, limit_word(333, 44)});
  bench.finish_writes();
  bench.run(3);
  flip_bits(bench, target, uint64_t(1) << 4);
  bench.scrub_valid = true;
  bench.scrub_addr = uint32_t(target);
  while (bench.scrub_valid) bench.step();
  bench.queue_write({1, 0, 2 * 5, limit_word(111, 22)});
  bench.step();
  CHECK(!bench.writes_pending());
  bench.run(6);
  CHECK(bench.scrub_responses.back().corrected == 1);
  CHECK_EQ(word_value(bench, target), newer);
  finish(bench);
}

// Configuration writes on every tick: a waiting scrub access gets the port within
// BRN_SCRUB_MAX_WAIT ticks, and the held write is taken afterwards.
TEST_CASE(scrub_starvation) {
  Bench bench;
  start(bench);
  random_sources(bench, 20000, 0.03);
  random_table(bench, 0);
  bench.finish_writes();
  bench.port.processing = true;
  bench.port.active = 0xffff;
  bench.run(500);

  // Every write goes to the memory of the scrubbed word
  for (int round = 0; round < 6; ++round) {
    const int channel = 4 * round % 16 + round / 4;
    const int addr = flat_address(1, channel, 0);
    for (int index = 0; index < 60; ++index)
      bench.queue_write({1, 0, 2 * (4 * (channel / 4) + index % 4), limit_word(50 + index, 5)});
    bench.step();
    bench.scrub_valid = true;
    bench.scrub_addr = uint32_t(addr);
    const uint64_t asked = bench.ticks();
    int waited = 0;
    while (bench.scrub_valid) {
      bench.step();
      REQUIRE(++waited < 40);
    }
    CHECK(bench.writes_pending());
    CHECK_LE(bench.scrub_taken.back().tick - asked, uint64_t(16));
    CHECK_GE(bench.scrub_taken.back().tick - asked, uint64_t(16));
    bench.finish_writes();
    bench.run(10);
  }
  CHECK_EQ(bench.scrub_responses.size(), size_t(6));
  finish(bench);
}

// ---- Several bad words in one read ----------------------------------------------------------------------

namespace {

// Double errors in both words of a channel, which are read in the same tick
void break_channel(Bench& bench, int bank, int channel) {
  flip_bits(bench, flat_address(bank, channel, 0), 0x11);
  flip_bits(bench, flat_address(bank, channel, 1), 0x6);
  bench.model().mark_ue(bank, 2 * channel);
  bench.model().mark_ue(bank, 2 * channel + 1);
}

}  // namespace

// Each bad word gives one entry or one drop pulse, with the log port free or taken
TEST_CASE(table_words_uncorrectable_same_read) {
  Bench bench;
  start(bench);
  random_sources(bench, 30000, 0.03);
  for (int channel = 0; channel < kChannels; ++channel)
    bench.program_channel(0, channel, limit_word(80, 20), timing_word(5, 2, 5));
  bench.finish_writes();
  bench.port.processing = true;
  bench.port.active = 0xffff;
  bench.run(2000);

  // Port free, one entry and one drop
  bench.log_ready_rate = 1.0;
  break_channel(bench, 0, 6);
  bench.run(400);
  CHECK_EQ(bench.fn_uncorrectable, uint64_t(2));
  CHECK_EQ(bench.log_entries.size(), size_t(1));
  CHECK_EQ(bench.log_drops, 1);

  // Port held by the entry of channel 13, so both words of channel 9 are dropped
  bench.log_ready_rate = 0.0;
  flip_bits(bench, flat_address(0, 13, 0), 0x11);
  bench.model().mark_ue(0, 26);
  bench.run(400);
  CHECK(bench.dut().m_log_valid);
  CHECK_EQ(bench.log_drops, 1);
  break_channel(bench, 0, 9);
  bench.run(400);
  CHECK_EQ(bench.fn_uncorrectable, uint64_t(5));
  CHECK_EQ(bench.log_drops, 3);
  bench.log_ready_rate = 1.0;
  bench.run(100);
  CHECK_EQ(bench.log_entries.size(), size_t(2));
  for (uint32_t entry : bench.log_entries) CHECK_EQ(entry, kTableUeEntry);
  CHECK_EQ(uint64_t(bench.log_entries.size()) + uint64_t(bench.log_drops), bench.fn_uncorrectable);

  // All eight words of slot 3 in one read. The error count saturates at 7 there, and the
  // log still gives one entry and seven drops.
  for (int lane = 0; lane < kLanes; ++lane) break_channel(bench, 0, 4 * lane + 3);
  bench.run(400);
  CHECK_EQ(bench.fn_uncorrectable, uint64_t(12));
  CHECK_EQ(bench.log_entries.size(), size_t(3));
  CHECK_EQ(bench.log_drops, 10);
  finish(bench);
}

// ---- Single upsets of the channel state -----------------------------------------------------

// Flattened names of lane L (a literal)
#define INGRESS_LANE(top, L, path) (top).brn_ingress__DOT__g_lane__BRA__##L##__KET____DOT__u_lane__DOT__##path

// The slot counter, hold counters, armed flags and baselines are flipped under random traffic,
// and the model's state is flipped the same way at the matching sample. The outputs must equal
// the model in every tick, so each upset acts only through the rules from the flipped state,
// and the frame marker that follows a slot upset sets the counter again.
TEST_CASE(state_upsets) {
  Bench bench;
  start(bench);
  auto& rng = bench.rng();
  random_sources(bench, 40000, 0.02);
  random_table(bench, 0);
  bench.finish_writes();
  bench.port.processing = true;
  bench.port.active = 0xffff;
  auto& top = bench.root();
  auto run = [&](int ticks) {
    for (int tick = 0; tick < ticks; ++tick) {
      if (bench.ticks() % 4 == 3) bench.frame();
      bench.step();
    }
  };
  // Run until the next port tick carries `slot`
  auto until_next = [&](int slot) {
    auto next = [&] { return bench.ticks() % 4 == 3 ? 0 : (bench.model().slot() + 1) & 3; };
    while (next() != slot) run(1);
  };
  run(400);

  int upsets = 0;
  for (int round = 0; round < 120; ++round) {
    run(60 + int(rng() % 120));
    const int slot = int(rng() % 4);
    switch (round % 4) {
      case 0: {
        // The bound checker asserts that the slot follows the frame marker, which this
        // upset breaks on purpose, so assertions are off until the flipped slots have left
        const int mask = 1 + int(rng() % 3);
        bench.context().assertOn(false);
        top.brn_ingress__DOT__slot_reg ^= uint8_t(mask);
        bench.model().flip_slot(mask);
        run(12);
        bench.context().assertOn(true);
        break;
      }
      case 1: {
        until_next(slot);
        const int mask = 1 << (rng() % 16);
        INGRESS_LANE(top, 1, hold_reg)[slot] ^= uint16_t(mask);
        bench.model().flip_hold(4 + slot, mask);
        break;
      }
      case 2: {
        until_next(slot);
        INGRESS_LANE(top, 3, armed_reg) ^= uint8_t(1u << slot);
        bench.model().flip_armed(12 + slot);
        break;
      }
      default: {
        until_next(slot);
        const int64_t mask = int64_t(1) << (8 + rng() % 12);
        bench.model().flip_baseline(8 + slot, mask);
        if (bench.ticks() % 4 == 3) bench.frame();
        bench.step();
        INGRESS_LANE(top, 2, baseline_reg)[slot] ^= uint32_t(mask);
        break;
      }
    }
    ++upsets;
  }
  run(400);
  finish(bench);
  CHECK_EQ(upsets, 120);
  CHECK_GT(bench.triggers, uint64_t(300));
}

int main(int argc, char** argv) { return brn::run(argc, argv); }
