// ============================================================================
// tb_scrub.cpp : scrub unit testbench with client models
// ============================================================================

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <memory>
#include <utility>
#include <vector>

#include "Vbrn_scrub.h"
#include "Vbrn_scrub___024root.h"
#include "test_runner.h"

#ifndef TB_CLIENT_EN
#define TB_CLIENT_EN 0x7FF
#endif

namespace {

// ---- Figures of the specification ------------------------------------------

constexpr int kKinds = 11;
constexpr std::array<int, kKinds> kWords = {64, 32, 24, 160, 2, 512, 48, 128, 64, 82, 128};
constexpr unsigned kClientEn = TB_CLIENT_EN;
constexpr uint64_t kPeriodUnit = 65536;
constexpr int kPeriodMin = 1;
constexpr int kPeriodMax = 40;
constexpr int kPeriodReset = 32;
constexpr uint64_t kSlowTicks = 3200000;
constexpr int kCountLatency = 3;
constexpr int kFnMax = 7;
constexpr uint32_t kFieldMax = 0xFFFF;
constexpr uint32_t kLogCe = 0x50;
constexpr uint32_t kLogUe = 0x51;
constexpr uint32_t kLogSlow = 0x52;
constexpr uint32_t kLogRecover = 0x05;
constexpr uint32_t kUnitCode = 8;
constexpr uint64_t kRspLimit = 16;
constexpr uint64_t kWordBound = 64 + kRspLimit + 1;

enum Fault { kClean = 0, kCorrected = 1, kUncorrectable = 2 };

struct Word {
  int kind;
  int word;
};

std::vector<Word> pass_order() {
  std::vector<Word> order;
  for (int kind = 0; kind < kKinds; ++kind) {
    if (!((kClientEn >> kind) & 1)) continue;
    for (int word = 0; word < kWords[kind]; ++word) order.push_back({kind, word});
  }
  return order;
}

uint32_t saturated_add(uint32_t field, uint32_t amount) {
  return field + amount > kFieldMax ? kFieldMax : field + amount;
}

// ---- Stimulus settings ------------------------------------------------------

struct Knobs {
  int period = kPeriodReset;
  int take_max = 0;        // ticks a client may hold a request before taking it
  int latency_min = 2;     // response latency after the taking tick
  int latency_max = 2;
  double fn_rate = 0.0;    // chance a kind reports functional errors in a tick
  bool fn_full = false;    // every kind reports the maximum every tick
  double log_ready = 1.0;  // chance the log is ready in a tick
  int stall_kind = -1;     // this client holds its first request for stall_ticks
  uint64_t stall_ticks = 0;
};

// ---- Bench and reference model ----------------------------------------------

struct Env {
  std::shared_ptr<VerilatedContext> context = brn::make_context();
  std::unique_ptr<Vbrn_scrub> dut = std::make_unique<Vbrn_scrub>(context.get());
  brn::Watchdog watchdog;
  Knobs knobs;
  std::vector<Word> order = pass_order();
  std::map<std::pair<int, int>, Fault> faults;
  std::set<std::pair<int, int>> lost_responses;
  uint64_t now = 0;
  bool init = false;
  // init_done and the clamped period as the sequencer registered them a tick ago
  bool init_seen = false;
  int period_seen = kPeriodMax;

  // Client side
  int held = 0;
  int take_after = 0;
  bool stall_used = false;
  struct Response {
    uint64_t due;
    int kind;
    Fault fault;
  };
  std::deque<Response> responses;
  uint64_t take_tick = 0;

  // Pass model
  bool running = false;
  bool first = true;
  bool waiting = false;
  std::size_t index = 0;
  uint64_t start_tick = 0;
  uint64_t pass_ticks = 0;
  uint32_t passes = 0;
  std::vector<uint64_t> starts;
  std::vector<uint64_t> ends;
  std::vector<uint64_t> slow_pulses;
  bool illegal = false;
  uint32_t illegal_pending = 0;
  std::vector<uint64_t> give_ups;
  std::vector<uint64_t> recoveries;

  // Count model
  struct Increment {
    uint64_t tick;
    std::array<uint32_t, kKinds> corrected;
    std::array<uint32_t, kKinds> uncorrectable;
  };
  std::deque<Increment> increments;
  std::array<uint32_t, kKinds> count_corrected{};
  std::array<uint32_t, kKinds> count_uncorrectable{};
  uint32_t total_corrected = 0;
  uint32_t total_uncorrectable = 0;
  uint64_t detections = 0;

  // Log model
  bool slot_valid = false;
  uint32_t slot_data = 0;
  bool slow_pending = false;
  uint32_t slow_arg = 0;
  bool drop_due = false;
  uint32_t recover_pending = 0;
  std::vector<uint32_t> logged;
  uint64_t drops = 0;
  uint64_t dropped_entries = 0;

  explicit Env(uint64_t budget = 200000) : watchdog(budget) {
    dut->rst_n = 0;
    drive_idle();
    for (int count = 0; count < 4; ++count) clock();
  }

  ~Env() { brn::write_coverage(*context); }

  void drive_idle() {
    dut->init_done = 0;
    dut->scrub_period = static_cast<uint16_t>(knobs.period);
    dut->scrub_req_ready = 0;
    dut->scrub_rsp_valid = 0;
    dut->scrub_rsp_corrected = 0;
    dut->scrub_rsp_uncorrectable = 0;
    dut->mem_fn_corrected = 0;
    dut->mem_fn_uncorrectable = 0;
    dut->m_log_ready = 0;
  }

