// ============================================================================
// tb_anom.cpp : top-level cases of the anomaly network
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <ctime>
#include <fstream>
#include <map>
#include <memory>
#include <set>
#include <sstream>
#include <string>

#include "brn_anom_bench.h"
#include "brn_bench.h"
#include "brn_model_tlm.h"
#include "brn_probe.h"
#include "brn_scrub_bench.h"
#include "brn_tb_regs_tlm.h"

using namespace brn;
using namespace brn::anom;

namespace {

constexpr uint64_t kSpacing       = 16000;  // ticks between driven PPS edges
constexpr uint64_t kLongSpacing   = 24000;  // for the cases whose counts are thin
constexpr uint64_t kDrain         = 2000;   // ticks of traffic after the last PPS edge
constexpr uint16_t kStagedVersion = 0x0C33;
constexpr uint64_t kWarmup        = 10000;  // ticks of traffic before an upset is planted
constexpr uint64_t kUpsetWindow   = 1500;   // ticks after an upset in which a flag may be missed
constexpr int      kPassTicks     = 143;
constexpr int      kLoneTransfer  = 156;
constexpr int      kResultTick    = 71;

// ---- Set-up -----------------------------------------------------------------------

// The sink never stalls, so the raw buffer always has room and a raw event is dropped
// only by the token bucket, as the model assumes.
BenchOptions anom_options(double rate, uint64_t budget = 80000000) {
  BenchOptions options;
  options.rate         = rate;
  options.budget       = budget;
  options.backpressure = Backpressure{1.0, 0.0, 0, 0};
  return options;
}

// One boot of image A in bank 0, with a staged image for bank 1 after a swap, and the
// raw settings of the telemetry unit.
struct AnomRun {
  explicit AnomRun(const BenchOptions& options) : bench(options), image(bench.image_a()), staged(image) {
    network = tied_network(rng());
    generator.rate = options.rate;
    generator.seed = seed() ^ 0x1234;
    for (int lane = 0; lane < 4; ++lane) generator.tau[lane] = options.lanes[lane].tau;
  }

  TopEnv& env() { return bench.env(); }

  Bench                        bench;
  Image                        image;
  Image                        staged;
  AnomalyNetwork               network{};
  GeneratorConfig              generator;
  model::RawSettings           settings{65535, 16};
  bool                         raw      = true;
  bool                         swapping = false;
  std::function<int(uint32_t)> bank_of  = [](uint32_t) { return 0; };
  Probe                        probe;
};

// Image A with the run's network at a threshold that flags the given share of events.
bool enable(AnomRun& run, double flagged) {
  return tune_threshold(run.image, run.network, run.generator, flagged);
}

// Prescale 1 for every class and for ambiguous and flagged events. At 50,000 events/s
// and below the bucket refills between offers, so every event is sent and no record
// depends on another.
void every_event(AnomRun& run) {
  run.image.params.prescale.fill(1);
  run.image.params.token_bucket  = 1;
  run.image.params.anom_prescale = 1;
  run.settings                   = {65535, 16};
}

// Slot 1 of the model is the staged image of a swap, otherwise image A again.
void load_flash(AnomRun& run) {
  if (!run.swapping) run.staged = run.image;
  run.env().flash().load(kImageAAddress, build_image(run.image));
  run.bench.set_prediction(model::predict_boot(run.env().flash().memory(), false, false));
  run.env().set_model_image(run.image, &run.staged);
}

std::vector<model::RawOutcome> predict(AnomRun& run) {
  Epoch& epoch = run.env().epoch();
  epoch.model->drain();
  const auto bounds = run.env().boundaries(epoch);
  const auto offers = model::raw_offers(*epoch.model, bounds, {&run.image, &run.staged}, run.bank_of,
                                        [&epoch](uint64_t tick) { return epoch.local(tick); });
  model::RawSampler sampler(run.settings);
  auto outcomes = sampler.run(
      offers, [&run](int bank) -> const ImageParams& { return bank ? run.staged.params : run.image.params; });
  if (!run.raw) {
    for (model::RawOutcome& outcome : outcomes) outcome.fate = model::RawFate::kNotSelected;
  }
  return outcomes;
}

void add_raw_counts(AnomRun& run) {
  run.env().epoch().add_counts = [&run](std::map<uint32_t, model::Counters>& predicted,
                                        const std::vector<model::Boundary>&) {
    model::add_raw_counts(predicted, predict(run));
  };
}

// Raw settings, RAW_EN and the stimulus after the boot.
void start_telemetry(AnomRun& run, bool stimulus = true) {
  TopEnv& env = run.env();
  CHECK(env.write_ok(reg::kRawRate, run.settings.rate));
  CHECK(env.write_ok(reg::kRawBurst, run.settings.burst));
  if (run.raw) CHECK(env.write_ok(reg::kCtrl, reg::kCtrlLogEn | reg::kCtrlRawEn));
  add_raw_counts(run);
  if (stimulus) env.start_stimulus();
}

void boot_done(AnomRun& run) {
  std::printf("  boot done at tick %llu, %.1f s of processor time\n", static_cast<unsigned long long>(run.env().now()),
              double(std::clock()) / CLOCKS_PER_SEC);
}

bool start(AnomRun& run, bool stimulus = true) {
  load_flash(run);
  run.bench.reset_and_configure();
  if (!run.bench.boot(false)) return false;
  boot_done(run);
  run.bench.check_boot_registers();
  start_telemetry(run, stimulus);
  return true;
}

// Image A with every event offered for raw selection and the network tuned at the
// case's rate to flag a share of the events, booted once for the cases of equal
// settings. The raw settings are written after the boot.
struct AnomBoot {
  using Run = AnomRun;
  BenchOptions       options;
  double             flagged  = 0.5;
  model::RawSettings settings = {65535, 16};

  std::string key() const {
    std::ostringstream key;
    key << "anomaly " << boot_key(options) << " tuned at " << options.rate << " events/s to flag " << flagged;
    return key.str();
  }

  void boot(std::unique_ptr<AnomRun>& slot) const {
    slot = std::make_unique<AnomRun>(boot_options(options));
    AnomRun& run = *slot;
    every_event(run);
    REQUIRE(enable(run, flagged));
    load_flash(run);
    run.bench.reset_and_configure();
    REQUIRE(run.bench.boot(false));
    boot_done(run);
  }

