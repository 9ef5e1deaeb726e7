// ============================================================================
// coinc_bench.h : drivers, monitors and scoreboard for brn_coinc
// ============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vbrn_coinc.h"
#include "coinc_model.h"
#include "test_runner.h"

namespace coinc {

// ---- Timing of the unit as its specification section gives it ----------------

constexpr int kIngressLatency = 4;   // trigger of time t is on the port at local tick t + 4
constexpr int kSelectDelay    = 2;   // the select stage sees a group two ticks after the port
constexpr int kCreatedDelay   = 6;   // created pulse at t0 + Wmax + latency + 6 at the earliest
constexpr int kEventDelay     = 7;   // event valid one tick after its created pulse
constexpr int kResultDelay    = 7;   // event valid 7 ticks after its last result at the port
constexpr uint32_t kResultTimeout = 12288;

constexpr int kTableWindow = 2;
constexpr int kTableRule   = 3;
constexpr int kEvTableUe   = 0x41;
constexpr int kEvFsmRecover = 0x05;

// ---- Stimulus ---------------------------------------------------------------------

struct ResultSpec {
  int delay       = 8;
  uint16_t height = 1000;
  bool pileup     = false;
  bool settle     = false;
  bool send       = true;
};

struct Trig {
  int channel;
  ResultSpec result;
};

struct Group {
  uint32_t time = 0;
  int slot      = 0;
  int bank      = 0;
  int parity    = 0;
  std::vector<Trig> trigs;
};

struct PendingResult {
  int channel;
  uint32_t time;
  int bank, parity;
  Result value;
};

struct CfgWrite {
  int bank, table, addr;
  uint32_t data;
};

struct SeenEvent {
  EventData data;
  uint64_t cycle;
  uint32_t tick;
};

struct SeenLog {
  int code;
  uint32_t argument;
  uint64_t cycle;
};

// ---- Bench ------------------------------------------------------------------------

class Bench {
 public:
  std::shared_ptr<VerilatedContext> context;
  std::unique_ptr<Vbrn_coinc> dut;
  Model model;

  uint64_t cycle = 0;
  uint32_t tick  = 0;
  bool in_reset  = false;
  int usable_bits = 3;

  std::function<bool()> evt_ready  = [] { return true; };
  std::function<bool()> fate_ready = [] { return true; };
  std::function<bool()> log_ready  = [] { return true; };

  // Observations since the last clear
  std::vector<SeenEvent> events;
  std::map<std::pair<int, int>, int> fates;
  std::map<std::pair<int, int>, int> created;
  std::vector<uint32_t> created_ticks;
  std::vector<SeenLog> logs;
  int log_drops = 0;
  int reload_fates_not_slots = 0;  // tracker reload fates, which free no slot
  int check_event_timing = 1;

  explicit Bench(uint32_t tick_base = 1000) {
    context = brn::make_context();
    context->errorLimit(1000000);
    dut = std::make_unique<Vbrn_coinc>(context.get());
    tick = tick_base;
    dut->clk = 0;
    idle_inputs();
    reset(4);
    run_until_init();
  }

  ~Bench() {
    dut->final();
    brn::write_coverage(*context);
  }

  // Trigger time on the port in the current tick
  uint32_t now() const { return tick - kIngressLatency; }

  // ---- Stimulus API ----------------------------------------------------------

  void trigger(uint32_t time, const std::vector<Trig>& trigs, int bank = 0, int parity = 0) {
    const uint32_t ahead = time - now();
    if (ahead >= 0x80000000u) throw std::runtime_error("trigger scheduled in the past");
    const uint64_t port_cycle = cycle + ahead;
    Group& group = schedule_[port_cycle];
    if (group.trigs.empty()) {
      group.time = time;
      group.bank = bank;
      group.parity = parity;
      group.slot = trigs.front().channel % 4;
    }
    for (const Trig& trig : trigs) {
      if (trig.channel % 4 != group.slot) throw std::runtime_error("channels of one tick need one slot");
      for (const Trig& other : group.trigs)
        if (other.channel / 4 == trig.channel / 4) throw std::runtime_error("two triggers on one lane");
      group.trigs.push_back(trig);
    }
  }

