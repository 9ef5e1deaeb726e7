// ============================================================================
// tb_recovery.cpp : control-state recovery after upsets at the top
// ============================================================================

#include <cstdio>
#include <cstdlib>
#include <memory>
#include <regex>
#include <string>
#include <vector>

#include "brn_scrub_bench.h"

using namespace brn;

namespace {

constexpr uint64_t kSpacing = 24000;
constexpr int      kLane    = 1;

// ---- Public names --------------------------------------------------------------------

const char* const kNames = "build/top/tb_recovery/names.txt";

vpiHandle signal(const Probe& probe, const std::string& name) {
  vpiHandle handle = probe.handle(name);
  if (!handle) FAIL_CHECK("no public handle for " << name);
  return handle;
}

// One word of an unpacked register array, or one field of a packed one.
struct Field {
  vpiHandle handle = nullptr;
  int       low    = 0;
  int       width  = 0;
};

Field field_of(const Probe& probe, const std::string& name, int index, int count) {
  Field result;
  vpiHandle whole = signal(probe, name);
  if (!whole) return result;
  const int type = vpi_get(vpiType, whole);
  if (type == vpiMemory || type == vpiRegArray) {
    result.handle = probe.word(whole, index);
    result.width  = result.handle ? probe.width(result.handle) : 0;
  } else {
    result.handle = whole;
    result.width  = probe.width(whole) / count;
    result.low    = index * result.width;
  }
  if (!result.handle) FAIL_CHECK("no word " << index << " of " << name);
  return result;
}

uint64_t read_field(const Probe& probe, const Field& field) {
  uint64_t value = 0;
  for (int bit = 0; bit < field.width; ++bit) value |= uint64_t{probe.get_bit(field.handle, field.low + bit)} << bit;
  return value;
}

void write_field(const Probe& probe, const Field& field, uint64_t value) {
  for (int bit = 0; bit < field.width; ++bit) {
    if (probe.get_bit(field.handle, field.low + bit) != bool((value >> bit) & 1)) {
      probe.flip_bit(field.handle, field.low + bit);
    }
  }
}

// ---- Bring-up and checks -------------------------------------------------------------

// Counters outside first..last must equal the model; inside, the differences move
// events between counters only, at most moved of them.
void check_moved(const std::array<int64_t, 64>& difference, int first, int last, int moved) {
  int64_t net = 0, spread = 0;
  for (int index = 0; index < 64; ++index) {
    if (index >= first && index <= last) {
      net += difference[index];
      spread += std::llabs(difference[index]);
    } else if (difference[index] != 0) {
      FAIL_CHECK(counter_name(index) << " differs from the model by " << difference[index]);
    }
  }
  CHECK_EQ(net, 0);
  CHECK_LE(spread, 2 * moved);
  std::printf("  %lld events moved between counters %d to %d\n", static_cast<long long>(spread / 2), first, last);
}

}  // namespace

// ---- System unit ---------------------------------------------------------------------

// All copies of the bus read channel state set to an illegal encoding: the channel is
// idle again, FSM_RECOVER 0x200 is logged, and reads and writes are answered.
BENCH_CASE(bus_read_state_illegal, BenchOptions{.rate = 50000}) {
  Probe probe;
  REQUIRE(load_public_names(probe, kNames));
  bench.periods(1, kSpacing, 10000);
  TopEnv& env = bench.env();
  const auto state = register_copies(probe, "brn_top.u_sys.u_axil.u_r_state");
  REQUIRE(state.size() == 3u);

  const int rounds = 3;
  for (int round = 0; round < rounds; ++round) {
    env.run(500);
    force_quietly(env, probe, state, 3);
    uint8_t response = 0xFF;
    CHECK_EQ(env.read(reg::kPeriodLen, &response, 200), 1u);
    CHECK_EQ(int(response), int(kRespOkay));
    CHECK(env.write_ok(reg::kChanEn, 0xFFFF));
    CHECK_EQ(env.read(reg::kChanEn, &response, 200), 0xFFFFu);
  }
  bench.periods(2, kSpacing);
  const auto entries = entries_with(env.epoch(), reg::kLogFsmRecover);
  CHECK_EQ(int(entries.size()), rounds);
  for (const LogEntry& entry : entries) CHECK_EQ(entry.argument, 0x200u);
  CHECK_GE(bench.compare(), 3);
  env.check_clean();
}

