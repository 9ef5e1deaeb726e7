// ============================================================================
// tb_sys.cpp : system unit testbench
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <set>
#include <vector>

#include "sys_bench.h"

using sysbench::Bench;
using sysbench::BusOpPtr;
using sysmodel::Access;
using sysmodel::Inputs;
using sysmodel::Record;
using sysmodel::Outputs;
using sysmodel::RegSpec;
using sysmodel::register_map;

namespace {

constexpr uint32_t kE = 64000000u;
constexpr uint8_t kOkay = 0;
constexpr uint8_t kSlverr = 2;

// ---- Helpers -----------------------------------------------------------------------

uint32_t random_word() { return static_cast<uint32_t>(brn::rng()()); }

uint32_t random_below(uint32_t limit) { return static_cast<uint32_t>(brn::rng()() % limit); }

bool chance(double rate) { return std::uniform_real_distribution<double>(0.0, 1.0)(brn::rng()) < rate; }

// Drives pps high for a few ticks starting at the given sample ticks
struct PpsPlan {
  std::set<uint64_t> rise;
  int width = 3;
  uint64_t high_until = 0;
  void drive(Bench& bench) {
    const uint64_t now = bench.tick();
    if (rise.count(now)) high_until = now + width;
    bench.in().pps = now < high_until;
  }
};

// Log entries seen on m_log, with the tick they were taken
struct LogEntry {
  uint64_t tick;
  uint8_t code;
  uint32_t arg;
};

struct LogSink {
  std::vector<LogEntry> entries;
  void observe(Bench& bench, const Outputs& got) {
    if (got.m_log_valid && bench.in().m_log_ready)
      entries.push_back({bench.tick(), static_cast<uint8_t>(got.m_log_data >> 24), got.m_log_data & 0xFFFFFF});
  }
  std::vector<LogEntry> with_code(uint8_t code) const {
    std::vector<LogEntry> found;
    for (const LogEntry& entry : entries)
      if (entry.code == code) found.push_back(entry);
    return found;
  }
};

// Keeps one value of every range-checked register inside the range
uint32_t legal_value(const RegSpec& reg) {
  if (reg.high != 0) return reg.low + random_below(reg.high - reg.low + 1);
  return random_word();
}

// Random environment of the other units, following their handshake rules
struct RandomEnv {
  double pps_rate = 1.0 / 300.0;
  double activate_rate = 1.0 / 20000.0;
  double free_toggle_rate = 1.0 / 500.0;
  bool activation_open = false;
  uint64_t pps_high_until = 0;

  void drive(Bench& bench) {
    Inputs& in = bench.in();
    const uint64_t now = bench.tick();
    if (now >= pps_high_until && chance(pps_rate)) pps_high_until = now + 1 + random_below(6);
    in.pps = now < pps_high_until;

    // Configuration engine
    in.rec_wr_valid = chance(0.002);
    in.rec_wr_bank = chance(0.5);
    in.rec_wr_source = random_below(4);
    in.rec_wr_version = random_word() & 0xFFFF;
    in.rec_wr_intact = chance(0.5);
    in.rec_wr_bad = chance(0.2);
    if (activation_open && bench.last().activate_ready) {
      activation_open = false;
      in.activate_valid = false;
    } else if (!activation_open && chance(activate_rate)) {
      activation_open = true;
      in.activate_valid = true;
      in.activate_bank = chance(0.5);
      in.activate_safe = chance(0.3);
    }
    in.swap_set_valid = chance(0.001);
    in.swap_clear_valid = chance(0.0005);
    if (chance(0.001)) in.cfg_busy = !in.cfg_busy;
    if (chance(0.001)) in.boot_status = random_word() & 0x3FF;
    in.boot_done_pulse = chance(0.0005);

    // Other units
    if (chance(free_toggle_rate)) in.half_free ^= 1u << random_below(2);
    if (chance(0.01)) in.half_free |= 1u << random_below(2);
    in.classifier_paused = chance(0.5) ? in.classifier_paused : chance(0.1);
    in.weight_ue_pulse = chance(0.0005);
    in.hist_sent_pulse = chance(0.0005);
    in.hdr_parity = chance(0.5);
    if (chance(0.0005)) in.scrub_status = random_word();
    if (chance(0.0005)) in.latchup_mask = random_word() & 0xFFFF;
    if (chance(0.001)) in.rail_status = random_word() & 0x000F5555u;
    if (chance(0.001)) in.rail_status = 0x00055555u;
    in.rail_dead_pulse = chance(0.0005);
    in.m_log_ready = chance(0.7);
    in.log_drop_pulse = chance(0.001) ? random_below(64) : 0;
    in.gate_request = random_below(64);
    in.sram_select = random_below(16);

    // Scrub, upload and telemetry ports
    if (chance(0.0005)) in.mem_err_counts[random_below(11)] = random_word();
    if (chance(0.0005)) in.scrub_pass_ticks = random_word();
    if (chance(0.0005)) in.scrub_passes = random_word();
    in.scrub_slow_pulse = chance(0.0005);
    in.upl_cmd_accept = chance(0.5);
    if (chance(0.0005)) in.upload_status = random_word();
    if (chance(0.0005)) in.flash_crc = random_word();
    if (chance(0.001)) in.upload_busy = !in.upload_busy;
    in.upload_done_pulse = chance(0.0005);
    in.raw_cnt_valid = chance(0.01);
    in.raw_cnt_sent = chance(0.5);
    in.hk_skip_pulse = chance(0.001);
    if (chance(0.001)) in.queue_high_water = random_below(17);
    if (chance(0.001)) in.slot_high_water = random_below(17);
    if (chance(0.001)) in.rail_current[random_below(4)] = random_below(4096);
    if (chance(0.001)) in.rail_baseline[random_below(4)] = random_below(4096);
    if (chance(0.0005)) in.rail_trips = random_word();
  }
};

// Random bus traffic: keeps a write and a read queued, mostly to mapped registers
struct RandomTraffic {
  double rate = 0.05;
  void drive(Bench& bench) {
    if (!bench.bus_idle() || !chance(rate)) return;
    const auto& map = register_map();
    const RegSpec& reg = map[random_below(map.size())];
    uint32_t addr = reg.addr;
    if (chance(0.05)) addr = 0x108 + 4 * random_below((0x1000 - 0x108) / 4);
    if (chance(0.05)) addr |= random_below(4);
    if (chance(0.5)) {
      uint32_t data = chance(0.8) ? legal_value(reg) : random_word();
      if (reg.addr == sysmodel::kPeriodLen && chance(0.8)) data = 1 + random_below(3);
      if (reg.addr == sysmodel::kPpsTol && chance(0.8)) data = 1 + random_below(200);
      if (reg.addr == sysmodel::kWdogLimit && chance(0.8)) data = 1 + random_below(4);
      if (reg.addr == sysmodel::kCommand) {
        static const uint8_t opcodes[] = {0x01, 0x10, 0x11, 0x00, 0x12, 0x20, 0x21, 0x22, 0x23, 0x24};
        data = opcodes[random_below(10)] | (random_below(6) << 8) | (random_word() & 0xFFFF0000u);
      }
      const uint8_t strb = chance(0.95) ? 0xF : random_below(16);
      bench.queue_write(addr, data, strb);
    } else {
      bench.queue_read(addr);
    }
  }
};

void expect_okay(uint8_t resp, const char* what) {
  if (resp != kOkay) FAIL_CHECK(what << ": response " << int(resp) << ", expected OKAY");
  brn::note_check();
}

void expect_slverr(uint8_t resp, const char* what) {
  if (resp != kSlverr) FAIL_CHECK(what << ": response " << int(resp) << ", expected SLVERR");
  brn::note_check();
}

}  // namespace

// ---- Reset and register map ---------------------------------------------------------------

