// ============================================================================
// tb_scrub.cpp : scrub passes and memory errors at the top level
// ============================================================================

#include <cstdio>
#include <memory>
#include <optional>
#include <string>

#include "brn_scrub_bench.h"
#include "brn_tb_regs_tlm.h"

using namespace brn;

namespace {

constexpr uint64_t kSpacing = 24000;
constexpr uint64_t kUnit    = model::kScrubPeriodUnit;

const char* const kNames = "build/top/tb_scrub/names.txt";

// ---- Common bring-up ---------------------------------------------------------------------

bool start(ScrubRun& run, const BenchOptions& options, uint32_t period, bool traffic_period = true) {
  ScrubStart settings;
  settings.names          = kNames;
  settings.period         = period;
  settings.traffic_period = traffic_period;
  return start_scrub_run(run, options, settings);
}

ScrubStart scrub_start(uint32_t period) { return ScrubStart{.names = kNames, .period = period}; }

// Runs to a number of ticks before the next pass start, with no particle and no PPS edge
// from then until after the pass, so that only the scrub reads the words planted then.
void quiet_before_pass(ScrubRun& run, uint64_t lead = 3000, uint64_t after = 8000) {
  TopEnv& env = run.env();
  if (run.monitor.running()) next_pass_end(run);
  const uint64_t pass = next_start(run);
  env.generator().pause(pass - lead - 6000, pass + after);
  if (env.now() + lead < pass) env.run(pass - lead - env.now());
}

// WINDOW words of layers 0 to 5 of both banks are read by the flop-copy refresh every
// 12 ticks, so the refresh finds an error before the scrub does and counts it once.
// WINDOW words of layers 0 to 5, which the coincidence refresh reads all the time
bool refreshed(const MemoryWord& word) {
  return word.kind == model::kMemCoinc && word.flat < 16 && (word.flat & 7) < 6;
}

// Words of the bank not in force (bank 1) and words no event reads, one or more per kind.
std::vector<MemoryWord> unread_words(const WordMap& map) {
  return {
      map.word(model::kMemIngress, 8 * 2 + 5, "INGRESS lane 2 THRESH, bank 1 slot 1"),
      map.word(model::kMemIngress, 32 + 8 * 1 + 6, "INGRESS lane 1 timing, bank 1 slot 2"),
      map.word(model::kMemShaper, 8 * 1 + 2 * 0 + 1, "SHAPER lane 1 word 0, bank 1"),
      map.word(model::kMemShaper, 8 * 3 + 2 * 1 + 1, "SHAPER lane 3 word 1, bank 1"),
      map.word(model::kMemCoinc, 8 + 2, "WINDOW bank 1 layer 2"),
      map.word(model::kMemCoinc, 8 + 6, "WINDOW bank 1 word 6 (no layer)"),
      map.word(model::kMemCoinc, 16 + 4 + 1, "RULE bank 1 word 1"),
      map.word(model::kMemFeat, 16 + 3, "GAIN bank 1 channel 3"),
      map.word(model::kMemFeat, 32 + 5 * 16 + 8 + 2, "THERMO lane 5 bank 1 word 2"),
      map.word(model::kMemClass, 1, "CLASSIFIER bank 1"),
      map.word(model::kMemNetwork, 256 + 77, "network bank 1 row 77"),
      map.word(model::kMemNetwork, 200, "network bank 0 row 200 (past the image)"),
      map.word(model::kMemQueue, 16 + 5, "queue meta entry 5"),
      map.word(model::kMemCounters, 64 + 61, "counter 61 of half 1"),
      map.word(model::kMemPrescale, 32 + 3, "PRESCALE bank 1 word 3"),
      map.word(model::kMemCfg, 10, "page buffer word 10"),
      map.word(model::kMemAnomaly, 64 + 40, "anomaly bank 1 row 40"),
      map.word(model::kMemAnomaly, 3, "anomaly bank 0 row 3 (anomaly network disabled)"),
  };
}

// Image rows whose bank 0 and bank 1 copies differ in any of their 620 stored bits
int rows_differing_between_banks(Probe& probe, vpiHandle memory) {
  int differing = 0;
  for (int row = 0; row < kNetRows; ++row) {
    vpiHandle bank0 = probe.word(memory, row);
    vpiHandle bank1 = probe.word(memory, 256 + row);
    for (int bit = 0; bit < 620; ++bit) {
      if (probe.get_bit(bank0, bit) != probe.get_bit(bank1, bit)) {
        ++differing;
        break;
      }
    }
  }
  return differing;
}

}  // namespace

// ---- Pass timing and registers -------------------------------------------------------------

// Reset values, SCRUB_PERIOD range, the first pass at init_done, the visit order of every
// word, the start interval and the pass registers against the monitor.
TEST_CASE(scrub_pass_timing) {
  ScrubRun run;
  BenchOptions options;
  options.rate = 50000;
  REQUIRE(load_public_names(run.probe, kNames));
  run.bench = std::make_unique<Bench>(options);
  TopEnv& env = run.env();
  REQUIRE(run.monitor.attach(env, run.probe));
  run.monitor.keep_requests(true);
  run.bench->reset_and_configure();
  REQUIRE(run.bench->boot());

  // Reset values and the first pass
  CHECK_EQ(env.read(reg::kScrubPeriod), model::kScrubPeriodReset);
  REQUIRE(!run.monitor.starts().empty());
  CHECK_EQ(run.monitor.starts().front(), run.monitor.first_init_done() + 1);
  std::printf("  first pass start %llu ticks after the reset release (model %llu)\n",
              static_cast<unsigned long long>(run.monitor.starts().front() - env.epoch().origin),
              static_cast<unsigned long long>(model::kScrubFirstStart));
  env.epoch().model->set_scrub_schedule(model::ScrubSchedule(run.monitor.starts().front(), model::kScrubPeriodReset));
  REQUIRE(run.monitor.ends().size() == 1u);
  CHECK_EQ(env.read(reg::kScrubPasses), 1u);
  CHECK_EQ(env.read(reg::kScrubPassTicks), uint32_t(run.monitor.ends()[0] - run.monitor.starts()[0]));
  CHECK_EQ(env.read(reg::kScrubStatus), 0u);
  for (int kind = 0; kind < model::kNumMemKinds; ++kind) CHECK_EQ(env.read(mem_err_register(kind)), 0u);

  // Every word of every kind once, in order, the first request in the tick after the start
  std::vector<ScrubMonitor::Request> first_pass;
  for (const auto& request : run.monitor.requests()) {
    if (request.tick <= run.monitor.ends()[0]) first_pass.push_back(request);
  }
  CHECK_EQ(first_pass.size(), std::size_t(model::scrub_total_words()));
  std::size_t position = 0;
  bool ordered = first_pass.size() == std::size_t(model::scrub_total_words());
  for (int kind = 0; kind < model::kNumMemKinds && ordered; ++kind) {
    for (int word = 0; word < model::kScrubWords[kind] && ordered; ++word, ++position) {
      ordered = first_pass[position].kind == kind && first_pass[position].word == uint32_t(word);
      if (!ordered) {
        FAIL_CHECK("request " << position << " is kind " << first_pass[position].kind << " word "
                              << first_pass[position].word << ", expected kind " << kind << " word " << word);
      }
    }
  }
  if (!first_pass.empty()) CHECK_GE(first_pass.front().tick, run.monitor.starts()[0] + 1);
  run.monitor.keep_requests(false);

  // Range of SCRUB_PERIOD: out-of-range values are refused and change nothing
  CHECK_EQ(int(env.write(reg::kScrubPeriod, 0)), int(kRespSlverr));
  CHECK_EQ(int(env.write(reg::kScrubPeriod, 41)), int(kRespSlverr));
  CHECK_EQ(env.read(reg::kScrubPeriod), model::kScrubPeriodReset);
  CHECK(env.write_ok(reg::kScrubPeriod, 40));
  CHECK_EQ(env.read(reg::kScrubPeriod), 40u);

  // Shortening the period lets the waiting pass start at once
  const uint64_t shortened = env.now();
  if (env.write_ok(reg::kScrubPeriod, 1)) run.period = 1;
  REQUIRE(next_pass_end(run));
  const uint64_t started = run.monitor.starts().back();
  CHECK_GE(started, shortened);
  CHECK_LE(started, shortened + 40);

  // Passes exactly one period apart under traffic, and each pass inside its bounds
  run.bench->periods(1, kSpacing, 1000);
  for (int pass = 0; pass < 3; ++pass) REQUIRE(next_pass_end(run));
  const auto& starts = run.monitor.starts();
  const auto& ends   = run.monitor.ends();
  for (std::size_t index = starts.size() - 3; index < starts.size(); ++index) {
    const uint64_t spacing = std::max<uint64_t>(run.period * kUnit, ends[index - 1] - starts[index - 1] + 1);
    CHECK_EQ(starts[index] - starts[index - 1], spacing);
    CHECK_GE(ends[index] - starts[index], model::scrub_pass_ticks_fastest());
    CHECK_LE(ends[index] - starts[index], model::scrub_pass_ticks_bound());
  }
  env.run(4);
  CHECK_EQ(env.read(reg::kScrubPassTicks), uint32_t(ends.back() - starts.back()));
  CHECK_EQ(env.read(reg::kScrubPasses), uint32_t(ends.size()));
  CHECK_EQ(run.monitor.protocol_errors(), 0);
  CHECK_EQ(env.read(reg::kStatus) & reg::kStatusScrubSlow, 0u);
  CHECK_EQ(env.read(reg::kIrqStatus) & reg::kIrqScrubSlow, 0u);
  CHECK_EQ(env.read(reg::kScrubStatus), 0u);
  std::printf("  pass ticks %llu, passes %zu\n", static_cast<unsigned long long>(ends.back() - starts.back()),
              ends.size());
  finish(run, 2, 3);
}

// ---- Single upsets ------------------------------------------------------------------------

