// ============================================================================
// tb_feat.cpp : feature unit testbench against the specification formulas
// ============================================================================

#include <algorithm>
#include <bitset>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vbrn_feat.h"
#include "Vbrn_feat___024root.h"
#include "test_runner.h"
#include "verilated.h"

namespace {

// ---- Constants ----------------------------------------------------------------

constexpr int kTagW = 34;
constexpr int kActiveLsb = kTagW + 128 + 364;
constexpr int kLevels = 114;
constexpr int kTableGain = 4;
constexpr int kTableThermo = 5;
constexpr uint64_t kInitBudget = 520;
constexpr uint32_t kEnergyMax = (1u << 19) - 1;

// ---- Wide signal access ---------------------------------------------------------

template <std::size_t N>
void put_bits(VlWide<N>& signal, int lsb, uint64_t value, int width) {
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      signal[bit / 32] |= mask;
    } else {
      signal[bit / 32] &= ~mask;
    }
  }
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& signal, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    value |= static_cast<uint64_t>((signal[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

// ---- Reference model --------------------------------------------------------------

struct Tables {
  uint16_t gain[16] = {};
  int16_t offset[16] = {};
  uint16_t thermo[kLevels] = {};
};

struct Event {
  uint32_t time = 0;
  int bank = 0;
  int parity = 0;
  uint16_t hit = 0;
  int pattern = 0;
  uint16_t height[16] = {};
};

struct Record {
  std::bitset<128> features;
  uint32_t t0 = 0;
  uint16_t hit = 0;
  int pattern = 0;
  int log[6] = {};
  int table_ue = 0;
  uint64_t tag = 0;
};

// L(0) = 0, else 16 j + f + 1 with j the leading one and f the four bits below it
int log_code(uint32_t energy) {
  if (energy == 0) return 0;
  int lead = 31;
  while (!((energy >> lead) & 1)) --lead;
  int fraction;
  if (lead >= 4) {
    fraction = static_cast<int>((energy >> (lead - 4)) & 0xf);
  } else {
    fraction = static_cast<int>((energy << (4 - lead)) & 0xf);
  }
  return 16 * lead + fraction + 1;
}

Record model(const Event& ev, uint16_t active, const Tables& tables) {
  Record rec;
  const uint16_t hit = ev.hit & active;
  int64_t e[16] = {};
  for (int c = 0; c < 14; ++c) {
    if (!((hit >> c) & 1)) continue;
    const int64_t scaled = ((static_cast<int64_t>(ev.height[c]) * tables.gain[c]) >> 12) + tables.offset[c];
    e[c] = std::min<int64_t>(65535, std::max<int64_t>(0, scaled));
  }
  auto saturate = [](int64_t value) { return static_cast<uint32_t>(std::min<int64_t>(value, kEnergyMax)); };
  int64_t energy[6];
  energy[0] = saturate(e[0] + e[1] + e[2] + e[3] + e[4] + e[5]);
  energy[1] = saturate(e[6] + e[7] + e[8] + e[9] + e[10] + e[11]);
  energy[2] = saturate(e[12]);
  energy[3] = saturate(e[13]);
  energy[4] = saturate(energy[0] + energy[1]);
  energy[5] = saturate(energy[4] + energy[2] + energy[3]);
  for (int j = 0; j < 6; ++j) rec.log[j] = log_code(static_cast<uint32_t>(energy[j]));
  for (int j = 0; j < 6; ++j)
    for (int i = 0; i < 19; ++i) rec.features[19 * j + i] = rec.log[j] >= tables.thermo[19 * j + i];
  for (int c = 0; c < 12; ++c) rec.features[114 + c] = (hit >> c) & 1;
  rec.features[126] = (hit >> 14) & 1;
  rec.features[127] = (hit >> 15) & 1;
  rec.t0 = ev.time;
  rec.hit = hit;
  rec.pattern = ev.pattern;
  rec.tag = ev.time | (static_cast<uint64_t>(ev.parity) << 32) | (static_cast<uint64_t>(ev.bank) << 33);
  return rec;
}

Tables random_tables(std::mt19937_64& rng) {
  Tables tables;
  std::uniform_int_distribution<int> pick(0, 9);
  for (int c = 0; c < 16; ++c) {
    switch (pick(rng)) {
      case 0: tables.gain[c] = 0xffff; break;
      case 1: tables.gain[c] = 0; break;
      case 2: tables.gain[c] = 4096; break;
      default: tables.gain[c] = static_cast<uint16_t>(std::uniform_int_distribution<int>(0, 0x3fff)(rng));
    }
    switch (pick(rng)) {
      case 0: tables.offset[c] = 32767; break;
      case 1: tables.offset[c] = -32768; break;
      default: tables.offset[c] = static_cast<int16_t>(std::uniform_int_distribution<int>(-3000, 3000)(rng));
    }
  }
  for (int k = 0; k < kLevels; ++k) {
    switch (pick(rng)) {
      case 0: tables.thermo[k] = 0; break;
      case 1: tables.thermo[k] = static_cast<uint16_t>(std::uniform_int_distribution<int>(305, 511)(rng)); break;
      default: tables.thermo[k] = static_cast<uint16_t>(std::uniform_int_distribution<int>(0, 304)(rng));
    }
  }
  return tables;
}

// ---- Bench ------------------------------------------------------------------------

class Bench {
 public:
  Bench() : context_(brn::make_context()), top_(new Vbrn_feat(context_.get())) {
    context_->fatalOnError(false);
    root_ = top_->rootp;
    top_->clk_free = 0;
    top_->rst_n = 0;
    top_->gate_request = 1;
    top_->chan_active = 0xffff;
    top_->eval();
  }
  ~Bench() {
    top_->final();
    brn::write_coverage(*context_);
  }

  Vbrn_feat* top() { return top_.get(); }
  Vbrn_feat___024root* root() { return root_; }

  double ready_rate = 1.0;
  double active_change_rate = 0.0;
  int send_gap_max = 0;
  uint64_t budget = 2000000;

  struct Expected {
    Event event;
    uint16_t active;
    int bank;
    int table_ue;
    bool vector_undefined = false;
  };
  std::deque<Expected> expected;
  int active_checked = 0;
  int active_mismatches = 0;
  int active_moved = 0;
  std::deque<Event> send_queue;
  std::vector<uint64_t> accept_cycles;
  std::vector<uint64_t> output_cycles;
  int outputs = 0;
  int mismatches = 0;
  int ue_expect[2] = {0, 0};

  // Unit clock gate request, and the edges that passed the gate
  bool gate_open = true;
  uint64_t unit_edges = 0;

  Tables tables[2];

  void reset(int cycles = 4) {
    top_->rst_n = 0;
    for (int i = 0; i < cycles; ++i) {
      cycle();
      top_->eval();
      CHECK_EQ(static_cast<int>(top_->s_evt_ready), 0);
      CHECK_EQ(static_cast<int>(top_->m_feat_valid), 0);
      CHECK_EQ(static_cast<int>(top_->cfg_wr_ready), 0);
    }
    top_->rst_n = 1;
  }

  void wait_init() {
    uint64_t waited = 0;
    while (!top_->init_done) {
      cycle();
      REQUIRE(++waited <= kInitBudget);
    }
  }

  // ---- Configuration -------------------------------------------------------
  struct CfgWrite {
    int bank;
    int table;
    int addr;
    uint32_t data;
  };
  std::deque<CfgWrite> cfg_queue;

  void load_tables(int bank, const Tables& content) {
    for (int c = 0; c < 16; ++c)
      cfg_queue.push_back({bank, kTableGain, c,
                           content.gain[c] | (static_cast<uint32_t>(static_cast<uint16_t>(content.offset[c])) << 16)});
    for (int w = 0; w < 57; ++w) {
      const uint32_t data = content.thermo[2 * w] | (static_cast<uint32_t>(content.thermo[2 * w + 1]) << 16);
      cfg_queue.push_back({bank, kTableThermo, w, data | 0xfe00fe00u});
    }
    tables[bank] = content;
  }

  void finish_cfg() {
    uint64_t guard = 0;
    while (!cfg_queue.empty()) {
      cycle();
      REQUIRE(++guard < 100000);
    }
  }

  void send(const Event& ev) { send_queue.push_back(ev); }

  // Scrub client, driven by the tests; responses are {cycle, corrected + 2 uncorrectable}
  bool scrub_valid = false;
  uint32_t scrub_addr = 0;
  std::vector<uint64_t> scrub_taken;
  std::vector<std::pair<uint64_t, int>> scrub_responses;
  uint64_t fn_corrected = 0;
  int fn_corrected_full_ticks = 0;
  uint64_t fn_uncorrectable = 0;
  int param_ue_pulses[2] = {0, 0};

  void observe_scrub() {
    if (scrub_valid && top_->s_scrub_ready) {
      scrub_taken.push_back(cycle_);
      scrub_valid = false;
    }
    if (top_->scrub_rsp_valid)
      scrub_responses.push_back({cycle_, top_->scrub_rsp_corrected + 2 * top_->scrub_rsp_uncorrectable});
    else if (top_->scrub_rsp_corrected || top_->scrub_rsp_uncorrectable)
      FAIL_CHECK("scrub flag without a response near cycle " << cycle_);
    fn_corrected += top_->fn_corrected;
    if (top_->fn_corrected == 7) ++fn_corrected_full_ticks;
    fn_uncorrectable += top_->fn_uncorrectable;
    for (int bank = 0; bank < 2; ++bank)
      if ((top_->param_ue >> bank) & 1) ++param_ue_pulses[bank];
  }

  void cycle() {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    auto& rng = brn::rng();

    top_->m_feat_ready = unit(rng) < ready_rate;
    if (unit(rng) < active_change_rate) top_->chan_active = static_cast<uint16_t>(rng());

    if (!presenting_ && !send_queue.empty()) {
      if (gap_left_ > 0) {
        --gap_left_;
      } else {
        presenting_ = true;
        drive(send_queue.front());
      }
    }
    top_->s_evt_valid = presenting_;

    top_->s_scrub_valid = scrub_valid;
    top_->s_scrub_addr = scrub_addr;

    if (!cfg_queue.empty()) {
      top_->cfg_wr_valid = 1;
      top_->cfg_wr_bank = cfg_queue.front().bank;
      top_->cfg_wr_table = cfg_queue.front().table;
      top_->cfg_wr_addr = cfg_queue.front().addr;
      top_->cfg_wr_data = cfg_queue.front().data;
    } else {
      top_->cfg_wr_valid = 0;
    }

    top_->gate_request = gate_open;

    // Nothing is taken or offered in a tick the closed gate swallows
    top_->eval();
    if (top_->rst_n && gate_open) observe();
    if (top_->rst_n && gate_open) observe_scrub();

    top_->clk_free = 1;
    top_->eval();
    if (root_->brn_feat__DOT__clk) ++unit_edges;
    top_->clk_free = 0;
    top_->eval();
    ++cycle_;

    if (context_->gotError()) {
      FAIL_CHECK("assertion failed near cycle " << cycle_);
      context_->gotError(false);
    }
    if (cycle_ - start_cycle_ > budget) throw brn::WatchdogExpired("watchdog: cycle budget exceeded");
  }

  void run(uint64_t count) {
    for (uint64_t i = 0; i < count; ++i) cycle();
  }

  void drain() {
    uint64_t guard = 0;
    int idle = 0;
    while (idle < 6) {
      cycle();
      idle = (send_queue.empty() && !presenting_ && !top_->busy && cfg_queue.empty()) ? idle + 1 : 0;
      REQUIRE(++guard < 400000);
    }
    CHECK_EQ(expected.size(), 0u);
  }

  void abort_traffic() {
    send_queue.clear();
    expected.clear();
    presenting_ = false;
    gap_left_ = 0;
  }

  void restart_budget() { start_cycle_ = cycle_; }

 private:
  void drive(const Event& ev) {
    for (int word = 0; word < 10; ++word) top_->s_evt_data[word] = 0;
    put_bits(top_->s_evt_data, 0, ev.time, 32);
    put_bits(top_->s_evt_data, 32, static_cast<uint64_t>(ev.parity), 1);
    put_bits(top_->s_evt_data, 33, static_cast<uint64_t>(ev.bank), 1);
    put_bits(top_->s_evt_data, kTagW, ev.hit, 16);
    put_bits(top_->s_evt_data, kTagW + 16, static_cast<uint64_t>(ev.pattern), 6);
    for (int c = 0; c < 16; ++c) put_bits(top_->s_evt_data, 56 + 16 * c, ev.height[c], 16);
  }

  void observe() {
    if (presenting_ && top_->s_evt_ready) {
      const Event& ev = send_queue.front();
      expected.push_back({ev, static_cast<uint16_t>(top_->chan_active), ev.bank, ue_expect[ev.bank]});
      accept_cycles.push_back(cycle_);
      send_queue.pop_front();
      presenting_ = false;
      gap_left_ = send_gap_max > 0 ? std::uniform_int_distribution<int>(0, send_gap_max)(brn::rng()) : 0;
    }
    if (top_->m_feat_valid && top_->m_feat_ready) check_output();
    if (!cfg_queue.empty() && top_->cfg_wr_ready) cfg_queue.pop_front();
  }

  void check_output() {
    output_cycles.push_back(cycle_);
    ++outputs;
    if (expected.empty()) {
      FAIL_CHECK("feature record without an accepted event");
      return;
    }
    const Expected exp = expected.front();
    expected.pop_front();
    const Record want = model(exp.event, exp.active, tables[exp.bank]);

    const auto& data = top_->m_feat_data;
    const uint64_t tag = get_bits(data, 0, kTagW);
    std::bitset<128> features;
    for (int i = 0; i < 128; ++i) features[i] = get_bits(data, kTagW + i, 1) != 0;
    const int raw_lsb = kTagW + 128;
    const uint32_t t0 = static_cast<uint32_t>(get_bits(data, raw_lsb, 32));
    const uint16_t hit = static_cast<uint16_t>(get_bits(data, raw_lsb + 32, 16));
    const int pattern = static_cast<int>(get_bits(data, raw_lsb + 48, 6));
    int log[6];
    for (int j = 0; j < 6; ++j) log[j] = static_cast<int>(get_bits(data, raw_lsb + 54 + 9 * j, 9));
    const uint16_t active = static_cast<uint16_t>(get_bits(data, kActiveLsb, 16));
    if (active != exp.active) ++active_mismatches;
    else ++active_checked;
    if (static_cast<uint16_t>(top_->chan_active) != exp.active) ++active_moved;

    // A word that failed ECC leaves the vector undefined; the flag must say so
    const bool defined = exp.table_ue == 0 && !exp.vector_undefined;
    bool same = tag == want.tag && t0 == want.t0 && hit == want.hit && pattern == want.pattern &&
                active == exp.active && static_cast<int>(top_->m_feat_table_ue) == exp.table_ue;
    if (defined) {
      same = same && features == want.features;
      for (int j = 0; j < 6; ++j) same = same && log[j] == want.log[j];
    }
    if (!same) {
      ++mismatches;
      if (mismatches <= 3) {
        FAIL_CHECK("event " << exp.event.time << ": hit " << hit << "/" << want.hit << " logs " << log[0] << ","
                            << log[1] << "," << log[2] << "," << log[3] << "," << log[4] << "," << log[5]
                            << " model " << want.log[0] << "," << want.log[1] << "," << want.log[2] << ","
                            << want.log[3] << "," << want.log[4] << "," << want.log[5] << " features "
                            << (features == want.features) << " ue " << static_cast<int>(top_->m_feat_table_ue)
                            << "/" << exp.table_ue << " active " << active << "/" << exp.active);
      } else {
        FAIL_CHECK("event " << exp.event.time << " differs from the model");
      }
    } else {
      brn::note_check();
    }
  }

  std::shared_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbrn_feat> top_;
  Vbrn_feat___024root* root_ = nullptr;
  uint64_t cycle_ = 0;
  uint64_t start_cycle_ = 0;
  bool presenting_ = false;
  int gap_left_ = 0;
};

Event random_event(std::mt19937_64& rng, uint32_t time) {
  Event ev;
  ev.time = time;
  ev.bank = static_cast<int>(rng() & 1);
  ev.parity = static_cast<int>((rng() >> 3) & 1);
  ev.hit = static_cast<uint16_t>(rng());
  ev.pattern = static_cast<int>(rng() & 0x3f);
  std::uniform_int_distribution<int> pick(0, 9);
  for (int c = 0; c < 16; ++c) {
    switch (pick(rng)) {
      case 0: ev.height[c] = 0xffff; break;
      case 1: ev.height[c] = 0; break;
      default: ev.height[c] = static_cast<uint16_t>(std::uniform_int_distribution<int>(0, 30000)(rng));
    }
  }
  return ev;
}

void bring_up(Bench& bench, std::mt19937_64& rng) {
  bench.reset();
  bench.wait_init();
  bench.load_tables(0, random_tables(rng));
  bench.load_tables(1, random_tables(rng));
  bench.finish_cfg();
}

// ---- Tests ------------------------------------------------------------------------------

// An event held from the first tick after reset meets zeroed tables
TEST_CASE(init_and_first_tick) {
  Bench bench;
  auto& rng = brn::rng();
  bench.reset();
  Event ev = random_event(rng, 7);
  ev.hit = 0x7fff;
  bench.send(ev);
  uint64_t waited = 0;
  while (!bench.top()->init_done) {
    bench.cycle();
    REQUIRE(++waited <= kInitBudget);
  }
  std::printf("  initialization took %llu ticks\n", static_cast<unsigned long long>(waited));
  bench.drain();
  CHECK_EQ(bench.outputs, 1);
  CHECK_EQ(bench.mismatches, 0);
}

// Random heights, gains, offsets and levels with masking and backpressure
TEST_CASE(random_events) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.ready_rate = 0.6;
  bench.active_change_rate = 0.05;
  bench.send_gap_max = 20;
  for (int i = 0; i < 3000; ++i) bench.send(random_event(rng, 1000 + i));
  bench.drain();
  CHECK_EQ(bench.outputs, 3000);
  CHECK_EQ(bench.mismatches, 0);

  // New tables in one bank between bursts
  bench.load_tables(1, random_tables(rng));
  bench.finish_cfg();
  for (int i = 0; i < 500; ++i) bench.send(random_event(rng, 5000 + i));
  bench.drain();
  CHECK_EQ(bench.outputs, 3500);
  CHECK_EQ(bench.mismatches, 0);
}

// Log code and saturation corners through channel 12 with unity gain
TEST_CASE(log_and_saturation_corners) {
  Bench bench;
  auto& rng = brn::rng();
  bench.reset();
  bench.wait_init();
  Tables tables = random_tables(rng);
  for (int c = 0; c < 16; ++c) {
    tables.gain[c] = 4096;
    tables.offset[c] = 0;
  }
  bench.load_tables(0, tables);
  Tables heavy = tables;
  for (int c = 0; c < 16; ++c) {
    heavy.gain[c] = 0xffff;
    heavy.offset[c] = 32767;
  }
  bench.load_tables(1, heavy);
  bench.finish_cfg();

  const uint16_t values[] = {0, 1, 2, 3, 4, 5, 15, 16, 17, 31, 32, 33, 1000, 0x7fff, 0x8000, 0xffff};
  uint32_t time = 1;
  for (uint16_t value : values) {
    Event ev = random_event(rng, time++);
    ev.bank = 0;
    ev.hit = 1u << 12;
    for (int c = 0; c < 16; ++c) ev.height[c] = 0;
    ev.height[12] = value;
    bench.send(ev);
  }

  // Every gained channel at full scale: E4 and E5 saturate
  for (int i = 0; i < 4; ++i) {
    Event ev = random_event(rng, time++);
    ev.bank = 1;
    ev.hit = 0xffff;
    for (int c = 0; c < 16; ++c) ev.height[c] = 0xffff;
    bench.send(ev);
  }

  // Offsets far below zero clamp each channel to 0
  Tables low = tables;
  for (int c = 0; c < 16; ++c) low.offset[c] = -32768;
  bench.drain();
  bench.load_tables(0, low);
  bench.finish_cfg();
  for (int i = 0; i < 4; ++i) {
    Event ev = random_event(rng, time++);
    ev.bank = 0;
    ev.hit = 0x3fff;
    bench.send(ev);
  }
  bench.drain();
  CHECK_EQ(bench.outputs, 24);
  CHECK_EQ(bench.mismatches, 0);
  CHECK_EQ(log_code(kEnergyMax), 304);
  CHECK_EQ(log_code(1), 1);
  CHECK_EQ(log_code(17), 66);
}

// Disabled channels leave the hit mask, the sums and the vector
TEST_CASE(channel_masking) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  const uint16_t masks[] = {0x0000, 0xffff, 0x0fff, 0xc000, 0x3000, 0x5555, 0xaaaa};
  uint32_t time = 1;
  for (uint16_t mask : masks) {
    bench.top()->chan_active = mask;
    for (int i = 0; i < 20; ++i) bench.send(random_event(rng, time++));
    bench.drain();
  }
  CHECK_EQ(bench.outputs, 140);
  CHECK_EQ(bench.mismatches, 0);
}

// The record carries the mask of its accept tick while the mask changes every tick
TEST_CASE(active_mask_of_accept_tick) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.ready_rate = 0.5;
  bench.active_change_rate = 1.0;
  bench.send_gap_max = 5;
  for (int i = 0; i < 400; ++i) bench.send(random_event(rng, 100 + i));
  bench.drain();
  CHECK_EQ(bench.outputs, 400);
  CHECK_EQ(bench.mismatches, 0);
  CHECK_EQ(bench.active_mismatches, 0);
  CHECK_EQ(bench.active_checked, 400);
  // The mask at the output differs from the accept tick for nearly every event
  CHECK_GT(bench.active_moved, 350);
}

