// ============================================================================
// tb_robust.cpp : upset recovery of control state at the top
// ============================================================================

#include <cstdio>
#include <memory>
#include <regex>
#include <set>
#include <string>
#include <vector>

#include "brn_scrub_bench.h"
#include "brn_tb_regs_tlm.h"

using namespace brn;

namespace {

constexpr uint64_t kSpacing = 24000;
constexpr uint64_t kUnit    = model::kScrubPeriodUnit;

const char* const kNames = "build/top/tb_robust/names.txt";

// ---- Bring-up ------------------------------------------------------------------------

// The monitor samples the ports after the clock edge, so its ticks are one below those
// of the bus master, in which the model takes the SCRUB_PERIOD writes.
ScrubStart scrub_start(uint32_t period) { return ScrubStart{.names = kNames, .period = period, .schedule_offset = 1}; }

}  // namespace

// ---- Scrub sequencer ---------------------------------------------------------------------

namespace {

// Triplicated sequencer registers of brn_scrub
const char* const kSequencerRegisters[] = {
    "\\.u_scrub\\.u_seq\\.u_running", "\\.u_scrub\\.u_seq\\.u_waiting", "\\.u_scrub\\.u_seq\\.u_first",
    "\\.u_scrub\\.u_seq\\.u_kind",    "\\.u_scrub\\.u_seq\\.u_addr",    "\\.u_scrub\\.u_seq\\.u_timer",
    "\\.u_scrub\\.u_seq\\.u_elapsed", "\\.u_scrub\\.u_seq\\.u_pass_ticks", "\\.u_scrub\\.u_seq\\.u_passes",
};

// Every completed pass visits every word once, in order, and starts where the model's
// schedule puts it.
void check_passes(ScrubRun& run) {
  const auto& starts   = run.monitor.starts();
  const auto& ends     = run.monitor.ends();
  const auto& requests = run.monitor.requests();
  const auto predicted = run.env().epoch().model->scrub_schedule().starts(starts.back() + 1);
  const std::set<uint64_t> expected(predicted.begin(), predicted.end());
  for (uint64_t start : starts) {
    note_check();
    if (!expected.count(start + 1)) FAIL_CHECK("pass start at " << start + 1 << " not in the model's schedule");
  }
  std::size_t next = 0;
  for (std::size_t pass = 0; pass < ends.size() && pass < starts.size(); ++pass) {
    while (next < requests.size() && requests[next].tick <= starts[pass]) ++next;
    if (requests.empty() || requests.front().tick > starts[pass]) continue;
    int kind = 0;
    uint32_t word = 0;
    bool ordered = true;
    int visited = 0;
    for (; next < requests.size() && requests[next].tick <= ends[pass]; ++next, ++visited) {
      while (kind < model::kNumMemKinds && word == uint32_t(model::kScrubWords[kind])) {
        ++kind;
        word = 0;
      }
      if (ordered && (requests[next].kind != kind || requests[next].word != word)) {
        ordered = false;
        FAIL_CHECK("pass " << pass << " request " << visited << " is kind " << requests[next].kind << " word "
                           << requests[next].word << ", expected kind " << kind << " word " << word);
      }
      ++word;
    }
    CHECK_EQ(visited, model::scrub_total_words());
    CHECK_LE(ends[pass] - starts[pass], model::scrub_pass_ticks_bound());
  }
}

// One copy of each sequencer register, once with one bit and once with every bit
// inverted, in a running pass or between passes. The voters hide every such upset, so
// every pass keeps its order, its start in the model's schedule and its registers, no
// recovery is logged, no error is counted and every packet equals the model.
void sequencer_upsets(ScrubRun& run, bool mid_pass) {
  TopEnv& env = run.env();
  run.monitor.keep_requests(true);

  std::vector<ControlRegister> registers;
  for (const char* pattern : kSequencerRegisters) {
    ControlRegister target;
    if (resolve_register(run.probe, pattern, target)) registers.push_back(target);
  }
  REQUIRE(registers.size() == std::size(kSequencerRegisters));
  for (const ControlRegister& target : registers) CHECK_EQ(target.copies.size(), 3u);

  const auto errors_before     = read_mem_errors(env);
  const uint32_t status_before = env.read(reg::kScrubStatus);
  // Three upsets a pass, of different registers, first every one-bit upset, then every
  // all-bit one. A mid-pass upset comes 200 to 3,000 ticks after the start, inside the
  // fastest pass, and one between passes 9,000 ticks or more before the start.
  constexpr int kPerPass = 3;
  const int count = 2 * static_cast<int>(registers.size());
  int upsets = 0;
  for (int first = 0; first < count; first += kPerPass) {
    if (run.monitor.running()) REQUIRE(next_pass_end(run));
    const uint64_t pass = next_start(run);
    for (int slot = 0; slot < kPerPass && first + slot < count; ++slot, ++upsets) {
      const int order       = first + slot;
      const int which       = order % static_cast<int>(registers.size());
      const bool all_bits   = order >= static_cast<int>(registers.size());
      const int index       = 2 * which + (all_bits ? 1 : 0);
      const ControlRegister& target = registers[which];
      const uint64_t upset_tick = mid_pass ? pass + 200 + 1000 * slot + (211 * index) % 800
                                           : pass - 9000 - 97 * index - 4000 * (kPerPass - 1 - slot);
      REQUIRE(env.now() < upset_tick);
      env.run(upset_tick - env.now());
      if (mid_pass) REQUIRE(run.monitor.running());
      const int copy = index % 3;
      bool flipped   = true;
      for (int bit = 0; bit < target.width; ++bit) {
        if (all_bits || bit == (index * 7) % target.width) flipped = upset_register(run.probe, target, bit, copy) && flipped;
      }
      CHECK(flipped);
    }
    REQUIRE(next_pass_end(run, 2 * kUnit + model::scrub_pass_ticks_bound()));
    env.run(8);
    CHECK_EQ(env.read(reg::kScrubPassTicks), uint32_t(run.monitor.ends().back() - run.monitor.starts().back()));
    CHECK_EQ(env.read(reg::kScrubPasses), uint32_t(run.monitor.ends().size()));
  }
  std::printf("  %d upsets in %zu registers, %zu passes\n", upsets, registers.size(), run.monitor.ends().size());
  check_passes(run);
  check_added_counts(env, errors_before, status_before, model::ScrubCounts{});
  CHECK_EQ(env.read(reg::kStatus) & reg::kStatusScrubSlow, 0u);
  CHECK_EQ(recoveries_of(env.epoch(), 8).size(), 0u);
  finish(run, 2, 3, true);
}

}  // namespace

