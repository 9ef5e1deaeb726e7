// ============================================================================
// tb_coinc.cpp : unit tests of the coincidence unit
// ============================================================================

#include <cstdio>
#include <map>
#include <random>

#include "Vbrn_coinc___024root.h"
#include "Vbrn_coinc_brn_coinc_slot.h"
#include "coinc_bench.h"

using namespace coinc;

namespace {

// ---- Random traffic -------------------------------------------------------------

struct Traffic {
  double particle_rate = 0.03;
  double lone_rate     = 0.004;
  double noise_rate    = 0.004;
  double double_rate   = 0.03;
  int max_delay        = 120;
  double pileup_rate   = 0.04;
  double settle_rate   = 0.02;
  int boundary_ticks   = 5000;
  bool bank_switch     = true;
  int only_bank        = -1;
};

// Particles made of channel triggers in the stream order of the channel map:
// channel c fires only in ticks whose slot is c mod 4.
class Generator {
 public:
  Generator(Bench& bench, std::mt19937_64& rng, Traffic traffic) : bench_(bench), rng_(rng), traffic_(traffic) {
    next_boundary_ = bench.now() + uint32_t(traffic.boundary_ticks);
  }

  void run(int ticks) {
    for (int index = 0; index < ticks; ++index) {
      produce(bench_.now() + kLookahead);
      flush();
      bench_.step();
    }
  }

  // Lets scheduled triggers out, then stops producing
  void finish() {
    for (int index = 0; index < kLookahead + 40; ++index) {
      flush();
      bench_.step();
    }
  }

  int bank = 0;
  int parity = 0;

 private:
  static constexpr int kLookahead = 40;

  struct Pending {
    int bank, parity;
    std::map<int, Trig> lanes;
  };

  Bench& bench_;
  std::mt19937_64& rng_;
  Traffic traffic_;
  uint32_t next_boundary_;
  std::map<uint32_t, Pending> pending_;
  int boundary_count_ = 0;

  bool chance(double probability) { return std::uniform_real_distribution<double>(0, 1)(rng_) < probability; }
  int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }

  ResultSpec result() {
    ResultSpec spec;
    spec.delay = uniform(1, traffic_.max_delay);
    spec.height = uint16_t(uniform(1, 65535));
    spec.pileup = chance(traffic_.pileup_rate);
    spec.settle = chance(traffic_.settle_rate);
    return spec;
  }

  void add(uint32_t time, int channel) {
    while ((time & 3) != uint32_t(channel & 3)) ++time;
    // The tag of a trigger follows the period in force at its time
    int tag_bank = bank, tag_parity = parity;
    if (int32_t(time - next_boundary_) >= 0) {
      tag_parity ^= 1;
      if (traffic_.bank_switch && traffic_.only_bank < 0 && (boundary_count_ & 1)) tag_bank ^= 1;
    }
    Pending& slot = pending_[time];
    if (slot.lanes.empty()) {
      slot.bank = tag_bank;
      slot.parity = tag_parity;
    }
    slot.lanes.emplace(channel / 4, Trig{channel, result()});
  }

  void produce(uint32_t time) {
    if (int32_t(time - next_boundary_) >= 0) {
      parity ^= 1;
      if (traffic_.bank_switch && traffic_.only_bank < 0 && (boundary_count_ & 1)) bank ^= 1;
      ++boundary_count_;
      next_boundary_ += uint32_t(traffic_.boundary_ticks);
    }
    if (traffic_.only_bank >= 0) bank = traffic_.only_bank;

    if (chance(traffic_.particle_rate)) {
      std::vector<int> channels;
      if (chance(0.8)) channels.push_back(uniform(0, 5));
      if (chance(0.7)) channels.push_back(uniform(6, 11));
      if (chance(0.5)) channels.push_back(12);
      if (chance(0.3)) channels.push_back(13);
      if (chance(0.08)) channels.push_back(14);
      if (chance(0.05)) channels.push_back(15);
      if (channels.empty()) channels.push_back(uniform(0, 11));
      for (int channel : channels) {
        const uint32_t at = time + uint32_t(uniform(0, 6));
        add(at, channel);
        if (chance(traffic_.double_rate)) add(at + uint32_t(4 * uniform(1, 5)), channel);
      }
    }
    if (chance(traffic_.lone_rate)) add(time, uniform(14, 15));
    if (chance(traffic_.noise_rate)) add(time, uniform(0, 15));
  }

  void flush() {
    while (!pending_.empty()) {
      auto first = pending_.begin();
      if (int32_t(first->first - bench_.now()) > 8) break;
      std::vector<Trig> trigs;
      for (const auto& [lane, trig] : first->second.lanes) trigs.push_back(trig);
      bench_.trigger(first->first, trigs, first->second.bank, first->second.parity);
      pending_.erase(first);
    }
  }
};

Tables random_tables(std::mt19937_64& rng, int window_max) {
  Tables tables;
  for (int bank = 0; bank < 2; ++bank) {
    for (int layer = 0; layer < kLayers; ++layer)
      tables.window[bank][layer] = uint16_t(std::uniform_int_distribution<int>(0, window_max)(rng));
    // Actions 0 to 3 in proportions 3:5:2:1
    for (int pattern = 0; pattern < 64; ++pattern) {
      const int draw = std::uniform_int_distribution<int>(0, 10)(rng);
      tables.set_rule(bank, pattern, draw < 3 ? 0 : draw < 8 ? 1 : draw < 10 ? 2 : 3);
    }
  }
  return tables;
}

std::function<bool()> random_ready(std::mt19937_64& rng, double probability) {
  return [&rng, probability] { return std::uniform_real_distribution<double>(0, 1)(rng) < probability; };
}

// Holds 16 single-channel events in the unit with the event output stalled
void fill_slots(Bench& bench, int bank = 0, int parity = 0) {
  bench.evt_ready = [] { return false; };
  const uint32_t start = bench.now() + 10;
  for (int index = 0; index < kSlots; ++index)
    bench.trigger(start + uint32_t(20 * index), {0}, bank, parity, ResultSpec{2, uint16_t(100 + index)});
  bench.run(20 * kSlots + 80);
}

// Slot views for the upset cases
#define COINC_SLOT(n) root->__PVT__brn_coinc__DOT__g_slot__BRA__##n##__KET____DOT__u_slot

bool slot_in_lookup(Vbrn_coinc___024root* root) {
  Vbrn_coinc_brn_coinc_slot* const slots[kSlots] = {
      COINC_SLOT(0),  COINC_SLOT(1),  COINC_SLOT(2),  COINC_SLOT(3),  COINC_SLOT(4),  COINC_SLOT(5),
      COINC_SLOT(6),  COINC_SLOT(7),  COINC_SLOT(8),  COINC_SLOT(9),  COINC_SLOT(10), COINC_SLOT(11),
      COINC_SLOT(12), COINC_SLOT(13), COINC_SLOT(14), COINC_SLOT(15)};
  for (auto* slot : slots)
    if (slot->state_reg == 3) return true;
  return false;
}

// Flips one slot-number bit in one copy of one close stage (bits 3:0 of the stage word)
void flip_close_slot(Vbrn_coinc___024root* root, std::mt19937_64& rng) {
  const int stage = int(rng() % 2);
  const int copy = int(rng() % 3);
  const uint8_t mask = uint8_t(1u << (rng() % 4));
  CData* const copies[2][3] = {{&root->brn_coinc__DOT__u_close__DOT__u_c1_control__DOT__copy_a_reg,
                                &root->brn_coinc__DOT__u_close__DOT__u_c1_control__DOT__copy_b_reg,
                                &root->brn_coinc__DOT__u_close__DOT__u_c1_control__DOT__copy_c_reg},
                               {&root->brn_coinc__DOT__u_close__DOT__u_c2_control__DOT__copy_a_reg,
                                &root->brn_coinc__DOT__u_close__DOT__u_c2_control__DOT__copy_b_reg,
                                &root->brn_coinc__DOT__u_close__DOT__u_c2_control__DOT__copy_c_reg}};
  *copies[stage][copy] ^= mask;
}

