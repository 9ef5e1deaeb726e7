// ============================================================================
// tb_upset.cpp : upset injection and local tick rollover through public access
// ============================================================================

#include <cstdio>
#include <set>
#include <string>

#include "brn_bench.h"
#include "brn_model_tlm.h"
#include "brn_probe.h"
#include "brn_scrub_bench.h"
#include "brn_tb_regs_tlm.h"

using namespace brn;

namespace {

constexpr uint64_t kSpacing = 24000;

const char* const kNames = "build/top/tb_upset/names.txt";

bool load_probe(Probe& probe) {
  std::string path;
  if (!plusarg_value("names", path)) path = kNames;
  const bool loaded = probe.load_names(path);
  if (!loaded) FAIL_CHECK("no public names in " << path);
  return loaded;
}

// The three copies of every triplicated register, by the name of copy A.
struct TmrRegister {
  std::string name;
  std::array<vpiHandle, 3> copies{};
  int width = 0;
};

// The copies of the triplicated register instance NAME
bool find_register(const Probe& probe, const std::string& name, TmrRegister& result) {
  const char* const suffixes[] = {".copy_a_reg", ".copy_b_reg", ".copy_c_reg"};
  result.name = name;
  for (int copy = 0; copy < 3; ++copy) {
    result.copies[copy] = probe.handle(name + suffixes[copy]);
    if (!result.copies[copy]) {
      FAIL_CHECK("no public handle for " << name << suffixes[copy]);
      return false;
    }
  }
  result.width = probe.width(result.copies[0]);
  return true;
}

std::vector<TmrRegister> tmr_registers(const Probe& probe) {
  std::vector<TmrRegister> result;
  for (const std::string& name : probe.matching("\\.copy_a_reg$")) {
    TmrRegister entry;
    if (find_register(probe, name.substr(0, name.size() - std::string(".copy_a_reg").size()), entry)) {
      result.push_back(entry);
    }
  }
  return result;
}

// Bits in which the three copies do not all agree
int differing_bits(const Probe& probe, const TmrRegister& entry) {
  int count = 0;
  for (int bit = 0; bit < entry.width; ++bit) {
    const bool a = probe.get_bit(entry.copies[0], bit);
    count += a != probe.get_bit(entry.copies[1], bit) || a != probe.get_bit(entry.copies[2], bit);
  }
  return count;
}

// Behavioral RAM arrays: every "mem" next to a RAM read port.
std::vector<std::string> ram_arrays(const Probe& probe) {
  std::vector<std::string> result;
  std::set<std::string> names(probe.names().begin(), probe.names().end());
  for (const std::string& name : probe.matching("\\.mem$")) {
    const std::string base = name.substr(0, name.size() - 4);
    if (names.count(base + ".rdata") || names.count(base + ".a_rd_data")) result.push_back(name);
  }
  return result;
}

}  // namespace

// ---- Triplicated registers ---------------------------------------------------------------

// The upsets run through boundaries that meet events in flight with the images and
// stimulus of the case's own seed, which reach the cover point of a boundary in a burst,
// so the case boots alone.
TEST_CASE(upset_tmr_copies) {
  Probe probe;
  REQUIRE(load_probe(probe));
  BenchOptions options;
  options.rate = 100000;
  Bench bench(options);
  bench.reset_and_configure();
  REQUIRE(bench.boot());
  bench.periods(1, kSpacing, 10000);
  TopEnv& env = bench.env();

  auto registers = tmr_registers(probe);
  REQUIRE(!registers.empty());
  int boundary_registers = 0;
  for (const TmrRegister& entry : registers) {
    boundary_registers += std::regex_search(entry.name, std::regex("u_period\\.u_state|bank|swap|parity"));
  }
  std::printf("  %zu triplicated registers, %d of them period or bank state\n", registers.size(), boundary_registers);
  CHECK_GT(boundary_registers, 0);

  // Outputs that must not move: channel and rail enables
  bool enables_moved = false;
  env.add_hook([&](uint64_t) {
    if (!env.in_reset() && (env.outputs().chan_en != 0xFFFF || env.outputs().rail_en != 0)) enables_moved = true;
  });

  // One copy of one register every 97 ticks, copies in rotation; period and bank
  // state also right at each second tick. A register is hit only while its copies
  // agree, so every upset stays single: registers of a gated unit are repaired only
  // when their clock runs.
  std::uniform_int_distribution<int> pick_bit(0, 1 << 20);
  std::size_t next = 0;
  int upsets = 0;
  int skipped = 0;
  auto agree = [&](const TmrRegister& entry) { return differing_bits(probe, entry) == 0; };
  for (int period = 0; period < 5; ++period) {
    const uint64_t edge = env.now() + 1000;
    env.pps_at(edge);
    while (env.now() < edge + kSpacing) {
      const uint64_t second = edge + 3;
      if (env.now() + 1 >= second && env.now() <= second + 1) {
        for (const TmrRegister& entry : registers) {
          if (!std::regex_search(entry.name, std::regex("u_period\\.u_state|bank|swap|parity"))) continue;
          if (!agree(entry)) continue;
          CHECK(probe.flip_bit(entry.copies[(env.now() + period) % 3], pick_bit(rng()) % entry.width));
          ++upsets;
        }
      } else if (env.now() % 97 == 0) {
        const TmrRegister& entry = registers[next % registers.size()];
        if (agree(entry)) {
          CHECK(probe.flip_bit(entry.copies[(next / registers.size()) % 3], pick_bit(rng()) % entry.width));
          ++upsets;
        } else {
          ++skipped;
        }
        ++next;
      }
      env.cycle();
    }
  }
  env.run(30000);
  std::printf("  %d upsets, %d skipped while a copy was still unrepaired, %zu rounds\n", upsets, skipped,
              next / registers.size());
  CHECK_GE(next, 3 * registers.size());
  CHECK_GT(upsets, static_cast<int>(2 * registers.size()));
  CHECK(!enables_moved);

  // Copies still differing at the end belong to units whose clock has not run since.
  for (const TmrRegister& entry : registers) {
    if (!agree(entry)) std::printf("  copies of %s still differ\n", entry.name.c_str());
  }
  CHECK_GE(bench.compare(), 5);
  env.check_clean();
}

// ---- Memory words ------------------------------------------------------------------------

BENCH_CASE(upset_memory_words, BenchOptions{.rate = 100000}) {
  Probe probe;
  REQUIRE(load_probe(probe));
  bench.periods(1, kSpacing, 10000);
  TopEnv& env = bench.env();

  const auto arrays = ram_arrays(probe);
  REQUIRE(!arrays.empty());
  bool network = false, counters = false;
  for (const std::string& name : arrays) {
    network  = network || std::regex_search(name, std::regex("u_bnn\\.u_netmem"));
    counters = counters || std::regex_search(name, std::regex("u_hist"));
  }
  CHECK(network);
  CHECK(counters);

  // One bit in each of up to 24 distinct words of every array, spread over the traffic.
  struct Target {
    vpiHandle word;
    int       width;
  };
  std::vector<Target> targets;
  for (const std::string& name : arrays) {
    vpiHandle array = probe.handle(name);
    if (!array) {
      FAIL_CHECK("no public handle for " << name);
      continue;
    }
    const int depth = probe.depth(array);
    std::vector<int> words(static_cast<std::size_t>(depth));
    for (int index = 0; index < depth; ++index) words[index] = index;
    std::shuffle(words.begin(), words.end(), rng());
    for (int index = 0; index < std::min(depth, 24); ++index) {
      vpiHandle word = probe.word(array, words[index]);
      if (!word) {
        FAIL_CHECK("no handle for word " << words[index] << " of " << name);
        break;
      }
      targets.push_back({word, probe.width(word)});
    }
  }
  std::shuffle(targets.begin(), targets.end(), rng());
  std::printf("  %zu arrays, %zu words hit\n", arrays.size(), targets.size());

  std::size_t next = 0;
  for (int period = 0; period < 5; ++period) {
    const uint64_t edge = env.now() + 1000;
    env.pps_at(edge);
    const uint64_t step = std::max<uint64_t>(1, kSpacing / (targets.size() / 5 + 1));
    while (env.now() < edge + kSpacing) {
      if (env.now() % step == 0 && next < targets.size()) {
        std::uniform_int_distribution<int> bit(0, targets[next].width - 1);
        CHECK(probe.flip_bit(targets[next].word, bit(rng())));
        ++next;
      }
      env.cycle();
    }
  }
  env.run(30000);
  CHECK_EQ(next, targets.size());
  CHECK_GE(bench.compare(), 5);
  const auto entries = log_entries(env.epoch());
  CHECK_EQ(count_code(entries, reg::kLogCounterUe), 0);
  CHECK_EQ(count_code(entries, reg::kLogWeightUe), 0);
  CHECK_EQ(env.read(reg::kScrubStatus) >> 16, 0u);
  env.check_clean();
}