SCRUB_CASE(scrub_sequencer_upset_mid_pass, BenchOptions{.rate = 50000, .budget = 200000000}, scrub_start(1)) {
  sequencer_upsets(run, true);
}

SCRUB_CASE(scrub_sequencer_upset_between_passes, BenchOptions{.rate = 50000, .budget = 200000000}, scrub_start(1)) {
  sequencer_upsets(run, false);
}

// ---- One count per upset -------------------------------------------------------------

// One bit in a network row, a counter word and an INGRESS word of the bank in force at
// 200,000 events/s, planted after a pass end so that functional reads meet them first.
// Each upset adds the model's detections to its kind and to SCRUB_STATUS, each word is
// clean again before the second pass ends, and every packet equals the model.
SCRUB_CASE(one_count_per_upset_200k, BenchOptions{.rate = 200000, .budget = 400000000}, scrub_start(1)) {
  TopEnv& env = run.env();
  WordMap map(run.probe);

  if (run.monitor.running()) REQUIRE(next_pass_end(run));
  env.run(2000);

  // Every counter access writes the word, so an increment in flight would overwrite an
  // upset uncounted. The counter is taken from the half that neither counts nor is read
  // out, which stays 0 until the scrub reads it.
  const uint32_t idle_half = (env.read(reg::kPeriodNum) + 1) & 1;
  std::vector<MemoryWord> words = {
      map.word(model::kMemNetwork, 5, "network bank 0 row 5"),
      map.word(model::kMemCounters, 64 * idle_half + 37, "counter TRIGGER of the idle half"),
      map.word(model::kMemIngress, 8 * 1 + 2, "INGRESS lane 1 THRESH, bank 0 slot 2"),
  };
  const auto errors_before     = read_mem_errors(env);
  const uint32_t status_before = env.read(reg::kScrubStatus);
  model::UpsetCounts upsets;
  for (MemoryWord& word : words) {
    REQUIRE(resolve(run.probe, word));
    REQUIRE(decodes_clean(run.probe, word));
    CHECK(upset(run.probe, word, false, 13));
    upsets.plant(word.kind, word.flat);
  }
  run.bench->periods(1, kSpacing, 1000);
  REQUIRE(next_pass_end(run));
  REQUIRE(next_pass_end(run));
  env.run(8);
  check_added_counts(env, errors_before, status_before, upsets.counts_after_reads());
  for (const MemoryWord& word : words) {
    if (!decodes_clean(run.probe, word)) FAIL_CHECK(word.label << ": still holds the upset");
  }
  std::printf("  corrected detections:");
  const auto counts = read_mem_errors(env);
  for (int kind = 0; kind < model::kNumMemKinds; ++kind) std::printf(" %u", counts[kind] & 0xFFFF);
  std::printf("\n");
  finish(run, 3, 4, true);
}