// Flips one bit of one copy of the presented event slot or the presented fate word
void flip_output_register(Vbrn_coinc___024root* root, std::mt19937_64& rng) {
  const int copy = int(rng() % 3);
  if (rng() % 2 == 0) {
    SData* const copies[3] = {&root->brn_coinc__DOT__u_out__DOT__u_evt_slot__DOT__copy_a_reg,
                              &root->brn_coinc__DOT__u_out__DOT__u_evt_slot__DOT__copy_b_reg,
                              &root->brn_coinc__DOT__u_out__DOT__u_evt_slot__DOT__copy_c_reg};
    *copies[copy] ^= SData(1u << (rng() % 16));
  } else {
    IData* const copies[3] = {&root->brn_coinc__DOT__u_out__DOT__u_fate_word__DOT__copy_a_reg,
                              &root->brn_coinc__DOT__u_out__DOT__u_fate_word__DOT__copy_b_reg,
                              &root->brn_coinc__DOT__u_out__DOT__u_fate_word__DOT__copy_c_reg};
    *copies[copy] ^= IData(1u << (rng() % 25));
  }
}

// Flips one bit of one copy of the tracker reload count of one parity
void flip_reload_count(Vbrn_coinc___024root* root, std::mt19937_64& rng) {
  const int copy = int(rng() % 3);
  const CData mask = CData(1u << (rng() % 4));
  CData* const copies[2][3] = {
      {&root->brn_coinc__DOT__u_out__DOT__g_parity__BRA__0__KET____DOT__u_reload_count__DOT__copy_a_reg,
       &root->brn_coinc__DOT__u_out__DOT__g_parity__BRA__0__KET____DOT__u_reload_count__DOT__copy_b_reg,
       &root->brn_coinc__DOT__u_out__DOT__g_parity__BRA__0__KET____DOT__u_reload_count__DOT__copy_c_reg},
      {&root->brn_coinc__DOT__u_out__DOT__g_parity__BRA__1__KET____DOT__u_reload_count__DOT__copy_a_reg,
       &root->brn_coinc__DOT__u_out__DOT__g_parity__BRA__1__KET____DOT__u_reload_count__DOT__copy_b_reg,
       &root->brn_coinc__DOT__u_out__DOT__g_parity__BRA__1__KET____DOT__u_reload_count__DOT__copy_c_reg}};
  *copies[rng() % 2][copy] ^= mask;
}

// Flips one bit of one copy of the tracker's open flag, record flag and record parity
void flip_tracker_control(Vbrn_coinc___024root* root, std::mt19937_64& rng) {
  CData* const copies[3] = {&root->brn_coinc__DOT__u_tracker__DOT__u_control__DOT__copy_a_reg,
                            &root->brn_coinc__DOT__u_tracker__DOT__u_control__DOT__copy_b_reg,
                            &root->brn_coinc__DOT__u_tracker__DOT__u_control__DOT__copy_c_reg};
  *copies[rng() % 3] ^= CData(1u << (rng() % 3));
}

// Upsets of the tracker fields, the tracker record and the close rule index hit one
// bit or every bit of one copy
enum class Spread { kOneBit, kAllBits };

constexpr int kTrackerFieldsWidth = 34 + 6 + 1;  // tag, pattern, bad-table flag
constexpr int kTrackerRecordWidth = 6 + 1 + 1;   // pattern, bank, bad-table flag
constexpr int kCloseIndexWidth    = 4;

template <typename T>
void upset_copy(T* const (&copies)[3], int width, Spread spread, std::mt19937_64& rng) {
  const uint64_t all = (uint64_t(1) << width) - 1;
  const uint64_t mask = spread == Spread::kAllBits ? all : uint64_t(1) << (rng() % uint64_t(width));
  *copies[rng() % 3] ^= T(mask);
}

void upset_tracker_fields(Vbrn_coinc___024root* root, std::mt19937_64& rng, Spread spread) {
  QData* const copies[3] = {&root->brn_coinc__DOT__u_tracker__DOT__u_fields__DOT__copy_a_reg,
                            &root->brn_coinc__DOT__u_tracker__DOT__u_fields__DOT__copy_b_reg,
                            &root->brn_coinc__DOT__u_tracker__DOT__u_fields__DOT__copy_c_reg};
  upset_copy(copies, kTrackerFieldsWidth, spread, rng);
}

void upset_tracker_record(Vbrn_coinc___024root* root, std::mt19937_64& rng, Spread spread) {
  CData* const copies[3] = {&root->brn_coinc__DOT__u_tracker__DOT__u_record__DOT__copy_a_reg,
                            &root->brn_coinc__DOT__u_tracker__DOT__u_record__DOT__copy_b_reg,
                            &root->brn_coinc__DOT__u_tracker__DOT__u_record__DOT__copy_c_reg};
  upset_copy(copies, kTrackerRecordWidth, spread, rng);
}

void upset_close_index(Vbrn_coinc___024root* root, std::mt19937_64& rng, Spread spread) {
  CData* const copies[2][3] = {{&root->brn_coinc__DOT__u_close__DOT__u_c1_index__DOT__copy_a_reg,
                                &root->brn_coinc__DOT__u_close__DOT__u_c1_index__DOT__copy_b_reg,
                                &root->brn_coinc__DOT__u_close__DOT__u_c1_index__DOT__copy_c_reg},
                               {&root->brn_coinc__DOT__u_close__DOT__u_c2_index__DOT__copy_a_reg,
                                &root->brn_coinc__DOT__u_close__DOT__u_c2_index__DOT__copy_b_reg,
                                &root->brn_coinc__DOT__u_close__DOT__u_c2_index__DOT__copy_c_reg}};
  upset_copy(copies[rng() % 2], kCloseIndexWidth, spread, rng);
}

// Voted tracker control: bit 2 open, bit 1 record held, bit 0 record parity
bool tracker_flag(Vbrn_coinc___024root* root, int bit) {
  const CData a = root->brn_coinc__DOT__u_tracker__DOT__u_control__DOT__copy_a_reg;
  const CData b = root->brn_coinc__DOT__u_tracker__DOT__u_control__DOT__copy_b_reg;
  const CData c = root->brn_coinc__DOT__u_tracker__DOT__u_control__DOT__copy_c_reg;
  return (((a & b) | (b & c) | (a & c)) >> bit & 1) != 0;
}

// A trigger only for the fill pattern and the particle pattern 0x0B in bank 0, and
// for no pattern in bank 1, whose windows are shorter. A tracker that takes another
// pattern, bank or window then loses its trigger, and one that takes the other
// parity moves it.
constexpr int kParticlePattern = 0x0B;

Tables field_tables() {
  Tables tables = uniform_tables(10, [](int pattern) {
    return pattern == 0x01 || pattern == kParticlePattern ? kRuleClassify : kRuleNone;
  });
  for (int layer = 0; layer < kLayers; ++layer) tables.window[1][layer] = 3;
  for (int pattern = 0; pattern < 64; ++pattern) tables.set_rule(1, pattern, kRuleNone);
  return tables;
}

// F1 and F2 in one tick and layer 3 in the next, pattern 0x0B
void tracker_particle(Bench& bench, uint32_t time, int bank, int parity) {
  bench.trigger(time, {0, 8}, bank, parity);
  bench.trigger(time + 1, {13}, bank, parity);
}

}  // namespace