// One bit in a word of every kind that no event reads: each is found by the next pass,
// counted once in its kind (twice for a refreshed WINDOW word), logged with its word and
// written back.
SCRUB_CASE(scrub_single_shadow_words, BenchOptions{.rate = 50000}, scrub_start(1)) {
  TopEnv& env = run.env();
  WordMap map(run.probe);

  auto words = unread_words(map);
  quiet_before_pass(run);
  model::ScrubCounts expected;
  for (MemoryWord& word : words) {
    if (!resolve(run.probe, word)) continue;
    if (!valid_codeword(word)) FAIL_CHECK(word.label << ": stored word is not a codeword of the specified code");
    CHECK(upset(run.probe, word, false, 7));
    expected.add(word.kind, 1, 0);
  }
  REQUIRE(next_pass_end(run));
  env.run(8);

  check_mem_errors(env, expected);
  for (const MemoryWord& word : words) {
    if (word.handle && !unchanged(run.probe, word)) FAIL_CHECK(word.label << ": not written back");
  }

  finish(run, 2, 3);
  // A refreshed word is counted and written back by the refresh read that finds it first,
  // so the scrub finds it clean and logs nothing for it.
  std::set<uint32_t> logged;
  for (const LogEntry& entry : entries_with(env.epoch(), reg::kLogScrubCe)) logged.insert(entry.argument);
  std::size_t scrub_found = 0;
  for (const MemoryWord& word : words) {
    const bool seen = logged.count(model::scrub_log_argument(word.kind, word.flat)) != 0;
    if (refreshed(word)) {
      if (seen) FAIL_CHECK(word.label << ": SCRUB_CE entry for a word the refresh repaired");
      continue;
    }
    ++scrub_found;
    if (!seen) FAIL_CHECK(word.label << ": no SCRUB_CE entry with kind " << word.kind << " word " << word.flat);
  }
  CHECK_EQ(logged.size(), scrub_found);
}

// One bit in words that traffic reads (bank in force): corrected on every read, counted by
// the rules of each unit, written back by the scrub, and every packet equal to the model.
SCRUB_CASE(scrub_single_in_use_words, BenchOptions{.rate = 100000}, scrub_start(1)) {
  TopEnv& env = run.env();
  WordMap map(run.probe);

  std::vector<MemoryWord> words = {
      map.word(model::kMemIngress, 8 * 0 + 2, "INGRESS lane 0 THRESH, bank 0 slot 2"),
      map.word(model::kMemShaper, 8 * 2 + 2 * 1, "SHAPER lane 2 word 1, bank 0"),
      map.word(model::kMemCoinc, 16 + 1, "RULE bank 0 word 1"),
      map.word(model::kMemFeat, 32 + 1 * 16 + 3, "THERMO lane 1 bank 0 word 3"),
      map.word(model::kMemFeat, 6, "GAIN bank 0 channel 6"),
      map.word(model::kMemClass, 0, "CLASSIFIER bank 0"),
      map.word(model::kMemNetwork, 3, "network bank 0 row 3"),
      map.word(model::kMemNetwork, 131, "network bank 0 row 131"),
      map.word(model::kMemCounters, 37, "counter TRIGGER of half 0"),
      map.word(model::kMemCounters, 64 + 45, "counter SINGLES7 of half 1"),
      map.word(model::kMemPrescale, 4, "PRESCALE bank 0 word 4"),
      map.word(model::kMemCfg, 12, "page buffer word 12"),
  };
  const uint32_t buffer_value = 0x3C5A9617u;
  CHECK_EQ(int(env.write(reg::kPageBuffer + 4 * 12, buffer_value)), int(kRespOkay));
  for (MemoryWord& word : words) {
    if (!resolve(run.probe, word)) continue;
    CHECK(upset(run.probe, word, false, 11));
  }
  run.bench->periods(1, kSpacing, 1000);
  REQUIRE(next_pass_end(run));
  REQUIRE(next_pass_end(run));
  env.run(8);

  const auto counts = read_mem_errors(env);
  uint32_t corrected = 0;
  for (int kind = 0; kind < model::kNumMemKinds; ++kind) {
    corrected += counts[kind] & 0xFFFF;
    CHECK_EQ(counts[kind] >> 16, 0u);
  }
  // The first read that finds a single-bit upset, functional or scrub, counts it and
  // writes the word back, so every planted word counts exactly once in its kind.
  std::array<uint32_t, model::kNumMemKinds> planted{};
  for (const MemoryWord& word : words) ++planted[word.kind];
  for (int kind = 0; kind < model::kNumMemKinds; ++kind)
    CHECK_EQ(counts[kind] & 0xFFFF, planted[kind]);
  CHECK_EQ(env.read(reg::kScrubStatus), corrected);
  for (const MemoryWord& word : words) {
    if (!word.handle) continue;
    // Counters change with traffic, so only the single error is checked gone.
    if (word.kind == model::kMemCounters) continue;
    if (!unchanged(run.probe, word)) FAIL_CHECK(word.label << ": not written back");
  }
  std::printf("  corrected detections:");
  for (int kind = 0; kind < model::kNumMemKinds; ++kind) std::printf(" %u", counts[kind] & 0xFFFF);
  std::printf("\n");
  CHECK_EQ(env.read(reg::kPageBuffer + 4 * 12), buffer_value);
  CHECK_EQ(env.read(mem_err_register(model::kMemCfg)), 1u);
  finish(run, 3, 4);
  CHECK_EQ(count_code(log_entries(env.epoch()), reg::kLogCounterUe), 0);
}

// One bit in queue feature and meta words at a high rate: an event that reads a planted
// word gets the corrected word, so every packet equals the model, each such read counts
// as corrected in MEM_ERR6 and no event ends as reload pause. Every arrival rewrites its
// entry, so the words are planted again every 50 ticks.
SCRUB_CASE(queue_single_under_traffic, BenchOptions{.rate = 300000}, scrub_start(model::kScrubPeriodMax)) {
  TopEnv& env = run.env();
  WordMap map(run.probe);

  std::vector<MemoryWord> words;
  for (uint32_t flat = 0; flat < 48; ++flat) {
    words.push_back(map.word(model::kMemQueue, flat, "queue word " + std::to_string(flat)));
    resolve(run.probe, words.back());
  }
  const std::size_t passes_before = run.monitor.starts().size();
  int planted = 0;
  for (int period = 0; period < 3; ++period) {
    const uint64_t edge = env.now() + 1000;
    env.pps_at(edge);
    while (env.now() < edge + kSpacing) {
      if (env.now() % 50 == 0) {
        for (const MemoryWord& word : words) {
          if (word.handle && decodes_clean(run.probe, word)) planted += upset(run.probe, word, false, planted % 97);
        }
      }
      env.cycle();
    }
  }
  env.pps_at(env.now() + 1000);
  env.run(31000);
  if (run.monitor.starts().size() != passes_before) FAIL_CHECK("a scrub pass ran while queue words were planted");

  const uint32_t counts = env.read(mem_err_register(model::kMemQueue));
  std::printf("  %d words planted, corrected queue reads %u\n", planted, counts & 0xFFFF);
  CHECK_GE(counts & 0xFFFF, 3u);
  CHECK_EQ(counts >> 16, 0u);
  CHECK_GE(run.bench->compare(), 4);
  CHECK_EQ(entries_with(env.epoch(), reg::kLogQueueUe).size(), 0u);
  env.check_clean();
}

// ---- Double upsets ------------------------------------------------------------------------

// Two bits of one codeword in words of the bank that holds no image (bank 1) and in the
// page buffer: counted uncorrectable by every pass and once by the WINDOW refresh, logged,
// never written back, and no reload starts, because no image uses the bank.
SCRUB_CASE(scrub_double_shadow_words, BenchOptions{.rate = 50000}, scrub_start(1)) {
  TopEnv& env = run.env();
  WordMap map(run.probe);

  std::vector<MemoryWord> words = {
      map.word(model::kMemIngress, 8 * 3 + 4, "INGRESS lane 3 THRESH, bank 1 slot 0"),
      map.word(model::kMemShaper, 8 * 0 + 2 * 2 + 1, "SHAPER lane 0 word 2, bank 1"),
      map.word(model::kMemCoinc, 8 + 5, "WINDOW bank 1 layer 5"),
      map.word(model::kMemFeat, 16 + 11, "GAIN bank 1 channel 11"),
      map.word(model::kMemClass, 1, "CLASSIFIER bank 1"),
      map.word(model::kMemNetwork, 256 + 130, "network bank 1 row 130"),
      map.word(model::kMemPrescale, 32 + 9, "PRESCALE bank 1 word 9"),
      map.word(model::kMemCfg, 20, "page buffer word 20"),
  };
  const uint32_t record0 = env.read(reg::kBank0Record);
  const uint32_t record1 = env.read(reg::kBank1Record);
  quiet_before_pass(run);
  const std::size_t commands = env.flash().commands().size();
  for (MemoryWord& word : words) {
    if (!resolve(run.probe, word)) continue;
    CHECK(upset(run.probe, word, true, 2));
  }
  const int passes = 2;
  for (int pass = 0; pass < passes; ++pass) REQUIRE(next_pass_end(run));
  env.run(8);

  model::ScrubCounts expected;
  for (const MemoryWord& word : words) expected.add(word.kind, 0, passes + (refreshed(word) ? 1 : 0));
  check_mem_errors(env, expected);
  CHECK_EQ(flash_reads_since(env, commands), 0);
  CHECK_EQ(env.read(reg::kBank0Record), record0);
  CHECK_EQ(env.read(reg::kBank1Record), record1);
  CHECK_EQ(env.read(reg::kStatus) & reg::kStatusPaused, 0u);
  for (const MemoryWord& word : words) {
    if (word.handle && unchanged(run.probe, word)) FAIL_CHECK(word.label << ": an uncorrectable word was written back");
  }
  finish(run, 2, 3);
  const auto logged = entries_with(env.epoch(), reg::kLogScrubUe);
  for (const MemoryWord& word : words) {
    int found = 0;
    for (const LogEntry& entry : logged) found += entry.argument == model::scrub_log_argument(word.kind, word.flat);
    if (found < passes) FAIL_CHECK(word.label << ": " << found << " SCRUB_UE entries, expected " << passes);
  }
}