  void resume(AnomRun& run) const {
    run.bench.resume(options);
    run.settings = settings;
    run.bench.check_boot_registers();
    start_telemetry(run);
  }
};

#define ANOM_CASE(name, ...) BOOTED_CASE(name, AnomBoot, run, __VA_ARGS__)

bool attach_names(AnomRun& run) { return load_public_names(run.probe, "build/top/tb_anom/names.txt"); }

// Stops the particles, lets every event finish and closes the last period.
void drain_and_close(AnomRun& run) {
  TopEnv& env = run.env();
  env.generator().pause(env.now(), ~uint64_t{0});
  env.run(8000);
  const std::size_t before = env.histograms(env.epoch()).size();
  run.bench.periods(1, kSpacing, 10000);
  CHECK_GT(env.histograms(env.epoch()).size(), before);
}

// ---- Raw-record checks ------------------------------------------------------------

std::vector<RawPacket> raw_records(const Epoch& epoch) {
  std::vector<RawPacket> result;
  for (const Packet& packet : epoch.packets) {
    if (packet.type == kPacketRaw && packet.length == kRawPayload) result.push_back(decode_raw(packet));
  }
  return result;
}

struct RawTally {
  int compared  = 0;
  int flagged   = 0;
  int unflagged = 0;
  int missing   = 0;
  int excused   = 0;
};

std::string describe(const model::RawOutcome& outcome) {
  const model::RawOffer& offer = outcome.offer;
  std::ostringstream out;
  out << "t0=" << offer.local_t0 << " class=" << offer.result.cls << (offer.result.ambiguous ? " ambiguous" : "")
      << " score=" << offer.anomaly.score << " flag=" << offer.anomaly.flag
      << " features=" << hex128(offer.features.bits);
  return out.str();
}

using Excuse = std::function<bool(const model::RawOutcome&, const RawPacket*)>;

// Every raw record against the model's sent outcome of the same trigger time: the event
// fields, the anomaly score and the flag. An excuse may accept a record whose anomaly
// fields differ (an event near an upset); it gets nullptr for a sent outcome with no
// record.
RawTally compare_records(const Epoch& epoch, const std::vector<model::RawOutcome>& outcomes,
                         const Excuse& excuse = {}) {
  std::map<uint32_t, const model::RawOutcome*> expected;
  for (const model::RawOutcome& outcome : outcomes) {
    if (outcome.fate == model::RawFate::kSent) expected[outcome.offer.local_t0] = &outcome;
  }
  RawTally tally;
  int shown = 0;
  std::set<uint32_t> seen;
  for (const RawPacket& record : raw_records(epoch)) {
    note_check();
    seen.insert(record.t0);
    const auto found = expected.find(record.t0);
    if (found == expected.end()) {
      if (shown++ < 8) FAIL_CHECK("raw record the model does not send: t0=" << record.t0 << " class=" << record.cls);
      continue;
    }
    const model::RawOutcome& outcome = *found->second;
    const model::RawOffer& offer     = outcome.offer;
    const std::array<uint16_t, 16>& heights = offer.heights;
    const bool same_event = record.cls == offer.result.cls && record.ambiguous == offer.result.ambiguous &&
                            record.win == offer.result.win && record.runner_up == offer.result.runner_up &&
                            record.hit == offer.hit && record.heights == heights;
    if (!same_event && shown++ < 8) {
      std::ostringstream differ;
      for (int channel = 0; channel < 16; ++channel) {
        if (record.heights[channel] != heights[channel]) {
          differ << " ch" << channel << " " << record.heights[channel] << "/" << heights[channel];
        }
      }
      FAIL_CHECK("raw record t0=" << record.t0 << " differs from the model's event (record/model): class "
                                  << record.cls << "/" << offer.result.cls << ", scores " << record.win << "/"
                                  << offer.result.win << ", hit 0x" << std::hex << record.hit << "/0x" << offer.hit
                                  << std::dec << ", heights" << differ.str());
    }
    const bool same_anomaly = record.score == offer.anomaly.score && record.anomalous == offer.anomaly.flag;
    if (!same_anomaly && !(excuse && excuse(outcome, &record))) {
      if (shown++ < 8) {
        FAIL_CHECK("anomaly fields of t0=" << record.t0 << ": record score " << int(record.score) << " flag "
                                           << record.anomalous << ", model " << describe(outcome));
      }
    } else if (!same_anomaly) {
      ++tally.excused;
    }
    ++tally.compared;
    (record.anomalous ? tally.flagged : tally.unflagged)++;
  }
  for (const auto& entry : expected) {
    note_check();
    if (seen.count(entry.first)) continue;
    ++tally.missing;
    if (!(excuse && excuse(*entry.second, nullptr)) && shown++ < 8) {
      FAIL_CHECK("raw record the model sends is missing: " << describe(*entry.second));
    }
  }
  std::printf("  raw records: %d compared, %d flagged, %d unflagged, %d missing, %d excused\n", tally.compared,
              tally.flagged, tally.unflagged, tally.missing, tally.excused);
  return tally;
}

// Excuses the one record of the event that a memory error or upset ended at the tick.
Excuse lost_at(uint64_t tick, uint64_t before) {
  return [tick, before](const model::RawOutcome& outcome, const RawPacket* seen) {
    return !seen && outcome.offer.t0 <= tick && outcome.offer.t0 + before >= tick;
  };
}

// Counter differences to the model, with RAW_SENT taken from the records that arrived
// (the model's raw outcomes still hold the event that an error ended).
std::array<int64_t, 64> difference(AnomRun& run) {
  std::array<int64_t, 64> delta{};
  CHECK_GE(model_difference(run.env(), delta), 2);
  int64_t sent = 0;
  for (const HistogramPacket& hist : run.env().histograms(run.env().epoch())) sent += hist.counters[model::kCntRawSent];
  CHECK_EQ(sent, int64_t(raw_records(run.env().epoch()).size()));
  CHECK_EQ(delta[model::kCntRawDropped], 0);
  delta[model::kCntRawSent] = 0;
  return delta;
}

// One event turned into reload pause: RELOAD one higher, one class or AMBIGUOUS lower,
// ANOMALOUS lower by at most one, every other count as the model.
void check_one_reload(AnomRun& run) {
  const auto delta = difference(run);
  CHECK_EQ(delta[model::kCntReload], 1);
  int64_t moved = delta[model::kCntAmbiguous];
  for (int cls = 0; cls < 32; ++cls) {
    moved += delta[cls];
    CHECK_LE(delta[cls], 0);
  }
  CHECK_EQ(moved, -1);
  CHECK_LE(delta[model::kCntAnomalous], 0);
  CHECK_GE(delta[model::kCntAnomalous], -1);
  for (int index = 32; index < 64; ++index) {
    if (index == model::kCntReload || index == model::kCntAmbiguous || index == model::kCntAnomalous) continue;
    if (delta[index] != 0) FAIL_CHECK(counter_name(index) << " differs from the model by " << delta[index]);
  }
}

std::vector<uint32_t> log_arguments(const Epoch& epoch, uint8_t code) {
  std::vector<uint32_t> result;
  for (const LogEntry& entry : entries_with(epoch, code)) result.push_back(entry.argument);
  return result;
}

// Testbench tick of a log entry's mission time
uint64_t entry_tick(const Epoch& epoch, const LogEntry& entry) { return epoch.origin + entry.mtime; }

// The anomaly memory word {bank, row}
MemoryWord anomaly_word(const Probe& probe, int bank, int row) {
  WordMap map(probe);
  MemoryWord word = map.word(model::kMemAnomaly, uint32_t(64 * bank + row),
                             "anomaly bank " + std::to_string(bank) + " row " + std::to_string(row));
  if (resolve(probe, word)) CHECK_EQ(word.width, 209);
  return word;
}

}  // namespace

// ---- Flagged and unflagged events -------------------------------------------------------

