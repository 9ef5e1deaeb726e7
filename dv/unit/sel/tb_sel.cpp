// ============================================================================
// tb_sel.cpp : latch-up supervisor testbench with a tick model
// ============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Vbrn_sel.h"
#include "Vbrn_sel___024root.h"
#include "Vbrn_sel_brn_sel_rail.h"
#include "brn_sense.h"
#include "sel_model.h"
#include "test_runner.h"

namespace {

using sel::kRails;

// ---- Bench ------------------------------------------------------------------

class Bench {
 public:
  std::shared_ptr<VerilatedContext> context;
  std::unique_ptr<Vbrn_sel>         dut;
  sel::Model                        model;
  brn::CurrentSense                 sense;
  sel::Inputs                       in;
  brn::Watchdog                     watchdog;
  uint64_t                          tick = 0;
  double                            log_ready_rate = 1.0;
  std::vector<uint32_t>             logs;
  int                               drops = 0;
  int                               dead_pulses = 0;
  int                               mismatches = 0;

  // Levels the test expects on each rail, for RAIL_ON_STEP
  std::array<double, kRails> base{600, 700, 800, 900};
  std::array<double, 16>     channel_current{};
  std::array<double, kRails> load{};

  explicit Bench(uint64_t budget = 40000000)
      : context(brn::make_context()),
        dut(std::make_unique<Vbrn_sel>(context.get())),
        sense(brn::seed() ^ 0x5e1),
        watchdog(budget) {
    for (int r = 0; r < kRails; ++r) sense.set_base(r, base[r]);
    model.config.holdoff_ms = 1;
    model.config.settle     = 40;
    model.config.mask_time  = 60;
    reset(4);
  }

  ~Bench() {
    dut->final();
    brn::write_coverage(*context);
  }

  // ---- Levels ----------------------------------------------------------------

  void set_channel_current(int channel, int codes) {
    channel_current[channel] = codes;
    sense.set_channel_current(channel, codes);
    model.config.chan_step[channel] = codes;
  }

  double expected_level(int rail) const {
    double level = base[rail] + load[rail];
    for (int c = 0; c < 16; ++c) {
      if (((model.config.chmask[rail] >> c) & 1) && ((in.chan_en_req >> c) & 1)) {
        level += channel_current[c];
      }
    }
    return level;
  }

  void notice(int rail, int codes) {
    in.notice    = true;
    in.cmd_rail  = rail;
    in.cmd_value = codes & 0xFFF;
  }

  void load_step(int rail, int codes, bool announced) {
    if (announced) notice(rail, codes);
    sense.add_load_step(rail, tick + 1, codes);
    load[rail] += codes;
  }

  void rail_on(int rail) {
    model.config.on_step[rail] = static_cast<int>(std::lround(expected_level(rail)));
    in.rail_en_req |= 1u << rail;
  }

  // ---- Ticks -----------------------------------------------------------------

  void drive_ports() {
    dut->sense_strobe     = in.strobe;
    dut->sense_rail       = in.rail;
    dut->sense_data       = in.data;
    dut->rail_en_req      = in.rail_en_req;
    dut->chan_en_req      = in.chan_en_req;
    uint64_t delta = 0, on_step = 0, chmask = 0;
    for (int r = 0; r < kRails; ++r) {
      delta |= static_cast<uint64_t>(model.config.delta[r] & 0xFFF) << (12 * r);
      on_step |= static_cast<uint64_t>(model.config.on_step[r] & 0xFFF) << (12 * r);
      chmask |= static_cast<uint64_t>(model.config.chmask[r]) << (16 * r);
    }
    dut->rail_delta   = delta;
    dut->rail_on_step = on_step;
    dut->rail_chmask  = chmask;
    if (model.config.chan_step != packed_steps_) {
      packed_steps_ = model.config.chan_step;
      for (int word = 0; word < 6; ++word) dut->chan_step[word] = 0;
      for (int c = 0; c < 16; ++c) {
        const uint32_t value = packed_steps_[c] & 0xFFF;
        for (int b = 0; b < 12; ++b) {
          const int bit = 12 * c + b;
          if ((value >> b) & 1) dut->chan_step[bit / 32] |= 1u << (bit % 32);
        }
      }
    }
    dut->rail_tol         = model.config.tol;
    dut->rail_holdoff_ms  = model.config.holdoff_ms;
    dut->rail_settle      = model.config.settle;
    dut->rail_mask_time   = model.config.mask_time;
    dut->rail_window      = model.config.window;
    dut->rail_base_shift  = model.config.base_shift;
    dut->cmd_clear_valid  = in.clear;
    dut->cmd_notice_valid = in.notice;
    dut->cmd_rail         = in.cmd_rail;
    dut->cmd_value        = in.cmd_value;
    dut->second_tick      = in.second_tick;
    dut->m_log_ready      = in.log_ready;
  }