// ---- Uncorrectable weight word ----------------------------------------------------------------

// Two bits of one weight codeword of row 77 in bank 0: the next event classified ends as
// reload pause, region 10 is read again from image A, the word is repaired and every
// later event is classified as before.
BENCH_CASE(weight_word_uncorrectable, BenchOptions{.rate = 10000}) {
  Probe probe;
  REQUIRE(load_probe(probe));
  bench.periods(1, kSpacing, 10000);
  TopEnv& env = bench.env();

  vpiHandle memory = probe.handle("brn_top.u_bnn.u_netmem.u_ram.mem");
  REQUIRE(memory != nullptr);
  const int row = 77;
  vpiHandle word = probe.word(memory, row);
  REQUIRE(word != nullptr);
  const int width = probe.width(word);
  std::vector<bool> original(static_cast<std::size_t>(width));
  for (int bit = 0; bit < width; ++bit) original[bit] = probe.get_bit(word, bit);
  const std::size_t first_command = env.flash().commands().size();
  CHECK(probe.flip_bit(word, 5));
  CHECK(probe.flip_bit(word, 9));

  for (int period = 0; period < 3; ++period) {
    env.pps_at(env.now() + 1000);
    env.run(2 * kSpacing);
  }
  env.run(30000);

  bool repaired = true;
  for (int bit = 0; bit < width; ++bit) repaired = repaired && probe.get_bit(word, bit) == original[bit];
  CHECK(repaired);
  CHECK(env.read(reg::kIrqStatus) & reg::kIrqWeightUe);
  CHECK(!(env.read(reg::kStatus) & reg::kStatusPaused));
  CHECK_EQ(env.read(reg::kBank0Record), bench.prediction().bank_record());
  const auto entries = log_entries(env.epoch());
  const LogEntry* weight = first_code(entries, reg::kLogWeightUe);
  CHECK(weight != nullptr);
  if (weight) CHECK_EQ(weight->argument, uint32_t(row));
  CHECK_EQ(count_code(entries, reg::kLogWeightUe), 1);

  // Region 10 (rows 72 to 79) and its table word read again from slot A
  bool table_read = false, region_read = false;
  for (std::size_t index = first_command; index < env.flash().commands().size(); ++index) {
    const FlashCommand& command = env.flash().commands()[index];
    if (command.opcode != 0x03) continue;
    table_read  = table_read || (command.address == uint32_t(kRegionTableOffset + 4 * 10) && command.bytes_out >= 4);
    region_read = region_read || (command.address == uint32_t(kNetOffset + 9 * kRegionRows * kRowBytes) &&
                                  command.bytes_out >= uint64_t(kRegionRows * kRowBytes));
  }
  CHECK(table_read);
  CHECK(region_read);

  // Against the model: one classified event moved to RELOAD, nothing else.
  Epoch& epoch = env.epoch();
  epoch.model->drain();
  const auto predicted = epoch.model->counters(env.boundaries(epoch), {});
  std::array<int64_t, 64> difference{};
  int compared = 0;
  for (const HistogramPacket& hist : env.histograms(epoch)) {
    const auto found = predicted.find(hist.period);
    if (found == predicted.end()) continue;
    ++compared;
    for (int index = 0; index < 64; ++index) difference[index] += int64_t{hist.counters[index]} - found->second[index];
  }
  CHECK_GE(compared, 4);
  CHECK_EQ(difference[model::kCntReload], 1);
  int64_t moved = 0;
  for (int index = 0; index <= model::kCntAmbiguous; ++index) {
    if (index == model::kCntVeto || index == model::kCntPileup) continue;
    moved += difference[index];
    CHECK_LE(difference[index], 0);
  }
  CHECK_EQ(moved, -1);
  for (int index = model::kCntVeto; index < 64; ++index) {
    if (index == model::kCntReload || index == model::kCntAmbiguous) continue;
    if (difference[index] != 0) FAIL_CHECK(counter_name(index) << " differs by " << difference[index]);
  }
  env.check_clean();
}

// ---- LOCAL_TICK rollover ---------------------------------------------------------------------

BENCH_CASE(local_tick_rollover, BenchOptions{.rate = 100000}) {
  // LOCAL_TICK rolls over every 67 s, so it is moved to 20,000 ticks before the wrap
  // through public access, right after a boundary and away from any particle.
  Probe probe;
  REQUIRE(load_probe(probe));
  bench.periods(1, kSpacing, 10000);
  TopEnv& env = bench.env();

  std::vector<vpiHandle> counters;
  for (const std::string& name : probe.matching("u_sys.*local_tick[a-z_]*(_reg|\\.copy_[abc]_reg)$")) {
    if (vpiHandle handle = probe.handle(name)) {
      if (probe.width(handle) == 32) {
        counters.push_back(handle);
        std::printf("  local tick register %s\n", name.c_str());
      }
    } else {
      FAIL_CHECK("no public handle for " << name);
    }
  }
  REQUIRE(!counters.empty());

  const uint64_t edge = env.now() + 1000;
  env.pps_at(edge);
  const uint64_t poke = edge + 3 + 6000;
  env.generator().pause(poke - 3000, poke + 200);
  env.run(poke - env.now());
  // The checkers assert that LOCAL_TICK counts by one and that tags follow it through the
  // ingress pipeline, which the write breaks on purpose, so assertions are off for the
  // 32 ticks after it.
  const uint32_t value = 0xFFFFFFFFu - 20000;
  env.context().assertOn(false);
  for (vpiHandle handle : counters) probe.put(handle, value);
  env.note_local_write(env.now(), value);
  env.run(32);
  env.context().assertOn(true);
  env.run(kSpacing - 6000);
  env.pps_train(3, kSpacing);
  env.run(30000);

  const uint32_t read = env.read(reg::kLocalTick);
  CHECK_LT(read, 200000u);
  CHECK_EQ(env.read(reg::kPeriodNum), 5u);
  CHECK_EQ(env.read(reg::kStatus) & reg::kStatusDeferred, 0u);
  const auto hists = env.histograms(env.epoch());
  bool wrapped = false;
  for (const HistogramPacket& hist : hists) wrapped = wrapped || hist.start_tick < 100000;
  CHECK(wrapped);
  CHECK_GE(bench.compare(true), 4);
  check_lengths(env, env.epoch());
  env.check_clean();
}

// ---- Configuration engine upsets while gated -----------------------------------------------