// Every event is offered for raw selection, and the token bucket drops some of them.
void flagged_mix(AnomRun& run, const char* label) {
  TopEnv& env = run.env();

  run.bench.periods(4, kSpacing, kDrain);
  drain_and_close(run);
  CHECK_GE(run.bench.compare(), 5);

  const auto outcomes = predict(run);
  uint64_t sent = 0, dropped = 0, flagged = 0;
  for (const model::RawOutcome& outcome : outcomes) {
    sent += outcome.fate == model::RawFate::kSent;
    dropped += outcome.fate == model::RawFate::kDropped;
    flagged += outcome.offer.anomaly.flag;
  }
  std::printf("  model: %zu offers, %llu flagged, %llu sent, %llu dropped\n", outcomes.size(),
              static_cast<unsigned long long>(flagged), static_cast<unsigned long long>(sent),
              static_cast<unsigned long long>(dropped));
  const RawTally tally = compare_records(env.epoch(), outcomes);
  CHECK_GT(tally.flagged, 20);
  CHECK_GT(tally.unflagged, 20);
  CHECK_GT(dropped, 0u);
  CHECK_EQ(uint64_t{env.read(reg::kRawSentTotal)}, sent);
  CHECK_EQ(uint64_t{env.read(reg::kRawDroppedTotal)}, dropped);
  CHECK(entries_with(env.epoch(), kLogAnomMissed).empty());
  run.bench.summary(label);
  env.check_clean();
}

ANOM_CASE(flagged_mix_200k, anom_options(200000), 0.5, {65535, 16}) { flagged_mix(run, "flagged_mix_200k"); }

// A RAW_BURST of 33 lets the bucket hold twice the tokens of the reset value.
ANOM_CASE(flagged_mix_burst_33, anom_options(200000), 0.5, {65535, 33}) { flagged_mix(run, "flagged_mix_burst_33"); }

// ---- Cross-check with onnxruntime -----------------------------------------------------------

// The records' anomaly scores and flags go to a Python script, which rebuilds the
// network as plus-or-minus-one MatMuls with thresholds and a masked XOR count. The
// features come from each record's own heights and hit mask.
TEST_CASE(onnx_cross_check) {
  std::string dump, python, script;
  REQUIRE(plusarg_value("dump", dump));
  REQUIRE(plusarg_value("python", python));
  REQUIRE(plusarg_value("onnx_script", script));
  const BenchOptions options = anom_options(100000, 60000000);
  AnomRun run(options);
  every_event(run);
  REQUIRE(enable(run, 0.4));
  REQUIRE(start(run));
  TopEnv& env = run.env();
  run.bench.periods(3, kSpacing, kDrain);
  drain_and_close(run);
  CHECK_GE(run.bench.compare(), 4);
  const RawTally tally = compare_records(env.epoch(), predict(run));
  CHECK_GT(tally.compared, 40);

  std::ofstream out(dump);
  REQUIRE(out.good());
  out << "network 0 " << int(run.image.params.anom_thresh) << "\n";
  for (int row = 0; row < kAnomRows; ++row) {
    const AnomalyRow& entry = run.image.anomaly[row];
    out << "row " << row << " " << hex128(entry.weights);
    for (uint16_t th : entry.th) out << " " << std::hex << th << std::dec;
    out << "\n";
  }
  int events = 0;
  for (const RawPacket& record : raw_records(env.epoch())) {
    const model::FeatureResult features = model::extract_features(run.image.params, record.hit, record.heights);
    out << "event 0 " << hex128(features.bits) << " " << hex128(model::care_mask(0xFFFF)) << " " << int(record.score)
        << " " << int(record.anomalous) << "\n";
    ++events;
  }
  out.close();
  REQUIRE(events > 0);

  const std::string log     = dump + ".log";
  const std::string command = python + " " + script + " " + dump + " > " + log + " 2>&1";
  const int status          = std::system(command.c_str());
  std::ifstream result(log);
  std::string line;
  bool passed = false;
  while (std::getline(result, line)) {
    std::printf("  %s\n", line.c_str());
    if (line.rfind("PASS onnx_anomaly_0", 0) == 0) passed = true;
  }
  CHECK_EQ(status, 0);
  CHECK(passed);
  env.check_clean();
}

// ---- Events that end early while their anomaly pass runs -------------------------------------

// Two bits of network row 40 of bank 0 flipped in the tick its row 0 is read, so the
// event reads the row uncorrectable 40 ticks later while its anomaly pass is at row 40.
ANOM_CASE(a1_ue_network_row, anom_options(20000)) {
  REQUIRE(attach_names(run));
  TopEnv& env = run.env();
  RamPort netmem;
  REQUIRE(netmem.resolve(run.probe, "u_bnn\\.u_netmem\\."));
  WordMap map(run.probe);
  MemoryWord word = map.word(model::kMemNetwork, 40, "network bank 0 row 40");
  ReloadWatch reloads;
  REQUIRE(reloads.attach(env, run.probe));
  REQUIRE(resolve(run.probe, word));

  const uint64_t armed = env.now() + kWarmup;
  uint64_t planted     = 0;
  env.add_hook([&](uint64_t tick) {
    if (planted || tick < armed || netmem.read(run.probe) != 0) return;
    if (upset(run.probe, word, true)) planted = tick;
  });
  run.bench.periods(3, kLongSpacing, kDrain);
  drain_and_close(run);
  REQUIRE(planted != 0);

  const auto ue = log_arguments(env.epoch(), reg::kLogWeightUe);
  CHECK_EQ(ue.size(), 1u);
  if (!ue.empty()) CHECK_EQ(ue[0], 40u);
  CHECK(entries_with(env.epoch(), kLogAnomMissed).empty());
  check_one_reload(run);

  const RawTally tally = compare_records(env.epoch(), predict(run), lost_at(planted, 3000));
  CHECK_EQ(tally.missing, 1);
  CHECK_GT(tally.flagged, 5);
  CHECK_EQ(reloads.requests.size(), 1u);
  if (!reloads.requests.empty()) CHECK_EQ(reloads.requests[0].region, 1 + 40 / kRegionRows);
  CHECK(unchanged(run.probe, word));
  env.check_clean();
}

// A finish entry of the classifier waits for an argmax result that never matches, so
// the event ends by the 256-tick time-out after its anomaly result was held or taken.
ANOM_CASE(classifier_event_ends_early, anom_options(20000)) {
  REQUIRE(attach_names(run));
  TopEnv& env = run.env();
  vpiHandle flag  = signal(run.probe, "\\.u_bnn\\.u_seq\\.finish_event_reg$");
  vpiHandle valid = signal(run.probe, "\\.u_bnn\\.u_seq\\.finish_valid_reg$");
  REQUIRE(flag && valid);

  env.run(kWarmup);
  REQUIRE(env.run_until([&] { return run.probe.get(valid) == 1; }, 50000));
  const uint64_t upset_tick = env.now();
  CHECK(run.probe.flip_bit(flag, 0));
  run.bench.periods(2, kSpacing, kDrain);
  drain_and_close(run);

  check_one_reload(run);
  CHECK_EQ(recoveries_of(env.epoch(), 4).size(), 1u);
  CHECK(entries_with(env.epoch(), kLogAnomMissed).empty());
  const RawTally tally = compare_records(env.epoch(), predict(run), lost_at(upset_tick, 3000));
  CHECK_EQ(tally.missing, 1);
  env.check_clean();
}