// ---- Shaper heal ---------------------------------------------------------------------

// Six scrub passes at 100,000 events/s with no upset: the heal gives no reload pause,
// so RELOAD stays 0 in every packet and every packet equals the model.
SCRUB_CASE(shaper_heal_no_upset, BenchOptions{.rate = 100000, .budget = 400000000}, scrub_start(1)) {
  TopEnv& env = run.env();

  constexpr int kPasses = 6;
  const std::size_t passes_before = run.monitor.ends().size();
  for (int period = 0; period < kPasses; ++period) {
    env.pps_at(env.now() + 1000);
    env.run(kUnit);
  }
  env.run(30000);
  CHECK_GE(run.monitor.ends().size() - passes_before, std::size_t(kPasses));
  uint64_t reload = 0, triggers = 0;
  for (const HistogramPacket& hist : env.histograms(env.epoch())) {
    reload += hist.counters[model::kCntReload];
    triggers += hist.counters[model::kCntTrigger];
  }
  std::printf("  %zu passes, %llu triggers, %llu reload pauses\n", run.monitor.ends().size() - passes_before,
              static_cast<unsigned long long>(triggers), static_cast<unsigned long long>(reload));
  // About 610 particles arrive in six periods of 65,536 ticks at 100,000 per second.
  CHECK_GT(triggers, 400u);
  CHECK_EQ(reload, 0u);
  CHECK_GE(run.bench->compare(), kPasses);
  env.check_clean();
}

namespace {

// Compared stage registers of one lane's filter: (stage, register, select register)
struct StageRegister {
  int         stage;
  const char* name;
  bool        select;
};

const StageRegister kStageRegisters[] = {
    {4, "s4_value_reg", false},   {4, "s4_run_reg", true},    {5, "s5_pz_reg", false},
    {5, "s5_slot_reg", true},     {6, "s6_v_tap_reg", false}, {6, "s6_forward_reg", true},
    {7, "s7_p_base_reg", false},  {7, "s7_write_reg", true},  {8, "s8_e_reg", false},
    {8, "s8_slot_reg", true},     {9, "s9_product_reg", false}, {9, "s9_forward_reg", true},
    {10, "s10_q_base_reg", false}, {10, "s10_write_reg", true},
    // Shadows flag as their registers do
    {8, "u_shadow\\.s8_shadow_reg", false}, {4, "u_shadow\\.run_shadow_reg", true},
};

constexpr int kUpsetLane = 1;

}  // namespace

