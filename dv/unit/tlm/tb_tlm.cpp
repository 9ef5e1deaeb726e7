// ============================================================================
// tb_tlm.cpp : telemetry unit testbench with zlib CRC checks
// ============================================================================

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <vector>

#include "Vbrn_tlm.h"
#include "Vbrn_tlm___024root.h"
#include "brn_crc.h"
#include "test_runner.h"

namespace {

constexpr int kSources = 9;
constexpr uint32_t kTypeHist = 1;
constexpr uint32_t kTypeLog = 4;
constexpr uint32_t kHistPayload = 74;
constexpr uint32_t kLogOverflow = 0xFF;
constexpr uint32_t kFsmRecover = 0x05;
constexpr uint32_t kTlmUnitCode = 9;
constexpr int kLogDepth = 32;
constexpr int kTablePrescale = 7;

// ---- Period record of the system unit --------------------------------------------

struct Record {
  uint32_t number = 0;
  uint64_t start_time = 0;
  uint32_t start_tick = 0;
  uint32_t length_sec = 0;
  uint32_t length_ticks = 0;
  uint16_t version = 0;
  uint8_t source = 0;
  bool safe = false;
  bool mask_changed = false;
  uint16_t chan_mask = 0;

  void pack(VlWide<7>& bits) const {
    uint32_t words[7] = {number,
                         static_cast<uint32_t>(start_time),
                         static_cast<uint32_t>(start_time >> 32),
                         start_tick,
                         length_sec,
                         length_ticks,
                         uint32_t{version} | uint32_t{source} << 16 | uint32_t{safe} << 18 |
                             uint32_t{mask_changed} << 19};
    for (int index = 0; index < 7; ++index) bits[index] = words[index];
  }
};

struct Half {
  int parity = 0;
  bool flush = false;
  Record record;
  std::vector<uint32_t> counters;
  uint64_t invalid = 0;
};

struct LogEntry {
  uint32_t entry;
  uint64_t time;
};

struct Packet {
  std::vector<uint32_t> words;
  uint64_t offered_time = 0;
};

// ---- Environment --------------------------------------------------------------------

class Env {
 public:
  std::shared_ptr<VerilatedContext> context;
  std::unique_ptr<Vbrn_tlm> dut;
  Vbrn_tlm___024root* root;

  uint64_t now = 0;
  uint64_t mission_time = 1000;
  bool in_reset = false;
  bool gated = true;
  double tready_rate = 0.7;
  double cnt_valid_rate = 0.8;
  double time_jump_rate = 0.0;
  std::array<double, kSources> log_rate{};
  std::array<uint32_t, kSources> log_serial{};

  // System records, shown one tick after hdr_parity
  std::array<Record, 2> records;
  int shown_parity = 0;

  // Histogram side
  std::deque<Half> halves;
  bool half_presented = false;
  bool streaming = false;
  Half streamed;
  int stream_index = 0;
  bool cnt_presented = false;
  std::vector<Half> sent_halves;

  // Log sources, valid held until ready
  std::array<bool, kSources> log_valid{};
  std::array<uint32_t, kSources> log_data{};
  std::vector<LogEntry> accepted;
  uint64_t drops = 0;

  // Stream
  std::vector<Packet> packets;
  Packet current;
  bool offered = false;
  uint64_t hist_sent = 0;
  uint64_t cls_taken = 0;

  Env() : context(brn::make_context()), dut(std::make_unique<Vbrn_tlm>(context.get())) {
    root = dut->rootp;
    dut->clk = 0;
    dut->rst_n = 0;
    clear_inputs();
    dut->eval();
  }

  ~Env() { dut->final(); }

  bool chance(double rate) { return rate > 0 && (brn::rng()() % 1000000) < rate * 1000000; }
  uint32_t random32() { return static_cast<uint32_t>(brn::rng()()); }

