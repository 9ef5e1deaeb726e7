// ============================================================================
// tb_bnn.cpp : classifier unit testbench against the reference model
// ============================================================================

#include <algorithm>
#include <bitset>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "Vbrn_bnn.h"
#include "Vbrn_bnn___024root.h"
#include "bnn_model.h"
#include "test_runner.h"
#include "verilated.h"

using bnn_model::Network;
using bnn_model::Result;
using bnn_model::Row;

namespace {

// ---- Constants ----------------------------------------------------------------

constexpr int kTagW = 34;
constexpr int kRawW = 108;
constexpr int kTableClassifier = 6;
constexpr int kTableNetwork = 8;
constexpr int kLogWeightUe = 0x40;
constexpr int kLogTableUe = 0x41;
constexpr int kLogQueueUe = 0x42;
constexpr int kLogFsmRecover = 0x05;
constexpr int kLogAnomMissed = 0x43;
constexpr int kUnitCode = 4;
constexpr int kAnomUnitCode = 10;
constexpr int kActiveLsb = 526;
constexpr int kAnomResultDelay = 71;
constexpr int kAnomHoldTicks = 256;
constexpr uint64_t kInitBudget = 520;
constexpr double kTickNs = 15.625;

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

int sign_extend(uint64_t value, int width) {
  const int64_t shifted = static_cast<int64_t>(value << (64 - width));
  return static_cast<int>(shifted >> (64 - width));
}

// ---- Events ----------------------------------------------------------------------

enum class Expect { kClassify, kReload, kClassifyOrDeadtime, kClassifyOrReload, kLost, kAny };

struct Event {
  uint32_t id = 0;
  int bank = 0;
  int parity = 0;
  std::bitset<128> features;
  uint64_t raw_high[2] = {0, 0};  // raw bits 107:32, low 32 bits carry the id
  int table_ue = 0;
  Expect expect = Expect::kClassify;
  Result model;
  uint16_t margin = 0;
  int network = -1;
  bool classified = false;
  uint64_t accept_cycle = 0;

  // Anomaly link
  uint16_t active = 0xffff;
  bool anom_enable = false;
  int anom_threshold = 0;
  bool allow_missing = false;
  bool anom_started = false;
  bool anom_refused = false;
  int anom_pass = -1;
  uint64_t anom_start_cycle = 0;
  int anom_score = 0;
  bool anom_flag = false;
  bool anom_ue = false;
  bool anom_taken = false;
  uint64_t anom_take_cycle = 0;
  bool anom_used = false;
};

struct Fate {
  int parity;
  int index;
  bool anomalous;
};

// ---- Anomaly unit link model ----------------------------------------------------------

// The link side of brn_anom: one start offered per pass start tick, results in pass order
// through a two-entry buffer, cancels by number and the 256-tick drop. Delays and faults
// are set per start ordinal.
struct AnomResult {
  uint32_t ordinal;
  uint32_t event;
  int pass;
  int score;
  bool flag;
  bool uncorrectable;
  uint64_t due_cycle;
  uint64_t entry_cycle;
};

struct AnomLink;
AnomLink reset_link(const AnomLink& link);

struct AnomLink {
  // Settings
  int result_delay = kAnomResultDelay;
  double start_ready_rate = 1.0;
  int refuse_starts = 0;
  std::set<uint32_t> lost;
  std::set<uint32_t> uncorrectable;
  std::map<uint32_t, int> delay_of;
  std::map<uint32_t, int> pass_offset;

  // State
  uint32_t starts_taken = 0;
  uint64_t last_start_cycle = 0;
  bool reading = false;
  std::deque<AnomResult> pipeline;
  std::deque<AnomResult> buffer;
  std::vector<int> cancel_due;

  // Observations
  std::vector<std::pair<uint64_t, int>> cancels;
  std::vector<AnomResult> taken;
  int refused = 0;
  int aged_out = 0;
  int cancelled = 0;
  int bad_cancels = 0;

  bool start_ready(uint64_t now, std::mt19937_64& rng) {
    if (reading && now > last_start_cycle + 64) reading = false;
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    const bool room = pipeline.size() + buffer.size() < 2;
    return refuse_starts == 0 && room && !reading && unit(rng) < start_ready_rate;
  }

  int delay(uint32_t ordinal) const {
    auto found = delay_of.find(ordinal);
    return found == delay_of.end() ? result_delay : found->second;
  }

  // After the clock edge of tick now
  void advance(uint64_t now) {
    for (int pass : cancel_due) {
      bool hit = false;
      for (auto it = pipeline.begin(); it != pipeline.end();) {
        if (it->pass == pass) {
          it = pipeline.erase(it);
          hit = true;
          reading = false;
        } else {
          ++it;
        }
      }
      for (auto it = buffer.begin(); it != buffer.end();) {
        if (it->pass == pass) {
          it = buffer.erase(it);
          hit = true;
        } else {
          ++it;
        }
      }
      cancelled += hit;
      bad_cancels += !hit;
    }
    cancel_due.clear();
    for (auto it = buffer.begin(); it != buffer.end();) {
      if (now + 1 >= it->entry_cycle + kAnomHoldTicks) {
        it = buffer.erase(it);
        ++aged_out;
      } else {
        ++it;
      }
    }
    while (!pipeline.empty() && pipeline.front().due_cycle <= now + 1 && buffer.size() < 2) {
      AnomResult result = pipeline.front();
      pipeline.pop_front();
      result.entry_cycle = now + 1;
      if (!lost.count(result.ordinal)) buffer.push_back(result);
    }
  }
};

struct ReloadRequest {
  int bank;
  int region;
};

// A reset clears the state of the link and keeps its settings
AnomLink reset_link(const AnomLink& link) {
  AnomLink fresh = link;
  fresh.starts_taken = 0;
  fresh.reading = false;
  fresh.pipeline.clear();
  fresh.buffer.clear();
  fresh.cancel_due.clear();
  return fresh;
}

// ---- Bench ------------------------------------------------------------------------

class Bench {
 public:
  Bench() : context_(brn::make_context()), top_(new Vbrn_bnn(context_.get())) {
    context_->fatalOnError(false);
    root_ = top_->rootp;
    top_->clk_free = 0;
    top_->rst_n = 0;
    top_->gate_request = 1;
    top_->bank_usable = 3;
    top_->eval();
  }

  ~Bench() {
    top_->final();
    brn::write_coverage(*context_);
  }

  Vbrn_bnn* top() { return top_.get(); }
  Vbrn_bnn___024root* root() { return root_; }

  // ---- Channel settings --------------------------------------------------------
  double fate_ready_rate = 1.0;
  double cls_ready_rate = 1.0;
  double log_ready_rate = 1.0;
  double reload_ready_rate = 1.0;
  int send_gap_max = 0;
  uint64_t budget = 2000000;
  int auto_reload_delay = -1;  // answer every reload request as good after this many ticks
  bool probe_link_paths = false;  // every tick, check that no input reaches the anomaly link outputs

  // ---- Observations -------------------------------------------------------------
  std::vector<Fate> fates;
  std::vector<uint32_t> logs;
  std::vector<ReloadRequest> reloads;
  std::map<uint32_t, Event> events;
  std::vector<uint64_t> class_cycles;
  uint64_t network_select_cycles = 0;
  uint64_t feat_stall_run = 0;
  uint64_t feat_stall_max = 0;
  int log_drops = 0;
  int ue_pulses = 0;
  uint64_t link_probes = 0;
  AnomLink anom;
  std::vector<uint64_t> row0_cycles;
  std::vector<uint64_t> ue_pulse_cycles;
  int anom_report_next = -1;  // {from_pass, bank, row[5:0]}
  bool anom_recover_next = false;

  // Unit clock gate request, and the edges that passed the gate
  bool gate_open = true;
  uint64_t unit_edges = 0;

  void reset(int cycles = 4) {
    top_->rst_n = 0;
    for (int i = 0; i < cycles; ++i) {
      cycle();
      check_reset_outputs();
    }
    top_->rst_n = 1;
  }

  void check_reset_outputs() {
    top_->eval();
    CHECK_EQ(static_cast<int>(top_->s_feat_ready), 0);
    CHECK_EQ(static_cast<int>(top_->m_fate_valid), 0);
    CHECK_EQ(static_cast<int>(top_->m_cls_valid), 0);
    CHECK_EQ(static_cast<int>(top_->m_log_valid), 0);
    CHECK_EQ(static_cast<int>(top_->reload_req_valid), 0);
    CHECK_EQ(static_cast<int>(top_->cfg_wr_ready), 0);
    CHECK_EQ(static_cast<int>(top_->init_done), 0);
  }

  void wait_init() {
    uint64_t waited = 0;
    while (!top_->init_done) {
      cycle();
      ++waited;
      REQUIRE(waited <= kInitBudget);
    }
  }

  // ---- Configuration writes ----------------------------------------------------
  struct CfgWrite {
    int bank;
    int table;
    int addr;
    uint32_t data;
  };
  std::deque<CfgWrite> cfg_queue;

  void write_row(int bank, int row, const Row& content) {
    for (int word = 0; word < 18; ++word) {
      uint32_t data = 0;
      if (word < 16) {
        for (int i = 0; i < 32; ++i)
          if (content.weights[32 * word + i]) data |= 1u << i;
      } else {
        const int pair = word - 16;
        data = content.thresholds[2 * pair] | (static_cast<uint32_t>(content.thresholds[2 * pair + 1]) << 16);
      }
      cfg_queue.push_back({bank, kTableNetwork, (row << 5) | word, data});
    }
  }

  void write_classifier(int bank, uint16_t margin, bool enable, bool anom_enable = false,
                        int anom_threshold = 0) {
    const uint32_t word = margin | (enable ? 0x10000u : 0u) | (anom_enable ? 0x20000u : 0u) |
                          (static_cast<uint32_t>(anom_threshold & 0xff) << 24) | 0x00fc0000u;
    cfg_queue.push_back({bank, kTableClassifier, 0, word});
    networks_[bank].anom_enable = anom_enable;
    networks_[bank].anom_threshold = static_cast<uint8_t>(anom_threshold);
    for (int word = 1; word < 4; ++word)
      cfg_queue.push_back({bank, kTableClassifier, word, 0xdeadbeef});
  }

  void load_network(int bank, const Network& net) {
    for (int r = 0; r < bnn_model::kRows; ++r) write_row(bank, r, net.rows[r]);
    write_classifier(bank, net.margin, net.enable, net.anom_enable, net.anom_threshold);
    networks_[bank] = net;
  }

  void finish_cfg() {
    uint64_t guard = 0;
    while (!cfg_queue.empty()) {
      cycle();
      REQUIRE(++guard < 200000);
    }
    // The last row still needs its port cycle
    for (int i = 0; i < 40; ++i) cycle();
  }

  Network& network(int bank) { return networks_[bank]; }

  // ---- Event traffic -----------------------------------------------------------
  std::deque<uint32_t> send_queue;

  Event make_event(int bank, std::mt19937_64& rng, Expect expect = Expect::kClassify) {
    Event ev;
    ev.id = next_id_++;
    ev.bank = bank;
    ev.parity = static_cast<int>(rng() & 1);
    for (int i = 0; i < 128; ++i) ev.features[i] = (rng() >> 7) & 1;
    ev.raw_high[0] = rng();
    ev.raw_high[1] = rng() & ((uint64_t{1} << (kRawW - 32 - 64)) - 1);
    ev.expect = expect;
    return ev;
  }

  // The model result is taken with the network of the bank at send time
  void send(Event ev) {
    ev.model = bnn_model::classify(networks_[ev.bank], ev.features);
    ev.margin = networks_[ev.bank].margin;
    ev.network = network_serial_[ev.bank];
    ev.anom_enable = networks_[ev.bank].anom_enable;
    ev.anom_threshold = networks_[ev.bank].anom_threshold;
    feature_ids_[ev.features.to_string()] = ev.id;
    events[ev.id] = ev;
    send_queue.push_back(ev.id);
  }

  void bump_network_serial(int bank, int serial) { network_serial_[bank] = serial; }

  // An anomaly report or recovery pulse for one tick
  void anom_report(bool from_pass, int bank, int row) {
    anom_report_next = (from_pass ? 0x80 : 0) | (bank << 6) | (row & 0x3f);
    cycle();
  }

  // ---- Reload answers ------------------------------------------------------------
  void reload_done(bool ok) {
    done_pending_ = true;
    done_ok_ = ok;
  }

  // ---- One clock ------------------------------------------------------------------
  void cycle() {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    auto& rng = brn::rng();

    top_->m_fate_ready = unit(rng) < fate_ready_rate;
    top_->m_cls_ready = unit(rng) < cls_ready_rate;
    top_->m_log_ready = unit(rng) < log_ready_rate;
    top_->reload_req_ready = unit(rng) < reload_ready_rate;

    if (!presenting_ && !send_queue.empty()) {
      if (gap_left_ > 0) {
        --gap_left_;
      } else {
        presenting_ = true;
        drive_event(events[send_queue.front()]);
      }
    }
    top_->s_feat_valid = presenting_;

    if (!cfg_queue.empty()) {
      const CfgWrite& write = cfg_queue.front();
      top_->cfg_wr_valid = 1;
      top_->cfg_wr_bank = write.bank;
      top_->cfg_wr_table = write.table;
      top_->cfg_wr_addr = write.addr;
      top_->cfg_wr_data = write.data;
    } else {
      top_->cfg_wr_valid = 0;
    }

    if (!auto_done_.empty() && auto_done_.front() <= cycle_) {
      auto_done_.pop_front();
      done_pending_ = true;
      done_ok_ = true;
    }
    top_->reload_done_valid = done_pending_;
    top_->reload_done_ok = done_ok_;
    done_pending_ = false;
    top_->s_scrub_valid = scrub_client >= 0 ? (1 << scrub_client) : 0;
    top_->s_scrub_addr = scrub_addr;
    top_->param_ue = param_ue_next;
    param_ue_next = 0;
    drive_anom();
    top_->gate_request = gate_open;

    // Nothing is taken or offered in a tick the closed gate swallows
    top_->eval();
    if (probe_link_paths) probe_link_outputs();
    if (gate_open) {
      observe();
      observe_anom();
    }

    top_->clk_free = 1;
    top_->eval();
    if (root_->brn_bnn__DOT__clk) ++unit_edges;
    top_->clk_free = 0;
    top_->eval();
    anom.advance(cycle_);
    ++cycle_;

    if (context_->gotError()) {
      FAIL_CHECK("assertion failed near cycle " << cycle_);
      context_->gotError(false);
    }
    if (cycle_ - start_cycle_ > budget) {
      throw brn::WatchdogExpired("watchdog: test exceeded its cycle budget");
    }
  }