// Two bits in a layer-2 weight row of bank 0 while an event's pass is reading layer 1:
// the event ends as reload pause, region 13 is read again from image A, the row is
// repaired, the classifier resumes, and only that one event moves against the model.
SCRUB_CASE(weight_ue_mid_event, BenchOptions{.rate = 10000}, scrub_start(0)) {
  TopEnv& env = run.env();
  WordMap map(run.probe);

  MemoryWord row = map.word(model::kMemNetwork, 100, "network bank 0 row 100");
  REQUIRE(resolve(run.probe, row));
  const std::string base = row.array.substr(0, row.array.size() - 4);
  vpiHandle select = run.probe.handle(base + ".cs");
  vpiHandle write  = run.probe.handle(base + ".we");
  vpiHandle address = run.probe.handle(base + ".addr");
  REQUIRE(select && write && address);

  const std::size_t commands = env.flash().commands().size();
  uint64_t planted = 0;
  env.add_hook([&](uint64_t tick) {
    if (planted || env.in_reset()) return;
    if (run.probe.get(select) && !run.probe.get(write) && run.probe.get(address) == 20) {
      CHECK(upset(run.probe, row, true, 40));
      planted = tick;
    }
  });
  REQUIRE(env.run_until([&] { return planted != 0; }, 40 * kSpacing));
  env.run(2000);
  CHECK(env.read(reg::kIrqStatus) & reg::kIrqWeightUe);
  for (int period = 0; period < 3; ++period) {
    env.pps_at(env.now() + 1000);
    env.run(2 * kSpacing);
  }
  env.run(30000);

  CHECK(unchanged(run.probe, row));
  CHECK(!(env.read(reg::kStatus) & reg::kStatusPaused));
  CHECK_EQ(env.read(reg::kBank0Record), run.bench->prediction().bank_record());
  CHECK_EQ(env.read(mem_err_register(model::kMemNetwork)) >> 16, 1u);
  CHECK(flash_read_of(env, commands, kRegionTableOffset + 4 * 13, 4));
  CHECK(flash_read_of(env, commands, kNetOffset + 12 * kRegionRows * kRowBytes, kRegionRows * kRowBytes));
  const auto weight = entries_with(env.epoch(), reg::kLogWeightUe);
  REQUIRE(weight.size() == 1u);
  CHECK_EQ(weight[0].argument, 100u);

  // One classified event moved to RELOAD, nothing else
  std::array<int64_t, 64> difference{};
  CHECK_GE(model_difference(env, difference, 0, [](const HistogramPacket& hist) { CHECK_EQ(hist.invalid, 0u); }), 4);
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

// Two bits in a parameter word of the bank in force, one kind at a time, found by the
// scrub with no event in flight: the bank pauses, region 0 is read again from image A,
// the word is rewritten and the classifier resumes. With no event during the reload,
// every packet equals the model.
SCRUB_CASE(table_ue_bank_in_force, BenchOptions{.rate = 50000}, scrub_start(1)) {
  TopEnv& env = run.env();
  WordMap map(run.probe);

  std::vector<MemoryWord> words = {
      map.word(model::kMemShaper, 8 * 1 + 2 * 1, "SHAPER lane 1 word 1, bank 0"),
      map.word(model::kMemCoinc, 2, "WINDOW bank 0 layer 2"),
      map.word(model::kMemCoinc, 16 + 2, "RULE bank 0 word 2"),
      map.word(model::kMemFeat, 9, "GAIN bank 0 channel 9"),
      map.word(model::kMemFeat, 32 + 3 * 16 + 1, "THERMO lane 3 bank 0 word 1"),
      map.word(model::kMemClass, 0, "CLASSIFIER bank 0"),
      map.word(model::kMemPrescale, 6, "PRESCALE bank 0 word 6"),
  };
  const uint32_t record = env.read(reg::kBank0Record);
  for (MemoryWord& word : words) {
    if (!resolve(run.probe, word)) continue;
    quiet_before_pass(run, 3000, 45000);
    const std::size_t commands = env.flash().commands().size();
    const uint32_t before = env.read(mem_err_register(word.kind));
    CHECK(upset(run.probe, word, true, 1));
    REQUIRE(next_pass_end(run));
    const bool repaired = env.run_until([&] { return unchanged(run.probe, word); }, 40000);
    if (!repaired) FAIL_CHECK(word.label << ": not rewritten within 40,000 ticks of the pass end");

    // The parser rewrites the word as its bytes arrive, so the bank stays paused until the
    // whole region has been read, some 21,000 ticks later.
    const bool resumed = env.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusPaused) == 0; }, 30000);
    if (!resumed) FAIL_CHECK(word.label << ": STATUS.PAUSED still set 30,000 ticks after the rewrite");
    env.run(200);
    CHECK_GE(env.read(mem_err_register(word.kind)) >> 16, (before >> 16) + 1);
    if (!flash_read_of(env, commands, kParamOffset, 4 * kParamWords)) {
      FAIL_CHECK(word.label << ": region 0 not read again from image A");
    }
    CHECK_EQ(env.read(reg::kStatus) & reg::kStatusPaused, 0u);
    CHECK_EQ(env.read(reg::kBank0Record), record);
    run.bench->periods(1, kSpacing, 8000);
  }
  finish(run, 2, 3);
}

// Two bits in an INGRESS word of the bank in force: the channel freezes, region 0 is read
// again, the word is rewritten and the channel counts singles again. The frozen baseline
// can differ from the model's by a fraction of a code, so counts are checked only before
// the upset.
SCRUB_CASE(ingress_ue_bank_in_force, BenchOptions{.rate = 50000}, scrub_start(1)) {
  TopEnv& env = run.env();
  WordMap map(run.probe);

  MemoryWord word = map.word(model::kMemIngress, 8 * 1 + 1, "INGRESS lane 1 THRESH, bank 0 slot 1");
  REQUIRE(resolve(run.probe, word));
  run.bench->periods(1, kSpacing, 1000);
  const std::size_t packets_before = env.histograms(env.epoch()).size();
  CHECK_GE(run.bench->compare(), 1);
  const std::size_t commands = env.flash().commands().size();
  CHECK(upset(run.probe, word, true, 4));
  const bool repaired = env.run_until([&] { return unchanged(run.probe, word); }, (run.period + 2) * kUnit);
  CHECK(repaired);
  const bool resumed = env.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusPaused) == 0; }, 30000);
  CHECK(resumed);
  CHECK(flash_read_of(env, commands, kParamOffset, 4 * kParamWords));
  CHECK_GE(env.read(mem_err_register(model::kMemIngress)) >> 16, 1u);
  CHECK_GE(count_code(log_entries(env.epoch()), reg::kLogTableUe) +
               static_cast<int>(entries_with(env.epoch(), reg::kLogScrubUe).size()),
           1);

  // Channel 5 (lane 1, slot 1) counts singles again after the repair
  env.run(2000);
  for (int particle = 0; particle < 8; ++particle) sharp_particle(env.generator(), env.now() + 500 + 400 * particle, {5, 12});
  run.bench->periods(2, kSpacing);
  const auto hists = env.histograms(env.epoch());
  REQUIRE(hists.size() > packets_before + 1);
  CHECK_GE(hists.back().counters[model::kCntSingles0 + 5] + hists[hists.size() - 2].counters[model::kCntSingles0 + 5], 8u);
  CHECK_EQ(env.read(reg::kStatus) & reg::kStatusPaused, 0u);
  env.check_clean();
}

// Two bits in a counter word that the readout reads next: the packet marks that counter
// invalid, COUNTER_UE is logged, and every other counter equals the model.
SCRUB_CASE(counter_ue_during_readout, BenchOptions{.rate = 50000}, scrub_start(0)) {
  TopEnv& env = run.env();
  WordMap map(run.probe);

  // The half of period 1 closes at the second boundary; plant in its counter 61 after
  // the boundary, inside the guard time.
  const uint32_t parity = env.read(reg::kStatus) & reg::kStatusParity ? 1 : 0;
  MemoryWord word = map.word(model::kMemCounters, 64 * parity + 61, "counter 61 of the closing half");
  REQUIRE(resolve(run.probe, word));
  const uint64_t edge = env.now() + 1000;
  env.pps_at(edge);
  env.run(edge + 3 + 200 - env.now());
  CHECK(upset(run.probe, word, true, 6));
  env.run(kSpacing);
  run.bench->periods(1, kSpacing);

  const auto hists = env.histograms(env.epoch());
  bool seen = false;
  Epoch& epoch = env.epoch();
  epoch.model->drain();
  const auto predicted = epoch.model->counters(env.boundaries(epoch), {});
  for (const HistogramPacket& hist : hists) {
    const auto found = predicted.find(hist.period);
    if (found == predicted.end()) continue;
    if (hist.invalid) {
      CHECK_EQ(hist.invalid, uint64_t{1} << 61);
      seen = true;
    }
    for (int index = 0; index < 64; ++index) {
      if (index == 61 && (hist.invalid >> 61 & 1)) continue;
      if (hist.counters[index] != found->second[index]) {
        FAIL_CHECK("period " << hist.period << " " << counter_name(index) << ": model " << found->second[index]
                             << ", packet " << hist.counters[index]);
      }
    }
  }
  CHECK(seen);
  const auto counter_ue = entries_with(epoch, reg::kLogCounterUe);
  REQUIRE(counter_ue.size() == 1u);
  CHECK_EQ(counter_ue[0].argument, parity << 6 | 61u);
  CHECK_EQ(env.read(mem_err_register(model::kMemCounters)) >> 16, 1u);
  env.check_clean();
}