// ---- Directed cases ---------------------------------------------------------------

TEST_CASE(same_tick_one_event) {
  Bench bench;
  bench.configure(0, uniform_tables(10, physics_rule));
  bench.trigger(bench.now() + 20, {0, 8, 12});
  bench.drain();
  REQUIRE(bench.events.size() == 1);
  CHECK_EQ(bench.events[0].data.members, 0x1101);
  CHECK_EQ(bench.events[0].data.pattern, 0x07);
  CHECK_EQ(bench.fate_count(kCntNocoinc), 0);
  bench.compare_model();
}

TEST_CASE(next_tick_joins) {
  Bench bench;
  bench.configure(0, uniform_tables(10, physics_rule));
  const uint32_t start = bench.now() + 20;
  bench.trigger(start, {0});
  bench.trigger(start + 1, {9});
  bench.trigger(start + 100, {12});
  bench.trigger(start + 101, {1});
  bench.trigger(start + 102, {6});
  bench.trigger(start + 200, {2});
  bench.trigger(start + 201, {14});
  bench.drain();
  REQUIRE(bench.events.size() == 2);
  std::set<uint16_t> members;
  for (const SeenEvent& event : bench.events) members.insert(event.data.members);
  CHECK(members.count(uint16_t(0x0201)) == 1);
  CHECK(members.count(uint16_t(0x1042)) == 1);
  CHECK_EQ(bench.fate_count(kCntVeto), 1);
  CHECK_EQ(bench.fate_count(kCntNocoinc), 0);
  bench.compare_model();
}

TEST_CASE(window_edges) {
  const int joiner[kLayers] = {0, 6, 12, 13, 14, 15};
  for (int bank = 0; bank < 2; ++bank) {
    Bench bench;
    Tables tables = uniform_tables(0, [](int) { return kRuleClassify; });
    for (int layer = 0; layer < kLayers; ++layer) tables.window[bank][layer] = uint16_t(3 + 2 * layer);
    // Bank 0 tries layers 0 to 4 against an AC2 opener, bank 1 layer 5 against F1
    const int opener = bank == 0 ? 15 : 0;
    tables.window[bank][layer_of(opener)] = 40;
    bench.configure(bank, tables);

    uint32_t time = bench.now() + 20;
    int expected_events = 0;
    const int first = bank == 0 ? 0 : 5, last = bank == 0 ? 4 : 5;
    std::vector<std::pair<uint32_t, bool>> cases;
    for (int layer = first; layer <= last; ++layer) {
      const int window = 3 + 2 * layer;
      for (int delta = window - 1; delta <= window + 1; ++delta) {
        bench.trigger(time, {opener}, bank, bank);
        bench.trigger(time + uint32_t(delta), {joiner[layer]}, bank, bank);
        cases.push_back({time, delta <= window});
        expected_events += delta <= window ? 1 : 2;
        time += 100;
      }
    }
    bench.drain();
    CHECK_EQ(int(bench.events.size()), expected_events);
    for (const auto& [t0, joined] : cases) {
      int found = 0;
      for (const SeenEvent& event : bench.events)
        if (event.data.t0 == t0) found = __builtin_popcount(event.data.members);
      CHECK_EQ(found, joined ? 2 : 1);
    }
    bench.compare_model();
  }
}

TEST_CASE(rule_actions) {
  Bench bench;
  Tables tables = uniform_tables(8, [](int) { return kRuleNone; });
  const int patterns[4] = {0x05, 0x0A, 0x03, 0x04};
  for (int index = 0; index < 4; ++index) {
    tables.set_rule(0, patterns[index], index);
    tables.set_rule(1, patterns[index], (index + 1) % 4);
  }
  bench.configure(0, tables);
  bench.configure(1, tables);
  uint32_t time = bench.now() + 20;
  for (int bank = 0; bank < 2; ++bank) {
    bench.trigger(time, {0, 12}, bank, bank);
    bench.trigger(time + 40, {9, 13}, bank, bank);
    bench.trigger(time + 80, {2, 6}, bank, bank);
    bench.trigger(time + 120, {12}, bank, bank);
    time += 200;
  }
  bench.drain();
  CHECK_EQ(int(bench.events.size()), 2);
  CHECK_EQ(bench.fates[std::make_pair(0, kCntNocoinc)], 2);
  CHECK_EQ(bench.fates[std::make_pair(0, kCntVeto)], 1);
  CHECK_EQ(bench.fates[std::make_pair(1, kCntNocoinc)], 2);
  CHECK_EQ(bench.fates[std::make_pair(1, kCntVeto)], 1);
  CHECK_EQ(bench.created_count(0), 4);
  for (const SeenEvent& event : bench.events)
    CHECK_EQ(event.data.pattern, event.data.bank == 0 ? 0x0A : 0x05);
  bench.compare_model();
}

TEST_CASE(fate_order) {
  Bench bench;
  bench.set_usable(1);
  const Tables tables = uniform_tables(10, physics_rule);
  bench.configure(0, tables);
  bench.configure(1, tables);
  ResultSpec clean;
  ResultSpec pileup;
  pileup.pileup = true;
  ResultSpec settle;
  settle.settle = true;
  uint32_t time = bench.now() + 20;

  bench.trigger(time, {Trig{0, pileup}});  // veto before pile-up
  bench.trigger(time + 2, {Trig{14, clean}});
  time += 100;
  bench.trigger(time, {Trig{1, settle}});  // settle before veto
  bench.trigger(time + 2, {Trig{14, clean}});
  time += 100;
  bench.trigger(time, {Trig{0, pileup}, Trig{12, clean}});  // pile-up
  time += 100;
  bench.trigger(time, {0});  // double hit
  bench.trigger(time + 1, {13});
  bench.trigger(time + 4, {0});
  time += 100;
  bench.trigger(time, {Trig{0, settle}, Trig{12, pileup}});  // settle before pile-up
  time += 100;
  bench.trigger(time, {0, 12}, 1, 1);  // bank not usable, classify
  time += 100;
  bench.trigger(time, {2, 14}, 1, 1);  // bank not usable, veto
  time += 100;
  bench.trigger(time, {Trig{12, settle}});  // no coincidence despite settle
  time += 100;
  bench.trigger(time, {1, 13});  // clean
  bench.drain();

  CHECK_EQ(bench.fate_count(kCntVeto), 1);
  CHECK_EQ(bench.fate_count(kCntReload), 4);
  CHECK_EQ(bench.fate_count(kCntPileup), 2);
  CHECK_EQ(bench.fate_count(kCntNocoinc), 1);
  CHECK_EQ(int(bench.events.size()), 1);
  CHECK_EQ(bench.created_count(0), 8);
  CHECK_EQ(bench.fates[std::make_pair(1, kCntReload)], 2);
  bench.compare_model();
}

TEST_CASE(window_rollover) {
  Bench bench(0xFFFFFF00u);
  bench.configure(0, uniform_tables(10, [](int) { return kRuleClassify; }));
  const uint32_t start = 0xFFFFFFFAu;
  bench.trigger(start, {Trig{0, ResultSpec{5, 111}}});
  bench.trigger(start + 8, {Trig{12, ResultSpec{3, 222}}});
  // Crosses a 4096-tick boundary of the low time bits
  bench.trigger(0x00000FFCu, {Trig{1, ResultSpec{4, 333}}});
  bench.trigger(0x00001002u, {Trig{6, ResultSpec{9, 444}}});
  bench.drain(8000);
  REQUIRE(bench.events.size() == 2);
  for (const SeenEvent& event : bench.events) CHECK_EQ(__builtin_popcount(event.data.members), 2);
  bench.compare_model();
}