  void clear_inputs() {
    dut->log_en = 0;
    dut->m_axis_tready = 0;
    dut->s_half_valid = 0;
    dut->s_half_parity = 0;
    dut->s_half_flush = 0;
    dut->s_cnt_valid = 0;
    dut->s_cnt_data = 0;
    dut->s_cnt_last = 0;
    dut->s_cnt_invalid = 0;
    dut->hdr_chan_mask = 0;
    for (int index = 0; index < 7; ++index) dut->hdr_record[index] = 0;
    dut->s_cls_valid = 0;
    for (int index = 0; index < 6; ++index) dut->s_cls_data[index] = 0;
    dut->s_log_valid = 0;
    for (int index = 0; index < kSources; ++index) dut->s_log_data[index] = 0;
    dut->cfg_wr_valid = 0;
    dut->cfg_wr_bank = 0;
    dut->cfg_wr_table = 0;
    dut->cfg_wr_addr = 0;
    dut->cfg_wr_data = 0;
  }

  void reset(int ticks) {
    in_reset = true;
    dut->rst_n = 0;
    halves.clear();
    half_presented = false;
    streaming = false;
    cnt_presented = false;
    sent_halves.clear();
    log_valid.fill(false);
    accepted.clear();
    drops = 0;
    packets.clear();
    current = Packet();
    offered = false;
    hist_sent = 0;
    for (int index = 0; index < ticks; ++index) {
      step();
      CHECK_EQ(int{dut->s_half_ready}, 0);
      CHECK_EQ(int{dut->s_cls_ready}, 0);
      CHECK_EQ(int{dut->cfg_wr_ready}, 0);
    }
    dut->rst_n = 1;
    in_reset = false;
  }

  void wait_init() {
    brn::Watchdog watchdog(1000);
    while (!dut->init_done) {
      step();
      watchdog.tick();
    }
  }

  // ---- Stimulus -----------------------------------------------------------------

  Half make_half(int parity, bool flush) {
    Half half;
    half.parity = parity;
    half.flush = flush;
    Record& record = half.record;
    record.number = random32();
    record.start_time = uint64_t{random32()} << 32 | random32();
    record.start_tick = random32();
    record.length_sec = random32() % 61;
    record.length_ticks = random32();
    record.version = static_cast<uint16_t>(random32());
    record.source = random32() % 4;
    record.safe = random32() & 1;
    record.mask_changed = random32() & 1;
    record.chan_mask = static_cast<uint16_t>(random32());
    for (int index = 0; index < 64; ++index) half.counters.push_back(random32() >> (random32() % 32));
    half.invalid = uint64_t{random32()} << 32 | random32();
    if (random32() & 1) half.invalid = 0;
    return half;
  }

  void offer_half(int parity, bool flush) { halves.push_back(make_half(parity, flush)); }

  void drive() {
    mission_time += chance(time_jump_rate) ? (random32() % 100000) : 1;
    dut->mission_time = mission_time;
    dut->m_axis_tready = chance(tready_rate);

    // The record of the offered half is in place before the offer
    if (!halves.empty() && !half_presented && !streaming) {
      records[halves.front().parity] = halves.front().record;
      half_presented = true;
    }
    dut->s_half_valid = half_presented;
    dut->s_half_parity = half_presented ? halves.front().parity : 0;
    dut->s_half_flush = half_presented ? halves.front().flush : 0;

    const Record& shown = records[shown_parity];
    shown.pack(dut->hdr_record);
    dut->hdr_chan_mask = shown.chan_mask;

    if (streaming && !cnt_presented && chance(cnt_valid_rate)) cnt_presented = true;
    dut->s_cnt_valid = cnt_presented;
    dut->s_cnt_data = cnt_presented ? streamed.counters[stream_index] : 0;
    dut->s_cnt_last = cnt_presented && stream_index == 63;
    dut->s_cnt_invalid = (cnt_presented && stream_index == 63) ? streamed.invalid : random32();

    uint8_t valids = 0;
    for (int source = 0; source < kSources; ++source) {
      if (!log_valid[source] && chance(log_rate[source])) {
        log_valid[source] = true;
        // Code from the source number, a serial number as argument
        log_data[source] = uint32_t(0x10 + source) << 24 | (log_serial[source]++ & 0xFFFFFF);
      }
      if (log_valid[source]) valids |= 1 << source;
      dut->s_log_data[source] = log_data[source];
    }
    dut->s_log_valid = valids;

    dut->s_cls_valid = chance(0.05);
    for (int index = 0; index < 6; ++index) dut->s_cls_data[index] = random32();
  }