// One copy of one bit of every triplicated register of the configuration engine is upset
// while the engine is idle and its clock gated, and the copies must agree again before
// that clock ticks. After one scrub pass the second copy of each bit is upset. Then two
// copies of new bits are upset 256 ticks apart with the gate closed throughout. The vote
// of every register must stay as it was, the pins must stay idle, and afterwards a
// FLASH_CRC command must give zlib's CRC-32 of the flash and the packets must count as
// the model.
BENCH_CASE(cfg_upsets_while_gated, BenchOptions{.rate = 20000}) {
  Probe probe;
  REQUIRE(load_probe(probe));
  TopEnv& env = bench.env();

  std::vector<TmrRegister> registers;
  // The page buffer runs on the gated clock with its memory, so its initialization flag
  // is repaired when the gate opens, like the registers of the other gated units.
  for (const TmrRegister& entry : tmr_registers(probe)) {
    if (entry.name.rfind("brn_top.u_cfg.", 0) == 0 && entry.name.find(".u_init_done") == std::string::npos)
      registers.push_back(entry);
  }
  std::printf("  %zu triplicated registers in the configuration engine\n", registers.size());
  REQUIRE(registers.size() >= 10);
  vpiHandle cfg_clock = probe.handle("brn_top.u_cfg.clk");
  REQUIRE(cfg_clock != nullptr);

  // The hook runs after each rising edge, where the gated clock is high exactly when it ticked.
  uint64_t cfg_ticks = 0;
  uint64_t last_cfg_tick = 0;
  bool watch_pins = false;
  int pin_faults = 0;
  env.add_hook([&](uint64_t tick) {
    if (probe.get_bit(cfg_clock, 0)) {
      ++cfg_ticks;
      last_cfg_tick = tick;
    }
    const TopOutputs& out = env.outputs();
    if (watch_pins && (!out.cs_n || out.sclk || out.mosi) && pin_faults++ < 4) {
      FAIL_CHECK("SPI pins moved at tick " << tick);
    }
  });

  const uint32_t boot_status = env.read(reg::kBootStatus);
  const uint32_t records[2] = {env.read(reg::kBank0Record), env.read(reg::kBank1Record)};
  CHECK_EQ(boot_status, bench.prediction().boot_status());
  CHECK_EQ(records[0], bench.prediction().bank_record());
  const std::size_t commands = env.flash().commands().size();

  // Helpers: wait for a closed gate, vote of every register, copies still differing
  auto wait_gated = [&](uint64_t ticks) {
    return env.run_until([&] { return env.now() > last_cfg_tick + ticks; }, 200000);
  };
  auto votes = [&]() {
    std::vector<std::vector<bool>> result;
    for (const TmrRegister& entry : registers) {
      std::vector<bool> bits(static_cast<std::size_t>(entry.width));
      for (int bit = 0; bit < entry.width; ++bit) {
        const int ones = probe.get_bit(entry.copies[0], bit) + probe.get_bit(entry.copies[1], bit) +
                         probe.get_bit(entry.copies[2], bit);
        bits[bit] = ones >= 2;
      }
      result.push_back(bits);
    }
    return result;
  };
  auto check_repaired = [&](const char* when) {
    for (const TmrRegister& entry : registers) {
      const int count = differing_bits(probe, entry);
      if (count) FAIL_CHECK(count << " bits of " << entry.name << " not repaired while gated " << when);
    }
  };
  auto check_votes = [&](const std::vector<std::vector<bool>>& before, const char* when) {
    const auto after = votes();
    for (std::size_t index = 0; index < registers.size(); ++index) {
      if (after[index] != before[index]) FAIL_CHECK("vote of " << registers[index].name << " changed " << when);
    }
  };
  std::uniform_int_distribution<int> pick(0, 1 << 20);
  auto pick_bits = [&]() {
    std::vector<int> bits;
    for (const TmrRegister& entry : registers) bits.push_back(pick(rng()) % entry.width);
    return bits;
  };
  auto upset = [&](const std::vector<int>& bits, int copy) {
    for (std::size_t index = 0; index < registers.size(); ++index) {
      CHECK(probe.flip_bit(registers[index].copies[(index + copy) % 3], bits[index]));
    }
  };

  // First copy, with the engine idle and gated
  REQUIRE(wait_gated(256));
  watch_pins = true;
  const auto bits = pick_bits();
  uint64_t gated_from = cfg_ticks;
  upset(bits, 0);
  env.run(16);
  CHECK_EQ(cfg_ticks, gated_from);
  check_repaired("after the first upsets");

  // One scrub pass, which starts at once because the period is shortened to its minimum
  const uint32_t passes = env.read(reg::kScrubPasses);
  CHECK(env.write_ok(reg::kScrubPeriod, 1));
  bool passed = false;
  for (int poll = 0; poll < 40 && !passed; ++poll) {
    env.run(256);
    passed = env.read(reg::kScrubPasses) > passes;
  }
  REQUIRE(passed);

  // Second copy of the same bits, again while gated
  REQUIRE(wait_gated(256));
  auto before = votes();
  gated_from = cfg_ticks;
  upset(bits, 1);
  env.run(256);
  CHECK_EQ(cfg_ticks, gated_from);
  check_votes(before, "by two upsets a scrub pass apart");
  check_repaired("after the second upsets");

  // Two copies of new bits, 256 ticks apart within one closed span of the gate
  const auto more_bits = pick_bits();
  upset(more_bits, 2);
  env.run(256);
  upset(more_bits, 0);
  env.run(256);
  CHECK_EQ(cfg_ticks, gated_from);
  check_votes(before, "by two upsets in one closed span");

  CHECK_EQ(env.read(reg::kStatus) & reg::kStatusCfgBusy, 0u);
  CHECK_EQ(env.read(reg::kBootStatus), boot_status);
  CHECK_EQ(env.read(reg::kBank0Record), records[0]);
  CHECK_EQ(env.read(reg::kBank1Record), records[1]);
  CHECK_EQ(env.read(reg::kUploadStatus), 0u);
  CHECK_EQ(env.read(reg::kFlashCrc), 0u);
  CHECK_EQ(env.flash().commands().size(), commands);
  watch_pins = false;
  CHECK_EQ(pin_faults, 0);

  // FLASH_CRC of pages 0 to 3 of slot A at the fastest divider
  CHECK(env.write_ok(reg::kSpiDiv, 0));
  const uint16_t value = 0x0300;
  CHECK(env.write_ok(reg::kCommand, uint32_t(reg::kCmdFlashCrc) | uint32_t(value) << 16));
  bool done = false;
  for (int poll = 0; poll < 80 && !done; ++poll) {
    env.run(512);
    done = !(env.read(reg::kUploadStatus) & reg::kUploadBusyBit);
  }
  REQUIRE(done);
  CHECK_EQ(env.read(reg::kUploadStatus), reg::upload_status(reg::kUploadCrc, false, reg::kResultGood, value));
  CHECK_EQ(env.read(reg::kFlashCrc), crc32_bytes(env.flash().memory(), kImageAAddress, 4 * 256));
  const FlashCommand* read = nullptr;
  for (std::size_t index = commands; index < env.flash().commands().size(); ++index) {
    if (env.flash().commands()[index].opcode == 0x03) read = &env.flash().commands()[index];
  }
  REQUIRE(read != nullptr);
  CHECK_EQ(read->address, kImageAAddress);
  CHECK_EQ(read->bytes_out, uint64_t{4 * 256});
  CHECK_EQ(read->min_half, uint64_t{1});
  CHECK_EQ(read->max_half, uint64_t{1});
  CHECK(env.flash().errors().empty());

  bench.periods(2, kSpacing, 10000);
  CHECK_GE(bench.compare(), 2);
  const auto entries = log_entries(env.epoch());
  CHECK_EQ(count_code(entries, reg::kLogFsmRecover), 0);
  CHECK_EQ(count_code(entries, reg::kLogImageBad), 0);
  env.check_clean();
}

// ---- Histogram close state ---------------------------------------------------------------

namespace {

constexpr uint64_t kCloseIdle    = 0;
constexpr uint64_t kCloseReadout = 6;
constexpr int      kCloseStates  = 8;

uint64_t voted(const Probe& probe, const TmrRegister& entry) {
  const uint64_t a = probe.get(entry.copies[0]);
  const uint64_t b = probe.get(entry.copies[1]);
  const uint64_t c = probe.get(entry.copies[2]);
  return (a & b) | (b & c) | (a & c);
}

bool copies_agree(const Probe& probe, const TmrRegister& entry) { return differing_bits(probe, entry) == 0; }

}  // namespace

