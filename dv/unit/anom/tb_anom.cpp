// ============================================================================
// tb_anom.cpp : anomaly unit testbench against the reference model
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "Vbrn_anom.h"
#include "Vbrn_anom___024root.h"
#include "anom_model.h"
#include "anom_names.h"
#include "test_runner.h"
#include "verilated.h"

using anom_model::Bits;
using anom_model::Network;
using anom_model::Result;
using anom_model::Row;

namespace {

// ---- Constants ------------------------------------------------------------------

constexpr int kMemoryBits = 209;
constexpr int kResetTicks = 4;
constexpr int kSpacing    = 143;

// ---- Wide signal access -----------------------------------------------------------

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
void put_vector(VlWide<N>& signal, int lsb, const Bits& value) {
  for (int i = 0; i < anom_model::kFeatures; ++i) put_bits(signal, lsb + i, value[i], 1);
}

Bits hex_bits(const std::string& text) {
  Bits value;
  for (std::size_t i = 0; i < text.size() && i < 32; ++i) {
    const int digit = std::stoi(text.substr(text.size() - 1 - i, 1), nullptr, 16);
    for (int k = 0; k < 4; ++k) value[4 * i + k] = (digit >> k) & 1;
  }
  return value;
}

Bits random_bits(std::mt19937_64& rng) {
  Bits value;
  for (int i = 0; i < anom_model::kFeatures; ++i) value[i] = (rng() >> 11) & 1;
  return value;
}

Bits all_ones() { return ~Bits(); }

using Word = std::vector<uint32_t>;

// ---- Observations -------------------------------------------------------------------

struct Start {
  int bank = 0;
  int pass = -1;  // -1 takes the next pass number
  Bits features;
  Bits care = all_ones();
  int threshold = 64;
};

struct Pass {
  int number;
  int bank;
  uint64_t tick;
  Result expected;
  bool cancelled = false;
  bool dropped = false;
  bool taken = false;
};

struct Offer {
  int pass;
  uint16_t data;
  uint64_t first;
  uint64_t last;
  bool taken = false;
};

struct Report {
  uint64_t tick;
  bool from_pass;
  int bank;
  int row;
};

struct Count {
  uint64_t tick;
  int corrected;
  int uncorrectable;
};

struct ScrubGrant {
  uint64_t request;
  uint64_t grant;
  int addr;
};

struct ScrubResponse {
  uint64_t tick;
  bool corrected;
  bool uncorrectable;
};

struct CfgWrite {
  int bank;
  int table;
  int addr;
  uint32_t data;
};

struct CfgAccept {
  uint64_t tick;
  CfgWrite write;
};

// ---- Bench ----------------------------------------------------------------------------

class Bench {
 public:
  Bench() : context_(brn::make_context()), top_(new Vbrn_anom(context_.get())) {
    root_ = top_->rootp;
    top_->clk_free = 0;
    top_->gate_request = 1;
    top_->rst_n = 0;
    top_->eval();
  }

  ~Bench() {
    top_->final();
    brn::write_coverage(*context_);
  }

  Vbrn_anom* top() { return top_.get(); }
  Vbrn_anom___024root* root() { return root_; }
  uint64_t tick() const { return tick_; }

  // ---- Channel settings ---------------------------------------------------------
  double result_ready_rate = 1.0;
  bool gated = false;
  bool gate_request = true;
  bool cancel_holds_ready = true;
  uint64_t gated_ticks = 0;
  uint64_t closed_ticks = 0;
  uint64_t gate_errors = 0;
  uint64_t budget = 400000;

  // ---- Observations ------------------------------------------------------------------
  std::deque<Pass> passes;
  std::vector<Offer> offers;
  std::vector<Report> reports;
  std::vector<Count> counts;
  std::vector<ScrubGrant> grants;
  std::vector<ScrubResponse> responses;
  std::vector<CfgAccept> accepted;
  std::vector<uint64_t> recover_ticks;
  std::vector<uint64_t> select_ticks;
  std::vector<uint64_t> refused_ticks;
  std::vector<uint64_t> ready_ticks;
  int last_start_taken = 0;

  // ---- Reset and initialization ----------------------------------------------------
  void reset(int ticks = kResetTicks) {
    top_->rst_n = 0;
    for (int i = 0; i < ticks; ++i) {
      cycle();
      check_reset_outputs(i > 0);
    }
    top_->rst_n = 1;
    reset_end_ = tick_;
    next_pass_ = 0;
    passes.clear();
    for (auto& net : networks_) net = anom_model::zero_network();
    for (auto& rows : failed_rows_) rows.clear();
  }

  void check_reset_outputs(bool settled) {
    CHECK_EQ(static_cast<int>(top_->init_done), 0);
    CHECK_EQ(static_cast<int>(top_->s_start_ready), 0);
    CHECK_EQ(static_cast<int>(top_->m_result_valid), 0);
    CHECK_EQ(static_cast<int>(top_->ue_valid), 0);
    CHECK_EQ(static_cast<int>(top_->recover_pulse), 0);
    CHECK_EQ(static_cast<int>(top_->cfg_wr_ready), 0);
    CHECK_EQ(static_cast<int>(top_->s_scrub_ready), 0);
    CHECK_EQ(static_cast<int>(top_->scrub_rsp_valid), 0);
    CHECK_EQ(static_cast<int>(top_->fn_corrected), 0);
    CHECK_EQ(static_cast<int>(top_->fn_uncorrectable), 0);
    if (settled) CHECK_EQ(static_cast<int>(top_->sram_select), 0);
  }

  uint64_t reset_end() const { return reset_end_; }

  void wait_init() {
    uint64_t waited = 0;
    while (!top_->init_done) {
      cycle();
      REQUIRE(++waited <= 2 * anom_model::kInitTicks);
    }
  }

  // ---- Memory access ------------------------------------------------------------------
  VlWide<7>& memory(int word) { return ANOM_RAM(root_)[word]; }

  Word raw(int word) {
    Word value(7);
    for (int i = 0; i < 7; ++i) value[i] = memory(word)[i];
    return value;
  }

  void flip(int word, int bit) { memory(word)[bit / 32] ^= 1u << (bit % 32); }

  // ---- Model state ----------------------------------------------------------------------
  Network& network(int bank) { return networks_[bank]; }
  std::set<int>& failed_rows(int bank) { return failed_rows_[bank]; }

  Result expect(const Start& start, int number) const {
    if (!failed_rows_[start.bank].empty()) return anom_model::failed(number);
    Result result = anom_model::evaluate(networks_[start.bank], start.features, start.care, start.threshold);
    result.pass = number;
    return result;
  }

  // ---- Configuration writes --------------------------------------------------------------
  std::deque<CfgWrite> cfg_queue;

  void write_row(int bank, int row, const Row& content, bool update_model = true) {
    for (const auto& word : anom_model::row_words(row, content))
      cfg_queue.push_back({bank, anom_model::kTable, word.addr, word.data});
    if (update_model && row < anom_model::kRows) {
      networks_[bank].rows[row] = content;
      failed_rows_[bank].erase(row);
    }
  }

  void load_network(int bank, const Network& net) {
    for (int r = 0; r < anom_model::kRows; ++r) write_row(bank, r, net.rows[r]);
  }

  void finish_cfg() {
    uint64_t guard = 0;
    while (!cfg_queue.empty()) {
      cycle();
      REQUIRE(++guard < 100000);
    }
    run(8);
  }

  // ---- Starts, cancels and scrub requests --------------------------------------------------
  // The classifier offers a start in one tick only. With wait_ready the bench holds it
  // back until s_start_ready is high, as a classifier that spaces its events would.
  void offer(const Start& start, bool wait_ready = true) {
    offer_ = start;
    offer_pending_ = true;
    offer_wait_ = wait_ready;
  }

  // Offers the start and runs until it is taken, returning its tick
  uint64_t start_pass(const Start& start) {
    offer(start);
    uint64_t guard = 0;
    while (offer_pending_) {
      cycle();
      REQUIRE(++guard < 5000);
    }
    REQUIRE(!passes.empty());
    return passes.back().tick;
  }

  void cancel(int number) {
    cancel_pending_ = true;
    cancel_number_ = number;
  }

  void scrub(int addr) {
    scrub_pending_ = true;
    scrub_addr_ = addr;
    scrub_request_ = tick_;
  }

  bool scrub_pending() const { return scrub_pending_; }
  bool offer_pending() const { return offer_pending_; }
  int next_pass() const { return next_pass_; }

  // ---- One clock --------------------------------------------------------------------------
  void cycle() {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    auto& rng = brn::rng();

    // A cancel goes out with the ready low, so the cancelled result cannot be taken in its tick
    top_->m_result_ready = unit(rng) < result_ready_rate && !(cancel_pending_ && cancel_holds_ready);
    top_->cancel_valid = cancel_pending_;
    top_->cancel_pass = cancel_number_;
    cancel_pending_ = false;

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
    top_->s_scrub_valid = scrub_pending_;
    top_->s_scrub_addr = scrub_addr_;
    top_->gate_request = gate_request;

    // Bench time counts the unit's own clock, which its gate stops while gate_request is low
    const bool open = !top_->rst_n || gate_request;

    top_->s_start_valid = 0;
    top_->eval();
    const bool start_ready = top_->s_start_ready;
    if (start_ready && top_->rst_n && open) ready_ticks.push_back(tick_);
    bool offering = false;
    if (offer_pending_ && (!offer_wait_ || start_ready)) {
      const int number = offer_.pass >= 0 ? offer_.pass : next_pass_;
      top_->s_start_valid = 1;
      put_vector(top_->s_start_data, 0, offer_.features);
      put_vector(top_->s_start_data, 128, offer_.care);
      put_bits(top_->s_start_data, 256, offer_.bank, 1);
      put_bits(top_->s_start_data, 257, number, 3);
      put_bits(top_->s_start_data, 260, offer_.threshold, 8);
      top_->eval();
      offering = true;
    }
    if (open) observe(offering);

    // The gate request of the anomaly clock, as the top level forms it
    const bool request = top_->busy || top_->s_start_valid || top_->cancel_valid || top_->cfg_wr_valid ||
                         top_->s_scrub_valid || !top_->rst_n;
    if (gated && !request) {
      ++gated_ticks;
    } else {
      top_->clk_free = 1;
      top_->eval();
      check_gate(open);
      top_->clk_free = 0;
      top_->eval();
      check_gate(false);
    }
    if (open) {
      ++tick_;
    } else {
      ++closed_ticks;
    }

    if (context_->gotError()) {
      FAIL_CHECK("assertion failed near tick " << tick_);
      context_->gotError(false);
    }
    if (tick_ + closed_ticks > budget) throw brn::WatchdogExpired("watchdog: test exceeded its tick budget");
  }