  void trigger(uint32_t time, std::initializer_list<int> channels, int bank = 0, int parity = 0,
               ResultSpec result = ResultSpec{}) {
    std::vector<Trig> trigs;
    for (int channel : channels) trigs.push_back({channel, result});
    trigger(time, trigs, bank, parity);
  }

  void cfg_write(int bank, int table, int addr, uint32_t data) { cfg_queue_.push_back({bank, table, addr, data}); }

  // Writes a bank's tables and waits until the window copy has them
  void configure(int bank, const Tables& tables) {
    for (int layer = 0; layer < 8; ++layer)
      cfg_write(bank, kTableWindow, layer, layer < kLayers ? tables.window[bank][layer] : 0);
    for (int word = 0; word < 4; ++word) cfg_write(bank, kTableRule, word, tables.rule[bank][word]);
    for (int layer = 0; layer < kLayers; ++layer) model.tables.window[bank][layer] = tables.window[bank][layer];
    for (int word = 0; word < 4; ++word) model.tables.rule[bank][word] = tables.rule[bank][word];
    run_until([&] { return cfg_queue_.empty(); }, 1000, "configuration writes");
    run(48);
  }

  void set_usable(int bits) {
    usable_bits = bits;
    model.usable[0] = bits & 1;
    model.usable[1] = (bits >> 1) & 1;
  }

  // ---- Clocking --------------------------------------------------------------

  // Scrub client, driven by the tests; responses are {tick, corrected + 2 uncorrectable}
  bool scrub_valid = false;
  uint32_t scrub_addr = 0;
  std::vector<uint64_t> scrub_taken;
  std::vector<std::pair<uint64_t, int>> scrub_responses;
  uint64_t fn_corrected = 0;
  uint64_t fn_uncorrectable = 0;
  int param_ue_pulses[2] = {0, 0};

  void observe_scrub() {
    if (scrub_valid && dut->s_scrub_ready) {
      scrub_taken.push_back(cycle);
      scrub_valid = false;
    }
    if (dut->scrub_rsp_valid)
      scrub_responses.push_back({cycle, dut->scrub_rsp_corrected + 2 * dut->scrub_rsp_uncorrectable});
    else if (dut->scrub_rsp_corrected || dut->scrub_rsp_uncorrectable)
      FAIL_CHECK("scrub flag without a response in cycle " << cycle);
    fn_corrected += dut->fn_corrected;
    fn_uncorrectable += dut->fn_uncorrectable;
    for (int bank = 0; bank < 2; ++bank)
      if ((dut->param_ue >> bank) & 1) ++param_ue_pulses[bank];
  }

  void step() {
    drive();
    dut->s_scrub_valid = scrub_valid && !in_reset;
    dut->s_scrub_addr = scrub_addr;
    dut->clk = 0;
    dut->eval();
    if (!in_reset) select_stage();
    observe();
    if (!in_reset) observe_scrub();
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    ++cycle;
    ++tick;
    if (context->errorCount() != errors_seen_) {
      errors_seen_ = context->errorCount();
      FAIL_CHECK("assertion failed in cycle " << cycle - 1);
    }
  }

  void run(int cycles) {
    for (int index = 0; index < cycles; ++index) step();
  }

  void run_until(const std::function<bool()>& done, int budget, const char* what) {
    for (int index = 0; index < budget; ++index) {
      if (done()) return;
      step();
    }
    FAIL_CHECK("timed out waiting for " << what);
    throw brn::TestAbort();
  }

  void reset(int cycles) {
    in_reset = true;
    dut->rst_n = 0;
    schedule_.clear();
    select_queue_.clear();
    for (auto& lane : lanes_) lane.clear();
    cfg_queue_.clear();
    run(cycles);
    in_reset = false;
    model.reset();
  }

  void run_until_init() {
    run_until([&] { return dut->init_done != 0; }, 200, "init_done");
  }