  void step() {
    if (in_reset) {
      bool keep_log_en = dut->log_en;
      clear_inputs();
      dut->log_en = keep_log_en;
      dut->mission_time = ++mission_time;
    } else {
      drive();
    }
    dut->eval();

    bool request = dut->busy || dut->s_half_valid || dut->s_cnt_valid || dut->s_cls_valid ||
                   dut->s_log_valid || dut->cfg_wr_valid;
    bool edge = in_reset || !gated || request;

    bool half_taken = dut->s_half_valid && dut->s_half_ready;
    bool cnt_taken = dut->s_cnt_valid && dut->s_cnt_ready;
    bool word_taken = dut->m_axis_tvalid && dut->m_axis_tready;
    if (!edge && (half_taken || cnt_taken || word_taken)) FAIL_CHECK("handshake with the clock gated at " << now);

    if (edge && !in_reset) observe(half_taken, cnt_taken, word_taken);

    if (edge) {
      dut->clk = 1;
      dut->eval();
    }
    dut->clk = 0;
    dut->eval();
    // Reported with the tick, then cleared so later ticks are checked again
    if (context->gotError()) {
      context->gotError(false);
      FAIL_CHECK("assertion failed at tick " << now);
    }
    ++now;
  }

  void observe(bool half_taken, bool cnt_taken, bool word_taken) {
    shown_parity = dut->hdr_parity;
    if (half_taken) {
      streamed = halves.front();
      halves.pop_front();
      half_presented = false;
      streaming = true;
      stream_index = 0;
    }
    if (cnt_taken) {
      if (!streaming) FAIL_CHECK("counter taken with no readout at " << now);
      cnt_presented = false;
      if (++stream_index == 64) {
        streaming = false;
        sent_halves.push_back(streamed);
      }
    }
    for (int source = 0; source < kSources; ++source) {
      if ((dut->s_log_ready >> source & 1) && log_valid[source]) {
        log_valid[source] = false;
        accepted.push_back({log_data[source], mission_time});
      }
    }
    if (dut->log_drop_pulse) ++drops;
    if (dut->hist_sent) ++hist_sent;
    if (dut->s_cls_valid && dut->s_cls_ready) ++cls_taken;

    if (dut->m_axis_tvalid && current.words.empty() && !offered) {
      offered = true;
      current.offered_time = mission_time;
    }
    if (word_taken) {
      current.words.push_back(dut->m_axis_tdata);
      if (dut->m_axis_tlast) {
        packets.push_back(current);
        current = Packet();
        offered = false;
      }
    }
  }

  void run(uint64_t ticks) {
    for (uint64_t index = 0; index < ticks; ++index) step();
  }

  void run_until_idle(uint64_t budget = 200000) {
    brn::Watchdog watchdog(budget);
    while (!halves.empty() || half_presented || streaming || dut->busy) {
      step();
      watchdog.tick();
    }
    run(4);
  }

  // ---- Checks -------------------------------------------------------------------

  // Framing of every packet: length, format, sequence, time of first offer, CRC.
  void check_framing(uint32_t first_sequence = 0) {
    for (std::size_t index = 0; index < packets.size(); ++index) {
      const Packet& packet = packets[index];
      REQUIRE(packet.words.size() >= 5);
      uint32_t header = packet.words[0];
      uint32_t length = header & 0xFFFF;
      CHECK_EQ(packet.words.size(), std::size_t{length} + 5);
      CHECK_EQ((header >> 16) & 0xFF, 1u);
      CHECK_EQ(packet.words[1], first_sequence + static_cast<uint32_t>(index));
      uint64_t stamp = uint64_t{packet.words[3]} << 32 | packet.words[2];
      CHECK_EQ(stamp, packet.offered_time);
      uint32_t crc = brn::crc32_words(packet.words.data(), packet.words.size() - 1);
      CHECK_EQ(packet.words.back(), crc);
    }
  }

