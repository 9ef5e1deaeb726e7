// ============================================================================
// tb_hist.cpp : histogram unit testbench with a counting model
// ============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <exception>
#include <memory>
#include <vector>

#include "Vbrn_hist.h"
#include "Vbrn_hist___024root.h"
#include "test_runner.h"

namespace {

// ---- Counter map and timing of the specification ------------------------------

constexpr int kCounters = 64;
constexpr int kClass0 = 0;
constexpr int kVeto = 32;
constexpr int kPileup = 33;
constexpr int kAmbiguous = 34;
constexpr int kDeadtime = 35;
constexpr int kReload = 36;
constexpr int kTrigger = 37;
constexpr int kSingles0 = 38;
constexpr int kNocoinc = 54;
constexpr int kRawSent = 55;
constexpr int kRawDropped = 56;
constexpr int kFlushed = 57;
constexpr int kAnomalous = 58;
constexpr int kRequesters = 5;
constexpr int kReqBnn = 3;
constexpr uint64_t kGuardTicks = 4112;
constexpr uint64_t kCloseTimeout = 1u << 20;
constexpr uint32_t kLogCounterUe = 0x30;
constexpr uint32_t kLogCloseFlush = 0x31;
constexpr uint32_t kLogFsmRecover = 0x05;
constexpr uint32_t kHistUnitCode = 3;

using Counts = std::array<uint32_t, kCounters>;

// ---- Close sequencer state ------------------------------------------------------

// The state is triplicated: it reads as the vote of its copies, and a planted state
// is written into every copy.
int close_state(const Vbrn_hist___024root* root) {
  const int a = root->brn_hist__DOT__u_close__DOT__u_state__DOT__copy_a_reg;
  const int b = root->brn_hist__DOT__u_close__DOT__u_state__DOT__copy_b_reg;
  const int c = root->brn_hist__DOT__u_close__DOT__u_state__DOT__copy_c_reg;
  return (a & b) | (b & c) | (a & c);
}

void set_close_state(Vbrn_hist___024root* root, int value) {
  root->brn_hist__DOT__u_close__DOT__u_state__DOT__copy_a_reg = value;
  root->brn_hist__DOT__u_close__DOT__u_state__DOT__copy_b_reg = value;
  root->brn_hist__DOT__u_close__DOT__u_state__DOT__copy_c_reg = value;
}

// Voted retired-trigger count of a half and voted close timer
uint32_t retired_count(const Vbrn_hist___024root* root, int parity) {
  const uint32_t a = parity ? root->brn_hist__DOT__u_close__DOT__g_count__BRA__1__KET____DOT__u_retired__DOT__copy_a_reg
                            : root->brn_hist__DOT__u_close__DOT__g_count__BRA__0__KET____DOT__u_retired__DOT__copy_a_reg;
  const uint32_t b = parity ? root->brn_hist__DOT__u_close__DOT__g_count__BRA__1__KET____DOT__u_retired__DOT__copy_b_reg
                            : root->brn_hist__DOT__u_close__DOT__g_count__BRA__0__KET____DOT__u_retired__DOT__copy_b_reg;
  const uint32_t c = parity ? root->brn_hist__DOT__u_close__DOT__g_count__BRA__1__KET____DOT__u_retired__DOT__copy_c_reg
                            : root->brn_hist__DOT__u_close__DOT__g_count__BRA__0__KET____DOT__u_retired__DOT__copy_c_reg;
  return (a & b) | (b & c) | (a & c);
}

uint32_t close_timer(const Vbrn_hist___024root* root) {
  const uint32_t a = root->brn_hist__DOT__u_close__DOT__u_timer__DOT__copy_a_reg;
  const uint32_t b = root->brn_hist__DOT__u_close__DOT__u_timer__DOT__copy_b_reg;
  const uint32_t c = root->brn_hist__DOT__u_close__DOT__u_timer__DOT__copy_c_reg;
  return (a & b) | (b & c) | (a & c);
}

// ---- Stimulus settings ----------------------------------------------------------

struct Knobs {
  double event_rate = 0.05;      // events opened per tick
  double nocoinc_share = 0.2;    // closed events with rule 0
  double deadtime_share = 0.1;   // created triggers from the overflow tracker
  double coinc_fate_share = 0.2; // created triggers whose fate coinc decides
  int window_max = 200;          // event window in ticks
  int bnn_delay_max = 400;       // classification delay
  double single_rate = 0.1;      // per lane and tick
  double scrub_rate = 0.0;       // scrub requests per tick
  double half_ready_rate = 0.2;
  double cnt_ready_rate = 0.7;
  double log_ready_rate = 0.5;
  double fate_valid_rate = 0.8;  // chance a waiting message is presented
  double paused_rate = 0.0;      // chance classifier_paused toggles in a tick
  double raw_share = 0.0;        // classified events whose raw outcome is counted
  uint64_t period_len = 9000;
  int single_fate = -1;          // every fate to this counter when >= 0
  double anomalous_share = 0.0;  // class and AMBIGUOUS fates of the classifier flagged
  double single_deadtime_share = 0.3;  // dead-time triggers while single_fate is set
  bool gated = true;
};

struct Message {
  int parity;
  int index;
  bool anomalous = false;
};

struct Event {
  uint64_t visible_tick;
  uint64_t close_tick;
  int parity;
  int period;
};

struct Creation {
  int parity;
  int period;
};

struct BnnJob {
  uint64_t due;
  Message message;
};

struct Period {
  int parity = 0;
  Counts expect{};
  uint64_t invalid = 0;
  bool flush = false;
  bool has_counts = false;
};

struct Packet {
  int parity = 0;
  bool flush = false;
  std::vector<uint32_t> counters;
  uint64_t invalid = 0;
};

// ---- Message link with valid held until ready -----------------------------------

struct Link {
  std::deque<Message> queue;
  bool presented = false;

  void drive(double rate) {
    if (!presented && !queue.empty()) presented = (brn::rng()() % 1000) < rate * 1000;
  }
  uint8_t data() const {
    const Message& message = queue.front();
    return static_cast<uint8_t>(message.anomalous << 7 | message.parity << 6 | message.index);
  }
};

// ---- Environment ------------------------------------------------------------------

class Env {
 public:
  std::shared_ptr<VerilatedContext> context;
  std::unique_ptr<Vbrn_hist> dut;
  Vbrn_hist___024root* root;
  Knobs knobs;

  uint64_t now = 0;
  uint64_t edges = 0;
  bool in_reset = false;
  bool stimulus = false;
  bool boundaries = true;
  bool periodic = true;

  // Request of the unit's own clock gate, and the edges that passed it
  bool gate_open = true;
  uint64_t unit_edges = 0;

  // System timing
  int cur_parity = 1;
  int cur_period = -1;
  uint64_t last_boundary = 0;
  bool boundary_due = false;
  std::vector<Period> periods;
  std::vector<uint64_t> boundary_ticks;
  std::array<int, 64> parity_ring{};
  std::array<int, 64> period_ring{};

  // Upstream state
  std::vector<Event> events;
  std::deque<Creation> creations;
  std::vector<BnnJob> bnn_jobs;
  Link coinc;
  Link bnn;
  bool scrub_valid = false;
  uint16_t scrub_addr = 0;
  bool paused = false;
  int withheld = 0;  // fates kept back to force a close time-out

  // Readout side
  std::vector<Packet> packets;
  bool in_packet = false;
  Packet current;
  std::vector<uint32_t> logs;
  std::vector<std::pair<int, uint64_t>> closes;
  uint64_t log_drops = 0;
  uint64_t scrub_responses = 0;
  uint64_t scrub_errors = 0;
  struct ScrubEvent {
    uint64_t tick;
    int addr;
    int corrected;
    int uncorrectable;
  };
  std::vector<ScrubEvent> scrub_taken_log;
  std::vector<ScrubEvent> scrub_rsp_log;
  uint64_t fn_corrected = 0;
  uint64_t fn_uncorrectable = 0;

  // Pipeline observation
  uint64_t forward_write = 0;
  uint64_t forward_written = 0;
  uint64_t forward_older = 0;
  uint64_t back_to_back_same = 0;
  bool last_issue = false;
  int last_issue_addr = -1;

  // Flagged fates: the two classifier writes, boundaries and drains between them, and
  // the longest wait of each requester counted in grants to the others
  uint64_t first_writes = 0;
  uint64_t second_writes = 0;
  uint64_t boundary_between = 0;
  uint64_t drain_between = 0;
  std::vector<uint64_t> first_write_ticks;
  std::vector<uint64_t> second_write_ticks;
  std::array<int, kRequesters> waiting{};
  std::array<int, kRequesters> longest_wait{};

  Env() : context(brn::make_context()), dut(std::make_unique<Vbrn_hist>(context.get())) {
    root = dut->rootp;
    dut->clk_free = 0;
    dut->rst_n = 0;
    dut->gate_request = 1;
    clear_inputs();
    dut->eval();
  }

  ~Env() {
    dut->final();
    brn::write_coverage(*context);
  }

  void clear_inputs() {
    dut->boundary_pulse = 0;
    dut->cur_parity = cur_parity;
    dut->trig_valid = 0;
    dut->trig_slot = 0;
    dut->trig_tag = 0;
    dut->created_valid = 0;
    dut->created_parity = 0;
    dut->created_deadtime = 0;
    dut->holds_parity = 0;
    dut->raw_cnt_valid = 0;
    dut->raw_cnt_parity = 0;
    dut->raw_cnt_sent = 0;
    dut->raw_holds_parity = 0;
    dut->s_coinc_fate_valid = 0;
    dut->s_coinc_fate_data = 0;
    dut->s_bnn_fate_valid = 0;
    dut->s_bnn_fate_data = 0;
    dut->classifier_paused = 0;
    dut->m_half_ready = 0;
    dut->m_cnt_ready = 0;
    dut->m_log_ready = 0;
    dut->s_scrub_valid = 0;
    dut->s_scrub_addr = 0;
  }