  void clock() {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
    watchdog.tick();
  }

  // Release reset; the model starts from its reset state
  void release() {
    dut->rst_n = 1;
    running = false;
    first = true;
    waiting = false;
    index = 0;
    pass_ticks = 0;
    passes = 0;
    responses.clear();
    increments.clear();
    count_corrected.fill(0);
    count_uncorrectable.fill(0);
    total_corrected = 0;
    total_uncorrectable = 0;
    slot_valid = false;
    slow_pending = false;
    recover_pending = 0;
    illegal = false;
    drop_due = false;
    held = 0;
    init_seen = false;
    period_seen = kPeriodMax;
    now = 0;
  }

  int period_in_use() const {
    return knobs.period < kPeriodMin ? kPeriodMin : knobs.period > kPeriodMax ? kPeriodMax : knobs.period;
  }

  static uint32_t field(const VlWide<11>& counts, int kind, int half) {
    return (counts[kind] >> (16 * half)) & 0xFFFF;
  }

  // One tick: drive, check the outputs against the model, advance both
  void step() {
    dut->init_done = init;
    dut->scrub_period = static_cast<uint16_t>(knobs.period);

    // Responses due this tick
    dut->scrub_rsp_valid = 0;
    dut->scrub_rsp_corrected = 0;
    dut->scrub_rsp_uncorrectable = 0;
    const bool answering = !responses.empty() && responses.front().due == now;
    Response answer{};
    if (answering) {
      answer = responses.front();
      responses.pop_front();
      dut->scrub_rsp_valid = 1u << answer.kind;
      if (answer.fault == kCorrected) dut->scrub_rsp_corrected = 1u << answer.kind;
      if (answer.fault == kUncorrectable) dut->scrub_rsp_uncorrectable = 1u << answer.kind;
    }

    // Functional counts of this tick
    std::array<uint32_t, kKinds> fn_corrected{};
    std::array<uint32_t, kKinds> fn_uncorrectable{};
    uint64_t packed_corrected = 0;
    uint64_t packed_uncorrectable = 0;
    for (int kind = 0; kind < kKinds; ++kind) {
      if (knobs.fn_full) {
        fn_corrected[kind] = kFnMax;
        fn_uncorrectable[kind] = kFnMax;
      } else if (knobs.fn_rate > 0 && std::bernoulli_distribution(knobs.fn_rate)(brn::rng())) {
        fn_corrected[kind] = brn::rng()() % (kFnMax + 1);
        fn_uncorrectable[kind] = brn::rng()() % (kFnMax + 1);
      }
      packed_corrected |= uint64_t{fn_corrected[kind]} << (3 * kind);
      packed_uncorrectable |= uint64_t{fn_uncorrectable[kind]} << (3 * kind);
    }
    dut->mem_fn_corrected = packed_corrected;
    dut->mem_fn_uncorrectable = packed_uncorrectable;
    const bool log_ready = std::bernoulli_distribution(knobs.log_ready)(brn::rng());
    dut->m_log_ready = log_ready;

    // The client decides on the request it sees
    dut->scrub_req_ready = 0;
    dut->eval();
    const bool presented = dut->scrub_req_valid != 0;
    bool taken = false;
    if (presented) {
      if (held == 0) {
        take_after = knobs.take_max > 0 ? static_cast<int>(brn::rng()() % (knobs.take_max + 1)) : 0;
        const int kind = order[index < order.size() ? index : 0].kind;
        if (kind == knobs.stall_kind && !stall_used) {
          take_after = static_cast<int>(knobs.stall_ticks);
          stall_used = true;
        }
      }
      if (held >= take_after) {
        dut->scrub_req_ready = dut->scrub_req_valid;
        taken = true;
      }
    }
    dut->eval();

    // ---- Checks -------------------------------------------------------------

    const bool start =
        !running && init_seen && (first || now - start_tick >= uint64_t(period_seen) * kPeriodUnit);
    CHECK_EQ(int{dut->scrub_pass_pulse}, int{start});
    const bool request = running && !waiting && !illegal;
    const Word expected = order[index < order.size() ? index : 0];
    CHECK_EQ(uint32_t{dut->scrub_req_valid}, request ? 1u << expected.kind : 0u);
    if (request) CHECK_EQ(int{dut->scrub_req_addr}, expected.word);
    const uint32_t pending = illegal ? illegal_pending : 1u << expected.kind;
    CHECK_EQ(uint32_t{dut->scrub_req_pending}, running ? pending : 0u);
    const bool slow = running && now - start_tick == kSlowTicks + 1;
    CHECK_EQ(int{dut->scrub_slow_pulse}, int{slow});
    if (dut->scrub_slow_pulse) slow_pulses.push_back(now);

    while (!increments.empty() && increments.front().tick + kCountLatency <= now) {
      for (int kind = 0; kind < kKinds; ++kind) {
        count_corrected[kind] = saturated_add(count_corrected[kind], increments.front().corrected[kind]);
        count_uncorrectable[kind] =
            saturated_add(count_uncorrectable[kind], increments.front().uncorrectable[kind]);
        total_corrected = saturated_add(total_corrected, increments.front().corrected[kind]);
        total_uncorrectable = saturated_add(total_uncorrectable, increments.front().uncorrectable[kind]);
      }
      increments.pop_front();
    }
    for (int kind = 0; kind < kKinds; ++kind) {
      CHECK_EQ(field(dut->mem_err_counts, kind, 0), count_corrected[kind]);
      CHECK_EQ(field(dut->mem_err_counts, kind, 1), count_uncorrectable[kind]);
    }
    CHECK_EQ(dut->scrub_status & 0xFFFF, total_corrected);
    CHECK_EQ(dut->scrub_status >> 16, total_uncorrectable);
    CHECK_EQ(uint64_t{dut->scrub_pass_ticks}, pass_ticks);
    CHECK_EQ(uint32_t{dut->scrub_passes}, passes);

    CHECK_EQ(int{dut->m_log_valid}, int{slot_valid});
    if (slot_valid) CHECK_EQ(uint32_t{dut->m_log_data}, slot_data);
    CHECK_EQ(int{dut->log_drop_pulse}, int{drop_due});
    if (dut->log_drop_pulse) ++drops;

    // ---- Model update ---------------------------------------------------------

    Increment increment{now, {}, {}};
    for (int kind = 0; kind < kKinds; ++kind) {
      increment.corrected[kind] = fn_corrected[kind];
      increment.uncorrectable[kind] = fn_uncorrectable[kind];
    }
    if (answering && answer.fault == kCorrected) ++increment.corrected[answer.kind];
    if (answering && answer.fault == kUncorrectable) ++increment.uncorrectable[answer.kind];
    for (int kind = 0; kind < kKinds; ++kind) detections += increment.corrected[kind] + increment.uncorrectable[kind];
    increments.push_back(increment);

    if (slot_valid && log_ready) logged.push_back(slot_data);
    const bool slot_free = !slot_valid || log_ready;
    bool slot_next = slot_valid && !log_ready;
    drop_due = false;
    bool pass_end = false;

    // A response to a kind the sequencer no longer holds is counted but not taken
    const bool accepted = answering && !illegal;
    const bool give_up = running && waiting && !accepted && now - take_tick >= kRspLimit;
    const bool recover = running && !waiting && illegal;
    if (answering) CHECK(running && waiting);
    if (accepted) {
      CHECK_EQ(answer.kind, expected.kind);
      const Word word = expected;
      if (answer.fault != kClean) {
        const uint32_t entry = (answer.fault == kCorrected ? kLogCe : kLogUe) << 24 |
                               uint32_t(word.word) << 4 | uint32_t(word.kind);
        if (slot_free) {
          slot_next = true;
          slot_data = entry;
        } else {
          drop_due = true;
          ++dropped_entries;
        }
      }
    }
    if (!(accepted && answer.fault != kClean)) {
      if (slow_pending && slot_free) {
        slot_next = true;
        slot_data = kLogSlow << 24 | slow_arg;
        slow_pending = false;
      } else if (recover_pending != 0 && slot_free) {
        slot_next = true;
        slot_data = kLogRecover << 24 | recover_pending << 8 | kUnitCode;
        recover_pending = 0;
      }
    }
    slot_valid = slot_next;
    recover_pending |= (recover ? 2u : 0u) | (give_up ? 1u : 0u);

    if (give_up) give_ups.push_back(now);
    if (accepted || give_up) waiting = false;
    if (accepted || (give_up && !illegal)) {
      ++index;
      if (index == order.size()) pass_end = true;
    }
    if (recover) {
      recoveries.push_back(now);
      illegal = false;
      index = 0;
    }

    if (pass_end) {
      const uint64_t ticks = now - start_tick;
      running = false;
      pass_ticks = ticks;
      ++passes;
      ends.push_back(now);
      if (ticks > kSlowTicks) {
        slow_pending = true;
        slow_arg = static_cast<uint32_t>(ticks >> 8) & 0xFFFFFF;
      }
    }
    if (taken) {
      waiting = true;
      const int latency = knobs.latency_min +
                          static_cast<int>(brn::rng()() % (knobs.latency_max - knobs.latency_min + 1));
      Fault fault = kClean;
      const auto found = faults.find({expected.kind, expected.word});
      if (found != faults.end()) {
        fault = found->second;
        // A corrected word is written back by its owner
        if (fault == kCorrected) faults.erase(found);
      }
      if (!lost_responses.erase({expected.kind, expected.word})) {
        responses.push_back({now + latency, expected.kind, fault});
      }
      take_tick = now;
      held = 0;
    } else if (presented) {
      ++held;
    }
    if (start) {
      running = true;
      first = false;
      waiting = false;
      illegal = false;
      index = 0;
      start_tick = now;
      starts.push_back(now);
    }
    init_seen = init;
    period_seen = period_in_use();

    clock();
    ++now;
  }