// One bit of each compared stage register of lane 1 in turn, each in a quiet stretch of
// its channels. The model restarts the flagged channels at the sample the Self-heal rules
// give. A particle on every channel of the lane 40 ticks after the upset falls in the
// settle time and ends as reload pause, and one 3,000 ticks later must be classified as
// without the upset, which only a heal at the specified sample gives.
SCRUB_CASE(shaper_stage_upsets, BenchOptions{.rate = 20000, .budget = 200000000}, scrub_start(1)) {
  TopEnv& env = run.env();

  const std::string lane = "u_shaper\\.g_lane\\[" + std::to_string(kUpsetLane) + "\\]\\.u_lane\\.u_filter\\.";
  int upsets = 0;
  uint64_t upset_tick = env.now() + 8000;
  for (const StageRegister& target : kStageRegisters) {
    const std::string name = find_name(run.probe, lane + target.name + "$");
    vpiHandle handle       = name.empty() ? nullptr : run.probe.handle(name);
    if (!handle) {
      FAIL_CHECK("no public register " << target.name << " in lane " << kUpsetLane);
      continue;
    }
    // Quiet from well before the upset, so that no capture is open, to the first particle
    env.generator().pause(upset_tick - 4000, upset_tick + 30);
    env.run(upset_tick - 16 - env.now());
    env.epoch().model->stage_compare_failure(upset_tick, kUpsetLane, target.stage, target.select);
    sharp_particle(env.generator(), upset_tick + 40, {4 * kUpsetLane, 4 * kUpsetLane + 1, 4 * kUpsetLane + 2,
                                                      4 * kUpsetLane + 3, 0, 8});
    sharp_particle(env.generator(), upset_tick + 3000, {4 * kUpsetLane, 4 * kUpsetLane + 1, 4 * kUpsetLane + 2,
                                                        4 * kUpsetLane + 3, 0, 8});
    env.run(upset_tick - env.now());

    // The lane checker asserts that every update starts from the stored sums, which the
    // upset breaks on purpose, so assertions are off while the flipped value passes.
    env.context().assertOn(false);
    const int bit = target.select ? 0 : 9;
    CHECK(run.probe.flip_bit(handle, bit % run.probe.width(handle)));
    ++upsets;
    env.run(24);
    env.context().assertOn(true);
    upset_tick += 12000;
    if (upsets % 2 == 0) env.pps_at(env.now() + 2000);
  }
  env.run(upset_tick - env.now());
  env.pps_at(env.now() + 1000);
  env.run(30000);

  uint64_t reload = 0;
  for (const HistogramPacket& hist : env.histograms(env.epoch())) reload += hist.counters[model::kCntReload];
  std::printf("  %d stage upsets, %llu channel restarts in the model, %llu reload pauses\n", upsets,
              static_cast<unsigned long long>(env.epoch().model->heals()), static_cast<unsigned long long>(reload));
  CHECK_EQ(upsets, int(std::size(kStageRegisters)));
  CHECK_GE(reload, uint64_t(upsets));
  CHECK_GE(run.bench->compare(), 4);
  env.check_clean();
}

// ---- Recovery mechanisms -------------------------------------------------------------