  void run(uint64_t count) {
    for (uint64_t i = 0; i < count; ++i) cycle();
  }

  // Holds gate_request low for the given ticks and returns the ticks in which an
  // output moved. The caller keeps the inputs steady, so no output may change.
  uint64_t hold_closed(uint64_t count) {
    const std::vector<uint64_t> before = outputs();
    uint64_t moved = 0;
    gate_request = false;
    for (uint64_t i = 0; i < count; ++i) {
      cycle();
      moved += outputs() != before;
    }
    gate_request = true;
    return moved;
  }

  std::vector<uint64_t> outputs() const {
    const Vbrn_anom& d = *top_;
    return {d.init_done,               d.busy,
            d.s_start_ready,           d.m_result_valid,
            d.m_result_data,           d.ue_valid,
            d.ue_from_pass,            d.ue_bank,
            d.ue_row,                  d.recover_pulse,
            d.cfg_wr_ready,            d.s_scrub_ready,
            d.scrub_rsp_valid,         d.scrub_rsp_corrected,
            d.scrub_rsp_uncorrectable, d.fn_corrected,
            d.fn_uncorrectable,        d.sram_select};
  }

  void run_to(uint64_t tick) {
    while (tick_ < tick) cycle();
  }

  // Runs until no pass, result or access is left and busy has been low for a while
  void drain(uint64_t limit = 20000) {
    uint64_t guard = 0;
    int idle = 0;
    while (idle < 4) {
      cycle();
      const bool quiet = !offer_pending_ && !scrub_pending_ && cfg_queue.empty() && !top_->busy;
      idle = quiet ? idle + 1 : 0;
      REQUIRE(++guard < limit);
    }
  }

  // Every pass started was taken, cancelled or dropped as its case expected
  void check_outcomes() {
    for (const Pass& pass : passes) {
      if (!pass.taken && !pass.cancelled && !pass.dropped)
        FAIL_CHECK("pass " << pass.number << " started in tick " << pass.tick << " gave no result");
    }
  }

  Offer* offer_of(int number, uint64_t after) {
    for (Offer& item : offers)
      if (item.pass == number && item.first >= after) return &item;
    return nullptr;
  }

  int selects_between(uint64_t first, uint64_t last) const {
    int count = 0;
    for (uint64_t tick : select_ticks) count += tick >= first && tick <= last;
    return count;
  }

 private:
  void observe(bool offering) {
    if (!top_->rst_n) return;

    // Start
    last_start_taken = 0;
    if (offering) {
      if (top_->s_start_ready) {
        const int number = offer_.pass >= 0 ? offer_.pass : next_pass_;
        CHECK(top_->init_done);
        Pass pass{number, offer_.bank, tick_, expect(offer_, number)};
        passes.push_back(pass);
        next_pass_ = (number + 1) & 7;
        last_start_taken = 1;
      } else {
        refused_ticks.push_back(tick_);
      }
      offer_pending_ = false;
    }

    // Results
    if (top_->m_result_valid) {
      const uint16_t data = top_->m_result_data;
      const int number = data & 7;
      if (offers.empty() || offers.back().last + 1 != tick_ || offers.back().data != data) {
        offers.push_back({number, data, tick_, tick_});
      } else {
        offers.back().last = tick_;
      }
      if (top_->m_result_ready) {
        offers.back().taken = true;
        take(data);
      }
    }

    // Reports and counts
    if (top_->ue_valid)
      reports.push_back({tick_, top_->ue_from_pass != 0, top_->ue_bank, top_->ue_row});
    if (top_->recover_pulse) recover_ticks.push_back(tick_);
    if (top_->fn_corrected || top_->fn_uncorrectable)
      counts.push_back({tick_, top_->fn_corrected, top_->fn_uncorrectable});
    if (top_->sram_select) select_ticks.push_back(tick_);

    // Scrub port
    if (scrub_pending_ && top_->s_scrub_ready) {
      CHECK(top_->init_done);
      grants.push_back({scrub_request_, tick_, scrub_addr_});
      scrub_pending_ = false;
    }
    const bool response_due = !grants.empty() && grants.back().grant + anom_model::kScrubLatency == tick_;
    if (top_->scrub_rsp_valid != response_due)
      FAIL_CHECK("scrub response " << int(top_->scrub_rsp_valid) << " in tick " << tick_ << ", due " << response_due);
    if (top_->scrub_rsp_valid) {
      responses.push_back({tick_, top_->scrub_rsp_corrected != 0, top_->scrub_rsp_uncorrectable != 0});
      if (top_->scrub_rsp_corrected && top_->scrub_rsp_uncorrectable)
        FAIL_CHECK("scrub response in tick " << tick_ << " is both corrected and uncorrectable");
    } else if (top_->scrub_rsp_corrected || top_->scrub_rsp_uncorrectable) {
      FAIL_CHECK("scrub flags without a response in tick " << tick_);
    }

    // Write bus
    if (top_->cfg_wr_ready && !cfg_queue.empty()) {
      CHECK_EQ(cfg_queue.front().table, anom_model::kTable);
      accepted.push_back({tick_, cfg_queue.front()});
      cfg_queue.pop_front();
    }

    // Activity
    {
      const bool holding = top_->m_result_valid || top_->sram_select || top_->ue_valid ||
                           top_->recover_pulse || !top_->init_done;
      if (holding && !top_->busy) FAIL_CHECK("busy low in tick " << tick_ << " while the unit holds work");
      for (const ScrubGrant& grant : grants) {
        if (tick_ > grant.grant && tick_ <= grant.grant + anom_model::kScrubLatency + 1 && !top_->busy)
          FAIL_CHECK("busy low in tick " << tick_ << " with a scrub response due");
      }
      if (in_pass() && !top_->busy) FAIL_CHECK("busy low in tick " << tick_ << " during a pass");
    }
  }

  void check_gate(bool expected) {
    const bool clock = root_->brn_anom__DOT__clk;
    if (clock == expected) return;
    if (gate_errors++ == 0)
      FAIL_CHECK("unit clock " << clock << " with clk_free " << int(top_->clk_free) << " near tick " << tick_);
  }

  // A started pass neither offered, cancelled nor at its limit
  bool in_pass() const {
    if (passes.empty()) return false;
    const Pass& pass = passes.back();
    if (pass.cancelled || pass.dropped || pass.taken) return false;
    if (tick_ <= pass.tick) return false;
    for (const Offer& item : offers)
      if (item.pass == pass.number && item.first > pass.tick) return false;
    return tick_ < pass.tick + anom_model::kPassLimit;
  }

  // A taken result must be the oldest pass still waiting for one
  void take(uint16_t data) {
    const int number = data & 7;
    for (Pass& pass : passes) {
      if (pass.taken || pass.cancelled || pass.dropped) continue;
      if (pass.number != number) {
        FAIL_CHECK("tick " << tick_ << ": result of pass " << number << " taken while pass " << pass.number
                           << " of tick " << pass.tick << " waits");
        pass.dropped = true;
        continue;
      }
      pass.taken = true;
      const Result& want = pass.expected;
      const bool uncorrectable = (data >> 12) & 1;
      const bool flag = (data >> 11) & 1;
      const int score = (data >> 3) & 0xff;
      if (uncorrectable != want.uncorrectable || flag != want.flag || score != want.score) {
        FAIL_CHECK("tick " << tick_ << ": pass " << number << " of tick " << pass.tick << " gave uncorrectable "
                           << uncorrectable << " flag " << flag << " score " << score << ", model "
                           << want.uncorrectable << " " << want.flag << " " << want.score);
      } else {
        brn::note_check();
      }
      const uint64_t first = offers.back().first;
      if (first > pass.tick + anom_model::kPassLimit)
        FAIL_CHECK("pass " << number << " of tick " << pass.tick << " offered its result in tick " << first);
      return;
    }
    FAIL_CHECK("tick " << tick_ << ": result of pass " << number << " taken with no pass waiting");
  }

  std::shared_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbrn_anom> top_;
  Vbrn_anom___024root* root_ = nullptr;
  uint64_t tick_ = 0;
  uint64_t reset_end_ = 0;

  Network networks_[anom_model::kBanks];
  std::set<int> failed_rows_[anom_model::kBanks];

