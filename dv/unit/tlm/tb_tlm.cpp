// ============================================================================
// tb_tlm.cpp : telemetry unit testbench with zlib CRC checks
// ============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <vector>

#include "Vbrn_tlm.h"
#include "Vbrn_tlm___024root.h"
#include "brn_crc.h"
#include "test_runner.h"

namespace {

constexpr int kSources = 9;
constexpr uint32_t kTypeHist = 1;
constexpr uint32_t kTypeRaw = 2;
constexpr uint32_t kTypeHk = 3;
constexpr uint32_t kTypeLog = 4;
constexpr uint32_t kHistPayload = 74;
constexpr uint32_t kRawPayload = 19;
constexpr uint32_t kHkPayload = 42;
constexpr int kClsWords = 15;
constexpr uint64_t kToken = 64000000;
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
  uint64_t offered_tick = 0;
};

// ---- Class records -------------------------------------------------------------------

struct ClassEvent {
  int cls = 0;
  bool ambiguous = false;
  int bank = 0;
  int parity = 0;
  uint32_t t0 = 0;
  int32_t winner = 0;
  int32_t runner = 0;
  uint16_t hit = 0;
  uint8_t pattern = 0;
  std::array<uint16_t, 6> logs{};
  std::array<uint16_t, 16> heights{};
  bool anomalous = false;
  uint8_t score = 0;
  // Filled in when the unit takes the record
  uint64_t take_tick = 0;
  uint32_t take_local = 0;
  uint64_t take_mission = 0;
  uint32_t take_record = 0;
};

template <std::size_t N>
void put_bits(VlWide<N>& wide, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    const int position = lsb + bit;
    const uint32_t mask = 1u << (position % 32);
    if ((value >> bit) & 1) wide[position / 32] |= mask;
    else wide[position / 32] &= ~mask;
  }
}

// Record layout: {anomalous, anomaly score, raw, runner-up, winner, class, ambiguous,
// tag}, raw being {heights, log codes, pattern, hit, t0}
void pack_event(const ClassEvent& event, VlWide<kClsWords>& wide) {
  for (int index = 0; index < kClsWords; ++index) wide[index] = 0;
  put_bits(wide, 0, 32, event.t0);
  put_bits(wide, 32, 1, event.parity);
  put_bits(wide, 33, 1, event.bank);
  put_bits(wide, 34, 1, event.ambiguous);
  put_bits(wide, 35, 5, event.cls);
  put_bits(wide, 40, 18, static_cast<uint32_t>(event.winner) & 0x3FFFF);
  put_bits(wide, 58, 18, static_cast<uint32_t>(event.runner) & 0x3FFFF);
  const int raw = 76;
  put_bits(wide, raw, 32, event.t0);
  put_bits(wide, raw + 32, 16, event.hit);
  put_bits(wide, raw + 48, 6, event.pattern);
  for (int energy = 0; energy < 6; ++energy) put_bits(wide, raw + 54 + 9 * energy, 9, event.logs[energy]);
  for (int channel = 0; channel < 16; ++channel) put_bits(wide, raw + 108 + 16 * channel, 16, event.heights[channel]);
  put_bits(wide, 440, 8, event.score);
  put_bits(wide, 448, 1, event.anomalous);
}

// ---- Raw-event selection, written from the specification ---------------------------

class RawModel {
 public:
  std::array<std::array<uint32_t, 17>, 2> table{};

  struct Outcome {
    bool selected = false;
    bool sent = false;
    bool by_class = false;
    bool by_anomaly = false;
  };

  // Sampling off: the bucket is full and has no last time
  void disable(uint32_t burst) {
    level_ = uint64_t{burst} * kToken;
    fresh_ = true;
  }

  // One event as the sampler takes it; room is the raw buffer's state
  Outcome take(const ClassEvent& event, uint32_t rate, uint32_t burst, bool room) {
    Outcome out;
    const uint32_t word = event.ambiguous ? table[event.bank][16] :
                                            table[event.bank][event.cls / 2];
    const uint32_t prescale = (event.ambiguous || event.cls % 2 == 0) ? (word & 0xFFFF) : (word >> 16);
    out.by_class = advance(counts_[event.ambiguous ? 32 : event.cls], prescale);
    // A flagged event also advances the anomaly count by the ANOMALY prescale
    if (event.anomalous) out.by_anomaly = advance(counts_[33], table[event.bank][16] >> 16);
    out.selected = out.by_class || out.by_anomaly;
    if (!out.selected) return out;

    uint64_t elapsed = 0;
    bool behind = false;
    if (!fresh_) {
      const uint32_t difference = event.t0 - last_;
      if (difference >= 0x80000000u) behind = true;
      else elapsed = difference;
    }
    const uint64_t cap = uint64_t{burst} * kToken;
    level_ = std::min(level_ + elapsed * rate, cap);
    if (level_ >= kToken && room) {
      out.sent = true;
      level_ -= kToken;
    }
    if (!behind) last_ = event.t0;
    fresh_ = false;
    return out;
  }

  uint32_t count(int index) const { return counts_[index]; }

 private:
  // With N = 0 the count stays and selects nothing
  static bool advance(uint32_t& count, uint32_t prescale) {
    if (prescale == 0) return false;
    const bool hit = count == 0;
    count = (count + 1 >= prescale) ? 0 : count + 1;
    return hit;
  }

  std::array<uint32_t, 34> counts_{};
  uint64_t level_ = 0;
  uint32_t last_ = 0;
  bool fresh_ = true;
};