// Upsets of the anomaly unit's own registers. The link checker sees the upset result on
// purpose, so assertions are off while it passes. A record in the window after the upset
// may lose its flag (score and flag 0, ANOM_MISSED logged), every other record equals
// the model.
void upset_case(AnomRun& run, const char* pattern, int bit, bool during_pass) {
  REQUIRE(attach_names(run));
  TopEnv& env = run.env();
  std::string name;
  vpiHandle target = signal(run.probe, pattern, &name);
  REQUIRE(target != nullptr);
  RamPort anommem;
  REQUIRE(anommem.resolve(run.probe, "u_anom\\."));
  std::printf("  upset of %s bit %d\n", name.c_str(), bit);

  env.run(kWarmup);
  if (during_pass) {
    REQUIRE(env.run_until([&] { return anommem.read(run.probe) == 10; }, 50000));
  } else {
    env.generator().pause(env.now(), env.now() + 4000);
    env.run(2000);
  }
  const uint64_t upset_tick = env.now();
  env.context().assertOn(false);
  CHECK(run.probe.flip_bit(target, bit));
  env.run(kUpsetWindow);
  env.context().assertOn(true);
  run.bench.periods(3, kSpacing, kDrain);
  drain_and_close(run);

  Epoch& epoch = env.epoch();
  const auto missed = entries_with(epoch, kLogAnomMissed);
  for (const LogEntry& entry : missed) {
    const uint64_t tick = entry_tick(epoch, entry);
    if (tick < upset_tick || tick > upset_tick + kUpsetWindow) {
      FAIL_CHECK("ANOM_MISSED at tick " << tick << " outside the upset window");
    }
  }
  std::printf("  %zu ANOM_MISSED entries\n", missed.size());
  const auto delta = difference(run);
  for (int index = 0; index < 64; ++index) {
    if (index == model::kCntAnomalous) continue;
    if (delta[index] != 0) FAIL_CHECK(counter_name(index) << " differs from the model by " << delta[index]);
  }
  CHECK_LE(delta[model::kCntAnomalous], 0);
  CHECK_GE(delta[model::kCntAnomalous], -int64_t(missed.size()));
  compare_records(epoch, predict(run), [&](const model::RawOutcome& outcome, const RawPacket* seen) {
    const uint64_t t0 = outcome.offer.t0;
    return seen && seen->score == 0 && !seen->anomalous && t0 + 400 >= upset_tick && t0 <= upset_tick + kUpsetWindow;
  });
  env.check_clean();
}

// A result valid set with nothing held offers the last result again, which names no
// waiting event, so the classifier takes it and drops it.
ANOM_CASE(a1_upset_result_valid, anom_options(20000)) { upset_case(run, "u_anom\\.u_results\\.valid_reg$", 0, false); }

// The pass number moved by four names no waiting event, so the classifier takes the
// result and drops it, and the event is counted without the flag.
ANOM_CASE(a1_upset_pass_number, anom_options(20000)) { upset_case(run, "u_anom\\.u_seq\\.pass_reg$", 2, true); }

// ---- Rails off for good -----------------------------------------------------------------

namespace {

constexpr std::array<uint16_t, 4> kRailMask{0x003F, 0x0FC0, 0x3000, 0xC000};

// Rail settings from the first tick after reset, with RAIL_CHMASK at its reset values.
void reset_with_rails(AnomRun& run) {
  TopEnv& env = run.env();
  load_flash(run);
  env.reset();
  std::vector<int> ids;
  ids.push_back(env.axil().write(reg::kChanEn, 0xFFFF, 0xF, true));
  ids.push_back(env.axil().write(reg::kPeriodLen, 1));
  ids.push_back(env.axil().write(reg::kCtrl, reg::kCtrlLogEn));
  for (int rail = 0; rail < 4; ++rail) ids.push_back(env.axil().write(reg::kRailOnStep0 + 4 * rail, 600));
  ids.push_back(env.axil().write(reg::kRailHoldoff, 1));
  ids.push_back(env.axil().write(reg::kRailEn, 0xF));
  env.run_until([&] { return env.axil().idle(); }, 8000);
  for (int id : ids) CHECK_EQ(int(env.axil().result(id).resp), int(kRespOkay));
}

bool rail_state_is(TopEnv& env, int rail, uint32_t state, uint64_t limit) {
  const uint64_t end = env.now() + limit;
  while (env.now() < end) {
    if (((env.read(reg::kRailStatus) >> (4 * rail)) & 7) == state) return true;
    env.run(512);
  }
  return false;
}

}  // namespace

// Three latch-ups of rail 0 and then of rail 1 turn each off for good. The care mask
// leaves out the energy sums and hit bits of the masked channels, so the records after
// each rail went off still equal the model. Rails 0 and 1 power every channel of F1 and
// F2, so any two inner layers classify in this image.
TEST_CASE(a2_rails_off) {
  const BenchOptions options = anom_options(50000, 120000000);
  AnomRun run(options);
  every_event(run);
  for (int pattern = 0; pattern < kNumPatterns; ++pattern) {
    const bool anti = pattern & 0x30;
    run.image.params.rule[pattern] = anti && (pattern & 0x0F) ? 2 : !anti && __builtin_popcount(pattern) >= 2 ? 1 : 0;
  }
  REQUIRE(enable(run, 0.3));
  run.bench.check_mask = false;
  TopEnv& env = run.env();
  reset_with_rails(run);
  REQUIRE(run.bench.boot(false));
  boot_done(run);
  start_telemetry(run);
  REQUIRE(rail_state_is(env, 0, 3, 120000));
  REQUIRE(rail_state_is(env, 1, 3, 120000));

  // The ingress and the feature unit mask a rail's channels from the second tick after
  // LATCHUP_MASK rises, which is the tick rail_en falls.
  uint16_t mask  = 0xFFFF;
  uint8_t  last  = env.outputs().rail_en;
  std::array<int, 4> falls{};
  std::array<uint64_t, 2> dead{};
  env.add_hook([&](uint64_t tick) {
    const uint8_t now = env.outputs().rail_en;
    for (int rail = 0; rail < 2; ++rail) {
      if (((last >> rail) & 1) && !((now >> rail) & 1) && ++falls[rail] == 3) {
        mask = static_cast<uint16_t>(mask & ~kRailMask[rail]);
        env.epoch().model->set_enable(tick + 3, mask);
        dead[rail] = tick + 3;
      }
    }
    last = now;
  });

  run.bench.periods(1, kLongSpacing, 4000);
  for (int rail = 0; rail < 2; ++rail) {
    for (int trip = 0; trip < 3; ++trip) {
      REQUIRE(rail_state_is(env, rail, 3, 200000));
      const int index = env.sense().inject_latchup(rail, env.now() + 4000, 800.0);
      REQUIRE(env.run_until([&] { return env.sense().latchup(index).done; }, 20000));
    }
    REQUIRE(rail_state_is(env, rail, 5, 20000));
    CHECK(env.read(reg::kLatchupMask) & kRailMask[rail]);
    run.bench.periods(2, kLongSpacing, 4000);
  }
  drain_and_close(run);
  REQUIRE(dead[0] != 0 && dead[1] != 0);
  CHECK_EQ(env.read(reg::kLatchupMask), uint32_t(kRailMask[0] | kRailMask[1]));
  CHECK_GE(run.bench.compare(), 6);

  // Without the care mask the same events would score on the dead channels' bits.
  const auto outcomes = predict(run);
  int after = 0, flagged = 0, flagged_uncared = 0;
  for (const model::RawOutcome& outcome : outcomes) {
    if (outcome.offer.t0 < dead[0] + 2000) continue;
    note_check();
    if (outcome.offer.hit & kRailMask[0]) FAIL_CHECK("model event t0=" << outcome.offer.t0 << " hits a dead channel");
    ++after;
    flagged += outcome.offer.anomaly.flag;
    flagged_uncared += model::anomaly_pass(run.image, outcome.offer.features.bits, model::care_mask(0xFFFF)).flag;
  }
  std::printf("  %d events after rail 0 went off: %d flagged, %d without the care mask\n", after, flagged,
              flagged_uncared);
  CHECK_GT(after, 30);
  CHECK_GT(flagged_uncared, flagged);
  const RawTally tally = compare_records(env.epoch(), outcomes);
  CHECK_GT(tally.compared, 100);
  env.check_clean();
}