// Ticks per event back to back, all channels and a typical three
TEST_CASE(throughput) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  // Latency of lone events from the transfer to the record, by gained channels
  const uint16_t lone_hits[] = {0x0000, 0x0001, 0x1041, 0x3fff};
  const uint64_t lone_latency[] = {15, 21, 23, 34};
  uint32_t time = 1;
  for (int i = 0; i < 4; ++i) {
    bench.accept_cycles.clear();
    bench.output_cycles.clear();
    Event ev = random_event(rng, time++);
    ev.hit = lone_hits[i];
    bench.send(ev);
    bench.drain();
    REQUIRE(bench.output_cycles.size() == 1u && bench.accept_cycles.size() == 1u);
    const uint64_t latency = bench.output_cycles[0] - bench.accept_cycles[0];
    std::printf("  hit mask 0x%04x alone: record %llu ticks after the transfer\n", lone_hits[i],
                static_cast<unsigned long long>(latency));
    CHECK_EQ(latency, lone_latency[i]);
  }

  const uint16_t hits[] = {0xffff, 0x1041};
  for (uint16_t hit : hits) {
    bench.output_cycles.clear();
    for (int i = 0; i < 60; ++i) {
      Event ev = random_event(rng, time++);
      ev.hit = hit;
      bench.send(ev);
    }
    bench.drain();
    const auto& stamps = bench.output_cycles;
    REQUIRE(stamps.size() == 60u);
    const double ticks = static_cast<double>(stamps[59] - stamps[10]) / 49.0;
    std::printf("  hit mask 0x%04x: %.2f ticks per event\n", hit, ticks);
    CHECK_LE(ticks, 146.0);
    if (hit != 0xffff) CHECK_LE(ticks, 30.0);
  }
  CHECK_EQ(bench.mismatches, 0);
}