// One copy of the histogram close state flipped in every state that a period close
// passes through at 200,000 events/s, each state once per copy, with copies of the close
// timer and the flush flag flipped along. One copy of the readout index is flipped every
// 8 ticks of a readout, and one of the flush step or flush amount every 512 ticks of a
// close, one bit or every bit in turn. The drain and flush states, which only a close
// time-out reaches, are covered by the unit test. The voters hide every upset: each
// period's packet is sent exactly once, no recovery is logged and every packet equals
// the model.
BENCH_CASE(hist_close_state_upsets_200k, BenchOptions{.rate = 200000, .budget = 100000000}) {
  Probe probe;
  REQUIRE(load_probe(probe));
  bench.periods(1, kSpacing, 10000);
  TopEnv& env = bench.env();
  TmrRegister state, timer, flag, index, step, amount;
  REQUIRE(find_register(probe, "brn_top.u_hist.u_close.u_state", state));
  REQUIRE(find_register(probe, "brn_top.u_hist.u_close.u_timer", timer));
  REQUIRE(find_register(probe, "brn_top.u_hist.u_close.u_flush_flag", flag));
  REQUIRE(find_register(probe, "brn_top.u_hist.u_close.u_readout_index", index));
  REQUIRE(find_register(probe, "brn_top.u_hist.u_close.u_flush_step", step));
  REQUIRE(find_register(probe, "brn_top.u_hist.u_close.u_flush_amount", amount));

  // One bit or every bit of one copy, in turn
  int field_hits = 0;
  std::array<int, 3> field_counts{};
  auto flip_field = [&](const TmrRegister& entry, int which) {
    const int copy = field_hits % 3;
    if ((field_hits / 3) % 2) {
      for (int bit = 0; bit < entry.width; ++bit) CHECK(probe.flip_bit(entry.copies[copy], bit));
    } else {
      CHECK(probe.flip_bit(entry.copies[copy], field_hits % entry.width));
    }
    ++field_hits;
    ++field_counts[which];
  };

  // Each visit of a state takes one upset as soon as all copies agree. The unit's clock
  // may be gated in idle, so a copy can stay unrepaired for a while and must not be hit
  // a second time.
  std::array<int, kCloseStates> hits{};
  int timer_hits = 0, flag_hits = 0;
  uint64_t last_state = kCloseIdle;
  bool visit_hit = true;
  bool armed = true;
  env.add_hook([&](uint64_t tick) {
    if (!armed) return;
    const uint64_t current = voted(probe, state);
    if (current != last_state) visit_hit = false;
    last_state = current;
    if (current >= kCloseStates) return;
    const bool agree = copies_agree(probe, state) && copies_agree(probe, timer) && copies_agree(probe, flag) &&
                       copies_agree(probe, index) && copies_agree(probe, step) && copies_agree(probe, amount);
    if (!agree) return;
    if (!visit_hit) {
      const int copy = hits[current] % 3;
      CHECK(probe.flip_bit(state.copies[copy], hits[current] % state.width));
      ++hits[current];
      visit_hit = true;
    } else if (current != kCloseIdle && tick % 512 == 0) {
      if (tick % 1024 == 0) {
        CHECK(probe.flip_bit(timer.copies[timer_hits % 3], timer_hits % timer.width));
        ++timer_hits;
      } else {
        CHECK(probe.flip_bit(flag.copies[flag_hits % 3], 0));
        ++flag_hits;
      }
    } else if (current == kCloseReadout && tick % 8 == 0) {
      flip_field(index, 0);
    } else if (current != kCloseIdle && tick % 512 == 256) {
      if (tick % 1024 == 256) flip_field(step, 1);
      else flip_field(amount, 2);
    }
  });

  const std::size_t packets_before = env.epoch().packets.size();
  bench.periods(3, kSpacing, 10000);
  armed = false;
  env.run(2000);

  for (int index = 0; index < kCloseStates; ++index) {
    std::printf("  close state %d: %d upsets\n", index, hits[index]);
    if (index == 3 || index == 4) continue;
    CHECK_GE(hits[index], 3);
  }
  std::printf("  timer copies: %d upsets, flush flag copies: %d upsets\n", timer_hits, flag_hits);
  CHECK_GE(timer_hits, 3);
  CHECK_GE(flag_hits, 3);
  std::printf("  readout index copies: %d upsets, flush step copies: %d, flush amount copies: %d\n",
              field_counts[0], field_counts[1], field_counts[2]);
  CHECK_GE(field_counts[0], 12);
  CHECK_GE(field_counts[1], 3);
  CHECK_GE(field_counts[2], 3);

  // Exactly one whole packet per period, in order, and none cut short
  int histogram_packets = 0;
  for (std::size_t index = packets_before; index < env.epoch().packets.size(); ++index) {
    const Packet& packet = env.epoch().packets[index];
    if (packet.type != kPacketHistogram) continue;
    ++histogram_packets;
    CHECK(complete_histogram(packet));
  }
  CHECK_EQ(histogram_packets, 3);
  CHECK_GE(bench.compare(), 4);
  CHECK_EQ(env.read(reg::kPeriodNum), 4u);
  const auto entries = log_entries(env.epoch());
  CHECK_EQ(count_code(entries, reg::kLogFsmRecover), 0);
  env.check_clean();
}

// ---- Coincidence overflow tracker fields ----------------------------------------------------

// Windows of 4 ticks let 16 single-channel particles 6 ticks apart hold every slot, and
// the F1 and F2 pairs after them go through the overflow tracker. In every tick in which
// the tracker is open, one copy of its tag, pattern and bad-table flag is upset, and in
// every tick in which its close record waits, one copy of the record. Upsets alternate
// between one bit and every bit of the copy. Every packet must equal the model, with its
// dead-time triggers in their own half.
TEST_CASE(coinc_tracker_field_upsets) {
  Probe probe;
  REQUIRE(load_probe(probe));
  BenchOptions options;
  options.rate = 50000;
  Bench bench(options);
  TopEnv& env = bench.env();
  Image image = bench.image_a();
  for (auto& window : image.params.window) window = 4;
  env.flash().load(kImageAAddress, build_image(image));
  bench.set_prediction(model::predict_boot(env.flash().memory(), false, false));
  REQUIRE(bench.prediction().image.params.window[0] == 4);
  bench.reset_and_configure();
  REQUIRE(bench.boot());

  TmrRegister control, fields, record;
  REQUIRE(find_register(probe, "brn_top.u_coinc.u_tracker.u_control", control));
  REQUIRE(find_register(probe, "brn_top.u_coinc.u_tracker.u_fields", fields));
  REQUIRE(find_register(probe, "brn_top.u_coinc.u_tracker.u_record", record));

  int field_upsets = 0, record_upsets = 0;
  auto upset = [&](const TmrRegister& entry, int count) {
    const vpiHandle copy = entry.copies[count % 3];
    if (count % 2 == 0) {
      CHECK(probe.flip_bit(copy, (count / 2) % entry.width));
      return;
    }
    for (int bit = 0; bit < entry.width; ++bit) CHECK(probe.flip_bit(copy, bit));
  };
  env.add_hook([&](uint64_t) {
    const uint64_t flags = voted(probe, control);
    if ((flags & 4) && copies_agree(probe, fields)) upset(fields, field_upsets++);
    if ((flags & 2) && copies_agree(probe, record)) upset(record, record_upsets++);
  });

  uint64_t next_pps = env.now() + 1000;
  for (int period = 0; period < 4; ++period) {
    const uint64_t base = env.now() + 2000;
    for (int channel = 0; channel < 16; ++channel) sharp_particle(env.generator(), base + 6 * channel, {channel});
    for (int pad = 0; pad < 6; ++pad) sharp_particle(env.generator(), base + 96 + 6 * pad, {pad, 6 + pad});
    env.pps_at(next_pps);
    env.run(next_pps + 4 - env.now());
    next_pps += kSpacing;
    env.run(next_pps - 1000 - env.now());
  }
  env.pps_at(next_pps);
  env.run(next_pps + 4 - env.now());
  env.run(30000);

  std::printf("  %d upsets of the tracker fields, %d of the close record\n", field_upsets, record_upsets);
  CHECK_GE(field_upsets, 40);
  CHECK_GE(record_upsets, 8);

  uint64_t deadtime = 0;
  for (const HistogramPacket& hist : env.histograms(env.epoch())) {
    uint64_t sum = 0;
    for (int index = 0; index <= model::kCntReload; ++index) sum += hist.counters[index];
    CHECK_EQ(sum, uint64_t{hist.counters[model::kCntTrigger]});
    deadtime += hist.counters[model::kCntDeadtime];
  }
  std::printf("  %llu dead-time triggers\n", static_cast<unsigned long long>(deadtime));
  CHECK_GT(deadtime, 0u);
  CHECK_GE(bench.compare(), 4);
  env.check_clean();
}