// All three copies of the walk kind set to an illegal kind while the sequencer is not
// waiting: the walk restarts at kind 0 word 0 with the start tick kept, FSM_RECOVER
// 0x208 is logged, and the pass ends within the specified bound. The pass registers
// follow the ports and no error is counted. The same upset between passes has no effect.
SCRUB_CASE(scrub_walk_restart, BenchOptions{.rate = 50000, .budget = 200000000}, scrub_start(1)) {
  TopEnv& env = run.env();
  ControlRegister kind, waiting, addr;
  REQUIRE(resolve_register(run.probe, "\\.u_scrub\\.u_seq\\.u_kind", kind));
  REQUIRE(resolve_register(run.probe, "\\.u_scrub\\.u_seq\\.u_waiting", waiting));
  REQUIRE(resolve_register(run.probe, "\\.u_scrub\\.u_seq\\.u_addr", addr));
  const auto errors_before     = read_mem_errors(env);
  const uint32_t status_before = env.read(reg::kScrubStatus);

  for (int round = 0; round < 3; ++round) {
    if (run.monitor.running()) REQUIRE(next_pass_end(run));
    const uint64_t pass = next_start(run);
    env.run(pass + 700 + 900 * round - env.now());
    REQUIRE(run.monitor.running());
    REQUIRE(env.run_until([&] { return run.probe.get(waiting.copies[0]) == 0; }, 20));
    const uint64_t upset_tick = env.now();
    const uint64_t start_tick = run.monitor.starts().back();
    const std::size_t ends    = run.monitor.ends().size();
    if (round < 2) {
      force_register(run.probe, kind, 11 + 3 * round);
    } else {
      force_register(run.probe, addr, 4000);
    }
    REQUIRE(env.run_until([&] { return run.monitor.ends().size() > ends; }, model::kScrubRestartBound + 1));
    CHECK_EQ(run.monitor.starts().back(), start_tick);
    CHECK_LE(run.monitor.ends().back(), upset_tick + model::kScrubRestartBound);
    env.run(8);
    CHECK_EQ(env.read(reg::kScrubPassTicks), uint32_t(run.monitor.ends().back() - start_tick));
    CHECK_EQ(env.read(reg::kScrubPasses), uint32_t(run.monitor.ends().size()));
    std::printf("  round %d: upset %llu ticks into the pass, pass ended %llu ticks after it\n", round,
                static_cast<unsigned long long>(upset_tick - start_tick),
                static_cast<unsigned long long>(run.monitor.ends().back() - upset_tick));
  }

  // Between passes
  if (run.monitor.running()) REQUIRE(next_pass_end(run));
  env.run(5000);
  force_register(run.probe, kind, 13);
  REQUIRE(next_pass_end(run));
  CHECK_LE(run.monitor.ends().back() - run.monitor.starts().back(), model::scrub_pass_ticks_bound());

  env.pps_at(env.now() + 1000);
  env.run(30000);
  const auto recoveries = recoveries_of(env.epoch(), 8);
  CHECK_EQ(recoveries.size(), 3u);
  for (const LogEntry& entry : recoveries) CHECK_EQ(entry.argument, 0x208u);
  check_added_counts(env, errors_before, status_before, model::ScrubCounts{});
  CHECK_EQ(env.read(reg::kStatus) & reg::kStatusScrubSlow, 0u);

  // The monitor samples after the clock edge, so in the forced tick it saw the request
  // that the forced kind withdrew, and its request count stays one ahead. A second
  // monitor attached between passes checks the protocol after the recoveries.
  if (run.monitor.running()) REQUIRE(next_pass_end(run));
  ScrubMonitor checker;
  REQUIRE(checker.attach(env, run.probe));
  REQUIRE(next_pass_end(run));
  run.bench->periods(2, kSpacing);
  CHECK_GE(run.bench->compare(), 3);
  CHECK_GE(checker.ends().size(), 1u);
  CHECK_EQ(checker.protocol_errors(), 0);
  env.check_clean();
}

// The response to a page-buffer scrub read lost in its tick: the sequencer gives up
// 16 ticks after the taking tick with FSM_RECOVER 0x108, the pass goes on and ends, the
// lost word is not counted, and the next pass is regular.
SCRUB_CASE(scrub_response_timeout, BenchOptions{.rate = 50000, .budget = 200000000}, scrub_start(1)) {
  TopEnv& env = run.env();
  const std::string name = find_name(run.probe, "\\.u_cfg\\.u_upload\\.u_buffer\\.scrub_stage2_reg$");
  vpiHandle stage = name.empty() ? nullptr : run.probe.handle(name);
  REQUIRE(stage != nullptr);
  const auto errors_before     = read_mem_errors(env);
  const uint32_t status_before = env.read(reg::kScrubStatus);

  if (run.monitor.running()) REQUIRE(next_pass_end(run));
  const std::size_t ends = run.monitor.ends().size();
  bool armed = true;
  uint64_t lost_tick = 0;
  env.add_hook([&](uint64_t tick) {
    if (!armed || !run.probe.get(stage)) return;
    env.context().assertOn(false);
    run.probe.put(stage, 0);
    armed     = false;
    lost_tick = tick + 1;
  });
  REQUIRE(env.run_until([&] { return !armed; }, 2 * kUnit));
  env.run(40);
  env.context().assertOn(true);
  REQUIRE(env.run_until([&] { return run.monitor.ends().size() > ends; }, model::scrub_pass_ticks_bound()));
  REQUIRE(next_pass_end(run));
  env.run(8);
  CHECK_EQ(env.read(reg::kScrubPasses), uint32_t(run.monitor.ends().size()));
  CHECK_EQ(env.read(reg::kScrubPassTicks), uint32_t(run.monitor.ends().back() - run.monitor.starts().back()));
  std::printf("  response lost at tick %llu\n", static_cast<unsigned long long>(lost_tick));

  env.pps_at(env.now() + 1000);
  env.run(30000);
  const auto recoveries = recoveries_of(env.epoch(), 8);
  CHECK_EQ(recoveries.size(), 1u);
  if (!recoveries.empty()) CHECK_EQ(recoveries.front().argument, 0x108u);
  check_added_counts(env, errors_before, status_before, model::ScrubCounts{});
  finish(run, 2, 3, true);
}