  void run(uint64_t ticks) {
    for (uint64_t count = 0; count < ticks; ++count) step();
  }

  void run_passes(uint32_t count, uint64_t limit) {
    for (uint64_t tick = 0; tick < limit && passes < count; ++tick) step();
    REQUIRE(passes >= count);
  }

  void start_up(int init_delay = 520) {
    release();
    init = false;
    run(init_delay);
    init = true;
  }
};

uint64_t idle_pass_ticks() { return 3 * pass_order().size(); }

// ---- Upset injection ------------------------------------------------------------

// Copies of the sequencer registers, reached through the simulator's public access
#define SEQ_COPY(REG, COPY) root->brn_scrub__DOT__u_seq__DOT__u_##REG##__DOT__copy_##COPY##_reg
#define SEQ_REGISTER(REG, WIDTH)                                        \
  SeqRegister {                                                         \
    #REG, WIDTH, [](Vbrn_scrub___024root* root, int copy, uint64_t mask) { \
      if (copy == 0) SEQ_COPY(REG, a) ^= mask;                          \
      if (copy == 1) SEQ_COPY(REG, b) ^= mask;                          \
      if (copy == 2) SEQ_COPY(REG, c) ^= mask;                          \
    }                                                                   \
  }

struct SeqRegister {
  const char* name;
  int width;
  void (*flip)(Vbrn_scrub___024root*, int, uint64_t);
};