  void run(uint64_t count) {
    for (uint64_t i = 0; i < count; ++i) cycle();
  }

  // Runs until every sent event has ended and the unit is idle
  void drain(uint64_t limit = 400000) {
    uint64_t guard = 0;
    int idle = 0;
    while (idle < 8) {
      cycle();
      const bool quiet = send_queue.empty() && !presenting_ && !top_->busy && cfg_queue.empty() &&
                         anom.pipeline.empty();
      idle = quiet ? idle + 1 : 0;
      REQUIRE(++guard < limit);
    }
  }

  void restart_budget() { start_cycle_ = cycle_; }
  uint64_t now() const { return cycle_; }

  // Drops the event on the link and the ones waiting, as a reset does
  void abort_traffic() {
    send_queue.clear();
    presenting_ = false;
    gap_left_ = 0;
  }

  // ---- End-of-test checks --------------------------------------------------------
  void check_outcomes() {
    std::map<std::tuple<int, int, bool>, int> expected;
    int accepted = 0;
    for (auto& item : events) {
      Event& ev = item.second;
      if (ev.accept_cycle == 0) continue;
      ++accepted;
      int index = -1;
      switch (ev.expect) {
        case Expect::kClassify:
          if (!ev.classified) FAIL_CHECK("event " << ev.id << " was not classified");
          index = bnn_model::fate_index(ev.model);
          break;
        case Expect::kReload:
          if (ev.classified) FAIL_CHECK("event " << ev.id << " was classified, expected reload");
          index = bnn_model::kCounterReload;
          break;
        case Expect::kClassifyOrDeadtime:
          index = ev.classified ? bnn_model::fate_index(ev.model) : bnn_model::kCounterDeadtime;
          break;
        case Expect::kClassifyOrReload:
          index = ev.classified ? bnn_model::fate_index(ev.model) : bnn_model::kCounterReload;
          break;
        case Expect::kLost:
        case Expect::kAny:
          break;
      }
      const bool anomalous = ev.classified && ev.anom_used && ev.anom_flag;
      if (index >= 0) ++expected[{ev.parity, index, anomalous}];
    }
    std::map<std::tuple<int, int, bool>, int> observed;
    for (const Fate& fate : fates) ++observed[{fate.parity, fate.index, fate.anomalous}];
    CHECK_GT(accepted, 0);
    for (const auto& item : expected) {
      const int seen = observed.count(item.first) ? observed[item.first] : 0;
      if (seen != item.second)
        FAIL_CHECK("fate parity " << std::get<0>(item.first) << " counter " << std::get<1>(item.first)
                                  << " anomalous " << std::get<2>(item.first) << ": expected "
                                  << item.second << ", seen " << seen);
    }
    for (const auto& item : observed) {
      if (!expected.count(item.first))
        FAIL_CHECK("unexpected fate parity " << std::get<0>(item.first) << " counter "
                                             << std::get<1>(item.first) << " anomalous "
                                             << std::get<2>(item.first) << " seen " << item.second);
    }
  }

  int count_anomalous_fates() const {
    int count = 0;
    for (const Fate& fate : fates) count += fate.anomalous;
    return count;
  }

  int count_logs(int code, int arg = -1) const {
    int count = 0;
    for (uint32_t entry : logs) {
      if (static_cast<int>(entry >> 24) == code && (arg < 0 || static_cast<int>(entry & 0xffffff) == arg))
        ++count;
    }
    return count;
  }

  int count_fates(int index) const {
    int count = 0;
    for (const Fate& fate : fates) count += (fate.index == index);
    return count;
  }

  // ---- Upsets -----------------------------------------------------------------------
  void flip_network_bit(int bank, int row, int bit) {
    auto& word = root_->brn_bnn__DOT__u_netmem__DOT__u_ram__DOT__mem[bank * 256 + row];
    word[bit / 32] ^= 1u << (bit % 32);
  }

  void flip_classifier_bit(int bank, int bit) {
    root_->brn_bnn__DOT__u_tables__DOT__u_classifier__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[bank] ^= 1u << bit;
  }

  void flip_queue_feature_bit(int slot, int bit) {
    auto& word = root_->brn_bnn__DOT__u_queue__DOT__u_features__DOT__u_ram__DOT__mem[slot];
    word[bit / 32] ^= 1u << (bit % 32);
  }

  void flip_queue_meta_bit(int slot, int bit) {
    auto& word = root_->brn_bnn__DOT__u_queue__DOT__u_meta_low__DOT__u_ram__DOT__mem[slot];
    word[bit / 32] ^= 1u << (bit % 32);
  }

  // ---- Scrub clients and parameter reports --------------------------------------------
  struct ScrubRecord {
    uint64_t cycle;
    int client;
    int addr;
    int corrected;
    int uncorrectable;
  };
  int scrub_client = -1;
  int scrub_addr = 0;
  int param_ue_next = 0;
  std::vector<ScrubRecord> scrub_taken;
  std::vector<ScrubRecord> scrub_responses;
  uint64_t fn_corrected[3] = {0, 0, 0};
  uint64_t fn_uncorrectable[3] = {0, 0, 0};

  // Offers one scrub request and waits until it is taken
  void scrub(int client, int addr) {
    scrub_client = client;
    scrub_addr = addr;
    int waited = 0;
    while (scrub_client >= 0) {
      cycle();
      REQUIRE(++waited < 100);
    }
  }

 private:
  bool cls_valid_before_ = false;
  uint64_t cls_offer_cycle_ = 0;

  void drive_event(const Event& ev) {
    for (int word = 0; word < 9; ++word) top_->s_feat_data[word] = 0;
    const uint64_t time = ev.id;
    put_bits(top_->s_feat_data, 0, time, 32);
    put_bits(top_->s_feat_data, 32, static_cast<uint64_t>(ev.parity), 1);
    put_bits(top_->s_feat_data, 33, static_cast<uint64_t>(ev.bank), 1);
    for (int i = 0; i < 128; ++i) put_bits(top_->s_feat_data, kTagW + i, ev.features[i], 1);
    const int raw_lsb = kTagW + 128;
    put_bits(top_->s_feat_data, raw_lsb, ev.id, 32);
    put_bits(top_->s_feat_data, raw_lsb + 32, ev.raw_high[0], 64);
    put_bits(top_->s_feat_data, raw_lsb + 96, ev.raw_high[1], kRawW - 96);
    put_bits(top_->s_feat_data, kActiveLsb, ev.active, 16);
    top_->s_feat_table_ue = ev.table_ue;
  }

  // ---- Anomaly side ------------------------------------------------------------------
  void drive_anom() {
    if (!top_->rst_n) anom = reset_link(anom);
    top_->m_anom_start_ready = anom.start_ready(cycle_, brn::rng());
    if (!anom.buffer.empty()) {
      const AnomResult& head = anom.buffer.front();
      const int offset = anom.pass_offset.count(head.ordinal) ? anom.pass_offset[head.ordinal] : 0;
      const int pass = (head.pass + offset) & 7;
      top_->s_anom_result_valid = 1;
      top_->s_anom_result_data = pass | (head.score << 3) | (head.flag ? 1 << 11 : 0) |
                                 (head.uncorrectable ? 1 << 12 : 0);
    } else {
      top_->s_anom_result_valid = 0;
      top_->s_anom_result_data = 0;
    }
    top_->anom_ue_valid = anom_report_next >= 0;
    const int report = std::max(anom_report_next, 0);
    top_->anom_ue_from_pass = (report >> 7) & 1;
    top_->anom_ue_bank = (report >> 6) & 1;
    top_->anom_ue_row = report & 0x3f;
    anom_report_next = -1;
    top_->anom_recover_pulse = anom_recover_next;
    anom_recover_next = false;
  }

  // Every input is set to other values between two clock edges, and the start, the cancel
  // and the result ready must not move: they leave registers.
  void probe_link_outputs() {
    if (!top_->rst_n) return;
    auto& rng = brn::rng();
    const uint8_t start_valid = top_->m_anom_start_valid;
    const auto start_data = top_->m_anom_start_data;
    const uint8_t cancel_valid = top_->anom_cancel_valid;
    const uint8_t cancel_pass = top_->anom_cancel_pass;
    const uint8_t result_ready = top_->s_anom_result_ready;

    auto& in = *top_;
    const auto saved_feat_data = in.s_feat_data;
    const uint8_t saved[] = {in.s_feat_valid, in.s_feat_table_ue, in.m_fate_ready, in.m_cls_ready,
                             in.m_anom_start_ready, in.s_anom_result_valid, in.anom_ue_valid,
                             in.anom_ue_from_pass, in.anom_ue_bank, in.anom_ue_row, in.anom_recover_pulse,
                             in.cfg_wr_valid, in.cfg_wr_bank, in.cfg_wr_table, in.bank_usable,
                             in.reload_req_ready, in.reload_done_valid, in.reload_done_ok, in.m_log_ready,
                             in.param_ue, in.s_scrub_valid, in.hk_snapshot_pulse};
    const uint16_t saved_result = in.s_anom_result_data;
    const uint16_t saved_cfg_addr = in.cfg_wr_addr;
    const uint32_t saved_cfg_data = in.cfg_wr_data;
    const uint16_t saved_scrub_addr = in.s_scrub_addr;

    for (int pattern = 0; pattern < 10; ++pattern) {
      // All bits inverted, one random pattern, then random patterns that offer a result
      // of each pass number
      auto value = [&](uint64_t old, int width) -> uint64_t {
        const uint64_t mask = (width >= 64) ? ~uint64_t{0} : ((uint64_t{1} << width) - 1);
        return (pattern == 0 ? ~old : rng()) & mask;
      };
      for (int word = 0; word < 17; ++word)
        in.s_feat_data[word] = static_cast<uint32_t>(value(saved_feat_data[word], 32));
      in.s_feat_data[16] &= 0x3fffffffu;
      in.s_feat_valid = value(saved[0], 1);
      in.s_feat_table_ue = value(saved[1], 2);
      in.m_fate_ready = value(saved[2], 1);
      in.m_cls_ready = value(saved[3], 1);
      in.m_anom_start_ready = value(saved[4], 1);
      in.s_anom_result_valid = value(saved[5], 1);
      in.anom_ue_valid = value(saved[6], 1);
      in.anom_ue_from_pass = value(saved[7], 1);
      in.anom_ue_bank = value(saved[8], 1);
      in.anom_ue_row = value(saved[9], 6);
      in.anom_recover_pulse = value(saved[10], 1);
      in.cfg_wr_valid = value(saved[11], 1);
      in.cfg_wr_bank = value(saved[12], 1);
      in.cfg_wr_table = value(saved[13], 4);
      in.bank_usable = value(saved[14], 2);
      in.reload_req_ready = value(saved[15], 1);
      in.reload_done_valid = value(saved[16], 1);
      in.reload_done_ok = value(saved[17], 1);
      in.m_log_ready = value(saved[18], 1);
      in.param_ue = value(saved[19], 2);
      in.s_scrub_valid = value(saved[20], 3);
      in.hk_snapshot_pulse = value(saved[21], 1);
      in.s_anom_result_data = value(saved_result, 13);
      in.cfg_wr_addr = value(saved_cfg_addr, 13);
      in.cfg_wr_data = static_cast<uint32_t>(value(saved_cfg_data, 32));
      in.s_scrub_addr = value(saved_scrub_addr, 12);
      if (pattern >= 2) {
        in.s_anom_result_valid = 1;
        in.s_anom_result_data = static_cast<uint16_t>((in.s_anom_result_data & ~7u) | (pattern - 2));
      }
      top_->eval();
      ++link_probes;
      if (top_->m_anom_start_valid != start_valid || top_->m_anom_start_data != start_data)
        FAIL_CHECK("an input reaches the anomaly start at cycle " << cycle_);
      if (top_->anom_cancel_valid != cancel_valid || (cancel_valid && top_->anom_cancel_pass != cancel_pass))
        FAIL_CHECK("an input reaches the anomaly cancel at cycle " << cycle_);
      if (top_->s_anom_result_ready != result_ready)
        FAIL_CHECK("an input reaches the anomaly result ready at cycle " << cycle_);
    }

    in.s_feat_data = saved_feat_data;
    in.s_feat_valid = saved[0];
    in.s_feat_table_ue = saved[1];
    in.m_fate_ready = saved[2];
    in.m_cls_ready = saved[3];
    in.m_anom_start_ready = saved[4];
    in.s_anom_result_valid = saved[5];
    in.anom_ue_valid = saved[6];
    in.anom_ue_from_pass = saved[7];
    in.anom_ue_bank = saved[8];
    in.anom_ue_row = saved[9];
    in.anom_recover_pulse = saved[10];
    in.cfg_wr_valid = saved[11];
    in.cfg_wr_bank = saved[12];
    in.cfg_wr_table = saved[13];
    in.bank_usable = saved[14];
    in.reload_req_ready = saved[15];
    in.reload_done_valid = saved[16];
    in.reload_done_ok = saved[17];
    in.m_log_ready = saved[18];
    in.param_ue = saved[19];
    in.s_scrub_valid = saved[20];
    in.hk_snapshot_pulse = saved[21];
    in.s_anom_result_data = saved_result;
    in.cfg_wr_addr = saved_cfg_addr;
    in.cfg_wr_data = saved_cfg_data;
    in.s_scrub_addr = saved_scrub_addr;
    top_->eval();
  }