  bool chance(double rate) { return rate > 0 && (brn::rng()() % 1000000) < rate * 1000000; }
  int below(int limit) { return limit <= 1 ? 0 : static_cast<int>(brn::rng()() % limit); }

  // ---- Reset ------------------------------------------------------------------

  // The whole upstream restarts with the unit: queued work is lost with it.
  void reset(int ticks) {
    in_reset = true;
    dut->rst_n = 0;
    cur_parity = 1;
    cur_period = -1;
    boundary_due = false;
    boundary_decided = false;
    events.clear();
    creations.clear();
    bnn_jobs.clear();
    raw_jobs.clear();
    last_raw_take = 0;
    coinc = Link();
    bnn = Link();
    scrub_valid = false;
    in_packet = false;
    current = Packet();
    periods.clear();
    packets.clear();
    closes.clear();
    boundary_ticks.clear();
    withheld = 0;
    parity_ring.fill(1);
    period_ring.fill(-1);
    for (int index = 0; index < ticks; ++index) {
      step();
      CHECK_EQ(int{dut->s_coinc_fate_ready}, 0);
      CHECK_EQ(int{dut->s_bnn_fate_ready}, 0);
      CHECK_EQ(int{dut->m_half_valid}, 0);
      CHECK_EQ(int{dut->m_cnt_valid}, 0);
      CHECK_EQ(int{dut->m_log_valid}, 0);
      CHECK_EQ(int{dut->half_free}, 0);
      CHECK_EQ(int{dut->s_scrub_ready}, 0);
    }
    dut->rst_n = 1;
    in_reset = false;
  }

  void wait_init() {
    brn::Watchdog watchdog(2000);
    while (!dut->init_done) {
      step();
      watchdog.tick();
    }
  }

  // ---- Stimulus ---------------------------------------------------------------

  int stamp_parity(int age) const { return parity_ring[(now - age) % 64]; }
  int stamp_period(int age) const { return period_ring[(now - age) % 64]; }

  void count(int period, int index, uint32_t amount = 1) {
    REQUIRE(period >= 0 && period < static_cast<int>(periods.size()));
    periods[period].expect[index] += amount;
    periods[period].has_counts = true;
  }

  int pick_fate_bnn() {
    if (knobs.single_fate >= 0) return knobs.single_fate;
    int roll = below(100);
    if (roll < 6) return kAmbiguous;
    if (roll < 10) return kReload;
    if (roll < 13) return kDeadtime;
    return kClass0 + below(32);
  }

  int pick_fate_coinc() {
    if (knobs.single_fate >= 0) return knobs.single_fate;
    static const int fates[] = {kVeto, kPileup, kReload, kDeadtime};
    return fates[below(4)];
  }

  // The system unit decides a boundary in tick d on half_free of that tick
  // and raises boundary_pulse, with the new parity, in tick d + 1.
  bool boundary_decided = false;

  void decide_boundary() {
    bool deferred = periodic && cur_period >= 0 && now - last_boundary >= knobs.period_len;
    boundary_decided = boundaries && (boundary_due || deferred) && !dut->boundary_pulse &&
                       dut->init_done && (dut->half_free >> (1 - cur_parity) & 1);
  }

  void drive_system() {
    dut->boundary_pulse = 0;
    if (boundary_decided) {
      boundary_decided = false;
      cur_parity ^= 1;
      ++cur_period;
      Period period;
      period.parity = cur_parity;
      periods.push_back(period);
      boundary_ticks.push_back(now);
      last_boundary = now;
      boundary_due = false;
      dut->boundary_pulse = 1;
    }
    dut->cur_parity = cur_parity;
    parity_ring[now % 64] = cur_parity;
    period_ring[now % 64] = cur_period;
  }

  void drive_ingress() {
    dut->trig_valid = 0;
    dut->trig_slot = now % 4;
    const int age = 2;
    dut->trig_tag = uint64_t(stamp_parity(age) & 1) << 32 | ((now - age) & 0xFFFFFFFFu);
    if (!stimulus || stamp_period(age) < 0) return;
    uint8_t lanes = 0;
    for (int lane = 0; lane < 4; ++lane) {
      if (chance(knobs.single_rate)) {
        lanes |= 1 << lane;
        count(stamp_period(age), kSingles0 + 4 * lane + static_cast<int>(now % 4));
      }
    }
    dut->trig_valid = lanes;
  }

  void drive_coinc() {
    // New events, stamped up to 20 ticks ago; a slot shows in holds_parity
    // only from the tick after, so the guard time covers the gap.
    const int age = 1 + below(20);
    if (stimulus && stamp_period(age) >= 0 && chance(knobs.event_rate)) {
      Event event;
      event.visible_tick = now + 1;
      event.close_tick = now + 1 + below(knobs.window_max) + 1;
      event.parity = stamp_parity(age);
      event.period = stamp_period(age);
      events.push_back(event);
    }

    for (std::size_t index = 0; index < events.size();) {
      if (events[index].close_tick <= now) {
        if (chance(knobs.nocoinc_share)) {
          coinc.queue.push_back({events[index].parity, kNocoinc});
          count(events[index].period, kNocoinc);
        } else {
          creations.push_back({events[index].parity, events[index].period});
        }
        events[index] = events.back();
        events.pop_back();
      } else {
        ++index;
      }
    }

    // One created trigger a tick
    dut->created_valid = 0;
    dut->created_deadtime = 0;
    if (!creations.empty()) {
      Creation creation = creations.front();
      creations.pop_front();
      dut->created_valid = 1;
      dut->created_parity = creation.parity;
      count(creation.period, kTrigger);
      if (knobs.single_fate < 0 ? chance(knobs.deadtime_share) : chance(knobs.single_deadtime_share)) {
        dut->created_deadtime = 1;
        count(creation.period, kDeadtime);
      } else if (chance(knobs.coinc_fate_share)) {
        int fate = pick_fate_coinc();
        coinc.queue.push_back({creation.parity, fate});
        count(creation.period, fate);
      } else {
        int fate = pick_fate_bnn();
        if (withheld > 0) {
          // Kept back: the close time-out will count it as reload pause
          --withheld;
          count(creation.period, kReload);
          count(creation.period, kFlushed);
          periods[creation.period].flush = true;
          late_fates.push_back({creation.parity, fate});
        } else {
          const uint64_t due = now + 1 + below(knobs.bnn_delay_max);
          const bool flaggable = fate < kVeto || fate == kAmbiguous;
          const bool anomalous = flaggable && chance(knobs.anomalous_share);
          bnn_jobs.push_back({due, {creation.parity, fate, anomalous}});
          count(creation.period, fate);
          if (anomalous) count(creation.period, kAnomalous);

          // The telemetry unit takes the class record in the tick the fate is
          // queued, holds the parity for six ticks and then counts the outcome.
          if (chance(knobs.raw_share) && due >= last_raw_take + 7) {
            const bool sent = chance(0.5);
            raw_jobs.push_back({due, creation.parity, sent});
            last_raw_take = due;
            count(creation.period, sent ? kRawSent : kRawDropped);
          }
        }
      }
    }

    // Holds: open slots, and messages not yet on the link
    uint8_t holds = 0;
    for (const Event& event : events)
      if (event.visible_tick <= now) holds |= 1 << event.parity;
    for (const Creation& creation : creations) holds |= 1 << creation.parity;
    for (std::size_t index = coinc.presented ? 1 : 0; index < coinc.queue.size(); ++index)
      holds |= 1 << coinc.queue[index].parity;
    dut->holds_parity = holds;

    coinc.drive(knobs.fate_valid_rate);
    dut->s_coinc_fate_valid = coinc.presented;
    dut->s_coinc_fate_data = coinc.presented ? coinc.data() : 0;
  }

  std::vector<Message> late_fates;

  struct RawJob {
    uint64_t take;
    int parity;
    bool sent;
  };
  std::vector<RawJob> raw_jobs;
  uint64_t last_raw_take = 0;
  uint64_t raw_pulses = 0;

  void drive_raw() {
    uint8_t holds = 0;
    dut->raw_cnt_valid = 0;
    for (std::size_t index = 0; index < raw_jobs.size();) {
      const RawJob& job = raw_jobs[index];
      if (now > job.take && now <= job.take + 6) holds |= 1 << job.parity;
      if (now == job.take + 6) {
        dut->raw_cnt_valid = 1;
        dut->raw_cnt_parity = job.parity;
        dut->raw_cnt_sent = job.sent;
        ++raw_pulses;
        raw_jobs[index] = raw_jobs.back();
        raw_jobs.pop_back();
      } else {
        ++index;
      }
    }
    dut->raw_holds_parity = holds;
  }

  void drive_bnn() {
    for (std::size_t index = 0; index < bnn_jobs.size();) {
      if (bnn_jobs[index].due <= now) {
        bnn.queue.push_back(bnn_jobs[index].message);
        bnn_jobs[index] = bnn_jobs.back();
        bnn_jobs.pop_back();
      } else {
        ++index;
      }
    }
    bnn.drive(knobs.fate_valid_rate);
    dut->s_bnn_fate_valid = bnn.presented;
    dut->s_bnn_fate_data = bnn.presented ? bnn.data() : 0;
    if (chance(knobs.paused_rate)) paused = !paused;
    dut->classifier_paused = paused;
  }

  void drive_scrub() {
    if (!scrub_valid && chance(knobs.scrub_rate)) {
      scrub_valid = true;
      scrub_addr = static_cast<uint16_t>(below(128));
    }
    dut->s_scrub_valid = scrub_valid;
    dut->s_scrub_addr = scrub_addr;
  }