// Long stalls on the output hold the record and the unit
TEST_CASE(backpressure) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.ready_rate = 0.03;
  bench.active_change_rate = 0.01;
  for (int i = 0; i < 300; ++i) bench.send(random_event(rng, 1 + i));
  bench.drain();
  CHECK_EQ(bench.outputs, 300);
  CHECK_EQ(bench.mismatches, 0);
}

// Two flipped bits in a table word mark the events that read it
TEST_CASE(table_errors) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();

  // One bit per word is corrected and changes nothing
  for (int word = 0; word < 32; ++word)
    bench.root()->brn_feat__DOT__u_gain__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[word] ^= uint64_t{1} << (word % 39);
  for (int i = 0; i < 50; ++i) bench.send(random_event(rng, 1 + i));
  bench.drain();
  CHECK_EQ(bench.mismatches, 0);

  // Rewriting the tables clears the corrected words before the double errors
  bench.load_tables(0, bench.tables[0]);
  bench.load_tables(1, bench.tables[1]);
  bench.finish_cfg();

  // GAIN of channel 3 in bank 1: only events that use channel 3 see it
  bench.root()->brn_feat__DOT__u_gain__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[16 + 3] ^= 0x30;
  uint32_t time = 100;
  for (int i = 0; i < 6; ++i) {
    Event ev = random_event(rng, time++);
    ev.bank = 1;
    ev.hit = (i & 1) ? 0x0008 : 0x0004;
    bench.ue_expect[1] = (i & 1) ? 1 : 0;
    bench.send(ev);
    bench.drain();
  }
  bench.ue_expect[1] = 0;

  // A THERMO word of bank 0, lane 2 address 1 (table word 10), fails for every event of bank 0
  bench.root()->brn_feat__DOT__u_thermo__DOT__g_lane__BRA__2__KET____DOT__u_lane__DOT__u_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[1] ^= 0x41;
  bench.ue_expect[0] = 2;
  for (int i = 0; i < 4; ++i) {
    Event ev = random_event(rng, time++);
    ev.bank = 0;
    ev.hit = 0x0004;
    bench.send(ev);
    bench.drain();
  }
  CHECK_EQ(bench.outputs, 60);

  // The unused address 7 of lane 5 is never part of an event
  bench.ue_expect[0] = 0;
  Tables fixed = bench.tables[0];
  bench.load_tables(0, fixed);
  bench.finish_cfg();
  bench.root()->brn_feat__DOT__u_thermo__DOT__g_lane__BRA__5__KET____DOT__u_lane__DOT__u_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[7] ^= 0x3;
  for (int i = 0; i < 4; ++i) {
    Event ev = random_event(rng, time++);
    ev.bank = 0;
    bench.send(ev);
  }
  bench.drain();
  CHECK_EQ(bench.outputs, 64);
  CHECK_EQ(bench.mismatches, 0);
}