  bool quiet() const {
    bool pending = !schedule_.empty() || !select_queue_.empty() || !cfg_queue_.empty();
    for (const auto& lane : lanes_) pending = pending || !lane.empty();
    return !pending && dut->holds_parity == 0 && !dut->m_evt_valid && !dut->m_fate_valid &&
           !dut->created_valid;
  }

  // Runs until every event has left and nothing is held for a while
  void drain(int budget = 30000) {
    int calm = 0;
    for (int index = 0; index < budget; ++index) {
      calm = quiet() ? calm + 1 : 0;
      if (calm > 40) return;
      step();
    }
    FAIL_CHECK("unit did not drain within " << budget << " ticks");
  }

  // Starts a new comparison once the unit has drained
  void new_phase() {
    CHECK_EQ(model.live, 0);
    model.reset();
    clear_observations();
  }

  void clear_observations() {
    events.clear();
    fates.clear();
    created.clear();
    created_ticks.clear();
    logs.clear();
    log_drops = 0;
  }

  // ---- Scoreboard ------------------------------------------------------------

  void compare(const Outcome& expected) {
    std::multiset<EventData> seen;
    for (const SeenEvent& event : events) seen.insert(event.data);
    CHECK_EQ(seen.size(), expected.events.size());
    int shown = 0;
    for (const EventData& event : expected.events)
      if (seen.count(event) != expected.events.count(event) && shown++ < 4)
        FAIL_CHECK("expected event " << describe(event) << " seen " << seen.count(event) << " times");
    for (const EventData& event : seen)
      if (expected.events.count(event) == 0 && shown++ < 8) FAIL_CHECK("unexpected event " << describe(event));
    check_maps("fate", fates, expected.fates);
    check_maps("created", created, expected.created);

    // Conservation at the port
    int triggers = 0, left = int(events.size());
    for (const auto& [key, count] : created)
      if (key.second == 0) triggers += count;
    for (const auto& [key, count] : fates)
      if (key.second != kCntNocoinc) left += count;
    CHECK_EQ(triggers, left);
  }

  void compare_model() { compare(model.outcome()); }

  int fate_count(int index) const {
    int total = 0;
    for (const auto& [key, count] : fates)
      if (key.second == index) total += count;
    return total;
  }

  // Fates that end a trigger without an event: veto, pile-up, reload pause, no coincidence
  int fates_without_event() const {
    return fate_count(kCntVeto) + fate_count(kCntPileup) + fate_count(kCntReload) + fate_count(kCntNocoinc);
  }

  int created_count(int deadtime) const {
    int total = 0;
    for (const auto& [key, count] : created)
      if (key.second == deadtime) total += count;
    return total;
  }

 private:
  std::map<uint64_t, Group> schedule_;
  std::map<uint64_t, Group> select_queue_;
  std::multimap<uint64_t, PendingResult> lanes_[4];
  std::deque<CfgWrite> cfg_queue_;
  std::map<std::pair<int, uint32_t>, uint32_t> result_ticks_;
  uint64_t errors_seen_ = 0;

  static void check_maps(const char* what, const std::map<std::pair<int, int>, int>& seen,
                         const std::map<std::pair<int, int>, int>& expected) {
    std::map<std::pair<int, int>, int> keys = seen;
    for (const auto& [key, count] : expected) keys[key] += 0;
    for (const auto& [key, unused] : keys) {
      const int got = seen.count(key) ? seen.at(key) : 0;
      const int want = expected.count(key) ? expected.at(key) : 0;
      if (got != want)
        FAIL_CHECK(what << " (parity " << key.first << ", " << key.second << "): seen " << got << ", expected "
                        << want);
      else
        brn::note_check();
    }
  }

  void idle_inputs() {
    dut->rst_n = 0;
    dut->local_tick = 0;
    dut->bank_usable = 3;
    dut->cfg_wr_valid = 0;
    dut->cfg_wr_bank = 0;
    dut->cfg_wr_table = 0;
    dut->cfg_wr_addr = 0;
    dut->cfg_wr_data = 0;
    dut->trig_valid = 0;
    dut->trig_slot = 0;
    dut->trig_tag = 0;
    dut->pk_valid = 0;
    dut->pk_channel = 0;
    for (int word = 0; word < 5; ++word) dut->pk_tag[word] = 0;
    dut->pk_height = 0;
    dut->pk_pileup = 0;
    dut->pk_settle = 0;
    dut->m_evt_ready = 0;
    dut->m_fate_ready = 0;
    dut->m_log_ready = 0;
  }