  void observe_anom() {
    if (!top_->rst_n) return;
    if (top_->m_anom_start_valid) handle_anom_start();
    if (top_->s_anom_result_valid && top_->s_anom_result_ready) {
      const AnomResult result = anom.buffer.front();
      anom.buffer.pop_front();
      anom.taken.push_back(result);
      auto found = events.find(result.event);
      const bool own_number = (top_->s_anom_result_data & 7) == static_cast<uint32_t>(result.pass);
      if (found != events.end() && own_number) {
        found->second.anom_taken = true;
        found->second.anom_take_cycle = cycle_;
      }
    }
    if (top_->anom_cancel_valid) {
      anom.cancels.push_back({cycle_, top_->anom_cancel_pass});
      anom.cancel_due.push_back(top_->anom_cancel_pass);
    }
  }

  void handle_anom_start() {
    const auto& data = top_->m_anom_start_data;
    std::bitset<128> features;
    std::bitset<128> care;
    for (int i = 0; i < 128; ++i) {
      features[i] = get_bits(data, i, 1) != 0;
      care[i] = get_bits(data, 128 + i, 1) != 0;
    }
    const int bank = static_cast<int>(get_bits(data, 256, 1));
    const int pass = static_cast<int>(get_bits(data, 257, 3));
    const int threshold = static_cast<int>(get_bits(data, 260, 8));
    auto id = feature_ids_.find(features.to_string());
    if (id == feature_ids_.end()) {
      FAIL_CHECK("anomaly start with the features of no event at cycle " << cycle_);
      return;
    }
    Event& ev = events[id->second];
    if (!ev.anom_enable) FAIL_CHECK("anomaly start for event " << ev.id << " of a disabled bank");
    if (ev.anom_started || ev.anom_refused) FAIL_CHECK("second anomaly start for event " << ev.id);
    CHECK_EQ(bank, ev.bank);
    CHECK_EQ(threshold, ev.anom_threshold);
    CHECK_EQ(pass, static_cast<int>(anom.starts_taken & 7));
    if (care != bnn_model::care_mask(ev.active))
      FAIL_CHECK("event " << ev.id << ": care mask " << care << " for active " << ev.active);
    else
      brn::note_check();
    ev.anom_pass = pass;
    ev.anom_start_cycle = cycle_;

    if (!top_->m_anom_start_ready) {
      ev.anom_refused = true;
      ++anom.refused;
      if (anom.refuse_starts > 0) --anom.refuse_starts;
      return;
    }
    const uint32_t ordinal = anom.starts_taken++;
    ev.anom_started = true;
    ev.anom_score = std::uniform_int_distribution<int>(0, 128)(brn::rng());
    ev.anom_flag = ev.anom_score >= threshold;
    ev.anom_ue = anom.uncorrectable.count(ordinal) != 0;
    if (ev.anom_ue) {
      ev.anom_score = 0;
      ev.anom_flag = false;
    }
    anom.reading = true;
    anom.last_start_cycle = cycle_;
    anom.pipeline.push_back({ordinal, ev.id, pass, ev.anom_score, ev.anom_flag, ev.anom_ue,
                             cycle_ + anom.delay(ordinal), 0});
  }

  void observe() {
    // Outputs are defined from the first clock edge in reset on
    if (!top_->rst_n) return;
    if (top_->network_select) ++network_select_cycles;
    if (top_->log_drop_pulse) ++log_drops;
    if (top_->weight_ue_pulse) {
      ++ue_pulses;
      ue_pulse_cycles.push_back(cycle_);
    }
    if (root_->brn_bnn__DOT__dp_issue && root_->brn_bnn__DOT__dp_issue_row == 0) row0_cycles.push_back(cycle_);

    if (presenting_ && !top_->s_feat_ready && top_->init_done) {
      ++feat_stall_run;
      feat_stall_max = std::max(feat_stall_max, feat_stall_run);
    } else {
      feat_stall_run = 0;
    }

    if (presenting_ && top_->s_feat_ready) {
      events[send_queue.front()].accept_cycle = cycle_ + 1;
      send_queue.pop_front();
      presenting_ = false;
      gap_left_ = send_gap_max > 0
                      ? std::uniform_int_distribution<int>(0, send_gap_max)(brn::rng())
                      : 0;
    }

    if (top_->m_fate_valid && top_->m_fate_ready) {
      const int data = top_->m_fate_data;
      fates.push_back({(data >> 6) & 1, data & 0x3f, ((data >> 7) & 1) != 0});
    }

    if (top_->m_cls_valid && !cls_valid_before_) cls_offer_cycle_ = cycle_;
    cls_valid_before_ = top_->m_cls_valid;
    if (top_->m_cls_valid && top_->m_cls_ready) check_class_output();

    if (top_->m_log_valid && top_->m_log_ready) logs.push_back(top_->m_log_data);

    if (top_->reload_req_valid && top_->reload_req_ready) {
      reloads.push_back({top_->reload_req_bank, top_->reload_req_region});
      if (auto_reload_delay >= 0) auto_done_.push_back(cycle_ + 1 + auto_reload_delay);
    }

    if (!cfg_queue.empty() && top_->cfg_wr_ready) cfg_queue.pop_front();

    if (scrub_client >= 0 && ((top_->s_scrub_ready >> scrub_client) & 1)) {
      scrub_taken.push_back({cycle_, scrub_client, scrub_addr, 0, 0});
      scrub_client = -1;
    }
    if (top_->s_scrub_ready & ~top_->s_scrub_valid) FAIL_CHECK("scrub ready without a request at cycle " << cycle_);
    for (int client = 0; client < 3; ++client) {
      if ((top_->scrub_rsp_valid >> client) & 1)
        scrub_responses.push_back({cycle_, client, 0, int((top_->scrub_rsp_corrected >> client) & 1),
                                   int((top_->scrub_rsp_uncorrectable >> client) & 1)});
      fn_corrected[client] += (top_->fn_corrected >> (3 * client)) & 7;
      fn_uncorrectable[client] += (top_->fn_uncorrectable >> (3 * client)) & 7;
    }
  }

  void check_class_output() {
    const auto& data = top_->m_cls_data;
    const uint32_t id = static_cast<uint32_t>(get_bits(data, 76, 32));
    class_cycles.push_back(cycle_);
    auto found = events.find(id);
    if (found == events.end()) {
      FAIL_CHECK("class output for unknown event " << id);
      return;
    }
    Event& ev = found->second;
    if (ev.classified) FAIL_CHECK("event " << id << " classified twice");
    if (ev.expect == Expect::kReload || ev.expect == Expect::kLost)
      FAIL_CHECK("event " << id << " classified, expected no class");
    ev.classified = true;

    const uint64_t tag_time = get_bits(data, 0, 32);
    const int tag_parity = static_cast<int>(get_bits(data, 32, 1));
    const int tag_bank = static_cast<int>(get_bits(data, 33, 1));
    const bool ambiguous = get_bits(data, 34, 1) != 0;
    const int winner = static_cast<int>(get_bits(data, 35, 5));
    const int best = sign_extend(get_bits(data, 40, 18), 18);
    const int runner_up = sign_extend(get_bits(data, 58, 18), 18);
    const uint64_t raw_mid = get_bits(data, 76 + 32, 64);
    const uint64_t raw_top = get_bits(data, 76 + 96, kRawW - 96);
    const int score = static_cast<int>(get_bits(data, 440, 8));
    const bool anomalous = get_bits(data, 448, 1) != 0;

    // The record is handed on in the tick before it is first offered. A result taken with
    // the event's number at least one tick before that was used; a missing one leaves
    // score and flag at 0.
    if (ev.anom_enable && !ev.anom_started && !ev.anom_refused)
      FAIL_CHECK("event " << id << " classified without an anomaly start");
    ev.anom_used = ev.anom_taken && ev.anom_take_cycle + 2 <= cls_offer_cycle_;
    if (ev.anom_used && ev.anom_ue) FAIL_CHECK("event " << id << " classified after an uncorrectable anomaly result");
    if (ev.anom_started && !ev.anom_used && !ev.allow_missing)
      FAIL_CHECK("event " << id << " classified without its anomaly result");
    CHECK_EQ(score, ev.anom_used ? ev.anom_score : 0);
    CHECK_EQ(anomalous, ev.anom_used && ev.anom_flag);

    CHECK_EQ(tag_time, static_cast<uint64_t>(ev.id));
    CHECK_EQ(tag_parity, ev.parity);
    CHECK_EQ(tag_bank, ev.bank);
    CHECK_EQ(raw_mid, ev.raw_high[0]);
    CHECK_EQ(raw_top, ev.raw_high[1]);
    if (winner != ev.model.winner || best != ev.model.best || runner_up != ev.model.runner_up ||
        ambiguous != ev.model.ambiguous) {
      FAIL_CHECK("event " << id << ": class " << winner << " best " << best << " runner-up "
                          << runner_up << " ambiguous " << ambiguous << ", model " << ev.model.winner
                          << " " << ev.model.best << " " << ev.model.runner_up << " "
                          << ev.model.ambiguous);
    } else {
      brn::note_check();
    }
    rtl_results[id] = {winner, best, runner_up, ambiguous};
  }

 public:
  struct RtlResult {
    int winner;
    int best;
    int runner_up;
    bool ambiguous;
  };
  std::map<uint32_t, RtlResult> rtl_results;

 private:
  std::shared_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbrn_bnn> top_;
  Vbrn_bnn___024root* root_ = nullptr;
  uint64_t cycle_ = 0;
  uint64_t start_cycle_ = 0;
  bool presenting_ = false;
  int gap_left_ = 0;
  bool done_pending_ = false;
  bool done_ok_ = false;
  std::deque<uint64_t> auto_done_;
  uint32_t next_id_ = 1;
  Network networks_[2];
  int network_serial_[2] = {-1, -1};
  std::map<std::string, uint32_t> feature_ids_;
};

// Brings a bench out of reset with both banks loaded
void bring_up(Bench& bench, std::mt19937_64& rng, int serial0 = 0, int serial1 = 1) {
  bench.reset();
  bench.wait_init();
  bench.load_network(0, bnn_model::random_network(rng));
  bench.bump_network_serial(0, serial0);
  bench.load_network(1, bnn_model::random_network(rng));
  bench.bump_network_serial(1, serial1);
  bench.finish_cfg();
}

// ---- ONNX cross-check dump ---------------------------------------------------------

std::string hex_bits(const std::bitset<512>& bits, int width) {
  std::string text;
  for (int nibble = width / 4 - 1; nibble >= 0; --nibble) {
    int value = 0;
    for (int b = 3; b >= 0; --b) value = (value << 1) | (bits[4 * nibble + b] ? 1 : 0);
    text += "0123456789abcdef"[value];
  }
  return text;
}

void dump_cases(const std::string& path, const std::vector<Network>& nets, const Bench& bench) {
  FILE* file = std::fopen(path.c_str(), "w");
  if (!file) {
    FAIL_CHECK("cannot write " << path);
    return;
  }
  for (size_t n = 0; n < nets.size(); ++n) {
    std::fprintf(file, "network %zu %u\n", n, nets[n].margin);
    for (int r = 0; r < bnn_model::kRows; ++r) {
      const Row& row = nets[n].rows[r];
      std::fprintf(file, "row %d %s %04x %04x %04x %04x\n", r, hex_bits(row.weights, 512).c_str(),
                   row.thresholds[0], row.thresholds[1], row.thresholds[2], row.thresholds[3]);
    }
  }
  int written = 0;
  for (const auto& item : bench.events) {
    const Event& ev = item.second;
    auto found = bench.rtl_results.find(ev.id);
    if (found == bench.rtl_results.end() || ev.network < 0) continue;
    std::bitset<512> features;
    for (int i = 0; i < 128; ++i) features[i] = ev.features[i];
    std::fprintf(file, "event %d %s %d %d %d %d\n", ev.network, hex_bits(features, 128).c_str(),
                 found->second.winner, found->second.best, found->second.runner_up,
                 found->second.ambiguous ? 1 : 0);
    ++written;
  }
  std::fclose(file);
  CHECK_GT(written, 0);
  std::printf("  dumped %d events of %zu networks to %s\n", written, nets.size(), path.c_str());
}

// ---- Tests ------------------------------------------------------------------------------

// Init timing, an arrival held from the first tick after reset, and a zero network
TEST_CASE(init_and_first_tick) {
  Bench bench;
  auto& rng = brn::rng();
  bench.reset();

  // Zero-initialized tables have ENABLE = 0, so the first event ends as reload pause
  Event ev = bench.make_event(0, rng, Expect::kReload);
  bench.send(ev);
  uint64_t init_cycles = 0;
  while (!bench.top()->init_done) {
    bench.cycle();
    CHECK(!bench.top()->s_feat_ready || bench.top()->init_done);
    REQUIRE(++init_cycles <= kInitBudget);
  }
  std::printf("  initialization took %llu ticks\n", static_cast<unsigned long long>(init_cycles));
  CHECK_LE(init_cycles, kInitBudget);
  bench.drain();
  CHECK_GE(bench.events[ev.id].accept_cycle, init_cycles);
  CHECK_EQ(bench.network_select_cycles, 512u);
  bench.check_outcomes();
}

// Random networks in both banks against the model, with dumps for the ONNX check
TEST_CASE(random_networks) {
  Bench bench;
  auto& rng = brn::rng();
  bench.budget = 6000000;
  bench.fate_ready_rate = 0.7;
  bench.cls_ready_rate = 0.7;
  bench.send_gap_max = 400;
  bench.reset();
  bench.wait_init();

  std::vector<Network> nets;
  for (int round = 0; round < 6; ++round) {
    const int bank = round & 1;
    Network net = bnn_model::random_network(rng);
    if (round == 2) net.margin = 0;
    if (round == 3) net.margin = 40;
    nets.push_back(net);
    bench.drain();
    bench.load_network(bank, net);
    bench.bump_network_serial(bank, round);
    bench.finish_cfg();
    for (int i = 0; i < 120; ++i) {
      const int event_bank = (i % 5 == 4 && round > 0) ? !bank : bank;
      bench.send(bench.make_event(event_bank, rng));
    }
  }
  bench.drain();
  bench.check_outcomes();

  int ambiguous = 0;
  for (const auto& item : bench.events) ambiguous += item.second.model.ambiguous;
  std::printf("  %zu events, %d ambiguous by the model\n", bench.events.size(), ambiguous);
  CHECK_GT(ambiguous, 0);
  CHECK_LT(ambiguous, static_cast<int>(bench.events.size()));

  std::string path;
  if (brn::plusarg_value("dump", path)) {
    dump_cases(path, nets, bench);
  } else {
    FAIL_CHECK("no +dump=FILE given for the ONNX cross-check");
  }
}

// Equal scores and margins at the edge
TEST_CASE(ties_and_margins) {
  Bench bench;
  auto& rng = brn::rng();
  bench.reset();
  bench.wait_init();

  // Class weights alike, so every class has the same count and the offsets decide
  Network net = bnn_model::random_network(rng);
  for (int r = 128; r < 136; ++r) {
    for (int i = 0; i < 512; ++i) net.rows[r].weights[i] = net.rows[128].weights[i % 128];
  }
  struct Case {
    std::vector<std::pair<int, int>> offsets;  // class, offset; others get -50
    uint16_t margin;
  };
  const std::vector<Case> cases = {
      {{{5, 10}, {9, 10}}, 0},            // tie, margin 0: class 5, not ambiguous
      {{{5, 10}, {9, 10}}, 1},            // tie, margin 1: ambiguous
      {{{7, 13}, {2, 10}}, 3},            // gap equal to the margin: not ambiguous
      {{{7, 13}, {2, 10}}, 4},            // gap one below the margin: ambiguous
      {{{31, 20}, {0, 20}, {16, 20}}, 0}, // three-way tie: lowest class
      {{{0, -32768}, {1, -32768}}, 0},    // all low except the defaults
      {{{12, 32767}, {30, 32767}}, 65535},
      {{{3, -5}}, 2},
  };
  int serial = 100;
  for (const Case& item : cases) {
    for (int c = 0; c < 32; ++c) net.rows[128 + c / 4].thresholds[c % 4] = static_cast<uint16_t>(-50);
    for (const auto& offset : item.offsets)
      net.rows[128 + offset.first / 4].thresholds[offset.first % 4] = static_cast<uint16_t>(offset.second);
    net.margin = item.margin;
    bench.drain();
    bench.load_network(0, net);
    bench.bump_network_serial(0, serial++);
    bench.finish_cfg();
    for (int i = 0; i < 6; ++i) bench.send(bench.make_event(0, rng));
  }
  bench.drain();
  bench.check_outcomes();
  int ties = 0;
  for (const auto& item : bench.events) ties += (item.second.model.best == item.second.model.runner_up);
  CHECK_GE(ties, 12);
}

// Steady-state ticks per event with the queue never empty
TEST_CASE(throughput) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();