TEST_CASE(created_latency) {
  Bench bench;
  Tables tables = uniform_tables(0, [](int) { return kRuleClassify; });
  const uint16_t windows[kLayers] = {5, 9, 3, 2, 1, 0};
  for (int layer = 0; layer < kLayers; ++layer) tables.window[0][layer] = windows[layer];
  bench.configure(0, tables);
  const uint32_t start = bench.now() + 20;
  bench.trigger(start, {Trig{0, ResultSpec{2, 7}}});
  bench.trigger(start + 3, {Trig{12, ResultSpec{2, 8}}});
  bench.drain();
  REQUIRE(bench.events.size() == 1);
  REQUIRE(bench.created_ticks.size() == 1);
  CHECK_EQ(bench.created_ticks[0], start + 9 + kIngressLatency + kCreatedDelay);
  CHECK_EQ(bench.events[0].tick, start + 9 + kIngressLatency + kEventDelay);
  bench.compare_model();
}

TEST_CASE(oldest_event_wins) {
  Bench bench;
  Tables tables = uniform_tables(30, [](int) { return kRuleClassify; });
  tables.window[0][4] = 2;
  bench.configure(0, tables);
  bench.evt_ready = [] { return false; };
  // Slot 0 is held, so the older event below lands in slot 1
  const uint32_t start = bench.now() + 20;
  bench.trigger(start, {13});
  bench.run(80);
  const uint32_t older = bench.now() + 10;
  bench.trigger(older, {0});
  bench.run(13);
  // Free slot 0 again; the younger event takes it
  bool pulse = true;
  bench.evt_ready = [&pulse] { return pulse; };
  bench.run(1);
  pulse = false;
  bench.trigger(older + 5, {14});
  bench.trigger(older + 10, {1});
  bench.evt_ready = [] { return true; };
  bench.drain();
  REQUIRE(bench.events.size() == 3);
  for (const SeenEvent& event : bench.events) {
    if (event.data.t0 == older) CHECK_EQ(event.data.members, 0x0003);
    if (event.data.t0 == older + 5) CHECK_EQ(event.data.members, 0x4000);
  }
  bench.compare_model();
}

TEST_CASE(slots_full_tracker) {
  Bench bench;
  Tables tables = uniform_tables(10, [](int pattern) { return (pattern & 0x0F) ? kRuleClassify : kRuleNone; });
  tables.window[0][5] = 2;
  bench.configure(0, tables);
  bench.fate_ready = [] { return false; };
  fill_slots(bench);
  CHECK_EQ(bench.created_count(0), kSlots);

  // One particle, three triggers in two ticks: one dead-time trigger. It has
  // the other parity, so nothing but the tracker holds that parity.
  const uint32_t particle = bench.now() + 10;
  bench.trigger(particle, {0, 8}, 0, 1);
  bench.trigger(particle + 1, {13}, 0, 1);
  bench.trigger(particle + 5, {15}, 0, 1);  // outside the tracker's AC2 window: lost
  bench.run(60);
  CHECK_EQ(bench.created[std::make_pair(1, 1)], 1);
  CHECK_EQ(int(bench.dut->holds_parity), 1);

  // A lone anticoincidence hit opens the tracker and creates nothing
  bench.trigger(bench.now() + 10, {14});
  bench.run(60);
  CHECK_EQ(bench.created_count(1), 1);
  CHECK_EQ(bench.model.lost_triggers, 1);

  bench.evt_ready = [] { return true; };
  bench.fate_ready = [] { return true; };
  bench.drain();
  CHECK_EQ(int(bench.events.size()), kSlots);
  bench.compare_model();
}

// The tracker, its close record and the created pulse hold the parity without a gap
TEST_CASE(tracker_holds_parity) {
  for (int parity = 0; parity < 2; ++parity) {
    Bench bench;
    Tables tables = uniform_tables(10, [](int pattern) { return (pattern & 0x0F) ? kRuleClassify : kRuleNone; });
    tables.window[0][5] = 2;
    bench.configure(0, tables);
    bench.fate_ready = [] { return false; };
    fill_slots(bench, 0, 1 - parity);
    REQUIRE((bench.dut->holds_parity >> parity & 1) == 0);

    const uint32_t particle = bench.now() + 10;
    bench.trigger(particle, {0, 8}, 0, parity);
    bench.trigger(particle + 1, {13}, 0, parity);
    int rises = 0, high_ticks = 0;
    bool held = false, held_at_created = false;
    for (int index = 0; index < 80; ++index) {
      bench.step();
      const bool now_held = (bench.dut->holds_parity >> parity & 1) != 0;
      if (now_held && !held) ++rises;
      if (now_held) ++high_ticks;
      if (bench.dut->created_valid && bench.dut->created_parity == parity) held_at_created = now_held;
      held = now_held;
    }
    CHECK_EQ(bench.created[std::make_pair(parity, 1)], 1);
    CHECK(held_at_created);
    CHECK_EQ(rises, 1);
    CHECK_GT(high_ticks, 2);
    CHECK(!held);

    bench.evt_ready = [] { return true; };
    bench.fate_ready = [] { return true; };
    bench.drain();
    bench.compare_model();
  }
}

TEST_CASE(split_particle) {
  Bench bench;
  bench.configure(0, uniform_tables(10, [](int pattern) { return (pattern & 0x0F) ? kRuleClassify : kRuleNone; }));
  fill_slots(bench, 0, 1);
  REQUIRE(bench.dut->m_evt_valid);

  // First trigger finds no slot; a slot frees for the next tick; the second
  // trigger two ticks later must join the tracker, not the free slot.
  const uint32_t particle = bench.now() + 10;
  const uint32_t release_tick = particle + kIngressLatency + kSelectDelay;
  bench.evt_ready = [&bench, release_tick] { return bench.tick == release_tick; };
  bench.trigger(particle, {0});
  bench.trigger(particle + 2, {12});
  bench.run(60);
  CHECK_EQ(int(bench.events.size()), 1);
  CHECK_EQ(bench.created[std::make_pair(0, 1)], 1);
  CHECK_EQ(bench.created_count(0), kSlots);

  bench.evt_ready = [] { return true; };
  bench.drain();
  CHECK_EQ(int(bench.events.size()), kSlots);
  bench.compare_model();
}

TEST_CASE(tracker_reload_unusable_bank) {
  Bench bench;
  const Tables tables = uniform_tables(10, [](int pattern) { return (pattern & 0x0F) ? kRuleClassify : kRuleNone; });
  bench.configure(0, tables);
  bench.configure(1, tables);
  bench.set_usable(1);
  bench.fate_ready = [] { return false; };
  fill_slots(bench);
  bench.trigger(bench.now() + 10, {0, 12}, 1, 1);
  bench.run(60);
  CHECK_EQ(bench.created[std::make_pair(1, 0)], 1);
  CHECK_EQ(bench.created_count(1), 0);
  CHECK((bench.dut->holds_parity & 2) != 0);
  bench.reload_fates_not_slots = 1;
  bench.evt_ready = [] { return true; };
  bench.fate_ready = [] { return true; };
  bench.drain();
  CHECK_EQ(bench.fates[std::make_pair(1, kCntReload)], 1);
  bench.compare_model();
}

// A result 4096 ticks after a waiting member's trigger has equal low time bits
TEST_CASE(result_match_exact) {
  Bench bench;
  bench.configure(0, uniform_tables(10, physics_rule));
  const uint32_t start = bench.now() + 20;
  bench.trigger(start, {Trig{0, ResultSpec{5000, 1234}}, Trig{12, ResultSpec{3, 99}}});
  bench.trigger(start + 4096, {Trig{0, ResultSpec{2, 4321}}, Trig{8, ResultSpec{2, 77}}});
  bench.drain(12000);
  REQUIRE(bench.events.size() == 2);
  for (const SeenEvent& event : bench.events)
    CHECK_EQ(event.data.heights[0], event.data.t0 == start ? 1234 : 4321);
  bench.compare_model();
}