// ---- Raw selection of flagged events -------------------------------------------------------

// Class prescale 1 for even classes and 0 for odd ones, with Fe-like particles through
// the four inner layers every 2,000 ticks. An odd-class record can only come from the
// ANOMALY count, and the token bucket is tested once per event.
void prescale_case(uint16_t anomaly_prescale) {
  const BenchOptions options = anom_options(30000);
  AnomRun run(options);
  for (int cls = 0; cls < 32; ++cls) run.image.params.prescale[cls] = cls % 2 ? 0 : 1;
  run.image.params.token_bucket  = 1;
  run.image.params.anom_prescale = anomaly_prescale;
  run.settings                   = {15000, 4};
  REQUIRE(enable(run, 0.5));
  REQUIRE(start(run));
  TopEnv& env = run.env();

  std::vector<int> inner;
  for (int channel = 0; channel < 16; ++channel) {
    if (model::channel_layer(channel) < 4) inner.push_back(channel);
  }
  for (uint64_t tick = env.now() + 2000; tick < env.now() + 4 * kLongSpacing; tick += 2000) {
    std::array<double, 16> amplitudes{};
    std::array<double, 16> delays{};
    for (int channel : inner) {
      amplitudes[channel] = 9000.0;
      delays[channel]     = static_cast<double>((channel % 4 - int(tick % 4) + 4) % 4) - 0.5;
    }
    env.generator().add_particle(static_cast<double>(tick), amplitudes, delays, 0.1);
  }
  run.bench.periods(4, kLongSpacing, 30000);
  drain_and_close(run);
  CHECK_GE(run.bench.compare(), 5);

  // The ANOMALY count selects the first flagged event and then one in every N.
  const auto outcomes = predict(run);
  uint64_t sent = 0, dropped = 0, odd_flagged = 0, odd_sent = 0, flagged = 0, anomaly_picks = 0;
  for (const model::RawOutcome& outcome : outcomes) {
    sent += outcome.fate == model::RawFate::kSent;
    dropped += outcome.fate == model::RawFate::kDropped;
    const bool odd = !outcome.offer.result.ambiguous && outcome.offer.result.cls % 2;
    odd_flagged += odd && outcome.offer.anomaly.flag;
    odd_sent += odd && outcome.fate == model::RawFate::kSent;
    if (outcome.offer.anomaly.flag && anomaly_prescale) anomaly_picks += flagged++ % anomaly_prescale == 0;
  }
  std::printf("  model: %zu offers, %llu sent, %llu dropped, %llu picked by the ANOMALY count, odd classes %llu "
              "flagged and %llu sent\n", outcomes.size(), static_cast<unsigned long long>(sent),
              static_cast<unsigned long long>(dropped), static_cast<unsigned long long>(anomaly_picks),
              static_cast<unsigned long long>(odd_flagged), static_cast<unsigned long long>(odd_sent));
  CHECK_GE(odd_flagged, 4u);
  CHECK_GT(dropped, 0u);
  if (anomaly_prescale == 0) CHECK_EQ(odd_sent, 0u);
  if (anomaly_prescale != 0) CHECK_GE(anomaly_picks, 3u);
  compare_records(env.epoch(), outcomes);
  int odd_records = 0;
  for (const RawPacket& record : raw_records(env.epoch())) {
    if (record.ambiguous || record.cls % 2 == 0) continue;
    ++odd_records;
    if (!record.anomalous) FAIL_CHECK("odd-class record t0=" << record.t0 << " without the flag");
  }
  CHECK_EQ(uint64_t(odd_records), odd_sent);
  CHECK_EQ(uint64_t{env.read(reg::kRawSentTotal)}, sent);
  CHECK_EQ(uint64_t{env.read(reg::kRawDroppedTotal)}, dropped);
  env.check_clean();
}

TEST_CASE(a3_prescale_8) { prescale_case(8); }

TEST_CASE(a3_prescale_0) { prescale_case(0); }

// ---- Uncorrectable anomaly word in a pass ---------------------------------------------------

// Two bits of anomaly row 20 of bank 0 flipped when the pass reads its row 0: the event
// ends as RELOAD, the bank pauses before its next event starts and region 20 alone is
// reloaded.
ANOM_CASE(a4_ue_anomaly_row, anom_options(20000)) {
  REQUIRE(attach_names(run));
  TopEnv& env = run.env();
  RamPort anommem, netmem;
  REQUIRE(anommem.resolve(run.probe, "u_anom\\."));
  REQUIRE(netmem.resolve(run.probe, "u_bnn\\.u_netmem\\."));
  ReloadWatch reloads;
  REQUIRE(reloads.attach(env, run.probe));
  MemoryWord word = anomaly_word(run.probe, 0, 20);
  REQUIRE(word.handle != nullptr);

  const uint64_t armed = env.now() + kWarmup;
  uint64_t planted = 0, failed_read = 0;
  std::vector<uint64_t> row0_reads;
  env.add_hook([&](uint64_t tick) {
    const int anomaly = anommem.read(run.probe);
    if (planted && !failed_read && anomaly == 20) failed_read = tick;
    if (!planted && tick >= armed && anomaly == 0 && upset(run.probe, word, true)) planted = tick;
    if (netmem.read(run.probe) == 0) row0_reads.push_back(tick);
  });
  run.bench.periods(3, kSpacing, kDrain);
  drain_and_close(run);
  REQUIRE(planted != 0);
  REQUIRE(failed_read != 0);

  const auto ue = log_arguments(env.epoch(), reg::kLogWeightUe);
  CHECK_EQ(ue.size(), 1u);
  if (!ue.empty()) CHECK_EQ(ue[0], kWeightUeAnomaly | 20u);
  CHECK_EQ(reloads.requests.size(), 1u);
  if (!reloads.requests.empty()) {
    CHECK_EQ(reloads.requests[0].bank, 0);
    CHECK_EQ(reloads.requests[0].region, kAnomFirstRegion + 20 / 8);
    CHECK_LE(reloads.requests[0].tick, failed_read + 200);
    REQUIRE(!reloads.done.empty());
    const uint64_t done = reloads.done.front();
    for (uint64_t tick : row0_reads) {
      if (tick > failed_read + 8 && tick <= done) FAIL_CHECK("bank 0 row 0 read at tick " << tick << " while paused");
    }
    const auto next = std::upper_bound(row0_reads.begin(), row0_reads.end(), failed_read);
    CHECK(next == row0_reads.end() || *next > done);
  }
  CHECK(entries_with(env.epoch(), kLogAnomMissed).empty());
  check_one_reload(run);
  const RawTally tally = compare_records(env.epoch(), predict(run), lost_at(planted, 3000));
  CHECK_EQ(tally.missing, 1);
  CHECK(unchanged(run.probe, word));
  env.check_clean();
}