  Start offer_;
  bool offer_pending_ = false;
  bool offer_wait_ = true;
  int next_pass_ = 0;
  bool cancel_pending_ = false;
  int cancel_number_ = 0;
  bool scrub_pending_ = false;
  int scrub_addr_ = 0;
  uint64_t scrub_request_ = 0;
};

// ---- Helpers -----------------------------------------------------------------------------

void bring_up(Bench& bench, std::mt19937_64& rng, bool load = true) {
  bench.reset();
  bench.wait_init();
  if (load) {
    for (int bank = 0; bank < anom_model::kBanks; ++bank)
      bench.load_network(bank, anom_model::random_network(rng));
    bench.finish_cfg();
  }
}

Start random_start(int bank, std::mt19937_64& rng) {
  Start start;
  start.bank = bank;
  start.features = random_bits(rng);
  if (rng() % 3 == 0) start.care = anom_model::care_mask(static_cast<uint16_t>(~(1u << (rng() % 16))));
  start.threshold = static_cast<int>(20 + rng() % 80);
  return start;
}

// Result of pass with no stolen tick must be offered exactly kResultTick after its start
void check_plain_pass(Bench& bench, uint64_t start_tick, int number) {
  const Offer* offer = bench.offer_of(number, start_tick + 1);
  REQUIRE(offer != nullptr);
  CHECK_EQ(offer->first - start_tick, static_cast<uint64_t>(anom_model::kResultTick));
  CHECK_EQ(bench.selects_between(start_tick + 1, start_tick + 70), anom_model::kRows);
  CHECK_EQ(bench.selects_between(start_tick + 2, start_tick + 65), anom_model::kRows);
}

// Stolen ticks: the result comes one tick later for every access the pass made room for
void check_stolen(Bench& bench, uint64_t start_tick, int number, int stolen) {
  const Offer* offer = bench.offer_of(number, start_tick + 1);
  REQUIRE(offer != nullptr);
  const uint64_t delay = offer->first - start_tick - anom_model::kResultTick;
  CHECK_EQ(delay, static_cast<uint64_t>(stolen));
  CHECK_EQ(bench.selects_between(start_tick + 2, start_tick + 65 + delay), anom_model::kRows + stolen);
}

// ---- ONNX cases ------------------------------------------------------------------------------

struct OnnxCase {
  int network;
  Bits features;
  Bits care;
  int threshold;
  int score;
  int flag;
};

bool read_onnx_cases(const std::string& path, std::map<int, Network>& networks, std::vector<OnnxCase>& cases) {
  std::ifstream input(path);
  if (!input) return false;
  std::string line;
  int current = -1;
  while (std::getline(input, line)) {
    std::istringstream fields(line);
    std::string kind;
    fields >> kind;
    if (kind == "network") {
      fields >> current;
    } else if (kind == "row") {
      int row = 0;
      std::string weights;
      fields >> row >> weights;
      if (current < 0 || row < 0 || row >= anom_model::kRows) return false;
      Row& target = networks[current].rows[row];
      target.weights = hex_bits(weights);
      for (auto& threshold : target.thresholds) {
        std::string text;
        fields >> text;
        threshold = static_cast<uint16_t>(std::stoul(text, nullptr, 16));
      }
    } else if (kind == "case") {
      OnnxCase item;
      std::string features, care;
      fields >> item.network >> features >> care >> item.threshold >> item.score >> item.flag;
      if (fields.fail()) return false;
      item.features = hex_bits(features);
      item.care = hex_bits(care);
      cases.push_back(item);
    } else if (!kind.empty()) {
      return false;
    }
  }
  return !networks.empty() && !cases.empty();
}

// ---- Tests -----------------------------------------------------------------------------------

// Initialization: exact timing, zero codewords, accesses held from the first tick after reset
TEST_CASE(init_and_first_tick) {
  Bench bench;
  auto& rng = brn::rng();
  bench.reset();
  const uint64_t reset_end = bench.reset_end();

  Row row;
  row.weights = random_bits(rng);
  for (auto& threshold : row.thresholds) threshold = static_cast<uint16_t>(rng());
  bench.write_row(1, 9, row);
  bench.scrub(anom_model::memory_word(0, 3));
  Start start = random_start(1, rng);
  bench.offer(start, false);
  bench.cycle();
  CHECK_EQ(bench.passes.size(), 0u);
  CHECK_EQ(bench.refused_ticks.size(), 1u);

  // A start offered in every tick of the initialization is refused
  while (!bench.top()->init_done) {
    bench.offer(start, false);
    bench.cycle();
    CHECK_EQ(bench.passes.size(), 0u);
    REQUIRE(bench.tick() - reset_end < 2 * anom_model::kInitTicks);
  }
  CHECK_EQ(bench.tick() - reset_end, static_cast<uint64_t>(anom_model::kInitTicks));
  bench.cycle();
  CHECK_EQ(bench.selects_between(reset_end, reset_end + anom_model::kInitTicks), anom_model::kWords);
  CHECK_EQ(bench.selects_between(reset_end, reset_end + 1), 0);
  bench.drain();
  REQUIRE(!bench.grants.empty());
  CHECK_GE(bench.grants[0].grant, reset_end + anom_model::kInitTicks);

  REQUIRE(bench.responses.size() == 1);
  CHECK(!bench.responses[0].corrected);
  CHECK(!bench.responses[0].uncorrectable);

  // Every word but the written row holds the zero codeword
  for (int word = 0; word < anom_model::kWords; ++word) {
    if (word == anom_model::memory_word(1, 9)) continue;
    const Word value = bench.raw(word);
    bool zero = true;
    for (uint32_t part : value) zero = zero && part == 0;
    if (!zero) FAIL_CHECK("word " << word << " is not the zero codeword after initialization");
  }

  // Zero rows give every hidden bit and output 1, and row 9 of bank 1 is kept
  for (int i = 0; i < 6; ++i) {
    const uint64_t taken = bench.start_pass(random_start(i & 1, rng));
    bench.run_to(taken + kSpacing);
  }
  bench.drain();
  CHECK(bench.reports.empty());
  CHECK(bench.counts.empty());
  bench.check_outcomes();
}

// Design against the onnxruntime scores and the reference model on the same cases
TEST_CASE(onnx_networks) {
  std::string path;
  if (!brn::plusarg_value("onnx", path)) {
    FAIL_CHECK("no +onnx=FILE with the onnxruntime scores was given");
    return;
  }
  std::map<int, Network> networks;
  std::vector<OnnxCase> cases;
  if (!read_onnx_cases(path, networks, cases)) {
    FAIL_CHECK("cannot read the onnxruntime scores from " << path);
    return;
  }

  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng, false);
  int compared = 0;
  int model_differs = 0;
  for (auto it = networks.begin(); it != networks.end(); ++it) {
    const int bank = it->first & 1;
    bench.drain();
    bench.load_network(bank, it->second);
    bench.finish_cfg();
    for (const OnnxCase& item : cases) {
      if (item.network != it->first) continue;
      Start start;
      start.bank = bank;
      start.features = item.features;
      start.care = item.care;
      start.threshold = item.threshold;
      const Result model = anom_model::evaluate(it->second, item.features, item.care, item.threshold);
      if (model.score != item.score || model.flag != (item.flag != 0)) ++model_differs;

      const uint64_t taken = bench.start_pass(start);
      const int number = bench.passes.back().number;
      bench.passes.back().expected.score = item.score;
      bench.passes.back().expected.flag = item.flag != 0;
      bench.run_to(taken + kSpacing);
      const Offer* offer = bench.offer_of(number, taken + 1);
      REQUIRE(offer != nullptr);
      CHECK_EQ(offer->first - taken, static_cast<uint64_t>(anom_model::kResultTick));
      ++compared;
    }
  }
  bench.drain();
  bench.check_outcomes();
  CHECK_EQ(model_differs, 0);
  CHECK_EQ(compared, static_cast<int>(cases.size()));
  std::printf("  %d onnxruntime scores of %zu networks compared\n", compared, networks.size());
}

// Random networks, vectors and care masks at the classifier spacing and closer
TEST_CASE(random_passes) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  int flagged = 0;

  // Classifier spacing, each pass on its own
  for (int i = 0; i < 60; ++i) {
    const uint64_t taken = bench.start_pass(random_start(static_cast<int>(rng() & 1), rng));
    flagged += bench.passes.back().expected.flag;
    bench.run_to(taken + kSpacing);
    check_plain_pass(bench, taken, bench.passes.back().number);
  }

  // Starts as soon as the unit takes them, results taken at random
  bench.result_ready_rate = 0.5;
  for (int i = 0; i < 80; ++i) {
    const uint64_t taken = bench.start_pass(random_start(static_cast<int>(rng() & 1), rng));
    flagged += bench.passes.back().expected.flag;
    if (i > 0) CHECK_GE(taken - bench.passes[bench.passes.size() - 2].tick, 64u);
  }
  bench.drain();
  bench.check_outcomes();
  CHECK_GT(flagged, 0);
  CHECK_LT(flagged, 140);
  std::printf("  %zu passes, %d flagged by the model\n", bench.passes.size(), flagged);
}

// Random traffic: starts offered once, cancels, scrub reads and corrected upsets together
TEST_CASE(random_traffic) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.result_ready_rate = 0.7;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::map<int, Word> dirty;
  int flips = 0;
  int cancels = 0;
  int stray_cancels = 0;

  for (int tick = 0; tick < 30000; ++tick) {
    if (!bench.offer_pending() && unit(rng) < 0.03) bench.offer(random_start(static_cast<int>(rng() & 1), rng), false);
    if (!bench.scrub_pending() && unit(rng) < 0.02) bench.scrub(static_cast<int>(rng() % anom_model::kWords));

    // Cancel of a pass that has no result taken yet, or of a number nobody holds
    const double draw = unit(rng);
    if (draw < 0.006) {
      std::vector<Pass*> open;
      for (Pass& pass : bench.passes)
        if (!pass.taken && !pass.cancelled && !pass.dropped) open.push_back(&pass);
      if (draw < 0.003 && !open.empty()) {
        Pass* victim = open[rng() % open.size()];
        bench.cancel(victim->number);
        victim->cancelled = true;
        ++cancels;
      } else {
        int number = static_cast<int>(rng() & 7);
        bool held = false;
        for (const Pass* pass : open) held = held || pass->number == number;
        if (!held) {
          bench.cancel(number);
          ++stray_cancels;
        }
      }
    }

    // Single upsets of clean words
    if (unit(rng) < 0.002) {
      const int word = static_cast<int>(rng() % anom_model::kWords);
      if (!dirty.count(word)) {
        dirty[word] = bench.raw(word);
        bench.flip(word, static_cast<int>(rng() % kMemoryBits));
        ++flips;
      }
    }
    bench.cycle();
    for (auto it = dirty.begin(); it != dirty.end();)
      it = bench.raw(it->first) == it->second ? dirty.erase(it) : std::next(it);
  }

  // Upsets left are found by the scrub
  bench.drain();
  for (const auto& item : std::map<int, Word>(dirty)) {
    bench.scrub(item.first);
    bench.drain();
    CHECK(bench.raw(item.first) == item.second);
  }
  int reported = 0;
  for (const Count& count : bench.counts) reported += count.corrected;
  for (const ScrubResponse& response : bench.responses) reported += response.corrected;
  CHECK_EQ(reported, flips);
  CHECK(bench.reports.empty());
  bench.check_outcomes();

  int taken = 0;
  for (const Pass& pass : bench.passes) taken += pass.taken;
  std::printf("  %zu passes (%d taken, %d cancelled), %zu starts refused, %d stray cancels, %d upsets\n",
              bench.passes.size(), taken, cancels, bench.refused_ticks.size(), stray_cancels, flips);
  CHECK_GT(cancels, 10);
  CHECK_GT(flips, 10);
  CHECK_GT(bench.refused_ticks.size(), 10u);
}