TEST_CASE(result_timeout) {
  Bench bench;
  bench.configure(0, uniform_tables(10, physics_rule));
  const uint32_t start = bench.now() + 20;
  ResultSpec withheld;
  withheld.send = false;
  bench.trigger(start, {Trig{0, ResultSpec{}}, Trig{12, withheld}});
  bench.run(2000);
  CHECK_EQ(bench.created_count(0), 0);
  CHECK((bench.dut->holds_parity & 1) != 0);
  bench.drain(16000);
  CHECK_EQ(bench.fate_count(kCntReload), 1);
  REQUIRE(bench.created_ticks.size() == 1);
  CHECK(int32_t(bench.created_ticks[0] - (start + kResultTimeout)) >= 0);
  bench.compare_model();
}

// ---- Tables and upsets --------------------------------------------------------------

TEST_CASE(table_ue) {
  Bench bench;
  const Tables tables = uniform_tables(10, physics_rule);
  bench.configure(0, tables);
  bench.configure(1, tables);
  auto* root = bench.dut->rootp;

  // Two flipped bits in rule word 0 of bank 0 (patterns 0 to 15)
  root->brn_coinc__DOT__u_tables__DOT__u_rule_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[0] ^= 0x3ull;
  bench.log_ready = [] { return false; };
  uint32_t time = bench.now() + 20;
  bench.trigger(time, {0, 12});  // pattern 5: word 0
  bench.trigger(time + 60, {1, 13});  // pattern 9: word 0
  bench.trigger(time + 120, {2, 6}, 1, 1);  // bank 1 is intact
  bench.run(200);
  bench.log_ready = [] { return true; };
  bench.drain();
  CHECK_EQ(bench.fates[std::make_pair(0, kCntReload)], 2);
  CHECK_EQ(int(bench.events.size()), 1);
  REQUIRE(bench.logs.size() == 1);
  CHECK_EQ(bench.logs[0].code, kEvTableUe);
  CHECK_EQ(bench.logs[0].argument, uint32_t(kTableRule));
  CHECK_EQ(bench.log_drops, 1);

  // Rewriting the word clears it
  bench.clear_observations();
  bench.configure(0, tables);
  bench.trigger(bench.now() + 20, {0, 12});
  bench.drain();
  CHECK_EQ(int(bench.events.size()), 1);
  CHECK(bench.logs.empty());

  // A bad window word of bank 1 ends bank 1 events as reload pause
  bench.clear_observations();
  root->brn_coinc__DOT__u_tables__DOT__u_window_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[8 + 2] ^= 0x5u;
  bench.run(40);
  time = bench.now() + 20;
  bench.trigger(time, {0, 12}, 1, 1);
  bench.trigger(time + 60, {1, 13}, 0, 0);
  bench.drain();
  CHECK_EQ(bench.fates[std::make_pair(1, kCntReload)], 1);
  CHECK_EQ(int(bench.events.size()), 1);
  REQUIRE(bench.logs.size() == 1);
  CHECK_EQ(bench.logs[0].argument, uint32_t(kTableWindow));
  bench.clear_observations();
  bench.configure(1, tables);
  bench.trigger(bench.now() + 20, {0, 12}, 1, 1);
  bench.drain();
  CHECK_EQ(int(bench.events.size()), 1);

  // A word that turns bad while an event is open taints that event as well
  bench.clear_observations();
  Tables wide = tables;
  for (int layer = 0; layer < kLayers; ++layer) wide.window[1][layer] = 60;
  bench.configure(1, wide);
  bench.trigger(bench.now() + 10, {0, 12}, 1, 1);
  bench.run(10 + kSelectDelay + 8);
  root->brn_coinc__DOT__u_tables__DOT__u_window_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[8 + 3] ^= 0x6u;
  bench.drain();
  CHECK_EQ(bench.fates[std::make_pair(1, kCntReload)], 1);
  CHECK(bench.events.empty());
  REQUIRE(bench.logs.size() == 1);
  CHECK_EQ(bench.logs[0].argument, uint32_t(kTableWindow));

  // Each bad word asked once for a reload of its bank: rule bank 0, then windows of bank 1
  CHECK_EQ(bench.param_ue_pulses[0], 1);
  CHECK_EQ(bench.param_ue_pulses[1], 2);
}

// A slot recovery planted in the tick of a rule lookup that reads a bad word gives two
// entries in one tick, and so do slots recovering together. Every entry that is not
// kept must reach the drop count.
TEST_CASE(log_drops_same_tick) {
  Bench bench;
  const Tables tables = uniform_tables(10, physics_rule);
  bench.configure(0, tables);
  auto* root = bench.dut->rootp;
  auto* spare_slot = root->__PVT__brn_coinc__DOT__g_slot__BRA__15__KET____DOT__u_slot;
  root->brn_coinc__DOT__u_tables__DOT__u_rule_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[0] ^= 0x3ull;

  // Plants the recovery once the lookup of the next event is seen in the coming tick
  auto recover_with_lookup = [&](int channel) {
    bench.trigger(bench.now() + 20, {channel, channel + 12});
    bench.run_until([&] { return root->brn_coinc__DOT__rule_ue_event != 0; }, 2000, "rule lookup");
    REQUIRE((root->brn_coinc__DOT__slot_free >> 15 & 1) == 1);
    spare_slot->state_reg = 7;
    bench.dut->eval();
    REQUIRE(root->brn_coinc__DOT__recover_event != 0);
    REQUIRE(root->brn_coinc__DOT__rule_ue_event != 0);
    bench.step();
  };

  // Port taken: an entry waits, both new entries are lost
  bench.log_ready = [] { return false; };
  spare_slot->state_reg = 7;
  bench.run(4);
  REQUIRE(bench.dut->m_log_valid == 1);
  recover_with_lookup(0);
  bench.run(20);
  CHECK_EQ(bench.log_drops, 2);
  bench.log_ready = [] { return true; };
  bench.drain();
  REQUIRE(bench.logs.size() == 1);
  CHECK_EQ(bench.logs[0].code, kEvFsmRecover);
  CHECK_EQ(bench.log_drops, 2);

  // Port free: the recovery is kept and the lookup entry lost
  bench.clear_observations();
  recover_with_lookup(1);
  bench.drain();
  REQUIRE(bench.logs.size() == 1);
  CHECK_EQ(bench.logs[0].code, kEvFsmRecover);
  CHECK_EQ(bench.logs[0].argument, 7u);
  CHECK_EQ(bench.log_drops, 1);

  // Three slots recovering in one tick raise three entries: one kept, two lost
  bench.clear_observations();
  REQUIRE((root->brn_coinc__DOT__slot_free >> 13) == 0x7);
  root->__PVT__brn_coinc__DOT__g_slot__BRA__13__KET____DOT__u_slot->state_reg = 7;
  root->__PVT__brn_coinc__DOT__g_slot__BRA__14__KET____DOT__u_slot->state_reg = 7;
  spare_slot->state_reg = 7;
  bench.drain();
  REQUIRE(bench.logs.size() == 1);
  CHECK_EQ(bench.logs[0].code, kEvFsmRecover);
  CHECK_EQ(bench.log_drops, 2);
}