// All copies of the bus ready flag cleared after the initialisation: the next access is
// taken at once and answered.
BENCH_CASE(bus_ready_all_copies_cleared, BenchOptions{.rate = 50000}) {
  Probe probe;
  REQUIRE(load_public_names(probe, kNames));
  bench.periods(1, kSpacing, 10000);
  TopEnv& env = bench.env();
  const auto active = register_copies(probe, "brn_top.u_sys.u_axil.u_active");
  REQUIRE(active.size() == 3u);

  for (int round = 0; round < 3; ++round) {
    env.run(700);
    for (vpiHandle copy : active) probe.put(copy, 0);
    env.run(1);
    const int id = env.axil().read(reg::kPeriodLen, true);
    REQUIRE(env.run_until([&] { return env.axil().done(id); }, 200));
    const AxilResult& result = env.axil().result(id);
    CHECK_EQ(int(result.resp), int(kRespOkay));
    CHECK_EQ(result.data, 1u);
    CHECK_LE(result.accept_tick, result.offer_tick + 2);
    CHECK(env.write_ok(reg::kChanEn, 0xFFFF));
  }
  bench.periods(2, kSpacing);
  CHECK_GE(bench.compare(), 3);
  env.check_clean();
}

// ---- Telemetry -----------------------------------------------------------------------

// The idle packetizer moved into a histogram packet with no readout: a 13-word packet
// with a good CRC closes it, FSM_RECOVER 9 is logged, the stream goes on with the next
// sequence number and the next histogram packet is complete.
BENCH_CASE(tlm_packet_without_source, BenchOptions{.rate = 20000}) {
  Probe probe;
  REQUIRE(load_public_names(probe, kNames));
  bench.periods(1, kSpacing, 10000);
  TopEnv& env = bench.env();
  vpiHandle state = signal(probe, "brn_top.u_tlm.state_reg");
  vpiHandle kind  = signal(probe, "brn_top.u_tlm.kind_reg");
  REQUIRE(state != nullptr);
  REQUIRE(kind != nullptr);

  env.run(3000);
  REQUIRE(env.run_until([&] { return probe.get(state) == 0 && probe.get(kind) == 0; }, 20000));
  const std::size_t before = env.epoch().packets.size();
  const uint64_t upset = env.now();
  force_quietly(env, probe, {state}, 1, 1);
  env.run(4000);

  const auto& packets = env.epoch().packets;
  std::size_t short_index = packets.size();
  for (std::size_t index = before; index < packets.size(); ++index) {
    if (packets[index].type == kPacketHistogram && packets[index].words.size() == 13) {
      short_index = index;
      break;
    }
  }
  REQUIRE(short_index < packets.size());
  const Packet& closed = packets[short_index];
  CHECK(closed.crc_ok);
  CHECK_EQ(closed.length, kHistPayload);
  CHECK_LE(closed.end_tick, upset + 3000);
  std::printf("  closing packet ended %llu ticks after the upset\n",
              static_cast<unsigned long long>(closed.end_tick - upset));
  const uint32_t closed_sequence = closed.sequence;

  bench.periods(2, kSpacing);
  REQUIRE(short_index + 1 < env.epoch().packets.size());
  CHECK_EQ(env.epoch().packets[short_index + 1].sequence, closed_sequence + 1);
  bool complete = false;
  for (std::size_t index = short_index + 1; index < env.epoch().packets.size(); ++index) {
    const Packet& packet = env.epoch().packets[index];
    if (packet.type != kPacketHistogram) continue;
    complete = packet.words.size() == std::size_t(kHistPayload + 5) && packet.crc_ok;
    break;
  }
  CHECK(complete);

  const auto entries = entries_with(env.epoch(), reg::kLogFsmRecover);
  CHECK_EQ(entries.size(), 1u);
  if (!entries.empty()) CHECK_EQ(entries.front().argument, 9u);
  CHECK_GE(bench.compare(), 3);

  // The short packet is the one stream fault allowed.
  int short_packets = 0;
  for (const std::string& text : env.sink().errors()) {
    if (text.rfind("tlast on word 13 of a packet of 79", 0) == 0) ++short_packets;
    else FAIL_CHECK("stream: " << text);
  }
  CHECK_EQ(short_packets, 1);
  for (const std::string& text : env.errors()) FAIL_CHECK(text);
  for (const std::string& text : env.axil().errors()) FAIL_CHECK("AXI4-Lite: " << text);
  for (const std::string& text : env.flash().errors()) FAIL_CHECK("flash: " << text);
}