// A THERMO read sequence cut short by an upset: the compare gives up after its limit and
// the event goes on flagged with a table error instead of holding the unit
TEST_CASE(compare_timeout) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  auto* root = bench.root();

  bench.send(random_event(rng, 7));
  brn::Watchdog wait(2000);
  while (root->brn_feat__DOT__u_thermo__DOT__step_reg != 3) {
    bench.cycle();
    wait.tick();
  }
  REQUIRE(bench.expected.size() == 1u);
  bench.expected.front().vector_undefined = true;
  root->brn_feat__DOT__u_thermo__DOT__reading_reg = 0;
  int compare_ticks = 0;
  while (root->brn_feat__DOT__u_thermo__DOT__step_reg != 5) {
    if (root->brn_feat__DOT__u_thermo__DOT__step_reg == 4) ++compare_ticks;
    bench.cycle();
    wait.tick();
  }
  CHECK_EQ(compare_ticks, 16);
  bench.drain();
  CHECK_EQ(bench.outputs, 1);

  for (int i = 0; i < 20; ++i) bench.send(random_event(rng, 20 + i));
  bench.drain();
  CHECK_EQ(bench.outputs, 21);
  CHECK_EQ(bench.mismatches, 0);
}

// Every word of the client: GAIN words, the eight THERMO lanes and the holes past them
TEST_CASE(scrub_client) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  auto* root = bench.root();
  auto& gain = root->brn_feat__DOT__u_gain__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem;
  auto& lane3 = root->brn_feat__DOT__u_thermo__DOT__g_lane__BRA__3__KET____DOT__u_lane__DOT__u_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem;
  auto& lane7 = root->brn_feat__DOT__u_thermo__DOT__g_lane__BRA__7__KET____DOT__u_lane__DOT__u_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem;

  // Single errors in GAIN {0, 2} and THERMO lane 3 word 9, a double error in lane 7 word 12
  const auto clean_gain = gain[2];
  const auto clean_thermo = lane3[9];
  gain[2] ^= uint64_t{1} << 11;
  lane3[9] ^= 1u << 4;
  lane7[12] ^= 0x5u;

  // Events of bank 0 that use channel 2 read the GAIN word: counted once and written
  // back, so the scrub finds it clean
  for (int i = 0; i < 4; ++i) {
    Event ev = random_event(rng, 10 + i);
    ev.bank = 0;
    ev.hit = 0x0004;
    bench.send(ev);
  }
  bench.drain();
  CHECK_EQ(bench.fn_corrected, 1u);
  CHECK(gain[2] == clean_gain);

  std::vector<uint32_t> addresses;
  for (uint32_t addr = 0; addr < 160; ++addr) addresses.push_back(addr);
  addresses.push_back(160);
  addresses.push_back(4095);
  for (uint32_t addr : addresses) {
    bench.scrub_valid = true;
    bench.scrub_addr = addr;
    int waited = 0;
    while (bench.scrub_valid) {
      bench.cycle();
      REQUIRE(++waited < 40);
    }
    bench.cycle();
  }
  bench.run(10);
  REQUIRE(bench.scrub_taken.size() == addresses.size());
  REQUIRE(bench.scrub_responses.size() == addresses.size());
  const uint32_t thermo_addr = 32 + 16 * 3 + 9;
  const uint32_t bad_addr = 32 + 16 * 7 + 12;
  for (size_t index = 0; index < addresses.size(); ++index) {
    const uint32_t addr = addresses[index];
    CHECK_EQ(bench.scrub_responses[index].first, bench.scrub_taken[index] + 2);
    const int expect = (addr == thermo_addr) ? 1 : (addr == bad_addr) ? 2 : 0;
    CHECK_EQ(bench.scrub_responses[index].second, expect);
  }
  CHECK(gain[2] == clean_gain);
  CHECK(lane3[9] == clean_thermo);
  CHECK_EQ(bench.param_ue_pulses[0], 0);
  CHECK_EQ(bench.param_ue_pulses[1], 1);
  CHECK_EQ(bench.fn_corrected, 1u);
  CHECK_EQ(bench.fn_uncorrectable, 0u);
  CHECK_EQ(bench.mismatches, 0);
}