// All copies of the bus write channel state set to an illegal encoding: the channel is
// idle in the next tick, FSM_RECOVER 0x100 is logged, and writes and reads are answered
// afterwards.
SCRUB_CASE(bus_write_state_illegal, BenchOptions{.rate = 50000}, scrub_start(1)) {
  TopEnv& env = run.env();
  ControlRegister state;
  REQUIRE(resolve_register(run.probe, "\\.u_sys\\.u_axil\\.u_w_state", state));
  for (uint64_t value : {5u, 6u, 7u}) {
    env.run(500);
    force_register(run.probe, state, value);
    env.run(4);
    CHECK(env.write_ok(reg::kScrubPeriod, 2));
    CHECK_EQ(env.read(reg::kScrubPeriod), 2u);
    CHECK(env.write_ok(reg::kScrubPeriod, 1));
  }
  env.pps_at(env.now() + 1000);
  env.run(30000);
  const auto recoveries = recoveries_of(env.epoch(), 0);
  CHECK_EQ(recoveries.size(), 3u);
  for (const LogEntry& entry : recoveries) CHECK_EQ(entry.argument, 0x100u);
  finish(run, 2, 3, true);
}

// The page-read issued flag set in all copies in the execution tick of a PAGE_BUFFER
// read, so the read is never sent to the engine: the read ends with SLVERR and data 0,
// with rvalid no earlier than 256 ticks after execution, and the next access is OKAY.
SCRUB_CASE(page_buffer_read_timeout, BenchOptions{.rate = 20000}, scrub_start(1)) {
  TopEnv& env = run.env();
  ControlRegister issued;
  REQUIRE(resolve_register(run.probe, "\\.u_sys\\.u_regs\\.u_command\\.u_read_issued", issued));
  CHECK(env.write_ok(reg::kPageBuffer + 4 * 7, 0x12345678u));

  const int id = env.axil().read(reg::kPageBuffer + 4 * 7, true);
  bool forced = false;
  uint64_t execution = 0;
  env.add_hook([&](uint64_t tick) {
    const AxilResult& result = env.axil().result(id);
    if (forced || result.accept_tick == 0 || tick != result.accept_tick) return;
    force_register(run.probe, issued, 1);
    forced    = true;
    execution = tick + 1;
  });
  REQUIRE(env.run_until([&] { return env.axil().done(id); }, 2000));
  const AxilResult& result = env.axil().result(id);
  CHECK(forced);
  CHECK_EQ(int(result.resp), int(kRespSlverr));
  CHECK_EQ(result.data, 0u);
  CHECK_GE(result.done_tick, execution + 256);
  std::printf("  read executed at %llu, answered at %llu\n", static_cast<unsigned long long>(execution),
              static_cast<unsigned long long>(result.done_tick));
  uint8_t response = 0xFF;
  CHECK_EQ(env.read(reg::kPageBuffer + 4 * 7, &response), 0x12345678u);
  CHECK_EQ(int(response), int(kRespOkay));
  finish(run, 2, 3, true);
}

// A coincidence slot waiting for shaper results forced from WAIT (2) to LOOKUP (3): the
// slot returns to waiting with one FSM_RECOVER entry of unit 7, its event still gets
// exactly one outcome, and every packet equals the model.
SCRUB_CASE(coinc_slot_lookup_lost, BenchOptions{.rate = 100000}, scrub_start(1)) {
  TopEnv& env = run.env();
  std::vector<vpiHandle> states;
  for (int slot = 0; slot < 16; ++slot) {
    const std::string name =
        find_name(run.probe, "\\.u_coinc\\.g_slot\\[" + std::to_string(slot) + "\\]\\.u_slot\\.state_reg$");
    if (vpiHandle handle = name.empty() ? nullptr : run.probe.handle(name)) states.push_back(handle);
  }
  REQUIRE(states.size() == 16u);

  int forced = 0;
  for (int round = 0; round < 3; ++round) {
    env.run(7000);
    const bool found = env.run_until(
        [&] {
          for (vpiHandle state : states) {
            if (run.probe.get(state) != 2) continue;
            run.probe.put(state, 3);
            ++forced;
            return true;
          }
          return false;
        },
        20000);
    CHECK(found);
    env.run(4);
  }
  env.pps_at(env.now() + 1000);
  env.run(30000);
  const auto recoveries = recoveries_of(env.epoch(), 7);
  CHECK_EQ(forced, 3);
  CHECK_EQ(int(recoveries.size()), forced);
  for (const LogEntry& entry : recoveries) CHECK_EQ(entry.argument, 7u);
  finish(run, 2, 3, true);
}