  static uint64_t tag_of(uint32_t time, int bank, int parity) {
    return uint64_t(time) | (uint64_t(parity & 1) << 32) | (uint64_t(bank & 1) << 33);
  }

  void drive() {
    dut->rst_n = in_reset ? 0 : 1;
    dut->local_tick = tick;
    dut->bank_usable = uint8_t(usable_bits);

    // Triggers of this tick
    dut->trig_valid = 0;
    auto group = schedule_.find(cycle);
    if (group != schedule_.end() && !in_reset) {
      const Group& tick_group = group->second;
      unsigned lanes = 0;
      for (const Trig& trig : tick_group.trigs) {
        lanes |= 1u << (trig.channel / 4);
        if (trig.result.send) {
          const PendingResult pending{trig.channel, tick_group.time, tick_group.bank, tick_group.parity,
                                      Result{trig.result.height, trig.result.pileup, trig.result.settle}};
          lanes_[trig.channel / 4].insert({cycle + uint64_t(std::max(1, trig.result.delay)), pending});
          model.result(trig.channel, tick_group.time, pending.value);
        }
      }
      dut->trig_valid = uint8_t(lanes);
      dut->trig_slot = uint8_t(tick_group.slot);
      dut->trig_tag = tag_of(tick_group.time, tick_group.bank, tick_group.parity);
      select_queue_[cycle + kSelectDelay] = tick_group;
      schedule_.erase(group);
    } else {
      dut->trig_slot = uint8_t(cycle & 3);
      dut->trig_tag = tag_of(now(), 0, 0);
    }

    // One result a lane, oldest first
    dut->pk_valid = 0;
    dut->pk_pileup = 0;
    dut->pk_settle = 0;
    uint16_t channels = 0;
    uint64_t heights = 0;
    for (int word = 0; word < 5; ++word) dut->pk_tag[word] = 0;
    for (int lane = 0; lane < 4; ++lane) {
      auto& queue = lanes_[lane];
      if (queue.empty() || queue.begin()->first > cycle || in_reset) continue;
      const PendingResult result = queue.begin()->second;
      queue.erase(queue.begin());
      dut->pk_valid |= uint8_t(1u << lane);
      channels |= uint16_t((result.channel & 15) << (4 * lane));
      heights |= uint64_t(result.value.height) << (16 * lane);
      if (result.value.pileup) dut->pk_pileup |= uint8_t(1u << lane);
      if (result.value.settle) dut->pk_settle |= uint8_t(1u << lane);
      const uint64_t tag = tag_of(result.time, result.bank, result.parity);
      for (int bit = 0; bit < 34; ++bit)
        if (tag >> bit & 1) dut->pk_tag[(34 * lane + bit) / 32] |= 1u << ((34 * lane + bit) % 32);
      result_ticks_[{result.channel, result.time}] = tick;
    }
    dut->pk_channel = channels;
    dut->pk_height = heights;

    // Configuration writes
    dut->cfg_wr_valid = 0;
    if (!cfg_queue_.empty()) {
      const CfgWrite& write = cfg_queue_.front();
      dut->cfg_wr_valid = 1;
      dut->cfg_wr_bank = uint8_t(write.bank);
      dut->cfg_wr_table = uint8_t(write.table);
      dut->cfg_wr_addr = uint16_t(write.addr);
      dut->cfg_wr_data = write.data;
    }

    dut->m_evt_ready = evt_ready() ? 1 : 0;
    dut->m_fate_ready = fate_ready() ? 1 : 0;
    dut->m_log_ready = log_ready() ? 1 : 0;
  }

  void select_stage() {
    auto group = select_queue_.find(cycle);
    if (group == select_queue_.end()) return;
    std::vector<int> channels;
    for (const Trig& trig : group->second.trigs) channels.push_back(trig.channel);
    model.group(group->second.time, group->second.bank, group->second.parity, channels);
    select_queue_.erase(group);
  }