// Corrected words of both tables read in one tick count at most 7, never fewer
TEST_CASE(corrected_counts_saturate) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  auto* root = bench.root();
  auto& gain = root->brn_feat__DOT__u_gain__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem;
  auto flip_lane = [&](int lane, int word) {
    switch (lane) {
      case 0: root->brn_feat__DOT__u_thermo__DOT__g_lane__BRA__0__KET____DOT__u_lane__DOT__u_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[word] ^= 1u << 4; break;
      case 1: root->brn_feat__DOT__u_thermo__DOT__g_lane__BRA__1__KET____DOT__u_lane__DOT__u_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[word] ^= 1u << 4; break;
      case 2: root->brn_feat__DOT__u_thermo__DOT__g_lane__BRA__2__KET____DOT__u_lane__DOT__u_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[word] ^= 1u << 4; break;
      case 3: root->brn_feat__DOT__u_thermo__DOT__g_lane__BRA__3__KET____DOT__u_lane__DOT__u_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[word] ^= 1u << 4; break;
      case 4: root->brn_feat__DOT__u_thermo__DOT__g_lane__BRA__4__KET____DOT__u_lane__DOT__u_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[word] ^= 1u << 4; break;
      case 5: root->brn_feat__DOT__u_thermo__DOT__g_lane__BRA__5__KET____DOT__u_lane__DOT__u_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[word] ^= 1u << 4; break;
      case 6: root->brn_feat__DOT__u_thermo__DOT__g_lane__BRA__6__KET____DOT__u_lane__DOT__u_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[word] ^= 1u << 4; break;
      default: root->brn_feat__DOT__u_thermo__DOT__g_lane__BRA__7__KET____DOT__u_lane__DOT__u_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[word] ^= 1u << 4; break;
    }
  };

  // One flipped bit in every GAIN word of channels 0 to 13 and every THERMO word, in
  // both banks. Lane l holds table word 8 a + l at {bank, a}, and the table has 57 words.
  for (int bank = 0; bank < 2; ++bank) {
    for (int channel = 0; channel < 14; ++channel) gain[16 * bank + channel] ^= uint64_t{1} << 11;
    for (int lane = 0; lane < 8; ++lane)
      for (int a = 0; a < 8; ++a)
        if (8 * a + lane < 57) flip_lane(lane, 8 * bank + a);
  }

  // Two events back to back, one per bank, so that each reads every word once: the
  // GAIN reads of the second meet the THERMO reads of the first.
  bench.top()->chan_active = 0xffff;
  for (int bank = 0; bank < 2; ++bank) {
    Event ev = random_event(rng, 40 + bank);
    ev.bank = bank;
    ev.hit = 0x3fff;
    bench.send(ev);
  }
  bench.drain();
  CHECK_EQ(bench.outputs, 2);
  CHECK_EQ(bench.mismatches, 0);

  // The eight lanes read in lockstep and every write-back slot is free when an event
  // starts, so the first THERMO tick of each event flags eight corrected reads, which
  // saturate at 7. The lanes stay in step, so no other tick flags exactly seven. Later
  // reads of a word whose write-back is pending are not counted, so the total is at most
  // one count per corrected word.
  CHECK_GE(bench.fn_corrected_full_ticks, 2);
  CHECK_LE(bench.fn_corrected, 2u * (14 + 57));
  CHECK_EQ(bench.fn_uncorrectable, 0u);
}