  // Latency of a lone event from its transfer to its class output
  Event lone = bench.make_event(0, rng);
  bench.send(lone);
  bench.drain();
  REQUIRE(bench.class_cycles.size() == 1u);
  const uint64_t latency = bench.class_cycles[0] - (bench.events[lone.id].accept_cycle - 1);
  std::printf("  lone event: class output %llu ticks after the transfer\n",
              static_cast<unsigned long long>(latency));
  CHECK_EQ(latency, 156u);
  bench.class_cycles.clear();

  const int total = 160;
  int sent = 0;
  for (; sent < 16; ++sent) bench.send(bench.make_event(0, rng));
  size_t seen = 0;
  uint64_t guard = 0;
  while (bench.class_cycles.size() < static_cast<size_t>(total)) {
    bench.cycle();
    while (seen < bench.class_cycles.size()) {
      ++seen;
      if (sent < total) {
        bench.send(bench.make_event(0, rng));
        ++sent;
      }
    }
    REQUIRE(++guard < 200000);
  }
  bench.drain();
  bench.check_outcomes();

  const auto& stamps = bench.class_cycles;
  const double span = static_cast<double>(stamps[total - 1] - stamps[20]);
  const double ticks = span / static_cast<double>(total - 21);
  const double rate = 1e9 / (ticks * kTickNs);
  std::printf("  classifier: %.2f ticks per event, %.0f events per second\n", ticks, rate);
  CHECK_LE(ticks, 146.0);
  CHECK_GE(rate, 438000.0);
  CHECK_EQ(bench.count_fates(bnn_model::kCounterDeadtime), 0);

  // Row 0 to row 0 in steady state, with every anomaly result taken
  const auto& rows = bench.row0_cycles;
  REQUIRE(rows.size() == static_cast<size_t>(total + 1));
  uint64_t gap_min = ~uint64_t{0};
  uint64_t gap_max = 0;
  for (size_t index = 21; index + 1 < rows.size(); ++index) {
    gap_min = std::min(gap_min, rows[index + 1] - rows[index]);
    gap_max = std::max(gap_max, rows[index + 1] - rows[index]);
  }
  std::printf("  row 0 to row 0: %llu to %llu ticks, %u anomaly starts, %zu results taken\n",
              static_cast<unsigned long long>(gap_min), static_cast<unsigned long long>(gap_max),
              bench.anom.starts_taken, bench.anom.taken.size());
  CHECK_EQ(gap_min, 143u);
  CHECK_EQ(gap_max, 143u);
  CHECK_EQ(bench.anom.starts_taken, static_cast<uint32_t>(total + 1));
  CHECK_EQ(bench.anom.taken.size(), static_cast<size_t>(total + 1));
  CHECK_EQ(bench.count_logs(kLogAnomMissed), 0);
}

// Two flipped bits in a weight row read by a running event
TEST_CASE(weight_ue_mid_event) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.drain();

  Event first = bench.make_event(0, rng, Expect::kReload);
  bench.send(first);
  while (bench.events[first.id].accept_cycle == 0) bench.cycle();
  bench.run(25);

  // Row 70 is read well after the event started; bits in two different groups of one codeword
  bench.flip_network_bit(0, 70, 137 + 5);
  bench.flip_network_bit(0, 70, 137 + 90);

  Event other_bank = bench.make_event(1, rng);
  Event waiting = bench.make_event(0, rng);
  Event behind = bench.make_event(1, rng);
  bench.send(other_bank);
  bench.send(waiting);
  bench.send(behind);
  bench.run(1500);

  CHECK(bench.top()->classifier_paused);
  CHECK_EQ(bench.reloads.size(), 1u);
  if (!bench.reloads.empty()) {
    CHECK_EQ(bench.reloads[0].bank, 0);
    CHECK_EQ(bench.reloads[0].region, 70 / 8 + 1);
  }
  CHECK_EQ(bench.count_logs(kLogWeightUe, 70), 1);
  CHECK_EQ(bench.ue_pulses, 1);
  CHECK(!bench.events[first.id].classified);
  CHECK(bench.events[other_bank.id].classified);
  CHECK(!bench.events[waiting.id].classified);
  CHECK(!bench.events[behind.id].classified);
  CHECK_EQ(bench.count_fates(bnn_model::kCounterReload), 1);

  // The region is rewritten and the reload reported good
  bench.write_row(0, 70, bench.network(0).rows[70]);
  bench.finish_cfg();
  bench.reload_done(true);
  bench.drain();
  CHECK(!bench.top()->classifier_paused);
  CHECK(bench.events[waiting.id].classified);
  CHECK(bench.events[behind.id].classified);
  bench.check_outcomes();
}

// A bank marked bad ends its events without a pass and frees the other bank
TEST_CASE(bank_marked_bad) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.drain();

  bench.flip_network_bit(0, 3, 600);
  bench.flip_network_bit(0, 3, 610);

  std::vector<uint32_t> bank0_ids;
  std::vector<uint32_t> bank1_ids;
  Event first = bench.make_event(0, rng, Expect::kReload);
  bench.send(first);
  for (int i = 0; i < 8; ++i) {
    Event ev = bench.make_event(i & 1, rng, (i & 1) ? Expect::kClassify : Expect::kReload);
    (i & 1 ? bank1_ids : bank0_ids).push_back(ev.id);
    bench.send(ev);
  }
  bench.run(800);
  CHECK(bench.top()->classifier_paused);
  CHECK_EQ(bench.reloads.size(), 1u);
  if (!bench.reloads.empty()) CHECK_EQ(bench.reloads[0].region, 1);

  // Reload fails: the bank is bad from now on
  bench.reload_done(false);
  bench.drain();
  CHECK(!bench.top()->classifier_paused);
  for (uint32_t id : bank0_ids) CHECK(!bench.events[id].classified);
  for (uint32_t id : bank1_ids) CHECK(bench.events[id].classified);

  // Arrivals of the bad bank end at once without reading the network memory
  const uint64_t select_before = bench.network_select_cycles;
  for (int i = 0; i < 4; ++i) bench.send(bench.make_event(0, rng, Expect::kReload));
  bench.drain();
  CHECK_EQ(bench.network_select_cycles, select_before);
  bench.send(bench.make_event(1, rng));
  bench.drain();

  // The system record shows the bank unusable, then a new image makes it usable again
  bench.top()->bank_usable = 2;
  bench.run(4);
  for (int i = 0; i < 3; ++i) bench.send(bench.make_event(0, rng, Expect::kReload));
  bench.drain();
  bench.load_network(0, bnn_model::random_network(rng));
  bench.bump_network_serial(0, 10);
  bench.finish_cfg();
  bench.top()->bank_usable = 3;
  for (int i = 0; i < 3; ++i) bench.send(bench.make_event(0, rng));
  bench.drain();
  bench.check_outcomes();
  CHECK_EQ(bench.count_logs(kLogWeightUe, 3), 1);
}

// Queue full: dead time while running, reload pause while paused
TEST_CASE(queue_full) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.drain();

  for (int i = 0; i < 40; ++i) bench.send(bench.make_event(0, rng, Expect::kClassifyOrDeadtime));
  bench.drain();
  bench.check_outcomes();
  const int deadtime = bench.count_fates(bnn_model::kCounterDeadtime);
  std::printf("  burst of 40: %d dead time, stall run %llu\n", deadtime,
              static_cast<unsigned long long>(bench.feat_stall_max));
  CHECK_GE(deadtime, 40 - 19);
  CHECK_LE(deadtime, 40 - 16);
  CHECK_EQ(bench.feat_stall_max, 0u);

  // Pause bank 1 and fill the queue behind it
  bench.flip_network_bit(1, 130, 10);
  bench.flip_network_bit(1, 130, 20);
  bench.send(bench.make_event(1, rng, Expect::kReload));
  bench.run(400);
  CHECK(bench.top()->classifier_paused);
  for (int i = 0; i < 30; ++i) bench.send(bench.make_event(1, rng, Expect::kClassifyOrReload));
  bench.run(200);
  const int reload_paused = bench.count_fates(bnn_model::kCounterReload);
  std::printf("  burst of 30 while paused: %d reload pause\n", reload_paused);
  CHECK_GE(reload_paused, 1 + 30 - 17);
  CHECK_LE(reload_paused, 1 + 30 - 16);

  bench.write_row(1, 130, bench.network(1).rows[130]);
  bench.finish_cfg();
  bench.reload_done(true);
  bench.drain();
  bench.check_outcomes();
  CHECK_EQ(bench.feat_stall_max, 0u);
}

// Heavy backpressure on fates, classes and the log
TEST_CASE(backpressure) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.budget = 4000000;
  bench.fate_ready_rate = 0.02;
  bench.cls_ready_rate = 0.02;
  bench.log_ready_rate = 0.1;
  bench.send_gap_max = 120;
  for (int i = 0; i < 150; ++i)
    bench.send(bench.make_event(i % 3 == 0, rng, Expect::kClassifyOrDeadtime));
  bench.drain();
  bench.check_outcomes();
  std::printf("  longest s_feat_ready stall %llu ticks\n",
              static_cast<unsigned long long>(bench.feat_stall_max));

  // Once the consumers keep up, the queue absorbs a burst without any loss
  bench.fate_ready_rate = 1.0;
  bench.cls_ready_rate = 1.0;
  bench.send_gap_max = 200;
  const int deadtime_before = bench.count_fates(bnn_model::kCounterDeadtime);
  for (int i = 0; i < 30; ++i) bench.send(bench.make_event(i & 1, rng));
  bench.drain();
  bench.check_outcomes();
  CHECK_EQ(bench.count_fates(bnn_model::kCounterDeadtime), deadtime_before);
}