// Start ready rule: low while rows remain, low with two results held or due
TEST_CASE(start_ready_rule) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.result_ready_rate = 0.0;

  const uint64_t first = bench.start_pass(random_start(0, rng));
  for (uint64_t t = first + 1; t < first + anom_model::kLastRead; ++t) {
    bench.offer(random_start(1, rng), false);
    bench.cycle();
    CHECK_EQ(bench.last_start_taken, 0);
  }
  bench.run_to(first + 66);
  CHECK(bench.top()->s_start_ready);
  uint64_t first_ready = 0;
  for (uint64_t tick : bench.ready_ticks)
    if (tick > first && first_ready == 0) first_ready = tick;
  std::printf("  ready again in tick S+%llu\n", static_cast<unsigned long long>(first_ready - first));
  CHECK_EQ(first_ready, first + anom_model::kLastRead + 1);

  // Second pass behind one held result
  const uint64_t second = bench.start_pass(random_start(1, rng));
  CHECK_LE(second, first + 66);
  bench.run_to(second + 66);
  for (uint64_t t = second + 66; t < second + 80; ++t) {
    bench.offer(random_start(0, rng), false);
    bench.cycle();
    CHECK_EQ(bench.last_start_taken, 0);
  }

  // Two held: refused starts make no result
  const std::size_t refused = bench.refused_ticks.size();
  for (int i = 0; i < 20; ++i) {
    bench.offer(random_start(0, rng), false);
    bench.cycle();
  }
  CHECK_EQ(bench.refused_ticks.size() - refused, 20u);
  CHECK_EQ(bench.passes.size(), 2u);

  // One taken frees a place for the next start
  bench.result_ready_rate = 1.0;
  bench.cycle();
  bench.result_ready_rate = 0.0;
  bench.run(2);
  CHECK(bench.top()->s_start_ready);
  bench.result_ready_rate = 1.0;
  bench.start_pass(random_start(0, rng));
  bench.drain();
  CHECK_EQ(bench.passes.size(), 3u);
  for (const Offer& item : bench.offers) {
    bool known = false;
    for (const Pass& pass : bench.passes) known = known || pass.number == item.pass;
    CHECK(known);
  }
  bench.check_outcomes();
}

// ANOM_THRESH boundary: equal flags, threshold 0 flags every pass, above 128 none
TEST_CASE(threshold_boundary) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng, false);

  // Zero network: every output is 1, so the score counts the zero features under care
  Start start;
  start.bank = 0;
  start.features = Bits();
  start.care = all_ones();
  const int thresholds[] = {0, 1, 127, 128, 129, 200, 255};
  for (int threshold : thresholds) {
    start.threshold = threshold;
    const uint64_t taken = bench.start_pass(start);
    CHECK_EQ(bench.passes.back().expected.score, 128);
    CHECK_EQ(bench.passes.back().expected.flag, threshold <= 128);
    bench.run_to(taken + kSpacing);
  }

  bench.load_network(0, anom_model::random_network(rng));
  bench.load_network(1, anom_model::random_network(rng));
  bench.finish_cfg();
  for (int i = 0; i < 24; ++i) {
    Start item = random_start(i & 1, rng);
    const int score = anom_model::evaluate(bench.network(item.bank), item.features, item.care, 0).score;
    const int choices[] = {score, score + 1, score - 1, 0, 129 + static_cast<int>(rng() % 127)};
    item.threshold = std::max(0, std::min(255, choices[i % 5]));
    const uint64_t taken = bench.start_pass(item);
    bench.run_to(taken + kSpacing);
  }
  bench.drain();
  bench.check_outcomes();
}

// A cancel in every tick from before the start to past the result, with the result held
TEST_CASE(cancel_every_tick) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);

  for (int offset = -1; offset <= anom_model::kResultTick + 4; ++offset) {
    bench.result_ready_rate = 0.0;
    const Start start = random_start(offset & 1, rng);
    const int number = bench.next_pass();

    // After the drain the start is taken in the tick it is offered
    if (offset < 0) {
      bench.cancel(number);
      bench.cycle();
    }
    bench.offer(start);
    if (offset == 0) bench.cancel(number);
    bench.cycle();
    REQUIRE(!bench.offer_pending());
    REQUIRE(bench.last_start_taken == 1);
    const uint64_t taken = bench.passes.back().tick;
    REQUIRE(taken + 1 == bench.tick());
    const uint64_t cancel_tick = taken + static_cast<uint64_t>(std::max(offset, 0));
    if (offset >= 0) bench.passes.back().cancelled = true;
    if (offset > 0) {
      bench.run_to(cancel_tick);
      bench.cancel(number);
    }
    bench.run_to(taken + 300);

    const Offer* offer = bench.offer_of(number, taken + 1);
    if (offset < 0) {
      REQUIRE(offer != nullptr);
      CHECK_EQ(offer->first - taken, static_cast<uint64_t>(anom_model::kResultTick));
    } else if (offset < anom_model::kResultTick) {
      if (offer != nullptr) FAIL_CHECK("cancel at S+" << offset << ": pass " << number << " still gave a result");
      const int reads = std::min(offset, anom_model::kRows);
      const int seen = bench.selects_between(taken + 2, taken + 200);
      if (seen != reads)
        FAIL_CHECK("cancel at S+" << offset << ": " << seen << " rows read, " << reads << " expected");
    } else {
      REQUIRE(offer != nullptr);
      CHECK_EQ(offer->first - taken, static_cast<uint64_t>(anom_model::kResultTick));
      CHECK_EQ(offer->last, cancel_tick);
    }

    // The unit idles, and the next pass is unaffected
    bench.result_ready_rate = 1.0;
    bench.drain();
    const uint64_t next = bench.start_pass(random_start(1, rng));
    bench.run_to(next + kSpacing);
    check_plain_pass(bench, next, bench.passes.back().number);
  }

  // Cancels of other numbers in every tick of a pass are ignored
  const uint64_t taken = bench.start_pass(random_start(0, rng));
  const int number = bench.passes.back().number;
  for (uint64_t t = taken; t < taken + 80; ++t) {
    bench.cancel((number + 1 + static_cast<int>(t % 7)) & 7);
    bench.cycle();
  }
  bench.drain();
  check_plain_pass(bench, taken, number);
  bench.check_outcomes();
}

// Cancel of held results: in every tick of the hold, and either of two entries
TEST_CASE(cancel_held_results) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  for (int offset = 0; offset < anom_model::kHoldTicks; ++offset) {
    bench.result_ready_rate = 0.0;
    const uint64_t taken = bench.start_pass(random_start(0, rng));
    const int number = bench.passes.back().number;
    const uint64_t entered = taken + anom_model::kResultTick;
    bench.run_to(entered + offset);
    bench.cancel(number);
    bench.passes.back().cancelled = true;
    bench.cycle();
    CHECK_EQ(static_cast<int>(bench.top()->m_result_valid), 0);
    bench.drain();
    const Offer* offer = bench.offer_of(number, taken);
    REQUIRE(offer != nullptr);
    CHECK_EQ(offer->first, entered);
    CHECK_EQ(offer->last, entered + offset);
  }

  // Two held: cancel the newer, then the older is still offered first
  for (int newer = 0; newer < 2; ++newer) {
    bench.result_ready_rate = 0.0;
    const uint64_t first = bench.start_pass(random_start(0, rng));
    const int first_number = bench.passes.back().number;
    const uint64_t second = bench.start_pass(random_start(1, rng));
    const int second_number = bench.passes.back().number;
    bench.run_to(second + anom_model::kResultTick + 5);
    const int victim = newer ? second_number : first_number;
    bench.cancel(victim);
    for (Pass& pass : bench.passes)
      if (pass.tick == (newer ? second : first)) pass.cancelled = true;
    bench.cycle();
    bench.run(3);
    REQUIRE(bench.top()->m_result_valid);
    CHECK_EQ(static_cast<int>(bench.top()->m_result_data & 7), newer ? first_number : second_number);
    bench.result_ready_rate = 1.0;
    bench.drain();
    (void)first;
  }

  // The older result taken in the tick that the newer is cancelled, and the other way round
  for (int newer = 0; newer < 2; ++newer) {
    bench.result_ready_rate = 0.0;
    bench.start_pass(random_start(0, rng));
    Pass& first = bench.passes.back();
    const int first_number = first.number;
    const uint64_t second = bench.start_pass(random_start(1, rng));
    Pass& last = bench.passes.back();
    bench.run_to(second + anom_model::kResultTick + 3);
    bench.result_ready_rate = 1.0;
    bench.cancel_holds_ready = false;
    if (newer) {
      bench.cancel(last.number);
      last.cancelled = true;
    } else {
      // The older result is taken in the tick of its own cancel, so the cancel finds nothing
      bench.cancel(first_number);
    }
    bench.cycle();
    bench.cancel_holds_ready = true;
    CHECK(first.taken);
    bench.drain();
    if (!newer) CHECK(last.taken);
  }

  // A cancel of the running pass leaves the older result that is held
  for (int offset : {1, 30, 64, 69}) {
    bench.result_ready_rate = 0.0;
    const uint64_t older = bench.start_pass(random_start(0, rng));
    const int older_number = bench.passes.back().number;
    const uint64_t running = bench.start_pass(random_start(1, rng));
    const int running_number = bench.passes.back().number;
    bench.run_to(running + offset);
    bench.cancel(running_number);
    bench.passes.back().cancelled = true;
    bench.run_to(running + kSpacing);
    CHECK(bench.offer_of(running_number, running + 1) == nullptr);
    REQUIRE(bench.top()->m_result_valid);
    CHECK_EQ(static_cast<int>(bench.top()->m_result_data & 7), older_number);
    bench.result_ready_rate = 1.0;
    bench.drain();
    (void)older;
  }

  // A cancel of a number neither running nor held leaves the held result
  bench.result_ready_rate = 0.0;
  const uint64_t taken = bench.start_pass(random_start(0, rng));
  const int number = bench.passes.back().number;
  bench.run_to(taken + 80);
  bench.cancel((number + 4) & 7);
  bench.run(4);
  CHECK(bench.top()->m_result_valid);
  bench.result_ready_rate = 1.0;
  bench.drain();
  bench.check_outcomes();
}