// Every word of the client, single and double errors, holes, and error counts
TEST_CASE(scrub_client) {
  Bench bench;
  const Tables tables = uniform_tables(10, physics_rule);
  bench.configure(0, tables);
  bench.configure(1, tables);
  auto* root = bench.dut->rootp;
  auto& window = root->brn_coinc__DOT__u_tables__DOT__u_window_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem;
  auto& rule = root->brn_coinc__DOT__u_tables__DOT__u_rule_ram__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem;
  bench.run(40);

  // A single error in a window word the refresh reads, a double error in an unused
  // window word of bank 1, and a single error in a rule word of bank 1
  const auto clean_window = window[4];
  const auto clean_rule = rule[4 + 1];
  window[4] ^= 1u << 7;
  window[8 + 7] ^= 0x11u;
  rule[4 + 1] ^= 1ull << 20;
  bench.run(40);
  CHECK_EQ(bench.fn_corrected, uint64_t(1));
  CHECK_EQ(bench.fn_uncorrectable, uint64_t(0));
  // The refresh read that counted the window word also wrote it back
  CHECK(window[4] == clean_window);

  std::vector<uint32_t> addresses;
  for (uint32_t addr = 0; addr < 24; ++addr) addresses.push_back(addr);
  addresses.push_back(24);
  addresses.push_back(4095);
  for (uint32_t addr : addresses) {
    bench.scrub_valid = true;
    bench.scrub_addr = addr;
    int waited = 0;
    while (bench.scrub_valid) {
      bench.step();
      REQUIRE(++waited < 40);
    }
    bench.step();
  }
  bench.run(40);
  REQUIRE(bench.scrub_taken.size() == addresses.size());
  REQUIRE(bench.scrub_responses.size() == addresses.size());
  for (size_t index = 0; index < addresses.size(); ++index) {
    const int addr = int(addresses[index]);
    CHECK_EQ(bench.scrub_responses[index].first, bench.scrub_taken[index] + 2);
    const int corrected = (addr == 16 + 5);
    const int uncorrectable = (addr == 8 + 7);
    CHECK_EQ(bench.scrub_responses[index].second, corrected + 2 * uncorrectable);
  }
  CHECK(window[4] == clean_window);
  CHECK(rule[4 + 1] == clean_rule);
  CHECK_EQ(bench.fn_corrected, uint64_t(1));
  CHECK_EQ(bench.param_ue_pulses[0], 0);
  CHECK_EQ(bench.param_ue_pulses[1], 1);

  // Traffic is unaffected
  bench.new_phase();
  const uint32_t time = bench.now() + 20;
  bench.trigger(time, {0, 12});
  bench.trigger(time + 60, {2, 6}, 1, 1);
  bench.drain();
  CHECK_EQ(int(bench.events.size()), 2);
  bench.compare_model();
}

TEST_CASE(fsm_recover) {
  Bench bench;
  bench.configure(0, uniform_tables(10, [](int) { return kRuleClassify; }));
  auto* root = bench.dut->rootp;
  root->__PVT__brn_coinc__DOT__g_slot__BRA__5__KET____DOT__u_slot->state_reg = 7;
  bench.run(5);
  REQUIRE(bench.logs.size() == 1);
  CHECK_EQ(bench.logs[0].code, kEvFsmRecover);
  CHECK_EQ(bench.logs[0].argument, 7u);
  CHECK_EQ(int(bench.dut->holds_parity), 0);
  // All 16 slots still take events
  bench.new_phase();
  fill_slots(bench);
  CHECK_EQ(bench.created_count(0), kSlots);
  bench.evt_ready = [] { return true; };
  bench.drain();
  CHECK_EQ(int(bench.events.size()), kSlots);
  bench.compare_model();
}

// An upset that moves a waiting slot into LOOKUP leaves it there without a decision. The
// slot goes back to WAIT, logs FSM_RECOVER and is closed once its results are in, so the
// event gets exactly one outcome and both halves drain.
TEST_CASE(lookup_lost_recovers) {
  Bench bench;
  bench.configure(0, uniform_tables(10, physics_rule));
  auto* root = bench.dut->rootp;
  auto* slot = root->__PVT__brn_coinc__DOT__g_slot__BRA__0__KET____DOT__u_slot;
  bench.trigger(bench.now() + 20, {0, 12}, 0, 0, ResultSpec{300});
  bench.run_until([&] { return slot->state_reg == 2; }, 2000, "slot waiting for results");
  bench.run(20);
  REQUIRE(slot->state_reg == 2);
  slot->state_reg = 3;
  bench.drain();
  REQUIRE(bench.logs.size() == 1);
  CHECK_EQ(bench.logs[0].code, kEvFsmRecover);
  CHECK_EQ(bench.logs[0].argument, 7u);
  CHECK_EQ(int(bench.dut->holds_parity), 0);
  CHECK_EQ(int(bench.events.size()), 1);
  bench.compare_model();
}

// One slot-number bit of the close pipeline is flipped in every tick in which a slot waits
// for its decision. Every event must still leave once with its own fate, and no slot may
// lose its lookup.
TEST_CASE(close_slot_upsets) {
  auto& rng = brn::rng();
  Bench bench;
  const Tables tables = random_tables(rng, 24);
  bench.configure(0, tables);
  bench.configure(1, tables);
  auto* root = bench.dut->rootp;
  Traffic traffic;
  traffic.particle_rate = 0.06;
  Generator generator(bench, rng, traffic);
  bench.evt_ready = random_ready(rng, 0.8);
  bench.fate_ready = random_ready(rng, 0.8);

  int flips = 0;
  for (int index = 0; index < 12000; ++index) {
    generator.run(1);
    if (!slot_in_lookup(root)) continue;
    flip_close_slot(root, rng);
    ++flips;
  }
  generator.finish();
  bench.evt_ready = [] { return true; };
  bench.fate_ready = [] { return true; };
  bench.drain();

  const int fates = bench.fates_without_event();
  std::printf("  close_slot_upsets: %d flips, %zu events, %d fates\n", flips, bench.events.size(), fates);
  CHECK_GT(flips, 500);
  CHECK_GT(int(bench.events.size()) + fates, 250);
  int recovers = 0;
  for (const SeenLog& log : bench.logs)
    if (log.code == kEvFsmRecover) ++recovers;
  CHECK_EQ(recovers, 0);
  CHECK_EQ(int(bench.dut->holds_parity), 0);
  bench.compare_model();
}

// One bit of one copy of an output register is flipped in every tick, first under random
// traffic with backpressure, then in the tracker reload counts while they drain. Every
// event and fate must still leave once, each fate in its own counter.
TEST_CASE(output_register_upsets) {
  auto& rng = brn::rng();
  Bench bench;
  const Tables tables = random_tables(rng, 24);
  bench.configure(0, tables);
  bench.configure(1, tables);
  auto* root = bench.dut->rootp;
  Traffic traffic;
  traffic.particle_rate = 0.06;
  Generator generator(bench, rng, traffic);
  bench.evt_ready = random_ready(rng, 0.4);
  bench.fate_ready = random_ready(rng, 0.4);
  for (int index = 0; index < 12000; ++index) {
    generator.run(1);
    flip_output_register(root, rng);
  }
  generator.finish();
  bench.drain();
  const int fates = bench.fates_without_event();
  std::printf("  output_register_upsets: %zu events, %d fates\n", bench.events.size(), fates);
  CHECK_GT(int(bench.events.size()) + fates, 250);
  CHECK_EQ(int(bench.dut->holds_parity), 0);
  bench.compare_model();

  // Four tracker triggers of a bank that is not usable wait as reload fates of parity 1
  bench.new_phase();
  bench.configure(0, uniform_tables(10, [](int pattern) { return (pattern & 0x0F) ? kRuleClassify : kRuleNone; }));
  bench.configure(1, uniform_tables(10, [](int pattern) { return (pattern & 0x0F) ? kRuleClassify : kRuleNone; }));
  bench.set_usable(1);
  bench.fate_ready = [] { return false; };
  fill_slots(bench);
  for (int index = 0; index < 4; ++index) bench.trigger(bench.now() + 10 + uint32_t(40 * index), {0, 12}, 1, 1);
  bench.run(220);
  CHECK_EQ(int(root->brn_coinc__DOT__reload_count_flat >> 4), 4);
  bench.reload_fates_not_slots = 4;
  bench.evt_ready = random_ready(rng, 0.3);
  bench.fate_ready = random_ready(rng, 0.3);
  for (int index = 0; index < 200; ++index) {
    flip_reload_count(root, rng);
    bench.step();
  }
  bench.evt_ready = [] { return true; };
  bench.fate_ready = [] { return true; };
  bench.drain();
  CHECK_EQ(bench.fates[std::make_pair(1, kCntReload)], 4);
  CHECK_EQ(int(bench.dut->holds_parity), 0);
  bench.compare_model();
}