const std::vector<SeqRegister>& seq_registers() {
  static const std::vector<SeqRegister> registers = {
      SEQ_REGISTER(running, 1),  SEQ_REGISTER(waiting, 1), SEQ_REGISTER(first, 1),
      SEQ_REGISTER(kind, 4),     SEQ_REGISTER(addr, 12),   SEQ_REGISTER(timer, 5),
      SEQ_REGISTER(elapsed, 32), SEQ_REGISTER(pass_ticks, 32), SEQ_REGISTER(passes, 32)};
  return registers;
}

// Every bit of one copy is inverted, the largest upset that one copy can take
void upset_copy(Env& env, const SeqRegister& reg, int copy) {
  const uint64_t mask = reg.width == 64 ? ~uint64_t{0} : (uint64_t{1} << reg.width) - 1;
  reg.flip(env.dut->rootp, copy, mask);
}

// All three copies of the kind, or of the word, take one value
void force_kind(Env& env, uint8_t kind) {
  Vbrn_scrub___024root* root = env.dut->rootp;
  SEQ_COPY(kind, a) = kind;
  SEQ_COPY(kind, b) = kind;
  SEQ_COPY(kind, c) = kind;
  if (env.running) env.illegal = true;
  env.illegal_pending = 0;
}

void force_addr(Env& env, uint16_t addr) {
  Vbrn_scrub___024root* root = env.dut->rootp;
  SEQ_COPY(addr, a) = addr;
  SEQ_COPY(addr, b) = addr;
  SEQ_COPY(addr, c) = addr;
  if (env.running) env.illegal = true;
  // The kind is still legal, so its client stays selected
  env.illegal_pending = 1u << env.order[env.index].kind;
}

bool enabled(int kind) { return (kClientEn >> kind) & 1; }

std::size_t position(const Env& env, int kind, int word) {
  for (std::size_t index = 0; index < env.order.size(); ++index)
    if (env.order[index].kind == kind && env.order[index].word == word) return index;
  return env.order.size();
}

// Faults spread over the kinds, so the counts are not trivially zero
void plant_faults(Env& env) {
  env.faults[{0, 3}] = kCorrected;
  env.faults[{3, 100}] = kUncorrectable;
  env.faults[{5, 300}] = kCorrected;
  env.faults[{7, 20}] = kUncorrectable;
  env.faults[{9, 70}] = kCorrected;
  env.faults[{10, 127}] = kUncorrectable;
}

}  // namespace

// ---- Reset and the first ticks ------------------------------------------------

// Nothing moves in reset or before init_done, and the first pass starts in the
// tick after init_done rises.
TEST_CASE(reset_and_first_pass) {
  Env env;
  CHECK_EQ(uint32_t{env.dut->scrub_req_valid}, 0u);
  CHECK_EQ(int{env.dut->m_log_valid}, 0);
  CHECK_EQ(int{env.dut->scrub_pass_pulse}, 0);
  env.start_up(600);
  CHECK(env.starts.empty());
  env.run(1);
  CHECK(env.starts.empty());
  env.run(1);
  REQUIRE(env.starts.size() == 1u);
  CHECK_EQ(env.starts[0], 601u);
  env.run_passes(1, 10000);
}

// ---- Order and pass time --------------------------------------------------------

// Clients that take at once and answer in two ticks give the idle pass time.
TEST_CASE(order_and_idle_pass_time) {
  Env env(300000);
  env.knobs.period = 3;
  env.start_up();
  env.run_passes(2, 4 * kPeriodUnit);
  CHECK_EQ(env.ends[0] - env.starts[0], idle_pass_ticks());
  CHECK_EQ(env.starts[1] - env.starts[0], 3 * kPeriodUnit);
  CHECK_EQ(env.pass_ticks, idle_pass_ticks());
  env.run(10);
}

// Clients at their bounds give at most the worst pass time of the specification.
TEST_CASE(slow_clients_within_bound) {
  Env env;
  env.knobs.take_max = 63;
  env.knobs.latency_min = 2;
  env.knobs.latency_max = 8;
  env.knobs.period = 1;
  env.start_up();
  env.run_passes(2, 400000);
  const uint64_t bound = 73 * env.order.size();
  for (std::size_t pass = 0; pass < env.ends.size(); ++pass) CHECK_LE(env.ends[pass] - env.starts[pass], bound);
}

// ---- Pacing -----------------------------------------------------------------------