// A corrected GAIN read in the tick of eight corrected THERMO reads still counts 7. The
// second event follows the first at every spacing from 0 to 39 ticks, so its first
// GAIN read meets the first THERMO tick of the first event in one of the runs.
TEST_CASE(corrected_counts_saturate_across_tables) {
  auto& rng = brn::rng();
  for (int gap = 0; gap < 40; ++gap) {
    Bench bench;
    bring_up(bench, rng);
    bench.restart_budget();
    auto* root = bench.root();
    auto& gain = root->brn_feat__DOT__u_gain__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem;
    for (int channel = 0; channel < 14; ++channel) gain[16 + channel] ^= uint64_t{1} << 11;
    for (int a = 0; a < 8; ++a) {
      root->brn_feat__DOT__u_thermo__DOT__g_lane__BRA__0__KET____DOT__u_lane__DOT__u_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[a] ^= 1u << 4;
      if (a == 7) continue;
      root->brn_feat__DOT__u_thermo__DOT__g_lane__BRA__1__KET____DOT__u_lane__DOT__u_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[a] ^= 1u << 4;
      root->brn_feat__DOT__u_thermo__DOT__g_lane__BRA__2__KET____DOT__u_lane__DOT__u_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[a] ^= 1u << 4;
      root->brn_feat__DOT__u_thermo__DOT__g_lane__BRA__3__KET____DOT__u_lane__DOT__u_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[a] ^= 1u << 4;
      root->brn_feat__DOT__u_thermo__DOT__g_lane__BRA__4__KET____DOT__u_lane__DOT__u_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[a] ^= 1u << 4;
      root->brn_feat__DOT__u_thermo__DOT__g_lane__BRA__5__KET____DOT__u_lane__DOT__u_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[a] ^= 1u << 4;
      root->brn_feat__DOT__u_thermo__DOT__g_lane__BRA__6__KET____DOT__u_lane__DOT__u_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[a] ^= 1u << 4;
      root->brn_feat__DOT__u_thermo__DOT__g_lane__BRA__7__KET____DOT__u_lane__DOT__u_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[a] ^= 1u << 4;
    }

    // Bank 0 THERMO words and bank 1 GAIN words hold the upsets, so the first event
    // flags eight THERMO reads in its first THERMO tick and the second one GAIN read.
    bench.top()->chan_active = 0xffff;
    Event first = random_event(rng, 60 + gap);
    first.bank = 0;
    first.hit = 0x3fff;
    Event second = random_event(rng, 100 + gap);
    second.bank = 1;
    second.hit = 0x3fff;
    bench.send(first);
    bench.run(static_cast<uint64_t>(gap));
    bench.send(second);
    bench.drain();
    CHECK_EQ(bench.outputs, 2);
    CHECK_EQ(bench.mismatches, 0);

    // The first THERMO tick alone counts 7, and no upset counts more than once.
    CHECK_GE(bench.fn_corrected, 7u);
    CHECK_LE(bench.fn_corrected, 14u + 57u);
    CHECK_EQ(bench.fn_uncorrectable, 0u);
  }
}