// With every slot held, particles of both parities go to the tracker while one bit of one
// copy of its control flags is flipped in every tick. Each particle must make exactly one
// dead-time trigger in its own half.
TEST_CASE(tracker_control_upsets) {
  auto& rng = brn::rng();
  Bench bench;
  bench.configure(0, uniform_tables(10, [](int pattern) { return (pattern & 0x0F) ? kRuleClassify : kRuleNone; }));
  auto* root = bench.dut->rootp;
  fill_slots(bench);
  const uint32_t start = bench.now() + 10;
  for (int index = 0; index < 12; ++index)
    bench.trigger(start + uint32_t(30 * index), {0, 12}, 0, index % 2);
  for (int index = 0; index < 12 * 30 + 60; ++index) {
    flip_tracker_control(root, rng);
    bench.step();
  }
  CHECK_EQ(bench.created[std::make_pair(0, 1)], 6);
  CHECK_EQ(bench.created[std::make_pair(1, 1)], 6);
  bench.evt_ready = [] { return true; };
  bench.drain();
  CHECK_EQ(int(bench.events.size()), kSlots);
  CHECK_EQ(int(bench.dut->holds_parity), 0);
  bench.compare_model();
}

// With every slot held, twelve particles of both parities and a lone AC hit after each
// go through the tracker. One bit or every bit of one copy of the tracker fields is
// upset in every tick in which the tracker is open, or of a close rule index in every
// tick. Each particle must make exactly one dead-time trigger in its own half.
TEST_CASE(tracker_field_upsets) {
  auto& rng = brn::rng();
  for (const Spread spread : {Spread::kOneBit, Spread::kAllBits}) {
    for (const bool fields : {true, false}) {
      Bench bench;
      const Tables tables = field_tables();
      bench.configure(0, tables);
      bench.configure(1, tables);
      auto* root = bench.dut->rootp;
      fill_slots(bench);

      const uint32_t start = bench.now() + 10;
      for (int index = 0; index < 12; ++index) {
        tracker_particle(bench, start + uint32_t(30 * index), 0, index % 2);
        bench.trigger(start + uint32_t(30 * index + 15), {14}, 0, index % 2);
      }
      int flips = 0, open_ticks = 0;
      for (int index = 0; index < 12 * 30 + 60; ++index) {
        const bool open = tracker_flag(root, 2);
        open_ticks += open;
        if (fields && open) {
          upset_tracker_fields(root, rng, spread);
          ++flips;
        } else if (!fields) {
          upset_close_index(root, rng, spread);
          ++flips;
        }
        bench.step();
      }
      std::printf("  tracker_field_upsets: %s, %s, %d flips, tracker open %d ticks\n",
                  fields ? "fields" : "close index", spread == Spread::kOneBit ? "one bit" : "all bits", flips,
                  open_ticks);
      CHECK_GE(open_ticks, 12 * 20);
      CHECK_GE(flips, 12 * 20);
      CHECK_EQ(bench.created[std::make_pair(0, 1)], 6);
      CHECK_EQ(bench.created[std::make_pair(1, 1)], 6);
      CHECK_EQ(bench.created_count(0), kSlots);
      CHECK_EQ(bench.model.lost_triggers, 0);
      bench.evt_ready = [] { return true; };
      bench.drain();
      CHECK_EQ(int(bench.events.size()), kSlots);
      CHECK_EQ(int(bench.dut->holds_parity), 0);
      bench.compare_model();
    }
  }
}

// Twelve tracker triggers of a bank that is not usable wait as reload fates and take
// the room, so the record of the next tracker trigger, of bank 0, waits. One bit or
// every bit of one copy of the record is upset in every tick of that wait. The record
// must still end as one dead-time trigger of parity 0 once the fates drain.
TEST_CASE(tracker_record_upsets) {
  auto& rng = brn::rng();
  for (const Spread spread : {Spread::kOneBit, Spread::kAllBits}) {
    Bench bench;
    Tables tables = field_tables();
    for (int pattern = 0; pattern < 64; ++pattern)
      tables.set_rule(1, pattern, pattern == kParticlePattern ? kRuleClassify : kRuleNone);
    bench.configure(0, tables);
    bench.configure(1, tables);
    bench.set_usable(1);
    auto* root = bench.dut->rootp;
    bench.fate_ready = [] { return false; };
    fill_slots(bench);

    const uint32_t start = bench.now() + 10;
    for (int index = 0; index < 12; ++index) tracker_particle(bench, start + uint32_t(30 * index), 1, 1);
    bench.run(12 * 30 + 40);
    REQUIRE(int(root->brn_coinc__DOT__reload_count_flat >> 4) == 12);

    tracker_particle(bench, bench.now() + 10, 0, 0);
    bench.run(30);
    REQUIRE(tracker_flag(root, 1));
    for (int index = 0; index < 200; ++index) {
      upset_tracker_record(root, rng, spread);
      bench.step();
    }
    CHECK(tracker_flag(root, 1));
    CHECK_EQ(bench.created_count(1), 0);

    bench.reload_fates_not_slots = 12;
    bench.evt_ready = [] { return true; };
    bench.fate_ready = [] { return true; };
    bench.drain();
    CHECK_EQ(bench.fates[std::make_pair(1, kCntReload)], 12);
    CHECK_EQ(bench.created[std::make_pair(1, 0)], 12);
    CHECK_EQ(bench.created[std::make_pair(0, 1)], 1);
    CHECK_EQ(int(bench.events.size()), kSlots);
    CHECK_EQ(int(bench.dut->holds_parity), 0);
    bench.compare_model();
  }
}

// One bit or every bit of one copy of a close rule index is upset in every tick of
// 9,000 ticks of random traffic, whose last 6,000 ticks stall the outputs and overflow
// the slots. Every event and fate must
// leave once with the fate the model gives it.
TEST_CASE(close_index_upsets) {
  auto& rng = brn::rng();
  for (const Spread spread : {Spread::kOneBit, Spread::kAllBits}) {
    Bench bench;
    const Tables tables = random_tables(rng, 24);
    bench.configure(0, tables);
    bench.configure(1, tables);
    auto* root = bench.dut->rootp;
    Traffic traffic;
    traffic.particle_rate = 0.06;
    Generator generator(bench, rng, traffic);
    bench.evt_ready = random_ready(rng, 0.6);
    bench.fate_ready = random_ready(rng, 0.6);
    for (int index = 0; index < 9000; ++index) {
      if (index == 3000) {
        bench.evt_ready = random_ready(rng, 0.01);
        bench.fate_ready = random_ready(rng, 0.02);
      }
      generator.run(1);
      upset_close_index(root, rng, spread);
    }
    generator.finish();
    bench.evt_ready = [] { return true; };
    bench.fate_ready = [] { return true; };
    bench.drain();
    const int fates = bench.fates_without_event();
    std::printf("  close_index_upsets: %s, %zu events, %d fates, %d dead-time triggers\n",
                spread == Spread::kOneBit ? "one bit" : "all bits", bench.events.size(), fates,
                bench.created_count(1));
    CHECK_GT(int(bench.events.size()) + fates, 150);
    CHECK_GT(bench.created_count(1), 5);
    CHECK_EQ(int(bench.dut->holds_parity), 0);
    bench.compare_model();
  }
}