// ---- Histogram packet cut short ------------------------------------------------------------

// The counter index of the telemetry packetizer lowered from 40 to 8 by an upset while it
// loads the counters of a histogram packet. The readout still runs to its end, then the
// packetizer waits for counters that never come, and the source time-out closes the
// packet with its CRC word. That packet is stamped with the first offer of its own word
// 0, carries the model's counters, sets no HIST_READY and is logged once with
// FSM_RECOVER 9. The next packets are whole and equal the model.
BENCH_CASE(hist_packet_cut_short, BenchOptions{.rate = 20000}) {
  Probe probe;
  REQUIRE(load_probe(probe));
  bench.periods(1, kSpacing, 10000);
  TopEnv& env = bench.env();
  vpiHandle state = probe.handle("brn_top.u_tlm.state_reg");
  vpiHandle kind  = probe.handle("brn_top.u_tlm.kind_reg");
  vpiHandle index = probe.handle("brn_top.u_tlm.index_reg");
  TmrRegister sequencer;
  REQUIRE(state != nullptr);
  REQUIRE(kind != nullptr);
  REQUIRE(index != nullptr);
  REQUIRE(find_register(probe, "brn_top.u_hist.u_close.u_state", sequencer));

  CHECK(env.write_ok(reg::kIrqStatus, reg::kIrqHistReady));
  CHECK_EQ(env.read(reg::kIrqStatus) & reg::kIrqHistReady, 0u);
  Epoch& epoch = env.epoch();
  const std::size_t before = epoch.packets.size();

  // Counter word 40 of the next histogram packet (packetizer state 3, kind 0)
  env.pps_at(env.now() + 1000);
  REQUIRE(env.run_until([&] { return probe.get(state) == 3 && probe.get(kind) == 0 && probe.get(index) == 40; },
                        kSpacing));
  const uint64_t upset = env.now();

  // The checker ties the last counter to index 63, which the upset breaks on purpose,
  // so assertions are off until the last counter is loaded, at index 8 + 24.
  env.context().assertOn(false);
  CHECK(probe.flip_bit(index, 5));
  const bool read_out = env.run_until([&] { return probe.get(index) == 32; }, 2000);
  env.run(1);
  env.context().assertOn(true);
  REQUIRE(read_out);
  CHECK_NE(voted(probe, sequencer), kCloseReadout);

  std::size_t cut_index = 0;
  REQUIRE(env.run_until(
      [&] {
        for (std::size_t at = before; at < epoch.packets.size(); ++at) {
          if (epoch.packets[at].type == kPacketHistogram) {
            cut_index = at;
            return true;
          }
        }
        return false;
      },
      3000));
  const Packet cut = epoch.packets[cut_index];
  std::printf("  packet of %zu words closed %llu ticks after the upset\n", cut.words.size(),
              static_cast<unsigned long long>(cut.end_tick - upset));
  CHECK_EQ(cut.words.size(), std::size_t{4 + 8 + 64 + 1});
  CHECK(cut.crc_ok);
  CHECK_GE(cut.end_tick - upset, 1024u);
  CHECK(!model::sets_hist_ready(cut));

  // HIST_READY as the model has it: set by no packet since it was cleared
  bool ready_expected = false;
  for (std::size_t at = before; at < epoch.packets.size(); ++at) {
    ready_expected = ready_expected || model::sets_hist_ready(epoch.packets[at]);
  }
  CHECK_EQ(bool(env.read(reg::kIrqStatus) & reg::kIrqHistReady), ready_expected);

  env.run(kSpacing - (env.now() - upset));
  bench.periods(2, kSpacing, 10000);
  CHECK(env.read(reg::kIrqStatus) & reg::kIrqHistReady);

  // The model's counters of every period, with the boundary of the cut packet's period
  // taken from its record
  REQUIRE(cut.words.size() >= 12);
  std::array<uint32_t, 8> record{};
  for (int word = 0; word < 8; ++word) record[word] = cut.payload(word);
  const uint32_t cut_period = record[0];
  auto bounds = env.boundaries(epoch);
  model::Boundary boundary;
  boundary.tick   = epoch.bench_tick(record[3], env.now());
  boundary.period = cut_period;
  boundary.bank   = epoch.slot_of((record[6] >> 16) & 3, record[6] & 0xFFFF);
  bounds.push_back(boundary);
  std::sort(bounds.begin(), bounds.end(),
            [](const model::Boundary& left, const model::Boundary& right) { return left.period < right.period; });
  epoch.model->drain();
  auto predicted = epoch.model->counters(bounds, {});
  if (epoch.add_counts) epoch.add_counts(predicted, bounds);

  const auto found = predicted.find(cut_period);
  REQUIRE(found != predicted.end());
  REQUIRE(cut_index > 0);
  const auto expected = model::cut_histogram(epoch.packets[cut_index - 1].sequence + 1,
                                             cut.offer_tick - epoch.origin, record, found->second, 64);
  CHECK_EQ(cut.words.size(), expected.size());
  for (std::size_t word = 0; word < std::min(cut.words.size(), expected.size()); ++word) {
    if (cut.words[word] != expected[word]) {
      FAIL_CHECK("cut packet word " << word << ": 0x" << std::hex << cut.words[word] << ", model 0x"
                                    << expected[word]);
    }
  }

  // Whole packets: one per period but the cut one, each equal to the model
  uint32_t next_period = 0;
  int compared = 0;
  for (const HistogramPacket& hist : env.histograms(epoch)) {
    if (next_period == cut_period) ++next_period;
    CHECK_EQ(hist.period, next_period);
    ++next_period;
    const auto model_counts = predicted.find(hist.period);
    if (model_counts == predicted.end()) {
      FAIL_CHECK("no prediction for period " << hist.period);
      continue;
    }
    for (int counter = 0; counter < model::kNumCounters; ++counter) {
      if (hist.counters[counter] != model_counts->second[counter]) {
        FAIL_CHECK("period " << hist.period << " " << counter_name(counter) << ": model "
                             << model_counts->second[counter] << ", packet " << hist.counters[counter]);
      }
    }
    CHECK_EQ(hist.invalid, uint64_t{0});
    CHECK(!hist.flushed);
    CHECK_EQ(uint32_t(hist.start_mtime), hist.start_tick);
    ++compared;
  }
  CHECK_GE(compared, 3);
  env.check_period_starts(epoch);
  for (const Packet& packet : epoch.packets) {
    if (packet.words.size() == std::size_t(packet.length + 5) || &packet == &epoch.packets[cut_index]) {
      CHECK_EQ(packet.mtime, packet.offer_tick - epoch.origin);
    }
  }

  int recoveries = 0;
  for (const LogEntry& entry : log_entries(epoch)) {
    if (entry.code != reg::kLogFsmRecover) continue;
    ++recoveries;
    CHECK_EQ(entry.argument, 9u);
  }
  CHECK_EQ(recoveries, 1);

  // The cut packet is the one stream fault allowed
  int short_packets = 0;
  for (const std::string& text : env.sink().errors()) {
    if (text.rfind("tlast on word 77 of a packet of 79", 0) == 0) ++short_packets;
    else FAIL_CHECK("stream: " << text);
  }
  CHECK_EQ(short_packets, 1);
  for (const std::string& text : env.errors()) FAIL_CHECK(text);
  for (const std::string& text : env.axil().errors()) FAIL_CHECK("AXI4-Lite: " << text);
  for (const std::string& text : env.flash().errors()) FAIL_CHECK("flash: " << text);
}