  // Histogram packets in order against the halves the readout side sent.
  void check_hist_packets() {
    std::size_t next = 0;
    for (const Packet& packet : packets) {
      if ((packet.words[0] >> 24) != kTypeHist) continue;
      REQUIRE(next < sent_halves.size());
      const Half& half = sent_halves[next++];
      REQUIRE(packet.words.size() == kHistPayload + 5);
      CHECK_EQ(packet.words[0] & 0xFFFF, kHistPayload);
      const uint32_t* payload = packet.words.data() + 4;
      const Record& record = half.record;
      CHECK_EQ(payload[0], record.number);
      CHECK_EQ(payload[1], static_cast<uint32_t>(record.start_time));
      CHECK_EQ(payload[2], static_cast<uint32_t>(record.start_time >> 32));
      CHECK_EQ(payload[3], record.start_tick);
      CHECK_EQ(payload[4], record.length_sec);
      CHECK_EQ(payload[5], record.length_ticks);
      uint32_t flags = uint32_t{record.version} | uint32_t{record.source} << 16 | uint32_t{record.safe} << 24 |
                       uint32_t{record.mask_changed} << 25 | uint32_t{half.flush} << 26;
      CHECK_EQ(payload[6], flags);
      CHECK_EQ(payload[7], uint32_t{record.chan_mask});
      for (int counter = 0; counter < 64; ++counter) CHECK_EQ(payload[8 + counter], half.counters[counter]);
      CHECK_EQ(payload[72], static_cast<uint32_t>(half.invalid));
      CHECK_EQ(payload[73], static_cast<uint32_t>(half.invalid >> 32));
    }
    CHECK_EQ(next, sent_halves.size());
    CHECK_EQ(hist_sent, sent_halves.size());
  }

  // Log entries against the accepted ones, in order and with the time of
  // acceptance. A run of dropped entries is reported by one LOG_OVERFLOW entry
  // that takes their place in the sequence.
  void check_log_packets(uint32_t own_code = 0) {
    std::size_t next = 0;
    uint64_t reported = 0;
    uint64_t own_seen = 0;
    for (const Packet& packet : packets) {
      if ((packet.words[0] >> 24) != kTypeLog) continue;
      uint32_t length = packet.words[0] & 0xFFFF;
      CHECK(length % 3 == 0 && length >= 3 && length <= 48);
      for (uint32_t entry = 0; entry < length / 3; ++entry) {
        uint32_t code_arg = packet.words[4 + 3 * entry];
        uint64_t time = uint64_t{packet.words[6 + 3 * entry]} << 32 | packet.words[5 + 3 * entry];
        if ((code_arg >> 24) == kLogOverflow) {
          uint32_t count = code_arg & 0xFFFFFF;
          CHECK_GT(count, 0u);
          REQUIRE(next + count <= accepted.size());
          CHECK_GT(time, accepted[next + count - 1].time);
          next += count;
          reported += count;
          continue;
        }
        if (own_code != 0 && code_arg == own_code) {
          ++own_seen;
          continue;
        }
        if (next == accepted.size()) {
          FAIL_CHECK("log entry 0x" << std::hex << code_arg << " was never accepted");
          return;
        }
        CHECK_EQ(code_arg, accepted[next].entry);
        CHECK_EQ(time, accepted[next].time);
        ++next;
      }
    }
    CHECK_EQ(reported, drops);
    CHECK_EQ(next, accepted.size());
    if (own_code != 0) CHECK_EQ(own_seen, 1u);
  }
};

void start(Env& env) {
  env.reset(3);
  env.wait_init();
}

}  // namespace

// ---- Tests ------------------------------------------------------------------------

// Histogram packets of both halves under random backpressure, with time jumps.
TEST_CASE(hist_packets_backpressure) {
  Env env;
  env.tready_rate = 0.4;
  env.cnt_valid_rate = 0.5;
  env.time_jump_rate = 0.01;
  start(env);
  for (int index = 0; index < 24; ++index) env.offer_half(index & 1, (index % 5) == 3);
  env.run_until_idle();
  CHECK_EQ(env.sent_halves.size(), 24u);
  CHECK_EQ(env.packets.size(), 24u);
  env.check_framing();
  env.check_hist_packets();
  CHECK_GT(env.cls_taken, 0u);
}