namespace {

// Voted registers hit in one copy, by public name, and the tick after the reset release
// of each hit (0 for after the boot).
struct CopyUpset {
  const char* pattern;
  uint64_t    boot_tick;
};

const CopyUpset kCopyUpsets[] = {
    {"\\.u_cfg\\.u_spi\\.u_engine", 30000},
    {"\\.u_cfg\\.u_seq\\.u_control", 90000},
    {"\\.u_cfg\\.u_upload\\.u_step", 150000},
    {"\\.u_tlm\\.u_sequence", 0},
    {"\\.u_sel\\.u_log\\.u_log_drop\\.g_tmr\\.u_drop_pending", 0},
    {"\\.u_sys\\.u_power\\.u_ticks", 0},
    {"\\.u_sys\\.u_log\\.u_drop_count", 0},
    {"\\.u_sys\\.u_axil\\.u_active", 0},
    {"\\.u_bnn\\.u_queue\\.u_pointers", 0},
    {"\\.u_hist\\.u_close\\.u_active", 0},
    {"\\.u_hist\\.u_close\\.u_close_parity", 0},
};

}  // namespace

// Every bit of one copy of the flash engine, flash sequencer and upload stepping
// registers during the boot, and after it of the telemetry packet number, the drop
// counts, the activity tick count, the bus ready flag, the classifier queue pointers and
// the histogram close state. The voters hide each upset: the
// boot result is the predicted one, no recovery is logged, packet numbers run on and
// every packet equals the model.
TEST_CASE(single_copy_control_upsets) {
  Probe probe;
  REQUIRE(load_public_names(probe, kNames));
  BenchOptions options;
  options.rate = 50000;
  Bench bench(options);
  TopEnv& env = bench.env();
  std::vector<ControlRegister> targets;
  for (const CopyUpset& upset : kCopyUpsets) {
    ControlRegister target;
    if (resolve_register(probe, upset.pattern, target)) CHECK_EQ(target.copies.size(), 3u);
    targets.push_back(target);
  }
  auto hit = [&](std::size_t index) {
    const ControlRegister& target = targets[index];
    if (target.copies.empty()) return;
    bool flipped = true;
    for (int bit = 0; bit < target.width; ++bit) flipped = upset_register(probe, target, bit, int(index)) && flipped;
    CHECK(flipped);
  };

  bench.reset_and_configure();
  const uint64_t origin = env.epoch().origin;
  env.add_hook([&](uint64_t tick) {
    for (std::size_t index = 0; index < targets.size(); ++index) {
      if (kCopyUpsets[index].boot_tick && tick == origin + kCopyUpsets[index].boot_tick) hit(index);
    }
  });
  REQUIRE(bench.boot());
  bench.check_boot_registers();
  bench.periods(1, kSpacing, 5000);
  for (std::size_t index = 0; index < targets.size(); ++index) {
    if (kCopyUpsets[index].boot_tick) continue;
    hit(index);
    env.run(1500);
  }
  CHECK_EQ(env.read(reg::kBootStatus), bench.prediction().boot_status());
  bench.periods(3, kSpacing);
  CHECK_GE(bench.compare(), 4);
  CHECK_EQ(count_code(log_entries(env.epoch()), reg::kLogFsmRecover), 0);
  env.check_clean();
}