// ---- Copies on gated clocks -------------------------------------------------------------

namespace {

// Gated units with their gate index
struct GatedUnit {
  const char* name;
  int         gate;
};

const GatedUnit kGatedUnits[] = {
    {"feature", 0},
    {"classifier", 1},
    {"histogram", 2},
    {"telemetry", 3},
};

}  // namespace

// The triplicated registers of the feature, classifier, histogram and telemetry units run
// on their gated clocks. With traffic stopped and every gate closed between two scrub
// passes, one copy of every such register is upset, one bit in the first round and every
// bit in the second. Each copy must still differ while its unit's gate stays closed, and
// every copy must agree again by the end of the next pass, which opens each of these
// gates while it scrubs the unit's memory. Traffic then resumes and every packet must
// equal the model.
SCRUB_CASE(gated_copies_repaired_by_scrub, BenchOptions{.rate = 20000, .budget = 100000000},
           ScrubStart{.names = kNames, .period = 1}) {
  TopEnv& env = run.env();
  Probe& probe = run.probe;
  REQUIRE(run.period == 1u);

  // Every triplicated register of each gated unit, and the unit's gate enable
  constexpr int kUnits = 4;
  std::array<std::vector<TmrRegister>, kUnits> registers;
  std::array<vpiHandle, kUnits> enables{};
  const auto all = tmr_registers(probe);
  for (int unit = 0; unit < kUnits; ++unit) {
    const GatedUnit& gated = kGatedUnits[unit];
    const std::string prefix = gate_unit(gated.gate) + ".";
    for (const TmrRegister& entry : all) {
      if (entry.name.rfind(prefix, 0) == 0) registers[unit].push_back(entry);
    }
    enables[unit] = probe.handle(gate_instance(gated.gate) + ".enable");
    REQUIRE(enables[unit] != nullptr);
    std::printf("  %s unit: %zu triplicated registers\n", gated.name, registers[unit].size());
  }

  // Each unit but the feature unit holds triplicated registers
  for (int unit = 1; unit < kUnits; ++unit) CHECK(!registers[unit].empty());
  for (int unit = 0; unit < kUnits; ++unit) {
    for (const TmrRegister& entry : registers[unit]) REQUIRE(entry.width <= 64);
  }
  auto differ = [&](const TmrRegister& entry) {
    const uint64_t a = probe.get(entry.copies[0]);
    return a != probe.get(entry.copies[1]) || a != probe.get(entry.copies[2]);
  };

  // The hook runs after the clock edge with the requests of the next tick, so an enable
  // seen high there lets the unit's clock through on the next edge. The copies are
  // compared every 256 ticks and once more in the tick before that edge.
  std::array<bool, kUnits> opened{};
  std::array<uint64_t, kUnits> opened_at{};
  std::array<uint64_t, kUnits> last_open{};
  bool watching = false;
  int unrepaired_while_closed = 0;
  int repaired_while_closed = 0;
  env.add_hook([&](uint64_t tick) {
    for (int unit = 0; unit < kUnits; ++unit) {
      const bool open = probe.get_bit(enables[unit], 0);
      if (watching && !opened[unit] && (open || tick % 256 == 0)) {
        for (const TmrRegister& entry : registers[unit]) {
          if (!differ(entry)) {
            if (repaired_while_closed++ < 4) FAIL_CHECK(entry.name << " repaired at tick " << tick << " with the gate closed");
          } else {
            ++unrepaired_while_closed;
          }
        }
      }
      if (open) {
        last_open[unit] = tick;
        if (watching && !opened[unit]) {
          opened[unit] = true;
          opened_at[unit] = tick;
        }
      }
    }
  });
  // No particle arrives while the condition is awaited
  auto run_quiet = [&](const std::function<bool()>& done, uint64_t limit) {
    const uint64_t end = env.now() + limit;
    while (!done() && env.now() < end) {
      env.generator().pause(env.now(), env.now() + 1024);
      env.run_until(done, std::min<uint64_t>(512, end - env.now()));
    }
    return done();
  };
  auto gates_closed_for = [&](uint64_t ticks) {
    for (int unit = 0; unit < kUnits; ++unit) {
      if (env.now() < last_open[unit] + ticks) return false;
    }
    return true;
  };

  const std::size_t packets_before = env.epoch().packets.size();
  std::uniform_int_distribution<int> pick(0, 1 << 20);
  for (int round = 0; round < 2; ++round) {
    const bool all_bits = round == 1;

    // Traffic stops between passes, until the end of the pass after the upsets
    if (run.monitor.running()) REQUIRE(next_pass_end(run));
    REQUIRE(run_quiet([&] { return gates_closed_for(2000); }, 40000));
    REQUIRE(!run.monitor.running());
    REQUIRE(env.now() + 1000 < next_start(run));

    // One copy of every register, in rotation
    int index = 0;
    for (int unit = 0; unit < kUnits; ++unit) {
      for (const TmrRegister& entry : registers[unit]) {
        REQUIRE(differing_bits(probe, entry) == 0);
        const int copy = (index + round) % 3;
        if (all_bits) {
          for (int bit = 0; bit < entry.width; ++bit) CHECK(probe.flip_bit(entry.copies[copy], bit));
        } else {
          CHECK(probe.flip_bit(entry.copies[copy], pick(rng()) % entry.width));
        }
        CHECK_EQ(differing_bits(probe, entry), all_bits ? entry.width : 1);
        ++index;
      }
    }
    const uint64_t upset_tick = env.now();
    opened = {};
    watching = true;

    // The next pass, to its end
    const std::size_t passes = run.monitor.ends().size();
    REQUIRE(run_quiet([&] { return run.monitor.ends().size() > passes; },
                      next_start(run) - env.now() + model::scrub_pass_ticks_bound() + 16));
    watching = false;
    for (int unit = 0; unit < kUnits; ++unit) {
      if (registers[unit].empty()) continue;
      if (!opened[unit]) {
        FAIL_CHECK(kGatedUnits[unit].name << " gate did not open during the pass");
        continue;
      }
      std::printf("  round %d: %s gate closed for %llu ticks after the upsets\n", round, kGatedUnits[unit].name,
                  static_cast<unsigned long long>(opened_at[unit] - upset_tick));
      CHECK_GE(opened_at[unit], run.monitor.starts().back());
      for (const TmrRegister& entry : registers[unit]) {
        const int count = differing_bits(probe, entry);
        if (count) FAIL_CHECK(count << " bits of " << entry.name << " not repaired by the end of the pass");
      }
    }
  }
  std::printf("  %d register checks with a copy still differing behind a closed gate\n", unrepaired_while_closed);
  CHECK_GT(unrepaired_while_closed, 0);
  CHECK_EQ(repaired_while_closed, 0);

  // Traffic again, and every packet against the model
  run.bench->periods(2, kSpacing, 10000);
  CHECK_GT(env.epoch().packets.size(), packets_before);
  CHECK_GE(run.bench->compare(), 3);
  const auto entries = log_entries(env.epoch());
  CHECK_EQ(count_code(entries, reg::kLogFsmRecover), 0);
  CHECK_EQ(run.monitor.protocol_errors(), 0);
  env.check_clean();
}