// ENABLE = 0, an uncorrectable CLASSIFIER word and feature table errors
TEST_CASE(disabled_and_table_errors) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.auto_reload_delay = 60;

  bench.write_classifier(1, 3, false);
  bench.finish_cfg();
  const uint64_t select_before = bench.network_select_cycles;
  for (int i = 0; i < 3; ++i) bench.send(bench.make_event(1, rng, Expect::kReload));
  bench.drain();
  CHECK_EQ(bench.network_select_cycles, select_before);
  CHECK_EQ(bench.reloads.size(), 0u);

  // The second event finds its bank's region 0 reload accepted. The bench rewrites no
  // word on a reload, so it still reads the failed word and asks once more after it.
  bench.flip_classifier_bit(0, 2);
  bench.flip_classifier_bit(0, 9);
  for (int i = 0; i < 2; ++i) bench.send(bench.make_event(0, rng, Expect::kReload));
  bench.drain();
  CHECK_EQ(bench.count_logs(kLogTableUe, kTableClassifier), 2);
  REQUIRE(bench.reloads.size() == 2u);
  CHECK_EQ(bench.reloads[0].bank, 0);
  CHECK_EQ(bench.reloads[0].region, 0);
  CHECK_EQ(bench.reloads[1].bank, 0);
  CHECK_EQ(bench.reloads[1].region, 0);

  // Records flagged by the feature unit; the good event of bank 0 waits for the reload
  bench.write_classifier(0, bench.network(0).margin, true, true, bench.network(0).anom_threshold);
  bench.write_classifier(1, bench.network(1).margin, true, true, bench.network(1).anom_threshold);
  bench.finish_cfg();
  Event gain = bench.make_event(0, rng, Expect::kReload);
  gain.table_ue = 1;
  Event thermo = bench.make_event(1, rng, Expect::kReload);
  thermo.table_ue = 2;
  bench.send(gain);
  bench.send(thermo);
  bench.send(bench.make_event(0, rng));
  bench.drain();
  CHECK_EQ(bench.count_logs(kLogTableUe, 4), 1);
  CHECK_EQ(bench.count_logs(kLogTableUe, 5), 1);
  REQUIRE(bench.reloads.size() == 4u);
  CHECK_EQ(bench.reloads[2].bank, 0);
  CHECK_EQ(bench.reloads[3].bank, 1);
  CHECK_EQ(bench.reloads[2].region + bench.reloads[3].region, 0);
  CHECK_EQ(bench.log_drops, 0);

  // With the log held, one entry waits and the others are counted as dropped
  bench.log_ready_rate = 0.0;
  for (int i = 0; i < 3; ++i) {
    Event ev = bench.make_event(0, rng, Expect::kReload);
    ev.table_ue = 1;
    bench.send(ev);
  }
  bench.run(300);
  CHECK(bench.top()->m_log_valid);
  bench.log_ready_rate = 1.0;
  bench.drain();
  CHECK_EQ(bench.count_logs(kLogTableUe, 4), 2);
  CHECK_EQ(bench.log_drops, 2);
  // The later two flagged events meet the first one's accepted reload: one more region 0
  CHECK_EQ(bench.ue_pulses, 7);
  CHECK_EQ(bench.reloads.size(), 6u);
  CHECK(!bench.top()->classifier_paused);
  bench.check_outcomes();
}

// Queue words that fail ECC end their events as reload pause
TEST_CASE(queue_word_ue) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.drain();

  bench.flip_network_bit(1, 0, 1);
  bench.flip_network_bit(1, 0, 2);
  bench.send(bench.make_event(1, rng, Expect::kReload));
  bench.run(300);
  REQUIRE(bench.top()->classifier_paused);

  // The paused bank holds its events in the queue; the staged one was read already
  std::vector<uint32_t> queued;
  for (int i = 0; i < 4; ++i) {
    Event ev = bench.make_event(1, rng, Expect::kReload);
    if (i == 0) ev.expect = Expect::kClassify;
    queued.push_back(ev.id);
    bench.send(ev);
  }
  bench.run(100);
  for (int slot = 0; slot < 16; ++slot) {
    bench.flip_queue_feature_bit(slot, 3);
    bench.flip_queue_feature_bit(slot, 77);
  }
  bench.write_row(1, 0, bench.network(1).rows[0]);
  bench.finish_cfg();
  bench.reload_done(true);
  bench.drain();
  CHECK_EQ(bench.count_logs(kLogQueueUe), 3);
  CHECK_EQ(bench.count_logs(kLogTableUe), 0);
  CHECK_EQ(bench.fn_uncorrectable[2], 3u);
  CHECK_EQ(bench.ue_pulses, 1);
  bench.check_outcomes();
}

// A failed meta word keeps the half of its event when the freed entry is refilled at once
TEST_CASE(queue_meta_ue_refill) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.drain();
  auto* root = bench.root();

  // One event in its pass, one staged and 16 queued, all of half 0
  for (int i = 0; i < 18; ++i) {
    Event ev = bench.make_event(0, rng, Expect::kClassifyOrReload);
    ev.parity = 0;
    bench.send(ev);
  }
  int waited = 0;
  while (!bench.send_queue.empty() || root->brn_bnn__DOT__u_queue__DOT__count_reg != 16) {
    bench.cycle();
    REQUIRE(++waited < 2000);
  }

  // Two flipped bits in the meta word of the oldest entry, then an arrival of half 1 in
  // the tick after that entry leaves, which refills the same entry
  const int oldest = root->brn_bnn__DOT__u_queue__DOT__read_ptr_reg;
  bench.flip_queue_meta_bit(oldest, 40);
  bench.flip_queue_meta_bit(oldest, 41);
  while (root->brn_bnn__DOT__u_queue__DOT__count_reg == 16) {
    bench.cycle();
    REQUIRE(++waited < 4000);
  }
  Event late = bench.make_event(0, rng, Expect::kClassify);
  late.parity = 1;
  bench.send(late);
  bench.drain();

  // Per half, the fates equal the arrivals: 18 of half 0 (one a reload pause) and one
  // classified event of half 1
  CHECK_EQ(bench.count_fates(bnn_model::kCounterReload), 1);
  CHECK_EQ(bench.count_logs(kLogQueueUe), 1);
  bench.check_outcomes();
}

// Network writes into the other bank while events run
TEST_CASE(cfg_write_during_pass) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.send_gap_max = 300;

  for (int i = 0; i < 60; ++i) bench.send(bench.make_event(0, rng, Expect::kClassifyOrDeadtime));
  const Network next = bnn_model::random_network(rng);
  bench.load_network(1, next);
  bench.bump_network_serial(1, 20);
  uint64_t guard = 0;
  int forced = 0;
  while (!bench.cfg_queue.empty() || !bench.send_queue.empty()) {
    bench.cycle();
    forced += bench.root()->brn_bnn__DOT__u_netmem__DOT__side_wait_reg == 15;
    REQUIRE(++guard < 400000);
  }
  // Some rows must have waited out a stream of reads and taken a forced cycle
  std::printf("  %d row writes took a forced port cycle\n", forced);
  CHECK_GT(forced, 0);
  bench.drain();
  CHECK_LE(bench.count_fates(bnn_model::kCounterDeadtime), 6);
  for (int i = 0; i < 20; ++i) bench.send(bench.make_event(1, rng));
  bench.drain();
  bench.check_outcomes();
}

// A single flipped bit per codeword is corrected and changes nothing
TEST_CASE(correctable_upsets) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  for (int row = 0; row < 136; row += 9) {
    for (int code = 0; code < 5; ++code) bench.flip_network_bit(0, row, 137 * code + (row % 60));
  }
  for (int i = 0; i < 10; ++i) bench.send(bench.make_event(0, rng));
  bench.drain();
  bench.check_outcomes();
  CHECK_EQ(bench.logs.size(), 0u);
  CHECK_EQ(bench.reloads.size(), 0u);
}

// An illegal sequencer state recovers to idle and loses the running event
TEST_CASE(fsm_recover) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.drain();

  Event lost = bench.make_event(0, rng, Expect::kLost);
  bench.send(lost);
  while (bench.events[lost.id].accept_cycle == 0) bench.cycle();
  bench.run(40);
  bench.root()->brn_bnn__DOT__u_seq__DOT__seq_state_reg = 3;

  // The recovery drops the event on purpose, so it is taken off the open count of the
  // conservation checker, which would otherwise hold it open for good
  bench.root()->brn_bnn__DOT__u_bnn_conservation_checker__DOT__open_count[lost.parity] -= 1;
  bench.run(400);
  CHECK_EQ(bench.count_logs(kLogFsmRecover, kUnitCode), 1);
  CHECK(!bench.events[lost.id].classified);
  CHECK_EQ(bench.fates.size(), 0u);

  for (int i = 0; i < 5; ++i) bench.send(bench.make_event(i & 1, rng));
  bench.drain();
  bench.check_outcomes();
}

// Reset in mid-traffic: outputs idle in reset, memories zero afterwards
TEST_CASE(reset_mid_traffic) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.fate_ready_rate = 0.5;
  for (int i = 0; i < 30; ++i) bench.send(bench.make_event(i & 1, rng, Expect::kAny));
  bench.run(900);
  CHECK_GT(bench.fates.size(), 0u);

  bench.abort_traffic();
  bench.fates.clear();
  bench.top()->rst_n = 0;
  for (int i = 0; i < 5; ++i) {
    bench.cycle();
    bench.check_reset_outputs();
  }
  bench.top()->rst_n = 1;
  for (auto& item : bench.events) item.second.accept_cycle = 0;

  // An arrival from the first tick after reset; the zeroed tables disable the classifier
  Event first = bench.make_event(1, rng, Expect::kReload);
  bench.send(first);
  bench.wait_init();
  bench.drain();
  CHECK_EQ(bench.fates.size(), 1u);

  bench.load_network(0, bnn_model::random_network(rng));
  bench.bump_network_serial(0, 30);
  bench.load_network(1, bnn_model::random_network(rng));
  bench.bump_network_serial(1, 31);
  bench.finish_cfg();
  for (int i = 0; i < 12; ++i) bench.send(bench.make_event(i & 1, rng));
  bench.drain();
  bench.check_outcomes();
}

}  // namespace

// A queue meta word that fails ECC leaves no tag: the event still ends as reload pause
// in its own half, from the bank and parity kept beside the queue
TEST_CASE(queue_meta_ue) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.drain();

  bench.flip_network_bit(1, 0, 1);
  bench.flip_network_bit(1, 0, 2);
  bench.send(bench.make_event(1, rng, Expect::kReload));
  bench.run(300);
  REQUIRE(bench.top()->classifier_paused);

  for (int i = 0; i < 6; ++i) {
    Event ev = bench.make_event(1, rng, Expect::kReload);
    if (i == 0) ev.expect = Expect::kClassify;
    bench.send(ev);
  }
  bench.run(100);
  for (int slot = 0; slot < 16; ++slot) {
    bench.flip_queue_meta_bit(slot, 3);
    bench.flip_queue_meta_bit(slot, 33);
  }
  bench.write_row(1, 0, bench.network(1).rows[0]);
  bench.finish_cfg();
  bench.reload_done(true);
  bench.drain();
  CHECK_EQ(bench.count_logs(kLogQueueUe), 5);
  CHECK_EQ(bench.count_logs(kLogTableUe), 0);
  CHECK_EQ(bench.fn_uncorrectable[2], 5u);
  CHECK_EQ(bench.count_fates(bnn_model::kCounterReload), 6);
  bench.check_outcomes();
}

// A parameter word reported bad by another unit pauses its bank for a reload of region 0
TEST_CASE(param_ue_reload) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.drain();

  bench.param_ue_next = 2;
  bench.run(3);
  CHECK(bench.top()->classifier_paused);
  Event waiting = bench.make_event(1, rng);
  Event other = bench.make_event(0, rng);
  bench.send(other);
  bench.send(waiting);
  bench.run(400);
  CHECK(bench.events[other.id].classified);
  CHECK(!bench.events[waiting.id].classified);

  // Both banks reported while the bank 1 reload runs: bank 0 asks after it, and bank 1
  // asks again after bank 0, because its running reload may have passed the word
  bench.param_ue_next = 3;
  bench.run(20);
  REQUIRE(bench.reloads.size() == 1u);
  CHECK_EQ(bench.reloads[0].bank, 1);
  CHECK_EQ(bench.reloads[0].region, 0);
  bench.reload_done(true);
  bench.run(50);
  REQUIRE(bench.reloads.size() == 2u);
  CHECK_EQ(bench.reloads[1].bank, 0);
  CHECK_EQ(bench.reloads[1].region, 0);
  bench.reload_done(true);
  bench.run(50);
  REQUIRE(bench.reloads.size() == 3u);
  CHECK_EQ(bench.reloads[2].bank, 1);
  CHECK_EQ(bench.reloads[2].region, 0);
  bench.reload_done(true);
  bench.drain();
  CHECK_EQ(bench.reloads.size(), 3u);
  CHECK(!bench.top()->classifier_paused);
  CHECK(bench.events[waiting.id].classified);
  CHECK_EQ(bench.logs.size(), 0u);
  CHECK_EQ(bench.ue_pulses, 0);
  bench.check_outcomes();
}

// A parameter word reported while its bank waits for a row region is held, and region 0
// is asked for when that reload closes good. After a failed reload nothing is asked.
TEST_CASE(param_ue_held) {
  for (const bool good : {true, false}) {
    Bench bench;
    auto& rng = brn::rng();
    bring_up(bench, rng);
    bench.restart_budget();
    bench.drain();

    Event first = bench.make_event(0, rng, Expect::kReload);
    bench.send(first);
    while (bench.events[first.id].accept_cycle == 0) bench.cycle();
    bench.run(25);
    bench.flip_network_bit(0, 70, 137 + 5);
    bench.flip_network_bit(0, 70, 137 + 90);
    bench.run(1500);
    REQUIRE(bench.reloads.size() == 1u);
    CHECK_EQ(bench.reloads[0].bank, 0);
    CHECK_EQ(bench.reloads[0].region, 70 / 8 + 1);

    // Reported while the row region is outstanding
    bench.param_ue_next = 1;
    bench.run(50);
    CHECK_EQ(bench.reloads.size(), 1u);
    CHECK(bench.top()->classifier_paused);

    bench.write_row(0, 70, bench.network(0).rows[70]);
    bench.finish_cfg();
    bench.reload_done(good);
    bench.run(50);
    if (good) {
      REQUIRE(bench.reloads.size() == 2u);
      CHECK_EQ(bench.reloads[1].bank, 0);
      CHECK_EQ(bench.reloads[1].region, 0);
      CHECK(bench.top()->classifier_paused);
      bench.reload_done(true);
    } else {
      CHECK_EQ(bench.reloads.size(), 1u);
    }
    bench.run(50);
    CHECK(!bench.top()->classifier_paused);

    // A report during an accepted region 0 reload of the same bank asks again after it
    if (good) {
      bench.param_ue_next = 1;
      bench.run(20);
      REQUIRE(bench.reloads.size() == 3u);
      CHECK_EQ(bench.reloads[2].region, 0);
      bench.param_ue_next = 1;
      bench.run(20);
      bench.reload_done(true);
      bench.run(50);
      REQUIRE(bench.reloads.size() == 4u);
      CHECK_EQ(bench.reloads[3].bank, 0);
      CHECK_EQ(bench.reloads[3].region, 0);
      bench.reload_done(true);
      bench.run(50);
      CHECK_EQ(bench.reloads.size(), 4u);
      CHECK(!bench.top()->classifier_paused);
    }
  }
}