  void compare() {
    const sel::Outputs want = model.outputs();
    bool same = dut->rail_en == want.rail_en && dut->chan_en == want.chan_en &&
                dut->latchup_mask == want.latchup_mask && dut->rail_status == want.rail_status &&
                dut->rail_dead_pulse == want.dead_pulse && dut->m_log_valid == want.log_valid &&
                dut->log_drop_pulse == want.log_drop && dut->rail_trips == want.rail_trips;
    if (want.log_valid) same = same && dut->m_log_data == want.log_data;
    if (same) {
      brn::note_check();
      return;
    }
    ++mismatches;
    if (mismatches <= 4) {
      FAIL_CHECK("tick " << tick << ": rail_en " << int(dut->rail_en) << "/" << int(want.rail_en)
                         << " status 0x" << std::hex << dut->rail_status << "/0x" << want.rail_status
                         << " chan_en 0x" << dut->chan_en << "/0x" << want.chan_en << " mask 0x"
                         << dut->latchup_mask << "/0x" << want.latchup_mask << " log "
                         << int(dut->m_log_valid) << ":0x" << dut->m_log_data << "/"
                         << int(want.log_valid) << ":0x" << want.log_data << std::dec << " drop "
                         << int(dut->log_drop_pulse) << "/" << int(want.log_drop) << " dead "
                         << int(dut->rail_dead_pulse) << "/" << int(want.dead_pulse) << " trips 0x"
                         << std::hex << dut->rail_trips << "/0x" << want.rail_trips << std::dec);
    }
    if (mismatches > 20) throw brn::TestAbort();
  }

  void step() {
    const brn::SenseDrive drive = sense.drive(tick, dut->rail_en, dut->chan_en);
    in.strobe    = drive.strobe;
    in.rail      = drive.rail;
    in.data      = drive.data;
    in.log_ready = log_ready_rate >= 1.0 ||
                   std::uniform_real_distribution<double>(0, 1)(brn::rng()) < log_ready_rate;
    drive_ports();
    dut->clk = 0;
    dut->eval();
    compare();
    if (dut->m_log_valid && in.log_ready) logs.push_back(dut->m_log_data);
    if (dut->log_drop_pulse) ++drops;
    if (dut->rail_dead_pulse) ++dead_pulses;
    model.step(in);
    dut->clk = 1;
    dut->eval();
    ++tick;
    watchdog.tick();
    in.clear       = false;
    in.notice      = false;
    in.second_tick = false;
  }

  void run(uint64_t ticks) {
    for (uint64_t i = 0; i < ticks; ++i) step();
  }

  template <typename Pred>
  bool run_until(Pred pred, uint64_t limit) {
    for (uint64_t i = 0; i < limit; ++i) {
      if (pred()) return true;
      step();
    }
    return pred();
  }

  void reset(int cycles) {
    dut->rst_n = 0;
    for (int i = 0; i < cycles; ++i) {
      drive_ports();
      dut->clk = 0;
      dut->eval();
      dut->clk = 1;
      dut->eval();
      ++tick;
    }
    CHECK_EQ(int(dut->rail_en), 0);
    CHECK_EQ(int(dut->chan_en), 0);
    CHECK_EQ(int(dut->m_log_valid), 0);
    CHECK_EQ(dut->rail_status, 0u);
    model.reset();
    dut->rst_n = 1;
  }

  std::array<int, 16> packed_steps_{-1};

  int state(int rail) const { return (dut->rail_status >> (4 * rail)) & 7; }

  int trips(int rail) const { return (dut->rail_trips >> (8 * rail)) & 0xFF; }

  bool wait_state(int rail, int wanted, uint64_t limit) {
    return run_until([&] { return state(rail) == wanted; }, limit);
  }

  // Pulses second ticks on consecutive ticks
  void seconds(int count) {
    for (int i = 0; i < count; ++i) {
      in.second_tick = true;
      step();
    }
  }