TEST_CASE(reset_values) {
  Bench bench;
  bench.reset(5, 20);

  // A read presented in the first tick after reset waits for initialization
  auto first = bench.queue_read(sysmodel::kId);
  bench.wait(first);
  CHECK_EQ(first->addr_tick, uint64_t{21});
  CHECK_EQ(first->rdata, 0x42524E4Eu);
  CHECK_EQ(first->resp, kOkay);

  for (const RegSpec& reg : register_map()) {
    auto op = bench.queue_read(reg.addr);
    bench.wait(op);
    const uint64_t exec = op->exec_tick();
    uint32_t want = 0;
    switch (reg.access) {
      case Access::RW:
        want = reg.reset;
        break;
      case Access::WO:
        want = 0;
        break;
      default:
        want = reg.reset;
        if (reg.addr == sysmodel::kStatus) want = 1;  // INIT_DONE only
        if (reg.addr == sysmodel::kLocalTick || reg.addr == sysmodel::kMtimeLo ||
            reg.addr == sysmodel::kActTicks)
          want = static_cast<uint32_t>(exec);
        break;
    }
    if (op->rdata != want || op->resp != kOkay)
      FAIL_CHECK(reg.name << " reads 0x" << std::hex << op->rdata << " resp " << int(op->resp)
                          << ", reset value 0x" << want);
    brn::note_check();
  }
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

TEST_CASE(register_access) {
  Bench bench;
  bench.max_addr_delay = 3;
  bench.max_data_delay = 3;
  bench.bready_rate = 0.6;
  bench.rready_rate = 0.6;
  bench.reset();
  bench.run(12);

  std::map<uint32_t, uint32_t> value;
  for (const RegSpec& reg : register_map())
    if (reg.access == Access::RW) value[reg.addr] = reg.reset;

  for (int round = 0; round < 3; ++round) {
    for (const RegSpec& reg : register_map()) {
      switch (reg.access) {
        case Access::RW: {
          // Legal value, with bits outside the fields ignored where there is no range
          const uint32_t data = legal_value(reg);
          expect_okay(bench.write(reg.addr, data), reg.name);
          value[reg.addr] = data & reg.mask;
          CHECK_EQ(bench.read(reg.addr), value[reg.addr]);

          // Out of range and partial strobes change nothing
          if (reg.high != 0) {
            if (reg.low > 0) expect_slverr(bench.write(reg.addr, reg.low - 1), reg.name);
            expect_slverr(bench.write(reg.addr, reg.high + 1), reg.name);
            expect_slverr(bench.write(reg.addr, 0x80000000u | reg.low), reg.name);
          }
          expect_slverr(bench.write(reg.addr, ~data, static_cast<uint8_t>(random_below(15))), reg.name);
          CHECK_EQ(bench.read(reg.addr), value[reg.addr]);
          break;
        }
        case Access::RO: {
          expect_slverr(bench.write(reg.addr, random_word()), reg.name);
          break;
        }
        case Access::WO: {
          uint8_t resp = 0xFF;
          CHECK_EQ(bench.read(reg.addr, &resp), 0u);
          expect_okay(resp, reg.name);
          break;
        }
        default:
          break;
      }
    }
  }

  // Static read-only registers are unchanged by the refused writes
  CHECK_EQ(bench.read(0x000), 0x42524E4Eu);
  CHECK_EQ(bench.read(0x004), 0x00010001u);

  // Unmapped addresses
  std::vector<uint32_t> unmapped = {0x148, 0x14C, 0x174, 0x178, 0x3FC, 0x500, 0xFFC};
  while (unmapped.size() < 56) {
    const uint32_t addr = 0x108 + 4 * random_below((0x1000 - 0x108) / 4);
    if (!sysmodel::find_reg(addr)) unmapped.push_back(addr);
  }
  for (uint32_t addr : unmapped) {
    uint8_t resp = 0xFF;
    CHECK_EQ(bench.read(addr, &resp), 0u);
    expect_slverr(resp, "unmapped read");
    expect_slverr(bench.write(addr, random_word()), "unmapped write");
  }

  // Byte address bits 1:0 are ignored
  for (uint32_t low = 1; low < 4; ++low) CHECK_EQ(bench.read(sysmodel::kId | low), 0x42524E4Eu);

  // Every read-write register still holds its last legal value
  for (const auto& [addr, want] : value) CHECK_EQ(bench.read(addr), want);
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

// ---- Shared scaffolding for directed tests ---------------------------------------------

namespace {

// Actions at fixed ticks, run from the bench stimulus
struct Schedule {
  std::multimap<uint64_t, std::function<void(Bench&)>> actions;
  void at(uint64_t tick, std::function<void(Bench&)> action) { actions.emplace(tick, std::move(action)); }
  void run(Bench& bench) {
    auto range = actions.equal_range(bench.tick());
    for (auto it = range.first; it != range.second; ++it) it->second(bench);
  }
};

// Ticks of the pulses and log entries seen at the ports
struct Trace {
  std::vector<uint64_t> second;
  std::vector<uint64_t> boundary;
  std::vector<uint64_t> ready;
  std::vector<uint64_t> reboot;
  std::vector<uint64_t> clear;
  std::vector<uint64_t> notice;
  LogSink log;
  void observe(Bench& bench, const Outputs& got) {
    const uint64_t now = bench.tick();
    if (got.second_tick) second.push_back(now);
    if (got.boundary_pulse) boundary.push_back(now);
    if (got.activate_ready) ready.push_back(now);
    if (got.reboot_req) reboot.push_back(now);
    if (got.cmd_clear_valid) clear.push_back(now);
    if (got.cmd_notice_valid) notice.push_back(now);
    log.observe(bench, got);
  }
};

// Holds an activation request until the unit answers it
struct Activation {
  bool open = false;
  void start(Bench& bench, bool bank, bool safe) {
    open = true;
    bench.in().activate_valid = true;
    bench.in().activate_bank = bank;
    bench.in().activate_safe = safe;
  }
  void drive(Bench& bench) {
    if (open && bench.tick() > 0 && bench.last().activate_ready) {
      open = false;
      bench.in().activate_valid = false;
    }
  }
};

bool ends_with(const std::string& text, const std::string& suffix) {
  return text.size() >= suffix.size() && text.compare(text.size() - suffix.size(), suffix.size(), suffix) == 0;
}

// Writes all three copies of one triplicated register through public access
void preload(Bench& bench, const std::string& suffix, uint64_t value) {
  int found = 0;
  for (const sysbench::PublicVar& copy : bench.tmr_copies()) {
    if (!ends_with(copy.scope, suffix)) continue;
    sysbench::write_value(copy, value);
    ++found;
  }
  REQUIRE(found == 3);
}

// Queues a write so that, on an idle bus without delays, it executes at exec_tick
void write_at(Schedule& schedule, uint64_t exec_tick, uint32_t addr, uint32_t data,
              std::vector<BusOpPtr>* ops = nullptr) {
  schedule.at(exec_tick - 1, [=](Bench& bench) {
    auto op = bench.queue_write(addr, data);
    if (ops) ops->push_back(op);
  });
}

void read_at(Schedule& schedule, uint64_t tick, uint32_t addr, std::vector<BusOpPtr>& ops) {
  schedule.at(tick, [addr, &ops](Bench& bench) { ops.push_back(bench.queue_read(addr)); });
}

// PPS rises three ticks before each wanted edge tick
void pps_edges(PpsPlan& plan, const std::vector<uint64_t>& edge_ticks) {
  for (uint64_t edge : edge_ticks) plan.rise.insert(edge - 3);
}

}  // namespace

TEST_CASE(read_during_write) {
  Bench bench;
  bench.reset();
  bench.run(12);

  // A read executing in the tick of a write to the same register returns the old value
  for (uint32_t addr : {sysmodel::kWdogLimit, sysmodel::kChanEn, sysmodel::kTimeLoadHi}) {
    expect_okay(bench.write(addr, 17), "first write");
    auto write = bench.queue_write(addr, 99);
    auto read = bench.queue_read(addr);
    bench.wait(write);
    bench.wait(read);
    CHECK_EQ(write->exec_tick(), read->exec_tick());
    CHECK_EQ(read->rdata, 17u);
    CHECK_EQ(bench.read(addr), 99u);
  }
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

// ---- Unit outputs and commands -------------------------------------------------------------

TEST_CASE(unit_outputs) {
  Bench bench;
  bench.reset();
  bench.run(12);

  const uint32_t delta[4] = {0x123, 0x456, 0x789, 0xABC};
  for (int r = 0; r < 4; ++r) {
    expect_okay(bench.write(sysmodel::kRailDelta + 4 * r, delta[r]), "RAIL_DELTA");
    expect_okay(bench.write(sysmodel::kRailOnStep + 4 * r, 0xF00 | r), "RAIL_ON_STEP");
    expect_okay(bench.write(sysmodel::kRailChmask + 4 * r, 0x1111u << r), "RAIL_CHMASK");
  }
  for (int i = 0; i < 8; ++i)
    expect_okay(bench.write(sysmodel::kChanStep + 4 * i, ((0x800u + 2 * i + 1) << 16) | (0x100u + 2 * i)), "CHAN_STEP");
  expect_okay(bench.write(sysmodel::kSpiDiv, 7), "SPI_DIV");
  expect_okay(bench.write(sysmodel::kFlashTimeout, 33), "FLASH_TIMEOUT");
  expect_okay(bench.write(sysmodel::kRailEn, 0xA), "RAIL_EN");
  expect_okay(bench.write(sysmodel::kChanEn, 0xF0F3), "CHAN_EN");
  expect_okay(bench.write(sysmodel::kCtrl, 2), "CTRL");
  bench.in().latchup_mask = 0x00F1;
  bench.run(3);

  // Packing of the vector ports: rail r in bits 12r (16r for masks), channel c in bits 12c
  Vbrn_sys& dut = bench.dut();
  for (int r = 0; r < 4; ++r) {
    CHECK_EQ(static_cast<uint32_t>((dut.rail_delta >> (12 * r)) & 0xFFF), delta[r]);
    CHECK_EQ(static_cast<uint32_t>((dut.rail_on_step >> (12 * r)) & 0xFFF), 0xF00u | r);
    CHECK_EQ(static_cast<uint32_t>((dut.rail_chmask >> (16 * r)) & 0xFFFF), 0x1111u << r);
  }
  for (int c = 0; c < 16; ++c) {
    const uint32_t want = (c & 1) ? 0x800u + c : 0x100u + c;
    CHECK_EQ(static_cast<uint32_t>(bench.last().chan_step[c]), want);
  }
  CHECK_EQ(int(dut.spi_div), 7);
  CHECK_EQ(int(dut.flash_timeout), 33);
  CHECK_EQ(int(dut.rail_en_req), 0xA);
  CHECK_EQ(int(dut.chan_en_req), 0xF0F3);
  CHECK_EQ(int(dut.chan_active), 0xF0F3 & ~0x00F1);
  CHECK_EQ(int(dut.log_en), 1);

  // The channel mask follows LATCHUP_MASK one tick late
  bench.in().latchup_mask = 0xFFFF;
  bench.run(1);
  CHECK_EQ(int(bench.last().chan_active), 0xF0F3 & ~0x00F1);
  bench.run(1);
  CHECK_EQ(int(bench.last().chan_active), 0);

  // Range limits of the rail registers reach the ports unchanged
  expect_okay(bench.write(sysmodel::kRailHoldoff, 100), "RAIL_HOLDOFF");
  expect_okay(bench.write(sysmodel::kRailBaseShift, 8), "RAIL_BASE_SHIFT");
  bench.run(2);
  CHECK_EQ(int(dut.rail_holdoff_ms), 100);
  CHECK_EQ(int(dut.rail_base_shift), 8);
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

TEST_CASE(commands) {
  Bench bench;
  Trace trace;
  bench.monitor = [&](Bench& b, const Outputs& got) { trace.observe(b, got); };
  bench.reset();
  bench.run(12);

  // Rail 2 is off for good, rail 1 is on
  bench.in().rail_status = (5u << 8) | (3u << 4) | (1u << 18);

  struct Case {
    uint32_t data;
    bool busy;
    uint8_t resp;
    char pulse;  // 'r' reboot, 'c' clear, 'n' notice
    uint8_t rail;
    uint16_t value;
  };
  const std::vector<Case> cases = {
      {0x00000001u, false, kOkay, 'r', 0, 0},
      {0x00000001u, true, kSlverr, 0, 0, 0},
      {0x12340001u, false, kOkay, 'r', 0, 0},
      {0x00000210u, false, kOkay, 'c', 2, 0},
      {0x00000110u, false, kSlverr, 0, 0, 0},
      {0x00000010u, false, kSlverr, 0, 0, 0},
      {0x00000410u, false, kSlverr, 0, 0, 0},
      {0x0000FF10u, false, kSlverr, 0, 0, 0},
      {0x0ABC0311u, false, kOkay, 'n', 3, 0xABC},
      {0xFABC0011u, false, kOkay, 'n', 0, 0xABC},
      {0x00010411u, false, kSlverr, 0, 0, 0},
      {0x00000000u, false, kSlverr, 0, 0, 0},
      {0x00000002u, false, kSlverr, 0, 0, 0},
      {0x0000000Fu, false, kSlverr, 0, 0, 0},
      {0x00000012u, false, kSlverr, 0, 0, 0},
      {0x000000FFu, false, kSlverr, 0, 0, 0},
  };
  for (const Case& test : cases) {
    bench.in().cfg_busy = test.busy;
    trace.reboot.clear();
    trace.clear.clear();
    trace.notice.clear();
    auto op = bench.queue_write(sysmodel::kCommand, test.data);
    bench.wait(op);
    bench.run(4);
    CHECK_EQ(op->resp, test.resp);
    const uint64_t pulse_tick = op->exec_tick() + 1;
    const std::vector<uint64_t> once = {pulse_tick};
    const std::vector<uint64_t> none;
    CHECK(trace.reboot == (test.pulse == 'r' ? once : none));
    CHECK(trace.clear == (test.pulse == 'c' ? once : none));
    CHECK(trace.notice == (test.pulse == 'n' ? once : none));
    if (test.pulse == 'c' || test.pulse == 'n') {
      // cmd_rail and cmd_value hold the command after its pulse
      CHECK_EQ(int(bench.dut().cmd_rail), int(test.rail));
      if (test.pulse == 'n') CHECK_EQ(int(bench.dut().cmd_value), int(test.value));
    }
  }
  bench.in().cfg_busy = false;

  // COMMAND reads as 0
  CHECK_EQ(bench.read(sysmodel::kCommand), 0u);
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

// ---- Interrupts and dropped entries ---------------------------------------------------------

TEST_CASE(irq_w1c_race) {
  Bench bench;
  Schedule schedule;
  PpsPlan pps;
  bench.stimulus = [&](Bench& b) {
    b.in().boot_done_pulse = false;
    b.in().log_drop_pulse = 0;
    schedule.run(b);
    pps.drive(b);
  };
  bench.reset();
  bench.run(12);
  expect_okay(bench.write(sysmodel::kIrqEnable, 0xFF), "IRQ_ENABLE");
  expect_okay(bench.write(sysmodel::kPpsTol, 10), "PPS_TOL");

  // Offset of the hardware set from the clearing write's tick, with the bit set before or not
  for (int initially = 0; initially < 2; ++initially) {
    for (int offset = -2; offset <= 2; ++offset) {
      bench.run(2);
      if (initially) {
        schedule.at(bench.tick(), [](Bench& b) { b.in().boot_done_pulse = true; });
      }
      bench.run(3);
      const uint64_t queued = bench.tick() + 5;
      const uint64_t exec = queued + 1;
      std::vector<BusOpPtr> ops;
      write_at(schedule, exec, sysmodel::kIrqStatus, 0x02, &ops);
      schedule.at(exec + offset, [](Bench& b) { b.in().boot_done_pulse = true; });
      bench.run(12);
      REQUIRE(ops.size() == 1);
      CHECK_EQ(ops[0]->exec_tick(), exec);
      const uint32_t status = bench.read(sysmodel::kIrqStatus);
      const uint32_t want = (offset >= 0) ? 0x02u : 0x00u;
      if ((status & 0x02u) != want)
        FAIL_CHECK("set at offset " << offset << " (bit set before: " << initially << "): IRQ_STATUS 0x"
                                    << std::hex << status);
      CHECK_EQ(bench.last().irq, want != 0);
      expect_okay(bench.write(sysmodel::kIrqStatus, 0xFF), "IRQ_STATUS clear");
    }
  }

  // A PPS jump in the tick of a clearing write keeps PPS_JUMP set
  const uint64_t edge = bench.tick() + 40;
  pps_edges(pps, {edge});
  write_at(schedule, edge, sysmodel::kIrqStatus, 0x20);
  bench.run(60);
  CHECK_EQ(bench.read(sysmodel::kIrqStatus) & 0x20u, 0x20u);
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

TEST_CASE(log_dropped) {
  Bench bench;
  Schedule schedule;
  bench.stimulus = [&](Bench& b) {
    b.in().log_drop_pulse = 0;
    schedule.run(b);
  };
  bench.reset();
  bench.run(12);

  // Drops in the tick of a clearing write are counted after it
  const struct {
    int offset;
    uint8_t pulses;
    uint32_t want;
  } cases[] = {{0, 0x01, 1}, {0, 0x21, 2}, {0, 0x3F, 6}, {-1, 0x01, 0}, {1, 0x01, 1}};
  for (const auto& test : cases) {
    bench.run(3);
    const uint64_t exec = bench.tick() + 3;
    write_at(schedule, exec, sysmodel::kLogDropped, random_word());
    schedule.at(exec + test.offset, [pulses = test.pulses](Bench& b) { b.in().log_drop_pulse = pulses; });
    bench.run(10);
    CHECK_EQ(bench.read(sysmodel::kLogDropped), test.want);
  }
  CHECK_EQ(bench.read(sysmodel::kIrqStatus) & 0x10u, 0x10u);

  // Saturation
  preload(bench, "u_regs.u_status.u_log_dropped", 0xFFFFFFFEu);
  bench.model().set_log_dropped(0xFFFFFFFEu);
  schedule.at(bench.tick() + 2, [](Bench& b) { b.in().log_drop_pulse = 0x07; });
  schedule.at(bench.tick() + 4, [](Bench& b) { b.in().log_drop_pulse = 0x01; });
  bench.run(8);
  CHECK_EQ(bench.read(sysmodel::kLogDropped), 0xFFFFFFFFu);
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

TEST_CASE(log_backpressure) {
  Bench bench;
  PpsPlan pps;
  Trace trace;
  bench.stimulus = [&](Bench& b) { pps.drive(b); };
  bench.monitor = [&](Bench& b, const Outputs& got) { trace.observe(b, got); };
  bench.reset();
  bench.run(12);
  expect_okay(bench.write(sysmodel::kPpsTol, 10), "PPS_TOL");

  // Six jumps while the log is stalled: one entry waits at the port, one in its slot
  bench.in().m_log_ready = false;
  std::vector<uint64_t> edges;
  for (int k = 0; k < 6; ++k) edges.push_back(200 + 150 * k);
  pps_edges(pps, edges);
  bench.run(1200 - bench.tick());
  CHECK(trace.log.entries.empty());
  CHECK_EQ(bench.read(sysmodel::kLogDropped), 4u);
  CHECK_EQ(bench.read(sysmodel::kIrqStatus) & 0x30u, 0x30u);

  bench.in().m_log_ready = true;
  bench.run(10);
  const auto jumps = trace.log.with_code(sysmodel::kEvPpsJump);
  REQUIRE(jumps.size() == 2);
  CHECK_EQ(jumps[0].arg, 200u);
  CHECK_EQ(jumps[1].arg, 149u);

  // An entry arriving in the tick its slot empties is kept
  expect_okay(bench.write(sysmodel::kLogDropped, 0), "LOG_DROPPED");
  trace.log.entries.clear();
  bench.in().m_log_ready = false;
  const uint64_t base = bench.tick() + 50;
  const uint64_t e3 = base + 300;
  pps_edges(pps, {base, base + 150, e3});
  bench.run(e3 - bench.tick());
  bench.in().m_log_ready = true;
  bench.run(20);
  CHECK_EQ(trace.log.with_code(sysmodel::kEvPpsJump).size(), size_t{3});
  CHECK_EQ(bench.read(sysmodel::kLogDropped), 0u);
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

// ---- PPS, flywheel and mission time ----------------------------------------------------------

TEST_CASE(pps_rules) {
  Bench bench;
  PpsPlan pps;
  Trace trace;
  bench.stimulus = [&](Bench& b) { pps.drive(b); };
  bench.monitor = [&](Bench& b, const Outputs& got) { trace.observe(b, got); };
  bench.reset();
  bench.run(12);
  const uint32_t tol = 10;
  expect_okay(bench.write(sysmodel::kPpsTol, tol), "PPS_TOL");
  REQUIRE(bench.tick() < 900);

  // From reset the flywheel count equals the tick, and an edge resets it to 0 in the next tick
  const uint64_t te1 = 1000;            // F = 1000: jump
  const uint64_t te2 = te1 + 1 + 5;     // F = 5: re-align only
  const uint64_t te3 = te2 + 1 + tol;   // F = T: re-align only
  const uint64_t te4 = te3 + 1 + tol + 1;  // F = T + 1: jump
  pps_edges(pps, {te1, te2, te3, te4});
  bench.run(te4 + 20 - bench.tick());
  std::vector<uint64_t> want_second = {te1, te4};
  CHECK(trace.second == want_second);

  // Near a full second the count is preloaded through public access
  auto preload_flywheel = [&](uint32_t count) {
    preload(bench, "u_time.u_flywheel", count);
    bench.model().set_flywheel(count);
  };
  const uint32_t start = kE - 100;

  // F = E - T - 1 is still a jump, F = E - T is an ordinary second tick
  uint64_t p = bench.tick();
  preload_flywheel(start);
  const uint64_t te5 = p + (kE - tol - 1 - start);
  pps_edges(pps, {te5});
  bench.run(te5 + 10 - bench.tick());
  want_second.push_back(te5);

  p = bench.tick();
  preload_flywheel(start);
  const uint64_t te6 = p + (kE - tol - start);
  pps_edges(pps, {te6});
  bench.run(te6 + 10 - bench.tick());
  want_second.push_back(te6);

  // No PPS: the flywheel ticks at F = E - 1; a late PPS within T only re-aligns
  p = bench.tick();
  preload_flywheel(start);
  const uint64_t fly = p + (kE - 1 - start);
  const uint64_t te7 = fly + 1 + tol;
  pps_edges(pps, {te7});
  bench.run(te7 + 10 - bench.tick());
  want_second.push_back(fly);

  // A PPS in the flywheel's own tick gives one second tick
  p = bench.tick();
  preload_flywheel(start);
  const uint64_t te8 = p + (kE - 1 - start);
  pps_edges(pps, {te8});
  bench.run(te8 + 10 - bench.tick());
  want_second.push_back(te8);

  CHECK(trace.second == want_second);
  if (trace.second != want_second) {
    for (uint64_t tick : trace.second) std::printf("  second tick at %llu\n", static_cast<unsigned long long>(tick));
  }

  // Jumps: te1, te4, te5
  const auto jumps = trace.log.with_code(sysmodel::kEvPpsJump);
  REQUIRE(jumps.size() == 3);
  CHECK_EQ(jumps[0].arg, 1000u);
  CHECK_EQ(jumps[1].arg, tol + 1);
  CHECK_EQ(jumps[2].arg, (kE - tol - 1) & 0xFFFFFFu);
  CHECK_EQ(bench.read(sysmodel::kPpsStatus), 0x10000u | 3u);
  CHECK_EQ(bench.read(sysmodel::kIrqStatus) & 0x20u, 0x20u);

  // The jump count saturates
  preload(bench, "u_time.u_pps_status", 0x1FFFEu);
  bench.model().set_jumps(0xFFFE);
  const uint64_t te9 = bench.tick() + 100;
  pps_edges(pps, {te9, te9 + 100});
  bench.run(250);
  CHECK_EQ(bench.read(sysmodel::kPpsStatus), 0x1FFFFu);

  // A jump never touches the local tick
  CHECK_EQ(uint64_t{bench.last().local_tick}, bench.tick() - 1);
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

TEST_CASE(time_load) {
  Bench bench;
  PpsPlan pps;
  Schedule schedule;
  Trace trace;
  std::map<uint64_t, uint64_t> mission;
  bench.stimulus = [&](Bench& b) {
    schedule.run(b);
    pps.drive(b);
  };
  bench.monitor = [&](Bench& b, const Outputs& got) {
    trace.observe(b, got);
    mission[b.tick()] = got.mission_time;
  };
  bench.reset();
  bench.run(12);

  // Armed load at the next edge: mission time equals the load value in the edge tick
  const uint64_t load1 = 0x0123456789ABCDEFull;
  expect_okay(bench.write(sysmodel::kTimeLoadLo, static_cast<uint32_t>(load1)), "TIME_LOAD_LO");
  expect_okay(bench.write(sysmodel::kTimeLoadHi, static_cast<uint32_t>(load1 >> 32)), "TIME_LOAD_HI");
  CHECK_EQ(bench.read(sysmodel::kTimeCtrl), 0u);
  expect_okay(bench.write(sysmodel::kTimeCtrl, 1), "TIME_CTRL");
  CHECK_EQ(bench.read(sysmodel::kTimeCtrl), 1u);
  const uint64_t te1 = 500;
  pps_edges(pps, {te1});
  bench.run(te1 + 10 - bench.tick());
  CHECK_EQ(mission[te1 - 1], te1 - 1);
  CHECK_EQ(mission[te1], load1);
  CHECK_EQ(mission[te1 + 1], load1 + 1);
  CHECK_EQ(bench.read(sysmodel::kTimeCtrl), 0u);

  // ARM written in the edge tick: no load there, the next edge loads
  const uint64_t load2 = 0x1111222233334444ull;
  expect_okay(bench.write(sysmodel::kTimeLoadLo, static_cast<uint32_t>(load2)), "TIME_LOAD_LO");
  expect_okay(bench.write(sysmodel::kTimeLoadHi, static_cast<uint32_t>(load2 >> 32)), "TIME_LOAD_HI");
  const uint64_t te2 = 800;
  const uint64_t te3 = 1000;
  std::vector<BusOpPtr> ops;
  write_at(schedule, te2, sysmodel::kTimeCtrl, 1, &ops);
  pps_edges(pps, {te2, te3});
  bench.run(te3 + 10 - bench.tick());
  REQUIRE(ops.size() == 1);
  CHECK_EQ(ops[0]->exec_tick(), te2);
  CHECK_EQ(mission[te2], mission[te2 - 1] + 1);
  CHECK_EQ(mission[te3], load2);

  // ARM written in the tick before the edge loads at that edge
  const uint64_t load3 = 0x00000005FFFFFF00ull;
  const uint64_t te4 = 1300;
  expect_okay(bench.write(sysmodel::kTimeLoadLo, static_cast<uint32_t>(load3)), "TIME_LOAD_LO");
  expect_okay(bench.write(sysmodel::kTimeLoadHi, static_cast<uint32_t>(load3 >> 32)), "TIME_LOAD_HI");
  write_at(schedule, te4 - 1, sysmodel::kTimeCtrl, 1, &ops);
  pps_edges(pps, {te4});
  bench.run(te4 + 5 - bench.tick());
  CHECK_EQ(ops.back()->exec_tick(), te4 - 1);
  CHECK_EQ(mission[te4], load3);

  // MTIME_LO latches the high word for MTIME_HI across the low-word rollover
  bench.run(te4 + 0x80 - bench.tick());
  const uint32_t low = bench.read(sysmodel::kMtimeLo);
  bench.run(0x100);
  CHECK_EQ(bench.read(sysmodel::kMtimeHi), 5u);
  CHECK_GE(low, 0xFFFFFF80u);
  CHECK_LT(bench.read(sysmodel::kMtimeLo), 0x1000u);
  CHECK_EQ(bench.read(sysmodel::kMtimeHi), 6u);

  // A load value written in the tick before the edge is the one taken
  const uint64_t te5 = te4 + 600;
  const uint64_t load5 = 0x0000000712345678ull;
  write_at(schedule, te5 - 60, sysmodel::kTimeCtrl, 1, &ops);
  write_at(schedule, te5 - 30, sysmodel::kTimeLoadHi, static_cast<uint32_t>(load5 >> 32), &ops);
  write_at(schedule, te5 - 1, sysmodel::kTimeLoadLo, static_cast<uint32_t>(load5), &ops);
  pps_edges(pps, {te5});
  REQUIRE(bench.tick() < te5 - 70);
  bench.run(te5 + 5 - bench.tick());
  CHECK_EQ(ops.back()->exec_tick(), te5 - 1);
  CHECK_EQ(mission[te5], load5);
  CHECK_EQ(mission[te5 + 1], load5 + 1);

  // ARM already set and written again in the edge tick: the load is taken and
  // the write re-arms for the following edge
  const uint64_t te6 = te5 + 300;
  const uint64_t te7 = te6 + 300;
  write_at(schedule, te6 - 100, sysmodel::kTimeCtrl, 1, &ops);
  write_at(schedule, te6, sysmodel::kTimeCtrl, 1, &ops);
  pps_edges(pps, {te6, te7});
  bench.run(te6 + 5 - bench.tick());
  CHECK_EQ(ops.back()->exec_tick(), te6);
  CHECK_EQ(mission[te6], load5);
  CHECK_EQ(bench.read(sysmodel::kTimeCtrl), 1u);
  bench.run(te7 + 5 - bench.tick());
  CHECK_EQ(mission[te7], load5);
  CHECK_EQ(bench.read(sysmodel::kTimeCtrl), 0u);

  // A loaded low word of all ones carries into the high word in the next tick
  const uint64_t te8 = te7 + 300;
  const uint64_t load8 = 0x00000009FFFFFFFFull;
  write_at(schedule, te8 - 90, sysmodel::kTimeLoadLo, static_cast<uint32_t>(load8), &ops);
  write_at(schedule, te8 - 60, sysmodel::kTimeLoadHi, static_cast<uint32_t>(load8 >> 32), &ops);
  write_at(schedule, te8 - 30, sysmodel::kTimeCtrl, 1, &ops);
  pps_edges(pps, {te8});
  bench.run(te8 + 5 - bench.tick());
  CHECK_EQ(mission[te8], load8);
  CHECK_EQ(mission[te8 + 1], 0x0000000A00000000ull);
  CHECK_EQ(mission[te8 + 2], 0x0000000A00000001ull);

  CHECK_EQ(trace.log.with_code(sysmodel::kEvTimeLoaded).size(), size_t{7});
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

// ---- Periods ----------------------------------------------------------------------------------

TEST_CASE(periods) {
  Bench bench;
  PpsPlan pps;
  Schedule schedule;
  Activation activation;
  Trace trace;
  bench.stimulus = [&](Bench& b) {
    b.in().rec_wr_valid = false;
    b.in().swap_set_valid = false;
    b.in().swap_clear_valid = false;
    activation.drive(b);
    schedule.run(b);
    pps.drive(b);
  };
  bench.monitor = [&](Bench& b, const Outputs& got) { trace.observe(b, got); };
  bench.reset();
  bench.run(12);
  expect_okay(bench.write(sysmodel::kPpsTol, 10), "PPS_TOL");
  expect_okay(bench.write(sysmodel::kPeriodLen, 2), "PERIOD_LEN");
  expect_okay(bench.write(sysmodel::kChanEn, 0x00FF), "CHAN_EN");
  REQUIRE(bench.tick() < 100);

  auto bank_record = [&](uint64_t tick, bool bank, uint8_t source, uint16_t version) {
    schedule.at(tick, [=](Bench& b) {
      Inputs& in = b.in();
      in.rec_wr_valid = true;
      in.rec_wr_bank = bank;
      in.rec_wr_source = source;
      in.rec_wr_version = version;
      in.rec_wr_intact = true;
      in.rec_wr_bad = false;
    });
  };
  bank_record(100, false, 1, 0x1111);
  bank_record(101, true, 2, 0x2222);
  schedule.at(200, [&](Bench& b) { activation.start(b, false, false); });

  // Second ticks from PPS jumps every 200 ticks
  std::vector<uint64_t> edges;
  for (int k = 0; k < 12; ++k) edges.push_back(400 + 200 * k);
  pps_edges(pps, edges);

  std::vector<BusOpPtr> reads;
  schedule.at(700, [](Bench& b) { b.queue_write(sysmodel::kChanEn, 0x0FFF); });
  schedule.at(900, [](Bench& b) { b.in().half_free = 0x2; });
  read_at(schedule, 1100, sysmodel::kStatus, reads);
  schedule.at(1300, [](Bench& b) { b.in().half_free = 0x3; });
  schedule.at(1500, [](Bench& b) { b.in().swap_set_valid = true; });
  read_at(schedule, 1510, sysmodel::kStatus, reads);
  schedule.at(1900, [](Bench& b) { b.in().swap_set_valid = true; });
  schedule.at(2200, [](Bench& b) { b.in().swap_clear_valid = true; });
  schedule.at(2250, [](Bench& b) { b.in().half_free = 0x1; });
  schedule.at(2300, [&](Bench& b) { activation.start(b, false, false); });
  schedule.at(2350, [](Bench& b) { b.in().half_free = 0x3; });

  // Period 0 ends on its second second tick; its record is complete after the boundary
  // tick, and the record port shows it a tick later
  bench.in().hdr_parity = false;
  bench.run(604 - bench.tick());
  Record first = bench.last().hdr;
  CHECK_EQ(first.number, 0u);
  CHECK_EQ(first.start_tick, 201u);
  CHECK_EQ(first.start_mtime, uint64_t{201});
  CHECK_EQ(first.length_sec, 2u);
  CHECK_EQ(first.length_ticks, 400u);
  CHECK_EQ(int(first.version), 0x1111);
  CHECK_EQ(int(first.source), 1);
  CHECK(!first.safe);
  CHECK_EQ(int(first.mask), 0x00FF);
  CHECK(!first.mask_changed);

  // Period 1 is deferred twice, then ends when half 0 is free
  bench.in().hdr_parity = true;
  bench.run(1404 - bench.tick());
  Record second = bench.last().hdr;
  CHECK_EQ(second.number, 1u);
  CHECK_EQ(second.start_tick, 601u);
  CHECK_EQ(second.length_sec, 4u);
  CHECK_EQ(second.length_ticks, 800u);
  CHECK_EQ(int(second.mask), 0x00FF);
  CHECK(second.mask_changed);

  bench.run(2700 - bench.tick());
  const std::vector<uint64_t> want_boundary = {201, 601, 1401, 1801, 2201, 2351, 2601};
  CHECK(trace.boundary == want_boundary);
  const std::vector<uint64_t> want_ready = {201, 2351};
  CHECK(trace.ready == want_ready);
  CHECK_EQ(bench.dut().cur_bank, 0);
  CHECK_EQ(bench.read(sysmodel::kPeriodNum), 6u);

  // Swap taken at 1801, cancelled by a clear in the decision tick at 2200. The record
  // follows hdr_parity one tick late.
  bench.in().hdr_parity = true;
  bench.run(2);
  Record sixth = bench.last().hdr;
  CHECK_EQ(sixth.number, 5u);
  CHECK_EQ(sixth.start_tick, 2351u);
  CHECK_EQ(int(sixth.version), 0x1111);
  bench.in().hdr_parity = false;
  bench.run(2);
  Record seventh = bench.last().hdr;
  CHECK_EQ(seventh.number, 6u);
  CHECK_EQ(seventh.start_tick, 2601u);

  REQUIRE(reads.size() == 2);
  // STATUS: INIT_DONE, ACTIVE, SOURCE A, parity 1, DEFERRED
  CHECK_EQ(reads[0]->rdata, 0x1u | 0x2u | 0x10u | 0x80u | 0x400u);
  // STATUS: period 2 on bank 0, SWAP_PENDING
  CHECK_EQ(reads[1]->rdata, 0x1u | 0x2u | 0x10u | 0x200u);

  const auto defers = trace.log.with_code(sysmodel::kEvBoundaryDefer);
  REQUIRE(defers.size() == 1);
  CHECK_EQ(defers[0].arg, 1u);
  const auto activates = trace.log.with_code(sysmodel::kEvActivate);
  REQUIRE(activates.size() == 2);
  CHECK_EQ(activates[0].arg, 2u);
  CHECK_EQ(activates[1].arg, 2u);
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

TEST_CASE(bank_switch_records) {
  Bench bench;
  PpsPlan pps;
  Schedule schedule;
  Activation activation;
  Trace trace;
  bench.stimulus = [&](Bench& b) {
    b.in().rec_wr_valid = false;
    b.in().swap_set_valid = false;
    activation.drive(b);
    schedule.run(b);
    pps.drive(b);
  };
  bench.monitor = [&](Bench& b, const Outputs& got) { trace.observe(b, got); };
  bench.reset();
  bench.run(12);
  expect_okay(bench.write(sysmodel::kPpsTol, 10), "PPS_TOL");
  expect_okay(bench.write(sysmodel::kPeriodLen, 1), "PERIOD_LEN");

  // Safe set activation: record, STATUS and IRQ
  schedule.at(100, [](Bench& b) {
    b.in().rec_wr_valid = true;
    b.in().rec_wr_bank = false;
    b.in().rec_wr_source = 3;
    b.in().rec_wr_version = 0;
  });
  schedule.at(150, [&](Bench& b) { activation.start(b, false, true); });
  bench.run(160 - bench.tick());
  CHECK(trace.boundary == std::vector<uint64_t>{151});
  CHECK_EQ(bench.read(sysmodel::kStatus) & 0x37u, 0x1u | 0x2u | 0x4u | 0x30u);
  CHECK_EQ(bench.read(sysmodel::kIrqStatus) & 0x04u, 0x04u);
  CHECK_EQ(int(bench.dut().bank_usable), 0);
  bench.in().hdr_parity = false;
  bench.run(2);
  CHECK(bench.last().hdr.safe);
  CHECK_EQ(int(bench.last().hdr.source), 3);

  // A good B staged into bank 1 swaps in at the next scheduled boundary; a
  // later rewrite of bank 1's record leaves the period record alone
  schedule.at(300, [](Bench& b) {
    b.in().rec_wr_valid = true;
    b.in().rec_wr_bank = true;
    b.in().rec_wr_source = 2;
    b.in().rec_wr_version = 0xBEEF;
  });
  schedule.at(320, [](Bench& b) { b.in().swap_set_valid = true; });
  pps_edges(pps, {500});
  schedule.at(700, [](Bench& b) {
    b.in().rec_wr_valid = true;
    b.in().rec_wr_bank = true;
    b.in().rec_wr_source = 1;
    b.in().rec_wr_version = 0x5555;
    b.in().rec_wr_bad = true;
  });
  bench.run(800 - bench.tick());
  CHECK(trace.boundary == (std::vector<uint64_t>{151, 501}));
  CHECK_EQ(bench.dut().cur_bank, 1);
  bench.in().hdr_parity = true;
  bench.run(2);
  Record staged = bench.last().hdr;
  CHECK_EQ(staged.number, 1u);
  CHECK_EQ(int(staged.version), 0xBEEF);
  CHECK_EQ(int(staged.source), 2);
  CHECK(!staged.safe);
  CHECK_EQ(bench.read(sysmodel::kBank1Record), 0x55550009u);
  CHECK_EQ(int(bench.dut().bank_usable), 0);
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

TEST_CASE(period_seconds_saturate) {
  Bench bench;
  PpsPlan pps;
  Schedule schedule;
  Activation activation;
  bench.stimulus = [&](Bench& b) {
    activation.drive(b);
    schedule.run(b);
    pps.drive(b);
  };
  bench.reset();
  bench.run(12);
  expect_okay(bench.write(sysmodel::kPpsTol, 10), "PPS_TOL");
  expect_okay(bench.write(sysmodel::kPeriodLen, 1), "PERIOD_LEN");
  schedule.at(100, [&](Bench& b) { activation.start(b, false, false); });
  bench.run(150 - bench.tick());

  // Half 1 stays busy while the count passes its limit, then frees
  bench.in().half_free = 0x1;
  preload(bench, "u_period.u_seconds", 0xFFFFFFFDu);
  bench.model().set_seconds(0xFFFFFFFDu);
  pps_edges(pps, {300, 500, 700, 900});
  schedule.at(800, [](Bench& b) { b.in().half_free = 0x3; });
  bench.in().hdr_parity = false;
  bench.run(1000 - bench.tick());
  CHECK_EQ(bench.last().hdr.length_sec, 0xFFFFFFFFu);
  CHECK_EQ(bench.last().hdr.length_ticks, 901u - 101u);
  CHECK_EQ(bench.read(sysmodel::kPeriodNum), 1u);
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

// ---- Watchdog ---------------------------------------------------------------------------------

TEST_CASE(watchdog) {
  Bench bench;
  PpsPlan pps;
  Schedule schedule;
  Trace trace;
  bench.stimulus = [&](Bench& b) {
    schedule.run(b);
    pps.drive(b);
  };
  bench.monitor = [&](Bench& b, const Outputs& got) { trace.observe(b, got); };
  bench.reset();
  bench.run(12);
  expect_okay(bench.write(sysmodel::kPpsTol, 10), "PPS_TOL");
  expect_okay(bench.write(sysmodel::kWdogLimit, 3), "WDOG_LIMIT");
  expect_okay(bench.write(sysmodel::kCtrl, 1), "CTRL");
  REQUIRE(bench.tick() < 250);

  std::vector<uint64_t> edges;
  for (int k = 0; k < 22; ++k) edges.push_back(300 + 200 * k);
  pps_edges(pps, edges);
  schedule.at(1000, [](Bench& b) { b.queue_write(sysmodel::kIrqStatus, 0x01); });
  schedule.at(1250, [](Bench& b) { b.in().cfg_busy = true; });
  schedule.at(1350, [](Bench& b) { b.in().cfg_busy = false; });
  std::vector<BusOpPtr> ops;
  write_at(schedule, 1750, sysmodel::kWdogKick, 0, &ops);
  write_at(schedule, 2900, sysmodel::kWdogKick, 0, &ops);
  write_at(schedule, 3600, sysmodel::kCtrl, 0, &ops);
  bench.run(4600 - bench.tick());

  REQUIRE(ops.size() == 3);
  CHECK_EQ(ops[1]->exec_tick(), uint64_t{2900});
  const std::vector<uint64_t> want_expiry = {700, 1300, 2300, 2900, 3500};
  std::vector<uint64_t> expiry;
  for (const LogEntry& entry : trace.log.with_code(sysmodel::kEvWatchdog)) expiry.push_back(entry.tick);
  // An entry reaches the port two ticks after its event, later behind lower codes
  REQUIRE(expiry.size() == want_expiry.size());
  for (size_t index = 0; index < expiry.size(); ++index) {
    CHECK_GE(expiry[index], want_expiry[index] + 2);
    CHECK_LE(expiry[index], want_expiry[index] + 4);
  }
  const std::vector<uint64_t> want_reboot = {701, 2301, 2901, 3501};
  CHECK(trace.reboot == want_reboot);
  CHECK_EQ(bench.read(sysmodel::kIrqStatus) & 0x01u, 0x01u);
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

// ---- Upsets and recovery ------------------------------------------------------------------------

TEST_CASE(tmr_upsets) {
  Bench bench(4000000);
  RandomEnv env;
  RandomTraffic traffic;
  traffic.rate = 0.3;
  env.activate_rate = 1.0 / 3000.0;
  bench.stimulus = [&](Bench& b) {
    env.drive(b);
    traffic.drive(b);
  };
  bench.max_addr_delay = 2;
  bench.max_data_delay = 2;
  bench.bready_rate = 0.7;
  bench.rready_rate = 0.7;
  bench.reset();
  bench.run(20);

  const std::vector<sysbench::PublicVar> copies = bench.tmr_copies();
  // 84 triplicated registers in the unit, so the walk must find 252 copies
  CHECK_EQ(copies.size(), size_t{252});
  std::set<std::string> instances;
  for (const auto& copy : copies) instances.insert(copy.scope);

  // Every bit of every copy once, then random single upsets
  uint64_t flips = 0;
  for (const auto& copy : copies) {
    for (int bit = 0; bit < copy.width; ++bit) {
      sysbench::flip_bit(copy, bit);
      ++flips;
      bench.run(2);
    }
  }
  for (int index = 0; index < 20000; ++index) {
    const auto& copy = copies[random_below(copies.size())];
    sysbench::flip_bit(copy, random_below(copy.width));
    ++flips;
    bench.run(1 + random_below(4));
  }
  std::printf("  %zu instances, %llu upsets over %llu ticks\n", instances.size(),
              static_cast<unsigned long long>(flips), static_cast<unsigned long long>(bench.tick()));
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

TEST_CASE(fsm_recovery) {
  Bench bench;
  Trace trace;
  bench.monitor = [&](Bench& b, const Outputs& got) { trace.observe(b, got); };
  bench.reset();
  bench.run(12);
  bench.check_model = false;

  for (uint64_t state : {5u, 6u, 7u}) {
    preload(bench, "u_axil.u_w_state", state);
    bench.run(1);
    bench.run(1);
    CHECK(bench.last().awready && bench.last().wready && !bench.last().bvalid);
  }
  preload(bench, "u_axil.u_r_state", 3);
  bench.run(2);
  CHECK(bench.last().arready && !bench.last().rvalid);
  bench.run(10);

  const auto recovered = trace.log.with_code(sysmodel::kEvFsmRecover);
  REQUIRE(recovered.size() == 4);
  CHECK_EQ(recovered[0].arg, 0x100u);
  CHECK_EQ(recovered[3].arg, 0x200u);

  // The bus works after recovery
  expect_okay(bench.write(sysmodel::kCtrl, 3), "CTRL");
  CHECK_EQ(bench.read(sysmodel::kCtrl), 3u);
}

// ---- Gate requests and activity ------------------------------------------------------------------

TEST_CASE(clock_gates_activity) {
  Bench bench;
  Schedule schedule;
  std::vector<uint8_t> gates;
  std::vector<uint8_t> selects;
  bench.stimulus = [&](Bench& b) {
    b.in().gate_request = chance(0.3) ? random_below(64) : 0;
    b.in().sram_select = chance(0.3) ? random_below(16) : 0;
    gates.push_back(b.in().gate_request);
    selects.push_back(b.in().sram_select);
    schedule.run(b);
  };
  bench.reset();

  // Counter i of the register order: gates 0 to 4, selects 0 to 2, gate 5, select 3
  auto counted = [&](uint64_t from, uint64_t to, int index) {
    uint32_t count = 0;
    for (uint64_t tick = from; tick < to; ++tick) {
      bool on = false;
      if (index < 5) on = (gates[tick] >> index) & 1;
      else if (index < 8) on = (selects[tick] >> (index - 5)) & 1;
      else if (index == 8) on = (gates[tick] >> 5) & 1;
      else on = (selects[tick] >> 3) & 1;
      count += on;
    }
    return count;
  };
  const std::array<uint32_t, 11> counter_addresses = {
      sysmodel::kActTicks, 0x078, 0x07C, 0x080, 0x084, 0x088, 0x08C, 0x090, 0x094, 0x16C, 0x170};
  auto read_counters = [&]() {
    std::vector<BusOpPtr> ops;
    for (uint32_t addr : counter_addresses) {
      ops.push_back(bench.queue_read(addr));
      bench.wait(ops.back());
    }
    return ops;
  };

  bench.run(500);
  std::vector<BusOpPtr> reads = read_counters();
  CHECK_EQ(reads[0]->rdata, static_cast<uint32_t>(reads[0]->exec_tick()));
  for (int index = 0; index < 10; ++index)
    CHECK_EQ(reads[index + 1]->rdata, counted(0, reads[index + 1]->exec_tick(), index));
  CHECK_GT(reads[9]->rdata, 0u);
  CHECK_GT(reads[10]->rdata, 0u);

  // The tick of ACT_CLEAR is not counted
  std::vector<BusOpPtr> clears;
  write_at(schedule, bench.tick() + 10, sysmodel::kActClear, 0, &clears);
  bench.run(200);
  REQUIRE(clears.size() == 1);
  const uint64_t cleared = clears[0]->exec_tick();
  reads = read_counters();
  CHECK_EQ(uint64_t{reads[0]->rdata}, reads[0]->exec_tick() - cleared - 1);
  for (int index = 0; index < 10; ++index)
    CHECK_EQ(reads[index + 1]->rdata, counted(cleared + 1, reads[index + 1]->exec_tick(), index));

  // Counting stops when ACT_TICKS saturates
  preload(bench, "u_power.u_ticks", 0xFFFFFFF0u);
  bench.model().set_act_ticks(0xFFFFFFF0u);
  bench.run(40);
  const uint32_t feat = bench.read(sysmodel::kActFirst);
  const uint32_t anom = bench.read(sysmodel::kActAnom);
  const uint32_t anomaly_select = bench.read(sysmodel::kSelAnomaly);
  CHECK_EQ(bench.read(sysmodel::kActTicks), 0xFFFFFFFFu);
  bench.run(40);
  CHECK_EQ(bench.read(sysmodel::kActFirst), feat);
  CHECK_EQ(bench.read(sysmodel::kActAnom), anom);
  CHECK_EQ(bench.read(sysmodel::kSelAnomaly), anomaly_select);

  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

// ---- Reset in mid-traffic ------------------------------------------------------------------------

TEST_CASE(reset_mid_traffic) {
  Bench bench(4000000);
  RandomEnv env;
  RandomTraffic traffic;
  traffic.rate = 0.5;
  bool traffic_on = true;
  bench.stimulus = [&](Bench& b) {
    env.drive(b);
    if (traffic_on) traffic.drive(b);
  };
  bench.max_addr_delay = 2;
  bench.max_data_delay = 2;
  bench.bready_rate = 0.5;
  bench.rready_rate = 0.5;
  bench.reset();

  for (int round = 0; round < 12; ++round) {
    traffic_on = true;
    bench.run(1000 + random_below(3000));
    // Wait for a transfer in flight
    for (int index = 0; index < 1000 && (bench.bus_idle() || !bench.last().bvalid); ++index) bench.step();
    const int init_delay = 1 + random_below(60);
    bench.reset(1 + random_below(6), init_delay);

    // Access in the first tick after reset
    traffic_on = false;
    auto write = bench.queue_write(sysmodel::kCtrl, 2);
    auto read = bench.queue_read(sysmodel::kId);
    bench.wait(read);
    bench.wait(write);
    CHECK_EQ(read->addr_tick, uint64_t(init_delay + 1));
    CHECK_EQ(write->addr_tick, uint64_t(init_delay + 1));
    CHECK_EQ(read->rdata, 0x42524E4Eu);
    CHECK_EQ(read->resp, kOkay);
    CHECK_EQ(write->resp, kOkay);
    CHECK_EQ(bench.read(sysmodel::kCtrl), 2u);
    CHECK_EQ(bench.read(sysmodel::kPeriodNum), 0u);
  }
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

// ---- Random traffic against the model ---------------------------------------------------------------

TEST_CASE(random_lockstep) {
  Bench bench(4000000);
  RandomEnv env;
  RandomTraffic traffic;
  Trace trace;
  traffic.rate = 0.4;
  env.activate_rate = 1.0 / 5000.0;
  bench.page_buffer.ready_rate = 0.5;
  bench.page_buffer.max_latency = 6;
  bench.stimulus = [&](Bench& b) {
    env.drive(b);
    traffic.drive(b);
  };
  uint64_t slverr = 0;
  uint64_t transfers = 0;
  bench.monitor = [&](Bench& b, const Outputs& got) {
    trace.observe(b, got);
    if ((got.bvalid && b.in().bready) || (got.rvalid && b.in().rready)) {
      ++transfers;
      if ((got.bvalid && b.in().bready && got.bresp == kSlverr) || (got.rvalid && b.in().rready && got.rresp == kSlverr))
        ++slverr;
    }
  };
  bench.max_addr_delay = 3;
  bench.max_data_delay = 3;
  bench.bready_rate = 0.6;
  bench.rready_rate = 0.6;
  bench.reset();
  bench.run(300000);
  std::printf("  %llu transfers, %llu refused, %zu second ticks, %zu boundaries, %zu activations, %zu log entries, %zu reboots\n",
              static_cast<unsigned long long>(transfers), static_cast<unsigned long long>(slverr),
              trace.second.size(), trace.boundary.size(), trace.ready.size(), trace.log.entries.size(),
              trace.reboot.size());
  CHECK_GT(trace.second.size(), size_t{200});
  CHECK_GT(trace.boundary.size(), size_t{50});
  CHECK_GT(trace.ready.size(), size_t{5});
  CHECK_GT(trace.log.entries.size(), size_t{100});
  CHECK_GT(transfers, uint64_t{10000});
  CHECK_GT(slverr, uint64_t{500});
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

// ---- Upload commands, page buffer, scrub and telemetry registers ---------------------

TEST_CASE(upload_commands) {
  Bench bench;
  bench.reset();
  bench.run(12);

  // Each upload opcode is forwarded in the tick after its execution tick, and the
  // write ends with OKAY only when the engine accepts it
  std::vector<std::pair<uint64_t, uint32_t>> pulses;
  bench.monitor = [&](Bench& b, const Outputs& got) {
    if (got.upl_cmd_valid) pulses.emplace_back(b.tick(), got.upl_cmd_op | (uint32_t{got.upl_cmd_value} << 16));
  };
  for (uint8_t opcode = 0x1F; opcode <= 0x24; ++opcode) {
    for (int accept = 0; accept < 2; ++accept) {
      pulses.clear();
      bench.in().upl_cmd_accept = accept != 0;
      const uint32_t data = opcode | (random_below(256) << 8) | (random_word() & 0xFFFF0000u);
      auto op = bench.queue_write(sysmodel::kCommand, data);
      bench.wait(op);
      bench.run(3);
      const bool upload = opcode >= 0x20 && opcode <= 0x23;
      CHECK_EQ(op->resp, (upload && accept) ? kOkay : kSlverr);
      if (upload) {
        CHECK_EQ(pulses.size(), size_t{1});
        if (pulses.size() == 1) {
          CHECK_EQ(pulses[0].first, op->exec_tick() + 1);
          CHECK_EQ(pulses[0].second, (data & 0xFFFF00FFu));
        }
      } else {
        CHECK(pulses.empty());
      }
    }
  }

  // REBOOT keeps its own path while upload commands are accepted
  bench.in().upl_cmd_accept = true;
  bench.in().cfg_busy = true;
  CHECK_EQ(bench.write(sysmodel::kCommand, 0x01), kSlverr);
  bench.in().cfg_busy = false;

  // UPLOAD_BUSY, UPLOAD_DONE, FLASH_CRC and UPLOAD_STATUS
  bench.in().upload_busy = true;
  bench.in().flash_crc = 0xCBF43926u;
  bench.in().upload_status = 0x00010203u;
  bench.run(2);
  CHECK_EQ(bench.read(sysmodel::kStatus) & 0x1000u, 0x1000u);
  CHECK_EQ(bench.read(sysmodel::kFlashCrc), 0xCBF43926u);
  CHECK_EQ(bench.read(sysmodel::kUploadStatus), 0x00010203u);
  bench.in().upload_busy = false;
  bench.in().upload_done_pulse = true;
  bench.step();
  bench.in().upload_done_pulse = false;
  bench.run(2);
  CHECK_EQ(bench.read(sysmodel::kStatus) & 0x1000u, 0u);
  CHECK_EQ(bench.read(sysmodel::kIrqStatus), 0x200u);
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

TEST_CASE(page_buffer_timing) {
  Bench bench;
  bench.reset();
  bench.run(12);

  // The stand-in holds ready low for a while, then answers reads late
  struct Seen {
    uint64_t first = 0, handshake = 0;
    bool valid = false;
  } seen;
  uint64_t response_tick = 0;
  bench.monitor = [&](Bench& b, const Outputs& got) {
    if (got.pb_req_valid && !seen.valid) {
      seen.valid = true;
      seen.first = b.tick();
    }
    if (got.pb_req_valid && b.in().pb_req_ready) seen.handshake = b.tick();
    if (b.in().pb_rsp_valid) response_tick = b.tick();
  };

  for (int round = 0; round < 40; ++round) {
    const uint32_t word = random_below(64);
    const uint32_t data = random_word();
    bench.page_buffer.ready_rate = chance(0.5) ? 1.0 : 0.2;
    bench.page_buffer.max_latency = 1 + random_below(8);

    seen = Seen{};
    auto write = bench.queue_write(0x400 + 4 * word, data);
    bench.wait(write);
    CHECK_EQ(write->resp, kOkay);
    CHECK_EQ(seen.first, write->exec_tick());
    CHECK(bench.last().bvalid);
    CHECK_EQ(bench.page_buffer.words[word], data);
    // bvalid first rises in the tick after the handshake
    CHECK(write->done_tick >= seen.handshake + 1);

    seen = Seen{};
    auto read = bench.queue_read(0x400 + 4 * word);
    bench.wait(read);
    CHECK_EQ(read->resp, kOkay);
    CHECK_EQ(read->rdata, data);
    CHECK_EQ(seen.first, read->exec_tick());
    CHECK(read->done_tick >= response_tick + 1);
  }

  // A partial strobe is refused and never forwarded
  bench.page_buffer.ready_rate = 1.0;
  const uint64_t writes = bench.page_buffer.writes;
  CHECK_EQ(bench.write(0x404, 0x12345678u, 0x3), kSlverr);
  CHECK_EQ(bench.page_buffer.writes, writes);

  // A write and a read waiting together: the write goes first
  bench.page_buffer.ready_rate = 0.3;
  for (int round = 0; round < 20; ++round) {
    const uint32_t word = random_below(64);
    const uint32_t data = random_word();
    auto write = bench.queue_write(0x400 + 4 * word, data);
    auto read = bench.queue_read(0x400 + 4 * word);
    bench.wait(write);
    bench.wait(read);
    CHECK_EQ(read->rdata, data);
  }

  // While a PROGRAM runs, writes are refused and never forwarded, reads are served
  bench.page_buffer.ready_rate = 1.0;
  bench.in().upload_status = 0x0005000Au;
  const uint64_t before = bench.page_buffer.writes;
  const uint32_t kept   = bench.page_buffer.words[7];
  CHECK_EQ(bench.write(0x41C, ~kept, 0xF), kSlverr);
  CHECK_EQ(bench.page_buffer.writes, before);
  auto held = bench.queue_read(0x41C);
  bench.wait(held);
  CHECK_EQ(held->resp, kOkay);
  CHECK_EQ(held->rdata, kept);

  // An erase that runs does not refuse them
  bench.in().upload_status = 0x00050009u;
  CHECK_EQ(bench.write(0x41C, ~kept, 0xF), kOkay);
  CHECK_EQ(bench.page_buffer.words[7], ~kept);
  bench.in().upload_status = 0;
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

// An engine that never takes a page-buffer access, or loses a read answer, ends the
// access with SLVERR in tick E + 255, and the bus goes on.
TEST_CASE(page_buffer_timeout) {
  Bench bench;
  bench.reset();
  bench.run(12);

  bench.page_buffer.ready_rate = 0.0;
  const uint64_t writes = bench.page_buffer.writes;
  auto write = bench.queue_write(0x408, 0x55AA55AAu);
  bench.wait(write);
  CHECK_EQ(write->resp, kSlverr);
  CHECK_GE(write->done_tick, write->exec_tick() + 256);
  CHECK_EQ(bench.page_buffer.writes, writes);

  auto read = bench.queue_read(0x408);
  bench.wait(read);
  CHECK_EQ(read->resp, kSlverr);
  CHECK_EQ(read->rdata, 0u);
  CHECK_GE(read->done_tick, read->exec_tick() + 256);

  bench.page_buffer.ready_rate = 1.0;
  bench.page_buffer.lose_reads = 1;
  const uint64_t reads = bench.page_buffer.reads;
  auto lost = bench.queue_read(0x40C);
  bench.wait(lost);
  CHECK_EQ(bench.page_buffer.reads, reads + 1);
  CHECK_EQ(lost->resp, kSlverr);
  CHECK_EQ(lost->rdata, 0u);
  CHECK_GE(lost->done_tick, lost->exec_tick() + 256);

  // The bus and the buffer work afterwards
  CHECK_EQ(bench.write(0x40C, 0x12345678u), kOkay);
  auto again = bench.queue_read(0x40C);
  bench.wait(again);
  CHECK_EQ(again->resp, kOkay);
  CHECK_EQ(again->rdata, 0x12345678u);
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

TEST_CASE(scrub_registers) {
  Bench bench;
  bench.reset();
  bench.run(12);
  for (int kind = 0; kind < 11; ++kind) bench.in().mem_err_counts[kind] = 0x00010000u * kind + 3 * kind + 1;
  bench.in().scrub_pass_ticks = 1234567;
  bench.in().scrub_passes = 89;
  bench.run(2);
  for (int kind = 0; kind < 10; ++kind)
    CHECK_EQ(bench.read(sysmodel::kMemErrFirst + 4 * kind), 0x00010000u * kind + 3 * kind + 1);
  CHECK_EQ(bench.read(0x13C), 0x000A001Fu);
  CHECK_EQ(bench.read(sysmodel::kScrubPeriod), 32u);
  CHECK_EQ(bench.write(0x13C, 0), kSlverr);
  CHECK_EQ(bench.read(0x13C), 0x000A001Fu);
  CHECK_EQ(bench.read(sysmodel::kScrubPassTicks), 1234567u);
  CHECK_EQ(bench.read(sysmodel::kScrubPasses), 89u);

  // SCRUB_SLOW sets the IRQ bit and the sticky STATUS copy until the bit is cleared
  bench.in().scrub_slow_pulse = true;
  bench.step();
  bench.in().scrub_slow_pulse = false;
  bench.run(3);
  CHECK_EQ(bench.read(sysmodel::kIrqStatus), 0x100u);
  CHECK_EQ(bench.read(sysmodel::kStatus) & 0x800u, 0x800u);
  bench.run(100);
  CHECK_EQ(bench.read(sysmodel::kStatus) & 0x800u, 0x800u);
  CHECK_EQ(bench.write(sysmodel::kIrqStatus, 0x100u), kOkay);
  CHECK_EQ(bench.read(sysmodel::kStatus) & 0x800u, 0u);
  CHECK_EQ(bench.write(sysmodel::kScrubPeriod, 17), kOkay);
  CHECK_EQ(int(bench.dut().scrub_period), 17);
  CHECK_EQ(bench.write(sysmodel::kScrubPeriod, 41), kSlverr);
  CHECK_EQ(bench.write(sysmodel::kScrubPeriod, 0), kSlverr);
  CHECK_EQ(int(bench.dut().scrub_period), 17);
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

// ---- Anomaly unit registers ------------------------------------------------------------------

// MEM_ERR10, ACT_ANOM and SEL_ANOMALY read their own sources, refuse writes, clear with
// ACT_CLEAR and fill housekeeping words 39 to 41. The offsets around them stay unmapped.
TEST_CASE(anomaly_registers) {
  Bench bench;
  bench.reset();
  bench.run(12);
  CHECK_EQ(bench.read(0x004), 0x00010001u);
  CHECK_EQ(bench.read(0x13C), 0u);
  CHECK_EQ(bench.read(0x16C), 0u);
  CHECK_EQ(bench.read(0x170), 0u);
  for (uint32_t addr : {0x148u, 0x14Cu, 0x174u, 0x178u, 0x3FCu, 0x500u}) {
    uint8_t resp = kOkay;
    CHECK_EQ(bench.read(addr, &resp), 0u);
    CHECK_EQ(int(resp), int(kSlverr));
    CHECK_EQ(bench.write(addr, 1), kSlverr);
  }
  CHECK_EQ(bench.write(0x16C, 5), kSlverr);
  CHECK_EQ(bench.write(0x170, 5), kSlverr);

  // Gate 5 alone for 37 ticks, then select 3 alone for 21 ticks
  bench.in().gate_request = 1u << 5;
  bench.run(37);
  bench.in().gate_request = 0;
  bench.in().sram_select = 1u << 3;
  bench.run(21);
  bench.in().sram_select = 0;
  bench.in().mem_err_counts[10] = 0x00050007u;
  bench.run(2);
  CHECK_EQ(bench.read(0x16C), 37u);
  CHECK_EQ(bench.read(0x170), 21u);
  CHECK_EQ(bench.read(0x13C), 0x00050007u);
  CHECK_EQ(bench.read(0x134), 0u);
  CHECK_EQ(bench.read(0x088), 0u);
  CHECK_EQ(bench.read(0x094), 0u);
  CHECK_EQ(bench.dut().hk_data[39], 0x00050007u);
  CHECK_EQ(bench.dut().hk_data[40], 37u);
  CHECK_EQ(bench.dut().hk_data[41], 21u);
  CHECK_EQ(bench.dut().hk_data[38], 0u);
  CHECK_EQ(bench.dut().hk_data[23], 0u);

  // MEM_ERR10 reaches word 39 one tick after the port
  std::vector<uint32_t> word39;
  bench.monitor = [&](Bench&, const Outputs& got) { word39.push_back(got.hk_data[39]); };
  bench.in().mem_err_counts[10] = 0x00110022u;
  bench.run(2);
  bench.monitor = nullptr;
  REQUIRE(word39.size() == 2u);
  CHECK_EQ(word39[0], 0x00050007u);
  CHECK_EQ(word39[1], 0x00110022u);

  CHECK_EQ(bench.write(sysmodel::kActClear, 0), kOkay);
  CHECK_EQ(bench.read(0x16C), 0u);
  CHECK_EQ(bench.read(0x170), 0u);
  CHECK_EQ(bench.dut().hk_data[40], 0u);
  CHECK_EQ(bench.dut().hk_data[41], 0u);
  CHECK_EQ(bench.read(0x13C), 0x00110022u);
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

TEST_CASE(telemetry_registers) {
  Bench bench;
  Trace trace;
  bench.reset();
  bench.run(12);

  // Totals count every pulse, including pulses in consecutive ticks
  uint32_t sent = 0, dropped = 0, skipped = 0;
  for (int tick = 0; tick < 3000; ++tick) {
    bench.in().raw_cnt_valid = chance(0.4);
    bench.in().raw_cnt_sent = chance(0.5);
    bench.in().hk_skip_pulse = chance(0.1);
    if (bench.in().raw_cnt_valid) (bench.in().raw_cnt_sent ? sent : dropped) += 1;
    if (bench.in().hk_skip_pulse) ++skipped;
    bench.step();
  }
  bench.in().raw_cnt_valid = false;
  bench.in().hk_skip_pulse = false;
  bench.run(2);
  CHECK_EQ(bench.read(sysmodel::kRawSentTotal), sent);
  CHECK_EQ(bench.read(sysmodel::kRawDroppedTotal), dropped);
  CHECK_EQ(bench.read(sysmodel::kHkSkipped), skipped);

  // CTRL.RAW_EN, RAW_RATE and RAW_BURST drive their ports
  CHECK_EQ(bench.write(sysmodel::kCtrl, 0x4), kOkay);
  CHECK_EQ(bench.write(sysmodel::kRawRate, 65535), kOkay);
  CHECK_EQ(bench.write(sysmodel::kRawBurst, 255), kOkay);
  CHECK_EQ(bench.write(sysmodel::kRawBurst, 0), kSlverr);
  bench.run(2);
  CHECK(bench.dut().raw_en);
  CHECK_EQ(int(bench.dut().raw_rate), 65535);
  CHECK_EQ(int(bench.dut().raw_burst), 255);

  // HIGH_WATER shows both marks
  bench.in().queue_high_water = 16;
  bench.in().slot_high_water = 9;
  bench.run(2);
  CHECK_EQ(bench.read(sysmodel::kHighWater), 0x0910u);

  // hk_due follows every HK_PERIOD-th second tick by one tick
  std::vector<uint64_t> seconds, due;
  bench.monitor = [&](Bench& b, const Outputs& got) {
    if (got.second_tick) seconds.push_back(b.tick());
    if (got.hk_due) due.push_back(b.tick());
  };
  CHECK_EQ(bench.write(sysmodel::kPpsTol, 1), kOkay);
  CHECK_EQ(bench.write(sysmodel::kHkPeriod, 3), kOkay);
  seconds.clear();
  due.clear();
  // PPS edges every 2,000 ticks give second ticks (as jumps) without waiting
  // 64 million ticks
  for (int edge = 0; edge < 10; ++edge) {
    bench.in().pps = true;
    bench.run(1000);
    bench.in().pps = false;
    bench.run(1000);
  }
  bench.monitor = nullptr;
  CHECK(seconds.size() >= 9);
  std::vector<uint64_t> want;
  for (size_t index = 2; index < seconds.size(); index += 3) want.push_back(seconds[index] + 1);
  while (!due.empty() && due.back() > seconds.back() + 1) due.pop_back();
  CHECK(due == want);

  // HK_PERIOD 0 stops the schedule
  CHECK_EQ(bench.write(sysmodel::kHkPeriod, 0), kOkay);
  due.clear();
  bench.monitor = [&](Bench& b, const Outputs& got) {
    if (got.hk_due) due.push_back(b.tick());
  };
  for (int edge = 0; edge < 4; ++edge) {
    bench.in().pps = true;
    bench.run(1000);
    bench.in().pps = false;
    bench.run(1000);
  }
  CHECK(due.empty());
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

// An HK_PERIOD write that executes in the tick of a second tick: that second tick is
// counted against the old period, so with the old period 1 it still makes a packet due
TEST_CASE(hk_period_write_meets_second_tick) {
  Bench bench;
  bench.reset();
  bench.run(12);

  std::vector<uint64_t> seconds, due;
  bench.monitor = [&](Bench& b, const Outputs& got) {
    if (got.second_tick) seconds.push_back(b.tick());
    if (got.hk_due) due.push_back(b.tick());
  };
  CHECK_EQ(bench.write(sysmodel::kPpsTol, 1), kOkay);
  CHECK_EQ(bench.write(sysmodel::kHkPeriod, 1), kOkay);

  // Latency from a PPS edge to its second tick
  auto edge = [&]() {
    const uint64_t rise = bench.tick();
    bench.in().pps = true;
    bench.run(1000);
    bench.in().pps = false;
    bench.run(1000);
    return rise;
  };
  seconds.clear();
  const uint64_t rise = edge();
  REQUIRE(seconds.size() == 1);
  const uint64_t latency = seconds[0] - rise;

  // Start the write a little earlier each try until it executes in the second tick
  bool met = false;
  for (uint64_t lead = 0; lead < 12 && !met; ++lead) {
    CHECK_EQ(bench.write(sysmodel::kHkPeriod, 1), kOkay);
    bench.run(4);
    seconds.clear();
    due.clear();
    const uint64_t next_rise = bench.tick() + 20;
    while (bench.tick() < next_rise) bench.run(1);
    bench.in().pps = true;
    while (bench.tick() + lead < next_rise + latency) bench.run(1);
    BusOpPtr op = bench.queue_write(sysmodel::kHkPeriod, 3);
    bench.run(1000);
    bench.in().pps = false;
    bench.wait(op);
    bench.run(1000);
    REQUIRE(seconds.size() == 1);
    if (op->exec_tick() != seconds[0]) continue;
    met = true;
    CHECK_EQ(int(op->resp), int(kOkay));
    CHECK(std::find(due.begin(), due.end(), seconds[0] + 1) != due.end());
  }
  CHECK(met);
  bench.monitor = nullptr;
  CHECK_EQ(bench.mismatches(), uint64_t{0});
}

int main(int argc, char** argv) { return brn::run(argc, argv); }