// A parameter report of bank 0 in each tick around a region 0 reload of that bank. While
// the reload waits or is not yet accepted it covers the report. From its acceptance on
// the word may already be rewritten, so a report from the tick after acceptance to the
// close asks for region 0 again, and one after the close starts a reload of its own.
TEST_CASE(param_ue_region0_ticks) {
  enum Tick { kNeed, kRequested, kAccepted, kRunning, kClose, kAfterClose };
  struct Point {
    Tick tick;
    const char* name;
    size_t reloads;
  };
  const Point points[] = {
      {kNeed, "need", 1},         {kRequested, "requested", 1}, {kAccepted, "accepted", 1},
      {kRunning, "running", 2},   {kClose, "close", 2},         {kAfterClose, "after close", 2},
  };
  for (const Point& point : points) {
    Bench bench;
    auto& rng = brn::rng();
    bring_up(bench, rng);
    bench.restart_budget();
    bench.drain();
    auto* top = bench.top();

    // First report and the need it leaves
    bench.reload_ready_rate = 0.0;
    bench.param_ue_next = 1;
    bench.cycle();
    CHECK(top->classifier_paused);
    CHECK_EQ(static_cast<int>(top->reload_req_valid), 0);

    // Need taken into a request
    if (point.tick == kNeed) bench.param_ue_next = 1;
    bench.cycle();
    CHECK_EQ(static_cast<int>(top->reload_req_valid), 1);

    // Request held, then accepted
    if (point.tick == kRequested) bench.param_ue_next = 1;
    bench.cycle();
    CHECK_EQ(static_cast<int>(top->reload_req_valid), 1);
    CHECK(bench.reloads.empty());
    bench.reload_ready_rate = 1.0;
    if (point.tick == kAccepted) bench.param_ue_next = 1;
    bench.cycle();
    CHECK_EQ(static_cast<int>(top->reload_req_valid), 0);
    REQUIRE(bench.reloads.size() == 1u);
    CHECK_EQ(bench.reloads[0].bank, 0);
    CHECK_EQ(bench.reloads[0].region, 0);

    // Reload running, then closed
    bench.run(30);
    if (point.tick == kRunning) bench.param_ue_next = 1;
    bench.run(30);
    CHECK(top->classifier_paused);
    CHECK_EQ(bench.reloads.size(), 1u);
    bench.reload_done(true);
    if (point.tick == kClose) bench.param_ue_next = 1;
    bench.cycle();
    if (point.tick == kAfterClose) bench.param_ue_next = 1;
    bench.cycle();

    // Events sent after the report, so that none is in its pass when the bank pauses
    Event waiting = bench.make_event(0, rng);
    Event other = bench.make_event(1, rng);
    bench.send(waiting);
    bench.send(other);

    // Second region 0 reload where one is due
    bench.run(50);
    std::printf("  report %s: %zu region 0 reloads\n", point.name, bench.reloads.size());
    REQUIRE(bench.reloads.size() == point.reloads);
    if (point.reloads == 2u) {
      CHECK_EQ(bench.reloads[1].bank, 0);
      CHECK_EQ(bench.reloads[1].region, 0);
      CHECK(top->classifier_paused);
      bench.reload_done(true);
    }
    bench.drain();
    CHECK_EQ(bench.reloads.size(), point.reloads);
    CHECK(!top->classifier_paused);
    CHECK_EQ(static_cast<int>(top->reload_req_valid), 0);
    CHECK(bench.events[waiting.id].classified);
    CHECK(bench.events[other.id].classified);
    CHECK_EQ(bench.logs.size(), 0u);
    bench.check_outcomes();
  }
}

// A region 0 need waits behind a bank 1 reload while a bank 0 pass that had already
// issued its last row finds that row uncorrectable. The row's region takes the need, and
// region 0 is asked for after it.
TEST_CASE(param_ue_displaced_by_row) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.drain();
  auto* root = bench.root();

  // Bank 1 reload accepted and left running
  bench.param_ue_next = 2;
  bench.run(10);
  REQUIRE(bench.reloads.size() == 1u);
  CHECK_EQ(bench.reloads[0].bank, 1);
  CHECK_EQ(bench.reloads[0].region, 0);

  // Last row of a bank 0 pass issued with two bits flipped
  constexpr int kRow = 135;
  bench.flip_network_bit(0, kRow, 3);
  bench.flip_network_bit(0, kRow, 40);
  Event failing = bench.make_event(0, rng, Expect::kReload);
  bench.send(failing);
  brn::Watchdog wait(5000);
  while (!(root->brn_bnn__DOT__u_seq__DOT__seq_state_reg == 2 &&
           root->brn_bnn__DOT__u_seq__DOT__issue_row_reg == kRow + 1)) {
    bench.cycle();
    wait.tick();
  }

  // Parameter report before the row's report
  bench.param_ue_next = 1;
  bench.cycle();
  bench.cycle();
  CHECK_EQ(bench.ue_pulses, 0);
  bench.run(20);
  CHECK_EQ(bench.ue_pulses, 1);
  CHECK_EQ(bench.reloads.size(), 1u);

  // Bank 1 closes, then the row region and region 0 of bank 0 follow
  bench.reload_done(true);
  bench.run(30);
  REQUIRE(bench.reloads.size() == 2u);
  CHECK_EQ(bench.reloads[1].bank, 0);
  CHECK_EQ(bench.reloads[1].region, kRow / 8 + 1);
  bench.write_row(0, kRow, bench.network(0).rows[kRow]);
  bench.finish_cfg();
  bench.reload_done(true);
  bench.run(30);
  REQUIRE(bench.reloads.size() == 3u);
  CHECK_EQ(bench.reloads[2].bank, 0);
  CHECK_EQ(bench.reloads[2].region, 0);
  CHECK(bench.top()->classifier_paused);
  bench.reload_done(true);

  for (int i = 0; i < 4; ++i) bench.send(bench.make_event(i & 1, rng));
  bench.drain();
  CHECK_EQ(bench.reloads.size(), 3u);
  CHECK(!bench.top()->classifier_paused);
  CHECK(!bench.events[failing.id].classified);
  bench.check_outcomes();
}

// A parameter report, and then a scrub report of a failed row that the pass has already
// read, pause bank 0 while one of its events is in its pass. That pass keeps reading and
// is classified, and the next bank 0 event waits in the staging registers for the reload.
TEST_CASE(pause_during_pass) {
  for (const bool scrub_report : {false, true}) {
    Bench bench;
    auto& rng = brn::rng();
    bring_up(bench, rng);
    bench.restart_budget();
    bench.drain();
    auto* root = bench.root();

    // Event in its pass, next event of the same bank staged behind it
    Event running = bench.make_event(0, rng);
    Event next = bench.make_event(0, rng);
    bench.send(running);
    bench.send(next);
    brn::Watchdog wait(5000);
    while (!(root->brn_bnn__DOT__u_seq__DOT__seq_state_reg == 1 &&
             root->brn_bnn__DOT__u_seq__DOT__issue_row_reg >= 40)) {
      bench.cycle();
      wait.tick();
    }
    CHECK(!bench.top()->classifier_paused);

    // Pause bank 0
    constexpr int kRow = 5;
    if (scrub_report) {
      bench.flip_network_bit(0, kRow, 3);
      bench.flip_network_bit(0, kRow, 40);
      bench.scrub(1, kRow);
      bench.run(4);
    } else {
      bench.param_ue_next = 1;
      bench.run(2);
    }
    REQUIRE(bench.top()->classifier_paused);
    const int row_at_pause = root->brn_bnn__DOT__u_seq__DOT__issue_row_reg;
    CHECK_EQ(static_cast<int>(root->brn_bnn__DOT__u_seq__DOT__seq_state_reg), 1);
    bench.run(10);
    CHECK(bench.top()->classifier_paused);
    CHECK_GT(static_cast<int>(root->brn_bnn__DOT__u_seq__DOT__issue_row_reg), row_at_pause);

    // The running pass completes, the next event waits
    bench.run(400);
    CHECK(bench.events[running.id].classified);
    CHECK(!bench.events[next.id].classified);
    CHECK(bench.top()->classifier_paused);
    REQUIRE(bench.reloads.size() == 1u);
    CHECK_EQ(bench.reloads[0].bank, 0);
    CHECK_EQ(bench.reloads[0].region, (scrub_report ? kRow / 8 + 1 : 0));

    // Reload, then the waiting event runs
    if (scrub_report) {
      bench.write_row(0, kRow, bench.network(0).rows[kRow]);
      bench.finish_cfg();
    }
    bench.reload_done(true);
    bench.drain();
    std::printf("  %s report: %zu reloads\n", scrub_report ? "scrub row" : "parameter",
                bench.reloads.size());
    CHECK_EQ(bench.reloads.size(), 1u);
    CHECK(!bench.top()->classifier_paused);
    CHECK(bench.events[next.id].classified);
    CHECK_EQ(bench.scrub_responses.size(), (scrub_report ? 1u : 0u));
    if (scrub_report) CHECK_EQ(bench.scrub_responses[0].uncorrectable, 1);
    CHECK_EQ(bench.fn_uncorrectable[1], 0u);
    CHECK_EQ(bench.logs.size(), 0u);
    CHECK_EQ(bench.ue_pulses, 0);
    bench.check_outcomes();
  }
}

// The three scrub clients: every planted error found, write-backs, holes, a reload from
// a network row found by the scrub, and rows counted once by the passes
TEST_CASE(scrub_clients) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.drain();

  // A single error in row 5 of bank 0 is read by every event, counted once and
  // written back by the first read, so the scrub finds the row clean
  auto& row5 = bench.root()->brn_bnn__DOT__u_netmem__DOT__u_ram__DOT__mem[5];
  uint32_t clean_row5[20];
  for (int word = 0; word < 20; ++word) clean_row5[word] = row5[word];
  bench.flip_network_bit(0, 5, 300);
  for (int i = 0; i < 5; ++i) bench.send(bench.make_event(0, rng));
  bench.drain();
  CHECK_EQ(bench.fn_corrected[1], 1u);
  for (int word = 0; word < 20; ++word) CHECK_EQ(uint32_t(row5[word]), clean_row5[word]);

  bench.flip_classifier_bit(1, 4);
  bench.flip_network_bit(1, 20, 137 + 5);
  bench.flip_network_bit(1, 20, 137 + 90);
  bench.flip_network_bit(1, 200, 600);
  bench.flip_network_bit(1, 200, 610);
  bench.flip_queue_feature_bit(7, 9);
  bench.flip_queue_meta_bit(9, 1);
  bench.flip_queue_meta_bit(9, 70);

  struct Ask {
    int client;
    int addr;
    int corrected;
    int uncorrectable;
  };
  const std::vector<Ask> asks = {
      {0, 0, 0, 0},       {0, 1, 1, 0},   {0, 2, 0, 0},     {0, 4095, 0, 0},
      {1, 5, 0, 0},       {1, 6, 0, 0},   {1, 256 + 20, 0, 1}, {1, 256 + 200, 0, 1},
      {1, 511, 0, 0},     {1, 512, 0, 0}, {1, 3000, 0, 0},  {2, 7, 1, 0},
      {2, 16 + 9, 0, 1},  {2, 31, 0, 0},  {2, 32, 0, 0},    {2, 48, 0, 0},
      {2, 63, 0, 0},
  };
  for (const Ask& ask : asks) {
    bench.scrub(ask.client, ask.addr);
    bench.run(rng() % 4);
  }
  bench.run(20);
  REQUIRE(bench.scrub_taken.size() == asks.size());
  REQUIRE(bench.scrub_responses.size() == asks.size());
  for (size_t index = 0; index < asks.size(); ++index) {
    const auto& taken = bench.scrub_taken[index];
    const auto& response = bench.scrub_responses[index];
    CHECK_EQ(response.cycle, taken.cycle + 2);
    CHECK_EQ(response.client, asks[index].client);
    CHECK_EQ(response.corrected, asks[index].corrected);
    CHECK_EQ(response.uncorrectable, asks[index].uncorrectable);
  }
  for (int word = 0; word < 20; ++word) CHECK_EQ(uint32_t(row5[word]), clean_row5[word]);

  // Row 20 of bank 1 pauses the bank for region 3; row 200 belongs to no region
  CHECK(bench.top()->classifier_paused);
  REQUIRE(bench.reloads.size() == 1u);
  CHECK_EQ(bench.reloads[0].bank, 1);
  CHECK_EQ(bench.reloads[0].region, 20 / 8 + 1);
  bench.write_row(1, 20, bench.network(1).rows[20]);
  bench.finish_cfg();
  bench.reload_done(true);
  bench.run(20);
  CHECK(!bench.top()->classifier_paused);

  // The repaired row is not counted again
  for (int i = 0; i < 5; ++i) bench.send(bench.make_event(0, rng));
  for (int i = 0; i < 3; ++i) bench.send(bench.make_event(1, rng));
  bench.drain();
  CHECK_EQ(bench.fn_corrected[1], 1u);
  CHECK_EQ(bench.fn_uncorrectable[1], 0u);
  CHECK_EQ(bench.logs.size(), 0u);
  bench.check_outcomes();
}