  int count_logs(uint32_t code, int rail = -1) const {
    int count = 0;
    for (uint32_t entry : logs) {
      if ((entry >> 24) == code && (rail < 0 || static_cast<int>(entry & 3) == rail)) ++count;
    }
    return count;
  }
};

constexpr uint64_t kOnTicks = 64 * (60 + 16 + 8);
constexpr uint64_t kHoldoffTicks = 64000;

// Latch-up on a rail that is ON, until the rail is off; returns the rail-off
// ticks measured from the first sample that carries the latch-up.
int64_t latch(Bench& bench, int rail, double extra, uint64_t delay = 0) {
  const int index = bench.sense.inject_latchup(rail, bench.tick + delay, extra);
  bench.run_until([&] { return bench.sense.latchup(index).done; }, delay + 2000);
  const brn::Latchup& latchup = bench.sense.latchup(index);
  if (!latchup.done) return -1;
  return static_cast<int64_t>(latchup.rail_off) - static_cast<int64_t>(latchup.first_over);
}

// Channel enables settle first, so RAIL_ON_STEP covers them
void all_on(Bench& bench, uint8_t rails = 0xF) {
  bench.run(10);
  for (int r = 0; r < kRails; ++r) {
    if ((rails >> r) & 1) bench.rail_on(r);
  }
  bench.run(kOnTicks + 300);
  for (int r = 0; r < kRails; ++r) {
    if ((rails >> r) & 1) CHECK_EQ(bench.state(r), int(sel::kOn));
  }
}

// ---- Power-on and normal supervision ------------------------------------------

TEST_CASE(power_on_acquire) {
  Bench bench;
  bench.in.chan_en_req = 0x00FF;
  for (int c = 0; c < 16; ++c) bench.set_channel_current(c, 10 + c);
  bench.run(200);
  bench.rail_on(0);
  bench.rail_on(1);
  bench.run(2);
  CHECK_EQ(bench.state(0), int(sel::kSettle));
  CHECK_EQ(int(bench.dut->rail_en & 3), 3);
  all_on(bench, 0x3);
  CHECK_EQ(bench.state(2), int(sel::kOff));
  bench.run(20000);
  CHECK(bench.logs.empty());
  const int baseline = static_cast<int>(bench.model.rail(0).acc >> 8);
  CHECK_LE(std::abs(baseline - static_cast<int>(bench.expected_level(0))), 3);
  CHECK_EQ(bench.mismatches, 0);
}

TEST_CASE(rail_en_follows_request) {
  Bench bench;
  all_on(bench);
  bench.in.rail_en_req = 0x5;
  bench.step();
  CHECK_EQ(int(bench.dut->rail_en), 0x5);
  CHECK_EQ(bench.state(1), int(sel::kOff));
  bench.in.rail_en_req = 0x0;
  bench.step();
  CHECK_EQ(int(bench.dut->rail_en), 0x0);
  bench.run(2000);
  CHECK(bench.logs.empty());
  CHECK_EQ(bench.mismatches, 0);
}

TEST_CASE(chan_en_latency) {
  Bench bench;
  bench.in.chan_en_req = 0xA5A5;
  bench.step();
  CHECK_EQ(int(bench.dut->chan_en), 0);
  bench.step();
  CHECK_EQ(int(bench.dut->chan_en), 0);
  bench.step();
  CHECK_EQ(int(bench.dut->chan_en), 0xA5A5);
  for (int i = 0; i < 500; ++i) {
    bench.in.chan_en_req = static_cast<uint16_t>(brn::rng()());
    bench.step();
  }
  CHECK_EQ(bench.mismatches, 0);
}

// rst_n low for exactly one rising edge while every rail is ON and channels are
// enabled. The enables return three ticks after the reset, and the rails power up again.
TEST_CASE(one_tick_reset_with_rails_on) {
  Bench bench;
  bench.in.chan_en_req = 0x5AF0;
  for (int c = 0; c < 16; ++c) bench.set_channel_current(c, 12);
  all_on(bench);
  bench.run(500);
  REQUIRE(bench.dut->chan_en == 0x5AF0);

  for (int r = 0; r < kRails; ++r) {
    bench.model.config.on_step[r] = static_cast<int>(bench.base[r] + bench.load[r]);
  }
  bench.reset(1);
  bench.step();
  CHECK_EQ(int(bench.dut->rail_en), 0xF);
  CHECK_EQ(int(bench.dut->chan_en), 0);
  bench.step();
  CHECK_EQ(int(bench.dut->chan_en), 0);
  bench.step();
  CHECK_EQ(int(bench.dut->chan_en), 0x5AF0);
  bench.run(kOnTicks + 500);
  for (int r = 0; r < kRails; ++r) CHECK_EQ(bench.state(r), int(sel::kOn));
  CHECK(bench.logs.empty());
  CHECK_EQ(bench.mismatches, 0);
}

// ---- Latch-ups ------------------------------------------------------------------

TEST_CASE(latchup_trip_and_repower) {
  Bench bench;
  all_on(bench);
  const int64_t off = latch(bench, 2, 900);
  CHECK_GE(off, 0);
  CHECK_LE(off, 132);
  CHECK_EQ(bench.state(2), int(sel::kHoldoff));
  bench.run(10);
  REQUIRE(bench.count_logs(sel::kLogTrip, 2) == 1);
  const uint32_t entry = bench.logs.front();
  CHECK_GT(static_cast<int>((entry >> 12) & 0xFFF), 800 + 900 - 20);
  CHECK(bench.wait_state(2, sel::kSettle, kHoldoffTicks + 10));
  CHECK(bench.wait_state(2, sel::kOn, kOnTicks));
  bench.run(100);
  CHECK_EQ(bench.count_logs(sel::kLogRepower, 2), 1);
  CHECK_EQ(int(bench.dut->rail_en), 0xF);
  CHECK_EQ(bench.mismatches, 0);
}

TEST_CASE(latchup_in_settle_and_acquire) {
  Bench bench;
  all_on(bench, 0x1);
  // Large latch-up right at the repower: trips in SETTLE above the masked limit
  latch(bench, 0, 900);
  REQUIRE(bench.wait_state(0, sel::kSettle, kHoldoffTicks + 10));
  const int64_t off = latch(bench, 0, 600);
  CHECK_GE(off, 0);
  CHECK_LE(off, 132);
  bench.run(10);
  CHECK_EQ(bench.count_logs(sel::kLogTrip, 0), 2);
  // Small latch-up at the next repower stays under the masked limit, so the
  // acquisition refuses it
  REQUIRE(bench.wait_state(0, sel::kSettle, kHoldoffTicks + 10));
  const int index = bench.sense.inject_latchup(0, bench.tick, 120);
  // That is the third trip inside the window, so the rail is off for good
  REQUIRE(bench.wait_state(0, sel::kDead, kOnTicks));
  bench.run(10);
  CHECK(bench.sense.latchup(index).done);
  CHECK_EQ(bench.count_logs(sel::kLogAcquireFail, 0), 1);
  CHECK_EQ(bench.count_logs(sel::kLogPermOff, 0), 1);
  CHECK_EQ(bench.count_logs(sel::kLogTrip, 0), 2);
  CHECK_EQ(bench.mismatches, 0);
}

TEST_CASE(small_step_latchup) {
  Bench bench;
  bench.base[1] = 1000 - 20 * 0;
  bench.sense.set_base(1, 1000);
  bench.model.config.delta[1] = 100;
  bench.model.config.mask_time = 500;
  bench.set_channel_current(6, 20);
  all_on(bench, 0x2);
  CHECK_EQ(static_cast<int>(bench.model.rail(1).acc >> 8) / 10, 100);
  bench.in.chan_en_req |= 1u << 6;
  bench.run(300);
  REQUIRE(bench.model.rail(1).masked);
  const int64_t off = latch(bench, 1, 600);
  CHECK_GE(off, 0);
  CHECK_LE(off, 132);
  bench.run(10);
  CHECK_EQ(bench.count_logs(sel::kLogTrip, 1), 1);
  CHECK_EQ(bench.mismatches, 0);
}

TEST_CASE(latchup_after_notice_window) {
  Bench bench;
  all_on(bench, 0x8);
  bench.load_step(3, 150, true);
  bench.run(64 * 10);
  REQUIRE(bench.model.rail(3).masked);
  // Under the masked limit: the acquisition after the window must refuse it
  bench.sense.inject_latchup(3, bench.tick, 90);
  REQUIRE(bench.wait_state(3, sel::kHoldoff, 64 * 200));
  bench.run(10);
  CHECK_EQ(bench.count_logs(sel::kLogAcquireFail, 3), 1);
  CHECK_EQ(bench.mismatches, 0);
}

TEST_CASE(trip_beats_rail_en_write) {
  Bench bench;
  all_on(bench, 0x1);
  bench.sense.inject_latchup(0, bench.tick, 900);
  // RAIL_EN cleared in the tick the third sample is judged, then set again
  REQUIRE(bench.run_until(
      [&] { return bench.in.strobe && bench.in.rail == 0 && bench.model.rail(0).over == 2; }, 1000));
  bench.step();
  bench.in.rail_en_req = 0;
  bench.step();
  bench.in.rail_en_req = 1;
  bench.run(4);
  CHECK_EQ(int(bench.dut->rail_en & 1), 0);
  CHECK_EQ(bench.state(0), int(sel::kHoldoff));
  bench.run(10);
  CHECK_EQ(bench.count_logs(sel::kLogTrip, 0), 1);
  CHECK(bench.wait_state(0, sel::kOn, kHoldoffTicks + kOnTicks + 200));
  CHECK_EQ(bench.count_logs(sel::kLogRepower, 0), 1);
  CHECK_EQ(bench.mismatches, 0);
}

// RAIL_EN cleared for good in the tick the third over-threshold sample is judged: the
// trip wins, and the hold-off ends in OFF
TEST_CASE(trip_meets_rail_en_clear) {
  Bench bench;
  all_on(bench, 0x1);
  bench.sense.inject_latchup(0, bench.tick, 900);
  // The strobe of the third sample has just been clocked, so the next tick judges it
  REQUIRE(bench.run_until(
      [&] { return bench.in.strobe && bench.in.rail == 0 && bench.model.rail(0).over == 2; }, 1000));
  bench.in.rail_en_req = 0;
  bench.run(4);
  CHECK_EQ(int(bench.dut->rail_en & 1), 0);
  CHECK_EQ(bench.state(0), int(sel::kHoldoff));
  bench.run(10);
  CHECK_EQ(bench.count_logs(sel::kLogTrip, 0), 1);
  CHECK(bench.wait_state(0, sel::kOff, kHoldoffTicks + 10));
  bench.run(kOnTicks);
  CHECK_EQ(bench.state(0), int(sel::kOff));
  CHECK_EQ(bench.count_logs(sel::kLogRepower, 0), 0);
  CHECK_EQ(bench.mismatches, 0);
}

// RAIL_EN cleared during the hold-off: the hold-off ends in OFF without a re-power,
// and a later RAIL_EN starts the rail from OFF
TEST_CASE(holdoff_ends_off_without_request) {
  Bench bench;
  all_on(bench, 0x2);
  const int64_t off = latch(bench, 1, 900);
  CHECK_GE(off, 0);
  REQUIRE(bench.state(1) == int(sel::kHoldoff));
  bench.run(1000);
  bench.in.rail_en_req &= ~0x2u;
  bench.run(100);
  CHECK_EQ(bench.state(1), int(sel::kHoldoff));
  CHECK(bench.wait_state(1, sel::kOff, kHoldoffTicks + 10));
  bench.run(kOnTicks);
  CHECK_EQ(bench.state(1), int(sel::kOff));
  CHECK_EQ(int(bench.dut->rail_en & 2), 0);
  CHECK_EQ(bench.count_logs(sel::kLogTrip, 1), 1);
  CHECK_EQ(bench.count_logs(sel::kLogRepower, 1), 0);
  bench.rail_on(1);
  bench.run(2);
  CHECK_EQ(bench.state(1), int(sel::kSettle));
  CHECK(bench.wait_state(1, sel::kOn, kOnTicks + 200));
  CHECK_EQ(bench.mismatches, 0);
}

TEST_CASE(commanded_steps_no_false_trip) {
  Bench bench(60000000);
  bench.sense.set_noise(2.0);
  for (int c = 0; c < 16; ++c) bench.set_channel_current(c, 5 + (brn::rng()() % 120));
  bench.in.chan_en_req = static_cast<uint16_t>(brn::rng()());
  all_on(bench);
  std::uniform_int_distribution<int> gap(300, 6000);
  int actions = 0;
  while (bench.tick < 2500000) {
    bench.run(gap(brn::rng()));
    const int kind = brn::rng()() % 10;
    const int rail = brn::rng()() % kRails;
    if (kind < 5) {
      bench.in.chan_en_req ^= static_cast<uint16_t>(1u << (brn::rng()() % 16));
    } else if (kind < 6) {
      bench.in.chan_en_req ^= static_cast<uint16_t>(brn::rng()());
    } else if (kind < 8) {
      const int codes = static_cast<int>(brn::rng()() % 401) - 200;
      if (bench.expected_level(rail) + codes > 300 && bench.expected_level(rail) + codes < 3000) {
        bench.load_step(rail, codes, true);
      }
    } else if (kind < 9) {
      bench.in.rail_en_req &= static_cast<uint8_t>(~(1u << rail));
      bench.run(200);
      bench.rail_on(rail);
    } else {
      bench.in.second_tick = true;
    }
    ++actions;
  }
  bench.run(kOnTicks + 64 * 60 + 1000);
  CHECK_GT(actions, 600);
  CHECK_EQ(bench.count_logs(sel::kLogTrip), 0);
  CHECK_EQ(bench.count_logs(sel::kLogAcquireFail), 0);
  CHECK(bench.logs.empty());
  for (int r = 0; r < kRails; ++r) CHECK_EQ(bench.state(r), int(sel::kOn));
  CHECK_EQ(bench.mismatches, 0);
  std::printf("  %d commanded steps over %llu ticks, %zu log entries\n", actions,
              static_cast<unsigned long long>(bench.tick), bench.logs.size());
}

// ---- Trip count ------------------------------------------------------------------

#define SEL_TRIPS_COPIES(index)                                                          \
  std::array<CData*, 3> {                                                                \
    &root->brn_sel__DOT__g_rail__BRA__##index##__KET____DOT__u_trips__DOT__copy_a_reg,   \
        &root->brn_sel__DOT__g_rail__BRA__##index##__KET____DOT__u_trips__DOT__copy_b_reg, \
        &root->brn_sel__DOT__g_rail__BRA__##index##__KET____DOT__u_trips__DOT__copy_c_reg  \
  }

// Trip count of a rail in every copy of its register and in the model
void preset_trips(Bench& bench, int rail, int count) {
  auto* root = bench.dut->rootp;
  const std::array<std::array<CData*, 3>, kRails> copies{
      SEL_TRIPS_COPIES(0), SEL_TRIPS_COPIES(1), SEL_TRIPS_COPIES(2), SEL_TRIPS_COPIES(3)};
  for (CData* copy : copies[rail]) *copy = static_cast<CData>(count);
  bench.model.rail_mut(rail).trips = count;
}

// A notice of a load that never comes leaves the mean 3 x RAIL_TOL under R, so the
// acquisition after the window is refused. The notice is withdrawn in the hold-off
// and the rail comes back ON.
void refuse_acquisition(Bench& bench, int rail) {
  const int step = 3 * bench.model.config.tol;
  bench.notice(rail, step);
  REQUIRE(bench.wait_state(rail, sel::kHoldoff, kOnTicks));
  CHECK_EQ(int((bench.dut->rail_en >> rail) & 1), 0);
  bench.seconds(1);
  bench.notice(rail, -step);
  bench.step();
}

TEST_CASE(trip_count_both_causes) {
  constexpr int kRail = 2;
  Bench bench;
  bench.model.config.window = 1;
  all_on(bench, 1u << kRail);
  CHECK_EQ(bench.dut->rail_trips, 0u);

  // Refused acquisition
  refuse_acquisition(bench, kRail);
  bench.run(10);
  CHECK_EQ(bench.count_logs(sel::kLogAcquireFail, kRail), 1);
  CHECK_EQ(bench.count_logs(sel::kLogTrip, kRail), 0);
  CHECK_EQ(bench.dut->rail_trips, 1u << (8 * kRail));
  REQUIRE(bench.wait_state(kRail, sel::kOn, kHoldoffTicks + kOnTicks + 200));

  // Over-threshold trip
  CHECK_GE(latch(bench, kRail, 900), 0);
  bench.run(10);
  CHECK_EQ(bench.count_logs(sel::kLogTrip, kRail), 1);
  CHECK_EQ(bench.dut->rail_trips, 2u << (8 * kRail));
  bench.seconds(1);
  REQUIRE(bench.wait_state(kRail, sel::kOn, kHoldoffTicks + kOnTicks + 200));

  // Saturation at 255, one trip of each cause
  preset_trips(bench, kRail, 254);
  refuse_acquisition(bench, kRail);
  CHECK_EQ(bench.trips(kRail), 255);
  REQUIRE(bench.wait_state(kRail, sel::kOn, kHoldoffTicks + kOnTicks + 200));
  CHECK_GE(latch(bench, kRail, 900), 0);
  bench.run(10);
  CHECK_EQ(bench.trips(kRail), 255);
  CHECK_EQ(bench.dut->rail_trips, 255u << (8 * kRail));
  CHECK_EQ(bench.count_logs(sel::kLogAcquireFail, kRail), 2);
  CHECK_EQ(bench.count_logs(sel::kLogTrip, kRail), 2);
  CHECK_EQ(bench.count_logs(sel::kLogPermOff), 0);
  CHECK_EQ(bench.mismatches, 0);
}

// RAIL_EN cleared in the tick the refused mean is judged: the trip wins and counts,
// and the hold-off ends in OFF
TEST_CASE(refused_acquisition_meets_rail_en_clear) {
  constexpr int kRail = 1;
  Bench bench;
  all_on(bench, 1u << kRail);
  bench.notice(kRail, 3 * bench.model.config.tol);
  // The strobe of the 16th sample has just been clocked, so the next tick judges it
  REQUIRE(bench.run_until(
      [&] {
        const sel::Rail& rail = bench.model.rail(kRail);
        return bench.in.strobe && bench.in.rail == kRail && rail.state == sel::kAcquire &&
               rail.acq_count == 15;
      },
      kOnTicks));
  bench.in.rail_en_req &= ~(1u << kRail);
  bench.run(4);
  CHECK_EQ(int((bench.dut->rail_en >> kRail) & 1), 0);
  CHECK_EQ(bench.state(kRail), int(sel::kHoldoff));
  bench.run(10);
  CHECK_EQ(bench.count_logs(sel::kLogAcquireFail, kRail), 1);
  CHECK_EQ(bench.trips(kRail), 1);
  CHECK(bench.wait_state(kRail, sel::kOff, kHoldoffTicks + 10));
  CHECK_EQ(bench.count_logs(sel::kLogRepower, kRail), 0);
  CHECK_EQ(bench.trips(kRail), 1);
  CHECK_EQ(bench.mismatches, 0);
}

// ---- Trip window, permanent off and clear ---------------------------------------

// Trips the rail once; the second ticks come while the rail re-powers.
int trip_once(Bench& bench, int rail, int seconds_after) {
  latch(bench, rail, 800);
  const int state = bench.state(rail);
  bench.seconds(seconds_after);
  if (state == sel::kHoldoff) {
    bench.wait_state(rail, sel::kOn, kHoldoffTicks + kOnTicks + 500);
  }
  return state;
}

TEST_CASE(trip_window_edge) {
  Bench bench;
  bench.model.config.window = 10;
  all_on(bench, 0x1);
  // Trips separated by 4 + 6 = 10 second ticks: not inside the window
  CHECK_EQ(trip_once(bench, 0, 4), int(sel::kHoldoff));
  CHECK_EQ(trip_once(bench, 0, 6), int(sel::kHoldoff));
  CHECK_EQ(trip_once(bench, 0, 3), int(sel::kHoldoff));
  // Now 6 + 3 = 9 second ticks since the trip before last: third inside
  CHECK_EQ(trip_once(bench, 0, 0), int(sel::kDead));
  bench.run(10);
  CHECK_EQ(bench.count_logs(sel::kLogPermOff, 0), 1);
  CHECK_EQ(bench.dead_pulses, 1);
  CHECK_EQ(bench.mismatches, 0);
}

TEST_CASE(trip_window_long_intervals) {
  // Trips 69 s apart, past a local tick rollover, with a 60 s window
  Bench bench;
  bench.model.config.window = 60;
  all_on(bench, 0x4);
  for (int i = 0; i < 5; ++i) CHECK_EQ(trip_once(bench, 2, 69), int(sel::kHoldoff));
  // Saturated ages never count
  bench.seconds(400);
  CHECK_EQ(trip_once(bench, 2, 0), int(sel::kHoldoff));
  CHECK_EQ(trip_once(bench, 2, 0), int(sel::kHoldoff));
  CHECK_EQ(trip_once(bench, 2, 0), int(sel::kDead));
  CHECK_EQ(bench.mismatches, 0);
}

TEST_CASE(perm_off_and_clear) {
  Bench bench;
  // Channel 12 is shared by rails 2 and 3
  bench.model.config.chmask[2] = 0x3000;
  bench.model.config.chmask[3] = 0xD000;
  all_on(bench, 0xC);
  for (int i = 0; i < 3; ++i) trip_once(bench, 2, 0);
  CHECK_EQ(bench.state(2), int(sel::kDead));
  CHECK_EQ(int(bench.dut->latchup_mask), 0x3000);
  for (int i = 0; i < 3; ++i) trip_once(bench, 3, 0);
  CHECK_EQ(int(bench.dut->latchup_mask), 0xF000);
  CHECK_EQ(bench.dut->rail_status >> 16, 0xCu);
  CHECK_EQ(int(bench.dut->rail_en), 0);
  bench.run(kHoldoffTicks + 100);
  CHECK_EQ(bench.state(2), int(sel::kDead));
  bench.in.clear    = true;
  bench.in.cmd_rail = 2;
  bench.step();
  CHECK_EQ(bench.state(2), int(sel::kOff));
  CHECK_EQ(int(bench.dut->latchup_mask), 0xD000);
  bench.run(2);
  CHECK_EQ(bench.state(2), int(sel::kSettle));
  bench.run(kOnTicks + 200);
  CHECK_EQ(bench.state(2), int(sel::kOn));
  CHECK_EQ(bench.count_logs(sel::kLogCleared, 2), 1);
  CHECK_EQ(bench.count_logs(sel::kLogPermOff), 2);
  CHECK_EQ(bench.dead_pulses, 2);
  // A clear of a rail that is not dead does nothing
  bench.in.clear    = true;
  bench.in.cmd_rail = 2;
  bench.run(100);
  CHECK_EQ(bench.count_logs(sel::kLogCleared, 2), 1);
  CHECK_EQ(bench.mismatches, 0);
}

// ---- Log backpressure -------------------------------------------------------------

TEST_CASE(log_backpressure_and_drop) {
  Bench bench;
  bench.model.config.window = 1;
  all_on(bench);
  bench.log_ready_rate = 0.0;
  for (int round = 0; round < 2; ++round) {
    for (int r = 0; r < kRails; ++r) bench.sense.inject_latchup(r, bench.tick + 64 * r, 700);
    bench.run(64 * 8);
    bench.seconds(2);
    bench.run(kHoldoffTicks + kOnTicks + 500);
  }
  // One entry waits in the output register, so the second round keeps one
  // trip of rail 0 and drops the three others and every repower
  CHECK_EQ(bench.drops, 7);
  bench.log_ready_rate = 0.3;
  bench.run(2000);
  CHECK_EQ(bench.count_logs(sel::kLogTrip), 5);
  CHECK_EQ(bench.count_logs(sel::kLogRepower), 4);
  CHECK_EQ(bench.mismatches, 0);
}

// ---- Upsets and recovery ------------------------------------------------------------

template <typename T>
void flip_bit(T& value, int bit) {
  value ^= static_cast<T>(T(1) << bit);
}

template <std::size_t N>
void flip_bit(VlWide<N>& value, int bit) {
  value[bit / 32] ^= 1u << (bit % 32);
}

struct TmrRef {
  std::string name;
  int width;
  std::function<void(int copy, int bit)> flip;
};

#define SEL_RAIL_TMR(index)                                                         \
  TmrRef {                                                                          \
    "rail" #index, 112, [&bench](int copy, int bit) {                               \
      auto* rail = bench.dut->rootp->__PVT__brn_sel__DOT__g_rail__BRA__##index##__KET____DOT__u_rail; \
      if (copy == 0) flip_bit(rail->u_state__DOT__copy_a_reg, bit);                 \
      if (copy == 1) flip_bit(rail->u_state__DOT__copy_b_reg, bit);                 \
      if (copy == 2) flip_bit(rail->u_state__DOT__copy_c_reg, bit);                 \
    }                                                                               \
  }