  void drive_readout() {
    dut->m_half_ready = chance(knobs.half_ready_rate);
    dut->m_cnt_ready = chance(knobs.cnt_ready_rate);
    dut->m_log_ready = chance(knobs.log_ready_rate);
  }

  // ---- One tick -----------------------------------------------------------------

  void step() {
    if (in_reset) {
      clear_inputs();
      dut->cur_parity = 1;
      parity_ring[now % 64] = 1;
      period_ring[now % 64] = -1;
    } else {
      drive_system();
      drive_ingress();
      drive_coinc();
      drive_bnn();
      drive_raw();
      drive_scrub();
      drive_readout();
    }
    dut->gate_request = gate_open;
    dut->eval();
    if (!in_reset) decide_boundary();

    // Gate request of the top level: busy, or any valid arriving at the unit
    bool request = dut->busy || dut->trig_valid || dut->created_valid || dut->s_coinc_fate_valid ||
                   dut->s_bnn_fate_valid || dut->boundary_pulse || dut->s_scrub_valid || dut->raw_cnt_valid;
    bool edge = in_reset || !knobs.gated || request;

    bool coinc_taken = dut->s_coinc_fate_valid && dut->s_coinc_fate_ready;
    bool bnn_taken = dut->s_bnn_fate_valid && dut->s_bnn_fate_ready;
    bool half_taken = dut->m_half_valid && dut->m_half_ready;
    bool cnt_taken = dut->m_cnt_valid && dut->m_cnt_ready;
    bool log_taken = dut->m_log_valid && dut->m_log_ready;
    bool scrub_taken = dut->s_scrub_valid && dut->s_scrub_ready;
    if (!edge && (coinc_taken || bnn_taken || half_taken || cnt_taken || log_taken || scrub_taken))
      FAIL_CHECK("handshake at tick " << now << " with the clock gated off");

    // Nothing is taken or offered in a tick the closed unit gate swallows
    if (edge && !in_reset && gate_open)
      observe(coinc_taken, bnn_taken, half_taken, cnt_taken, log_taken, scrub_taken);

    if (edge) {
      dut->clk_free = 1;
      dut->eval();
      ++edges;
      if (root->brn_hist__DOT__clk) ++unit_edges;
    }
    dut->clk_free = 0;
    dut->eval();
    // Reported with the tick, then cleared so later ticks are checked again
    if (context->gotError()) {
      context->gotError(false);
      FAIL_CHECK("assertion failed at tick " << now);
    }
    ++now;
  }

  void observe(bool coinc_taken, bool bnn_taken, bool half_taken, bool cnt_taken, bool log_taken,
               bool scrub_taken) {
    if (coinc_taken) {
      coinc.queue.pop_front();
      coinc.presented = false;
    }
    if (bnn_taken) {
      bnn.queue.pop_front();
      bnn.presented = false;
    }
    if (scrub_taken) {
      scrub_valid = false;
      scrub_taken_log.push_back({now, scrub_addr, 0, 0});
    }
    if (dut->scrub_rsp_valid) {
      ++scrub_responses;
      if (dut->scrub_rsp_corrected || dut->scrub_rsp_uncorrectable) ++scrub_errors;
      scrub_rsp_log.push_back({now, dut->scrub_rsp_addr, dut->scrub_rsp_corrected, dut->scrub_rsp_uncorrectable});
    } else if (dut->scrub_rsp_corrected || dut->scrub_rsp_uncorrectable) {
      FAIL_CHECK("scrub flag without a response at tick " << now);
    }
    fn_corrected += dut->fn_corrected;
    fn_uncorrectable += dut->fn_uncorrectable;
    if (dut->half_closed_valid) closes.push_back({dut->half_closed_parity, now});
    if (dut->log_drop_pulse) ++log_drops;

    if (half_taken) {
      if (in_packet) FAIL_CHECK("second half offered during a readout at tick " << now);
      in_packet = true;
      current = Packet();
      current.parity = dut->m_half_parity;
      current.flush = dut->m_half_flush;
    }
    if (cnt_taken) {
      if (!in_packet) FAIL_CHECK("counter streamed outside a readout at tick " << now);
      current.counters.push_back(dut->m_cnt_data);
      if (dut->m_cnt_last) {
        current.invalid = dut->m_cnt_invalid;
        packets.push_back(current);
        in_packet = false;
      }
    }
    if (log_taken) logs.push_back(dut->m_log_data);

    // Issue stage and forwarding, read through public access
    const bool issue = root->brn_hist__DOT__u_pipe__DOT__r1_valid_reg;
    const int addr = root->brn_hist__DOT__u_pipe__DOT__r1_addr_reg;
    if (issue && last_issue && addr == last_issue_addr) ++back_to_back_same;
    last_issue = issue;
    last_issue_addr = issue ? addr : -1;
    const bool issue_ok = root->brn_hist__DOT__issue_ok;
    const int grant = issue_ok ? root->brn_hist__DOT__grant : 0;
    const int request = root->brn_hist__DOT__request;
    const bool second = root->brn_hist__DOT__bnn_second_reg;
    if (grant >> kReqBnn & 1) {
      const int hold = root->brn_hist__DOT__bnn_hold_reg;
      const int counter = hold & 0x3F;
      const bool flagged = (hold >> 7 & 1) && (counter < kVeto || counter == kAmbiguous);
      const int issued = root->brn_hist__DOT__issue_addr;
      if (second) {
        ++second_writes;
        second_write_ticks.push_back(now);
        CHECK_EQ(issued, (hold >> 6 & 1) << 6 | kAnomalous);
      } else if (flagged) {
        ++first_writes;
        first_write_ticks.push_back(now);
        CHECK_EQ(issued, hold & 0x7F);
      }
    }
    if (second && dut->boundary_pulse) ++boundary_between;
    if (second && close_state(root) == 3) ++drain_between;
    for (int requester = 0; requester < kRequesters; ++requester) {
      const bool asking = request >> requester & 1;
      if (!asking || (grant >> requester & 1)) {
        waiting[requester] = 0;
      } else if (grant != 0) {
        ++waiting[requester];
        longest_wait[requester] = std::max(longest_wait[requester], waiting[requester]);
      }
    }
    if (root->brn_hist__DOT__u_pipe__DOT__c_valid_reg) {
      if (root->brn_hist__DOT__u_pipe__DOT__c_from_write_reg) ++forward_write;
      else if (root->brn_hist__DOT__u_pipe__DOT__c_from_written_reg) ++forward_written;
      else if (root->brn_hist__DOT__u_pipe__DOT__c_from_older_reg) ++forward_older;
    }
  }

  void run(uint64_t ticks) {
    for (uint64_t index = 0; index < ticks; ++index) step();
  }

  // ---- Drain and compare -----------------------------------------------------------

  bool upstream_idle() const {
    return events.empty() && creations.empty() && bnn_jobs.empty() && coinc.queue.empty() &&
           bnn.queue.empty() && raw_jobs.empty();
  }

  void dump_state() {
    std::printf("  tick %llu period %d packets %zu events %zu creations %zu bnn_jobs %zu coinc %zu bnn %zu "
                "state %d busy %d half_free %d holds %d pending %d\n",
                (unsigned long long)now, cur_period, packets.size(), events.size(), creations.size(),
                bnn_jobs.size(), coinc.queue.size(), bnn.queue.size(),
                close_state(root), int{dut->busy}, int{dut->half_free},
                int{dut->holds_parity}, int{root->brn_hist__DOT__pending_parity});
  }

  // Stops new work, lets every period with counts close and be read out.
  void drain(uint64_t budget = 400000) {
    stimulus = false;
    struct Dump {
      Env* env;
      ~Dump() { if (std::uncaught_exceptions()) env->dump_state(); }
    } dump{this};
    // Only the last boundary below, so the wait cannot chase new empty periods
    periodic = false;
    brn::Watchdog watchdog(budget);
    while (!upstream_idle()) {
      step();
      watchdog.tick();
    }
    if (cur_period >= 0 && periods[cur_period].has_counts) {
      int target = cur_period + 1;
      boundary_due = true;
      while (cur_period < target) {
        step();
        watchdog.tick();
      }
    }
    while (static_cast<int>(packets.size()) < cur_period) {
      step();
      watchdog.tick();
    }
    while (dut->busy) {
      step();
      watchdog.tick();
    }
  }

  // Packet k is period k: parity, flush flag, every counter, invalid map and conservation.
  void compare_packets(int first = 0) {
    CHECK_EQ(static_cast<int>(packets.size()), cur_period);
    CHECK_EQ(static_cast<int>(closes.size()), cur_period);
    for (int index = first; index < static_cast<int>(packets.size()) && index < cur_period; ++index) {
      const Packet& packet = packets[index];
      const Period& period = periods[index];
      CHECK_EQ(packet.parity, period.parity);
      CHECK_EQ(packet.flush, period.flush);
      CHECK_EQ(packet.invalid, period.invalid);
      CHECK_EQ(closes[index].first, period.parity);
      REQUIRE(packet.counters.size() == kCounters);
      for (int counter = 0; counter < kCounters; ++counter) {
        if (packet.counters[counter] != period.expect[counter]) {
          FAIL_CHECK("period " << index << " counter " << counter << ": got " << packet.counters[counter]
                               << ", expected " << period.expect[counter]);
        }
      }
      if (period.invalid == 0) {
        uint64_t fates = 0;
        for (int counter = 0; counter <= kReload; ++counter) fates += packet.counters[counter];
        CHECK_EQ(fates, uint64_t{packet.counters[kTrigger]});
        uint64_t flaggable = packet.counters[kAmbiguous];
        for (int counter = kClass0; counter < kVeto; ++counter) flaggable += packet.counters[counter];
        CHECK_LE(uint64_t{packet.counters[kAnomalous]}, flaggable);
      }
    }
  }