// Two bits in every queue feature word at a high rate: each event that reads a bad word
// ends as reload pause and is logged QUEUE_UE, none is lost, and the counts move from the
// model only by those events. Every arrival rewrites its entry, so only an event that
// waits in the queue after a plant meets a bad word, and plants come every 50 ticks.
SCRUB_CASE(queue_ue_under_traffic, BenchOptions{.rate = 300000}, scrub_start(model::kScrubPeriodMax)) {
  TopEnv& env = run.env();
  WordMap map(run.probe);

  std::vector<MemoryWord> words;
  for (int entry = 0; entry < 16; ++entry) {
    words.push_back(map.word(model::kMemQueue, static_cast<uint32_t>(entry), "queue feature entry " + std::to_string(entry)));
    resolve(run.probe, words.back());
  }
  // Every 50 ticks, two bits in each feature word that reads clean then
  const std::size_t passes_before = run.monitor.starts().size();
  int planted = 0;
  for (int period = 0; period < 3; ++period) {
    const uint64_t edge = env.now() + 1000;
    env.pps_at(edge);
    while (env.now() < edge + kSpacing) {
      if (env.now() % 50 == 0) {
        for (const MemoryWord& word : words) {
          if (word.handle && decodes_clean(run.probe, word)) planted += upset(run.probe, word, true, planted % 50);
        }
      }
      env.cycle();
    }
  }
  // One more boundary, so that the period of the last plants is read out too
  env.pps_at(env.now() + 1000);
  env.run(31000);
  std::printf("  %d words planted\n", planted);

  Epoch& epoch = env.epoch();
  std::array<int64_t, 64> difference{};
  model_difference(env, difference, 0, [](const HistogramPacket& hist) { CHECK(!hist.flushed); });
  // Each read of a queue word counts, and no scrub pass runs, so MEM_ERR6 gives the
  // events that met a bad word; log entries can be dropped when several come together.
  if (run.monitor.starts().size() != passes_before) FAIL_CHECK("a scrub pass ran while queue words were planted");
  const int64_t found  = env.read(mem_err_register(model::kMemQueue)) >> 16;
  const int64_t logged = static_cast<int64_t>(entries_with(epoch, reg::kLogQueueUe).size());
  std::printf("  uncorrectable queue reads %lld, QUEUE_UE entries %lld, RELOAD difference %lld\n",
              static_cast<long long>(found), static_cast<long long>(logged),
              static_cast<long long>(difference[model::kCntReload]));
  CHECK_GE(found, 3);
  CHECK_GE(logged, 1);
  CHECK_LE(logged, found);
  const int64_t met = found;
  CHECK_EQ(difference[model::kCntTrigger], 0);
  CHECK_EQ(difference[model::kCntFlushed], 0);
  int64_t moved = 0;
  for (int index = 0; index <= model::kCntAmbiguous; ++index) moved += difference[index];
  CHECK_EQ(difference[model::kCntReload], met);
  CHECK_EQ(moved, -met);
  env.check_clean();
}

// ---- Meetings with reloads, swaps and readouts --------------------------------------------

// Two uncorrectable rows in different regions planted before a pass: the scrub finds
// row 10 first and its region reload starts, then finds row 90 while bank 0 waits for
// that reload. The report of row 90 is dropped, so a later pass must find it again before
// its region is read. Every scrub read of a bad row counts once, both rows are repaired
// and the classifier resumes. No particle arrives until then, so every packet equals the
// model.
SCRUB_CASE(ue_during_region_reload, BenchOptions{.rate = 20000}, scrub_start(1)) {
  TopEnv& env = run.env();
  WordMap map(run.probe);

  MemoryWord first  = map.word(model::kMemNetwork, 10, "network bank 0 row 10");
  MemoryWord second = map.word(model::kMemNetwork, 90, "network bank 0 row 90");
  REQUIRE(resolve(run.probe, first));
  REQUIRE(resolve(run.probe, second));
  quiet_before_pass(run, 3000, 150000);

  // Scrub reads of each row while it still holds the planted error
  std::array<std::vector<uint64_t>, 2> bad_reads;
  run.monitor.keep_requests(true);
  const std::size_t seen_requests = run.monitor.requests().size();
  std::size_t checked = seen_requests;
  env.add_hook([&](uint64_t) {
    const auto& requests = run.monitor.requests();
    for (; checked < requests.size(); ++checked) {
      const auto& request = requests[checked];
      if (request.kind != model::kMemNetwork) continue;
      if (request.word == first.flat && !unchanged(run.probe, first)) bad_reads[0].push_back(request.tick);
      if (request.word == second.flat && !unchanged(run.probe, second)) bad_reads[1].push_back(request.tick);
    }
  });

  const std::size_t commands = env.flash().commands().size();
  CHECK(upset(run.probe, first, true, 3));
  CHECK(upset(run.probe, second, true, 3));
  REQUIRE(next_pass_end(run));
  const uint32_t status = env.read(reg::kStatus);
  CHECK(status & reg::kStatusPaused);
  CHECK(status & reg::kStatusCfgBusy);
  auto settled = [&] {
    return unchanged(run.probe, first) && unchanged(run.probe, second) &&
           (env.read(reg::kStatus) & (reg::kStatusPaused | reg::kStatusCfgBusy)) == 0;
  };
  REQUIRE(env.run_until(settled, 140000));
  run.monitor.keep_requests(false);

  // Region of row 10 read after its first bad read, region of row 90 only after its second
  auto region_read = [&](int region) -> uint64_t {
    const uint32_t address = kNetOffset + (region - 1) * kRegionRows * kRowBytes;
    const auto& list = env.flash().commands();
    for (std::size_t index = commands; index < list.size(); ++index) {
      if (list[index].opcode == 0x03 && list[index].address == address &&
          list[index].bytes_out >= uint64_t(kRegionRows * kRowBytes)) {
        return list[index].start_tick;
      }
    }
    return 0;
  };
  const uint64_t region_first  = region_read(10 / kRegionRows + 1);
  const uint64_t region_second = region_read(90 / kRegionRows + 1);
  CHECK_GT(region_first, 0u);
  CHECK_GT(region_second, 0u);
  CHECK_GE(bad_reads[0].size(), 1u);
  CHECK_GE(bad_reads[1].size(), 2u);
  if (!bad_reads[0].empty()) CHECK_GT(region_first, bad_reads[0].front());
  if (bad_reads[1].size() >= 2) CHECK_GT(region_second, bad_reads[1][1]);
  std::printf("  bad scrub reads: row 10 %zu, row 90 %zu\n", bad_reads[0].size(), bad_reads[1].size());

  const uint32_t detections = static_cast<uint32_t>(bad_reads[0].size() + bad_reads[1].size());
  CHECK_EQ(env.read(reg::kBank0Record), run.bench->prediction().bank_record());
  CHECK_EQ(env.read(mem_err_register(model::kMemNetwork)) >> 16, detections);
  CHECK_EQ(entries_with(env.epoch(), reg::kLogWeightUe).size(), 0u);
  finish(run, 2, 3);
  std::size_t logged = 0;
  for (const LogEntry& entry : entries_with(env.epoch(), reg::kLogScrubUe)) {
    logged += entry.argument == model::scrub_log_argument(model::kMemNetwork, first.flat) ||
              entry.argument == model::scrub_log_argument(model::kMemNetwork, second.flat);
  }
  CHECK_EQ(logged, std::size_t(detections));
}

// A WINDOW word of the bank in force upset again after the region 0 reload that it started
// has rewritten it, while that reload still runs. The second report is held, a second
// region 0 reload rewrites the word, and every packet equals the model. The scrub comes
// back only after 8 units, so only that second reload can repair the word in time.
SCRUB_CASE(window_ue_during_region0_reload, BenchOptions{.rate = 50000}, scrub_start(8)) {
  TopEnv& env = run.env();
  WordMap map(run.probe);

  MemoryWord word = map.word(model::kMemCoinc, 2, "WINDOW bank 0 layer 2");
  REQUIRE(resolve(run.probe, word));
  run.bench->periods(1, kSpacing, 1000);
  env.generator().pause(env.now(), env.now() + 130000);
  env.run(6000);
  auto paused = [&] { return (env.read(reg::kStatus) & reg::kStatusPaused) != 0; };
  auto region0_reads = [&](std::size_t from, uint64_t bytes) {
    std::vector<uint64_t> ticks;
    const auto& list = env.flash().commands();
    for (std::size_t index = from; index < list.size(); ++index) {
      if (list[index].opcode == 0x03 && list[index].address == uint32_t(kParamOffset) &&
          list[index].bytes_out >= bytes) {
        ticks.push_back(list[index].start_tick);
      }
    }
    return ticks;
  };

  // First upset, found by the refresh reads, and its reload
  const std::size_t commands = env.flash().commands().size();
  CHECK(upset(run.probe, word, true, 1));
  REQUIRE(env.run_until(paused, 2000));
  REQUIRE(env.run_until([&] { return unchanged(run.probe, word); }, 40000));
  REQUIRE(paused());
  CHECK_EQ(region0_reads(commands, 0).size(), 1u);

  // Second upset while that reload still runs
  const uint64_t second_upset = env.now();
  CHECK(upset(run.probe, word, true, 5));
  env.run(100);
  CHECK(paused());
  auto settled = [&] { return unchanged(run.probe, word) && !paused(); };
  const bool repaired = env.run_until(settled, 60000);
  if (!repaired) FAIL_CHECK(word.label << ": not rewritten within 60,000 ticks of the second upset");
  const std::vector<uint64_t> reads = region0_reads(commands, 4 * kParamWords);
  std::printf("  region 0 reads: %zu, second upset at tick %llu\n", reads.size(),
              static_cast<unsigned long long>(second_upset));
  REQUIRE(reads.size() == 2u);
  CHECK_GT(reads[1], second_upset);
  env.run(200);
  CHECK(!paused());
  finish(run, 2, 3);
}

// An uncorrectable row in the shadow bank after a REBOOT has staged image A there and the
// swap waits: the bank is not reloaded, loses its intact flag and is marked bad, the swap
// is cancelled and logged, and the next boundary keeps bank 0.
SCRUB_CASE(ue_during_image_swap, BenchOptions{.rate = 20000}, scrub_start(1)) {
  TopEnv& env = run.env();
  WordMap map(run.probe);

  CHECK(env.write_ok(reg::kCommand, reg::kCmdReboot));
  const bool staged = env.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusSwapPending) != 0; }, 2000000);
  REQUIRE(staged);
  MemoryWord row = map.word(model::kMemNetwork, 256 + 40, "network bank 1 row 40");
  REQUIRE(resolve(run.probe, row));
  const std::size_t commands = env.flash().commands().size();
  CHECK(upset(run.probe, row, true, 8));
  REQUIRE(next_pass_end(run));
  REQUIRE(next_pass_end(run));
  env.run(1000);

  const uint32_t status = env.read(reg::kStatus);
  CHECK_EQ(status & reg::kStatusSwapPending, 0u);
  CHECK_EQ(status & reg::kStatusBank, 0u);
  const uint32_t record = env.read(reg::kBank1Record);
  CHECK_EQ(record & 4u, 0u);
  CHECK(record & 8u);
  CHECK_EQ(flash_reads_since(env, commands), 0);
  CHECK_EQ(env.read(reg::kStatus) & reg::kStatusPaused, 0u);
  finish(run, 2, 3);
  const auto cancelled = entries_with(env.epoch(), reg::kLogSwapCancelled);
  REQUIRE(cancelled.size() == 1u);
  CHECK_EQ(cancelled[0].argument & 1u, 1u);
  CHECK_EQ(env.read(reg::kStatus) & reg::kStatusBank, 0u);
  CHECK_EQ(env.read(reg::kBank1Record) & 4u, 0u);
}