// Results never taken are dropped 256 ticks after they entered, the next keeps its order
TEST_CASE(stale_results) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.result_ready_rate = 0.0;

  const uint64_t first = bench.start_pass(random_start(0, rng));
  const int first_number = bench.passes.back().number;
  bench.run_to(first + kSpacing);
  const uint64_t second = bench.start_pass(random_start(1, rng));
  const int second_number = bench.passes.back().number;
  CHECK_EQ(second, first + kSpacing);
  bench.run_to(second + anom_model::kResultTick + anom_model::kHoldTicks + 20);

  const uint64_t first_entry = first + anom_model::kResultTick;
  const uint64_t second_entry = second + anom_model::kResultTick;
  const Offer* older = bench.offer_of(first_number, first);
  const Offer* newer = bench.offer_of(second_number, second);
  REQUIRE(older != nullptr);
  REQUIRE(newer != nullptr);
  CHECK_EQ(older->first, first_entry);
  CHECK_EQ(older->last, first_entry + anom_model::kHoldTicks - 1);
  CHECK_EQ(newer->first, first_entry + anom_model::kHoldTicks);
  CHECK_EQ(newer->last, second_entry + anom_model::kHoldTicks - 1);
  CHECK_EQ(static_cast<int>(bench.top()->m_result_valid), 0);
  for (Pass& pass : bench.passes) pass.dropped = true;

  // The buffer and the gate are free again
  bench.drain();
  CHECK_EQ(static_cast<int>(bench.top()->busy), 0);
  bench.result_ready_rate = 1.0;
  const uint64_t next = bench.start_pass(random_start(0, rng));
  bench.run_to(next + kSpacing);
  check_plain_pass(bench, next, bench.passes.back().number);
  bench.drain();
  bench.check_outcomes();
}

// Scrub reads meeting a pass: same tick, during the reads, and the bounded wait
TEST_CASE(scrub_meets_pass) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  const int offsets[] = {-3, -1, 0, 1, 2, 5, 17, 40, 48, 49, 62, 63, 64, 65, 70};

  for (int offset : offsets) {
    const std::size_t granted = bench.grants.size();
    Start start = random_start(offset & 1, rng);
    uint64_t taken = 0;
    if (offset <= 0) {
      // The start tick is known only once the start is taken, so the scrub is timed
      // from a start offered while the port is idle
      bench.drain();
      REQUIRE(bench.top()->s_start_ready);
      for (int i = offset; i < 0; ++i) {
        if (i == offset) bench.scrub(static_cast<int>(rng() % anom_model::kWords));
        bench.cycle();
      }
      if (offset == 0) bench.scrub(static_cast<int>(rng() % anom_model::kWords));
      taken = bench.start_pass(start);
    } else {
      taken = bench.start_pass(start);
      bench.run_to(taken + offset);
      bench.scrub(static_cast<int>(rng() % anom_model::kWords));
    }
    bench.drain();
    REQUIRE(bench.grants.size() == granted + 1);
    const ScrubGrant& grant = bench.grants.back();
    const uint64_t wait = grant.grant - grant.request;
    const bool in_reads = grant.grant >= taken + anom_model::kFirstRead && grant.grant <= taken + anom_model::kLastRead;
    CHECK_LE(wait, static_cast<uint64_t>(anom_model::kMaxWait));
    if (offset > 0 && offset <= 48) {
      CHECK(in_reads);
      CHECK_GE(wait, 15u);
    }
    if (offset < 0) CHECK_LT(grant.grant, taken);
    if (offset == 0) CHECK_EQ(grant.grant, taken);

    // Response two ticks after the grant, clean
    bool answered = false;
    for (const ScrubResponse& response : bench.responses) {
      if (response.tick == grant.grant + anom_model::kScrubLatency) {
        answered = true;
        CHECK(!response.corrected);
        CHECK(!response.uncorrectable);
      }
    }
    CHECK(answered);
    check_stolen(bench, taken, bench.passes.back().number, in_reads && grant.grant > taken ? 1 : 0);
  }
  CHECK_EQ(bench.responses.size(), bench.grants.size());
  bench.check_outcomes();
}

// Row writes meeting a pass: same tick, during the reads, and the wait of the write bus
TEST_CASE(write_meets_pass) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  const int offsets[] = {-8, -2, -1, 0, 1, 3, 20, 45, 63, 64, 66};

  for (int offset : offsets) {
    const int bank = static_cast<int>(rng() & 1);
    Row row;
    row.weights = random_bits(rng);
    for (auto& threshold : row.thresholds) threshold = static_cast<uint16_t>(60 + rng() % 10);
    const int target = static_cast<int>(rng() % anom_model::kRows);

    // The pass runs on the other bank, so the written row cannot change its result
    bench.drain();
    const std::size_t before = bench.accepted.size();
    uint64_t taken = 0;
    if (offset <= 0) {
      // Words 0 to 4 go first, and word 5 is timed against the start
      bench.write_row(!bank, target, row);
      while (bench.accepted.size() < before + 5) bench.cycle();
      REQUIRE(bench.cfg_queue.size() == 1);
      const CfgWrite last = bench.cfg_queue.front();
      bench.cfg_queue.clear();
      bench.run(4);
      bench.cfg_queue.push_back(last);
      bench.run(static_cast<uint64_t>(-offset));
      taken = bench.start_pass(random_start(bank, rng));
    } else {
      taken = bench.start_pass(random_start(bank, rng));
      bench.run_to(taken + offset);
      bench.write_row(!bank, target, row);
    }

    // Word 6, accepted and dropped, shows when the row has had its port tick
    bench.cfg_queue.push_back({!bank, anom_model::kTable, (target << 5) | 6, static_cast<uint32_t>(rng())});
    bench.drain();

    REQUIRE(bench.accepted.size() == before + 7);
    const uint64_t word5 = bench.accepted[before + 5].tick;
    const uint64_t marker = bench.accepted[before + 6].tick;
    const uint64_t gap = marker - word5;
    CHECK_LE(gap, static_cast<uint64_t>(anom_model::kMaxWait + 1));
    const Offer* offer = bench.offer_of(bench.passes.back().number, taken + 1);
    REQUIRE(offer != nullptr);
    const uint64_t delay = offer->first - taken - anom_model::kResultTick;
    const bool in_reads = word5 > taken && word5 + 20 <= taken + anom_model::kLastRead;
    if (in_reads) {
      CHECK_GE(gap, 15u);
      CHECK_EQ(delay, 1u);
    } else {
      CHECK_LE(delay, 1u);
    }
    check_stolen(bench, taken, bench.passes.back().number, static_cast<int>(delay));
  }

  // Every row written meets the model
  for (int i = 0; i < 8; ++i) {
    const uint64_t taken = bench.start_pass(random_start(i & 1, rng));
    bench.run_to(taken + kSpacing);
  }
  bench.drain();
  bench.check_outcomes();
}

// Table writes that are accepted and dropped, and the write bus of other tables
TEST_CASE(table_write_rules) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  std::vector<Word> before;
  for (int word = 0; word < anom_model::kWords; ++word) before.push_back(bench.raw(word));

  // Words 6 to 31 of rows 0 to 63, and every word of rows 64 to 255
  for (int i = 0; i < 200; ++i) {
    const int row = static_cast<int>(rng() % 256);
    const int word = row < anom_model::kRows ? 6 + static_cast<int>(rng() % 26) : static_cast<int>(rng() % 32);
    bench.cfg_queue.push_back({static_cast<int>(rng() & 1), anom_model::kTable, (row << 5) | word,
                               static_cast<uint32_t>(rng())});
  }
  Row dropped;
  dropped.weights = random_bits(rng);
  bench.write_row(0, 64 + static_cast<int>(rng() % 192), dropped, false);
  bench.finish_cfg();
  for (int word = 0; word < anom_model::kWords; ++word) {
    if (bench.raw(word) != before[word]) FAIL_CHECK("word " << word << " changed by a dropped table write");
  }

  // Word 5 names the bank and row of the write, and the buffer keeps words 0 to 4 of before
  {
    Row first;
    Row second;
    first.weights = random_bits(rng);
    second.weights = random_bits(rng);
    for (int g = 0; g < 4; ++g) {
      first.thresholds[g] = static_cast<uint16_t>(60 + rng() % 10);
      second.thresholds[g] = static_cast<uint16_t>(10 + rng() % 10);
    }
    const int from_row = 12;
    const int to_row = 40;
    const auto words_first = anom_model::row_words(from_row, first);
    const auto words_second = anom_model::row_words(to_row, second);
    for (int word = 0; word < 5; ++word)
      bench.cfg_queue.push_back({0, anom_model::kTable, words_first[word].addr, words_first[word].data});
    bench.cfg_queue.push_back({1, anom_model::kTable, words_second[5].addr, words_second[5].data});
    Row merged = first;
    merged.thresholds[2] = second.thresholds[2];
    merged.thresholds[3] = second.thresholds[3];
    bench.network(1).rows[to_row] = merged;
    const Word untouched = bench.raw(anom_model::memory_word(0, from_row));
    bench.finish_cfg();
    CHECK(bench.raw(anom_model::memory_word(0, from_row)) == untouched);
    const int target = anom_model::memory_word(1, to_row);
    CHECK(bench.raw(target) != before[target]);
    before[target] = bench.raw(target);
  }

  // Other tables are never taken
  for (int table = 0; table < 16; ++table) {
    if (table == anom_model::kTable) continue;
    bench.top()->cfg_wr_table = table;
    for (int i = 0; i < 3; ++i) {
      bench.top()->cfg_wr_valid = 1;
      bench.top()->cfg_wr_bank = i & 1;
      bench.top()->cfg_wr_addr = static_cast<uint32_t>(rng() & 0x1fff);
      bench.top()->cfg_wr_data = static_cast<uint32_t>(rng());
      bench.top()->eval();
      CHECK_EQ(static_cast<int>(bench.top()->cfg_wr_ready), 0);
      bench.top()->clk_free = 1;
      bench.top()->eval();
      bench.top()->clk_free = 0;
      bench.top()->eval();
    }
  }
  bench.top()->cfg_wr_valid = 0;
  for (int word = 0; word < anom_model::kWords; ++word) {
    if (bench.raw(word) != before[word]) FAIL_CHECK("word " << word << " changed by a write of another table");
  }
  for (int i = 0; i < 6; ++i) {
    const uint64_t taken = bench.start_pass(random_start(i & 1, rng));
    bench.run_to(taken + kSpacing);
  }
  bench.drain();
  bench.check_outcomes();
}