// Period values out of range are clamped, and a shortened period applies to a
// pass that is waiting.
TEST_CASE(pacing_and_clamp) {
  Env env(4000000);
  env.knobs.period = 0;
  env.start_up();
  env.run_passes(3, 4 * kPeriodUnit);
  CHECK_EQ(env.starts[1] - env.starts[0], kPeriodUnit);
  CHECK_EQ(env.starts[2] - env.starts[1], kPeriodUnit);

  env.knobs.period = 2;
  env.run_passes(4, 3 * kPeriodUnit);
  CHECK_EQ(env.starts[3] - env.starts[2], 2 * kPeriodUnit);

  env.knobs.period = 63;
  env.run_passes(5, 41 * kPeriodUnit);
  CHECK_EQ(env.starts[4] - env.starts[3], uint64_t(kPeriodMax) * kPeriodUnit);

  env.run(2 * kPeriodUnit);
  CHECK_EQ(env.starts.size(), 5u);
  env.knobs.period = 1;
  const uint64_t changed = env.now;
  env.run(2);
  REQUIRE(env.starts.size() == 6u);
  CHECK_EQ(env.starts[5], changed + 1);
}

// ---- Counting -----------------------------------------------------------------------

// Scrub findings and functional counts of every kind, with random clients and
// a log that is not always ready.
TEST_CASE(random_traffic_counts_and_log) {
  Env env(600000);
  env.knobs.take_max = 20;
  env.knobs.latency_max = 8;
  env.knobs.fn_rate = 0.01;
  env.knobs.log_ready = 0.3;
  env.knobs.period = 1;
  for (int count = 0; count < 300; ++count) {
    const Word word = env.order[brn::rng()() % env.order.size()];
    env.faults[{word.kind, word.word}] = (brn::rng()() & 3) ? kCorrected : kUncorrectable;
  }
  env.start_up();
  env.run_passes(3, 500000);
  env.run(10);
  CHECK_GT(env.detections, 0u);
  CHECK_GT(env.logged.size(), 100u);
  CHECK_EQ(env.drops, env.dropped_entries);
  CHECK_GT(env.drops, 0u);
}

// Each field saturates on its own, the total before the kinds.
TEST_CASE(count_saturation) {
  Env env(100000);
  env.start_up();
  env.knobs.fn_full = true;
  env.run(10000);
  for (int kind = 0; kind < kKinds; ++kind) {
    CHECK_EQ(env.count_corrected[kind], kFieldMax);
    CHECK_EQ(env.count_uncorrectable[kind], kFieldMax);
  }
  CHECK_EQ(uint32_t{env.dut->scrub_status}, 0xFFFFFFFFu);
  env.knobs.fn_full = false;
  env.run(10);
}

// A corrected and an uncorrectable word found by the scrub are logged with their
// kind and word.
TEST_CASE(log_entries_of_scrub_findings) {
  Env env;
  env.faults[{0, 5}] = kCorrected;
  env.faults[{7, 127}] = kUncorrectable;
  env.faults[{9, 81}] = kCorrected;
  env.start_up();
  env.run_passes(1, 10000);
  env.run(10);
  REQUIRE(env.logged.size() == 3u);
  CHECK_EQ(env.logged[0], kLogCe << 24 | 5u << 4 | 0u);
  CHECK_EQ(env.logged[1], kLogUe << 24 | 127u << 4 | 7u);
  CHECK_EQ(env.logged[2], kLogCe << 24 | 81u << 4 | 9u);
  CHECK_EQ(env.dut->mem_err_counts[0] & 0xFFFF, 1u);
  CHECK_EQ(env.dut->mem_err_counts[7] >> 16, 1u);
}

// ---- Anomaly memory -------------------------------------------------------------------

// Kind 10 is the last kind of every pass. Its rows are read in order in each of three
// passes, a corrected row is found once and an uncorrectable row in every pass, and
// the functional counts of the kind add to the same register.
TEST_CASE(anomaly_memory_in_every_pass) {
  if (!enabled(10)) return;
  Env env(500000);
  env.knobs.period = 1;
  env.faults[{10, 0}] = kCorrected;
  env.faults[{10, 64}] = kUncorrectable;
  env.start_up();
  env.run_passes(3, 4 * kPeriodUnit);
  env.run(10);

  const std::size_t first = position(env, 10, 0);
  REQUIRE(first + 128 == env.order.size());
  for (std::size_t pass = 0; pass < env.ends.size(); ++pass)
    CHECK_EQ(env.ends[pass] - env.starts[pass], idle_pass_ticks());
  CHECK_EQ(env.count_corrected[10], 1u);
  CHECK_EQ(env.count_uncorrectable[10], 3u);
  CHECK_EQ(env.dut->mem_err_counts[10], 3u << 16 | 1u);
  CHECK_EQ(env.dut->scrub_status, 3u << 16 | 1u);
  std::size_t corrected = 0;
  std::size_t uncorrectable = 0;
  for (uint32_t entry : env.logged) {
    corrected += entry == (kLogCe << 24 | 0u << 4 | 10u);
    uncorrectable += entry == (kLogUe << 24 | 64u << 4 | 10u);
  }
  CHECK_EQ(corrected, 1u);
  CHECK_EQ(uncorrectable, 3u);

  // Functional counts reach kind 10 through the top field of the vectors
  env.knobs.fn_full = true;
  env.run(4);
  env.knobs.fn_full = false;
  env.run(10);
  CHECK_EQ(env.count_corrected[10], 1u + 4u * kFnMax);
  CHECK_EQ(env.dut->mem_err_counts[10] & 0xFFFF, 1u + 4u * kFnMax);
}