// Writes past the table ends and to other tables change nothing
TEST_CASE(cfg_addresses) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  for (int addr = 16; addr < 20; ++addr) bench.cfg_queue.push_back({0, kTableGain, addr, 0x7fff7fff});
  for (int addr = 57; addr < 64; ++addr) bench.cfg_queue.push_back({0, kTableThermo, addr, 0x01ff01ff});
  bench.cfg_queue.push_back({0, kTableThermo, 8191, 0x01ff01ff});
  bench.finish_cfg();

  // Another unit's table gets no ready
  bench.cfg_queue.push_back({0, 6, 0, 0x12345});
  bench.run(6);
  CHECK_EQ(bench.cfg_queue.size(), 1u);
  bench.cfg_queue.clear();
  bench.run(2);

  for (int i = 0; i < 40; ++i) bench.send(random_event(rng, 1 + i));
  bench.drain();
  CHECK_EQ(bench.outputs, 40);
  CHECK_EQ(bench.mismatches, 0);
}

// Reset in mid-traffic, then an event from the first tick after it
TEST_CASE(reset_mid_traffic) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.ready_rate = 0.5;
  for (int i = 0; i < 30; ++i) bench.send(random_event(rng, 1 + i));
  bench.run(120);
  CHECK_GT(bench.outputs, 0);
  bench.abort_traffic();
  bench.reset(5);

  for (auto& table : bench.tables) table = Tables();
  Event ev = random_event(rng, 500);
  bench.send(ev);
  bench.wait_init();
  bench.drain();
  bench.load_tables(0, random_tables(rng));
  bench.load_tables(1, random_tables(rng));
  bench.finish_cfg();
  const int before = bench.outputs;
  for (int i = 0; i < 30; ++i) bench.send(random_event(rng, 600 + i));
  bench.drain();
  CHECK_EQ(bench.outputs, before + 30);
  CHECK_EQ(bench.mismatches, 0);
}