// Corrected words: counted once at the tick after the decode, written back, result intact
TEST_CASE(corrected_words) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);

  struct Upset {
    int row;
    std::vector<int> bits;
  };
  const Upset upsets[] = {{3, {5}}, {17, {136}}, {40, {140}}, {52, {208}}, {9, {64, 180}}, {33, {0, 137}}};
  for (const Upset& upset : upsets) {
    const int bank = static_cast<int>(rng() & 1);
    const int word = anom_model::memory_word(bank, upset.row);
    const Word clean = bench.raw(word);
    for (int bit : upset.bits) bench.flip(word, bit);
    const std::size_t counted = bench.counts.size();

    const uint64_t taken = bench.start_pass(random_start(bank, rng));
    bench.run_to(taken + kSpacing);
    const uint64_t read = taken + anom_model::kFirstRead + upset.row;
    REQUIRE(bench.counts.size() == counted + 1);
    CHECK_EQ(bench.counts.back().tick, read + anom_model::kUeDelay);
    CHECK_EQ(bench.counts.back().corrected, 1);
    CHECK_EQ(bench.counts.back().uncorrectable, 0);
    CHECK(bench.raw(word) == clean);
    CHECK(bench.reports.empty());

    // The write-back falls due while the pass reads only for rows up to 45
    const int stall = upset.row <= 45 ? 1 : 0;
    check_stolen(bench, taken, bench.passes.back().number, stall);

    // The same row read again is clean
    const uint64_t again = bench.start_pass(random_start(bank, rng));
    bench.run_to(again + kSpacing);
    CHECK_EQ(bench.counts.size(), counted + 1);
    check_plain_pass(bench, again, bench.passes.back().number);
  }

  // Found by the scrub: flagged on the response only, and written back
  for (const Upset& upset : upsets) {
    const int bank = static_cast<int>(rng() & 1);
    const int word = anom_model::memory_word(bank, upset.row);
    const Word clean = bench.raw(word);
    for (int bit : upset.bits) bench.flip(word, bit);
    const std::size_t counted = bench.counts.size();
    bench.scrub(word);
    bench.drain();
    REQUIRE(!bench.responses.empty());
    CHECK_EQ(bench.responses.back().tick, bench.grants.back().grant + anom_model::kScrubLatency);
    CHECK(bench.responses.back().corrected);
    CHECK(!bench.responses.back().uncorrectable);
    CHECK(bench.raw(word) == clean);
    const uint64_t taken = bench.start_pass(random_start(bank, rng));
    bench.run_to(taken + kSpacing);
    CHECK_EQ(bench.counts.size(), counted);
    check_plain_pass(bench, taken, bench.passes.back().number);
  }

  // Two corrected rows in one pass: each counted once, both written back
  const int bank = 1;
  const Word clean_a = bench.raw(anom_model::memory_word(bank, 20));
  const Word clean_b = bench.raw(anom_model::memory_word(bank, 21));
  bench.flip(anom_model::memory_word(bank, 20), 77);
  bench.flip(anom_model::memory_word(bank, 21), 150);
  const std::size_t counted = bench.counts.size();
  for (int i = 0; i < 3; ++i) {
    const uint64_t taken = bench.start_pass(random_start(bank, rng));
    bench.run_to(taken + kSpacing);
  }
  int total = 0;
  for (std::size_t i = counted; i < bench.counts.size(); ++i) total += bench.counts[i].corrected;
  CHECK_EQ(total, 2);
  CHECK(bench.raw(anom_model::memory_word(bank, 20)) == clean_a);
  CHECK(bench.raw(anom_model::memory_word(bank, 21)) == clean_b);
  bench.drain();
  bench.check_outcomes();
}

// A scrub read that waits behind the reads meets the write-back of a corrected pass read
TEST_CASE(scrub_meets_writeback) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);

  // The upset is reported once, by the pass read or by the scrub read
  for (int offset = -6; offset <= 6; ++offset) {
    const int bank = static_cast<int>(rng() & 1);
    const int row = 24;
    const int word = anom_model::memory_word(bank, row);
    const Word clean = bench.raw(word);
    bench.flip(word, static_cast<int>(rng() % kMemoryBits));
    const std::size_t counted = bench.counts.size();
    const std::size_t answered = bench.responses.size();
    const uint64_t taken = bench.start_pass(random_start(bank, rng));
    // The scrub read waits behind the reads, so it is requested 15 ticks early
    bench.run_to(taken + anom_model::kFirstRead + row + offset - 15);
    bench.scrub(word);
    bench.run_to(taken + kSpacing);
    bench.drain();
    int found = 0;
    for (std::size_t i = counted; i < bench.counts.size(); ++i) found += bench.counts[i].corrected;
    for (std::size_t i = answered; i < bench.responses.size(); ++i) found += bench.responses[i].corrected;
    if (found != 1) FAIL_CHECK("scrub at row read " << offset << ": the upset was reported " << found << " times");
    CHECK(bench.raw(word) == clean);
    const Offer* offer = bench.offer_of(bench.passes.back().number, taken + 1);
    REQUIRE(offer != nullptr);
    const uint64_t delay = offer->first - taken - anom_model::kResultTick;
    CHECK_LE(delay, 2u);
    check_stolen(bench, taken, bench.passes.back().number, static_cast<int>(delay));

    const ScrubGrant& grant = bench.grants.back();
    if (grant.grant - grant.request > static_cast<uint64_t>(anom_model::kMaxScrubWait))
      FAIL_CHECK("scrub at row read " << offset << ": the scrub read waited " << grant.grant - grant.request
                                      << " ticks for the port");
  }

  bench.drain();
  bench.check_outcomes();
}