// ---- Memory errors found by the scrub ------------------------------------------------------

// With the particles paused, two bits of anomaly row 45 of bank 0 are flipped. The scrub
// finds the row, logs it and counts it once, the region is reloaded, and the records
// after the pause equal the model.
ANOM_CASE(scrub_ue_anomaly_word, anom_options(20000)) {
  REQUIRE(attach_names(run));
  TopEnv& env = run.env();
  ReloadWatch reloads;
  REQUIRE(reloads.attach(env, run.probe));
  CHECK(env.write_ok(reg::kScrubPeriod, 1));
  MemoryWord word = anomaly_word(run.probe, 0, 45);
  REQUIRE(word.handle != nullptr);
  const uint32_t before = env.read(reg::kMemErr10);

  env.run(kWarmup);
  const uint64_t quiet = env.now();
  env.generator().pause(quiet, quiet + 3 * model::kScrubPeriodUnit);
  env.run(3000);
  REQUIRE(upset(run.probe, word, true));
  REQUIRE(env.run_until([&] { return !reloads.done.empty(); }, 2 * model::kScrubPeriodUnit + 20000));
  env.run(model::kScrubPeriodUnit);
  run.bench.periods(2, kSpacing, kDrain);
  drain_and_close(run);

  const auto scrub_ue = log_arguments(env.epoch(), reg::kLogScrubUe);
  int found = 0;
  for (uint32_t argument : scrub_ue) found += (argument & 0xF) == uint32_t(model::kMemAnomaly) && (argument >> 4) == 45u;
  CHECK_EQ(found, 1);
  CHECK(log_arguments(env.epoch(), reg::kLogWeightUe).empty());
  const uint32_t after = env.read(reg::kMemErr10);
  CHECK_EQ((after >> 16) - (before >> 16), 1u);
  CHECK_EQ(after & 0xFFFF, before & 0xFFFF);
  CHECK_EQ(reloads.requests.size(), 1u);
  if (!reloads.requests.empty()) {
    CHECK_EQ(reloads.requests[0].bank, 0);
    CHECK_EQ(reloads.requests[0].region, kAnomFirstRegion + 45 / 8);
  }
  CHECK(unchanged(run.probe, word));
  CHECK_GE(run.bench.compare(), 3);
  compare_records(env.epoch(), predict(run));
  env.check_clean();
}

// One bit of anomaly row 5 of bank 0, read by every pass: the first read corrects it,
// MEM_ERR10 and SCRUB_STATUS count it once, the row is written back, and no record
// changes.
ANOM_CASE(corrected_anomaly_word, anom_options(20000)) {
  REQUIRE(attach_names(run));
  TopEnv& env = run.env();
  CHECK(env.write_ok(reg::kScrubPeriod, 1));
  MemoryWord word = anomaly_word(run.probe, 0, 5);
  REQUIRE(word.handle != nullptr);
  const uint32_t before        = env.read(reg::kMemErr10);
  const uint32_t status_before = env.read(reg::kScrubStatus);

  env.run(kWarmup);
  REQUIRE(upset(run.probe, word, false));
  run.bench.periods(3, kSpacing, kDrain);
  env.run(2 * model::kScrubPeriodUnit);
  drain_and_close(run);

  const uint32_t after = env.read(reg::kMemErr10);
  CHECK_EQ((after & 0xFFFF) - (before & 0xFFFF), 1u);
  CHECK_EQ(after >> 16, before >> 16);
  CHECK_EQ((env.read(reg::kScrubStatus) & 0xFFFF) - (status_before & 0xFFFF), 1u);
  CHECK(unchanged(run.probe, word));
  CHECK(log_arguments(env.epoch(), reg::kLogWeightUe).empty());
  CHECK_GE(run.bench.compare(), 4);
  compare_records(env.epoch(), predict(run));
  env.check_clean();
}

// ---- ANOM_ENABLE clear ---------------------------------------------------------------------

// No anomaly row is read, so SEL_ANOMALY holds while events run, and every record has
// score and flag 0. At the reset scrub period no scrub pass falls in the window.
TEST_CASE(anom_enable_clear) {
  const BenchOptions options = anom_options(100000);
  AnomRun run(options);
  every_event(run);
  enable_anomaly(run.image, run.network, 0);
  run.image.params.anom_enable = false;
  REQUIRE(start(run, false));
  TopEnv& env = run.env();
  env.run(2000);
  const uint32_t selects = env.read(reg::kSelAnomaly);
  const uint32_t passes  = env.read(reg::kScrubPasses);
  env.start_stimulus();
  run.bench.periods(3, kSpacing, kDrain);
  drain_and_close(run);
  CHECK_EQ(env.read(reg::kSelAnomaly), selects);
  CHECK_EQ(env.read(reg::kScrubPasses), passes);
  std::printf("  ACT_ANOM %u, SEL_ANOMALY %u\n", env.read(reg::kActAnom), selects);

  CHECK_GE(run.bench.compare(), 4);
  const RawTally tally = compare_records(env.epoch(), predict(run));
  CHECK_EQ(tally.flagged, 0);
  CHECK_GT(tally.compared, 30);
  for (const RawPacket& record : raw_records(env.epoch())) {
    if (record.score != 0) FAIL_CHECK("record t0=" << record.t0 << " has score " << int(record.score));
  }
  for (const HistogramPacket& hist : env.histograms(env.epoch())) CHECK_EQ(hist.counters[model::kCntAnomalous], 0u);
  env.check_clean();
}

// ---- Swap between images with different anomaly networks ----------------------------------

// Image A in bank 0, then an image with another anomaly network and threshold staged and
// swapped in at a boundary. Each event is scored by the network of its period, so the
// split falls exactly at the boundary.
TEST_CASE(swap_anomaly_networks) {
  const BenchOptions options = anom_options(100000);
  AnomRun run(options);
  every_event(run);
  REQUIRE(enable(run, 0.5));
  run.swapping       = true;
  run.staged         = run.image;
  run.staged.version = kStagedVersion;
  REQUIRE(tune_threshold(run.staged, tied_network(rng()), run.generator, 0.3));
  CHECK_NE(run.staged.params.anom_thresh, run.image.params.anom_thresh);
  REQUIRE(start(run));
  TopEnv& env = run.env();
  env.epoch().image_slots[uint32_t(kSourceA) << 16 | kStagedVersion] = 1;
  run.bench.periods(1, kSpacing, 2000);

  env.flash().load(kImageAAddress, build_image(run.staged));
  REQUIRE(env.write(reg::kCommand, reg::kCmdReboot) == kRespOkay);
  bool pending = false;
  for (int poll = 0; poll < 400 && !pending; ++poll) {
    env.run(2048);
    pending = (env.read(reg::kStatus) & (reg::kStatusSwapPending | reg::kStatusCfgBusy)) == reg::kStatusSwapPending;
  }
  REQUIRE(pending);
  const uint32_t swap_period = env.read(reg::kPeriodNum) + 1;
  run.bank_of = [swap_period](uint32_t period) { return period >= swap_period ? 1 : 0; };
  const uint64_t edge = env.now() + 1000;
  env.pps_at(edge);
  env.run(edge + 8 - env.now());
  CHECK(env.read(reg::kStatus) & reg::kStatusBank);
  const uint64_t boundary = edge + 4;
  env.run(kSpacing);
  run.bench.periods(2, kSpacing, kDrain);
  drain_and_close(run);
  CHECK_GE(run.bench.compare(), 4);

  // Events of the periods on either side of the boundary that the two networks flag
  // differently
  const auto outcomes = predict(run);
  std::array<int, 2> near{}, disagree{};
  const Bits care = model::care_mask(0xFFFF);
  for (const model::RawOutcome& outcome : outcomes) {
    const uint64_t t0 = outcome.offer.t0;
    if (t0 + kSpacing < boundary || t0 >= boundary + kSpacing) continue;
    const int side = t0 >= boundary;
    ++near[side];
    const bool flag_a = model::anomaly_pass(run.image, outcome.offer.features.bits, care).flag;
    const bool flag_s = model::anomaly_pass(run.staged, outcome.offer.features.bits, care).flag;
    disagree[side] += flag_a != flag_s;
  }
  std::printf("  events before and after the boundary: %d and %d, flagged differently by the networks: %d and %d\n",
              near[0], near[1], disagree[0], disagree[1]);
  CHECK_GT(disagree[0], 2);
  CHECK_GT(disagree[1], 2);
  compare_records(env.epoch(), outcomes);
  for (const RawPacket& record : raw_records(env.epoch())) {
    const bool after = env.epoch().bench_tick(record.t0, env.now()) >= boundary;
    CHECK_EQ(record.version, after ? kStagedVersion : run.image.version);
  }
  env.check_clean();
}