// ---- Reset in mid-pass --------------------------------------------------------------

TEST_CASE(reset_mid_pass) {
  Env env(300000);
  env.knobs.fn_rate = 0.05;
  env.knobs.take_max = 4;
  env.faults[{3, 7}] = kCorrected;
  env.start_up();
  env.run_passes(1, 20000);
  env.knobs.period = 1;
  const std::size_t passes_before = env.starts.size();
  while (env.starts.size() == passes_before) env.step();
  env.run(1500);
  REQUIRE(env.running && env.index > 0);

  // In reset no request and no entry, and every register returns to 0
  env.dut->rst_n = 0;
  for (int count = 0; count < 3; ++count) {
    env.drive_idle();
    env.dut->init_done = 1;
    env.dut->m_log_ready = 1;
    env.clock();
    CHECK_EQ(uint32_t{env.dut->scrub_req_valid}, 0u);
    CHECK_EQ(int{env.dut->m_log_valid}, 0);
    CHECK_EQ(uint32_t{env.dut->scrub_status}, 0u);
    CHECK_EQ(uint32_t{env.dut->scrub_passes}, 0u);
    CHECK_EQ(uint32_t{env.dut->scrub_pass_ticks}, 0u);
  }
  env.knobs.period = kPeriodReset;
  env.knobs.fn_rate = 0.0;
  env.knobs.take_max = 0;
  env.start_up(700);
  env.run_passes(1, 20000);
  CHECK_EQ(env.starts.back(), 701u);
  CHECK_EQ(env.ends.back() - env.starts.back(), idle_pass_ticks());
  env.run(10);
}

// ---- Upsets of the sequencer -------------------------------------------------------

// A pass that restarts its walk ends within this many ticks of the upset
constexpr uint64_t kRecoverBound = kRspLimit + kWordBound * 1244;

bool logged_entry(const Env& env, uint32_t entry) {
  for (uint32_t logged : env.logged)
    if (logged == entry) return true;
  return false;
}

// One copy of any sequencer register, inverted in three phases of a word in
// mid-pass and again between passes, is voted out: every output keeps to the
// model, and both passes take the idle pass time.
TEST_CASE(upset_each_copy_of_each_register) {
  for (const SeqRegister& reg : seq_registers()) {
    for (int copy = 0; copy < 3; ++copy) {
      Env env(200000);
      env.knobs.period = 1;
      plant_faults(env);
      env.start_up();
      env.run(1000);
      for (int phase = 0; phase < 3; ++phase) {
        REQUIRE(env.running);
        upset_copy(env, reg, copy);
        env.run(1);
      }
      env.run_passes(1, 10000);
      env.run(100);
      REQUIRE(!env.running);
      upset_copy(env, reg, copy);
      env.run_passes(2, 2 * kPeriodUnit);
      env.run(10);
      CHECK_EQ(env.ends[0] - env.starts[0], idle_pass_ticks());
      CHECK_EQ(env.ends[1] - env.starts[1], idle_pass_ticks());
      CHECK_EQ(env.starts[1] - env.starts[0], kPeriodUnit);
      CHECK_EQ(env.pass_ticks, idle_pass_ticks());
      CHECK(env.recoveries.empty());
      CHECK(env.give_ups.empty());
      // A corrected word is found once, an uncorrectable one in each pass
      CHECK_EQ(env.count_corrected[0], enabled(0) ? 1u : 0u);
      CHECK_EQ(env.count_uncorrectable[3], enabled(3) ? 2u : 0u);
      CHECK_EQ(env.count_corrected[5], enabled(5) ? 1u : 0u);
      CHECK_EQ(env.count_uncorrectable[7], enabled(7) ? 2u : 0u);
      CHECK_EQ(env.count_corrected[9], enabled(9) ? 1u : 0u);
      CHECK_EQ(env.count_uncorrectable[10], enabled(10) ? 2u : 0u);
    }
  }
}

// ---- Upsets of the count pipeline ---------------------------------------------------

// Copies of the two count stages: the registered inputs and the increments
#define COUNT_COPY(REG, COPY) root->brn_scrub__DOT__u_count__DOT__u_##REG##__DOT__copy_##COPY##_reg

constexpr int kInputsWidth = 2 * kKinds + 2 * 3 * kKinds;
constexpr int kIncrementsWidth = 2 * 4 * kKinds + 2 * 8;

template <std::size_t N>
void invert(VlWide<N>& copy, int width) {
  for (int bit = 0; bit < width; ++bit) copy[bit / 32] ^= 1u << (bit % 32);
}

void upset_count_copy(Env& env, int stage, int copy) {
  Vbrn_scrub___024root* root = env.dut->rootp;
  if (stage == 0) {
    if (copy == 0) invert(COUNT_COPY(inputs, a), kInputsWidth);
    if (copy == 1) invert(COUNT_COPY(inputs, b), kInputsWidth);
    if (copy == 2) invert(COUNT_COPY(inputs, c), kInputsWidth);
  } else {
    if (copy == 0) invert(COUNT_COPY(increments, a), kIncrementsWidth);
    if (copy == 1) invert(COUNT_COPY(increments, b), kIncrementsWidth);
    if (copy == 2) invert(COUNT_COPY(increments, c), kIncrementsWidth);
  }
}

