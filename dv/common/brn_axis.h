// ============================================================================
// brn_axis.h : AXI4-Stream packet sink with backpressure and CRC check
// ============================================================================

#ifndef BRN_AXIS_H
#define BRN_AXIS_H

#include <array>
#include <cstdint>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "brn_crc.h"

namespace brn {

constexpr int kPacketHistogram  = 1;
constexpr int kPacketRaw        = 2;
constexpr int kPacketHousekeep  = 3;
constexpr int kPacketLog        = 4;
constexpr int kHistPayload      = 74;
constexpr int kRawPayload       = 19;
constexpr int kHousekeepPayload = 42;

struct Packet {
  int                   type        = 0;
  int                   format      = 0;
  int                   length      = 0;  // payload words
  uint32_t              sequence    = 0;
  uint64_t              mtime       = 0;
  std::vector<uint32_t> words;             // every word, header and CRC included
  bool                  crc_ok      = false;
  uint64_t              offer_tick  = 0;   // tick the first word was first offered
  uint64_t              end_tick    = 0;   // tick the last word was taken

  uint32_t payload(int index) const { return words.at(4 + index); }
};

struct HistogramPacket {
  uint32_t period       = 0;
  uint64_t start_mtime  = 0;
  uint32_t start_tick   = 0;
  uint32_t length_sec   = 0;
  uint32_t length_ticks = 0;
  uint16_t version      = 0;
  int      source       = 0;
  bool     safe         = false;
  bool     mask_changed = false;
  bool     flushed      = false;
  uint16_t chan_mask    = 0;
  std::array<uint32_t, 64> counters{};
  uint64_t invalid      = 0;
};

inline HistogramPacket decode_histogram(const Packet& packet) {
  HistogramPacket hist;
  hist.period       = packet.payload(0);
  hist.start_mtime  = uint64_t{packet.payload(1)} | uint64_t{packet.payload(2)} << 32;
  hist.start_tick   = packet.payload(3);
  hist.length_sec   = packet.payload(4);
  hist.length_ticks = packet.payload(5);
  const uint32_t info = packet.payload(6);
  hist.version      = info & 0xFFFF;
  hist.source       = (info >> 16) & 3;
  hist.safe         = (info >> 24) & 1;
  hist.mask_changed = (info >> 25) & 1;
  hist.flushed      = (info >> 26) & 1;
  hist.chan_mask    = packet.payload(7) & 0xFFFF;
  for (int index = 0; index < 64; ++index) hist.counters[index] = packet.payload(8 + index);
  hist.invalid = uint64_t{packet.payload(72)} | uint64_t{packet.payload(73)} << 32;
  return hist;
}

struct RawPacket {
  uint32_t                 t0            = 0;
  uint64_t                 trigger_mtime = 0;
  uint16_t                 hit           = 0;
  uint8_t                  pattern       = 0;
  int                      cls           = 0;
  bool                     ambiguous     = false;
  int                      bank          = 0;
  int                      parity        = 0;
  int32_t                  win           = 0;
  int32_t                  runner_up     = 0;
  int32_t                  margin        = 0;
  uint16_t                 version       = 0;
  int                      source        = 0;
  uint8_t                  score         = 0;
  bool                     anomalous     = false;
  std::array<uint16_t, 16> heights{};
  std::array<uint16_t, 6>  log{};
};

inline RawPacket decode_raw(const Packet& packet) {
  RawPacket raw;
  raw.t0            = packet.payload(0);
  raw.trigger_mtime = uint64_t{packet.payload(1)} | uint64_t{packet.payload(2)} << 32;
  const uint32_t info = packet.payload(3);
  raw.hit       = info & 0xFFFF;
  raw.pattern   = (info >> 16) & 0x3F;
  raw.cls       = (info >> 24) & 0x1F;
  raw.ambiguous = (info >> 29) & 1;
  raw.bank      = (info >> 30) & 1;
  raw.parity    = (info >> 31) & 1;
  raw.win       = static_cast<int32_t>(packet.payload(4));
  raw.runner_up = static_cast<int32_t>(packet.payload(5));
  raw.margin    = static_cast<int32_t>(packet.payload(6));
  raw.version   = packet.payload(7) & 0xFFFF;
  raw.source    = (packet.payload(7) >> 16) & 3;
  raw.score     = (packet.payload(7) >> 18) & 0xFF;
  raw.anomalous = (packet.payload(7) >> 26) & 1;
  for (int pair = 0; pair < 8; ++pair) {
    raw.heights[2 * pair]     = packet.payload(8 + pair) & 0xFFFF;
    raw.heights[2 * pair + 1] = packet.payload(8 + pair) >> 16;
  }
  for (int pair = 0; pair < 3; ++pair) {
    raw.log[2 * pair]     = packet.payload(16 + pair) & 0x1FF;
    raw.log[2 * pair + 1] = (packet.payload(16 + pair) >> 16) & 0x1FF;
  }
  return raw;
}

struct LogEntry {
  uint8_t  code     = 0;
  uint32_t argument = 0;
  uint64_t mtime    = 0;
};

inline std::vector<LogEntry> decode_log(const Packet& packet) {
  std::vector<LogEntry> entries;
  for (int index = 0; index + 2 < packet.length; index += 3) {
    LogEntry entry;
    entry.code     = static_cast<uint8_t>(packet.payload(index) >> 24);
    entry.argument = packet.payload(index) & 0xFFFFFF;
    entry.mtime    = uint64_t{packet.payload(index + 1)} | uint64_t{packet.payload(index + 2)} << 32;
    entries.push_back(entry);
  }
  return entries;
}

struct Backpressure {
  double   ready_probability = 1.0;
  double   stall_start       = 0.0;   // chance per tick that a long stall begins
  uint64_t stall_min         = 0;
  uint64_t stall_max         = 0;
};

class AxisSink {
 public:
  explicit AxisSink(uint64_t seed = 1) : rng_(seed) {}
  // A stall drawn before the reseed ends with it, so the new backpressure holds at once.
  void reseed(uint64_t seed) {
    rng_.seed(seed);
    stall_until_ = 0;
  }