// The read pointer of the event-log FIFO upset while the boot entries wait with LOG_EN
// low: that fill may come out misordered, but once the FIFO has emptied the pointers
// agree again, so two later bus-state recoveries come out as exactly two entries.
BENCH_CASE(tlm_log_pointer_realign, BenchOptions{.rate = 20000, .ctrl = 0}) {
  Probe probe;
  REQUIRE(load_public_names(probe, kNames));
  bench.periods(1, kSpacing, 10000);
  TopEnv& env = bench.env();
  const std::string fifo = "brn_top.u_tlm.u_log.u_entries.";
  vpiHandle read_pointer = signal(probe, fifo + "rd_ptr_reg");
  vpiHandle count        = signal(probe, fifo + "count_reg");
  const auto write_state = register_copies(probe, "brn_top.u_sys.u_axil.u_w_state");
  REQUIRE(read_pointer != nullptr);
  REQUIRE(count != nullptr);
  REQUIRE(write_state.size() == 3u);
  const uint64_t waiting = probe.get(count);
  std::printf("  %llu entries wait\n", static_cast<unsigned long long>(waiting));
  REQUIRE(waiting >= 2);

  // The FIFO checker follows the pointers, so it is off until the FIFO has emptied.
  env.context().assertOn(false);
  CHECK(probe.flip_bit(read_pointer, 0));
  env.run(2);
  CHECK(env.write_ok(reg::kCtrl, reg::kCtrlLogEn));
  const bool emptied = env.run_until([&] { return probe.get(count) == 0; }, 20000);
  env.run(4);
  env.context().assertOn(true);
  REQUIRE(emptied);
  env.run(3000);
  const std::size_t before = env.epoch().packets.size();

  for (int round = 0; round < 2; ++round) {
    force_quietly(env, probe, write_state, 5);
    env.run(3000);
  }
  std::vector<LogEntry> later;
  for (std::size_t index = before; index < env.epoch().packets.size(); ++index) {
    const Packet& packet = env.epoch().packets[index];
    if (packet.type != kPacketLog) continue;
    for (const LogEntry& entry : decode_log(packet)) later.push_back(entry);
  }
  CHECK_EQ(later.size(), 2u);
  for (const LogEntry& entry : later) {
    CHECK_EQ(int(entry.code), int(reg::kLogFsmRecover));
    CHECK_EQ(entry.argument, 0x100u);
  }
  bench.periods(2, kSpacing);
  CHECK_GE(bench.compare(), 3);
  env.check_clean();
}

// ---- Coincidence ---------------------------------------------------------------------

// The age order of two held slots inverted while three or more events are held, which
// can close a cycle: every event still leaves and every count equals the model.
BENCH_CASE(coinc_age_order_cycle, BenchOptions{.rate = 100000, .backpressure = Backpressure{0.5, 1e-3, 200, 3000}}) {
  Probe probe;
  REQUIRE(load_public_names(probe, kNames));
  bench.periods(1, kSpacing, 10000);
  TopEnv& env = bench.env();
  std::vector<vpiHandle> slots;
  for (int slot = 0; slot < 16; ++slot) {
    slots.push_back(signal(probe, "brn_top.u_coinc.g_slot[" + std::to_string(slot) + "].u_slot.state_reg"));
  }
  for (vpiHandle slot : slots) REQUIRE(slot != nullptr);

  // A burst of six particles on distinct channels, 16 ticks apart, before each round
  // keeps several slots busy at once.
  int flips = 0;
  for (int round = 0; round < 6; ++round) {
    env.run(2000);
    const uint64_t burst = env.now() + 400;
    for (int particle = 0; particle < 6; ++particle) {
      sharp_particle(env.generator(), burst + 16 * particle, {(particle * 5 + round) % 16});
    }
    std::vector<int> held;
    const bool found = env.run_until(
        [&] {
          held.clear();
          for (int slot = 0; slot < 16; ++slot) {
            if (probe.get(slots[slot]) != 0) held.push_back(slot);
          }
          return held.size() >= 3;
        },
        20000);
    if (!found) continue;
    const std::string pair = "brn_top.u_coinc.u_alloc.g_row[" + std::to_string(held[0]) + "].g_column[" +
                             std::to_string(held[1]) + "].g_pair.older_reg";
    vpiHandle older = signal(probe, pair);
    if (!older) continue;
    CHECK(probe.flip_bit(older, 0));
    ++flips;
  }
  std::printf("  %d age pairs inverted\n", flips);
  CHECK_GE(flips, 4);
  bench.periods(3, kSpacing);
  CHECK_GE(bench.compare(), 4);
  env.check_clean();
}