// ---- Reset in the middle of an anomaly pass --------------------------------------------------

// A reset while the pass reads row 30. The next epoch starts from pass number 0 and its
// records and counts equal a fresh model.
TEST_CASE(reset_mid_anomaly_pass) {
  const BenchOptions options = anom_options(50000);
  AnomRun run(options);
  every_event(run);
  REQUIRE(enable(run, 0.5));
  REQUIRE(start(run));
  REQUIRE(attach_names(run));
  TopEnv& env = run.env();
  RamPort anommem;
  REQUIRE(anommem.resolve(run.probe, "u_anom\\."));
  env.run(kWarmup);
  REQUIRE(env.run_until([&] { return anommem.read(run.probe) == 30; }, 50000));

  REQUIRE(start(run));
  run.bench.periods(3, kSpacing, kDrain);
  drain_and_close(run);
  CHECK_EQ(env.epochs().size(), 2u);
  CHECK_GE(run.bench.compare(), 4);
  const RawTally tally = compare_records(env.epoch(), predict(run));
  CHECK_GT(tally.flagged, 5);
  CHECK(entries_with(env.epoch(), kLogAnomMissed).empty());
  env.check_clean();
}

// ---- Timing -------------------------------------------------------------------------------

// Lone events give the transfer from the feature link to m_cls and the anomaly pass from
// its start to its result. A burst at 500,000 events/s gives the row 0 spacing of
// back-to-back passes.
TEST_CASE(measure_anom_timing) {
  const BenchOptions options = anom_options(500);
  AnomRun run(options);
  every_event(run);
  GeneratorConfig tuning = run.generator;
  tuning.rate = 50000;
  REQUIRE(tune_threshold(run.image, run.network, tuning, 0.5));
  REQUIRE(start(run));
  REQUIRE(attach_names(run));
  TopEnv& env = run.env();
  const Probe& probe = run.probe;
  vpiHandle feat_valid   = signal(probe, "^brn_top\\.u_bnn\\.s_feat_valid$");
  vpiHandle feat_ready   = signal(probe, "^brn_top\\.u_bnn\\.s_feat_ready$");
  vpiHandle cls_valid    = signal(probe, "^brn_top\\.u_bnn\\.m_cls_valid$");
  vpiHandle cls_ready    = signal(probe, "^brn_top\\.u_bnn\\.m_cls_ready$");
  vpiHandle start_valid  = signal(probe, "^brn_top\\.anom_start_valid$");
  vpiHandle start_ready  = signal(probe, "^brn_top\\.anom_start_ready$");
  vpiHandle result_valid = signal(probe, "^brn_top\\.anom_result_valid$");
  RamPort netmem;
  REQUIRE(netmem.resolve(probe, "u_bnn\\.u_netmem\\."));
  REQUIRE(feat_valid && feat_ready && cls_valid && cls_ready && start_valid && start_ready && result_valid);

  std::vector<uint64_t> feat, cls, starts, results, row0;
  bool result_before = false;
  env.add_hook([&](uint64_t tick) {
    if (probe.get(feat_valid) && probe.get(feat_ready)) feat.push_back(tick);
    if (probe.get(cls_valid) && probe.get(cls_ready)) cls.push_back(tick);
    if (probe.get(start_valid) && probe.get(start_ready)) starts.push_back(tick);
    const bool result = probe.get(result_valid);
    if (result && !result_before) results.push_back(tick);
    result_before = result;
    const int address = netmem.read(probe);
    if (address >= 0 && address % 256 == 0) row0.push_back(tick);
  });

  // Lone events, 4,000 ticks apart
  for (int index = 0; index < 12; ++index) sharp_particle(env.generator(), env.now() + 2000 + 4000 * index, {0, 4, 8, 12});
  env.run(12 * 4000 + 5000);
  // Each transfer is paired with the first one after it on the other side.
  auto gaps = [](const std::vector<uint64_t>& from, const std::vector<uint64_t>& to, uint64_t limit) {
    std::vector<int> result;
    for (uint64_t tick : from) {
      const auto next = std::upper_bound(to.begin(), to.end(), tick);
      if (next != to.end() && *next - tick <= limit) result.push_back(static_cast<int>(*next - tick));
    }
    return result;
  };
  // Only events with no other transfer on the feature link within 1,000 ticks are lone.
  std::vector<uint64_t> lone_feat;
  for (std::size_t index = 0; index < feat.size(); ++index) {
    const bool alone_before = index == 0 || feat[index] - feat[index - 1] > 1000;
    const bool alone_after  = index + 1 == feat.size() || feat[index + 1] - feat[index] > 1000;
    if (alone_before && alone_after) lone_feat.push_back(feat[index]);
  }
  const auto transfers = gaps(lone_feat, cls, 1000);
  const auto pass_gaps = gaps(starts, results, 1000);
  CHECK_EQ(transfers.size(), lone_feat.size());
  CHECK_EQ(pass_gaps.size(), starts.size());
  REQUIRE(transfers.size() >= 8 && pass_gaps.size() >= 8);
  const std::size_t lone   = transfers.size();
  const std::size_t passes = pass_gaps.size();
  const int transfer_min = *std::min_element(transfers.begin(), transfers.end());
  const int transfer_max = *std::max_element(transfers.begin(), transfers.end());
  const int pass_min     = *std::min_element(pass_gaps.begin(), pass_gaps.end());
  const int pass_max     = *std::max_element(pass_gaps.begin(), pass_gaps.end());
  std::printf("TARGET anom_timing lone transfer to m_cls: %d to %d ticks over %zu events, expected %d\n", transfer_min,
              transfer_max, lone, kLoneTransfer);
  std::printf("TARGET anom_timing anomaly pass start to result: %d to %d ticks over %zu passes, about %d, "
              "at most %d\n", pass_min, pass_max, passes, kResultTick, kPassTicks);
  CHECK_EQ(transfer_min, kLoneTransfer);
  CHECK_EQ(transfer_max, kLoneTransfer);
  CHECK_EQ(pass_min, kResultTick);
  CHECK_LE(pass_max, kPassTicks);

  // Back-to-back passes: a burst of events 40 ticks apart on six pairs of F1 and F2
  // channels, so that the queue stays full
  RamPort anommem;
  REQUIRE(anommem.resolve(probe, "u_anom\\."));
  std::vector<uint64_t> anomaly_first, anomaly_last;
  env.add_hook([&](uint64_t tick) {
    const int address = anommem.read(probe);
    if (address >= 0 && address % 64 == 0) anomaly_first.push_back(tick);
    if (address >= 0 && address % 64 == 63 && anomaly_first.size() > anomaly_last.size()) anomaly_last.push_back(tick);
  });
  const std::size_t row0_before = row0.size();
  const uint64_t burst = env.now() + 1000;
  for (int index = 0; index < 200; ++index) {
    sharp_particle(env.generator(), burst + 40 * uint64_t(index), {index % 6, 6 + index % 6});
  }
  env.run(8000 + 16000);
  std::map<uint64_t, int> spacing;
  for (std::size_t index = row0_before + 1; index < row0.size(); ++index) ++spacing[row0[index] - row0[index - 1]];
  REQUIRE(!spacing.empty());
  const uint64_t closest = spacing.begin()->first;
  const int back_to_back = spacing.count(kPassTicks) ? spacing[kPassTicks] : 0;

  // The result is offered 7 ticks after decoder row 31 is read, and row 0 is read in the
  // tick after the start.
  int loaded_max = 0;
  for (std::size_t index = 0; index < anomaly_last.size(); ++index) {
    loaded_max = std::max(loaded_max, static_cast<int>(anomaly_last[index] - anomaly_first[index]) + 8);
  }
  std::printf("TARGET anom_timing row 0 to row 0: closest %llu ticks, %d pairs at %d (%.0f events/s at 64 MHz)\n",
              static_cast<unsigned long long>(closest), back_to_back, kPassTicks, 64e6 / double(closest));
  std::printf("TARGET anom_timing anomaly pass under load: at most %d ticks over %zu passes\n", loaded_max,
              anomaly_last.size());
  CHECK_EQ(closest, uint64_t(kPassTicks));
  CHECK_GT(back_to_back, 50);
  CHECK_GT(anomaly_last.size(), 50u);
  CHECK_LE(loaded_max, kPassTicks);
  env.check_clean();
}