bool carries_detection(const Env::Increment& increment) {
  for (int kind = 0; kind < kKinds; ++kind)
    if (increment.corrected[kind] != 0 || increment.uncorrectable[kind] != 0) return true;
  return false;
}

// One copy of a count stage, inverted in a tick that carries a detection and in one
// that carries none, is voted out: every field of MEM_ERRk and SCRUB_STATUS keeps to
// the model in every tick.
TEST_CASE(upset_each_copy_of_count_stages) {
  Env env(200000);
  env.knobs.period = 1;
  env.knobs.fn_rate = 0.02;
  plant_faults(env);
  env.start_up();
  env.run(500);
  int with_detection[2][3] = {};
  int without_detection[2][3] = {};
  for (int tick = 0; tick < 20000; ++tick) {
    env.step();
    // After the clock the inputs stage holds the last tick, the increments the one before
    const int stage = tick % 2;
    const int copy = (tick / 2) % 3;
    const std::size_t held = env.increments.size();
    if (held < 2) continue;
    const Env::Increment& carried = env.increments[held - 1 - stage];
    if (carries_detection(carried)) {
      if (with_detection[stage][copy] >= 20) continue;
      ++with_detection[stage][copy];
    } else {
      if (without_detection[stage][copy] >= 20) continue;
      ++without_detection[stage][copy];
    }
    upset_count_copy(env, stage, copy);
  }
  env.run(10);
  for (int stage = 0; stage < 2; ++stage) {
    for (int copy = 0; copy < 3; ++copy) {
      CHECK_GT(with_detection[stage][copy], 0);
      CHECK_GT(without_detection[stage][copy], 0);
    }
  }
  CHECK_GT(env.detections, 0u);
  CHECK_GE(env.passes, 1u);
}

// All three copies of the kind forced to a code of no memory kind between two
// requests: the walk restarts at kind 0 word 0 from the next tick, the pass keeps
// its start tick and FSM_RECOVER is logged with bit 9.
TEST_CASE(illegal_kind_between_requests) {
  for (uint8_t kind = kKinds; kind < 16; ++kind) {
    Env env;
    plant_faults(env);
    env.start_up();
    env.run(2000);
    while (env.waiting) env.step();
    const uint64_t forced = env.now;
    const std::size_t visited = env.index;
    force_kind(env, kind);
    env.run_passes(1, 20000);
    env.run(20);
    REQUIRE(env.recoveries.size() == 1u);
    CHECK_EQ(env.recoveries[0], forced);
    CHECK_EQ(env.ends[0], forced + idle_pass_ticks());
    CHECK_LE(env.ends[0] - forced, kRecoverBound);
    CHECK_EQ(env.pass_ticks, env.ends[0] - env.starts[0]);
    CHECK_EQ(env.passes, 1u);
    CHECK(logged_entry(env, kLogRecover << 24 | 2u << 8 | kUnitCode));
    // Words before the upset are read twice, and a corrected one is clean the second time
    for (int kind_with_fault : {3, 7}) {
      const uint32_t reads = position(env, kind_with_fault, kind_with_fault == 3 ? 100 : 20) < visited ? 2 : 1;
      CHECK_EQ(env.count_uncorrectable[kind_with_fault], enabled(kind_with_fault) ? reads : 0u);
    }
    CHECK_EQ(env.count_corrected[0], enabled(0) ? 1u : 0u);
    CHECK_EQ(env.count_corrected[5], enabled(5) ? 1u : 0u);
  }
}

// The kind forced while a response is awaited: the response is counted but not
// taken, the wait is given up 16 ticks after the taking tick (bit 8), and the walk
// restarts in the tick after that (bit 9).
TEST_CASE(illegal_kind_while_waiting) {
  for (uint8_t kind = kKinds; kind < 16; ++kind) {
    Env env;
    plant_faults(env);
    env.start_up();
    env.run(2000);
    while (!env.waiting) env.step();
    const uint64_t forced = env.now;
    const uint64_t taken = env.take_tick;
    force_kind(env, kind);
    env.run_passes(1, 20000);
    env.run(20);
    REQUIRE(env.give_ups.size() == 1u);
    REQUIRE(env.recoveries.size() == 1u);
    CHECK_EQ(env.give_ups[0], taken + kRspLimit);
    CHECK_EQ(env.recoveries[0], taken + kRspLimit + 1);
    CHECK_EQ(env.ends[0], env.recoveries[0] + idle_pass_ticks());
    CHECK_LE(env.ends[0] - forced, kRecoverBound);
    CHECK(logged_entry(env, kLogRecover << 24 | 1u << 8 | kUnitCode));
    CHECK(logged_entry(env, kLogRecover << 24 | 2u << 8 | kUnitCode));
    CHECK_EQ(env.passes, 1u);
  }
}