// ---- Error reports and error counts -------------------------------------------------------

namespace {

// The words of a register copy, read in one access
std::vector<uint32_t> copy_words(vpiHandle copy, int width) {
  s_vpi_value value{};
  value.format = vpiVectorVal;
  vpi_get_value(copy, &value);
  std::vector<uint32_t> words(static_cast<std::size_t>((width + 31) / 32));
  for (std::size_t word = 0; word < words.size(); ++word) words[word] = value.value.vector[word].aval;
  if (width % 32) words.back() &= (1u << (width % 32)) - 1;
  return words;
}

struct ReportUpsets {
  TmrRegister reg;
  int with_detection    = 0;
  int without_detection = 0;
};

// Words that traffic reads in the bank in force, and words that only the scrub reads
std::vector<MemoryWord> report_words(const WordMap& map) {
  return {
      map.word(model::kMemIngress, 8 * 0 + 2, "INGRESS lane 0 THRESH, bank 0 slot 2"),
      map.word(model::kMemIngress, 8 * 2 + 5, "INGRESS lane 2 THRESH, bank 1 slot 1"),
      map.word(model::kMemShaper, 8 * 2 + 2 * 1, "SHAPER lane 2 word 1, bank 0"),
      map.word(model::kMemShaper, 8 * 1 + 2 * 0 + 1, "SHAPER lane 1 word 0, bank 1"),
      map.word(model::kMemCoinc, 16 + 1, "RULE bank 0 word 1"),
      map.word(model::kMemCoinc, 16 + 4 + 1, "RULE bank 1 word 1"),
      map.word(model::kMemFeat, 32 + 1 * 16 + 3, "THERMO lane 1 bank 0 word 3"),
      map.word(model::kMemFeat, 6, "GAIN bank 0 channel 6"),
      map.word(model::kMemFeat, 16 + 3, "GAIN bank 1 channel 3"),
      map.word(model::kMemClass, 0, "CLASSIFIER bank 0"),
      map.word(model::kMemClass, 1, "CLASSIFIER bank 1"),
      map.word(model::kMemNetwork, 3, "network bank 0 row 3"),
      map.word(model::kMemNetwork, 256 + 77, "network bank 1 row 77"),
      map.word(model::kMemCounters, 37, "counter TRIGGER of half 0"),
      map.word(model::kMemCounters, 64 + 45, "counter SINGLES7 of half 1"),
      map.word(model::kMemPrescale, 4, "PRESCALE bank 0 word 4"),
      map.word(model::kMemPrescale, 32 + 3, "PRESCALE bank 1 word 3"),
      map.word(model::kMemCfg, 10, "page buffer word 10"),
      map.word(model::kMemAnomaly, 64 + 9, "anomaly bank 1 row 9"),
  };
}

}  // namespace

// Single-bit upsets in words of every memory kind, some read by traffic and some only by
// the scrub. In each tick that carries one of their detections, one copy of the error
// report holding it (a unit's report, a table's report, the counter pipeline flags or a
// stage of the scrub count pipeline) takes a one-bit upset, and every such register also
// takes upsets in ticks that carry none. The voters hide every upset: each planted word
// counts exactly once in its kind, SCRUB_STATUS is their sum, no uncorrectable word is
// counted and every packet equals the model.
SCRUB_CASE(error_report_upsets, BenchOptions{.rate = 50000}, ScrubStart{.names = kNames}) {
  TopEnv& env = run.env();
  Probe& probe = run.probe;
  WordMap map(probe);

  std::vector<ReportUpsets> targets;
  const std::regex watched("u_err_report\\.u_(corrected|uncorrectable)$|u_c_flags$|u_count\\.u_(inputs|increments)$");
  for (const TmrRegister& entry : tmr_registers(probe)) {
    if (std::regex_search(entry.name, watched)) targets.push_back({entry});
  }
  int unit_reports = 0, scrub_stages = 0;
  for (const ReportUpsets& target : targets) {
    unit_reports += std::regex_search(target.reg.name, std::regex("^brn_top\\.u_[a-z]+\\.u_err_report\\."));
    scrub_stages += std::regex_search(target.reg.name, std::regex("u_scrub\\.u_count\\."));
  }
  std::printf("  %zu error report registers, %d of unit reports, %d scrub count stages\n", targets.size(),
              unit_reports, scrub_stages);
  // Nine units own memory kinds, each with a corrected and an uncorrectable report.
  CHECK_EQ(unit_reports, 18);
  CHECK_EQ(scrub_stages, 2);

  // A register is hit only while its copies agree, so every upset stays single. Ticks
  // with a detection take an upset in the next copy in rotation; each register also takes
  // one in a tick without any, every 64 ticks in rotation over the registers.
  std::size_t quiet_next = 0;
  bool armed = true;
  env.add_hook([&](uint64_t tick) {
    if (!armed) return;
    const bool quiet_turn = tick % 64 == 0;
    for (std::size_t index = 0; index < targets.size(); ++index) {
      ReportUpsets& target = targets[index];
      const auto a = copy_words(target.reg.copies[0], target.reg.width);
      bool carries = false;
      for (uint32_t word : a) carries = carries || word != 0;
      const bool quiet_hit = quiet_turn && !carries && index == quiet_next % targets.size();
      if (!carries && !quiet_hit) continue;
      if (copy_words(target.reg.copies[1], target.reg.width) != a) continue;
      if (copy_words(target.reg.copies[2], target.reg.width) != a) continue;
      if (carries) {
        const int copy = target.with_detection % 3;
        CHECK(probe.flip_bit(target.reg.copies[copy], static_cast<int>(rng()() % target.reg.width)));
        ++target.with_detection;
      } else {
        const int copy = target.without_detection % 3;
        CHECK(probe.flip_bit(target.reg.copies[copy], static_cast<int>(rng()() % target.reg.width)));
        ++target.without_detection;
      }
    }
    if (quiet_turn) ++quiet_next;
  });

  auto words = report_words(map);
  model::ScrubCounts expected;
  for (MemoryWord& word : words) {
    if (!resolve(probe, word)) continue;
    if (!valid_codeword(word)) FAIL_CHECK(word.label << ": stored word is not a codeword of the specified code");
    CHECK(upset(probe, word, false, 5));
    expected.add(word.kind, 1, 0);
  }
  REQUIRE(next_pass_end(run));
  REQUIRE(next_pass_end(run));
  armed = false;
  env.run(8);

  check_mem_errors(env, expected);
  int hit_with = 0, hit_without = 0, scrub_with = 0;
  for (const ReportUpsets& target : targets) {
    hit_with += target.with_detection > 0;
    hit_without += target.without_detection > 0;
    if (std::regex_search(target.reg.name, std::regex("u_scrub\\.u_count\\."))) {
      scrub_with += target.with_detection > 0;
      CHECK_GT(target.without_detection, 0);
    }
    if (target.with_detection > 0) {
      std::printf("  %s: %d upsets with a detection, %d without\n", target.reg.name.c_str(), target.with_detection,
                  target.without_detection);
    }
  }
  std::printf("  %d registers hit with a detection, %d without\n", hit_with, hit_without);
  CHECK_EQ(scrub_with, 2);
  CHECK_GE(hit_with, 10);
  CHECK_EQ(hit_without, static_cast<int>(targets.size()));
  finish(run, 2, 3);
  CHECK_EQ(count_code(log_entries(env.epoch()), reg::kLogCounterUe), 0);
}

// ---- Clock-gate latches ----------------------------------------------------------------------