// Uncorrectable words: failed result, report and count in the tick after the decode
TEST_CASE(uncorrectable_words) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);

  struct Upset {
    int row;
    int first;
    int second;
  };
  const Upset upsets[] = {{0, 3, 90}, {7, 137, 200}, {31, 10, 11}, {32, 0, 136}, {47, 150, 151}, {63, 1, 2}};
  for (const Upset& upset : upsets) {
    const int bank = static_cast<int>(rng() & 1);
    const int word = anom_model::memory_word(bank, upset.row);
    const Word clean = bench.raw(word);
    bench.flip(word, upset.first);
    bench.flip(word, upset.second);
    bench.failed_rows(bank).insert(upset.row);
    const Word broken = bench.raw(word);

    for (int repeat = 0; repeat < 2; ++repeat) {
      const std::size_t reported = bench.reports.size();
      const std::size_t counted = bench.counts.size();
      const uint64_t taken = bench.start_pass(random_start(bank, rng));
      bench.run_to(taken + kSpacing);
      const uint64_t read = taken + anom_model::kFirstRead + upset.row;
      REQUIRE(bench.reports.size() == reported + 1);
      const Report& report = bench.reports.back();
      CHECK_EQ(report.tick, read + anom_model::kUeDelay);
      CHECK(report.from_pass);
      CHECK_EQ(report.bank, bank);
      CHECK_EQ(report.row, upset.row);
      REQUIRE(bench.counts.size() == counted + 1);
      CHECK_EQ(bench.counts.back().tick, read + anom_model::kUeDelay);
      CHECK_EQ(bench.counts.back().uncorrectable, 1);
      CHECK_EQ(bench.counts.back().corrected, 0);

      const Offer* offer = bench.offer_of(bench.passes.back().number, taken + 1);
      REQUIRE(offer != nullptr);
      CHECK_LE(offer->first - taken, static_cast<uint64_t>(anom_model::kResultTick));
      CHECK_EQ(offer->first, read + anom_model::kFailedResult);

      // No row is read from the tick after the decode on
      const int reads = std::min(upset.row + 3, anom_model::kRows);
      CHECK_EQ(bench.selects_between(taken + 2, taken + 80), reads);
      CHECK(bench.raw(word) == broken);
    }

    // The other bank is unaffected
    const uint64_t other = bench.start_pass(random_start(!bank, rng));
    bench.run_to(other + kSpacing);
    check_plain_pass(bench, other, bench.passes.back().number);

    // Found by the scrub: response and report, never written back, not counted
    const std::size_t reported = bench.reports.size();
    const std::size_t counted = bench.counts.size();
    bench.scrub(word);
    bench.drain();
    REQUIRE(!bench.responses.empty());
    const uint64_t grant = bench.grants.back().grant;
    CHECK_EQ(bench.responses.back().tick, grant + anom_model::kScrubLatency);
    CHECK(bench.responses.back().uncorrectable);
    CHECK(!bench.responses.back().corrected);
    REQUIRE(bench.reports.size() == reported + 1);
    CHECK_EQ(bench.reports.back().tick, grant + anom_model::kScrubLatency + 1);
    CHECK(!bench.reports.back().from_pass);
    CHECK_EQ(bench.reports.back().bank, bank);
    CHECK_EQ(bench.reports.back().row, upset.row);
    CHECK_EQ(bench.counts.size(), counted);
    CHECK(bench.raw(word) == broken);

    // A reload of the row clears the error
    bench.write_row(bank, upset.row, bench.network(bank).rows[upset.row]);
    bench.finish_cfg();
    CHECK(bench.raw(word) == clean);
  }

  // Two failed rows in a row: both reported and counted, the result comes from the first
  {
    const int bank = 1;
    const int row = 20;
    for (int k = 0; k < 2; ++k) {
      bench.flip(anom_model::memory_word(bank, row + k), 30 + 110 * k);
      bench.flip(anom_model::memory_word(bank, row + k), 31 + 110 * k);
    }
    bench.failed_rows(bank).insert(row);
    const std::size_t reported = bench.reports.size();
    const std::size_t counted = bench.counts.size();
    const uint64_t taken = bench.start_pass(random_start(bank, rng));
    bench.run_to(taken + kSpacing);
    const uint64_t read = taken + anom_model::kFirstRead + row;
    REQUIRE(bench.reports.size() == reported + 2);
    for (int k = 0; k < 2; ++k) {
      const Report& report = bench.reports[reported + k];
      CHECK_EQ(report.tick, read + k + anom_model::kUeDelay);
      CHECK_EQ(report.row, row + k);
      CHECK_EQ(report.bank, bank);
      CHECK(report.from_pass);
    }
    int failures = 0;
    for (std::size_t i = counted; i < bench.counts.size(); ++i) failures += bench.counts[i].uncorrectable;
    CHECK_EQ(failures, 2);
    const Offer* offer = bench.offer_of(bench.passes.back().number, taken + 1);
    REQUIRE(offer != nullptr);
    CHECK_EQ(offer->first, read + anom_model::kFailedResult);
    for (int k = 0; k < 2; ++k) bench.write_row(bank, row + k, bench.network(bank).rows[row + k]);
    bench.finish_cfg();
  }

  // A report stands when its pass is cancelled before the report leaves
  const int bank = 0;
  const int row = 10;
  const int word = anom_model::memory_word(bank, row);
  bench.flip(word, 4);
  bench.flip(word, 5);
  bench.failed_rows(bank).insert(row);
  const std::size_t reported = bench.reports.size();
  const uint64_t taken = bench.start_pass(random_start(bank, rng));
  const int number = bench.passes.back().number;
  bench.run_to(taken + anom_model::kFirstRead + row + 1);
  bench.cancel(number);
  bench.passes.back().cancelled = true;
  bench.run_to(taken + kSpacing);
  CHECK(bench.offer_of(number, taken + 1) == nullptr);
  REQUIRE(bench.reports.size() == reported + 1);
  CHECK_EQ(bench.reports.back().tick, taken + anom_model::kFirstRead + row + anom_model::kUeDelay);
  CHECK_EQ(bench.reports.back().row, row);
  bench.drain();
  bench.check_outcomes();
}

// A table write of a row that meets the scrub write-back of the same row
TEST_CASE(write_meets_writeback) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);

  int cancelled = 0;
  for (int offset = -4; offset <= 6; ++offset) {
    const int bank = static_cast<int>(rng() & 1);
    const int row = static_cast<int>(rng() % anom_model::kRows);
    const int word = anom_model::memory_word(bank, row);
    const Row old_row = bench.network(bank).rows[row];
    Row new_row;
    new_row.weights = random_bits(rng);
    for (auto& threshold : new_row.thresholds) threshold = static_cast<uint16_t>(rng());

    // The codeword of the new row, taken from a clean write of it
    bench.write_row(bank, row, new_row);
    bench.finish_cfg();
    const Word wanted = bench.raw(word);
    bench.write_row(bank, row, old_row);
    bench.finish_cfg();
    bench.flip(word, static_cast<int>(rng() % kMemoryBits));

    // Words 0 to 4 first, then word 5 offered relative to the scrub request
    bench.write_row(bank, row, new_row);
    const std::size_t before = bench.accepted.size();
    while (bench.accepted.size() < before + 5) bench.cycle();
    CfgWrite last = bench.cfg_queue.front();
    bench.cfg_queue.clear();
    bench.drain();
    const std::size_t selects = bench.select_ticks.size();
    if (offset < 0) {
      bench.cfg_queue.push_back(last);
      bench.run(static_cast<uint64_t>(-offset));
      bench.scrub(word);
    } else {
      bench.scrub(word);
      bench.run(static_cast<uint64_t>(offset));
      bench.cfg_queue.push_back(last);
    }
    bench.drain();
    REQUIRE(!bench.responses.empty());
    if (offset >= 0) CHECK(bench.responses.back().corrected);
    if (bench.raw(word) != wanted)
      FAIL_CHECK("offset " << offset << ": row " << row << " of bank " << bank << " does not hold the new row");

    // Two accesses mean that the write came between the read and its write-back
    const std::size_t accesses = bench.select_ticks.size() - selects;
    CHECK(accesses == 2 || accesses == 3);
    cancelled += accesses == 2 && bench.responses.back().corrected;
  }
  CHECK_GT(cancelled, 0);
  for (int i = 0; i < 6; ++i) {
    const uint64_t taken = bench.start_pass(random_start(i & 1, rng));
    bench.run_to(taken + kSpacing);
  }
  bench.drain();
  bench.check_outcomes();
}

// Reset in the middle of a pass: idle outputs, memory zeroed, no old result
TEST_CASE(reset_mid_pass) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  const int offsets[] = {1, 30, 64, 70, 75};

  for (int offset : offsets) {
    bench.load_network(offset & 1, anom_model::random_network(rng));
    bench.finish_cfg();
    bench.result_ready_rate = 0.0;
    const uint64_t taken = bench.start_pass(random_start(offset & 1, rng));
    bench.scrub(static_cast<int>(rng() % anom_model::kWords));
    bench.run_to(taken + offset);
    const std::size_t offered = bench.offers.size();
    bench.reset(3 + offset % 4);
    bench.result_ready_rate = 1.0;
    bench.wait_init();
    CHECK_EQ(bench.tick() - bench.reset_end(), static_cast<uint64_t>(anom_model::kInitTicks));
    bench.drain();
    CHECK_EQ(bench.offers.size(), offered);
    for (int word = 0; word < anom_model::kWords; ++word) {
      const Word value = bench.raw(word);
      if (std::any_of(value.begin(), value.end(), [](uint32_t part) { return part != 0; }))
        FAIL_CHECK("word " << word << " not zero after a reset at S+" << offset);
    }
    const uint64_t next = bench.start_pass(random_start(0, rng));
    bench.run_to(next + kSpacing);
    check_plain_pass(bench, next, bench.passes.back().number);
    bench.drain();
  }
  bench.check_outcomes();
}

// An illegal sequencer state returns to idle with one recover pulse and no result
TEST_CASE(sequencer_recovery) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  const int offsets[] = {5, 40};

  for (int offset : offsets) {
    // A held result from an earlier pass is kept through the recovery
    bench.result_ready_rate = 0.0;
    const uint64_t held = bench.start_pass(random_start(1, rng));
    bench.run_to(held + 80);
    const uint64_t taken = bench.start_pass(random_start(0, rng));
    const int number = bench.passes.back().number;
    bench.run_to(taken + offset);
    ANOM_SET_SEQ_STATE(bench.root(), ANOM_SEQ_ILLEGAL);
    bench.passes.back().cancelled = true;
    bench.run_to(taken + 200);
    REQUIRE(bench.recover_ticks.size() >= 1);
    CHECK_EQ(bench.recover_ticks.size(), static_cast<std::size_t>(offset == offsets[0] ? 1 : 2));
    CHECK_EQ(bench.recover_ticks.back(), taken + offset + 1);
    CHECK(bench.offer_of(number, taken + 1) == nullptr);
    CHECK(bench.top()->m_result_valid);
    bench.result_ready_rate = 1.0;
    bench.drain();
    const uint64_t next = bench.start_pass(random_start(1, rng));
    bench.run_to(next + kSpacing);
    check_plain_pass(bench, next, bench.passes.back().number);
  }
  bench.drain();
  bench.check_outcomes();
}

// The illegal sequencer state entered while idle, with the start ready high
TEST_CASE(sequencer_recovery_idle) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.drain();
  REQUIRE(bench.top()->s_start_ready);
  const uint64_t upset = bench.tick();
  ANOM_SET_SEQ_STATE(bench.root(), ANOM_SEQ_ILLEGAL);
  bench.drain();
  REQUIRE(bench.recover_ticks.size() == 1u);
  CHECK_EQ(bench.recover_ticks[0], upset + 1);
  CHECK(bench.offers.empty());
  const uint64_t next = bench.start_pass(random_start(0, rng));
  bench.run_to(next + kSpacing);
  check_plain_pass(bench, next, bench.passes.back().number);
  bench.drain();
  bench.check_outcomes();
}