// Single upsets in bank 1 rows just before a REBOOT rewrites bank 1 while the scrub runs:
// every configuration write wins over a pending write-back, so afterwards every bank 1
// row of the image equals its bank 0 row, and the swapped-in bank classifies as the model.
SCRUB_CASE(writeback_meets_config_write, BenchOptions{.rate = 20000}, scrub_start(1)) {
  TopEnv& env = run.env();
  WordMap map(run.probe);

  std::vector<MemoryWord> rows;
  for (int row = 0; row < kNetRows; row += 3) {
    rows.push_back(map.word(model::kMemNetwork, 256 + static_cast<uint32_t>(row), "bank 1 row " + std::to_string(row)));
    if (resolve(run.probe, rows.back())) CHECK(upset(run.probe, rows.back(), false, row));
  }
  // Meetings seen on the RAM port: a write to a bank 1 row within 18 ticks after a scrub
  // read of that row (only the scrub reads bank 1 while bank 0 is in force).
  const std::string base = rows.front().array.substr(0, rows.front().array.size() - 4);
  vpiHandle select = run.probe.handle(base + ".cs");
  vpiHandle write  = run.probe.handle(base + ".we");
  vpiHandle address = run.probe.handle(base + ".addr");
  vpiHandle data    = run.probe.handle(base + ".wdata");
  vpiHandle stored  = run.probe.handle(rows.front().array);
  REQUIRE(select && write && address && data && stored);
  std::map<uint64_t, uint64_t> read_at;
  int meetings = 0, row_writes = 0;
  env.add_hook([&](uint64_t tick) {
    if (env.in_reset() || !run.probe.get(select)) return;
    const uint64_t row = run.probe.get(address);
    if (row < 256) return;
    if (!run.probe.get(write)) {
      read_at[row] = tick;
      return;
    }
    // A write-back differs from the stored word in the one planted bit at most.
    vpiHandle word = run.probe.word(stored, static_cast<int>(row));
    int differing = 0;
    for (int bit = 0; bit < 620 && differing < 2; ++bit) {
      differing += run.probe.get_bit(data, bit) != run.probe.get_bit(word, bit);
    }
    if (differing < 2) return;
    ++row_writes;
    const auto found = read_at.find(row);
    if (found != read_at.end() && tick - found->second <= 18) ++meetings;
  });

  CHECK(env.write_ok(reg::kCommand, reg::kCmdReboot));
  REQUIRE(env.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusSwapPending) != 0; }, 2000000));
  REQUIRE(next_pass_end(run));
  std::printf("  %d bank 1 row writes of new data, %d of them within 18 ticks of a scrub read of the row\n", row_writes, meetings);

  vpiHandle memory = run.probe.handle(rows.front().array);
  REQUIRE(memory != nullptr);
  CHECK_EQ(rows_differing_between_banks(run.probe, memory), 0);
  CHECK_EQ(env.read(mem_err_register(model::kMemNetwork)) >> 16, 0u);
  run.bench->periods(3, kSpacing);
  CHECK_GE(run.bench->compare(), 3);
  env.check_clean();
}

// Accesses to the bank 1 rows on the network RAM port. Only the scrub reads bank 1 while
// bank 0 is in force. A write that differs from the stored row in at most one bit is a
// write-back, any other a new row written by the engine.
struct Bank1RowPort {
  vpiHandle memory = nullptr;
  std::map<uint32_t, uint64_t> read_at;
  std::map<uint32_t, uint64_t> written_at;
  std::map<uint32_t, std::vector<uint64_t>> written_back;
  uint32_t last_written = 0;

  bool attach(ScrubRun& run, WordMap& map) {
    MemoryWord first = map.word(model::kMemNetwork, 256, "network bank 1 row 0");
    if (!resolve(run.probe, first)) return false;
    const std::string base = first.array.substr(0, first.array.size() - 4);
    vpiHandle select  = run.probe.handle(base + ".cs");
    vpiHandle write   = run.probe.handle(base + ".we");
    vpiHandle address = run.probe.handle(base + ".addr");
    vpiHandle data    = run.probe.handle(base + ".wdata");
    memory            = run.probe.handle(first.array);
    if (!(select && write && address && data && memory)) return false;

    TopEnv& env = run.env();
    env.add_hook([this, &run, &env, select, write, address, data](uint64_t tick) {
      if (env.in_reset() || !run.probe.get(select)) return;
      const uint64_t word = run.probe.get(address);
      if (word < 256) return;
      const uint32_t row = static_cast<uint32_t>(word - 256);
      if (!run.probe.get(write)) {
        read_at[row] = tick;
        return;
      }
      vpiHandle stored = run.probe.word(memory, static_cast<int>(word));
      int differing = 0;
      for (int bit = 0; bit < 620 && differing < 2; ++bit) {
        differing += run.probe.get_bit(data, bit) != run.probe.get_bit(stored, bit);
      }
      if (differing < 2) {
        written_back[row].push_back(tick);
        return;
      }
      written_at[row] = tick;
      last_written = row;
    });
    return true;
  }
};

// A REBOOT writes the bank 1 rows at the SPI rate. Passes are started by shortening
// SCRUB_PERIOD so that the scrub reads a bank 1 row with a single error two ticks before
// the engine writes it: the first attempt measures the lead from the register write to
// the read, and later attempts aim with it. The written data must stand in every row.
SCRUB_CASE(writeback_meets_row_write, BenchOptions{.rate = 1000}, scrub_start(model::kScrubPeriodMax)) {
  TopEnv& env = run.env();
  WordMap map(run.probe);

  Bank1RowPort port;
  REQUIRE(port.attach(run, map));
  std::map<uint32_t, uint64_t>& read_at    = port.read_at;
  std::map<uint32_t, uint64_t>& written_at = port.written_at;
  const uint32_t& last_written             = port.last_written;
  vpiHandle memory                         = port.memory;

  CHECK(env.write_ok(reg::kCommand, reg::kCmdReboot));
  REQUIRE(env.run_until([&] { return written_at.size() >= 3; }, 2000000));

  // Lead from the offer of the period write to the scrub read of bank 1 row 0, taken from
  // the pass order of an unloaded pass until the first attempt measures it.
  int64_t lead = 1 + 3 * (282 + 256) + 8;
  int meetings = 0;
  for (int attempt = 0; attempt < 4 && meetings == 0; ++attempt) {
    const uint32_t previous = last_written;
    REQUIRE(written_at.count(previous) && written_at.count(previous - 1));
    const uint64_t spacing  = written_at[previous] - written_at[previous - 1];
    const uint64_t earliest = std::max(env.now() + 2000, run.monitor.starts().back() + kUnit + 200);
    uint32_t target = 0;
    uint64_t offer  = 0;
    for (uint32_t row = previous + 1; row < kNetRows; ++row) {
      const int64_t due = int64_t(written_at[previous] + spacing * (row - previous)) - 2 - lead - 3 * int64_t(row);
      if (due >= int64_t(earliest)) {
        target = row;
        offer  = uint64_t(due);
        break;
      }
    }
    if (!target) break;

    env.run(offer - 1 - env.now());
    MemoryWord row = map.word(model::kMemNetwork, 256 + target, "network bank 1 row " + std::to_string(target));
    REQUIRE(resolve(run.probe, row));
    if (decodes_clean(run.probe, row)) CHECK(upset(run.probe, row, false, 17 + attempt));
    const int request = env.axil().write(reg::kScrubPeriod, 1, 0xF, true);
    REQUIRE(env.run_until([&] { return read_at.count(target) && read_at[target] >= offer; }, 10000));
    const AxilResult& result = env.axil().result(request);
    CHECK_EQ(int(result.resp), int(kRespOkay));
    env.epoch().model->scrub_schedule().set_period(result.accept_tick, 1);
    CHECK(env.write_ok(reg::kScrubPeriod, model::kScrubPeriodMax));
    lead = int64_t(read_at[target]) - int64_t(result.offer_tick) - 3 * int64_t(target);
    REQUIRE(env.run_until([&] { return written_at.count(target) != 0; }, 4 * spacing));
    const int64_t distance = int64_t(written_at[target]) - int64_t(read_at[target]);
    std::printf("  attempt %d: row %u written %+lld ticks from its scrub read\n", attempt, target,
                static_cast<long long>(distance));
    if (distance >= 1 && distance <= 3) ++meetings;
  }
  CHECK_GE(meetings, 1);

  REQUIRE(env.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusSwapPending) != 0; }, 2000000));
  CHECK_EQ(rows_differing_between_banks(run.probe, memory), 0);
  CHECK_EQ(env.read(mem_err_register(model::kMemNetwork)) >> 16, 0u);
  run.bench->periods(3, kSpacing);
  CHECK_GE(run.bench->compare(), 3);
  env.check_clean();
}