  uint64_t& memory_word(int addr) {
    return root->brn_hist__DOT__u_pipe__DOT__u_counters__DOT__u_ram__DOT__mem[addr];
  }
};

void start_periods(Env& env) {
  env.reset(4);
  env.wait_init();
  env.boundary_due = true;
  brn::Watchdog watchdog(100);
  while (env.cur_period < 0) {
    env.step();
    watchdog.tick();
  }
  env.stimulus = true;
}

}  // namespace

// ---- Tests ------------------------------------------------------------------------

// Every fate, dead-time count and scrub hits one word, so reads meet writes in flight.
TEST_CASE(forwarding_same_word) {
  Env env;
  env.knobs.single_fate = kDeadtime;
  env.knobs.event_rate = 0.6;
  env.knobs.window_max = 8;
  env.knobs.bnn_delay_max = 3;
  env.knobs.nocoinc_share = 0.0;
  env.knobs.coinc_fate_share = 0.5;
  env.knobs.fate_valid_rate = 1.0;
  env.knobs.single_rate = 0.0;
  env.knobs.period_len = 6000;
  start_periods(env);
  for (int index = 0; index < 8000; ++index) {
    if (!env.scrub_valid && index % 3 == 0) {
      env.scrub_valid = true;
      env.scrub_addr = static_cast<uint16_t>(env.cur_parity << 6 | kDeadtime);
    }
    env.step();
  }

  // Bursts on an idle port: a NOCOINC message and a scrub of its word issue
  // on consecutive ticks.
  env.knobs.event_rate = 0.0;
  for (int round = 0; round < 200; ++round) {
    brn::Watchdog watchdog(5000);
    while (!env.upstream_idle() || env.scrub_valid || env.root->brn_hist__DOT__u_pipe__DOT__r1_valid_reg ||
           env.root->brn_hist__DOT__u_pipe__DOT__r2_valid_reg || env.root->brn_hist__DOT__u_pipe__DOT__c_valid_reg ||
           env.root->brn_hist__DOT__u_pipe__DOT__w_valid_reg) {
      env.step();
      watchdog.tick();
    }
    env.coinc.queue.push_back({env.cur_parity, kNocoinc});
    env.count(env.cur_period, kNocoinc);
    env.scrub_valid = true;
    env.scrub_addr = static_cast<uint8_t>(env.cur_parity << 6 | kNocoinc);
    env.run(2);
  }
  env.drain();
  env.compare_packets();
  CHECK_GT(env.forward_write, 100u);
  CHECK_GT(env.forward_written, 100u);
  CHECK_GT(env.forward_older, 100u);
  CHECK_GT(env.back_to_back_same, 100u);
  CHECK_GT(env.scrub_responses, 100u);
  CHECK_EQ(env.scrub_errors, 0u);
  CHECK_EQ(env.logs.size(), 0u);
}

// Singles on every lane each tick and a trigger most ticks, across many boundaries.
TEST_CASE(boundary_full_rate) {
  Env env;
  env.knobs.single_rate = 1.0;
  env.knobs.event_rate = 0.35;
  env.knobs.window_max = 400;
  env.knobs.bnn_delay_max = 3000;
  env.knobs.fate_valid_rate = 1.0;
  env.knobs.period_len = 6000;
  env.knobs.half_ready_rate = 1.0;
  env.knobs.cnt_ready_rate = 1.0;
  start_periods(env);
  env.run(60000);
  env.drain();
  CHECK_GE(env.cur_period, 8);
  env.compare_packets();
  CHECK_EQ(env.logs.size(), 0u);
}

// Events stamped just before a boundary that reach a slot only later, up to the
// last tick of the guard time, still count in the half they were stamped for.
TEST_CASE(guard_late_event) {
  Env env;
  env.knobs.event_rate = 0.0;
  env.knobs.single_rate = 0.0;
  env.knobs.nocoinc_share = 0.0;
  env.knobs.deadtime_share = 0.0;
  env.knobs.coinc_fate_share = 0.0;
  env.knobs.bnn_delay_max = 50;
  env.knobs.period_len = 1u << 30;
  env.knobs.half_ready_rate = 1.0;
  start_periods(env);
  env.run(300);
  const uint64_t delays[] = {1, 17, 900, kGuardTicks - 1};
  for (uint64_t delay : delays) {
    env.boundary_due = true;
    const int period = env.cur_period;
    while (env.cur_period == period) env.step();
    const uint64_t boundary = env.boundary_ticks.back();
    Event event;
    event.visible_tick = boundary + delay;
    event.close_tick = event.visible_tick + 5;
    event.parity = env.periods[period].parity;
    event.period = period;
    env.events.push_back(event);
    brn::Watchdog watchdog(20000);
    while (static_cast<int>(env.packets.size()) <= period) {
      env.step();
      watchdog.tick();
    }
    CHECK_EQ(env.packets[period].counters[kTrigger], 1u);
    // With nothing left to wait for, the close is taken in the first tick after the guard
    if (delay == 1) CHECK_EQ(env.closes.back().second, boundary + kGuardTicks + 1);
    CHECK_GE(env.closes.back().second, boundary + kGuardTicks + 1);
  }
  env.drain();
  env.compare_packets();
}

// Scrubs of both halves, the one being read out included, while increments flow.
TEST_CASE(readout_scrub_race) {
  Env env;
  env.knobs.single_rate = 0.5;
  env.knobs.event_rate = 0.2;
  env.knobs.scrub_rate = 0.3;
  env.knobs.period_len = 5000;
  env.knobs.cnt_ready_rate = 0.3;
  env.knobs.half_ready_rate = 1.0;
  start_periods(env);
  uint64_t readout_ticks = 0;
  for (int index = 0; index < 50000; ++index) {
    // Aim half of the scrubs at the half being read out
    if (!env.scrub_valid && close_state(env.root) == 6 && index % 2 == 0) {
      env.scrub_valid = true;
      env.scrub_addr = static_cast<uint8_t>((1 - env.cur_parity) << 6 | env.below(64));
    }
    if (close_state(env.root) == 6) ++readout_ticks;
    env.step();
  }
  env.drain();
  CHECK_GE(env.cur_period, 8);
  CHECK_GT(readout_ticks, 500u);
  CHECK_GT(env.scrub_responses, 5000u);
  CHECK_EQ(env.scrub_errors, 0u);
  env.compare_packets();
  CHECK_EQ(env.logs.size(), 0u);
}

// Double-bit upsets in counter words: the counter restarts, is marked invalid and logged.
TEST_CASE(uncorrectable_counter) {
  Env env;
  env.knobs.single_rate = 0.2;
  env.knobs.event_rate = 0.1;
  env.knobs.period_len = 20000;
  start_periods(env);
  env.run(3000);

  // Quiet the upstream so no access to the planted words is in flight
  env.stimulus = false;
  brn::Watchdog watchdog(20000);
  while (!env.upstream_idle() || env.dut->busy) {
    env.step();
    watchdog.tick();
  }
  const int half = env.cur_parity;
  const int period = env.cur_period;
  const int incremented = kSingles0 + 5;  // accessed again by singles
  const int read_only = kPileup;          // found by the readout
  const int scrubbed = kVeto;             // found by a scrub
  const int corrected = kSingles0 + 9;    // one bit only
  REQUIRE(env.periods[period].expect[incremented] > 0);
  env.memory_word(half << 6 | incremented) ^= (1ull << 3) | (1ull << 17);
  env.memory_word(half << 6 | read_only) ^= (1ull << 0) | (1ull << 38);
  env.memory_word(half << 6 | scrubbed) ^= (1ull << 31) | (1ull << 32);
  env.memory_word(half << 6 | corrected) ^= (1ull << 12);
  Period& expect = env.periods[period];
  expect.expect[incremented] = 0;
  expect.expect[read_only] = 0;
  expect.expect[scrubbed] = 0;
  expect.invalid = (1ull << incremented) | (1ull << read_only) | (1ull << scrubbed);

  // A scrub finds one word, then traffic resumes without touching the pile-up counter
  env.scrub_valid = true;
  env.scrub_addr = static_cast<uint16_t>(half << 6 | scrubbed);
  env.knobs.single_fate = kAmbiguous;
  env.knobs.deadtime_share = 0.0;
  env.stimulus = true;
  env.run(3000);
  env.drain();
  env.compare_packets();

  std::vector<uint32_t> expected_logs = {kLogCounterUe << 24 | uint32_t(half << 6 | scrubbed),
                                         kLogCounterUe << 24 | uint32_t(half << 6 | incremented),
                                         kLogCounterUe << 24 | uint32_t(half << 6 | read_only)};
  CHECK_EQ(env.logs.size(), expected_logs.size());
  for (std::size_t index = 0; index < env.logs.size() && index < expected_logs.size(); ++index)
    CHECK_EQ(env.logs[index], expected_logs[index]);
  CHECK_GE(env.scrub_errors, 1u);
}