// One copy of a triplicated register upset in every tick range of a pass changes nothing
TEST_CASE(triplicated_upsets) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  const auto copies = anom_names::tmr_copies(bench.root());
  REQUIRE(!copies.empty());

  // Any copy, at a random tick of a plain pass
  for (int round = 0; round < 36; ++round) {
    const uint64_t taken = bench.start_pass(random_start(round & 1, rng));
    bench.run_to(taken + 1 + rng() % 75);
    const auto& copy = copies[static_cast<std::size_t>(round) % copies.size()];
    copy.flip(static_cast<int>(rng() % 8));
    bench.run_to(taken + kSpacing);
    check_plain_pass(bench, taken, bench.passes.back().number);

    // A copy that its owner does not reload is set from another, so upsets never add up
    copy.repair();
  }

  // Every copy, while a row write waits behind the reads or an error count is reported
  for (std::size_t index = 0; index < copies.size(); ++index) {
    const auto& copy = copies[index];
    const int bank = static_cast<int>(index & 1);
    const uint64_t taken = bench.start_pass(random_start(bank, rng));
    const int number = bench.passes.back().number;
    const int row = static_cast<int>(rng() % anom_model::kRows);
    Row content;
    content.weights = random_bits(rng);
    for (auto& threshold : content.thresholds) threshold = static_cast<uint16_t>(60 + rng() % 10);
    bench.write_row(!bank, row, content);
    const std::size_t accepted = bench.accepted.size();
    while (bench.accepted.size() < accepted + 6) bench.cycle();
    bench.run(3);
    copy.flip(0);
    bench.run_to(taken + kSpacing);
    check_stolen(bench, taken, number, 1);
    copy.repair();

    const int upset_row = 10 + static_cast<int>(index);
    const int word = anom_model::memory_word(bank, upset_row);
    const Word clean = bench.raw(word);
    bench.flip(word, static_cast<int>(rng() % kMemoryBits));
    const std::size_t counted = bench.counts.size();
    const uint64_t again = bench.start_pass(random_start(bank, rng));
    bench.run_to(again + anom_model::kFirstRead + upset_row + anom_model::kUeDelay);
    copy.flip(0);
    bench.run_to(again + kSpacing);
    copy.repair();
    REQUIRE(bench.counts.size() == counted + 1);
    CHECK_EQ(bench.counts.back().tick, again + anom_model::kFirstRead + upset_row + anom_model::kUeDelay);
    CHECK_EQ(bench.counts.back().corrected, 1);
    CHECK_EQ(bench.counts.back().uncorrectable, 0);
    CHECK(bench.raw(word) == clean);
  }

  // The rows written above meet the model
  for (int i = 0; i < 4; ++i) {
    const uint64_t taken = bench.start_pass(random_start(i & 1, rng));
    bench.run_to(taken + kSpacing);
  }
  bench.drain();
  CHECK(bench.recover_ticks.empty());
  CHECK(bench.reports.empty());
  bench.check_outcomes();
}

// Pass length bound with a scrub access and a row write waiting in every tick
TEST_CASE(pass_length_bound) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  uint64_t longest = 0;

  for (int round = 0; round < 6; ++round) {
    const int bank = round & 1;
    const uint64_t taken = bench.start_pass(random_start(bank, rng));
    while (bench.tick() < taken + kSpacing) {
      if (!bench.scrub_pending()) bench.scrub(static_cast<int>(rng() % anom_model::kWords));
      if (bench.cfg_queue.empty()) {
        const int row = static_cast<int>(rng() % anom_model::kRows);
        bench.write_row(!bank, row, bench.network(!bank).rows[row]);
      }
      bench.cycle();
    }
    const Offer* offer = bench.offer_of(bench.passes.back().number, taken + 1);
    REQUIRE(offer != nullptr);
    longest = std::max(longest, offer->first - taken);
    CHECK_LE(offer->first - taken, static_cast<uint64_t>(anom_model::kPassLimit));
    CHECK_GT(offer->first - taken, static_cast<uint64_t>(anom_model::kResultTick));
  }
  bench.cfg_queue.clear();
  bench.drain();
  std::printf("  longest pass %llu ticks\n", static_cast<unsigned long long>(longest));
  bench.check_outcomes();
}

// With the clock gated by the request of the top level, no work is left behind
TEST_CASE(gated_clock) {
  Bench bench;
  auto& rng = brn::rng();
  bench.gated = true;
  bring_up(bench, rng);

  // Networks written with the gate closing between rows, then passes with idle gaps
  for (int bank = 0; bank < anom_model::kBanks; ++bank) {
    const Network net = anom_model::random_network(rng);
    for (int r = 0; r < anom_model::kRows; ++r) {
      bench.write_row(bank, r, net.rows[r]);
      bench.drain();
    }
  }
  for (int i = 0; i < 6; ++i) {
    const uint64_t taken = bench.start_pass(random_start(i & 1, rng));
    bench.run_to(taken + 400);
  }

  // A corrected pass read and a corrected scrub read are written back after the work ends
  for (int source = 0; source < 2; ++source) {
    const int word = anom_model::memory_word(source, 50 + source);
    const Word clean = bench.raw(word);
    bench.flip(word, static_cast<int>(rng() % kMemoryBits));
    if (source == 0) {
      const uint64_t taken = bench.start_pass(random_start(0, rng));
      bench.run_to(taken + 400);
    } else {
      bench.scrub(word);
      bench.run(400);
    }
    CHECK(bench.raw(word) == clean);
  }

  // A held result is dropped on time, a report leaves, a cancelled pass lets the gate close
  bench.result_ready_rate = 0.0;
  const uint64_t held = bench.start_pass(random_start(1, rng));
  const int held_number = bench.passes.back().number;
  bench.passes.back().dropped = true;
  bench.run_to(held + 600);
  const Offer* offer = bench.offer_of(held_number, held + 1);
  REQUIRE(offer != nullptr);
  CHECK_EQ(offer->last - offer->first + 1, static_cast<uint64_t>(anom_model::kHoldTicks));
  bench.result_ready_rate = 1.0;

  const int word = anom_model::memory_word(1, 5);
  bench.flip(word, 1);
  bench.flip(word, 2);
  bench.failed_rows(1).insert(5);
  bench.scrub(word);
  bench.run(200);
  REQUIRE(!bench.reports.empty());
  CHECK(!bench.reports.back().from_pass);
  bench.write_row(1, 5, bench.network(1).rows[5]);
  bench.run(200);

  const uint64_t cancelled = bench.start_pass(random_start(0, rng));
  bench.run_to(cancelled + 20);
  bench.cancel(bench.passes.back().number);
  bench.passes.back().cancelled = true;
  bench.run(200);
  CHECK_EQ(static_cast<int>(bench.top()->busy), 0);
  for (int i = 0; i < 4; ++i) {
    const uint64_t taken = bench.start_pass(random_start(i & 1, rng));
    bench.run_to(taken + 300);
    check_plain_pass(bench, taken, bench.passes.back().number);
  }
  std::printf("  clock stopped in %llu of %llu ticks\n", static_cast<unsigned long long>(bench.gated_ticks),
              static_cast<unsigned long long>(bench.tick()));
  CHECK_GT(bench.gated_ticks, bench.tick() / 2);
  bench.check_outcomes();
}

// The unit's own gate closed in the middle of a pass and while a result is held. The
// unit clock stays low and the outputs hold, and with the gate open again the pass
// ends with the model's result and timing, and the result is held for its full time.
TEST_CASE(own_gate_holds_work) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);

  // Closed during a pass
  const uint64_t taken = bench.start_pass(random_start(0, rng));
  const int number = bench.passes.back().number;
  bench.run_to(taken + 30);
  REQUIRE(bench.top()->busy);
  CHECK_EQ(bench.hold_closed(200), uint64_t{0});
  bench.run_to(taken + 300);
  check_plain_pass(bench, taken, number);
  CHECK(bench.passes.back().taken);

  // Closed while a result is held, for longer than the hold time
  bench.result_ready_rate = 0.0;
  const uint64_t held = bench.start_pass(random_start(1, rng));
  const int held_number = bench.passes.back().number;
  bench.passes.back().dropped = true;
  bench.run_to(held + 100);
  REQUIRE(bench.top()->m_result_valid);
  CHECK_EQ(bench.hold_closed(anom_model::kHoldTicks + 100), uint64_t{0});
  bench.run_to(held + 600);
  const Offer* offer = bench.offer_of(held_number, held + 1);
  REQUIRE(offer != nullptr);
  CHECK_EQ(offer->last - offer->first + 1, static_cast<uint64_t>(anom_model::kHoldTicks));
  bench.result_ready_rate = 1.0;

  bench.drain();
  CHECK_EQ(bench.closed_ticks, uint64_t{200 + anom_model::kHoldTicks + 100});
  CHECK_EQ(bench.gate_errors, uint64_t{0});
  bench.check_outcomes();
}

// Busy falls when the unit is idle, and the select follows every access
TEST_CASE(busy_and_select) {
  Bench bench;
  auto& rng = brn::rng();
  bring_up(bench, rng);
  bench.drain();
  CHECK_EQ(static_cast<int>(bench.top()->busy), 0);
  CHECK_EQ(static_cast<int>(bench.top()->sram_select), 0);

  // A plain pass: 64 selects, then idle
  std::size_t selects = bench.select_ticks.size();
  const uint64_t taken = bench.start_pass(random_start(0, rng));
  bench.drain();
  check_plain_pass(bench, taken, bench.passes.back().number);
  CHECK_EQ(bench.select_ticks.size() - selects, static_cast<std::size_t>(anom_model::kRows));

  // A scrub read alone: one select in the tick after the grant
  selects = bench.select_ticks.size();
  bench.scrub(5);
  bench.drain();
  CHECK_EQ(bench.select_ticks.size() - selects, 1u);
  CHECK_EQ(bench.select_ticks.back(), bench.grants.back().grant + 1);

  // A corrected scrub read: the read and its write-back
  selects = bench.select_ticks.size();
  bench.flip(anom_model::memory_word(1, 12), 33);
  bench.scrub(anom_model::memory_word(1, 12));
  bench.drain();
  CHECK_EQ(bench.select_ticks.size() - selects, 2u);

  // A row write alone: one select
  selects = bench.select_ticks.size();
  bench.write_row(0, 7, bench.network(0).rows[7]);
  bench.drain();
  CHECK_EQ(bench.select_ticks.size() - selects, 1u);

  // A held result keeps busy high until it is taken
  bench.result_ready_rate = 0.0;
  const uint64_t held = bench.start_pass(random_start(1, rng));
  bench.run_to(held + 200);
  CHECK(bench.top()->busy);
  bench.result_ready_rate = 1.0;
  bench.drain();
  bench.check_outcomes();
}

}  // namespace

int main(int argc, char** argv) { return brn::run(argc, argv); }