// The scrub read of a bank 1 row with a single error is placed so that the engine's row
// write of that row falls exactly in the tick in which the write-back would be due. The
// tick of a free write-back is measured in the same pass on bank 1 row 200, which the
// stage never writes. The first attempt measures the lead from the SCRUB_PERIOD write to
// the read, later attempts aim with it. In the meeting the row write must win and no
// write-back may follow it.
SCRUB_CASE(writeback_meets_row_write_same_tick, BenchOptions{.rate = 0}, scrub_start(model::kScrubPeriodMax)) {
  TopEnv& env = run.env();
  WordMap map(run.probe);

  constexpr uint32_t kFreeRow = 200;
  Bank1RowPort port;
  REQUIRE(port.attach(run, map));
  std::map<uint32_t, uint64_t>& read_at                    = port.read_at;
  std::map<uint32_t, uint64_t>& written_at                 = port.written_at;
  std::map<uint32_t, std::vector<uint64_t>>& written_back = port.written_back;
  const uint32_t& last_written                             = port.last_written;
  vpiHandle memory                                         = port.memory;

  // The fastest SCLK halves the stage; the REBOOT cases test the dividers.
  CHECK(env.write_ok(reg::kSpiDiv, 0));
  CHECK(env.write_ok(reg::kCommand, reg::kCmdReboot));
  REQUIRE(env.run_until([&] { return written_at.size() >= 3; }, 2000000));

  // Row writes are predicted from the mean spacing since the first row, and each attempt
  // aims with the prediction error of the one before.
  int64_t lead       = 1 + 3 * (282 + 256) + 8;
  int64_t write_back = 3;  // read to free write-back, measured on row 200 in every pass
  int64_t correction = 0;
  int meetings = 0;
  for (int attempt = 0; attempt < 4 && meetings == 0; ++attempt) {
    const uint32_t previous = last_written;
    const uint32_t base     = written_at.begin()->first;
    REQUIRE(previous > base);
    const uint64_t spacing  = written_at[previous] - written_at[previous - 1];
    auto predicted = [&](uint32_t row) {
      const uint64_t span = written_at[previous] - written_at[base];
      return int64_t(written_at[previous] + (span * (row - previous) + (previous - base) / 2) / (previous - base));
    };
    const uint64_t earliest = std::max(env.now() + 2000, run.monitor.starts().back() + kUnit + 200);
    uint32_t target = 0;
    uint64_t offer  = 0;
    for (uint32_t row = previous + 1; row < kNetRows; ++row) {
      const int64_t due = predicted(row) + correction - write_back - lead - 3 * int64_t(row);
      if (due >= int64_t(earliest)) {
        target = row;
        offer  = uint64_t(due);
        break;
      }
    }
    if (!target) break;
    const int64_t expected_write = predicted(target);
    const int64_t expected_read  = int64_t(offer) + lead + 3 * int64_t(target);

    env.run(offer - 1 - env.now());
    MemoryWord row = map.word(model::kMemNetwork, 256 + target, "network bank 1 row " + std::to_string(target));
    MemoryWord free_row = map.word(model::kMemNetwork, 256 + kFreeRow, "network bank 1 row 200");
    REQUIRE(resolve(run.probe, row));
    REQUIRE(resolve(run.probe, free_row));
    if (decodes_clean(run.probe, row)) CHECK(upset(run.probe, row, false, 17 + attempt));
    CHECK(upset(run.probe, free_row, false, 40 + attempt));
    written_back.erase(target);
    written_back.erase(kFreeRow);
    const int request = env.axil().write(reg::kScrubPeriod, 1, 0xF, true);
    REQUIRE(env.run_until([&] { return read_at.count(target) && read_at[target] >= offer; }, 10000));
    const AxilResult& result = env.axil().result(request);
    CHECK_EQ(int(result.resp), int(kRespOkay));
    env.epoch().model->scrub_schedule().set_period(result.accept_tick, 1);
    CHECK(env.write_ok(reg::kScrubPeriod, model::kScrubPeriodMax));
    lead = int64_t(read_at[target]) - int64_t(offer) - 3 * int64_t(target);
    REQUIRE(env.run_until([&] { return written_at.count(target) != 0 && !written_back[kFreeRow].empty(); }, 4 * spacing));
    REQUIRE(read_at.count(kFreeRow));
    write_back = int64_t(written_back[kFreeRow].front()) - int64_t(read_at[kFreeRow]);
    const int64_t distance = int64_t(written_at[target]) - int64_t(read_at[target]);
    std::printf("  attempt %d: row %u written %+lld ticks from its scrub read, free write-back %+lld "
                "(write %+lld and read %+lld from the aim)\n",
                attempt, target, static_cast<long long>(distance), static_cast<long long>(write_back),
                static_cast<long long>(int64_t(written_at[target]) - expected_write),
                static_cast<long long>(int64_t(read_at[target]) - expected_read));
    env.run(4);
    CHECK(decodes_clean(run.probe, free_row));
    correction = int64_t(written_at[target]) - predicted(target);
    if (distance != write_back) continue;

    // The row write took the write-back's tick; no write-back of the row follows it.
    ++meetings;
    for (uint64_t tick : written_back[target]) {
      if (tick >= read_at[target]) FAIL_CHECK("row " << target << " written back at tick " << tick << " after its scrub read");
    }
    CHECK(decodes_clean(run.probe, row));
  }
  CHECK_GE(meetings, 1);

  REQUIRE(env.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusSwapPending) != 0; }, 2000000));
  CHECK_EQ(rows_differing_between_banks(run.probe, memory), 0);
  CHECK_EQ(env.read(mem_err_register(model::kMemNetwork)) >> 16, 0u);
  run.bench->periods(2, kSpacing);
  CHECK_GE(run.bench->compare(), 2);
  env.check_clean();
}

// Register writes to page-buffer words with a single error, each offered a little later
// against the scrub read of its word: wherever the write falls against the read and the
// write-back, the buffer keeps the written data. A read before the write finds the error
// and counts it, a read after it finds a clean word.
SCRUB_CASE(writeback_meets_functional_write, BenchOptions{.rate = 20000}, scrub_start(1)) {
  TopEnv& env = run.env();
  WordMap map(run.probe);

  struct Target {
    MemoryWord word;
    uint32_t   value       = 0;
    int        offset      = 0;
    uint64_t   read_tick   = 0;
    uint64_t   write_tick  = 0;
    uint64_t   due         = 0;
    bool       offered     = false;
  };
  std::vector<Target> targets;
  for (int index = 0; index < 14; ++index) {
    const uint32_t flat = 8 + 4 * static_cast<uint32_t>(index);
    Target target;
    target.word   = map.word(model::kMemCfg, flat, "page buffer word " + std::to_string(flat));
    target.value  = 0xA5000000u | flat << 8 | static_cast<uint32_t>(index);
    target.offset = index;
    targets.push_back(target);
  }
  for (Target& target : targets) {
    CHECK_EQ(int(env.write(reg::kPageBuffer + 4 * target.word.flat, ~target.value)), int(kRespOkay));
  }

  vpiHandle valid   = run.probe.handle(find_name(run.probe, "\\.u_cfg\\.pb_req_valid$"));
  vpiHandle ready   = run.probe.handle(find_name(run.probe, "\\.u_cfg\\.pb_req_ready$"));
  vpiHandle write   = run.probe.handle(find_name(run.probe, "\\.u_cfg\\.pb_req_we$"));
  vpiHandle address = run.probe.handle(find_name(run.probe, "\\.u_cfg\\.pb_req_addr$"));
  REQUIRE(valid && ready && write && address);

  quiet_before_pass(run);
  for (Target& target : targets) {
    REQUIRE(resolve(run.probe, target.word));
    CHECK(upset(run.probe, target.word, false, 5 + target.offset));
  }

  // A target's write is offered its offset in ticks after the scrub takes the word two
  // ahead of it, which sweeps the write across the read, the response and the write-back.
  run.monitor.keep_requests(true);
  std::size_t checked = run.monitor.requests().size();
  env.add_hook([&](uint64_t tick) {
    const auto& requests = run.monitor.requests();
    for (; checked < requests.size(); ++checked) {
      const auto& request = requests[checked];
      if (request.kind != model::kMemCfg) continue;
      for (Target& target : targets) {
        if (request.word == target.word.flat) target.read_tick = request.tick;
        if (request.word + 2 == target.word.flat && !target.due) {
          target.due       = tick + static_cast<uint64_t>(target.offset);
          target.read_tick = 0;
        }
      }
    }
    for (Target& target : targets) {
      if (target.due && !target.offered && tick + 1 >= target.due) {
        target.offered = true;
        env.axil().write(reg::kPageBuffer + 4 * target.word.flat, target.value, 0xF, true);
      }
    }
    if (run.probe.get(valid) && run.probe.get(ready) && run.probe.get(write)) {
      for (Target& target : targets) {
        if (run.probe.get(address) == target.word.flat) target.write_tick = tick;
      }
    }
  });
  REQUIRE(next_pass_end(run));
  env.run(200);
  run.monitor.keep_requests(false);

  uint32_t found = 0;
  int meetings = 0;
  for (const Target& target : targets) {
    const std::string label = target.word.label;
    if (!target.read_tick || !target.write_tick) {
      FAIL_CHECK(label << ": scrub read or register write not seen");
      continue;
    }
    if (target.read_tick < target.write_tick) ++found;
    if (target.write_tick > target.read_tick && target.write_tick <= target.read_tick + 4) ++meetings;
    std::printf("  %s: write %+lld ticks from the scrub read\n", label.c_str(),
                static_cast<long long>(target.write_tick) - static_cast<long long>(target.read_tick));
    if (!decodes_clean(run.probe, target.word)) FAIL_CHECK(label << ": stored word does not decode clean");
    CHECK_EQ(env.read(reg::kPageBuffer + 4 * target.word.flat), target.value);
  }
  std::printf("  %d writes between a scrub read and its write-back\n", meetings);
  CHECK_GE(meetings, 3);
  CHECK_EQ(env.read(mem_err_register(model::kMemCfg)), found);
  finish(run, 1, 1);
}