// Payload of a raw-event packet, written from the packet table
std::vector<uint32_t> raw_payload(const ClassEvent& event) {
  std::vector<uint32_t> words(kRawPayload, 0);
  const uint64_t trigger_time = event.take_mission - uint64_t{static_cast<uint32_t>(event.take_local - event.t0)};
  words[0] = event.t0;
  words[1] = static_cast<uint32_t>(trigger_time);
  words[2] = static_cast<uint32_t>(trigger_time >> 32);
  words[3] = uint32_t{event.hit} | uint32_t{event.pattern} << 16 | uint32_t(event.cls) << 24 |
             uint32_t{event.ambiguous} << 29 | uint32_t(event.bank) << 30 | uint32_t(event.parity) << 31;
  words[4] = static_cast<uint32_t>(event.winner);
  words[5] = static_cast<uint32_t>(event.runner);
  words[6] = static_cast<uint32_t>(event.winner - event.runner);
  words[7] = (event.take_record >> 4 & 0xFFFF) | (event.take_record & 3) << 16 | uint32_t{event.score} << 18 |
             uint32_t{event.anomalous} << 26;
  for (int pair = 0; pair < 8; ++pair)
    words[8 + pair] = uint32_t{event.heights[2 * pair]} | uint32_t{event.heights[2 * pair + 1]} << 16;
  for (int pair = 0; pair < 3; ++pair)
    words[16 + pair] = uint32_t{event.logs[2 * pair]} | uint32_t{event.logs[2 * pair + 1]} << 16;
  return words;
}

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
  bool gate_request = true;
  uint64_t held_edges = 0;
  uint64_t gate_errors = 0;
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

  // Raw events: records offered in order, held until taken
  bool raw_source = false;
  std::deque<ClassEvent> cls_queue;
  std::vector<ClassEvent> taken_events;
  struct Count {
    uint64_t tick;
    int parity;
    bool sent;
  };
  std::vector<Count> raw_counts;
  uint32_t local_base = 0x12345678u;
  double flagged_share = 0.2;
  uint64_t bank_records = 0;

  // Housekeeping: data of each tick, due pulses and the unit's pulses
  bool hk_random = false;
  std::array<uint32_t, kHkPayload> hk_words{};
  std::array<uint32_t, kHkPayload> last_hk_words{};
  std::vector<std::array<uint32_t, kHkPayload>> hk_snapshots;
  std::vector<uint64_t> hk_due_ticks;
  std::vector<uint64_t> hk_snapshot_ticks;
  std::vector<uint64_t> hk_skip_ticks;
  bool hk_due_next = false;

  Env() : context(brn::make_context()), dut(std::make_unique<Vbrn_tlm>(context.get())) {
    root = dut->rootp;
    dut->clk_free = 0;
    dut->gate_request = 1;
    dut->rst_n = 0;
    clear_inputs();
    dut->eval();
  }

  ~Env() {
    dut->final();
    brn::write_coverage(*context);
  }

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
    for (int index = 0; index < kClsWords; ++index) dut->s_cls_data[index] = 0;
    dut->s_log_valid = 0;
    for (int index = 0; index < kSources; ++index) dut->s_log_data[index] = 0;
    dut->cfg_wr_valid = 0;
    dut->cfg_wr_bank = 0;
    dut->cfg_wr_table = 0;
    dut->cfg_wr_addr = 0;
    dut->cfg_wr_data = 0;
    dut->hk_due = 0;
    for (uint32_t index = 0; index < kHkPayload; ++index) dut->hk_data[index] = 0;
    dut->s_scrub_valid = 0;
    dut->s_scrub_addr = 0;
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
    cls_queue.clear();
    taken_events.clear();
    raw_counts.clear();
    hk_snapshots.clear();
    hk_due_ticks.clear();
    hk_snapshot_ticks.clear();
    hk_skip_ticks.clear();
    hk_due_next = false;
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

    uint16_t valids = 0;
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

    dut->local_tick = static_cast<uint32_t>(local_base + now);
    dut->bank_records = bank_records;
    if (raw_source) {
      dut->s_cls_valid = !cls_queue.empty();
      if (!cls_queue.empty()) pack_event(cls_queue.front(), dut->s_cls_data);
    } else {
      dut->s_cls_valid = chance(0.05);
      for (int index = 0; index < kClsWords; ++index) dut->s_cls_data[index] = random32();
    }

    if (hk_random)
      for (auto& word : hk_words)
        if (chance(0.3)) word = random32();
    for (uint32_t index = 0; index < kHkPayload; ++index) dut->hk_data[index] = hk_words[index];
    dut->hk_due = hk_due_next;
    hk_due_next = false;
  }

  void request_hk() { hk_due_next = true; }

  ClassEvent& offer_event(const ClassEvent& event) {
    cls_queue.push_back(event);
    return cls_queue.back();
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
    dut->gate_request = gate_request;
    dut->eval();

    bool request = dut->busy || dut->s_half_valid || dut->s_cnt_valid || dut->s_cls_valid ||
                   dut->s_log_valid || dut->cfg_wr_valid || dut->hk_due || dut->s_scrub_valid;
    bool edge = in_reset || !gated || request;
    bool open = in_reset || gate_request;

    bool half_taken = dut->s_half_valid && dut->s_half_ready;
    bool cnt_taken = dut->s_cnt_valid && dut->s_cnt_ready;
    bool word_taken = dut->m_axis_tvalid && dut->m_axis_tready;
    if (!edge && (half_taken || cnt_taken || word_taken)) FAIL_CHECK("handshake with the clock gated at " << now);

    // Nothing is taken in a tick the unit's own gate holds back
    if (edge && open && !in_reset) observe(half_taken, cnt_taken, word_taken);

    if (edge) {
      dut->clk_free = 1;
      dut->eval();
      check_gate(open);
      if (!open) ++held_edges;
    }
    dut->clk_free = 0;
    dut->eval();
    check_gate(false);
    // Reported with the tick, then cleared so later ticks are checked again
    if (context->gotError()) {
      context->gotError(false);
      FAIL_CHECK("assertion failed at tick " << now);
    }
    last_hk_words = hk_words;
    ++now;
  }

  bool unit_clock() const { return root->brn_tlm__DOT__clk != 0; }

  void check_gate(bool expected) {
    if (unit_clock() == expected) return;
    if (gate_errors++ == 0)
      FAIL_CHECK("unit clock " << unit_clock() << " with clk_free " << int{dut->clk_free} << " at " << now);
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
    if (dut->s_cls_valid && dut->s_cls_ready) {
      ++cls_taken;
      if (raw_source) {
        ClassEvent event = cls_queue.front();
        cls_queue.pop_front();
        event.take_tick = now;
        event.take_local = dut->local_tick;
        event.take_mission = mission_time;
        event.take_record = static_cast<uint32_t>(bank_records >> (20 * event.bank)) & 0xFFFFF;
        taken_events.push_back(event);
      }
    }
    if (dut->raw_cnt_valid) raw_counts.push_back({now, dut->raw_cnt_parity, dut->raw_cnt_sent != 0});
    if (dut->hk_due) hk_due_ticks.push_back(now);
    if (dut->hk_snapshot_pulse) {
      hk_snapshot_ticks.push_back(now);
      hk_snapshots.push_back(last_hk_words);
    }
    if (dut->hk_skip_pulse) hk_skip_ticks.push_back(now);

    if (dut->m_axis_tvalid && current.words.empty() && !offered) {
      offered = true;
      current.offered_time = mission_time;
      current.offered_tick = now;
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
    while (!halves.empty() || half_presented || streaming || dut->busy || !cls_queue.empty() || hk_due_next) {
      step();
      watchdog.tick();
    }
    run(4);
  }

  // Steps until the packet being sent holds the given number of words
  void run_until_words(std::size_t count, brn::Watchdog& watchdog) {
    while (current.words.size() < count) {
      step();
      watchdog.tick();
    }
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

// ---- Raw-event and housekeeping checks ---------------------------------------------

// Runs the model over the taken events in order and compares its outcome
// with the counts the unit reported. Returns the events the model sends.
std::vector<ClassEvent> check_raw_counts(Env& env, RawModel& model, uint32_t rate, uint32_t burst) {
  std::vector<ClassEvent> sent;
  std::size_t next_count = 0;
  uint64_t mismatches = 0;
  for (const ClassEvent& event : env.taken_events) {
    const RawModel::Outcome outcome = model.take(event, rate, burst, true);
    if (!outcome.selected) continue;
    if (next_count >= env.raw_counts.size()) {
      FAIL_CHECK("selected event with t0 " << event.t0 << " has no count");
      return sent;
    }
    const Env::Count& count = env.raw_counts[next_count++];
    if (count.sent != outcome.sent || count.parity != event.parity) {
      if (++mismatches <= 3)
        FAIL_CHECK("event t0 " << event.t0 << ": sent " << count.sent << ", model " << outcome.sent);
    }
    // The count leaves six ticks after the take
    CHECK_EQ(count.tick, event.take_tick + 6);
    if (outcome.sent) sent.push_back(event);
  }
  CHECK_EQ(next_count, env.raw_counts.size());
  return sent;
}

void check_raw_packets(const Env& env, const std::vector<ClassEvent>& sent) {
  std::size_t next = 0;
  for (const Packet& packet : env.packets) {
    if ((packet.words[0] >> 24) != kTypeRaw) continue;
    REQUIRE(packet.words.size() == kRawPayload + 5);
    CHECK_EQ(packet.words[0] & 0xFFFF, kRawPayload);
    REQUIRE(next < sent.size());
    const std::vector<uint32_t> want = raw_payload(sent[next++]);
    for (uint32_t word = 0; word < kRawPayload; ++word) CHECK_EQ(packet.words[4 + word], want[word]);
  }
  CHECK_EQ(next, sent.size());
}

// Each housekeeping packet carries the data of the tick before its snapshot
// pulse; every due request is sent, skipped or still pending.
void check_hk_packets(const Env& env) {
  std::size_t next = 0;
  for (const Packet& packet : env.packets) {
    if ((packet.words[0] >> 24) != kTypeHk) continue;
    REQUIRE(packet.words.size() == kHkPayload + 5);
    REQUIRE(next < env.hk_snapshots.size());
    const auto& want = env.hk_snapshots[next++];
    for (uint32_t word = 0; word < kHkPayload; ++word) CHECK_EQ(packet.words[4 + word], want[word]);
  }
  CHECK_EQ(next, env.hk_snapshots.size());
  CHECK_EQ(env.hk_snapshot_ticks.size() + env.hk_skip_ticks.size(), env.hk_due_ticks.size());

  // A skip follows a due request by one tick, while an earlier request waits
  for (uint64_t skip : env.hk_skip_ticks) {
    const bool due = std::find(env.hk_due_ticks.begin(), env.hk_due_ticks.end(), skip - 1) != env.hk_due_ticks.end();
    CHECK(due);
    const bool started = std::find(env.hk_snapshot_ticks.begin(), env.hk_snapshot_ticks.end(), skip) !=
                         env.hk_snapshot_ticks.end();
    CHECK(!started);
  }
}

void start(Env& env) {
  env.reset(3);
  env.wait_init();
}

void write_prescale(Env& env, RawModel& model, int bank, int word, uint32_t data) {
  env.dut->cfg_wr_valid = 1;
  env.dut->cfg_wr_bank = bank;
  env.dut->cfg_wr_table = kTablePrescale;
  env.dut->cfg_wr_addr = word;
  env.dut->cfg_wr_data = data;
  brn::Watchdog watchdog(100);
  for (;;) {
    env.dut->eval();
    const bool taken = env.dut->cfg_wr_ready;
    env.step();
    watchdog.tick();
    if (taken) break;
  }
  env.dut->cfg_wr_valid = 0;
  model.table[bank][word] = data;
}

// Prescale per class (index 32 for ambiguous events) and the ANOMALY prescale, both
// banks alike
void load_prescale(Env& env, RawModel& model, const std::array<uint16_t, 33>& prescale, uint16_t anomaly = 0) {
  for (int bank = 0; bank < 2; ++bank) {
    for (int word = 0; word < 16; ++word)
      write_prescale(env, model, bank, word, uint32_t{prescale[2 * word]} | uint32_t{prescale[2 * word + 1]} << 16);
    write_prescale(env, model, bank, 16, uint32_t{prescale[32]} | uint32_t{anomaly} << 16);
  }
}

// A spectrometer-like mix: protons and electrons common, heavy ions rare
int draw_class(std::mt19937_64& random) {
  const int roll = static_cast<int>(random() % 1000);
  if (roll < 640) return static_cast<int>(random() % 12);
  if (roll < 800) return 12 + static_cast<int>(random() % 6);
  if (roll < 920) return 18 + static_cast<int>(random() % 6);
  if (roll < 960) return 30 + static_cast<int>(random() % 2);
  if (roll < 990) return 24 + static_cast<int>(random() % 4);
  return 28 + static_cast<int>(random() % 2);
}

ClassEvent make_event(Env& env, uint32_t t0) {
  ClassEvent event;
  event.cls = draw_class(brn::rng());
  event.ambiguous = env.chance(0.05);
  event.bank = env.random32() & 1;
  event.parity = env.random32() & 1;
  event.t0 = t0;
  event.winner = static_cast<int32_t>(env.random32() % 4000) - 1000;
  event.runner = event.winner - static_cast<int32_t>(env.random32() % 300);
  event.hit = static_cast<uint16_t>(env.random32());
  event.pattern = env.random32() & 0x3F;
  for (auto& code : event.logs) code = env.random32() % 305;
  for (auto& height : event.heights) height = static_cast<uint16_t>(env.random32());
  event.anomalous = env.chance(env.flagged_share);
  event.score = static_cast<uint8_t>(env.random32() % 129);
  return event;
}

// Offers events spaced like the classifier output (at least 146 ticks apart),
// with trigger times drawn for the given rate and some reordering
void run_events(Env& env, int events, double rate_per_second, bool compress_time) {
  std::exponential_distribution<double> gap(rate_per_second / 64e6);
  double trigger = 1e6;
  uint64_t next_offer = env.now + 10;
  for (int index = 0; index < events; ++index) {
    const double step = gap(brn::rng());
    trigger += step;
    const uint32_t jitter = env.random32() % 200;
    const uint32_t t0 = static_cast<uint32_t>(static_cast<uint64_t>(trigger) - jitter);
    const uint64_t spacing = compress_time ? 146 + env.random32() % 200 : std::max<uint64_t>(146, static_cast<uint64_t>(step));
    next_offer += spacing;
    while (env.now < next_offer) env.step();
    env.offer_event(make_event(env, t0));
  }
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
        env.dut->clk_free = 1;
        env.dut->eval();
        env.dut->clk_free = 0;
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
  env.run_until_words(30, watchdog);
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
  env.run_until_words(8, watchdog);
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
  env.root->brn_tlm__DOT__state_reg = 15;
  env.step();
  CHECK_EQ(int{env.root->brn_tlm__DOT__state_reg}, 0);
  env.offer_half(0, false);
  env.run_until_idle();
  env.check_framing();
  env.check_hist_packets();
  env.check_log_packets(kFsmRecover << 24 | kTlmUnitCode);
}

// A packetizer upset from idle into a histogram header, with no half handed over,
// waits for counters that never come. The packet is closed with its CRC word after
// the source time-out, stamped with the first offer of its own word 0, without
// hist_sent. FSM_RECOVER is logged, and the next half is sent in full.
TEST_CASE(counters_never_come_recover) {
  Env env;
  env.tready_rate = 1.0;
  start(env);
  env.dut->log_en = 1;

  // A first histogram packet leaves its kind and length behind, as in flight
  env.offer_half(0, false);
  env.run_until_idle();
  env.check_framing();
  env.check_hist_packets();
  env.packets.clear();
  env.sent_halves.clear();
  env.hist_sent = 0;

  REQUIRE(env.root->brn_tlm__DOT__state_reg == 0);
  const uint64_t planted = env.now;
  env.root->brn_tlm__DOT__state_reg = 1;
  env.step();
  env.run_until_idle(3000);
  REQUIRE(env.packets.size() >= 1u);

  // Header, record and CRC, closed with tlast and a good CRC after the time-out
  const Packet cut = env.packets[0];
  CHECK_EQ(cut.words[0] >> 24, kTypeHist);
  CHECK_EQ(cut.words[1], 1u);
  CHECK_EQ(cut.words.size(), std::size_t{4 + 8 + 1});
  CHECK_EQ(cut.words.back(), brn::crc32_words(cut.words.data(), cut.words.size() - 1));
  CHECK_EQ(uint64_t{cut.words[3]} << 32 | cut.words[2], cut.offered_time);
  CHECK_GE(env.now - planted, uint64_t{1024});
  CHECK_EQ(env.hist_sent, 0u);
  env.packets.erase(env.packets.begin());

  env.offer_half(1, false);
  env.run_until_idle();
  env.check_framing(2);
  env.check_hist_packets();
  env.check_log_packets(kFsmRecover << 24 | kTlmUnitCode);
  int recover_entries = 0;
  for (const Packet& packet : env.packets)
    if ((packet.words[0] >> 24) == kTypeLog)
      for (std::size_t word = 4; word + 1 < packet.words.size(); word += 3)
        recover_entries += packet.words[word] == (kFsmRecover << 24 | kTlmUnitCode);
  CHECK_EQ(recover_entries, 1);
}

// The counter index of a histogram packet lowered by an upset in the middle of the
// readout: every counter of the half is still loaded, then the packetizer waits for
// counters that never come. The source time-out closes the packet with its CRC word
// and no hist_sent, FSM_RECOVER is logged once, and the next half is sent in full.
TEST_CASE(counter_index_upset_cut_short) {
  Env env;
  env.tready_rate = 1.0;
  env.cnt_valid_rate = 1.0;
  start(env);
  env.dut->log_en = 1;
  env.offer_half(1, false);
  brn::Watchdog watchdog(2000);
  while (!(env.root->brn_tlm__DOT__state_reg == 3 && env.root->brn_tlm__DOT__index_reg == 40)) {
    env.step();
    watchdog.tick();
  }

  // The checker ties s_cnt_last to index 63, which the upset breaks on purpose, so
  // assertions are off until the last counter is taken.
  const uint64_t planted = env.now;
  env.context->assertOn(false);
  env.root->brn_tlm__DOT__index_reg = 40 - 32;
  brn::Watchdog readout(2000);
  while (env.streaming) {
    env.step();
    readout.tick();
  }
  env.step();
  env.context->assertOn(true);
  env.run_until_idle(3000);

  REQUIRE(env.packets.size() >= 1u);
  const Packet cut = env.packets[0];
  CHECK_EQ(cut.words[0] >> 24, kTypeHist);
  CHECK_EQ(cut.words[0] & 0xFFFF, kHistPayload);
  CHECK_EQ(cut.words[1], 0u);
  CHECK_EQ(uint64_t{cut.words[3]} << 32 | cut.words[2], cut.offered_time);
  REQUIRE(cut.words.size() == std::size_t{4 + 8 + 64 + 1});
  REQUIRE(env.sent_halves.size() == 1u);
  for (int counter = 0; counter < 64; ++counter) CHECK_EQ(cut.words[12 + counter], env.sent_halves[0].counters[counter]);
  CHECK_EQ(cut.words.back(), brn::crc32_words(cut.words.data(), cut.words.size() - 1));
  CHECK_GE(env.now - planted, uint64_t{1024});
  CHECK_EQ(env.hist_sent, 0u);
  env.packets.erase(env.packets.begin());
  env.sent_halves.clear();

  env.offer_half(0, false);
  env.run_until_idle();
  env.check_framing(1);
  env.check_hist_packets();
  int recover_entries = 0;
  for (const Packet& packet : env.packets)
    if ((packet.words[0] >> 24) == kTypeLog)
      for (std::size_t word = 4; word + 1 < packet.words.size(); word += 3)
        recover_entries += packet.words[word] == (kFsmRecover << 24 | kTlmUnitCode);
  CHECK_EQ(recover_entries, 1);
}

// Upsets in single copies of the packet number leave the numbering unbroken.
TEST_CASE(sequence_upsets_voted) {
  Env env;
  env.tready_rate = 0.7;
  start(env);
  for (int index = 0; index < 6; ++index) env.offer_half(index & 1, false);
  brn::Watchdog watchdog(200000);
  int flips = 0;
  while (env.packets.size() < 6) {
    env.step();
    watchdog.tick();
    if (env.now % 13 == 0) {
      const uint32_t mask = 1u << (env.random32() % 32);
      const int copy = flips % 3;
      if (copy == 0) env.root->brn_tlm__DOT__u_sequence__DOT__copy_a_reg ^= mask;
      if (copy == 1) env.root->brn_tlm__DOT__u_sequence__DOT__copy_b_reg ^= mask;
      if (copy == 2) env.root->brn_tlm__DOT__u_sequence__DOT__copy_c_reg ^= mask;
      ++flips;
    }
  }
  env.run_until_idle();
  CHECK_GT(flips, 10);
  env.check_framing();
  env.check_hist_packets();
}

// ---- Raw events ---------------------------------------------------------------------

// 200,000 events a second with a prescale that favours rare classes: the exact
// set of raw events sent and dropped follows the token bucket of the model.
TEST_CASE(raw_selection_rare_classes) {
  Env env;
  env.tready_rate = 1.0;
  env.raw_source = true;
  start(env);
  RawModel model;
  std::array<uint16_t, 33> prescale{};
  for (int cls = 0; cls < 12; ++cls) prescale[cls] = 200;
  for (int cls = 12; cls < 18; ++cls) prescale[cls] = 50;
  for (int cls = 18; cls < 24; ++cls) prescale[cls] = 20;
  for (int cls = 24; cls < 30; ++cls) prescale[cls] = 1;
  prescale[30] = 0;
  prescale[31] = 1000;
  prescale[32] = 10;
  load_prescale(env, model, prescale);
  env.bank_records = 0x12345ull << 20 | 0xABCD1ull;
  const uint32_t rate = 2000, burst = 8;
  env.dut->raw_rate = rate;
  env.dut->raw_burst = burst;
  env.run(3);
  model.disable(burst);
  env.dut->raw_en = 1;

  run_events(env, 6000, 200000.0, false);
  env.run_until_idle(400000);
  const std::vector<ClassEvent> sent = check_raw_counts(env, model, rate, burst);
  uint64_t dropped = 0;
  for (const auto& count : env.raw_counts) dropped += !count.sent;
  CHECK_GT(sent.size(), 20u);
  CHECK_GT(dropped, 200u);
  check_raw_packets(env, sent);
  env.check_framing();
  std::printf("  taken %zu, sent %zu, dropped %llu\n", env.taken_events.size(), sent.size(),
              static_cast<unsigned long long>(dropped));
}

// 1,000 events a second with no prescale and no practical limit: every event is sent.
TEST_CASE(raw_no_limit) {
  Env env;
  env.tready_rate = 1.0;
  env.raw_source = true;
  start(env);
  RawModel model;
  std::array<uint16_t, 33> prescale{};
  prescale.fill(1);
  load_prescale(env, model, prescale);
  env.dut->raw_rate = 65535;
  env.dut->raw_burst = 255;
  env.run(3);
  model.disable(255);
  env.dut->raw_en = 1;
  run_events(env, 400, 1000.0, true);
  env.run_until_idle(400000);
  const std::vector<ClassEvent> sent = check_raw_counts(env, model, 65535, 255);
  CHECK_EQ(sent.size(), 400u);
  CHECK_EQ(env.raw_counts.size(), 400u);
  check_raw_packets(env, sent);
  env.check_framing();
}

// A stalled stream fills the two-entry raw buffer; later events with a token
// are dropped and keep the bucket level.
TEST_CASE(raw_buffer_full) {
  Env env;
  env.tready_rate = 0.0;
  env.raw_source = true;
  start(env);
  RawModel model;
  std::array<uint16_t, 33> prescale{};
  prescale.fill(1);
  load_prescale(env, model, prescale);
  env.dut->raw_rate = 100;
  env.dut->raw_burst = 4;
  env.run(3);
  model.disable(4);
  env.dut->raw_en = 1;
  run_events(env, 12, 50000.0, true);
  env.run(300);

  std::vector<ClassEvent> sent;
  for (const ClassEvent& event : env.taken_events) {
    const RawModel::Outcome outcome = model.take(event, 100, 4, sent.size() < 2);
    if (outcome.sent) sent.push_back(event);
  }
  REQUIRE(env.raw_counts.size() == 12u);
  uint64_t dut_sent = 0;
  for (const auto& count : env.raw_counts) dut_sent += count.sent;
  CHECK_EQ(dut_sent, 2u);
  CHECK_EQ(sent.size(), 2u);
  env.tready_rate = 1.0;
  env.run_until_idle();
  check_raw_packets(env, sent);
  env.check_framing();
}

// With RAW_EN low nothing is counted and records are still taken at once;
// setting it starts with a full bucket.
TEST_CASE(raw_enable) {
  Env env;
  env.tready_rate = 1.0;
  env.raw_source = true;
  start(env);
  RawModel model;
  std::array<uint16_t, 33> prescale{};
  prescale.fill(1);
  load_prescale(env, model, prescale);
  env.dut->raw_rate = 0;
  env.dut->raw_burst = 3;
  run_events(env, 20, 100000.0, true);
  env.run_until_idle();
  CHECK_EQ(env.taken_events.size(), 20u);
  CHECK(env.raw_counts.empty());
  CHECK(env.packets.empty());

  // Rate 0: exactly the burst is sent, then every selected event is dropped
  env.taken_events.clear();
  model.disable(3);
  env.dut->raw_en = 1;
  run_events(env, 10, 100000.0, true);
  env.run_until_idle();
  const std::vector<ClassEvent> sent = check_raw_counts(env, model, 0, 3);
  CHECK_EQ(sent.size(), 3u);
  check_raw_packets(env, sent);

  // Off and on again refills the bucket
  env.dut->raw_en = 0;
  env.run(5);
  env.taken_events.clear();
  env.raw_counts.clear();
  env.packets.clear();
  model.disable(3);
  env.dut->raw_en = 1;
  run_events(env, 5, 100000.0, true);
  env.run_until_idle();
  CHECK_EQ(check_raw_counts(env, model, 0, 3).size(), 3u);
}

// A larger RAW_BURST written while sampling is off and the clock is gated fills the
// bucket to the new cap, and the gate closes again once it is full.
TEST_CASE(raw_burst_raised_while_gated) {
  Env env;
  env.tready_rate = 1.0;
  env.raw_source = true;

  // The bucket is filled to 3 during the initialization, when the clock runs
  env.dut->raw_rate = 0;
  env.dut->raw_burst = 3;
  start(env);
  RawModel model;
  std::array<uint16_t, 33> prescale{};
  prescale.fill(1);
  load_prescale(env, model, prescale);
  env.run(20);
  REQUIRE(env.dut->busy == 0);

  env.dut->raw_burst = 9;
  env.dut->eval();
  CHECK_EQ(int{env.dut->busy}, 1);
  env.run(20);
  CHECK_EQ(int{env.dut->busy}, 0);

  // Rate 0: exactly the new burst is sent
  model.disable(9);
  env.dut->raw_en = 1;
  run_events(env, 15, 100000.0, true);
  env.run_until_idle();
  const std::vector<ClassEvent> sent = check_raw_counts(env, model, 0, 9);
  CHECK_EQ(sent.size(), 9u);
  CHECK_EQ(env.raw_counts.size(), 15u);
  check_raw_packets(env, sent);
}

// The unit's own gate closed in the middle of a histogram packet. The unit clock stays
// low, the packet and the outputs hold, and new log entries wait at their sources. With
// the gate open again the packet and the entries leave as the model expects.
TEST_CASE(own_gate_holds_work) {
  Env env;
  env.gated = false;
  env.tready_rate = 1.0;
  env.cnt_valid_rate = 1.0;
  env.raw_source = true;
  start(env);
  env.dut->log_en = 1;
  env.offer_half(1, false);
  brn::Watchdog watchdog(2000);
  env.run_until_words(30, watchdog);
  REQUIRE(env.streaming);

  auto held_state = [&env]() {
    const Vbrn_tlm& d = *env.dut;
    return std::vector<uint64_t>{d.m_axis_tvalid,     d.m_axis_tdata,
                                 d.m_axis_tlast,      d.s_half_ready,
                                 d.s_cnt_ready,       d.s_cls_ready,
                                 d.hdr_parity,        d.hist_sent,
                                 d.log_drop_pulse,    d.hk_snapshot_pulse,
                                 d.hk_skip_pulse,     d.raw_cnt_valid,
                                 d.busy,              d.init_done,
                                 env.root->brn_tlm__DOT__state_reg,
                                 env.root->brn_tlm__DOT__index_reg};
  };
  const std::vector<uint64_t> before = held_state();

  // Gate closed
  constexpr uint64_t kClosed = 200;
  env.gate_request = false;
  env.log_rate = {0.2, 0, 0.2, 0, 0, 0};
  uint64_t changed = 0;
  for (uint64_t tick = 0; tick < kClosed; ++tick) {
    env.step();
    changed += held_state() != before;
  }
  CHECK_EQ(changed, uint64_t{0});
  CHECK_EQ(env.held_edges, kClosed);
  CHECK(env.log_valid[0] && env.log_valid[2]);
  CHECK(env.accepted.empty());

  // Gate open
  env.gate_request = true;
  env.log_rate.fill(0.0);
  env.run_until_idle();
  CHECK_EQ(env.gate_errors, uint64_t{0});
  CHECK_EQ(env.sent_halves.size(), 1u);
  CHECK_EQ(env.accepted.size(), 2u);
  env.check_framing();
  env.check_hist_packets();
  env.check_log_packets();
}

// An uncorrectable PRESCALE word reads as 0: the class is never selected, the read is
// reported, and every such read raises param_ue of bank 0 for one tick.
TEST_CASE(raw_prescale_uncorrectable) {
  Env env;
  env.tready_rate = 1.0;
  env.raw_source = true;
  start(env);
  RawModel model;
  std::array<uint16_t, 33> prescale{};
  prescale.fill(1);
  load_prescale(env, model, prescale);
  env.dut->raw_rate = 65535;
  env.dut->raw_burst = 255;
  env.run(3);
  model.disable(255);
  env.dut->raw_en = 1;

  // Two flipped bits in word 3 of bank 0 (classes 6 and 7)
  auto& word = env.root->brn_tlm__DOT__u_prescale__DOT__u_table__DOT__u_ram__DOT__mem[3];
  word ^= 0x5ull;
  model.table[0][3] = 0;
  uint64_t uncorrectable = 0;
  int reported[2] = {0, 0};
  for (int index = 0; index < 30; ++index) {
    ClassEvent event = make_event(env, 1000 * index);
    event.cls = 6 + (index & 1);
    event.ambiguous = false;
    event.bank = index % 3 == 0 ? 1 : 0;
    env.offer_event(event);
    for (int tick = 0; tick < 40; ++tick) {
      env.step();
      uncorrectable += env.dut->fn_uncorrectable;
      reported[0] += env.dut->param_ue & 1;
      reported[1] += (env.dut->param_ue >> 1) & 1;
    }
  }
  CHECK_EQ(reported[0], 20);
  CHECK_EQ(reported[1], 0);
  env.run_until_idle();
  const std::vector<ClassEvent> sent = check_raw_counts(env, model, 65535, 255);
  CHECK_EQ(sent.size(), 10u);
  CHECK_EQ(uncorrectable, 20u);
  check_raw_packets(env, sent);
}

// ---- Flagged events -----------------------------------------------------------------

// Sampling on with a bucket that never runs dry, so every selected event is sent
void open_sampler(Env& env, RawModel& model, uint32_t rate = 65535, uint32_t burst = 255) {
  env.dut->raw_rate = rate;
  env.dut->raw_burst = burst;
  env.run(3);
  model.disable(burst);
  env.dut->raw_en = 1;
}

// Events of the given kind, spaced like the classifier output so that every
// selected event with a token finds room in the raw buffer
constexpr int kEventSpacing = 160;

void offer_flagged(Env& env, int events, int cls, bool ambiguous, double flagged_share) {
  for (int index = 0; index < events; ++index) {
    ClassEvent event = make_event(env, 5000 + 3000 * static_cast<uint32_t>(index));
    event.cls = cls < 0 ? static_cast<int>(env.random32() % 32) : cls;
    event.ambiguous = ambiguous;
    event.anomalous = env.chance(flagged_share);
    env.offer_event(event);
    env.run(kEventSpacing);
  }
  env.run_until_idle();
}

struct Selection {
  uint64_t by_class = 0;
  uint64_t by_anomaly = 0;
  uint64_t selected = 0;
};

// Selections of the model over the taken events, with a model of its own
Selection count_selections(const Env& env, const RawModel& loaded) {
  RawModel model = loaded;
  Selection result;
  for (const ClassEvent& event : env.taken_events) {
    const RawModel::Outcome outcome = model.take(event, 0, 255, true);
    result.by_class += outcome.by_class;
    result.by_anomaly += outcome.by_anomaly;
    result.selected += outcome.selected;
  }
  return result;
}

// Class prescale 1 with an ANOMALY prescale of 8, then of 0: every event is selected
// once, with one count and one packet, and the anomaly count advances on flagged events.
TEST_CASE(raw_flagged_class_prescale_one) {
  for (uint16_t anomaly : {uint16_t{8}, uint16_t{0}}) {
    Env env;
    env.tready_rate = 1.0;
    env.raw_source = true;
    start(env);
    RawModel model;
    std::array<uint16_t, 33> prescale{};
    prescale.fill(1);
    load_prescale(env, model, prescale, anomaly);
    open_sampler(env, model);
    const RawModel loaded = model;
    offer_flagged(env, 120, -1, false, 0.5);
    const std::vector<ClassEvent> sent = check_raw_counts(env, model, 65535, 255);
    CHECK_EQ(sent.size(), 120u);
    CHECK_EQ(env.raw_counts.size(), 120u);
    check_raw_packets(env, sent);
    const Selection selection = count_selections(env, loaded);
    uint64_t flagged = 0;
    for (const ClassEvent& event : env.taken_events) flagged += event.anomalous;
    CHECK_GT(flagged, 30u);
    CHECK_EQ(selection.by_anomaly, anomaly == 0 ? 0 : (flagged + 7) / 8);
    const uint32_t anomaly_count = env.root->brn_tlm__DOT__u_raw__DOT__anomaly_count_reg;
    CHECK_EQ(anomaly_count, anomaly == 0 ? 0u : static_cast<uint32_t>(flagged % 8));
    env.check_framing();
  }
}

// Class prescale 4 of one class with ANOMALY prescales 3 and 0: the flagged events add
// selections only while the ANOMALY prescale is on, and both counts advance on every
// flagged event, including those the class count selects.
TEST_CASE(raw_flagged_both_counts_advance) {
  for (uint16_t anomaly : {uint16_t{3}, uint16_t{0}}) {
    Env env;
    env.tready_rate = 1.0;
    env.raw_source = true;
    start(env);
    RawModel model;
    std::array<uint16_t, 33> prescale{};
    prescale.fill(1);
    prescale[9] = 4;
    load_prescale(env, model, prescale, anomaly);
    open_sampler(env, model);
    const RawModel loaded = model;
    offer_flagged(env, 100, 9, false, 1.0);
    const std::vector<ClassEvent> sent = check_raw_counts(env, model, 65535, 255);
    check_raw_packets(env, sent);
    // Every event flagged: the class count selects 1, 5, 9, ... and the anomaly count
    // 1, 4, 7, ..., counted from 1. A count that paused while the other selected
    // would give another set.
    std::size_t expected = 0;
    for (int index = 0; index < 100; ++index) expected += (index % 4 == 0) || (anomaly != 0 && index % 3 == 0);
    CHECK_EQ(sent.size(), expected);
    CHECK_EQ(env.raw_counts.size(), expected);
    const Selection selection = count_selections(env, loaded);
    CHECK_EQ(selection.by_class, 25u);
    CHECK_EQ(selection.by_anomaly, anomaly == 0 ? 0u : 34u);
    const uint32_t class_count = env.root->brn_tlm__DOT__u_raw__DOT__count_reg[9];
    const uint32_t anomaly_count = env.root->brn_tlm__DOT__u_raw__DOT__anomaly_count_reg;
    CHECK_EQ(class_count, 0u);
    CHECK_EQ(anomaly_count, anomaly == 0 ? 0u : 1u);
    env.check_framing();
  }
}

// Class prescale 0 with an ANOMALY prescale: only flagged events of that class are
// sent, one in every N of them.
TEST_CASE(raw_flagged_class_prescale_zero) {
  Env env;
  env.tready_rate = 1.0;
  env.raw_source = true;
  start(env);
  RawModel model;
  std::array<uint16_t, 33> prescale{};
  prescale.fill(1);
  prescale[20] = 0;
  load_prescale(env, model, prescale, 5);
  open_sampler(env, model);
  offer_flagged(env, 150, 20, false, 0.6);
  const std::vector<ClassEvent> sent = check_raw_counts(env, model, 65535, 255);
  check_raw_packets(env, sent);
  uint64_t flagged = 0;
  for (const ClassEvent& event : env.taken_events) flagged += event.anomalous;
  CHECK_GT(flagged, 60u);
  CHECK_EQ(sent.size(), (flagged + 4) / 5);
  for (const ClassEvent& event : sent) CHECK(event.anomalous);
  env.check_framing();
}

// Flagged ambiguous events take both prescales from word 16 in one read: the
// ambiguous prescale from bits 15:0, the ANOMALY prescale from bits 31:16.
TEST_CASE(raw_flagged_ambiguous) {
  Env env;
  env.tready_rate = 1.0;
  env.raw_source = true;
  start(env);
  RawModel model;
  std::array<uint16_t, 33> prescale{};
  prescale.fill(1);
  prescale[32] = 6;
  load_prescale(env, model, prescale, 4);
  open_sampler(env, model);
  const RawModel loaded = model;
  uint64_t reads = 0;
  std::size_t expected = 0;
  int flagged = 0;
  for (int index = 0; index < 120; ++index) {
    ClassEvent event = make_event(env, 5000 + 3000 * static_cast<uint32_t>(index));
    event.ambiguous = true;
    event.anomalous = index % 5 != 4;
    // Ambiguous count: events 0, 6, 12, ... Anomaly count: flagged events 0, 4, 8, ...
    bool selected = index % 6 == 0;
    if (event.anomalous) selected = selected || (flagged++ % 4 == 0);
    expected += selected;
    env.offer_event(event);
    for (int tick = 0; tick < kEventSpacing; ++tick) {
      env.step();
      reads += env.root->brn_tlm__DOT__u_raw__DOT__table_rd_valid;
    }
  }
  env.run_until_idle();
  CHECK_EQ(reads, 120u);
  const std::vector<ClassEvent> sent = check_raw_counts(env, model, 65535, 255);
  check_raw_packets(env, sent);
  const Selection selection = count_selections(env, loaded);
  CHECK_EQ(selection.by_class, 20u);
  CHECK_EQ(selection.by_anomaly, 24u);
  CHECK_EQ(expected, 40u);
  CHECK_EQ(sent.size(), expected);
  env.check_framing();
}

// With no credit, a burst of five tokens lasts five events even when both counts
// select every event: the bucket is tested and charged once per event.
TEST_CASE(raw_flagged_one_token_test) {
  Env env;
  env.tready_rate = 1.0;
  env.raw_source = true;
  start(env);
  RawModel model;
  std::array<uint16_t, 33> prescale{};
  prescale.fill(1);
  load_prescale(env, model, prescale, 1);
  open_sampler(env, model, 0, 5);
  offer_flagged(env, 40, -1, false, 1.0);
  const std::vector<ClassEvent> sent = check_raw_counts(env, model, 0, 5);
  CHECK_EQ(env.raw_counts.size(), 40u);
  CHECK_EQ(sent.size(), 5u);
  for (std::size_t index = 0; index < env.raw_counts.size(); ++index)
    CHECK_EQ(env.raw_counts[index].sent, index < 5);
  check_raw_packets(env, sent);
  env.check_framing();
}

// Word 7 of every raw-event packet carries the anomaly score in bits 25:18 and the
// flag in bit 26, over the whole score range.
TEST_CASE(raw_score_and_flag_in_word_7) {
  Env env;
  env.tready_rate = 1.0;
  env.raw_source = true;
  start(env);
  RawModel model;
  std::array<uint16_t, 33> prescale{};
  prescale.fill(1);
  load_prescale(env, model, prescale);
  env.bank_records = 0x5A5A5ull << 20 | 0x3C3C3ull;
  open_sampler(env, model);
  const int scores[] = {0, 1, 2, 64, 127, 128, 255, 200, 37, 99};
  int index = 0;
  for (int score : scores) {
    for (int flag = 0; flag < 2; ++flag) {
      ClassEvent event = make_event(env, 5000 + 3000 * static_cast<uint32_t>(index++));
      event.score = static_cast<uint8_t>(score);
      event.anomalous = flag != 0;
      env.offer_event(event);
      env.run(kEventSpacing);
    }
  }
  env.run_until_idle();
  const std::vector<ClassEvent> sent = check_raw_counts(env, model, 65535, 255);
  REQUIRE(sent.size() == 20u);
  check_raw_packets(env, sent);
  int checked = 0;
  for (const Packet& packet : env.packets) {
    if ((packet.words[0] >> 24) != kTypeRaw) continue;
    const ClassEvent& event = sent[checked++];
    CHECK_EQ(packet.words[4 + 7] >> 18 & 0xFF, uint32_t{event.score});
    CHECK_EQ(packet.words[4 + 7] >> 26 & 1, uint32_t{event.anomalous});
    CHECK_EQ(packet.words[4 + 7] >> 27, 0u);
  }
  CHECK_EQ(checked, 20);
  env.check_framing();
}

// ---- Housekeeping -------------------------------------------------------------------

// The housekeeping packet holds 42 words, words 39 to 41 included.
TEST_CASE(hk_packet_42_words) {
  Env env;
  start(env);
  for (uint32_t word = 0; word < kHkPayload; ++word) env.hk_words[word] = 0xC0DE0000u | word << 8 | (word ^ 0x5A);
  env.run(2);
  env.request_hk();
  env.run_until_idle();
  int found = 0;
  for (const Packet& packet : env.packets) {
    if ((packet.words[0] >> 24) != kTypeHk) continue;
    ++found;
    REQUIRE(packet.words.size() == 4 + 42 + 1);
    CHECK_EQ(packet.words[0] & 0xFFFF, 42u);
    for (uint32_t word = 39; word < 42; ++word) CHECK_EQ(packet.words[4 + word], 0xC0DE0000u | word << 8 | (word ^ 0x5A));
  }
  CHECK_EQ(found, 1);
  check_hk_packets(env);
  env.check_framing();
}

// Housekeeping packets under random and long stalls carry the values of their
// start tick; requests that find one pending are skipped and counted.
TEST_CASE(hk_packets_backpressure) {
  Env env;
  env.hk_random = true;
  start(env);
  brn::Watchdog watchdog(2000000);
  for (int round = 0; round < 120; ++round) {
    env.tready_rate = (round % 7 == 3) ? 0.0 : 0.5;
    const int wait = (round % 5 == 0) ? 3 : 20 + env.random32() % 400;
    for (int tick = 0; tick < wait; ++tick) {
      env.step();
      watchdog.tick();
    }
    env.request_hk();
  }
  env.tready_rate = 0.7;
  env.run_until_idle();
  CHECK_GT(env.hk_snapshots.size(), 30u);
  CHECK_GT(env.hk_skip_ticks.size(), 5u);
  check_hk_packets(env);
  env.check_framing();
}

// One bit flipped in several snapshot words while each housekeeping packet waits and
// is sent. The words move towards the front as they are sent, so a word is flipped at
// most once, by its place counted from the front.
TEST_CASE(hk_snapshot_upsets) {
  Env env;
  env.hk_random = true;
  start(env);
  constexpr int kState = 8;   // ST_HK
  constexpr int kHeader = 1;  // ST_HEADER
  constexpr int kKindHk = 1;
  constexpr int kCodeBits = 39;
  auto& snapshot = env.root->brn_tlm__DOT__u_hk__DOT__snapshot_reg;
  brn::Watchdog watchdog(2000000);
  std::array<bool, kHkPayload> flipped{};
  int flips = 0;
  int flips_sending = 0;
  int packets_flipped = 0;
  bool in_packet = false;
  for (int round = 0; round < 40; ++round) {
    env.tready_rate = (round % 5 == 2) ? 0.2 : 0.7;
    const int wait = 200 + env.random32() % 300;
    env.request_hk();
    for (int tick = 0; tick < wait; ++tick) {
      env.step();
      watchdog.tick();
      const int state = env.root->brn_tlm__DOT__state_reg;
      const bool hk = env.root->brn_tlm__DOT__kind_reg == kKindHk && (state == kHeader || state == kState);
      if (hk && !in_packet) {
        flipped.fill(false);
        ++packets_flipped;
      }
      in_packet = hk;
      if (!hk || env.random32() % 4 != 0) continue;

      // Words already sent have left the front
      const int sent = state == kState ? env.root->brn_tlm__DOT__index_reg : 0;
      const int place = env.random32() % (kHkPayload - sent);
      if (flipped[sent + place]) continue;
      flipped[sent + place] = true;
      const int bit = place * kCodeBits + env.random32() % kCodeBits;
      snapshot[bit / 32] ^= 1u << (bit % 32);
      ++flips;
      if (state == kState) ++flips_sending;
    }
  }
  env.tready_rate = 0.7;
  env.run_until_idle();
  std::printf("  %d bits flipped in %d packets, %d of them while words were sent\n", flips, packets_flipped,
              flips_sending);
  CHECK_GT(packets_flipped, 30);
  CHECK_GT(flips, 300);
  CHECK_GT(flips_sending, 200);
  CHECK_GT(env.hk_snapshots.size(), 30u);
  check_hk_packets(env);
  env.check_framing();
}

// ---- All packet types ----------------------------------------------------------------

// Histogram, housekeeping, raw-event and log packets interleaved under random
// backpressure and long stalls; CRCs with zlib, contiguous sequence numbers.
TEST_CASE(all_types_interleaved) {
  Env env;
  env.raw_source = true;
  env.hk_random = true;
  env.log_rate = {0.01, 0.005, 0.005, 0.01, 0.003, 0.002, 0.002, 0.002, 0.002};
  start(env);
  RawModel model;
  std::array<uint16_t, 33> prescale{};
  for (int cls = 0; cls < 33; ++cls) prescale[cls] = 1 + cls % 4;
  load_prescale(env, model, prescale);
  env.dut->raw_rate = 65535;
  env.dut->raw_burst = 255;
  env.run(3);
  model.disable(255);
  env.dut->raw_en = 1;
  env.dut->log_en = 1;

  brn::Watchdog watchdog(4000000);
  uint32_t trigger = 5000;
  for (int round = 0; round < 400; ++round) {
    env.tready_rate = (round / 40) % 3 == 1 ? ((round % 10) < 7 ? 0.0 : 1.0) : 0.6;
    if (round % 37 == 0) env.offer_half(round & 1, false);
    if (round % 23 == 0) env.request_hk();
    trigger += 300 + env.random32() % 3000;
    env.offer_event(make_event(env, trigger));
    const int wait = 146 + env.random32() % 100;
    for (int tick = 0; tick < wait; ++tick) {
      env.step();
      watchdog.tick();
    }
  }
  env.log_rate.fill(0.0);
  env.tready_rate = 0.8;
  env.run_until_idle(400000);

  env.check_framing();
  env.check_hist_packets();
  env.check_log_packets();
  check_hk_packets(env);

  // Selection by the model's prescale; a drop can only come from a full buffer
  std::vector<ClassEvent> sent;
  std::size_t next = 0;
  for (const ClassEvent& event : env.taken_events) {
    const RawModel::Outcome outcome = model.take(event, 65535, 255, true);
    if (!outcome.selected) continue;
    REQUIRE(next < env.raw_counts.size());
    if (env.raw_counts[next++].sent) sent.push_back(event);
  }
  CHECK_EQ(next, env.raw_counts.size());
  check_raw_packets(env, sent);
  int types[5] = {};
  for (const Packet& packet : env.packets) ++types[std::min<uint32_t>(packet.words[0] >> 24, 4)];
  CHECK_GT(types[kTypeHist], 5);
  CHECK_GT(types[kTypeRaw], 50);
  CHECK_GT(types[kTypeHk], 5);
  CHECK_GT(types[kTypeLog], 5);
}

// With the stream always ready, a histogram packet starts within 56 ticks of
// its half being offered, whatever else waits.
TEST_CASE(hist_priority_bound) {
  Env env;
  env.tready_rate = 1.0;
  env.raw_source = true;
  env.hk_random = true;
  env.log_rate = {0.3, 0.3, 0.3, 0, 0, 0, 0, 0, 0};
  start(env);
  RawModel model;
  std::array<uint16_t, 33> prescale{};
  prescale.fill(1);
  load_prescale(env, model, prescale);
  env.dut->raw_rate = 65535;
  env.dut->raw_burst = 255;
  env.dut->raw_en = 1;
  env.dut->log_en = 1;
  uint64_t worst = 0;
  uint32_t trigger = 1000;
  for (int round = 0; round < 60; ++round) {
    for (int tick = 0; tick < 50 + static_cast<int>(env.random32() % 150); ++tick) {
      if (tick % 20 == 0) env.request_hk();
      if (tick % 40 == 0) env.offer_event(make_event(env, trigger += 500));
      env.step();
    }
    env.offer_half(round & 1, false);
    const uint64_t offered = env.now;
    const std::size_t before = env.packets.size();
    brn::Watchdog watchdog(2000);
    bool seen = false;
    while (!seen) {
      env.step();
      watchdog.tick();
      for (std::size_t index = before; index < env.packets.size(); ++index)
        if ((env.packets[index].words[0] >> 24) == kTypeHist) {
          worst = std::max(worst, env.packets[index].offered_tick - offered);
          seen = true;
        }
    }
  }
  env.log_rate.fill(0.0);
  env.run_until_idle();
  std::printf("  longest wait %llu ticks\n", static_cast<unsigned long long>(worst));
  CHECK(worst <= 56u);
  env.check_framing();
  env.check_hist_packets();
}

// Reset while a raw-event packet and while a housekeeping packet is being sent;
// the sequence restarts at 0 and later packets are whole.
TEST_CASE(reset_mid_raw_and_hk) {
  Env env;
  env.tready_rate = 0.3;
  env.raw_source = true;
  env.hk_random = true;
  start(env);
  RawModel model;
  std::array<uint16_t, 33> prescale{};
  prescale.fill(1);
  load_prescale(env, model, prescale);
  env.dut->raw_rate = 65535;
  env.dut->raw_burst = 255;
  env.dut->raw_en = 1;

  for (uint32_t type : {kTypeRaw, kTypeHk}) {
    if (type == kTypeRaw) env.offer_event(make_event(env, 777));
    else env.request_hk();
    brn::Watchdog watchdog(20000);
    while (env.current.words.size() < 6 || (env.current.words[0] >> 24) != type) {
      env.step();
      watchdog.tick();
    }
    // CTRL.RAW_EN resets with the unit, so sampling is off after a reset
    env.dut->raw_en = 0;
    env.reset(2);
    // A record offered in the first tick after reset waits for initialization
    env.offer_event(make_event(env, 9000));
    env.step();
    CHECK_EQ(int{env.dut->s_cls_ready}, 0);
    CHECK_EQ(int{env.dut->m_axis_tvalid}, 0);
    env.wait_init();
    // The table was cleared by the reset; reload it before the records go on
    env.cls_queue.clear();
    load_prescale(env, model, prescale);
    model = RawModel();
    load_prescale(env, model, prescale);
    model.disable(255);
    env.dut->raw_en = 1;
    env.taken_events.clear();
    env.raw_counts.clear();
    env.tready_rate = 1.0;
    env.request_hk();
    run_events(env, 20, 50000.0, true);
    env.run_until_idle();
    env.tready_rate = 0.3;
    REQUIRE(!env.packets.empty());
    CHECK_EQ(env.packets[0].words[1], 0u);
    env.check_framing();
    check_hk_packets(env);
    const std::vector<ClassEvent> sent = check_raw_counts(env, model, 65535, 255);
    CHECK_EQ(sent.size(), 20u);
    check_raw_packets(env, sent);
  }
}

// An entry offered in the first tick after reset is held, not dropped.
TEST_CASE(log_first_tick_after_reset) {
  Env env;
  env.tready_rate = 1.0;
  start(env);
  env.reset(3);
  // First tick after reset: entries of three sources are offered at once
  env.log_rate.fill(0.0);
  env.log_valid[0] = env.log_valid[3] = env.log_valid[8] = true;
  env.log_data[0] = 0x10000001u;
  env.log_data[3] = 0x13000002u;
  env.log_data[8] = 0x18000003u;
  env.step();
  CHECK_EQ(env.accepted.size(), 0u);
  CHECK_EQ(env.drops, 0u);
  env.dut->log_en = 1;
  env.wait_init();
  env.run_until_idle();
  CHECK_EQ(env.drops, 0u);
  CHECK_EQ(env.accepted.size(), 3u);
  env.check_framing();
  env.check_log_packets();
}

// The PRESCALE scrub client answers two ticks after a grant and reports a
// single flipped bit as corrected.
// Words 30 to 44 by the scrub: word 37 (bank 1) corrected, word 41 (bank 1)
// uncorrectable, which raises param_ue of bank 1 once.
TEST_CASE(prescale_scrub_client) {
  Env env;
  start(env);
  auto& word = env.root->brn_tlm__DOT__u_prescale__DOT__u_table__DOT__u_ram__DOT__mem[37];
  word ^= 0x10ull;
  auto& bad_word = env.root->brn_tlm__DOT__u_prescale__DOT__u_table__DOT__u_ram__DOT__mem[41];
  bad_word ^= 0x21ull;
  int corrected = 0, responses = 0, uncorrectable = 0;
  int reported[2] = {0, 0};
  for (int address = 30; address < 45; ++address) {
    env.dut->s_scrub_valid = 1;
    env.dut->s_scrub_addr = address;
    env.dut->eval();
    brn::Watchdog watchdog(50);
    while (!env.dut->s_scrub_ready) {
      env.step();
      watchdog.tick();
      env.dut->eval();
    }
    env.step();
    env.dut->s_scrub_valid = 0;
    for (int tick = 0; tick < 4; ++tick) {
      env.dut->eval();
      if (env.dut->scrub_rsp_valid) {
        ++responses;
        corrected += env.dut->scrub_rsp_corrected;
        uncorrectable += env.dut->scrub_rsp_uncorrectable;
        CHECK_EQ(int{env.dut->scrub_rsp_uncorrectable}, address == 41 ? 1 : 0);
        CHECK_EQ(tick, 1);
      }
      env.step();
      reported[0] += env.dut->param_ue & 1;
      reported[1] += (env.dut->param_ue >> 1) & 1;
    }
  }
  CHECK_EQ(responses, 15);
  CHECK_EQ(corrected, 1);
  CHECK_EQ(uncorrectable, 1);
  CHECK_EQ(reported[0], 0);
  CHECK_EQ(reported[1], 1);
}

int main(int argc, char** argv) { return brn::run(argc, argv); }