// The classifier fetch sequencer forced to 2 while idle, and every copy of the histogram
// close state forced to 7 while idle: each returns to idle with one FSM_RECOVER entry of
// its unit (4 and 3), no fate is added and every packet equals the model.
SCRUB_CASE(classifier_and_close_idle_states, BenchOptions{.rate = 20000}, scrub_start(1)) {
  TopEnv& env = run.env();
  const std::string fetch_name = find_name(run.probe, "\\.u_bnn\\.u_seq\\.fetch_state_reg$");
  vpiHandle fetch = fetch_name.empty() ? nullptr : run.probe.handle(fetch_name);
  ControlRegister close, pointers;
  REQUIRE(fetch != nullptr);
  REQUIRE(resolve_register(run.probe, "\\.u_hist\\.u_close\\.u_state", close));
  REQUIRE(close.copies.size() == 3u);
  REQUIRE(resolve_register(run.probe, "\\.u_bnn\\.u_queue\\.u_pointers", pointers));

  // Idle: fetch state 0 and queue count (pointer bits 4:0) 0
  for (int round = 0; round < 2; ++round) {
    env.run(3000);
    CHECK(env.run_until(
        [&] { return run.probe.get(fetch) == 0 && (run.probe.get(pointers.copies[0]) & 0x1F) == 0; }, 20000));
    run.probe.put(fetch, 2);
    env.run(8);
    CHECK_EQ(run.probe.get(fetch), 0u);
    CHECK(env.run_until([&] { return run.probe.get(close.copies[0]) == 0; }, 20000));
    for (vpiHandle copy : close.copies) run.probe.put(copy, 7);
    env.run(20);
    CHECK_EQ(run.probe.get(close.copies[0]), 0u);
    env.pps_at(env.now() + 1000);
    env.run(kSpacing);
  }
  env.run(30000);
  const auto classifier = recoveries_of(env.epoch(), 4);
  const auto close_recoveries = recoveries_of(env.epoch(), 3);
  CHECK_EQ(classifier.size(), 2u);
  CHECK_EQ(close_recoveries.size(), 2u);
  finish(run, 2, 4, true);
}

// The finish flag of the classifier sequencer inverted while an event waits for its
// argmax: that one event is counted as reload pause instead of its class, with one
// FSM_RECOVER entry of unit 4, and every other count equals the model. The event must
// be one of a class, which its image and stimulus decide, so the case boots alone with
// the image of its own seed.
TEST_CASE(classifier_finish_flag_upset) {
  ScrubRun run;
  BenchOptions options;
  options.rate = 20000;
  REQUIRE(start_scrub_run(run, options, scrub_start(1)));
  TopEnv& env = run.env();
  const std::string flag_name  = find_name(run.probe, "\\.u_bnn\\.u_seq\\.finish_event_reg$");
  const std::string valid_name = find_name(run.probe, "\\.u_bnn\\.u_seq\\.finish_valid_reg$");
  vpiHandle flag  = flag_name.empty() ? nullptr : run.probe.handle(flag_name);
  vpiHandle valid = valid_name.empty() ? nullptr : run.probe.handle(valid_name);
  REQUIRE(flag != nullptr);
  REQUIRE(valid != nullptr);

  env.run(5000);
  REQUIRE(env.run_until([&] { return run.probe.get(valid) == 1; }, 50000));
  CHECK(run.probe.flip_bit(flag, 0));
  env.run(1000);
  for (int period = 0; period < 2; ++period) {
    env.pps_at(env.now() + 1000);
    env.run(kSpacing);
  }
  env.run(30000);

  Epoch& epoch = env.epoch();
  std::array<int64_t, 64> difference{};
  CHECK_GE(model_difference(env, difference), 3);
  CHECK_EQ(difference[model::kCntReload], 1);
  int64_t moved = 0;
  for (int index = 0; index < 32; ++index) {
    moved += difference[index];
    CHECK_LE(difference[index], 0);
  }
  CHECK_EQ(moved, -1);
  for (int index = 32; index < 64; ++index) {
    if (index == model::kCntReload) continue;
    if (difference[index] != 0) FAIL_CHECK(counter_name(index) << " differs by " << difference[index]);
  }
  CHECK_EQ(recoveries_of(epoch, 4).size(), 1u);
  env.check_clean();
}

int main(int argc, char** argv) { return brn::run(argc, argv); }