#define SEL_TMR(path, width)                                                        \
  TmrRef {                                                                          \
    #path, width, [&bench](int copy, int bit) {                                     \
      auto* root = bench.dut->rootp;                                                \
      if (copy == 0) flip_bit(root->path##__DOT__copy_a_reg, bit);                  \
      if (copy == 1) flip_bit(root->path##__DOT__copy_b_reg, bit);                  \
      if (copy == 2) flip_bit(root->path##__DOT__copy_c_reg, bit);                  \
    }                                                                               \
  }

std::vector<TmrRef> tmr_registers(Bench& bench) {
  return {
      SEL_TMR(brn_sel__DOT__u_sample, 15),
      SEL_TMR(brn_sel__DOT__u_dead_pulse, 1),
      SEL_TMR(brn_sel__DOT__u_steps__DOT__u_seen, 16),
      SEL_TMR(brn_sel__DOT__u_steps__DOT__u_delta, 276),
      SEL_TMR(brn_sel__DOT__u_steps__DOT__u_stage, 132),
      SEL_TMR(brn_sel__DOT__u_steps__DOT__u_chan_hold, 16),
      SEL_TMR(brn_sel__DOT__u_steps__DOT__u_chan_en, 16),
      SEL_TMR(brn_sel__DOT__u_log__DOT__u_state, 153),
      SEL_TMR(brn_sel__DOT__u_log__DOT__u_log_drop__DOT__g_tmr__DOT__u_drop_pending, 6),
      SEL_TMR(brn_sel__DOT__g_rail__BRA__0__KET____DOT__u_trips, 8),
      SEL_TMR(brn_sel__DOT__g_rail__BRA__1__KET____DOT__u_trips, 8),
      SEL_TMR(brn_sel__DOT__g_rail__BRA__2__KET____DOT__u_trips, 8),
      SEL_TMR(brn_sel__DOT__g_rail__BRA__3__KET____DOT__u_trips, 8),
      SEL_RAIL_TMR(0),
      SEL_RAIL_TMR(1),
      SEL_RAIL_TMR(2),
      SEL_RAIL_TMR(3),
  };
}

TEST_CASE(tmr_single_upsets) {
  Bench bench;
  bench.model.config.window = 1;
  for (int c = 0; c < 16; ++c) bench.set_channel_current(c, 20);
  all_on(bench);
  const std::vector<TmrRef> registers = tmr_registers(bench);
  std::array<int, 3> per_copy{};
  int flips = 0;
  while (bench.tick < 1000000) {
    bench.run(50 + brn::rng()() % 400);
    const TmrRef& reg = registers[brn::rng()() % registers.size()];
    const int copy = static_cast<int>(brn::rng()() % 3);
    reg.flip(copy, static_cast<int>(brn::rng()() % reg.width));
    ++per_copy[copy];
    ++flips;
    const int action = brn::rng()() % 40;
    if (action == 0) bench.sense.inject_latchup(brn::rng()() % kRails, bench.tick + 100, 700);
    if (action == 1) bench.in.chan_en_req ^= static_cast<uint16_t>(1u << (brn::rng()() % 16));
    if (action == 2) bench.in.second_tick = true;
  }
  CHECK_GT(flips, 3000);
  CHECK_GT(per_copy[0], 800);
  CHECK_GT(per_copy[1], 800);
  CHECK_GT(per_copy[2], 800);
  CHECK_GT(bench.count_logs(sel::kLogTrip), 3);
  CHECK_EQ(bench.mismatches, 0);
}

TEST_CASE(illegal_state_recovers) {
  Bench bench;
  all_on(bench, 0x1);
  auto* rail = bench.dut->rootp->__PVT__brn_sel__DOT__g_rail__BRA__1__KET____DOT__u_rail;
  auto& copies_a = rail->u_state__DOT__copy_a_reg;
  auto& copies_b = rail->u_state__DOT__copy_b_reg;
  auto& copies_c = rail->u_state__DOT__copy_c_reg;
  // State field at bits 110:108, set to 7 in every copy
  for (int bit = 108; bit <= 110; ++bit) {
    copies_a[bit / 32] |= 1u << (bit % 32);
    copies_b[bit / 32] |= 1u << (bit % 32);
    copies_c[bit / 32] |= 1u << (bit % 32);
  }
  bench.model.rail_mut(1).state = 7;
  bench.step();
  CHECK_EQ(bench.state(1), int(sel::kOff));
  bench.run(10);
  REQUIRE(bench.logs.size() == 1u);
  CHECK_EQ(bench.logs[0], (sel::kLogFsmRecover << 24) | (1u << 8) | sel::kUnitCode);
  CHECK_EQ(bench.state(0), int(sel::kOn));
  CHECK_EQ(bench.mismatches, 0);
}

// Illegal state in every copy of the rail's state field (bits 110:108) and in the model
void force_illegal(Bench& bench, int index) {
  auto* root = bench.dut->rootp;
  auto* rail = index == 0   ? root->__PVT__brn_sel__DOT__g_rail__BRA__0__KET____DOT__u_rail
               : index == 1 ? root->__PVT__brn_sel__DOT__g_rail__BRA__1__KET____DOT__u_rail
               : index == 2 ? root->__PVT__brn_sel__DOT__g_rail__BRA__2__KET____DOT__u_rail
                            : root->__PVT__brn_sel__DOT__g_rail__BRA__3__KET____DOT__u_rail;
  for (int bit = 108; bit <= 110; ++bit) {
    rail->u_state__DOT__copy_a_reg[bit / 32] |= 1u << (bit % 32);
    rail->u_state__DOT__copy_b_reg[bit / 32] |= 1u << (bit % 32);
    rail->u_state__DOT__copy_c_reg[bit / 32] |= 1u << (bit % 32);
  }
  bench.model.rail_mut(index).state = 7;
}

// Recoveries of rails 2 and 3 in one tick, while both still have an entry pending
// behind a stalled port, lose two entries in that tick. The forced rails are off, so
// that rail_en never meets an illegal state.
TEST_CASE(log_drops_same_tick) {
  Bench bench;
  all_on(bench, 0x1);
  bench.log_ready_rate = 0.0;
  for (int r = 1; r < kRails; ++r) force_illegal(bench, r);
  bench.run(10);
  REQUIRE(bench.dut->m_log_valid == 1);
  CHECK_EQ(bench.drops, 0);
  force_illegal(bench, 2);
  force_illegal(bench, 3);
  bench.run(10);
  CHECK_EQ(bench.drops, 2);
  bench.log_ready_rate = 1.0;
  bench.run(20);
  REQUIRE(bench.logs.size() == 3u);
  for (int r = 1; r < kRails; ++r)
    CHECK_EQ(bench.logs[r - 1], (sel::kLogFsmRecover << 24) | (uint32_t(r) << 8) | sel::kUnitCode);
  CHECK_EQ(bench.drops, 2);
  CHECK_EQ(bench.mismatches, 0);
}

TEST_CASE(reset_mid_traffic) {
  Bench bench;
  for (int c = 0; c < 16; ++c) bench.set_channel_current(c, 15);
  bench.in.chan_en_req = 0xFFFF;
  all_on(bench);
  bench.sense.inject_latchup(1, bench.tick, 800);
  bench.run(64 * 3 + 1);
  bench.load_step(2, 100, true);
  bench.run(3);
  // The channel enables return after reset as a step inside SETTLE, so
  // RAIL_ON_STEP holds the rail alone
  for (int r = 0; r < kRails; ++r) {
    bench.model.config.on_step[r] = static_cast<int>(bench.base[r] + bench.load[r]);
  }
  bench.reset(3);
  // Requests stay high, so the first tick after reset turns the rails on
  bench.step();
  CHECK_EQ(int(bench.dut->rail_en), 0xF);
  CHECK_EQ(bench.state(0), int(sel::kSettle));
  bench.run(kOnTicks + 500);
  for (int r = 0; r < kRails; ++r) CHECK_EQ(bench.state(r), int(sel::kOn));
  CHECK_EQ(bench.mismatches, 0);
}

// ---- Rail-off figure --------------------------------------------------------------------

TEST_CASE(railoff_measure) {
  Bench bench;
  bench.model.config.window = 1;
  bench.model.config.settle = 20;
  all_on(bench);
  std::uniform_int_distribution<int> extra(300, 2500);
  std::uniform_int_distribution<int> phase(0, 63);
  int64_t worst = 0;
  int count = 0;
  while (count < 120) {
    std::array<int, kRails> index{};
    for (int r = 0; r < kRails; ++r) {
      index[r] = bench.sense.inject_latchup(r, bench.tick + phase(brn::rng()) + 64 * r, extra(brn::rng()));
    }
    bench.run(64 * 10);
    for (int r = 0; r < kRails; ++r) {
      const brn::Latchup& latchup = bench.sense.latchup(index[r]);
      if (!latchup.done) {
        FAIL_CHECK("latch-up on rail " << r << " did not turn the rail off");
        continue;
      }
      worst = std::max<int64_t>(worst, static_cast<int64_t>(latchup.rail_off - latchup.first_over));
      ++count;
    }
    bench.seconds(1);
    bench.run(kHoldoffTicks + 64 * (20 + 16 + 4));
  }
  std::printf("  rail-off worst %lld ticks over %d latch-ups (limit 320, specified 132)\n",
              static_cast<long long>(worst), count);
  CHECK_LE(worst, 132);
  CHECK_EQ(bench.mismatches, 0);
}

}  // namespace

int main(int argc, char** argv) { return brn::run(argc, argv); }