  void set_backpressure(const Backpressure& backpressure) { backpressure_ = backpressure; }
  // tready held low for ticks in [from, to).
  void hold_off(uint64_t from, uint64_t to) { holds_.push_back({from, to}); }
  void clear_holds() { holds_.clear(); }
  void reset() {
    current_.clear();
    expected_sequence_ = 0;
    offer_tick_        = 0;
    prev_valid_        = false;
    prev_ready_        = true;
  }
  void on_packet(std::function<void(const Packet&)> callback) { callback_ = std::move(callback); }

  bool ready(uint64_t tick);
  void edge(uint64_t tick, bool tready, bool tvalid, uint32_t tdata, bool tlast);

  const std::vector<Packet>& packets() const { return packets_; }
  const std::vector<std::string>& errors() const { return errors_; }
  bool mid_packet() const { return !current_.empty(); }
  int current_type() const { return current_.empty() ? 0 : static_cast<int>(current_[0] >> 24); }
  uint64_t stalled_ticks() const { return stalled_ticks_; }

 private:
  void finish(uint64_t tick);
  void error(const std::string& text, uint64_t tick) { errors_.push_back(text + " at tick " + std::to_string(tick)); }

  std::mt19937_64       rng_;
  Backpressure          backpressure_{};
  std::vector<std::pair<uint64_t, uint64_t>> holds_;
  uint64_t              stall_until_       = 0;
  uint64_t              stalled_ticks_     = 0;
  std::vector<uint32_t> current_;
  uint64_t              offer_tick_        = 0;
  uint32_t              expected_sequence_ = 0;
  bool                  prev_valid_        = false;
  bool                  prev_ready_        = true;
  uint32_t              prev_data_         = 0;
  bool                  prev_last_         = false;
  std::vector<Packet>   packets_;
  std::vector<std::string> errors_;
  std::function<void(const Packet&)> callback_;
};

inline bool AxisSink::ready(uint64_t tick) {
  for (const auto& hold : holds_) {
    if (tick >= hold.first && tick < hold.second) return false;
  }
  if (tick < stall_until_) return false;
  if (backpressure_.stall_start > 0 && std::bernoulli_distribution(backpressure_.stall_start)(rng_)) {
    std::uniform_int_distribution<uint64_t> length(backpressure_.stall_min, backpressure_.stall_max);
    stall_until_ = tick + length(rng_);
    return false;
  }
  return std::bernoulli_distribution(backpressure_.ready_probability)(rng_);
}

inline void AxisSink::edge(uint64_t tick, bool tready, bool tvalid, uint32_t tdata, bool tlast) {
  if (prev_valid_ && !prev_ready_) {
    if (!tvalid) error("tvalid dropped before tready", tick);
    else if (tdata != prev_data_ || tlast != prev_last_) error("tdata or tlast changed while stalled", tick);
  }
  prev_valid_ = tvalid;
  prev_ready_ = tready;
  prev_data_  = tdata;
  prev_last_  = tlast;

  if (tvalid && !tready) ++stalled_ticks_;
  if (tvalid && current_.empty() && offer_tick_ == 0) offer_tick_ = tick;
  if (!(tvalid && tready)) return;

  current_.push_back(tdata);
  const std::size_t count = current_.size();
  std::size_t expected    = 0;
  if (count >= 1) expected = (current_[0] & 0xFFFF) + 5u;
  if (tlast && count != expected) {
    error("tlast on word " + std::to_string(count) + " of a packet of " + std::to_string(expected), tick);
    finish(tick);
  } else if (count == expected) {
    if (!tlast) error("no tlast on the CRC word", tick);
    finish(tick);
  }
}

inline void AxisSink::finish(uint64_t tick) {
  Packet packet;
  packet.words      = current_;
  packet.type       = static_cast<int>(current_[0] >> 24);
  packet.format     = static_cast<int>((current_[0] >> 16) & 0xFF);
  packet.length     = static_cast<int>(current_[0] & 0xFFFF);
  packet.offer_tick = offer_tick_;
  packet.end_tick   = tick;
  current_.clear();
  offer_tick_ = 0;

  if (packet.words.size() >= 5) {
    packet.sequence = packet.words[1];
    packet.mtime    = uint64_t{packet.words[2]} | uint64_t{packet.words[3]} << 32;
    packet.crc_ok   = crc32_words(packet.words.data(), packet.words.size() - 1) == packet.words.back();
  }
  if (!packet.crc_ok) error("packet CRC mismatch", tick);
  if (packet.format != 1) error("packet format " + std::to_string(packet.format), tick);
  if (packet.sequence != expected_sequence_) {
    error("sequence " + std::to_string(packet.sequence) + " where " + std::to_string(expected_sequence_) +
              " was due", tick);
  }
  expected_sequence_ = packet.sequence + 1;
  if (packet.type == kPacketHistogram && packet.length != kHistPayload) error("histogram payload length", tick);
  if (packet.type == kPacketLog && (packet.length % 3 != 0 || packet.length < 3 || packet.length > 48)) {
    error("event-log payload length " + std::to_string(packet.length), tick);
  }
  if (packet.type == kPacketRaw && packet.length != kRawPayload) error("raw-event payload length", tick);
  if (packet.type == kPacketHousekeep && packet.length != kHousekeepPayload) error("housekeeping payload length", tick);
  if (packet.type < kPacketHistogram || packet.type > kPacketLog) {
    error("unexpected packet type " + std::to_string(packet.type), tick);
  }
  packets_.push_back(packet);
  if (callback_) callback_(packets_.back());
}

}  // namespace brn

#endif  // BRN_AXIS_H