// An upset in the age order can make a cycle among waiting slots, in which each one
// is beaten by another. The oldest-first grant then falls back to the lowest slot, so
// every event still leaves and the slots are freed.
TEST_CASE(age_order_cycle_drains) {
  Bench bench;
  bench.configure(0, uniform_tables(10, [](int) { return kRuleClassify; }));
  auto* root = bench.dut->rootp;
  bench.evt_ready = [] { return false; };
  const uint32_t start = bench.now() + 10;
  for (int index = 0; index < 4; ++index)
    bench.trigger(start + uint32_t(20 * index), {0}, 0, 0, ResultSpec{2, uint16_t(100 + index)});
  bench.run(20 * 4 + 80);
  REQUIRE(bench.dut->m_evt_valid == 1);
  REQUIRE(root->brn_coinc__DOT__u_out__DOT__evt_slot == 0x1);

  // Slots 1, 2 and 3 wait behind the presented slot 0. Slot 3 is made older than slot 1,
  // while slot 1 stays older than 2 and 2 older than 3.
  root->brn_coinc__DOT__u_alloc__DOT__g_row__BRA__1__KET____DOT__g_column__BRA__3__KET____DOT__g_pair__DOT__older_reg = 0;
  bench.evt_ready = [] { return true; };
  bench.drain();
  CHECK_EQ(int(bench.events.size()), 4);
  CHECK_EQ(int(bench.dut->holds_parity), 0);
  CHECK_EQ(int(root->brn_coinc__DOT__slot_free), 0xFFFF);
  bench.compare_model();

  // All 16 slots still take events
  bench.new_phase();
  fill_slots(bench);
  bench.evt_ready = [] { return true; };
  bench.drain();
  CHECK_EQ(int(bench.events.size()), kSlots);
  bench.compare_model();
}

// ---- Random traffic -----------------------------------------------------------------

TEST_CASE(random_traffic) {
  auto& rng = brn::rng();
  Bench bench{static_cast<uint32_t>(rng())};
  const Tables tables = random_tables(rng, 24);
  bench.configure(0, tables);
  bench.configure(1, tables);
  Generator generator(bench, rng, Traffic{});

  // Phases: free flow, light backpressure, stalls that fill the slots, bursts
  bench.evt_ready = random_ready(rng, 0.9);
  bench.fate_ready = random_ready(rng, 0.9);
  bench.log_ready = random_ready(rng, 0.5);
  generator.run(20000);
  bench.evt_ready = random_ready(rng, 0.3);
  bench.fate_ready = random_ready(rng, 0.4);
  generator.run(20000);
  bench.evt_ready = random_ready(rng, 0.01);
  bench.fate_ready = random_ready(rng, 0.02);
  generator.run(20000);
  bench.evt_ready = random_ready(rng, 0.6);
  bench.fate_ready = random_ready(rng, 0.6);
  Traffic burst;
  burst.particle_rate = 0.12;
  burst.max_delay = 400;
  Generator burst_generator(bench, rng, burst);
  burst_generator.bank = generator.bank;
  burst_generator.parity = generator.parity;
  generator.finish();
  burst_generator.run(20000);
  burst_generator.finish();
  bench.drain();

  std::printf("  random_traffic: %zu events, %d fates, %d dead-time, %d tracker triggers, %d lost\n",
              bench.events.size(), bench.fates_without_event(),
              bench.created_count(1), bench.model.tracker_triggers, bench.model.lost_triggers);
  CHECK_GT(bench.created_count(1), 10);
  CHECK_GT(bench.model.lost_triggers, 0);
  CHECK_GT(int(bench.events.size()), 200);
  bench.compare_model();
}

TEST_CASE(reset_mid_traffic) {
  auto& rng = brn::rng();
  Bench bench;
  const Tables tables = random_tables(rng, 16);
  bench.configure(0, tables);
  bench.configure(1, tables);
  bench.evt_ready = random_ready(rng, 0.5);
  bench.fate_ready = random_ready(rng, 0.5);
  Generator generator(bench, rng, Traffic{});
  generator.run(5000);

  // Reset with events held, then a trigger and a write in the first tick after it
  CHECK(bench.dut->holds_parity != 0);
  bench.reset(3);
  bench.clear_observations();
  CHECK_EQ(int(bench.dut->holds_parity), 0);
  CHECK_EQ(int(bench.dut->init_done), 0);
  bench.trigger(bench.now(), {0, 12}, 1, 0);
  bench.cfg_write(1, kTableWindow, 2, 7);
  bench.model.tables = Tables{};
  bench.step();
  CHECK_EQ(int(bench.dut->cfg_wr_ready), 0);
  bench.run_until_init();
  bench.drain();
  CHECK_EQ(bench.fate_count(kCntNocoinc), 1);
  CHECK(bench.events.empty());
  bench.compare_model();

  // After the configuration is written again, traffic runs as before
  bench.new_phase();
  bench.configure(0, tables);
  bench.configure(1, tables);
  Generator after(bench, rng, Traffic{});
  after.run(8000);
  after.finish();
  bench.drain();
  CHECK_GT(int(bench.events.size()), 20);
  bench.compare_model();
}

TEST_CASE(cfg_other_bank_during_traffic) {
  auto& rng = brn::rng();
  Bench bench;
  const Tables first = random_tables(rng, 20);
  bench.configure(0, first);
  bench.configure(1, first);
  bench.evt_ready = random_ready(rng, 0.8);
  bench.fate_ready = random_ready(rng, 0.8);

  // Bank 0 traffic while bank 1 is rewritten over and over
  Traffic traffic;
  traffic.only_bank = 0;
  Generator generator(bench, rng, traffic);
  Tables second = first;
  for (int round = 0; round < 20; ++round) {
    Tables fresh = random_tables(rng, 30);
    for (int layer = 0; layer < kLayers; ++layer) {
      second.window[1][layer] = fresh.window[1][layer];
      bench.cfg_write(1, kTableWindow, layer, fresh.window[1][layer]);
    }
    for (int word = 0; word < 4; ++word) {
      second.rule[1][word] = fresh.rule[1][word];
      bench.cfg_write(1, kTableRule, word, fresh.rule[1][word]);
    }
    bench.cfg_write(1, kTableWindow, 6 + (round & 1), uint32_t(rng()));  // reserved word
    bench.cfg_write(1, kTableRule, 200, uint32_t(rng()));                // past the table end
    generator.run(500);
  }
  generator.finish();
  bench.drain();
  bench.compare_model();

  // Then bank 1 traffic on the last tables written
  bench.new_phase();
  for (int layer = 0; layer < kLayers; ++layer) bench.model.tables.window[1][layer] = second.window[1][layer];
  for (int word = 0; word < 4; ++word) bench.model.tables.rule[1][word] = second.rule[1][word];
  traffic.only_bank = 1;
  Generator later(bench, rng, traffic);
  later.run(6000);
  later.finish();
  bench.drain();
  CHECK_GT(int(bench.events.size()) + bench.fate_count(kCntNocoinc), 20);
  bench.compare_model();
}

int main(int argc, char** argv) { return brn::run(argc, argv); }