// Register reads of word 62 and writes of word 63 of the page buffer, each offered so
// that its first tick on the engine port is a tick in which the scrub presents a page
// buffer word. The register access is taken in that tick and the scrub request waits
// for a later tick. Words 0 to 61 carry a single error each, so every scrub read that
// was made to wait must still find and repair its word.
SCRUB_CASE(page_buffer_scrub_meets_register_access, BenchOptions{.rate = 20000}, scrub_start(1)) {
  TopEnv& env = run.env();
  WordMap map(run.probe);

  constexpr uint32_t kReadWord  = 62;
  constexpr uint32_t kWriteWord = 63;
  uint32_t written = 0x3C000000u;
  CHECK_EQ(int(env.write(reg::kPageBuffer + 4 * kReadWord, 0x5AC3E10Fu)), int(kRespOkay));
  CHECK_EQ(int(env.write(reg::kPageBuffer + 4 * kWriteWord, written)), int(kRespOkay));

  // Engine request port and the scrub request of memory kind 9
  vpiHandle pb_valid    = run.probe.handle(find_name(run.probe, "\\.u_cfg\\.pb_req_valid$"));
  vpiHandle pb_ready    = run.probe.handle(find_name(run.probe, "\\.u_cfg\\.pb_req_ready$"));
  vpiHandle pb_write    = run.probe.handle(find_name(run.probe, "\\.u_cfg\\.pb_req_we$"));
  vpiHandle pb_address  = run.probe.handle(find_name(run.probe, "\\.u_cfg\\.pb_req_addr$"));
  vpiHandle scrub_valid = run.probe.handle(find_name(run.probe, "\\.u_scrub\\.scrub_req_valid$"));
  vpiHandle scrub_ready = run.probe.handle(find_name(run.probe, "\\.u_scrub\\.scrub_req_ready$"));
  vpiHandle scrub_addr  = run.probe.handle(find_name(run.probe, "\\.u_scrub\\.scrub_req_addr$"));
  REQUIRE(pb_valid && pb_ready && pb_write && pb_address && scrub_valid && scrub_ready && scrub_addr);

  quiet_before_pass(run);
  std::vector<MemoryWord> planted;
  for (uint32_t flat = 0; flat < kReadWord; ++flat) {
    planted.push_back(map.word(model::kMemCfg, flat, "page buffer word " + std::to_string(flat)));
    REQUIRE(resolve(run.probe, planted.back()));
    CHECK(upset(run.probe, planted.back(), false, static_cast<int>(flat % 30)));
  }
  const uint32_t errors_before = env.read(mem_err_register(model::kMemCfg));

  // Meeting record: the register access and the scrub word waiting in its first tick
  struct Meeting {
    bool     write        = false;
    uint64_t tick         = 0;
    bool     served       = false;
    bool     scrub_taken  = false;
    uint32_t scrub_word   = 0;
    uint64_t scrub_later  = 0;
    uint32_t later_word   = 0;
  };
  std::vector<Meeting> meetings;
  std::vector<int> reads, writes;
  std::vector<uint32_t> write_values;
  const int kWanted = 3;
  int read_meetings = 0, write_meetings = 0;
  int64_t lead = -1;          // ticks from the offer call to the first tick on the engine port
  uint64_t offered_at = 0;
  uint64_t due = 0;
  bool in_flight = false;
  bool aiming    = true;
  bool previous_valid = false;
  bool previous_presented = false, previous_granted = false;
  int64_t gap = 3;            // grant to the next presentation, measured while undisturbed
  std::optional<uint64_t> last_grant;
  std::optional<std::size_t> waiting;  // meeting whose scrub word is not yet taken

  env.add_hook([&](uint64_t tick) {
    if (env.in_reset()) return;
    const bool presented = (run.probe.get(scrub_valid) >> model::kMemCfg) & 1;
    const bool granted   = presented && ((run.probe.get(scrub_ready) >> model::kMemCfg) & 1);
    const bool valid     = run.probe.get(pb_valid) != 0;
    const bool started   = presented && (!previous_presented || previous_granted);
    if (started && last_grant && !in_flight && tick < *last_grant + 16) gap = int64_t(tick) - int64_t(*last_grant);
    previous_presented = presented;
    previous_granted   = granted;

    // First tick of a register access on the engine port
    if (valid && !previous_valid && in_flight) {
      lead = int64_t(tick) - int64_t(offered_at);
      if (presented) {
        Meeting meeting;
        meeting.write       = run.probe.get(pb_write) != 0;
        meeting.tick        = tick;
        meeting.served      = run.probe.get(pb_ready) != 0;
        meeting.scrub_taken = granted;
        meeting.scrub_word  = static_cast<uint32_t>(run.probe.get(scrub_addr));
        const uint32_t word = static_cast<uint32_t>(run.probe.get(pb_address));
        if (word != (meeting.write ? kWriteWord : kReadWord)) FAIL_CHECK("engine request for word " << word);
        meetings.push_back(meeting);
        waiting = meetings.size() - 1;
        (meeting.write ? write_meetings : read_meetings) += 1;
      }
    } else if (granted && waiting && tick > meetings[*waiting].tick) {
      meetings[*waiting].scrub_later = tick;
      meetings[*waiting].later_word  = static_cast<uint32_t>(run.probe.get(scrub_addr));
      waiting.reset();
    }
    previous_valid = valid;
    if (in_flight && env.axil().idle()) in_flight = false;

    // Aim the next access at a scrub presentation, which follows each grant by the gap
    // measured between undisturbed words.
    if (granted) last_grant = tick;
    if (aiming && granted && !in_flight && !due && (read_meetings < kWanted || write_meetings < kWanted)) {
      const uint32_t word = static_cast<uint32_t>(run.probe.get(scrub_addr));
      if (word + 6 < kReadWord && gap > 0) {
        const int64_t span = lead < 0 ? 3 : lead;
        int64_t ahead = gap;
        while (ahead < span + 1) ahead += gap;
        due = tick + static_cast<uint64_t>(ahead - span);
      }
    }
    if (due && tick >= due) {
      due       = 0;
      in_flight = true;
      offered_at = tick;
      const bool write = read_meetings > write_meetings || (read_meetings == write_meetings && reads.size() > writes.size());
      if (write) {
        written += 0x00010001u;
        write_values.push_back(written);
        writes.push_back(env.axil().write(reg::kPageBuffer + 4 * kWriteWord, written, 0xF, true));
      } else {
        reads.push_back(env.axil().read(reg::kPageBuffer + 4 * kReadWord, true));
      }
    }
  });
  REQUIRE(next_pass_end(run));
  if (read_meetings < kWanted || write_meetings < kWanted) REQUIRE(next_pass_end(run));
  aiming = false;
  REQUIRE(env.run_until([&] { return env.axil().idle() && !due; }, 2000));
  env.run(200);

  // Register side
  for (int id : reads) {
    const AxilResult& result = env.axil().result(id);
    CHECK(result.done);
    CHECK_EQ(int(result.resp), int(kRespOkay));
    CHECK_EQ(result.data, 0x5AC3E10Fu);
  }
  for (int id : writes) {
    CHECK(env.axil().result(id).done);
    CHECK_EQ(int(env.axil().result(id).resp), int(kRespOkay));
  }
  CHECK_EQ(env.read(reg::kPageBuffer + 4 * kWriteWord), written);

  // Each meeting: the register access taken in its first tick, the scrub word later
  for (const Meeting& meeting : meetings) {
    std::printf("  %s at tick %llu: register access %s, scrub word %u taken %+lld ticks later as word %u\n",
                meeting.write ? "write" : "read", static_cast<unsigned long long>(meeting.tick),
                meeting.served ? "taken" : "not taken", meeting.scrub_word,
                meeting.scrub_later ? static_cast<long long>(meeting.scrub_later - meeting.tick) : -1LL,
                meeting.later_word);
    CHECK(meeting.served);
    CHECK(!meeting.scrub_taken);
    CHECK_GT(meeting.scrub_later, meeting.tick);
    CHECK_EQ(meeting.later_word, meeting.scrub_word);
  }
  std::printf("  %d read and %d write meetings, %zu reads and %zu writes offered\n", read_meetings, write_meetings,
              reads.size(), writes.size());
  CHECK_GE(read_meetings, 1);
  CHECK_GE(write_meetings, 1);

  // Every planted word found once and repaired
  for (const MemoryWord& word : planted) {
    if (!decodes_clean(run.probe, word)) FAIL_CHECK(word.label << ": stored word does not decode clean");
  }
  const uint32_t errors_after = env.read(mem_err_register(model::kMemCfg));
  CHECK_EQ((errors_after & 0xFFFF) - (errors_before & 0xFFFF), uint32_t(planted.size()));
  CHECK_EQ(errors_after >> 16, errors_before >> 16);
  finish(run, 1, 1);
}

// ---- Reset ----------------------------------------------------------------------------------

// Reset in the middle of a pass: every count and pass register returns to 0, a word with a
// single error is initialized again, a page-buffer read offered in the first tick after
// reset is accepted after initialization and reads 0, and the first pass starts over from
// kind 0, word 0.
SCRUB_CASE(reset_mid_pass, BenchOptions{.rate = 50000}, scrub_start(1)) {
  TopEnv& env = run.env();
  WordMap map(run.probe);

  MemoryWord word = map.word(model::kMemNetwork, 300, "network bank 1 row 44");
  REQUIRE(resolve(run.probe, word));
  CHECK(upset(run.probe, word, false, 9));
  MemoryWord counted = map.word(model::kMemClass, 1, "CLASSIFIER bank 1");
  REQUIRE(resolve(run.probe, counted));
  CHECK(upset(run.probe, counted, false, 2));
  REQUIRE(next_pass_end(run));
  CHECK_EQ(env.read(mem_err_register(model::kMemClass)) & 0xFFFF, 1u);
  CHECK(upset(run.probe, word, false, 9));
  MemoryWord buffer = map.word(model::kMemCfg, 10, "page buffer word 10");
  CHECK_EQ(int(env.write(reg::kPageBuffer + 4 * 10, 0x5A5A0F0Fu)), int(kRespOkay));
  REQUIRE(resolve(run.probe, buffer));
  CHECK(upset(run.probe, buffer, false, 4));

  // Into the next pass, past the first kinds, then reset
  const uint64_t pass = next_start(run);
  env.run(pass + 1200 - env.now());
  REQUIRE(run.monitor.running());
  run.monitor.keep_requests(true);
  env.reset();

  // First tick after reset: the page-buffer read and the configuration writes of a boot
  const int first_read  = env.axil().read(reg::kPageBuffer + 4 * 10, true);
  const int first_write = run.bench->write_settings(true);
  CHECK(env.run_until([&] { return env.axil().idle(); }, 5000));
  const AxilResult& read_result = env.axil().result(first_read);
  CHECK(read_result.done);
  CHECK_EQ(int(read_result.resp), int(kRespOkay));
  CHECK_EQ(read_result.data, 0u);
  CHECK_EQ(read_result.offer_tick, env.epoch().origin);
  CHECK_GE(read_result.accept_tick, run.monitor.first_init_done());
  CHECK_LE(read_result.accept_tick, env.epoch().origin + kInitTicks + 2);
  const AxilResult& write_result = env.axil().result(first_write);
  CHECK_EQ(int(write_result.resp), int(kRespOkay));
  CHECK_EQ(write_result.offer_tick, env.epoch().origin);

  REQUIRE(env.run_until([&] { return !run.monitor.ends().empty(); }, 20000));
  REQUIRE(!run.monitor.requests().empty());
  CHECK_EQ(run.monitor.requests().front().kind, 0);
  CHECK_EQ(run.monitor.requests().front().word, 0u);
  CHECK_EQ(run.monitor.starts().front(), run.monitor.first_init_done() + 1);
  CHECK_GT(run.monitor.requests().front().tick, env.epoch().origin);
  for (int index = 0; index < 64 && index < int(run.probe.width(word.handle)); ++index) {
    if (run.probe.get_bit(word.handle, index)) {
      FAIL_CHECK("row 300 not initialized to the zero codeword after reset");
      break;
    }
  }
  CHECK_EQ(env.read(reg::kScrubStatus), 0u);
  CHECK_EQ(env.read(reg::kScrubPeriod), model::kScrubPeriodReset);
  CHECK_EQ(env.read(reg::kScrubPasses), 1u);
  for (int kind = 0; kind < model::kNumMemKinds; ++kind) CHECK_EQ(env.read(mem_err_register(kind)), 0u);

  // The new epoch boots and counts as the model
  env.epoch().model->set_scrub_schedule(model::ScrubSchedule(run.monitor.starts().front(), model::kScrubPeriodReset));
  REQUIRE(run.bench->boot());
  finish(run, 2, 2);
}