  static uint32_t field(const VlWide<10>& data, int low, int width) {
    uint32_t value = 0;
    for (int bit = 0; bit < width; ++bit)
      if (data[(low + bit) / 32] >> ((low + bit) % 32) & 1) value |= 1u << bit;
    return value;
  }

  void observe() {
    if (in_reset) return;
    if (!cfg_queue_.empty() && dut->cfg_wr_valid && dut->cfg_wr_ready) cfg_queue_.pop_front();

    if (dut->m_evt_valid && dut->m_evt_ready) {
      SeenEvent seen;
      seen.data.t0 = field(dut->m_evt_data, 0, 32);
      seen.data.parity = int(field(dut->m_evt_data, 32, 1));
      seen.data.bank = int(field(dut->m_evt_data, 33, 1));
      seen.data.members = uint16_t(field(dut->m_evt_data, 34, 16));
      seen.data.pattern = int(field(dut->m_evt_data, 50, 6));
      for (int channel = 0; channel < kChannels; ++channel)
        seen.data.heights[size_t(channel)] = uint16_t(field(dut->m_evt_data, 56 + 16 * channel, 16));
      seen.data.double_hit = field(dut->m_evt_data, 312, 1) != 0;
      seen.cycle = cycle;
      seen.tick = tick;
      events.push_back(seen);
      model.slot_released();
      if (check_event_timing) check_timing(seen);
    }

    if (dut->m_fate_valid && dut->m_fate_ready) {
      const int parity = dut->m_fate_data >> 6 & 1;
      const int index = dut->m_fate_data & 63;
      ++fates[{parity, index}];
      if (index == kCntReload && reload_fates_not_slots > 0) --reload_fates_not_slots;
      else model.slot_released();
    }

    if (dut->created_valid) {
      ++created[{dut->created_parity, dut->created_deadtime}];
      created_ticks.push_back(tick);
    }

    if (dut->m_log_valid && dut->m_log_ready)
      logs.push_back({int(dut->m_log_data >> 24), dut->m_log_data & 0xFFFFFF, cycle});
    if (dut->log_drop_pulse) ++log_drops;
  }

  // An event may not leave before its windows closed and its last result came
  void check_timing(const SeenEvent& seen) {
    const Model::Event* event = model.find_event(seen.data.t0, seen.data.bank);
    if (event == nullptr) return;
    uint32_t earliest = event->t0 + uint32_t(event->wmax + kIngressLatency + kEventDelay);
    for (int channel = 0; channel < kChannels; ++channel) {
      if (!(event->members >> channel & 1)) continue;
      auto found = result_ticks_.find({channel, event->member_time[size_t(channel)]});
      if (found == result_ticks_.end()) continue;
      const uint32_t after_result = found->second + kResultDelay;
      if (int32_t(after_result - earliest) > 0) earliest = after_result;
    }
    if (int32_t(seen.tick - earliest) < 0)
      FAIL_CHECK("event " << describe(seen.data) << " left at tick " << seen.tick << ", before " << earliest);
    else
      brn::note_check();
  }
};

// ---- Table helpers ----------------------------------------------------------------

inline Tables uniform_tables(int window, std::function<int(int)> action) {
  Tables tables;
  for (int bank = 0; bank < 2; ++bank) {
    for (int layer = 0; layer < kLayers; ++layer) tables.window[bank][layer] = uint16_t(window);
    for (int pattern = 0; pattern < 64; ++pattern) tables.set_rule(bank, pattern, action(pattern));
  }
  return tables;
}

inline int popcount6(int pattern) { return __builtin_popcount(unsigned(pattern) & 63u); }

// Classify two or more layers, veto any pattern with an anticoincidence hit
// together with another layer, nothing for one layer alone.
inline int physics_rule(int pattern) {
  if (popcount6(pattern) < 2) return kRuleNone;
  if (pattern & 0x30) return kRuleVeto;
  return kRuleClassify;
}

}  // namespace coinc