// With its gate request low the unit neither takes the presented event nor hands over
// the pending record, although both sides are ready, and goes on when the gate opens
TEST_CASE(unit_gate_holds_state) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  auto* top = bench.top();
  auto* root = bench.root();

  // First record pending on a stalled output
  bench.ready_rate = 0.0;
  bench.send(random_event(rng, 300));
  brn::Watchdog wait(2000);
  while (!top->m_feat_valid) {
    bench.cycle();
    wait.tick();
  }
  bench.run(4);

  // Gate closed, the second event presented and the output ready
  const auto record = top->m_feat_data;
  const int busy = top->busy;
  const int loop_state = root->brn_feat__DOT__loop_state_reg;
  const int thermo_step = root->brn_feat__DOT__u_thermo__DOT__step_reg;
  const uint64_t edges = bench.unit_edges;
  bench.gate_open = false;
  bench.ready_rate = 1.0;
  bench.send(random_event(rng, 301));
  int input_offered = 0;
  int output_offered = 0;
  int moved = 0;
  for (int tick = 0; tick < 40; ++tick) {
    bench.cycle();
    input_offered += top->s_evt_valid && top->s_evt_ready;
    output_offered += top->m_feat_valid && top->m_feat_ready;
    if (!top->m_feat_valid || top->m_feat_data != record || top->busy != busy ||
        root->brn_feat__DOT__loop_state_reg != loop_state ||
        root->brn_feat__DOT__u_thermo__DOT__step_reg != thermo_step)
      ++moved;
  }
  CHECK_EQ(bench.unit_edges, edges);
  CHECK_EQ(moved, 0);
  CHECK_GT(input_offered, 0);
  CHECK_GT(output_offered, 0);
  CHECK_EQ(bench.outputs, 0);

  // Gate open again: both events leave once, as the model gives them
  bench.gate_open = true;
  bench.drain();
  CHECK_GT(bench.unit_edges, edges);
  CHECK_EQ(bench.accept_cycles.size(), 2u);
  CHECK_EQ(bench.outputs, 2);
  CHECK_EQ(bench.mismatches, 0);
}

}  // namespace

int main(int argc, char** argv) { return brn::run(argc, argv); }