// One fate never arrives: the half closes by time-out, counting only unpaused ticks.
TEST_CASE(close_timeout_flush) {
  Env env;
  env.knobs.event_rate = 0.02;
  env.knobs.nocoinc_share = 0.0;
  env.knobs.deadtime_share = 0.0;
  env.knobs.coinc_fate_share = 0.0;
  env.knobs.period_len = 10000;
  env.knobs.half_ready_rate = 1.0;
  start_periods(env);
  env.run(2000);
  env.withheld = 1;
  brn::Watchdog wait_withheld(20000);
  while (env.withheld > 0) {
    env.step();
    wait_withheld.tick();
  }
  const int flushed_period = env.cur_period;
  const int flushed_half = env.cur_parity;
  env.boundary_due = true;
  while (env.cur_period == flushed_period) env.step();
  const uint64_t boundary = env.boundary_ticks.back();
  env.stimulus = false;

  // Pause the classifier for a stretch inside the wait; those ticks do not count
  const uint64_t paused_from = boundary + kGuardTicks + 1000;
  const uint64_t paused_ticks = 30000;
  const uint64_t earliest = boundary + kGuardTicks + kCloseTimeout + paused_ticks;
  env.boundaries = false;
  brn::Watchdog watchdog(kCloseTimeout + 200000);
  while (env.closes.empty() || env.closes.back().first != flushed_half ||
         env.closes.size() < static_cast<std::size_t>(flushed_period + 1)) {
    env.paused = env.now >= paused_from && env.now < paused_from + paused_ticks;
    env.knobs.paused_rate = 0.0;
    env.step();
    watchdog.tick();
  }
  env.paused = false;
  const uint64_t closed_at = env.closes.back().second;
  CHECK_GE(closed_at, earliest);
  CHECK_LE(closed_at, earliest + 16);

  // The kept-back fate arrives after the close and is dropped
  for (const Message& message : env.late_fates) env.bnn.queue.push_back(message);
  env.boundaries = true;
  env.stimulus = true;
  env.run(12000);
  env.drain(2000000);
  env.compare_packets();
  CHECK_EQ(env.packets[flushed_period].counters[kFlushed], 1u);
  bool flush_logged = false;
  for (uint32_t entry : env.logs) {
    if (entry == (kLogCloseFlush << 24 | 1u << 8 | uint32_t(flushed_half))) flush_logged = true;
    else FAIL_CHECK("unexpected log entry 0x" << std::hex << entry);
  }
  CHECK(flush_logged);
}

// Random traffic with random readiness on every output the unit drives.
TEST_CASE(random_backpressure) {
  Env env;
  env.knobs.single_rate = 0.3;
  env.knobs.event_rate = 0.15;
  env.knobs.scrub_rate = 0.05;
  env.knobs.half_ready_rate = 0.02;
  env.knobs.cnt_ready_rate = 0.1;
  env.knobs.log_ready_rate = 0.1;
  env.knobs.fate_valid_rate = 0.3;
  env.knobs.paused_rate = 0.01;
  env.knobs.period_len = 4500;
  env.knobs.bnn_delay_max = 5000;
  start_periods(env);
  env.run(80000);
  env.drain(1000000);
  CHECK_GE(env.cur_period, 8);
  env.compare_packets();
  CHECK_EQ(env.logs.size(), 0u);
}

// Reset in the middle of a readout and in mid-traffic, then normal operation again.
TEST_CASE(reset_mid_traffic) {
  Env env;
  env.knobs.single_rate = 0.4;
  env.knobs.event_rate = 0.2;
  env.knobs.scrub_rate = 0.05;
  env.knobs.period_len = 5000;
  env.knobs.cnt_ready_rate = 0.2;
  start_periods(env);
  brn::Watchdog watchdog(100000);
  while (close_state(env.root) != 6) {
    env.step();
    watchdog.tick();
  }
  env.run(40);
  env.reset(3);

  // A scrub in the first tick after reset waits for the memory initialization
  env.scrub_valid = true;
  env.scrub_addr = 0x11;
  env.step();
  CHECK_EQ(int{env.dut->s_scrub_ready}, 0);
  env.wait_init();
  env.boundary_due = true;
  while (env.cur_period < 0) env.step();
  env.stimulus = true;
  env.run(17000);
  env.reset(5);
  env.wait_init();
  env.boundary_due = true;
  while (env.cur_period < 0) env.step();
  env.stimulus = true;
  env.run(20000);
  env.drain();
  CHECK_GE(env.cur_period, 3);
  env.compare_packets();
  CHECK_GE(env.scrub_responses, 1u);
  CHECK_EQ(env.logs.size(), 0u);
}

// An illegal close-sequencer state recovers to idle and is logged.
TEST_CASE(fsm_recover) {
  Env env;
  env.knobs.period_len = 6000;
  start_periods(env);
  env.run(1000);
  REQUIRE(close_state(env.root) == 0);
  set_close_state(env.root, 0xB);
  env.step();
  CHECK_EQ(close_state(env.root), 0);
  env.run(12000);
  env.drain();
  env.compare_packets();
  REQUIRE(env.logs.size() == 1u);
  CHECK_EQ(env.logs[0], kLogFsmRecover << 24 | kHistUnitCode);
}

// A close-sequencer recovery planted in the tick in which a scrub finds a bad counter
// word gives two entries in one tick. Every entry that is not kept must reach the drop
// count.
TEST_CASE(log_drops_same_tick) {
  Env env;
  env.knobs.period_len = 20000;
  env.knobs.log_ready_rate = 0.0;
  start_periods(env);
  env.stimulus = false;
  env.run(200);

  auto recover_with_scrub = [&](int addr) {
    env.memory_word(addr) ^= (1ull << 4) | (1ull << 21);
    env.scrub_valid = true;
    env.scrub_addr = static_cast<uint16_t>(addr);
    brn::Watchdog watchdog(200);
    while (env.root->brn_hist__DOT__ue_valid == 0) {
      env.step();
      watchdog.tick();
    }
    REQUIRE(close_state(env.root) == 0);
    set_close_state(env.root, 0xB);
    env.dut->eval();
    REQUIRE(env.root->brn_hist__DOT__log_recover != 0);
    REQUIRE(env.root->brn_hist__DOT__ue_valid != 0);
    env.step();
  };

  // Port taken: an entry waits, both new entries are lost
  REQUIRE(close_state(env.root) == 0);
  set_close_state(env.root, 0xB);
  env.run(4);
  REQUIRE(env.dut->m_log_valid == 1);
  recover_with_scrub(env.cur_parity << 6 | kVeto);
  env.run(20);
  CHECK_EQ(env.log_drops, 2u);
  env.knobs.log_ready_rate = 1.0;
  env.run(20);
  REQUIRE(env.logs.size() == 1u);
  CHECK_EQ(env.logs[0], kLogFsmRecover << 24 | kHistUnitCode);

  // Port free: the recovery is kept and the counter entry lost
  recover_with_scrub(env.cur_parity << 6 | kPileup);
  env.run(20);
  REQUIRE(env.logs.size() == 2u);
  CHECK_EQ(env.logs[1], kLogFsmRecover << 24 | kHistUnitCode);
  CHECK_EQ(env.log_drops, 3u);
}

// Raw-event outcomes counted into RAW_SENT and RAW_DROPPED of their own half,
// with the close held while the telemetry unit holds an event of that parity.
TEST_CASE(raw_counts_close) {
  Env env;
  env.knobs.event_rate = 0.2;
  env.knobs.window_max = 50;
  // Fates of a half keep arriving up to the end of its guard time, so the close
  // often waits on a held raw event
  env.knobs.bnn_delay_max = 4300;
  env.knobs.coinc_fate_share = 0.1;
  env.knobs.deadtime_share = 0.0;
  env.knobs.nocoinc_share = 0.0;
  env.knobs.fate_valid_rate = 1.0;
  env.knobs.raw_share = 0.8;
  env.knobs.period_len = 5000;
  env.knobs.half_ready_rate = 1.0;
  env.knobs.cnt_ready_rate = 1.0;
  start_periods(env);
  env.run(60000);
  env.drain();
  CHECK_GE(env.cur_period, 8);
  CHECK_GT(env.raw_pulses, 300u);
  env.compare_packets();
}

int main(int argc, char** argv) { return brn::run(argc, argv); }

// One copy of a created or retired count flipped during traffic: the vote hides it, the
// copy is repaired on the next edge and every half closes on time without a flush.
TEST_CASE(count_copy_upset) {
  Env env;
  env.knobs.single_rate = 0.2;
  env.knobs.event_rate = 0.15;
  env.knobs.period_len = 6000;
  env.knobs.half_ready_rate = 0.5;
  env.knobs.cnt_ready_rate = 0.5;
  start_periods(env);
  env.run(2000);

  auto* root = env.root;
  using Copy = uint32_t*;
  const Copy copies[] = {
      &root->brn_hist__DOT__u_close__DOT__g_count__BRA__0__KET____DOT__u_created__DOT__copy_a_reg,
      &root->brn_hist__DOT__u_close__DOT__g_count__BRA__0__KET____DOT__u_created__DOT__copy_b_reg,
      &root->brn_hist__DOT__u_close__DOT__g_count__BRA__0__KET____DOT__u_created__DOT__copy_c_reg,
      &root->brn_hist__DOT__u_close__DOT__g_count__BRA__1__KET____DOT__u_created__DOT__copy_a_reg,
      &root->brn_hist__DOT__u_close__DOT__g_count__BRA__1__KET____DOT__u_created__DOT__copy_b_reg,
      &root->brn_hist__DOT__u_close__DOT__g_count__BRA__1__KET____DOT__u_created__DOT__copy_c_reg,
      &root->brn_hist__DOT__u_close__DOT__g_count__BRA__0__KET____DOT__u_retired__DOT__copy_a_reg,
      &root->brn_hist__DOT__u_close__DOT__g_count__BRA__0__KET____DOT__u_retired__DOT__copy_b_reg,
      &root->brn_hist__DOT__u_close__DOT__g_count__BRA__0__KET____DOT__u_retired__DOT__copy_c_reg,
      &root->brn_hist__DOT__u_close__DOT__g_count__BRA__1__KET____DOT__u_retired__DOT__copy_a_reg,
      &root->brn_hist__DOT__u_close__DOT__g_count__BRA__1__KET____DOT__u_retired__DOT__copy_b_reg,
      &root->brn_hist__DOT__u_close__DOT__g_count__BRA__1__KET____DOT__u_retired__DOT__copy_c_reg,
  };

  // Each copy in turn, a different bit each time, some in the low bits that move
  int flipped = 0;
  for (int round = 0; round < 2; ++round) {
    for (int index = 0; index < 12; ++index) {
      const int bit = (round == 0) ? (3 + index) : (20 + index % 12);
      Copy copy = copies[index];
      const uint32_t before = *copy;
      *copy ^= 1u << bit;
      ++flipped;
      CHECK(*copy != before);
      env.step();
      const int group = index / 3;
      CHECK_EQ(*copies[3 * group], *copies[3 * group + 1]);
      CHECK_EQ(*copies[3 * group + 1], *copies[3 * group + 2]);
      env.run(100 + env.below(900));
    }
  }
  CHECK_EQ(flipped, 24);
  env.run(4000);
  env.drain(1000000);
  CHECK_GE(env.cur_period, 4);
  env.compare_packets();
  for (const Packet& packet : env.packets) CHECK(!packet.flush);
  CHECK_EQ(env.logs.size(), 0u);
}