// ---- Upsets in registers ------------------------------------------------------------------

// One copy of a created or retired count of either parity flipped during traffic and at
// boundaries: no half closes by the time-out and every packet equals the model.
SCRUB_CASE(hist_count_copy_upset, BenchOptions{.rate = 100000}, scrub_start(0)) {
  TopEnv& env = run.env();

  std::vector<std::array<vpiHandle, 3>> counts;
  for (const std::string& name : run.probe.matching("u_hist\\..*(created|retired).*\\.copy_a_reg$")) {
    const std::string base = name.substr(0, name.size() - 11);
    std::array<vpiHandle, 3> copies{run.probe.handle(base + ".copy_a_reg"), run.probe.handle(base + ".copy_b_reg"),
                                    run.probe.handle(base + ".copy_c_reg")};
    if (copies[0] && copies[1] && copies[2]) counts.push_back(copies);
    std::printf("  triplicated count %s\n", base.c_str());
  }
  CHECK_GE(counts.size(), 4u);
  REQUIRE(!counts.empty());

  // A count is hit only while its copies agree, so every upset stays single: the gated
  // histogram clock repairs a copy only when it runs.
  auto agree = [&](const std::array<vpiHandle, 3>& copies) {
    const uint64_t a = run.probe.get(copies[0]);
    return a == run.probe.get(copies[1]) && a == run.probe.get(copies[2]);
  };
  std::uniform_int_distribution<int> bit(0, 31);
  int upsets = 0, skipped = 0;
  for (int period = 0; period < 4; ++period) {
    const uint64_t edge = env.now() + 1000;
    env.pps_at(edge);
    while (env.now() < edge + kSpacing) {
      const bool near_close = env.now() > edge + 4100 && env.now() < edge + 4400;
      if (env.now() % 211 == 0 || (near_close && env.now() % 7 == 0)) {
        const std::size_t turn = static_cast<std::size_t>(upsets + skipped);
        const auto& copies     = counts[turn % counts.size()];
        if (agree(copies)) {
          CHECK(run.probe.flip_bit(copies[(turn / counts.size()) % 3], bit(rng())));
          ++upsets;
        } else {
          ++skipped;
        }
      }
      env.cycle();
    }
  }
  env.run(30000);
  std::printf("  %d upsets, %d skipped while a copy was unrepaired\n", upsets, skipped);
  CHECK_GT(upsets, 100);
  CHECK_GE(run.bench->compare(), 4);
  CHECK_EQ(count_code(log_entries(env.epoch()), reg::kLogCloseFlush), 0);
  env.check_clean();
}

// An upset in a shaper pipeline register between the delay memories and the running sums
// while the detectors are quiet: the next scrub pass heals every channel, and every packet
// after the heal equals the model.
SCRUB_CASE(shaper_pipeline_upset, BenchOptions{.rate = 50000}, scrub_start(1)) {
  TopEnv& env = run.env();

  std::vector<std::string> registers;
  for (const std::string& name : run.probe.matching("u_shaper\\.g_lane\\[1\\]\\.u_lane\\.u_filter\\.[a-z0-9_]*_reg$")) {
    if (name.find("copy_") != std::string::npos) continue;
    vpiHandle handle = run.probe.handle(name);
    if (handle && run.probe.width(handle) >= 16) registers.push_back(name);
  }
  for (const std::string& name : registers) std::printf("  pipeline register %s\n", name.c_str());
  REQUIRE(!registers.empty());

  // Upsets in every wide pipeline register of lane 1 at several ticks, all while quiet,
  // and the quiet kept until the heal after the next pass start has passed.
  if (run.monitor.running()) next_pass_end(run);
  const uint64_t pass  = next_start(run);
  const uint64_t first = env.now() + 2000;
  REQUIRE(pass > first + 2000);
  env.generator().pause(first - 6000, pass + 3000);
  env.run(first - env.now());
  // The lane checker asserts that every update starts from the stored sums, which the
  // upsets break on purpose, so assertions are off while the flipped values pass.
  std::uniform_int_distribution<int> pick(8, 15);
  env.context().assertOn(false);
  for (int round = 0; round < 4; ++round) {
    for (const std::string& name : registers) CHECK(run.probe.flip_bit(run.probe.handle(name), pick(rng())));
    env.run(3);
  }
  env.run(32);
  env.context().assertOn(true);
  env.run(pass + 3000 - env.now());
  finish(run, 3, 4);
}

// ---- Measurements ------------------------------------------------------------------------

namespace {

// Pass ticks at a rate, with PPS boundaries and readouts meeting the passes.
void measure_pass(double rate, const char* label) {
  ScrubRun run;
  BenchOptions options;
  options.rate   = rate;
  options.budget = 4000000000ull;
  const uint32_t period = static_cast<uint32_t>(plusarg_number("scrub_period", 2));
  const int passes      = static_cast<int>(plusarg_number("passes", 6));
  REQUIRE(start(run, options, period, false));
  TopEnv& env = run.env();
  const uint64_t traffic_start = env.now();

  uint64_t longest = 0;
  uint64_t widest  = 0;
  for (int pass = 0; pass < passes; ++pass) {
    // A boundary 1,708 ticks before the pass start puts the readout of the closing half,
    // which follows the 4,112-tick guard, where an unloaded pass reaches the counters.
    if (run.monitor.running()) REQUIRE(next_pass_end(run));
    const uint64_t start = next_start(run);
    if (start > env.now() + 3000) {
      env.pps_at(start - 1711);
      env.run(start - env.now() + 1);
    }
    REQUIRE(next_pass_end(run));
    const auto& starts = run.monitor.starts();
    const auto& ends   = run.monitor.ends();
    longest = std::max(longest, ends.back() - starts.back());
    if (starts.size() >= 2) widest = std::max(widest, starts.back() - starts[starts.size() - 2]);
    env.run(4);
    CHECK_EQ(env.read(reg::kScrubPassTicks), uint32_t(ends.back() - starts.back()));
  }
  const uint64_t revisit = model::kScrubPeriodMax * kUnit + longest;
  std::printf("TARGET scrub_pass_%s: longest pass %llu ticks (%.3f ms) over %d passes, start interval %llu ticks, "
              "limit 3,200,000\n",
              label, static_cast<unsigned long long>(longest), longest / 64000.0, passes,
              static_cast<unsigned long long>(widest));
  std::printf("TARGET scrub_revisit_%s: %llu ticks (%.2f ms) at SCRUB_PERIOD 40, limit 3,200,000\n", label,
              static_cast<unsigned long long>(revisit), revisit / 64000.0);
  CHECK_LE(longest, model::kScrubSlowTicks);
  CHECK_LE(revisit, model::kScrubSlowTicks);
  CHECK_EQ(env.read(reg::kStatus) & reg::kStatusScrubSlow, 0u);
  CHECK_EQ(env.read(reg::kIrqStatus) & reg::kIrqScrubSlow, 0u);
  CHECK_EQ(entries_with(env.epoch(), reg::kLogScrubSlow).size(), 0u);
  // The rate is taken from the end of the boot, because the first pass starts at
  // init_done, about 340,000 ticks before the stimulus.
  const uint64_t particles = env.generator().particles_between(traffic_start, env.now());
  const double measured_rate = particles / ((env.now() - traffic_start) / 64.0e6);
  std::printf("  %llu particles, %.0f per second\n", static_cast<unsigned long long>(particles), measured_rate);
  CHECK_GT(measured_rate, 0.8 * rate);
  env.run(30000);
  CHECK_GE(run.bench->compare(), 1);
  env.check_clean();
}

}  // namespace

TEST_CASE(measure_scrub_pass_200k) { measure_pass(200000, "200k"); }

TEST_CASE(measure_scrub_pass_400k) { measure_pass(400000, "400k"); }

// The 1,000 events/s activity figures with the scrub running at its reset period.
TEST_CASE(measure_activity_scrub_1k) {
  ScrubRun run;
  BenchOptions options;
  options.rate    = 1000;
  options.budget  = 400000000;
  options.anomaly = true;
  REQUIRE(start(run, options, 0, false));
  TopEnv& env = run.env();
  env.run(20000);

  const uint64_t window = plusarg_number("window", 3200000);
  const uint32_t passes_before = env.read(reg::kScrubPasses);
  CHECK(env.write_ok(reg::kActClear, 1));
  env.run(window / 2);
  env.pps_at(env.now() + 10);
  env.run(window / 2);
  const uint32_t ticks  = env.read(reg::kActTicks);
  const uint32_t passes = env.read(reg::kScrubPasses) - passes_before;
  struct Item {
    const char* name;
    uint16_t    address;
  };
  const Item items[] = {{"feature gate", reg::kActFeat},     {"classifier gate", reg::kActBnn},
                        {"histogram gate", reg::kActHist},   {"network select", reg::kSelNetwork},
                        {"queue select", reg::kSelQueue},    {"counter select", reg::kSelCounters},
                        {"anomaly gate", reg::kActAnom},     {"anomaly select", reg::kSelAnomaly}};
  CHECK_GE(ticks, uint32_t(window));
  CHECK_GE(passes, 1u);
  for (const Item& item : items) {
    const uint32_t active = env.read(item.address);
    const double percent  = 100.0 * active / std::max<uint32_t>(ticks, 1);
    std::printf("TARGET activity_scrub_1k %s: %.4f %% of %u ticks with %u scrub passes, limit 1 %%\n", item.name,
                percent, ticks, passes);
    CHECK_LE(percent, 1.0);
  }
  env.check_clean();
}

int main(int argc, char** argv) { return brn::run(argc, argv); }