// Control upsets: a copy of the queue pointers flipped while entries wait is outvoted, a
// read state entered with no read behind it times out, and a finish entry whose event
// number was upset ends as reload pause instead of holding every later event
TEST_CASE(control_upsets_recover) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.drain();
  auto* root = bench.root();

  // Queue pointers: one copy flipped at a time while a burst waits
  for (int i = 0; i < 40; ++i) bench.send(bench.make_event(i & 1, rng, Expect::kClassifyOrDeadtime));
  int flips = 0;
  for (int tick = 0; tick < 4000; ++tick) {
    if (tick % 50 == 25 && root->brn_bnn__DOT__u_queue__DOT__count_reg > 1) {
      auto& copy = (flips % 3 == 0)   ? root->brn_bnn__DOT__u_queue__DOT__u_pointers__DOT__copy_a_reg
                   : (flips % 3 == 1) ? root->brn_bnn__DOT__u_queue__DOT__u_pointers__DOT__copy_b_reg
                                      : root->brn_bnn__DOT__u_queue__DOT__u_pointers__DOT__copy_c_reg;
      copy ^= 1u << (flips % 13);
      ++flips;
    }
    bench.cycle();
  }
  bench.drain();
  CHECK_GT(flips, 5);
  CHECK_EQ(bench.count_logs(kLogFsmRecover, kUnitCode), 0);

  // A table read state with no read behind it
  REQUIRE(root->brn_bnn__DOT__u_seq__DOT__fetch_state_reg == 0);
  root->brn_bnn__DOT__u_seq__DOT__fetch_state_reg = 2;
  int held = 0;
  while (root->brn_bnn__DOT__u_seq__DOT__fetch_state_reg == 2 && held < 50) {
    bench.cycle();
    ++held;
  }
  CHECK_EQ(held, 4);
  const std::size_t fates_before = bench.fates.size();
  bench.run(20);
  CHECK_EQ(bench.fates.size(), fates_before);
  CHECK_EQ(bench.count_logs(kLogFsmRecover, kUnitCode), 1);

  // The event number of a finish entry flipped before its result comes
  Event stuck = bench.make_event(0, rng, Expect::kReload);
  bench.send(stuck);
  brn::Watchdog wait(5000);
  while (!root->brn_bnn__DOT__u_seq__DOT__finish_valid_reg) {
    bench.cycle();
    wait.tick();
  }
  root->brn_bnn__DOT__u_seq__DOT__finish_event_reg ^= 1;
  for (int i = 0; i < 6; ++i) bench.send(bench.make_event(i & 1, rng));
  bench.drain();
  CHECK(!bench.events[stuck.id].classified);
  CHECK_EQ(bench.count_logs(kLogFsmRecover, kUnitCode), 2);
  bench.check_outcomes();
}

// ---- Anomaly link cases -----------------------------------------------------------------

// Every start comes in the pass start tick with the features, care mask, bank, threshold
// and pass number of its event, and the pass numbers wrap after eight starts
TEST_CASE(anom_start_tick_and_data) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.drain();

  const uint16_t masks[] = {0xffff, 0xfffe, 0xefff, 0xdfff, 0x3fff, 0x7fff, 0xf7bf, 0x0000};
  std::vector<uint32_t> ids;
  for (int i = 0; i < 20; ++i) {
    Event ev = bench.make_event(i % 3 == 0, rng);
    ev.active = i < 8 ? masks[i] : static_cast<uint16_t>(rng());
    ids.push_back(ev.id);
    bench.send(ev);
    if (i == 9) bench.drain();
  }
  bench.drain();
  bench.check_outcomes();

  const std::set<uint64_t> row0(bench.row0_cycles.begin(), bench.row0_cycles.end());
  for (uint32_t id : ids) {
    const Event& ev = bench.events[id];
    CHECK(ev.anom_started);
    CHECK(ev.anom_used);
    CHECK_EQ(row0.count(ev.anom_start_cycle + 1), 1u);
  }
  CHECK_EQ(bench.anom.starts_taken, 20u);
  CHECK_EQ(bench.anom.taken.size(), 20u);
  CHECK_GT(bench.count_anomalous_fates(), 0);
  CHECK_LT(bench.count_anomalous_fates(), 20);
  CHECK_EQ(bench.count_logs(kLogAnomMissed), 0);
  CHECK_EQ(bench.anom.cancels.size(), 0u);
}

// A bank with ANOM_ENABLE clear sends no start, and its records carry score and flag 0
TEST_CASE(anom_disabled_bank) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.drain();

  bench.write_classifier(1, bench.network(1).margin, true, false, 0);
  bench.finish_cfg();
  std::vector<uint32_t> bank1;
  for (int i = 0; i < 12; ++i) {
    Event ev = bench.make_event(i & 1, rng);
    if (i & 1) bank1.push_back(ev.id);
    bench.send(ev);
  }
  bench.drain();
  bench.check_outcomes();
  CHECK_EQ(bench.anom.starts_taken, 6u);
  CHECK_EQ(bench.anom.refused, 0);
  for (uint32_t id : bank1) {
    CHECK(bench.events[id].classified);
    CHECK(!bench.events[id].anom_started);
    CHECK(!bench.events[id].anom_refused);
  }
  CHECK_EQ(bench.count_logs(kLogAnomMissed), 0);
}

// A start refused by the anomaly unit: the pass runs alone, the event is counted without
// the flag, ANOM_MISSED is logged with bit 8, and the next start takes the same number
TEST_CASE(anom_start_refused) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.drain();

  bench.send(bench.make_event(0, rng));
  bench.drain();
  bench.anom.refuse_starts = 1;
  Event refused = bench.make_event(0, rng);
  bench.send(refused);
  bench.drain();
  Event next = bench.make_event(1, rng);
  bench.send(next);
  bench.drain();
  bench.check_outcomes();

  const Event& first = bench.events[refused.id];
  const Event& second = bench.events[next.id];
  CHECK(first.classified);
  CHECK(first.anom_refused);
  CHECK(!first.anom_started);
  CHECK_EQ(first.anom_pass, 1);
  CHECK_EQ(bench.count_logs(kLogAnomMissed, 0x100 | first.anom_pass), 1);
  CHECK_EQ(bench.count_logs(kLogAnomMissed), 1);
  CHECK(second.anom_used);
  CHECK_EQ(second.anom_pass, first.anom_pass);
  CHECK_EQ(bench.anom.starts_taken, 2u);
}

// Lone events with results that arrive ever later. A result presented up to the tick
// before the fate is handed on is used, a later one is taken and dropped, and the class
// record never waits.
TEST_CASE(anom_result_window) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.drain();

  int used = 0;
  int missed = 0;
  for (int delay = 120; delay <= 170; ++delay) {
    bench.anom.result_delay = delay;
    Event ev = bench.make_event(delay & 1, rng);
    ev.allow_missing = true;
    bench.send(ev);
    bench.drain();
    const Event& done = bench.events[ev.id];
    REQUIRE(done.classified);
    REQUIRE(done.anom_started);
    const uint64_t class_cycle = bench.class_cycles.back();
    CHECK_EQ(class_cycle - (done.accept_cycle - 1), 156u);
    const bool in_time = done.anom_start_cycle + delay <= class_cycle - 2;
    CHECK_EQ(done.anom_used, in_time);
    CHECK_EQ(bench.count_logs(kLogAnomMissed), missed + (in_time ? 0 : 1));
    used += in_time;
    missed += !in_time;
    bench.run(300);
  }
  std::printf("  %d results used, %d arrived after the fate\n", used, missed);
  CHECK_GT(used, 20);
  CHECK_GT(missed, 5);
  CHECK_EQ(bench.count_logs(kLogAnomMissed), missed);
  CHECK_EQ(bench.anom.aged_out, 0);
  CHECK_EQ(bench.anom.taken.size(), static_cast<size_t>(used + missed));
  bench.check_outcomes();
}

// A result that comes after its event's fate belongs to no waiting event, so it is taken
// and dropped while the next event is in its pass, and the next event takes its own
TEST_CASE(anom_older_result_dropped) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.drain();

  bench.anom.delay_of[bench.anom.starts_taken] = 400;
  Event late = bench.make_event(0, rng);
  late.allow_missing = true;
  bench.send(late);
  brn::Watchdog wait(5000);
  while (!bench.events[late.id].anom_started) {
    bench.cycle();
    wait.tick();
  }
  const uint64_t start = bench.events[late.id].anom_start_cycle;
  while (bench.now() < start + 300) bench.cycle();
  Event next = bench.make_event(1, rng);
  bench.send(next);
  bench.drain();
  bench.check_outcomes();

  const Event& first = bench.events[late.id];
  const Event& second = bench.events[next.id];
  CHECK(first.classified);
  CHECK(!first.anom_used);
  CHECK(second.anom_used);
  CHECK_EQ(bench.count_logs(kLogAnomMissed, first.anom_pass), 1);
  CHECK_EQ(bench.count_logs(kLogAnomMissed), 1);
  REQUIRE(bench.anom.taken.size() == 2u);
  CHECK_EQ(bench.anom.taken[0].event, late.id);
  CHECK_EQ(bench.anom.taken[1].event, next.id);
  CHECK_EQ(bench.anom.aged_out, 0);
}

// A result that never comes, and one whose number is neither the event's nor older: the
// event is counted without the flag, and the foreign result is taken and dropped at once
TEST_CASE(anom_result_missing) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.drain();

  bench.anom.lost.insert(bench.anom.starts_taken);
  Event lost = bench.make_event(0, rng);
  lost.allow_missing = true;
  bench.send(lost);
  bench.drain();

  bench.anom.pass_offset[bench.anom.starts_taken] = 4;
  Event foreign = bench.make_event(1, rng);
  foreign.allow_missing = true;
  bench.send(foreign);
  bench.drain();
  bench.run(300);

  Event after = bench.make_event(0, rng);
  bench.send(after);
  bench.drain();
  bench.check_outcomes();

  CHECK(bench.events[lost.id].classified);
  CHECK(!bench.events[lost.id].anom_used);
  CHECK(bench.events[foreign.id].classified);
  CHECK(!bench.events[foreign.id].anom_used);
  CHECK(bench.events[after.id].anom_used);
  CHECK_EQ(bench.count_logs(kLogAnomMissed, bench.events[lost.id].anom_pass), 1);
  CHECK_EQ(bench.count_logs(kLogAnomMissed, bench.events[foreign.id].anom_pass), 1);
  CHECK_EQ(bench.count_logs(kLogAnomMissed), 2);
  CHECK_EQ(bench.anom.aged_out, 0);
  REQUIRE(bench.anom.taken.size() == 2u);
  CHECK_EQ(bench.anom.taken[0].event, foreign.id);
  CHECK_EQ(bench.anom.taken[1].event, after.id);
  CHECK_EQ(bench.anom.cancels.size(), 0u);
}

// An uncorrectable result ends its event as reload pause without a class record
TEST_CASE(anom_uncorrectable_result) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.drain();

  bench.anom.uncorrectable.insert(bench.anom.starts_taken);
  Event failed = bench.make_event(0, rng, Expect::kReload);
  bench.send(failed);
  bench.send(bench.make_event(0, rng));
  bench.send(bench.make_event(1, rng));
  bench.drain();
  bench.check_outcomes();
  CHECK(bench.events[failed.id].anom_taken);
  CHECK_EQ(bench.count_fates(bnn_model::kCounterReload), 1);
  CHECK_EQ(bench.class_cycles.size(), 2u);
  CHECK_EQ(bench.logs.size(), 0u);
  CHECK_EQ(bench.reloads.size(), 0u);
  CHECK_EQ(bench.ue_pulses, 0);
}

// A failed network row cancels the event's anomaly pass in the tick the row is decoded
// while the pass still reads rows (row 20). Once the classifier holds the result (row 70)
// no cancel is sent, and the held result is dropped with its event.
TEST_CASE(anom_cancel_on_weight_ue) {
  for (const int row : {20, 70}) {
    Bench bench;
    auto& rng = brn::rng();
    bring_up(bench, rng);
    bench.restart_budget();
    bench.drain();

    bench.flip_network_bit(0, row, 137 + 5);
    bench.flip_network_bit(0, row, 137 + 90);
    Event failing = bench.make_event(0, rng, Expect::kReload);
    bench.send(failing);
    bench.run(400);
    REQUIRE(bench.ue_pulse_cycles.size() == 1u);
    const bool held = (row == 70);  // row 70 is decoded after the result is offered
    const Event& failed = bench.events[failing.id];
    if (held) {
      CHECK_EQ(bench.anom.cancels.size(), 0u);
      CHECK(failed.anom_taken);
      CHECK_LT(failed.anom_take_cycle, bench.ue_pulse_cycles[0]);
      CHECK_EQ(bench.anom.taken.size(), 1u);
    } else {
      REQUIRE(bench.anom.cancels.size() == 1u);
      CHECK_EQ(bench.anom.cancels[0].second, failed.anom_pass);
      CHECK_EQ(bench.anom.cancels[0].first + 1, bench.ue_pulse_cycles[0]);
      CHECK_EQ(bench.anom.cancelled, 1);
      CHECK(!failed.anom_taken);
      std::printf("  row %d: cancel %llu ticks after the start\n", row,
                  static_cast<unsigned long long>(bench.anom.cancels[0].first - failed.anom_start_cycle));
    }
    CHECK_EQ(bench.anom.bad_cancels, 0);
    CHECK_EQ(bench.anom.aged_out, 0);

    bench.write_row(0, row, bench.network(0).rows[row]);
    bench.finish_cfg();
    bench.reload_done(true);
    for (int i = 0; i < 4; ++i) bench.send(bench.make_event(i & 1, rng));
    bench.drain();
    bench.check_outcomes();
    CHECK_EQ(bench.anom.taken.size(), held ? 5u : 4u);
    CHECK_EQ(bench.anom.cancels.size(), held ? 0u : 1u);
    CHECK_EQ(bench.count_logs(kLogAnomMissed), 0);
  }
}