// One upset in a counter word that increments and scrub reads hit on nearly every tick:
// the first access that reads it counts it, every access writes the word, and the
// scrub reads that meet the accesses in flight count nothing more.
TEST_CASE(counter_upset_counted_once) {
  Env env;
  env.knobs.single_fate = kDeadtime;
  env.knobs.event_rate = 0.6;
  env.knobs.window_max = 8;
  env.knobs.bnn_delay_max = 3;
  env.knobs.nocoinc_share = 0.0;
  env.knobs.coinc_fate_share = 0.5;
  env.knobs.fate_valid_rate = 1.0;
  env.knobs.single_rate = 0.0;
  env.knobs.period_len = 1000000;
  start_periods(env);
  env.run(500);
  for (int round = 0; round < 24; ++round) {
    // The upset goes in while no access to the word is in flight
    env.stimulus = false;
    brn::Watchdog quiet(20000);
    while (!env.upstream_idle() || env.scrub_valid || env.dut->busy) {
      env.step();
      quiet.tick();
    }
    const int word = env.cur_parity << 6 | kDeadtime;
    const uint64_t functional_before = env.fn_corrected;
    std::size_t scrub_before = 0;
    for (const auto& response : env.scrub_rsp_log) scrub_before += response.corrected;
    env.memory_word(word) ^= 1ull << (round * 5 % 39);
    env.stimulus = true;
    for (int index = 0; index < 400; ++index) {
      if (!env.scrub_valid && index % 3 == round % 3) {
        env.scrub_valid = true;
        env.scrub_addr = static_cast<uint16_t>(word);
      }
      env.step();
    }
    std::size_t scrub_after = 0;
    for (const auto& response : env.scrub_rsp_log) scrub_after += response.corrected;
    CHECK_EQ(env.fn_corrected - functional_before + (scrub_after - scrub_before), 1u);
  }
  env.drain();
  env.compare_packets();
  CHECK_EQ(env.fn_uncorrectable, 0u);
  CHECK_EQ(env.logs.size(), 0u);
}

// Control upsets of the close: a copy of the active or closing half flipped during
// traffic is outvoted, and a clear state entered by an upset gives up after its limit.
TEST_CASE(close_control_upsets) {
  Env env;
  env.knobs.single_rate = 0.3;
  env.knobs.event_rate = 0.2;
  env.knobs.period_len = 5000;
  start_periods(env);
  auto* root = env.root;
  int flipped = 0;
  for (int index = 0; index < 40000; ++index) {
    const int state = close_state(root);
    if (index % 997 == 0) {
      root->brn_hist__DOT__u_close__DOT__u_active__DOT__copy_b_reg ^= 1 + (index & 1);
      ++flipped;
    }
    if ((state == 1 || state == 2) && index % 7 == 0) {
      root->brn_hist__DOT__u_close__DOT__u_close_parity__DOT__copy_c_reg ^= 1;
      ++flipped;
    }
    env.step();
  }
  env.drain();
  env.compare_packets();
  CHECK_GT(flipped, 40);
  CHECK_EQ(env.logs.size(), 0u);

  // A clear state with no readout behind it returns to idle and logs the recovery
  env.stimulus = false;
  brn::Watchdog quiet(20000);
  while (!env.upstream_idle() || env.dut->busy) {
    env.step();
    quiet.tick();
  }
  REQUIRE(close_state(root) == 0);
  set_close_state(root, 7);
  int held = 0;
  while (close_state(root) == 7 && held < 100) {
    env.step();
    ++held;
  }
  CHECK_EQ(held, 16);
  env.stimulus = true;
  env.run(15000);
  env.drain();
  env.compare_packets();
  REQUIRE(env.logs.size() == 1u);
  CHECK_EQ(env.logs[0], kLogFsmRecover << 24 | kHistUnitCode);
}

// Sparse classifier fates only, periods of 6,000 ticks and outputs ready half the time,
// so that the close upset cases see every close state and a flush by time-out
void start_close_upset_periods(Env& env) {
  env.knobs.event_rate = 0.02;
  env.knobs.nocoinc_share = 0.0;
  env.knobs.deadtime_share = 0.0;
  env.knobs.coinc_fate_share = 0.0;
  env.knobs.period_len = 6000;
  env.knobs.half_ready_rate = 0.5;
  env.knobs.cnt_ready_rate = 0.5;
  start_periods(env);
}

// One copy of the close state, its timer or its flush flag flipped in every state of
// the sequencer, through normal closes and one close by time-out. The voters hide every
// upset: each half is closed and read out exactly once, as the model predicts.
TEST_CASE(close_state_copy_upsets) {
  Env env;
  start_close_upset_periods(env);
  auto* root = env.root;
  CData* const states[] = {&root->brn_hist__DOT__u_close__DOT__u_state__DOT__copy_a_reg,
                           &root->brn_hist__DOT__u_close__DOT__u_state__DOT__copy_b_reg,
                           &root->brn_hist__DOT__u_close__DOT__u_state__DOT__copy_c_reg};
  IData* const timers[] = {&root->brn_hist__DOT__u_close__DOT__u_timer__DOT__copy_a_reg,
                           &root->brn_hist__DOT__u_close__DOT__u_timer__DOT__copy_b_reg,
                           &root->brn_hist__DOT__u_close__DOT__u_timer__DOT__copy_c_reg};
  CData* const flags[] = {&root->brn_hist__DOT__u_close__DOT__u_flush_flag__DOT__copy_a_reg,
                          &root->brn_hist__DOT__u_close__DOT__u_flush_flag__DOT__copy_b_reg,
                          &root->brn_hist__DOT__u_close__DOT__u_flush_flag__DOT__copy_c_reg};

  // A state is hit on entry and then every 61 ticks, one copy and one bit at a time
  std::array<int, 8> hits{};
  int last_state = -1;
  int turn = 0;
  auto step = [&] {
    const int state = close_state(root);
    if (state != last_state || env.now % 61 == 0) {
      const int copy = turn % 3;
      switch ((turn / 3) % 3) {
        case 0: *states[copy] ^= 1u << (turn % 4); break;
        case 1: *timers[copy] ^= 1u << (turn % 21); break;
        default: *flags[copy] ^= 1u; break;
      }
      ++hits[state & 7];
      ++turn;
    }
    last_state = state;
    env.step();
  };

  for (int index = 0; index < 20000; ++index) step();

  // One fate kept back, so the next half closes by time-out and is flushed
  env.withheld = 1;
  brn::Watchdog wait_withheld(20000);
  while (env.withheld > 0) {
    step();
    wait_withheld.tick();
  }
  const int flushed_period = env.cur_period;
  env.boundary_due = true;
  while (env.cur_period == flushed_period) step();
  env.stimulus = false;
  env.boundaries = false;
  brn::Watchdog watchdog(kCloseTimeout + 200000);
  while (env.closes.size() < static_cast<std::size_t>(flushed_period + 1)) {
    step();
    watchdog.tick();
  }
  for (const Message& message : env.late_fates) env.bnn.queue.push_back(message);
  env.boundaries = true;
  env.stimulus = true;
  for (int index = 0; index < 12000; ++index) step();
  env.drain(2000000);

  for (int state = 0; state < 8; ++state) CHECK_GT(hits[state], 0);
  env.compare_packets();
  CHECK(env.packets[flushed_period].flush);
  CHECK_EQ(env.packets[flushed_period].counters[kFlushed], 1u);
  for (uint32_t entry : env.logs) {
    if ((entry >> 24) != kLogCloseFlush) FAIL_CHECK("unexpected log entry 0x" << std::hex << entry);
  }
  CHECK_EQ(env.logs.size(), 1u);
}