// One latch copy of each of the six unit clock gates flipped in the middle of the high
// phase over two periods at 100,000 events/s, mostly with the gate closed, copies in
// rotation. Right after the flip the model is evaluated with clk still high. The gated
// clock must not move, and after the next low phase the copies must agree again. Every
// packet must equal the model and no checker may fire.
BENCH_CASE(clock_gate_latch_upsets, BenchOptions{.rate = 100000}) {
  Probe probe;
  REQUIRE(load_probe(probe));
  bench.periods(1, kSpacing, 10000);
  TopEnv& env = bench.env();

  struct Gate {
    vpiHandle latches = nullptr;
    vpiHandle gclk    = nullptr;
    int closed_flips  = 0;
    int open_flips    = 0;
    bool pending      = false;
  };
  std::array<Gate, kGateCount> gates;
  for (int index = 0; index < kGateCount; ++index) {
    const std::string base = gate_instance(index) + ".";
    gates[index].latches = probe.handle(base + "enable_latch");
    gates[index].gclk    = probe.handle(base + "gclk");
    REQUIRE(gates[index].latches != nullptr);
    REQUIRE(gates[index].gclk != nullptr);
    REQUIRE(probe.width(gates[index].latches) == 3);
  }

  // The hook runs after each rising edge, with clk high. A gate is hit only when its
  // copies agree, one gate a tick in rotation, mostly with the gate closed.
  int faults = 0;
  int not_reloaded = 0;
  uint64_t flips = 0;
  bool armed = false;
  env.add_hook([&](uint64_t tick) {
    if (!armed) return;
    for (Gate& gate : gates) {
      if (!gate.pending) continue;
      const uint64_t copies = probe.get(gate.latches);
      if (copies != 0 && copies != 7 && not_reloaded++ < 4) FAIL_CHECK("latch copies differ after a low phase at " << tick);
      gate.pending = false;
    }
    if (tick % 7 != 0) return;
    Gate& gate = gates[(tick / 7) % kGateCount];
    const uint64_t copies = probe.get(gate.latches);
    const bool open = copies == 7;
    if (open && (tick / 7) % 4 != 0) return;
    const bool before = probe.get_bit(gate.gclk, 0);
    const int copy = static_cast<int>(flips++ % 3);
    CHECK(probe.flip_bit(gate.latches, copy));
    env.top().eval();
    const bool after = probe.get_bit(gate.gclk, 0);
    if ((after != before || before != open) && faults++ < 4) {
      FAIL_CHECK("gated clock moved from " << before << " to " << after << " at tick " << tick);
    }
    gate.pending = true;
    ++(open ? gate.open_flips : gate.closed_flips);
  });

  armed = true;
  bench.periods(2, kSpacing, 10000);
  armed = false;
  env.run(20000);
  for (int index = 0; index < kGateCount; ++index) {
    std::printf("  gate %d: %d flips with the gate closed, %d open\n", index, gates[index].closed_flips,
                gates[index].open_flips);
    CHECK_GT(gates[index].closed_flips, 100);
  }
  CHECK_EQ(faults, 0);
  CHECK_EQ(not_reloaded, 0);
  CHECK_GE(bench.compare(), 3);
  const auto entries = log_entries(env.epoch());
  CHECK_EQ(count_code(entries, reg::kLogFsmRecover), 0);
  env.check_clean();

  // Two copies of a closed gate must raise the gated clock in the same evaluation, or the
  // single flips above could not have shown a fault. The run ends here, because the unit
  // takes that edge.
  env.run_until([&] { return probe.get(gates[0].latches) == 0; }, 100000);
  REQUIRE(probe.get(gates[0].latches) == 0);
  CHECK(probe.flip_bit(gates[0].latches, 0));
  CHECK(probe.flip_bit(gates[0].latches, 1));
  env.top().eval();
  CHECK(probe.get_bit(gates[0].gclk, 0));
}

// ---- Gated clocks against their requests -----------------------------------------------------

// From the first reset tick through the boot and two periods at 20,000 events/s with the
// anomaly network on, every unit's gated clock is compared with the request of its gate
// at brn_top. The clock must be low in every low phase, and high in the high phase
// exactly when the request was high in the low phase before or rst_n was low. After the
// boot every gate must be seen to open from closed and to close again.
TEST_CASE(clock_gates_follow_requests) {
  Probe probe;
  REQUIRE(load_probe(probe));
  BenchOptions options;
  options.rate    = 20000;
  options.anomaly = true;
  Bench bench(options);
  TopEnv& env = bench.env();

  // Gate table against the design
  std::set<std::string> listed;
  for (int index = 0; index < kGateCount; ++index) listed.insert(gate_instance(index) + ".gclk");
  const auto found = probe.matching("\\.gclk$");
  CHECK_EQ(found.size(), listed.size());
  for (const std::string& name : found) {
    if (!listed.count(name)) FAIL_CHECK(name << " is a gated clock missing from the gate table");
  }

  const vpiHandle requests = probe.handle("brn_top.gate_request");
  REQUIRE(requests != nullptr);
  REQUIRE(probe.width(requests) == kGateCount);
  std::array<vpiHandle, kGateCount> clocks{};
  for (int index = 0; index < kGateCount; ++index) {
    clocks[index] = probe.handle(gate_instance(index) + ".gclk");
    REQUIRE(clocks[index] != nullptr);
  }

  // Expected clock of each gate, taken in the low phase
  struct Record {
    uint64_t reset_ticks  = 0;
    uint64_t open_ticks   = 0;
    uint64_t closed_ticks = 0;
    uint64_t wakes        = 0;
    uint64_t sleeps       = 0;
    bool     was_open     = true;
  };
  std::array<Record, kGateCount> records{};
  std::array<bool, kGateCount> expected{};
  uint64_t sampled_tick = ~uint64_t{0};
  uint64_t compared     = 0;
  int faults            = 0;
  bool booted           = false;
  auto fault = [&](int index, uint64_t tick, const char* what) {
    if (faults++ < 8) FAIL_CHECK(gate_instance(index) << ".gclk " << what << " at tick " << tick);
  };

  env.add_low_hook([&](uint64_t tick) {
    const bool in_reset = env.top().rst_n == 0;
    for (int index = 0; index < kGateCount; ++index) {
      if (probe.get_bit(clocks[index], 0)) fault(index, tick, "high with clk low");
      expected[index] = in_reset || probe.get_bit(requests, index);
      if (in_reset) ++records[index].reset_ticks;
    }
    sampled_tick = tick;
  });
  env.add_hook([&](uint64_t tick) {
    if (sampled_tick != tick) {
      if (faults++ < 8) FAIL_CHECK("no low-phase sample in tick " << tick);
      return;
    }
    ++compared;
    for (int index = 0; index < kGateCount; ++index) {
      const bool open = probe.get_bit(clocks[index], 0);
      if (open != expected[index]) fault(index, tick, open ? "high without a request" : "low with a request");
      if (!booted) continue;
      Record& record = records[index];
      ++(open ? record.open_ticks : record.closed_ticks);
      if (open && !record.was_open) ++record.wakes;
      if (!open && record.was_open) ++record.sleeps;
      record.was_open = open;
    }
  });

  bench.reset_and_configure();
  REQUIRE(bench.boot());
  booted = true;
  bench.periods(2, kSpacing, 10000);

  for (int index = 0; index < kGateCount; ++index) {
    const Record& record = records[index];
    std::printf("  %s: %llu ticks in reset, then %llu open and %llu closed, %llu wakes\n",
                gate_instance(index).c_str(), static_cast<unsigned long long>(record.reset_ticks),
                static_cast<unsigned long long>(record.open_ticks), static_cast<unsigned long long>(record.closed_ticks),
                static_cast<unsigned long long>(record.wakes));
    CHECK_GT(record.reset_ticks, 0u);
    CHECK_GT(record.open_ticks, 0u);
    CHECK_GT(record.closed_ticks, 0u);
    CHECK_GT(record.wakes, 0u);
    CHECK_GT(record.sleeps, 0u);
  }
  std::printf("  %llu ticks compared\n", static_cast<unsigned long long>(compared));
  CHECK_EQ(compared, env.now());
  CHECK_EQ(faults, 0);
  bench.compare();
  env.check_clean();
}

int main(int argc, char** argv) { return brn::run(argc, argv); }