// A stream stalled for long stretches loses no counter and keeps its word.
TEST_CASE(hist_long_stall) {
  Env env;
  env.cnt_valid_rate = 1.0;
  start(env);
  env.offer_half(1, false);
  env.offer_half(0, true);
  brn::Watchdog watchdog(100000);
  while (env.packets.size() < 2) {
    // Ready comes in rare bursts
    env.tready_rate = (env.now / 500) % 4 == 0 ? 0.9 : 0.0;
    env.step();
    watchdog.tick();
  }
  env.run_until_idle();
  env.check_framing();
  env.check_hist_packets();
}

// Log packets from all sources with random readiness, interleaved with histograms.
TEST_CASE(log_packets) {
  Env env;
  env.tready_rate = 0.6;
  env.log_rate = {0.01, 0.02, 0.005, 0.01, 0.03, 0.002};
  start(env);
  env.dut->log_en = 1;
  for (int round = 0; round < 6; ++round) {
    env.run(3000);
    env.offer_half(round & 1, false);
  }
  env.log_rate.fill(0.0);
  env.run_until_idle();
  int log_packets = 0;
  for (const Packet& packet : env.packets) log_packets += (packet.words[0] >> 24) == kTypeLog;
  CHECK_GT(log_packets, 10);
  CHECK_EQ(env.drops, 0u);
  CHECK_GT(env.accepted.size(), 300u);
  env.check_framing();
  env.check_hist_packets();
  env.check_log_packets();
}

// LOG_EN low: entries wait, the FIFO fills, later entries are dropped and
// reported by one LOG_OVERFLOW entry once room returns.
TEST_CASE(log_overflow) {
  Env env;
  env.tready_rate = 1.0;
  start(env);
  env.dut->log_en = 0;
  env.log_rate = {0.3, 0.3, 0.0, 0.3, 0.0, 0.3};
  brn::Watchdog fill(10000);
  while (env.accepted.size() < kLogDepth + 9) {
    env.step();
    fill.tick();
  }
  env.log_rate.fill(0.0);
  env.run(10);
  CHECK_EQ(env.packets.size(), 0u);
  const uint64_t dropped = env.accepted.size() - kLogDepth;
  CHECK_EQ(env.drops, dropped);
  env.dut->log_en = 1;
  env.run_until_idle();
  REQUIRE(env.packets.size() == 3u);
  CHECK_EQ(env.packets[0].words[0] & 0xFFFF, 48u);
  CHECK_EQ(env.packets[1].words[0] & 0xFFFF, 48u);
  CHECK_EQ(env.packets[2].words[0] & 0xFFFF, 3u);
  CHECK_EQ(env.packets[2].words[4], kLogOverflow << 24 | static_cast<uint32_t>(dropped));
  env.check_framing();
  env.check_log_packets();
}

// With log entries waiting, a histogram half offered in the same tick goes first.
TEST_CASE(hist_before_log) {
  Env env;
  env.tready_rate = 0.5;
  start(env);
  env.log_rate = {0.5, 0, 0, 0, 0, 0};
  env.run(100);
  env.log_rate.fill(0.0);
  env.run(10);
  env.dut->log_en = 1;
  env.offer_half(0, false);
  env.run_until_idle();
  REQUIRE(env.packets.size() >= 2u);
  CHECK_EQ(env.packets[0].words[0] >> 24, kTypeHist);
  CHECK_EQ(env.packets[1].words[0] >> 24, kTypeLog);
  env.check_framing();
  env.check_hist_packets();
  env.check_log_packets();
}