// One copy of the readout index flipped every few ticks of a readout, and one copy each
// of the flush step and the flush amount in every tick of two flushes by time-out, with
// one bit or every bit inverted in turn. The voters hide every upset: each packet holds
// the counters the model expects, and each flush counts and logs the withheld fates.
TEST_CASE(close_field_copy_upsets) {
  Env env;
  start_close_upset_periods(env);
  auto* root = env.root;
  CData* const indexes[] = {&root->brn_hist__DOT__u_close__DOT__u_readout_index__DOT__copy_a_reg,
                            &root->brn_hist__DOT__u_close__DOT__u_readout_index__DOT__copy_b_reg,
                            &root->brn_hist__DOT__u_close__DOT__u_readout_index__DOT__copy_c_reg};
  CData* const steps[] = {&root->brn_hist__DOT__u_close__DOT__u_flush_step__DOT__copy_a_reg,
                          &root->brn_hist__DOT__u_close__DOT__u_flush_step__DOT__copy_b_reg,
                          &root->brn_hist__DOT__u_close__DOT__u_flush_step__DOT__copy_c_reg};
  IData* const amounts[] = {&root->brn_hist__DOT__u_close__DOT__u_flush_amount__DOT__copy_a_reg,
                            &root->brn_hist__DOT__u_close__DOT__u_flush_amount__DOT__copy_b_reg,
                            &root->brn_hist__DOT__u_close__DOT__u_flush_amount__DOT__copy_c_reg};

  // Upsets by register and kind: one bit, then every bit
  enum { kIndex, kStep, kAmount };
  std::array<std::array<int, 2>, 3> hits{};
  int turn = 0;
  auto flip = [&](auto* const* copies, int target, int width) {
    const int copy = turn % 3;
    const int all_bits = (turn / 3) % 2;
    const uint32_t mask = all_bits ? uint32_t((uint64_t{1} << width) - 1) : 1u << (turn * 7 % width);
    const uint32_t before = *copies[copy];
    *copies[copy] ^= mask;
    CHECK(uint32_t(*copies[copy]) != before);
    ++hits[target][all_bits];
    ++turn;
  };
  auto agree = [](auto* const* copies) { return *copies[0] == *copies[1] && *copies[1] == *copies[2]; };

  // Every upset is repaired by the next edge of the unit's clock
  auto step = [&] {
    const int state = close_state(root);
    bool flipped = false;
    if (state == 6 && env.now % 3 == 0) {
      flip(indexes, kIndex, 6);
      flipped = true;
    }
    if (state == 3 || state == 4) {
      flip(steps, kStep, 1);
      flip(amounts, kAmount, 32);
      flipped = true;
    }
    const uint64_t edges = env.edges;
    env.step();
    if (flipped && env.edges > edges) {
      CHECK(agree(indexes));
      CHECK(agree(steps));
      CHECK(agree(amounts));
    }
  };

  for (int index = 0; index < 20000; ++index) step();

  // Two halves closed by time-out, with one and with two fates kept back
  std::vector<int> flushed_periods;
  for (int withheld = 1; withheld <= 2; ++withheld) {
    // No boundary falls between the kept-back fates
    env.withheld = withheld;
    env.periodic = false;
    brn::Watchdog wait_withheld(40000);
    while (env.withheld > 0) {
      step();
      wait_withheld.tick();
    }
    const int flushed_period = env.cur_period;
    flushed_periods.push_back(flushed_period);
    env.boundary_due = true;
    while (env.cur_period == flushed_period) step();
    env.periodic = true;
    env.stimulus = false;
    env.boundaries = false;
    brn::Watchdog watchdog(kCloseTimeout + 200000);
    while (env.closes.size() < static_cast<std::size_t>(flushed_period + 1)) {
      step();
      watchdog.tick();
    }
    for (const Message& message : env.late_fates) env.bnn.queue.push_back(message);
    env.late_fates.clear();
    env.boundaries = true;
    env.stimulus = true;
    for (int index = 0; index < 12000; ++index) step();
  }
  env.drain(2000000);

  for (int target = 0; target < 3; ++target) {
    std::printf("  register %d: %d one-bit and %d all-bit upsets\n", target, hits[target][0], hits[target][1]);
    CHECK_GT(hits[target][0], 0);
    CHECK_GT(hits[target][1], 0);
  }
  CHECK_GT(hits[kIndex][0] + hits[kIndex][1], 100);
  env.compare_packets();
  std::vector<uint32_t> expected_logs;
  for (std::size_t round = 0; round < flushed_periods.size(); ++round) {
    const Period& period = env.periods[flushed_periods[round]];
    CHECK(env.packets[flushed_periods[round]].flush);
    CHECK_EQ(env.packets[flushed_periods[round]].counters[kFlushed], uint32_t(round + 1));
    expected_logs.push_back(kLogCloseFlush << 24 | uint32_t(round + 1) << 8 | uint32_t(period.parity));
  }
  CHECK_EQ(env.logs.size(), expected_logs.size());
  for (std::size_t index = 0; index < env.logs.size() && index < expected_logs.size(); ++index)
    CHECK_EQ(env.logs[index], expected_logs[index]);
}

// ---- Flagged fates ----------------------------------------------------------------

uint64_t anomalous_counted(const Env& env) {
  uint64_t total = 0;
  for (const Period& period : env.periods) total += period.expect[kAnomalous];
  return total;
}

// Flagged class and AMBIGUOUS fates count in their own counter and in ANOMALOUS, the
// ANOMALOUS write always the later of the two, under random readiness and scrubs.
TEST_CASE(flagged_fates_both_writes) {
  Env env;
  env.knobs.single_rate = 0.3;
  env.knobs.event_rate = 0.15;
  env.knobs.scrub_rate = 0.05;
  env.knobs.anomalous_share = 0.5;
  env.knobs.fate_valid_rate = 0.5;
  env.knobs.paused_rate = 0.01;
  env.knobs.half_ready_rate = 0.1;
  env.knobs.cnt_ready_rate = 0.3;
  env.knobs.period_len = 4500;
  env.knobs.bnn_delay_max = 3000;
  start_periods(env);
  env.run(60000);
  env.drain(1000000);
  CHECK_GE(env.cur_period, 8);
  env.compare_packets();
  const uint64_t flagged = anomalous_counted(env);
  CHECK_GT(flagged, 500u);
  CHECK_EQ(env.first_writes, flagged);
  CHECK_EQ(env.second_writes, flagged);
  REQUIRE(env.first_write_ticks.size() == env.second_write_ticks.size());
  for (std::size_t index = 0; index < env.first_write_ticks.size(); ++index)
    CHECK_GT(env.second_write_ticks[index], env.first_write_ticks[index]);
  CHECK_EQ(env.logs.size(), 0u);
}

// One flagged fate at a time: its trigger is retired once, and only after the
// ANOMALOUS write, never between the two writes.
TEST_CASE(flagged_retired_after_both_writes) {
  Env env;
  env.knobs.event_rate = 0.0;
  env.knobs.single_rate = 0.0;
  env.knobs.deadtime_share = 0.0;
  env.knobs.coinc_fate_share = 0.0;
  env.knobs.single_deadtime_share = 0.0;
  env.knobs.anomalous_share = 1.0;
  env.knobs.fate_valid_rate = 1.0;
  env.knobs.bnn_delay_max = 20;
  env.knobs.period_len = 1u << 30;
  start_periods(env);
  const int fates[] = {0, 5, 31, kAmbiguous, 17, kAmbiguous, 30, 2};
  for (int fate : fates) {
    env.knobs.single_fate = fate;
    const int parity = env.cur_parity;
    const uint32_t before = retired_count(env.root, parity);
    const std::size_t writes = env.second_write_ticks.size();
    env.creations.push_back({parity, env.cur_period});
    std::vector<uint64_t> changes;
    uint32_t last = before;
    brn::Watchdog watchdog(2000);
    for (int tick = 0; tick < 200; ++tick) {
      env.step();
      watchdog.tick();
      const uint32_t now_retired = retired_count(env.root, parity);
      if (now_retired != last) changes.push_back(env.now);
      last = now_retired;
    }
    REQUIRE(env.second_write_ticks.size() == writes + 1);
    CHECK_EQ(last, before + 1);
    REQUIRE(changes.size() == 1);
    // The retired count moves in the tick after the ANOMALOUS write leaves the
    // compute stage, three ticks after its grant
    CHECK_GT(changes[0], env.second_write_ticks.back() + 1);
    CHECK_GT(env.second_write_ticks.back(), env.first_write_ticks.back());
  }
  env.knobs.single_fate = -1;
  env.drain();
  env.compare_packets();
}

// A boundary falls between the two writes of flagged fates: the half of each fate
// goes on counting, so both writes land in it.
TEST_CASE(flagged_boundary_between_writes) {
  Env env;
  env.knobs.single_rate = 0.5;
  env.knobs.event_rate = 0.05;
  env.knobs.scrub_rate = 0.2;
  env.knobs.coinc_fate_share = 0.3;
  env.knobs.anomalous_share = 1.0;
  env.knobs.fate_valid_rate = 1.0;
  env.knobs.bnn_delay_max = 400;
  env.knobs.half_ready_rate = 1.0;
  env.knobs.cnt_ready_rate = 1.0;
  env.periodic = false;
  start_periods(env);
  for (int tick = 0; tick < 300000; ++tick) {
    if (env.root->brn_hist__DOT__bnn_second_reg && env.now - env.last_boundary > 3000) env.boundary_due = true;
    env.step();
  }
  env.drain(1000000);
  std::printf("  %d periods, %llu boundaries between the two writes of a fate\n", env.cur_period,
              static_cast<unsigned long long>(env.boundary_between));
  CHECK_GE(env.cur_period, 20);
  CHECK_GE(env.boundary_between, 10u);
  env.compare_packets();
  CHECK_EQ(env.first_writes, anomalous_counted(env));
  CHECK_EQ(env.second_writes, anomalous_counted(env));
  CHECK_EQ(env.logs.size(), 0u);
}