// A finish entry that times out cancels the pass of its event
TEST_CASE(anom_cancel_on_finish_timeout) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.drain();
  auto* root = bench.root();

  bench.anom.delay_of[bench.anom.starts_taken] = 600;
  Event stuck = bench.make_event(0, rng, Expect::kReload);
  bench.send(stuck);
  brn::Watchdog wait(5000);
  while (!root->brn_bnn__DOT__u_seq__DOT__finish_valid_reg) {
    bench.cycle();
    wait.tick();
  }
  const uint64_t handoff = bench.now();
  root->brn_bnn__DOT__u_seq__DOT__finish_event_reg ^= 1;
  bench.run(300);
  REQUIRE(bench.anom.cancels.size() == 1u);
  CHECK_EQ(bench.anom.cancels[0].second, bench.events[stuck.id].anom_pass);
  CHECK_GE(bench.anom.cancels[0].first, handoff + 255);
  CHECK_LE(bench.anom.cancels[0].first, handoff + 257);
  CHECK_EQ(bench.anom.cancelled, 1);
  CHECK_EQ(bench.count_logs(kLogFsmRecover, kUnitCode), 1);

  for (int i = 0; i < 4; ++i) bench.send(bench.make_event(i & 1, rng));
  bench.drain();
  bench.check_outcomes();
  CHECK(!bench.events[stuck.id].anom_taken);
  CHECK_EQ(bench.anom.taken.size(), 4u);
  CHECK_EQ(bench.count_logs(kLogAnomMissed), 0);
}

// A sequencer recovery cancels the pass of the event it loses
TEST_CASE(anom_cancel_on_recovery) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.drain();

  Event lost = bench.make_event(0, rng, Expect::kLost);
  bench.send(lost);
  while (bench.events[lost.id].accept_cycle == 0) bench.cycle();
  bench.run(40);
  bench.root()->brn_bnn__DOT__u_seq__DOT__seq_state_reg = 3;
  bench.root()->brn_bnn__DOT__u_bnn_conservation_checker__DOT__open_count[lost.parity] -= 1;
  const uint64_t upset = bench.now();
  bench.run(400);
  REQUIRE(bench.anom.cancels.size() == 1u);
  CHECK_EQ(bench.anom.cancels[0].first, upset);
  CHECK_EQ(bench.anom.cancels[0].second, bench.events[lost.id].anom_pass);
  CHECK_EQ(bench.anom.cancelled, 1);
  CHECK_EQ(bench.count_logs(kLogFsmRecover, kUnitCode), 1);

  for (int i = 0; i < 5; ++i) bench.send(bench.make_event(i & 1, rng));
  bench.drain();
  bench.check_outcomes();
  CHECK_EQ(bench.anom.taken.size(), 5u);
  CHECK_EQ(bench.count_logs(kLogAnomMissed), 0);
}

// Anomaly reports of every region of both banks, the drop rule, scrub reports, the
// recovery pulse and the log order of one tick
TEST_CASE(anom_reports) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.drain();
  auto* top = bench.top();

  size_t expected_reloads = 0;
  int pass_logs = 0;
  for (int bank = 0; bank < 2; ++bank) {
    for (int region = 0; region < 8; ++region) {
      const int row = 8 * region + static_cast<int>(rng() % 8);
      bench.anom_report(true, bank, row);
      ++pass_logs;
      bench.run(5);
      REQUIRE(bench.reloads.size() == expected_reloads + 1);
      CHECK_EQ(bench.reloads.back().bank, bank);
      CHECK_EQ(bench.reloads.back().region, 18 + region);
      CHECK(top->classifier_paused);
      CHECK_EQ(bench.count_logs(kLogWeightUe, 0x200 | (bank << 6) | row), 1);
      ++expected_reloads;

      // A second report of the waiting bank is logged and dropped
      bench.anom_report(true, bank, row ^ 8);
      ++pass_logs;
      bench.run(5);
      CHECK_EQ(bench.reloads.size(), expected_reloads);
      bench.reload_done(true);
      bench.run(5);
      CHECK(!top->classifier_paused);
    }
  }
  CHECK_EQ(bench.ue_pulses, pass_logs);
  CHECK_EQ(bench.count_logs(kLogWeightUe), pass_logs);

  // A scrub report asks for the region without a log entry or pulse
  bench.anom_report(false, 1, 40);
  bench.run(5);
  REQUIRE(bench.reloads.size() == expected_reloads + 1);
  CHECK_EQ(bench.reloads.back().bank, 1);
  CHECK_EQ(bench.reloads.back().region, 18 + 5);
  ++expected_reloads;
  bench.reload_done(true);
  bench.run(5);
  CHECK_EQ(bench.ue_pulses, pass_logs);
  CHECK_EQ(static_cast<int>(bench.logs.size()), pass_logs);

  // Dropped for a bank that is not usable, and for a bank marked bad
  top->bank_usable = 1;
  bench.run(2);
  bench.anom_report(false, 1, 3);
  bench.run(5);
  CHECK_EQ(bench.reloads.size(), expected_reloads);
  CHECK(!top->classifier_paused);
  top->bank_usable = 3;
  bench.anom_report(true, 0, 10);
  ++pass_logs;
  bench.run(5);
  REQUIRE(bench.reloads.size() == expected_reloads + 1);
  ++expected_reloads;
  bench.reload_done(false);
  bench.run(5);
  bench.anom_report(true, 0, 20);
  ++pass_logs;
  bench.run(5);
  CHECK_EQ(bench.reloads.size(), expected_reloads);
  CHECK(!top->classifier_paused);
  CHECK_EQ(bench.count_logs(kLogWeightUe), pass_logs);

  // Recovery pulse, then a report and a recovery pulse in one tick
  bench.anom_recover_next = true;
  bench.run(3);
  CHECK_EQ(bench.count_logs(kLogFsmRecover, kAnomUnitCode), 1);
  CHECK_EQ(bench.log_drops, 0);
  const int row63_before = bench.count_logs(kLogWeightUe, 0x200 | (1 << 6) | 63);
  bench.anom_recover_next = true;
  bench.anom_report(true, 1, 63);
  ++pass_logs;
  bench.run(5);
  CHECK_EQ(bench.count_logs(kLogWeightUe, 0x200 | (1 << 6) | 63), row63_before + 1);
  CHECK_EQ(bench.count_logs(kLogFsmRecover, kAnomUnitCode), 1);
  CHECK_EQ(bench.log_drops, 1);
  bench.reload_done(true);
  bench.run(5);

  // Bank 0 stays marked bad, bank 1 classifies
  for (int i = 0; i < 4; ++i) bench.send(bench.make_event(i & 1, rng, (i & 1) ? Expect::kClassify : Expect::kReload));
  bench.drain();
  bench.check_outcomes();
  CHECK_EQ(bench.ue_pulses, pass_logs);
}

// A sequencer recovery in the tick of a finish time-out: the cancel of the event in its
// pass goes out in that tick, and the cancel of the finish entry in the tick after
TEST_CASE(anom_cancels_meet) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.drain();
  auto* root = bench.root();

  bench.anom.delay_of[bench.anom.starts_taken] = 600;
  Event stuck = bench.make_event(0, rng, Expect::kReload);
  Event lost = bench.make_event(1, rng, Expect::kLost);
  bench.send(stuck);
  bench.send(lost);
  brn::Watchdog wait(5000);
  while (!root->brn_bnn__DOT__u_seq__DOT__finish_valid_reg) {
    bench.cycle();
    wait.tick();
  }
  root->brn_bnn__DOT__u_seq__DOT__finish_event_reg ^= 1;
  while (root->brn_bnn__DOT__u_seq__DOT__finish_wait_reg != 255) {
    bench.cycle();
    wait.tick();
  }
  REQUIRE(bench.events[lost.id].anom_started);
  REQUIRE(root->brn_bnn__DOT__u_seq__DOT__seq_state_reg == 1);
  root->brn_bnn__DOT__u_seq__DOT__seq_state_reg = 3;
  root->brn_bnn__DOT__u_bnn_conservation_checker__DOT__open_count[lost.parity] -= 1;
  const uint64_t upset = bench.now();
  bench.run(400);

  REQUIRE(bench.anom.cancels.size() == 2u);
  CHECK_EQ(bench.anom.cancels[0].first, upset);
  CHECK_EQ(bench.anom.cancels[0].second, bench.events[lost.id].anom_pass);
  CHECK_EQ(bench.anom.cancels[1].first, upset + 1);
  CHECK_EQ(bench.anom.cancels[1].second, bench.events[stuck.id].anom_pass);
  CHECK_EQ(bench.anom.cancelled, 2);
  CHECK_EQ(bench.count_logs(kLogFsmRecover, kUnitCode), 1);

  for (int i = 0; i < 4; ++i) bench.send(bench.make_event(i & 1, rng));
  bench.drain();
  bench.check_outcomes();
  CHECK_EQ(bench.anom.taken.size(), 4u);
  CHECK_EQ(bench.count_logs(kLogAnomMissed), 0);
}

// No input of the unit reaches the anomaly start, the cancel or the result ready in the
// same tick. In every tick of a run with late, missing and refused results, held class
// records, a failed row and a finish time-out, each input is set to other values between
// two clock edges, and none of these outputs may move.
TEST_CASE(anom_link_outputs_registered) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.restart_budget();
  bench.drain();

  bench.probe_link_paths = true;
  bench.cls_ready_rate = 0.5;
  bench.anom.start_ready_rate = 0.8;
  std::uniform_int_distribution<int> delay(60, 170);
  const uint32_t first = bench.anom.starts_taken;
  for (uint32_t ordinal = first; ordinal < first + 40; ++ordinal) bench.anom.delay_of[ordinal] = delay(rng);
  std::vector<uint32_t> ids;
  for (int i = 0; i < 24; ++i) {
    Event ev = bench.make_event(i & 1, rng);
    ev.allow_missing = true;
    ids.push_back(ev.id);
    bench.send(ev);
    if (i % 6 == 5) bench.drain();
  }
  bench.drain();

  // A failed row 20 of bank 0 cancels the pass of its event
  bench.anom.start_ready_rate = 1.0;
  bench.flip_network_bit(0, 20, 137 + 5);
  bench.flip_network_bit(0, 20, 137 + 90);
  bench.send(bench.make_event(0, rng, Expect::kReload));
  bench.run(400);
  bench.write_row(0, 20, bench.network(0).rows[20]);
  bench.finish_cfg();
  bench.reload_done(true);
  for (int i = 0; i < 4; ++i) {
    Event ev = bench.make_event(i & 1, rng);
    ev.allow_missing = true;
    ids.push_back(ev.id);
    bench.send(ev);
  }
  bench.drain();

  // A finish entry whose argmax result never matches times out and cancels its pass
  bench.anom.delay_of[bench.anom.starts_taken] = 600;
  bench.send(bench.make_event(1, rng, Expect::kReload));
  brn::Watchdog wait(5000);
  while (!bench.root()->brn_bnn__DOT__u_seq__DOT__finish_valid_reg) {
    bench.cycle();
    wait.tick();
  }
  bench.root()->brn_bnn__DOT__u_seq__DOT__finish_event_reg ^= 1;
  bench.run(300);
  for (int i = 0; i < 4; ++i) {
    Event ev = bench.make_event(i & 1, rng);
    ev.allow_missing = true;
    ids.push_back(ev.id);
    bench.send(ev);
  }
  bench.drain();
  bench.check_outcomes();

  int used = 0;
  int missed = 0;
  for (uint32_t id : ids) {
    const Event& ev = bench.events[id];
    CHECK(ev.classified);
    used += ev.anom_used;
    missed += ev.anom_started && !ev.anom_used;
  }
  std::printf("  %llu probes, %d results used, %d missed, %d starts refused, %zu cancels\n",
              static_cast<unsigned long long>(bench.link_probes), used, missed, bench.anom.refused,
              bench.anom.cancels.size());
  CHECK_GT(bench.link_probes, 10000u);
  CHECK_GT(used, 0);
  CHECK_GT(missed, 0);
  CHECK_GT(bench.anom.refused, 0);
  CHECK_EQ(bench.anom.cancels.size(), 2u);
  CHECK_EQ(bench.count_logs(kLogFsmRecover, kUnitCode), 1);
}

// With its gate request low the unit neither takes the presented event nor hands over
// the pending class record, although both sides are ready, and goes on when the gate opens
TEST_CASE(unit_gate_holds_state) {
  Bench bench;
  auto& rng = brn::rng();
  bench.reset();
  bench.wait_init();
  for (int bank = 0; bank < 2; ++bank) {
    Network net = bnn_model::random_network(rng);
    net.anom_enable = false;
    bench.load_network(bank, net);
    bench.bump_network_serial(bank, bank);
  }
  bench.finish_cfg();
  bench.restart_budget();
  auto* top = bench.top();
  auto* root = bench.root();

  // First class record pending on a stalled output
  bench.cls_ready_rate = 0.0;
  const Event first = bench.make_event(0, rng);
  bench.send(first);
  brn::Watchdog wait(2000);
  while (!top->m_cls_valid) {
    bench.cycle();
    wait.tick();
  }
  bench.run(4);

  // Gate closed, the second event presented and the output ready
  const auto record = top->m_cls_data;
  const int busy = top->busy;
  const int seq_state = root->brn_bnn__DOT__u_seq__DOT__seq_state_reg;
  const uint64_t edges = bench.unit_edges;
  bench.gate_open = false;
  bench.cls_ready_rate = 1.0;
  const Event second = bench.make_event(1, rng);
  bench.send(second);
  int input_offered = 0;
  int output_offered = 0;
  int moved = 0;
  for (int tick = 0; tick < 40; ++tick) {
    bench.cycle();
    input_offered += top->s_feat_valid && top->s_feat_ready;
    output_offered += top->m_cls_valid && top->m_cls_ready;
    if (!top->m_cls_valid || top->m_cls_data != record || top->busy != busy ||
        root->brn_bnn__DOT__u_seq__DOT__seq_state_reg != seq_state)
      ++moved;
  }
  CHECK_EQ(bench.unit_edges, edges);
  CHECK_EQ(moved, 0);
  CHECK_GT(input_offered, 0);
  CHECK_GT(output_offered, 0);
  CHECK(bench.class_cycles.empty());

  // Gate open again: both events are classified once, as the model gives them
  bench.gate_open = true;
  bench.drain();
  CHECK_GT(bench.unit_edges, edges);
  CHECK_EQ(bench.class_cycles.size(), 2u);
  CHECK(bench.events[first.id].classified);
  CHECK(bench.events[second.id].classified);
  bench.check_outcomes();
}

int main(int argc, char** argv) { return brn::run(argc, argv); }