// PRESCALE writes are taken and stored; other table ids are not answered.
TEST_CASE(prescale_table_writes) {
  Env env;
  env.reset(3);
  env.dut->cfg_wr_valid = 1;
  env.dut->cfg_wr_table = kTablePrescale;
  env.step();
  CHECK_EQ(int{env.dut->cfg_wr_ready}, 0);
  env.wait_init();
  std::array<std::array<uint32_t, 17>, 2> written{};
  for (int table = 0; table < 9; ++table) {
    for (int bank = 0; bank < 2; ++bank) {
      for (int addr = 0; addr < 20; ++addr) {
        uint32_t data = env.random32();
        env.dut->cfg_wr_valid = 1;
        env.dut->cfg_wr_bank = bank;
        env.dut->cfg_wr_table = table;
        env.dut->cfg_wr_addr = addr;
        env.dut->cfg_wr_data = data;
        env.dut->eval();
        CHECK_EQ(int{env.dut->cfg_wr_ready}, table == kTablePrescale ? 1 : 0);
        if (table == kTablePrescale && addr < 17) written[bank][addr] = data;
        env.dut->clk = 1;
        env.dut->eval();
        env.dut->clk = 0;
        env.dut->eval();
      }
    }
  }
  env.dut->cfg_wr_valid = 0;
  env.dut->eval();
  for (int bank = 0; bank < 2; ++bank) {
    for (int addr = 0; addr < 17; ++addr) {
      uint64_t code = env.root->brn_tlm__DOT__u_prescale__DOT__u_table__DOT__u_ram__DOT__mem[bank << 5 | addr];
      CHECK_EQ(static_cast<uint32_t>(code), written[bank][addr]);
    }
  }
}

// Reset during a histogram packet and during a log packet; the sequence restarts.
TEST_CASE(reset_mid_packet) {
  Env env;
  env.tready_rate = 0.3;
  env.log_rate = {0.05, 0.05, 0, 0, 0, 0};
  start(env);
  env.dut->log_en = 1;
  env.offer_half(1, false);
  brn::Watchdog watchdog(20000);
  while (env.current.words.size() < 30) {
    env.step();
    watchdog.tick();
  }
  env.reset(2);

  // A half offered from the first tick after reset waits for initialization
  env.offer_half(0, false);
  env.step();
  CHECK_EQ(int{env.dut->s_half_ready}, 0);
  env.wait_init();
  env.run(500);
  env.log_rate.fill(0.0);
  env.run_until_idle();
  env.check_framing();
  env.check_hist_packets();
  env.check_log_packets();
  REQUIRE(!env.packets.empty());
  CHECK_EQ(env.packets[0].words[1], 0u);

  env.log_rate = {0.2, 0.2, 0, 0, 0, 0};
  while (env.current.words.size() < 8) {
    env.step();
    watchdog.tick();
  }
  env.reset(4);
  env.dut->log_en = 1;
  env.log_rate = {0.02, 0, 0.02, 0, 0, 0};
  env.wait_init();
  env.offer_half(1, true);
  env.run(3000);
  env.log_rate.fill(0.0);
  env.run_until_idle();
  env.check_framing();
  env.check_hist_packets();
  env.check_log_packets();
}

// A drop count flipped to nonzero in an idle unit keeps the clock requested
// until its LOG_OVERFLOW entry has left in a packet.
TEST_CASE(drop_count_upset) {
  Env env;
  env.tready_rate = 1.0;
  start(env);
  env.dut->log_en = 1;
  env.run(20);
  REQUIRE(env.dut->busy == 0);

  const uint32_t flipped = 0x000040;
  env.root->brn_tlm__DOT__u_log__DOT__drop_count_reg = flipped;
  env.dut->eval();
  CHECK_EQ(int{env.dut->busy}, 1);
  env.run_until_idle(2000);
  REQUIRE(env.packets.size() == 1u);
  env.check_framing();
  const Packet& packet = env.packets[0];
  CHECK_EQ(packet.words[0] >> 24, kTypeLog);
  CHECK_EQ(packet.words[0] & 0xFFFF, 3u);
  CHECK_EQ(packet.words[4], kLogOverflow << 24 | flipped);
}

// An illegal packetizer state returns to idle and logs FSM_RECOVER.
TEST_CASE(fsm_recover) {
  Env env;
  start(env);
  env.dut->log_en = 1;
  env.root->brn_tlm__DOT__state_reg = 7;
  env.step();
  CHECK_EQ(int{env.root->brn_tlm__DOT__state_reg}, 0);
  env.offer_half(0, false);
  env.run_until_idle();
  env.check_framing();
  env.check_hist_packets();
  env.check_log_packets(kFsmRecover << 24 | kTlmUnitCode);
}

int main(int argc, char** argv) { return brn::run(argc, argv); }