// ---- Raw selection by the ANOMALY count alone ------------------------------------------------

namespace {

// Raw selection of the same offers with the ANOMALY prescale at 0, which is the
// selection of the class and ambiguous counts alone. Those counts advance by the event
// only, so each event meets them as in the full run.
std::vector<bool> class_selection(const AnomRun& run, const std::vector<model::RawOutcome>& outcomes) {
  std::vector<model::RawOffer> offers;
  for (const model::RawOutcome& outcome : outcomes) offers.push_back(outcome.offer);
  std::array<ImageParams, 2> params{run.image.params, run.staged.params};
  for (ImageParams& bank : params) bank.anom_prescale = 0;
  model::RawSampler sampler(run.settings);
  const auto alone = sampler.run(offers, [&params](int bank) -> const ImageParams& { return params[bank ? 1 : 0]; });
  std::vector<bool> selected;
  for (const model::RawOutcome& outcome : alone) selected.push_back(outcome.fate != model::RawFate::kNotSelected);
  return selected;
}

}  // namespace

// Random events at 150,000 events/s, about half flagged, with prescale 16 for every
// class and for ambiguous events, so most flagged events reach the raw stream only
// through the ANOMALY count. The bucket refills a token every 1,600 ticks and holds 4.
void anomaly_count_case(uint16_t anomaly_prescale, uint64_t least_alone) {
  const BenchOptions options = anom_options(150000);
  AnomRun run(options);
  run.image.params.prescale.fill(16);
  run.image.params.token_bucket  = 16;
  run.image.params.anom_prescale = anomaly_prescale;
  run.settings                   = {40000, 4};
  REQUIRE(enable(run, 0.5));
  REQUIRE(start(run));
  TopEnv& env = run.env();

  run.bench.periods(4, kSpacing, kDrain);
  drain_and_close(run);
  CHECK_GE(run.bench.compare(), 5);

  // Selection of each offer with and without the ANOMALY count
  const auto outcomes = predict(run);
  const auto by_class = class_selection(run, outcomes);
  REQUIRE(by_class.size() == outcomes.size());
  uint64_t flagged = 0, sent = 0, dropped = 0, alone = 0, alone_sent = 0, passed_over = 0;
  std::set<uint32_t> alone_t0;
  for (std::size_t index = 0; index < outcomes.size(); ++index) {
    const model::RawOutcome& outcome = outcomes[index];
    const bool selected = outcome.fate != model::RawFate::kNotSelected;
    flagged += outcome.offer.anomaly.flag;
    sent += outcome.fate == model::RawFate::kSent;
    dropped += outcome.fate == model::RawFate::kDropped;
    passed_over += outcome.offer.anomaly.flag && !selected;
    if (!selected || by_class[index]) continue;
    ++alone;
    if (outcome.fate == model::RawFate::kSent) {
      ++alone_sent;
      alone_t0.insert(outcome.offer.local_t0);
    }
  }
  std::printf("  model: %zu offers, %llu flagged, %llu sent, %llu dropped, %llu selected by the ANOMALY count "
              "alone (%llu sent), %llu flagged and not selected\n", outcomes.size(),
              static_cast<unsigned long long>(flagged), static_cast<unsigned long long>(sent),
              static_cast<unsigned long long>(dropped), static_cast<unsigned long long>(alone),
              static_cast<unsigned long long>(alone_sent), static_cast<unsigned long long>(passed_over));
  CHECK_GE(alone_sent, least_alone);
  if (anomaly_prescale > 1) CHECK_GE(passed_over, 3u);

  // Records of events that only the ANOMALY count selected
  const RawTally tally = compare_records(env.epoch(), outcomes);
  CHECK_EQ(tally.missing, 0);
  uint64_t alone_records = 0;
  for (const RawPacket& record : raw_records(env.epoch())) {
    if (!alone_t0.count(record.t0)) continue;
    ++alone_records;
    if (!record.anomalous) FAIL_CHECK("record t0=" << record.t0 << " selected by the ANOMALY count without the flag");
  }
  std::printf("  %llu records of events selected by the ANOMALY count alone\n",
              static_cast<unsigned long long>(alone_records));
  CHECK_EQ(alone_records, alone_sent);
  CHECK_EQ(uint64_t{env.read(reg::kRawSentTotal)}, sent);
  CHECK_EQ(uint64_t{env.read(reg::kRawDroppedTotal)}, dropped);
  CHECK(entries_with(env.epoch(), kLogAnomMissed).empty());
  env.check_clean();
}

TEST_CASE(a3_class_16_anomaly_1) { anomaly_count_case(1, 10); }

TEST_CASE(a3_class_16_anomaly_4) { anomaly_count_case(4, 3); }

int main(int argc, char** argv) { return brn::run(argc, argv); }