// A flagged fate is granted its first write in the last tick before the close
// time-out: its ANOMALOUS write still lands, the flush waits for it and counts only
// the fate that never came.
TEST_CASE(flagged_timeout_between_writes) {
  Env env;
  env.knobs.event_rate = 0.02;
  env.knobs.nocoinc_share = 0.0;
  env.knobs.deadtime_share = 0.0;
  env.knobs.coinc_fate_share = 0.0;
  env.knobs.single_fate = 7;
  env.knobs.anomalous_share = 1.0;
  env.knobs.fate_valid_rate = 1.0;
  env.knobs.period_len = 10000;
  env.knobs.half_ready_rate = 1.0;
  start_periods(env);
  env.run(2000);
  env.withheld = 2;
  brn::Watchdog wait_withheld(20000);
  while (env.withheld > 0) {
    env.step();
    wait_withheld.tick();
  }
  const int flushed_period = env.cur_period;
  const int flushed_half = env.cur_parity;
  env.boundary_due = true;
  while (env.cur_period == flushed_period) env.step();
  env.stimulus = false;
  env.boundaries = false;

  // Offer one kept-back fate, flagged, so it is taken with the timer one short of
  // the limit and granted in the tick the wait gives up
  REQUIRE(env.late_fates.size() == 2);
  Message released = env.late_fates[0];
  released.anomalous = true;
  brn::Watchdog watchdog(kCloseTimeout + 200000);
  while (!(close_state(env.root) == 2 && close_timer(env.root) == kCloseTimeout - 1)) {
    env.step();
    watchdog.tick();
  }
  env.bnn.queue.push_back(released);
  Period& period = env.periods[flushed_period];
  period.expect[kReload] -= 1;
  period.expect[kFlushed] -= 1;
  period.expect[7] += 1;
  period.expect[kAnomalous] += 1;
  while (env.closes.size() < static_cast<std::size_t>(flushed_period + 1)) {
    env.step();
    watchdog.tick();
  }
  CHECK_EQ(env.closes.back().first, flushed_half);
  CHECK_GE(env.drain_between, 1u);

  // The other fate arrives after the close and is dropped
  env.bnn.queue.push_back(env.late_fates[1]);
  env.boundaries = true;
  env.stimulus = true;
  env.run(12000);
  env.drain(2000000);
  env.compare_packets();
  CHECK_EQ(env.packets[flushed_period].counters[kFlushed], 1u);
  CHECK(env.packets[flushed_period].flush);
  bool flush_logged = false;
  for (uint32_t entry : env.logs) {
    if (entry == (kLogCloseFlush << 24 | 1u << 8 | uint32_t(flushed_half))) flush_logged = true;
    else FAIL_CHECK("unexpected log entry 0x" << std::hex << entry);
  }
  CHECK(flush_logged);
}

// Flagged fates at full rate against singles, coincidence fates, raw counts, scrubs and
// readouts: every count lands and no requester waits for more than four other grants.
TEST_CASE(flagged_full_rate_requesters) {
  Env env;
  env.knobs.single_rate = 1.0;
  env.knobs.event_rate = 0.15;
  env.knobs.window_max = 400;
  env.knobs.bnn_delay_max = 3000;
  env.knobs.fate_valid_rate = 1.0;
  env.knobs.anomalous_share = 1.0;
  env.knobs.coinc_fate_share = 0.2;
  env.knobs.raw_share = 0.3;
  env.knobs.scrub_rate = 0.1;
  env.knobs.period_len = 6000;
  env.knobs.half_ready_rate = 1.0;
  env.knobs.cnt_ready_rate = 1.0;
  start_periods(env);
  env.run(60000);
  env.drain(1000000);
  CHECK_GE(env.cur_period, 8);
  env.compare_packets();
  CHECK_GT(env.second_writes, 2000u);
  for (int requester = 0; requester < kRequesters; ++requester) {
    std::printf("  requester %d waited at most %d grants\n", requester, env.longest_wait[requester]);
    CHECK_LE(env.longest_wait[requester], 4);
  }
  // Every requester met contention, so the bound was measured
  for (int requester = 0; requester < kRequesters; ++requester) CHECK_GE(env.longest_wait[requester], 1);
  CHECK_EQ(env.logs.size(), 0u);
}

// Every word through the scrub client, addresses past the last word, planted errors,
// and the functional error counts of increments.
TEST_CASE(scrub_client) {
  Env env;
  env.knobs.single_rate = 0.1;
  env.knobs.event_rate = 0.05;
  env.knobs.period_len = 1000000;
  start_periods(env);
  env.run(1000);

  env.stimulus = false;
  brn::Watchdog quiet(20000);
  while (!env.upstream_idle() || env.dut->busy) {
    env.step();
    quiet.tick();
  }
  const int half = env.cur_parity;
  const int period = env.cur_period;
  const int single = kVeto;
  const int double_word = kPileup;
  const int other_half_single = 7;
  env.memory_word(half << 6 | single) ^= 1ull << 5;
  env.memory_word(half << 6 | double_word) ^= (1ull << 2) | (1ull << 30);
  env.memory_word((1 - half) << 6 | other_half_single) ^= 1ull << 38;
  env.periods[period].expect[double_word] = 0;
  env.periods[period].invalid = 1ull << double_word;

  std::vector<int> addresses;
  for (int addr = 0; addr < 128; ++addr) addresses.push_back(addr);
  addresses.push_back(128);
  addresses.push_back(0x5A5);
  addresses.push_back(4095);
  for (int addr : addresses) {
    env.scrub_valid = true;
    env.scrub_addr = static_cast<uint16_t>(addr);
    brn::Watchdog wait(40);
    while (env.scrub_valid) {
      env.step();
      wait.tick();
    }
  }
  env.run(4);
  REQUIRE(env.scrub_taken_log.size() == addresses.size());
  REQUIRE(env.scrub_rsp_log.size() == addresses.size());
  for (std::size_t index = 0; index < addresses.size(); ++index) {
    const auto& taken = env.scrub_taken_log[index];
    const auto& response = env.scrub_rsp_log[index];
    CHECK_EQ(response.tick, taken.tick + 2);
    CHECK_EQ(response.addr, addresses[index]);
    const int addr = addresses[index];
    const int expect_corrected = (addr == (half << 6 | single)) || (addr == ((1 - half) << 6 | other_half_single));
    const int expect_ue = addr == (half << 6 | double_word);
    CHECK_EQ(response.corrected, expect_corrected);
    CHECK_EQ(response.uncorrectable, expect_ue);
  }
  CHECK_EQ(env.fn_corrected, 0u);
  CHECK_EQ(env.fn_uncorrectable, 0u);

  // Functional accesses: one single and one double error found by increments
  const int single_fn = kSingles0 + 2;
  const int double_fn = kSingles0 + 11;
  env.memory_word(half << 6 | single_fn) ^= 1ull << 9;
  env.memory_word(half << 6 | double_fn) ^= (1ull << 1) | (1ull << 4);
  env.periods[period].expect[double_fn] = 0;
  env.periods[period].invalid |= 1ull << double_fn;
  // Both are incremented by singles; the double-error counter restarts from them
  env.knobs.single_rate = 0.3;
  env.stimulus = true;
  env.run(3000);
  env.drain();
  env.compare_packets();
  CHECK_EQ(env.fn_corrected, 1u);
  CHECK_EQ(env.fn_uncorrectable, 1u);
  std::vector<uint32_t> expected_logs = {kLogCounterUe << 24 | uint32_t(half << 6 | double_word),
                                         kLogCounterUe << 24 | uint32_t(half << 6 | double_fn)};
  CHECK_EQ(env.logs.size(), expected_logs.size());
  for (std::size_t index = 0; index < env.logs.size() && index < expected_logs.size(); ++index)
    CHECK_EQ(env.logs[index], expected_logs[index]);
}

// With its gate request low the unit takes neither the fate message nor the scrub it is
// offered, and its counters stay put. Once the gate opens both are served once.
TEST_CASE(unit_gate_holds_state) {
  Env env;
  env.knobs.single_rate = 0.2;
  env.knobs.event_rate = 0.1;
  env.knobs.period_len = 1u << 30;
  env.knobs.half_ready_rate = 1.0;
  start_periods(env);
  env.run(2000);

  // Pulse inputs have no handshake, so the upstream is quiet while the gate is closed
  env.stimulus = false;
  brn::Watchdog watchdog(20000);
  while (!env.upstream_idle() || env.dut->busy) {
    env.step();
    watchdog.tick();
  }

  // Gate closed, a NOCOINC message on the link and a scrub of its word
  const int half = env.cur_parity;
  const int word = half << 6 | kNocoinc;
  const uint64_t stored = env.memory_word(word);
  const int state = close_state(env.root);
  const auto pending = env.root->brn_hist__DOT__u_pending__DOT__count_reg;
  const uint64_t edges = env.unit_edges;
  const uint64_t responses = env.scrub_responses;
  env.gate_open = false;
  env.knobs.fate_valid_rate = 1.0;
  env.coinc.queue.push_back({half, kNocoinc});
  env.count(env.cur_period, kNocoinc);
  env.scrub_valid = true;
  env.scrub_addr = static_cast<uint16_t>(word);
  int fate_offered = 0;
  int scrub_offered = 0;
  int moved = 0;
  for (int tick = 0; tick < 40; ++tick) {
    env.step();
    fate_offered += env.dut->s_coinc_fate_valid && env.dut->s_coinc_fate_ready;
    scrub_offered += env.dut->s_scrub_valid && env.dut->s_scrub_ready;
    if (env.memory_word(word) != stored || close_state(env.root) != state || env.dut->busy ||
        env.dut->scrub_rsp_valid || env.root->brn_hist__DOT__u_pending__DOT__count_reg != pending ||
        env.root->brn_hist__DOT__u_pipe__DOT__r1_valid_reg)
      ++moved;
  }
  CHECK_EQ(env.unit_edges, edges);
  CHECK_EQ(moved, 0);
  CHECK_GT(fate_offered, 0);
  CHECK_GT(scrub_offered, 0);

  // Gate open again: the message counts once and the scrub gets one clean response
  env.gate_open = true;
  env.drain();
  CHECK_GT(env.unit_edges, edges);
  env.compare_packets();
  CHECK_EQ(env.scrub_responses, responses + 1);
  REQUIRE(!env.scrub_rsp_log.empty());
  CHECK_EQ(env.scrub_rsp_log.back().addr, word);
  CHECK_EQ(env.scrub_errors, 0u);
  CHECK_EQ(env.logs.size(), 0u);
}