// Clients at their bounds and a log that is often busy, with the kind forced at
// random moments: every pass ends within the recovery bound of its upset, and the
// recovery entries wait behind the word entries without being dropped.
TEST_CASE(illegal_kind_with_slow_clients) {
  Env env(2000000);
  env.knobs.take_max = 63;
  env.knobs.latency_max = 8;
  env.knobs.period = 1;
  env.knobs.log_ready = 0.3;
  for (int count = 0; count < 200; ++count) {
    const Word word = env.order[brn::rng()() % env.order.size()];
    env.faults[{word.kind, word.word}] = (brn::rng()() & 3) ? kCorrected : kUncorrectable;
  }
  env.start_up();
  for (uint32_t pass = 1; pass <= 6; ++pass) {
    while (env.starts.size() < pass) env.step();
    env.run(brn::rng()() % 40000);
    const bool forced_in_pass = env.running;
    const uint64_t forced = env.now;
    force_kind(env, static_cast<uint8_t>(kKinds + brn::rng()() % (16 - kKinds)));
    env.run_passes(pass, 200000);
    if (forced_in_pass) CHECK_LE(env.ends[pass - 1] - forced, kRecoverBound);
    CHECK_LE(env.ends[pass - 1] - env.starts[pass - 1], 2 * kRecoverBound);
  }
  env.run(200);
  CHECK_GT(env.recoveries.size(), 0u);
  // A give-up that waits for the log shares its entry with the restart that follows
  std::size_t entries = 0;
  for (uint32_t entry : env.logged) entries += (entry >> 24) == kLogRecover && ((entry >> 9) & 1);
  CHECK_EQ(entries, env.recoveries.size());
}

// A word past the end of its kind, in all three copies, restarts the walk as an
// illegal kind does.
TEST_CASE(word_past_end_of_kind) {
  Env env;
  env.start_up();
  env.run(300);
  while (env.waiting) env.step();
  const uint64_t forced = env.now;
  force_addr(env, 4000);
  env.run_passes(1, 20000);
  env.run(20);
  REQUIRE(env.recoveries.size() == 1u);
  CHECK_EQ(env.recoveries[0], forced);
  CHECK_EQ(env.ends[0], forced + idle_pass_ticks());
  CHECK(logged_entry(env, kLogRecover << 24 | 2u << 8 | kUnitCode));
}

// Between passes the kind is not used, and the next start sets it again.
TEST_CASE(illegal_kind_between_passes) {
  for (uint8_t kind = kKinds; kind < 16; ++kind) {
    Env env(200000);
    env.knobs.period = 1;
    env.start_up();
    env.run_passes(1, 10000);
    env.run(100);
    REQUIRE(!env.running);
    force_kind(env, kind);
    env.run_passes(2, 2 * kPeriodUnit);
    env.run(10);
    CHECK(env.recoveries.empty());
    CHECK_EQ(env.ends[1] - env.starts[1], idle_pass_ticks());
  }
}

// ---- Slow pass -------------------------------------------------------------------------

// These cases stall a client past its bound, so they run only in the build whose
// checker leaves the client bounds out.
#ifdef TB_STALL

// A client that holds its request past 50 ms raises the slow pulse once, at the
// mark, and the pass logs its time when it ends.
TEST_CASE(slow_pass_flagged) {
  Env env(3400000);
  env.knobs.stall_kind = 9;
  env.knobs.stall_ticks = kSlowTicks + 5000;
  env.start_up();
  env.run_passes(1, 3300000);
  env.run(20);
  REQUIRE(env.slow_pulses.size() == 1u);
  CHECK_EQ(env.slow_pulses[0] - env.starts[0], kSlowTicks + 1);
  CHECK_GT(env.pass_ticks, kSlowTicks);
  REQUIRE(!env.logged.empty());
  CHECK_EQ(env.logged.back(), kLogSlow << 24 | static_cast<uint32_t>(env.pass_ticks >> 8));
}

// A response that never comes is given up 16 ticks after the taking tick, the word
// counts as visited without a finding, and the pass goes on. The second lost
// response is that of the last word, so the give-up ends the pass.
TEST_CASE(lost_responses) {
  Env env;
  env.knobs.period = 1;
  env.faults[{5, 100}] = kCorrected;
  env.faults[{7, 20}] = kUncorrectable;
  env.lost_responses = {{5, 100}, {10, 127}};
  env.start_up();
  env.run_passes(1, 20000);
  env.run(20);
  REQUIRE(env.give_ups.size() == 2u);
  CHECK_EQ(env.ends[0] - env.starts[0], idle_pass_ticks() + 2 * (kRspLimit - 2));
  CHECK_EQ(env.give_ups[1], env.ends[0]);
  CHECK_EQ(env.passes, 1u);
  CHECK_EQ(env.count_corrected[5], 0u);
  CHECK_EQ(env.count_uncorrectable[7], 1u);
  CHECK(env.recoveries.empty());
  std::size_t entries = 0;
  for (uint32_t entry : env.logged) entries += entry == (kLogRecover << 24 | 1u << 8 | kUnitCode);
  CHECK_EQ(entries, 2u);
  env.run_passes(2, 2 * kPeriodUnit);
  CHECK_EQ(env.ends[1] - env.starts[1], idle_pass_ticks());
}

// A pass of exactly 50 ms is not slow.
TEST_CASE(pass_of_exactly_50_ms) {
  Env env(3400000);
  env.knobs.stall_kind = 9;
  env.start_up();
  // The stall is set so that the last response lands on tick S + 3,200,000
  env.knobs.stall_ticks = kSlowTicks - idle_pass_ticks();
  env.run_passes(1, 3300000);
  env.run(20);
  CHECK_EQ(env.pass_ticks, kSlowTicks);
  CHECK(env.slow_pulses.empty());
  for (uint32_t entry : env.logged) CHECK_NE(entry >> 24, kLogSlow);
}

#endif

int main(int argc, char** argv) { return brn::run(argc, argv); }