// ---- Features ------------------------------------------------------------------------

// The reading flag of the thermometer encoder cleared during its compare step: the step
// ends after 16 ticks, the event keeps exactly one fate (its class may change) and every
// other count equals the model.
BENCH_CASE(feat_thermo_reading_lost, BenchOptions{.rate = 20000}) {
  Probe probe;
  REQUIRE(load_public_names(probe, kNames));
  bench.periods(1, kSpacing, 10000);
  TopEnv& env = bench.env();
  vpiHandle step    = signal(probe, "brn_top.u_feat.u_thermo.step_reg");
  vpiHandle reading = signal(probe, "brn_top.u_feat.u_thermo.reading_reg");
  REQUIRE(step != nullptr);
  REQUIRE(reading != nullptr);

  const int rounds = 2;
  for (int round = 0; round < rounds; ++round) {
    env.run(3000);
    REQUIRE(env.run_until([&] { return probe.get(step) == 3; }, 50000));
    probe.put(reading, 0);
    env.run(20);
    CHECK(probe.get(step) != 3);
  }
  bench.periods(3, kSpacing);
  std::array<int64_t, 64> difference{};
  CHECK_GE(model_difference(env, difference), 4);
  check_moved(difference, 0, model::kCntAmbiguous, rounds);
  CHECK_EQ(entries_with(env.epoch(), reg::kLogFsmRecover).size(), 0u);
  env.check_clean();
}

// ---- Shaper --------------------------------------------------------------------------

// The distance count of an open capture pushed past its limit: that capture ends at the
// channel's next sample, its one event may change fate, and every other count, the
// triggers and the singles equal the model.
BENCH_CASE(shaper_capture_limit, BenchOptions{.rate = 50000}) {
  Probe probe;
  REQUIRE(load_public_names(probe, kNames));
  bench.periods(1, kSpacing, 10000);
  TopEnv& env = bench.env();
  const std::string capture = "brn_top.u_shaper.g_lane[" + std::to_string(kLane) + "].u_lane.u_capture.";
  vpiHandle open = signal(probe, capture + "u_open.copy_a_reg");
  REQUIRE(open != nullptr);

  const int rounds = 3;
  int hits = 0;
  for (int round = 0; round < rounds; ++round) {
    const int channel = round % 4;
    const Field count = field_of(probe, capture + "count_reg", channel, 4);
    REQUIRE(count.handle != nullptr);
    REQUIRE(count.width > 6);
    env.run(3000);
    if (!env.run_until([&] { return probe.get_bit(open, channel); }, 50000)) continue;
    write_field(probe, count, read_field(probe, count) | 0x40);
    ++hits;
    env.run(8);
  }
  CHECK_EQ(hits, rounds);
  bench.periods(3, kSpacing);
  std::array<int64_t, 64> difference{};
  CHECK_GE(model_difference(env, difference), 4);
  check_moved(difference, 0, model::kCntReload, hits);
  env.check_clean();
}

// The pile-up distance of an idle channel, saturated at 256, moved past its limit: it
// counts as 256, so the next trigger is not piled up, exactly as the model has it.
BENCH_CASE(shaper_pileup_gap_limit, BenchOptions{.rate = 10000}) {
  Probe probe;
  REQUIRE(load_public_names(probe, kNames));
  bench.periods(1, kSpacing, 10000);
  TopEnv& env = bench.env();
  const std::string capture = "brn_top.u_shaper.g_lane[" + std::to_string(kLane) + "].u_lane.u_capture.";

  int hits = 0;
  for (int round = 0; round < 4; ++round) {
    const int channel = round % 4;
    const Field gap = field_of(probe, capture + "gap_reg", channel, 4);
    REQUIRE(gap.handle != nullptr);
    REQUIRE(gap.width >= 9);
    env.run(2000);
    if (!env.run_until([&] { return read_field(probe, gap) == 256; }, 50000)) continue;
    write_field(probe, gap, round % 2 ? 300 : (uint64_t{1} << gap.width) - 1);
    ++hits;
  }
  CHECK_EQ(hits, 4);
  bench.periods(3, kSpacing);
  CHECK_GE(bench.compare(), 4);
  env.check_clean();
}

// One bit of the rise time in force inverted: the lane takes it as a settings change,
// its channels restart, so a particle on all four of its channels 20 ticks later ends
// in reload pause, the triggers and singles equal the model
// and the settings are reloaded, so later periods equal the model exactly.
BENCH_CASE(shaper_settings_compare, BenchOptions{.rate = 50000}) {
  Probe probe;
  REQUIRE(load_public_names(probe, kNames));
  bench.periods(1, kSpacing, 10000);
  TopEnv& env = bench.env();
  vpiHandle rise =
      signal(probe, "brn_top.u_shaper.g_lane[" + std::to_string(kLane) + "].u_lane.lane_rise_reg");
  REQUIRE(rise != nullptr);

  const uint64_t edge = env.now() + 1000;
  env.pps_at(edge);
  env.run(edge + 4000 - env.now());
  CHECK(probe.flip_bit(rise, 0));
  const uint64_t upset = env.now();
  sharp_particle(env.generator(), upset + 20, {4 * kLane, 4 * kLane + 1, 4 * kLane + 2, 4 * kLane + 3});
  env.run(kSpacing - 4000);
  bench.periods(3, kSpacing);

  std::array<int64_t, 64> difference{};
  CHECK_GE(model_difference(env, difference), 5);
  std::printf("  RELOAD above the model by %lld\n", static_cast<long long>(difference[model::kCntReload]));
  CHECK_GE(difference[model::kCntReload], 1);
  check_moved(difference, 0, model::kCntReload, 64);
  std::array<int64_t, 64> later{};
  CHECK_GE(model_difference(env, later, upset + 1000), 2);
  for (int index = 0; index < 64; ++index) {
    if (later[index] != 0) FAIL_CHECK("after the upset period " << counter_name(index) << " differs by " << later[index]);
  }
  env.check_clean();
}

// ---- Ingress -------------------------------------------------------------------------

// The frame slot inverted: samples of a few ticks go to the wrong channels, the next
// frame puts the slot right, every period keeps its conservation and the periods after
// the upset equal the model exactly.
BENCH_CASE(ingress_frame_resync, BenchOptions{.rate = 50000}) {
  Probe probe;
  REQUIRE(load_public_names(probe, kNames));
  bench.periods(1, kSpacing, 10000);
  TopEnv& env = bench.env();
  vpiHandle slot = signal(probe, "brn_top.u_ingress.slot_reg");
  REQUIRE(slot != nullptr);

  const uint64_t edge = env.now() + 1000;
  env.pps_at(edge);
  env.run(edge + 4000 - env.now());
  env.context().assertOn(false);
  CHECK(probe.flip_bit(slot, 0));
  const uint64_t upset = env.now();
  env.run(8);
  env.context().assertOn(true);
  env.run(kSpacing - 4008);
  bench.periods(3, kSpacing);

  std::array<int64_t, 64> difference{};
  CHECK_GE(model_difference(env, difference), 5);
  int64_t spread = 0;
  for (int64_t value : difference) spread += std::llabs(value);
  std::printf("  counts of the upset period differ from the model by %lld in all\n", static_cast<long long>(spread));
  std::array<int64_t, 64> later{};
  CHECK_GE(model_difference(env, later, upset + 1000), 2);
  for (int index = 0; index < 64; ++index) {
    if (later[index] != 0) FAIL_CHECK("after the upset period " << counter_name(index) << " differs by " << later[index]);
  }
  env.check_clean();
}

int main(int argc, char** argv) { return brn::run(argc, argv); }
