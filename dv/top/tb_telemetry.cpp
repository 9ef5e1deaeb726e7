// ============================================================================
// tb_telemetry.cpp : top-level cases of raw-event and housekeeping packets
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <numeric>
#include <regex>
#include <set>
#include <string>

#include "brn_activity.h"
#include "brn_bench.h"
#include "brn_model_tlm.h"
#include "brn_probe.h"
#include "brn_tb_regs_tlm.h"

using namespace brn;

namespace {

constexpr uint64_t kSpacing      = 24000;  // ticks between driven PPS edges
constexpr uint16_t kScrubPasses  = 0x10C;

// ---- Set-up -------------------------------------------------------------------

struct TelemetrySetup {
  uint32_t rate       = 10;
  uint32_t burst      = 16;
  uint32_t hk_period  = 0;
  bool     raw        = true;
};

// Classes of an offline run of the generator through the model, with the ambiguous
// events in entry 32.
std::array<uint64_t, 33> class_frequencies(const Image& image, GeneratorConfig config, uint64_t ticks) {
  config.seed ^= 0x77;
  EventGenerator generator(config);
  model::EventModel model(image);
  model.set_processing_from(0);
  generator.start(256);
  for (uint64_t tick = 0; tick < ticks; ++tick) {
    const int slot = static_cast<int>(tick % 4);
    std::array<uint16_t, 4> samples{};
    for (int lane = 0; lane < 4; ++lane) samples[lane] = generator.sample(4 * lane + slot, tick);
    model.push_tick(tick, slot, samples);
  }
  model.drain();
  std::array<uint64_t, 33> counts{};
  for (const model::Event& event : model.events()) {
    if (!event.classified) continue;
    ++counts[event.result.ambiguous ? model::kAmbiguousSlot : event.result.cls];
  }
  return counts;
}

// Median anomaly score of the classified events of an offline run, with the network
// and care masks of the image.
int median_anomaly_score(const Image& image, GeneratorConfig config, uint64_t ticks) {
  config.seed ^= 0x99;
  EventGenerator generator(config);
  model::EventModel model(image);
  model.set_processing_from(0);
  generator.start(256);
  for (uint64_t tick = 0; tick < ticks; ++tick) {
    const int slot = static_cast<int>(tick % 4);
    std::array<uint16_t, 4> samples{};
    for (int lane = 0; lane < 4; ++lane) samples[lane] = generator.sample(4 * lane + slot, tick);
    model.push_tick(tick, slot, samples);
  }
  model.drain();
  std::vector<int> scores;
  for (const model::Event& event : model.events()) {
    if (event.classified && event.anomaly.ran) scores.push_back(event.anomaly.score);
  }
  if (scores.empty()) return 0;
  std::sort(scores.begin(), scores.end());
  return scores[scores.size() / 2];
}

// Keep every event of the rarer half of the classes, one in 4 or one in 16 of the
// commoner ones, and one in 2 ambiguous events.
void favour_rare(ImageParams& params, const std::array<uint64_t, 33>& counts) {
  std::array<int, 32> order{};
  std::iota(order.begin(), order.end(), 0);
  std::stable_sort(order.begin(), order.end(), [&](int left, int right) { return counts[left] < counts[right]; });
  for (int rank = 0; rank < 32; ++rank) {
    const int cls = order[rank];
    params.prescale[cls] = rank < 16 ? 1 : rank < 26 ? 4 : 16;
    if (counts[cls] == 0) params.prescale[cls] = 1;
  }
  params.token_bucket = 2;
}

// Loads image A with its new parameters and predicts the boot again.
// Prescale 1 for every class and a token bucket of 1, so every event is offered.
void every_class(Image& image) {
  image.params.prescale.fill(1);
  image.params.token_bucket = 1;
}

const ImageEdit kEveryClass{"prescale 1 and token bucket 1", every_class};

void replace_image_a(Bench& bench, const Image& image) {
  bench.env().flash().load(kImageAAddress, build_image(image));
  bench.set_prediction(model::predict_boot(bench.env().flash().memory(), false, false));
}

// Registers of the raw sampler and housekeeping, then RAW_EN with the stimulus.
void start_telemetry(Bench& bench, const TelemetrySetup& setup, bool stimulus = true) {
  TopEnv& env = bench.env();
  CHECK(env.write_ok(reg::kRawRate, setup.rate));
  CHECK(env.write_ok(reg::kRawBurst, setup.burst));
  CHECK(env.write_ok(reg::kHkPeriod, setup.hk_period));
  if (setup.raw) CHECK(env.write_ok(reg::kCtrl, reg::kCtrlLogEn | reg::kCtrlRawEn));
  if (stimulus) env.start_stimulus();
}

// ---- Raw-event prediction -------------------------------------------------------

struct RawCheck {
  std::vector<model::RawOutcome> outcomes;
  uint64_t sent    = 0;
  uint64_t dropped = 0;
};

RawCheck predict_raw(TopEnv& env, const Image& image, const model::RawSettings& settings) {
  Epoch& epoch = env.epoch();
  epoch.model->drain();
  const auto bounds = env.boundaries(epoch);
  const auto offers = model::raw_offers(
      *epoch.model, bounds, {&image, &image}, [](uint32_t) { return 0; },
      [&epoch](uint64_t tick) { return epoch.local(tick); });
  model::RawSampler sampler(settings);
  RawCheck check;
  check.outcomes = sampler.run(offers, [&image](int) -> const ImageParams& { return image.params; });
  for (const model::RawOutcome& outcome : check.outcomes) {
    check.sent += outcome.fate == model::RawFate::kSent;
    check.dropped += outcome.fate == model::RawFate::kDropped;
  }
  return check;
}

std::vector<RawPacket> raw_packets(const Epoch& epoch) {
  std::vector<RawPacket> result;
  for (const Packet& packet : epoch.packets) {
    if (packet.type == kPacketRaw && packet.length == kRawPayload) result.push_back(decode_raw(packet));
  }
  return result;
}

bool same_raw(const RawPacket& left, const RawPacket& right) {
  return left.t0 == right.t0 && left.trigger_mtime == right.trigger_mtime && left.hit == right.hit &&
         left.pattern == right.pattern && left.cls == right.cls && left.ambiguous == right.ambiguous &&
         left.bank == right.bank && left.parity == right.parity && left.win == right.win &&
         left.runner_up == right.runner_up && left.margin == right.margin && left.version == right.version &&
         left.source == right.source && left.score == right.score && left.anomalous == right.anomalous &&
         left.heights == right.heights && left.log == right.log;
}

std::string describe_raw(const RawPacket& raw) {
  std::ostringstream out;
  out << "t0=" << raw.t0 << " mtime=" << raw.trigger_mtime << std::hex << " hit=0x" << raw.hit << " pattern=0x"
      << int(raw.pattern) << std::dec << " class=" << raw.cls << (raw.ambiguous ? " ambiguous" : "")
      << " bank=" << raw.bank << " parity=" << raw.parity << " scores=" << raw.win << "/" << raw.runner_up << "/"
      << raw.margin << " image=" << raw.source << ":" << raw.version << " anomaly=" << int(raw.score)
      << (raw.anomalous ? " flagged" : "") << " heights";
  for (uint16_t height : raw.heights) out << " " << height;
  out << " log";
  for (uint16_t code : raw.log) out << " " << code;
  return out.str();
}

// Every packet sent must be a sent outcome of the model with the same payload, and every
// sent outcome must have arrived.
void compare_raw(const Epoch& epoch, const RawCheck& check, int source, uint16_t version) {
  std::map<uint32_t, RawPacket> expected;
  for (const model::RawOutcome& outcome : check.outcomes) {
    if (outcome.fate != model::RawFate::kSent) continue;
    expected[outcome.offer.local_t0] = model::expected_raw(outcome.offer, outcome.offer.local_t0, source, version);
  }
  int shown = 0;
  std::set<uint32_t> seen;
  for (const RawPacket& raw : raw_packets(epoch)) {
    note_check();
    seen.insert(raw.t0);
    const auto found = expected.find(raw.t0);
    if (found == expected.end()) {
      if (shown++ < 8) FAIL_CHECK("raw event sent that the model drops or never selects: " << describe_raw(raw));
    } else if (!same_raw(raw, found->second)) {
      if (shown++ < 8) {
        FAIL_CHECK("raw event payload\n    seen  " << describe_raw(raw) << "\n    model " << describe_raw(found->second));
      }
    }
  }
  for (const auto& entry : expected) {
    note_check();
    if (!seen.count(entry.first) && shown++ < 8) {
      FAIL_CHECK("raw event the model sends is missing: " << describe_raw(entry.second));
    }
  }
}

// Stops the particles, lets every event finish and closes the last period.
void drain_and_close(Bench& bench) {
  TopEnv& env = bench.env();
  env.generator().pause(env.now(), ~uint64_t{0});
  env.run(30000);
  const std::size_t before = env.histograms(env.epoch()).size();
  bench.periods(1, kSpacing);
  CHECK_GT(env.histograms(env.epoch()).size(), before);
}

// ---- Housekeeping checks ----------------------------------------------------------

std::vector<const Packet*> packets_of(const Epoch& epoch, int type) {
  std::vector<const Packet*> result;
  for (const Packet& packet : epoch.packets) {
    if (packet.type == type) result.push_back(&packet);
  }
  return result;
}

void check_type_counts(const Epoch& epoch, int minimum) {
  for (int type = kPacketHistogram; type <= kPacketLog; ++type) {
    const std::size_t count = packets_of(epoch, type).size();
    std::printf("  packets of type %d: %zu\n", type, count);
    CHECK_GE(count, std::size_t(minimum));
  }
}

}  // namespace

// ---- Raw-event selection -------------------------------------------------------------------

TEST_CASE(raw_selection_200k) {
  BenchOptions options;
  options.rate         = 200000;
  options.budget       = 60000000;
  options.backpressure = Backpressure{1.0, 0.0, 0, 0};
  Bench bench(options);
  TopEnv& env = bench.env();

  GeneratorConfig generator;
  generator.rate = options.rate;
  generator.seed = seed() ^ 0x1234;
  Image image = bench.image_a();
  const auto counts = class_frequencies(image, generator, 400000);
  favour_rare(image.params, counts);
  replace_image_a(bench, image);

  TelemetrySetup setup;
  setup.rate  = 20000;
  setup.burst = 4;
  bench.reset_and_configure();
  REQUIRE(bench.boot(false));
  start_telemetry(bench, setup);
  const model::RawSettings settings{setup.rate, setup.burst};
  env.epoch().add_counts = [&](std::map<uint32_t, model::Counters>& predicted, const std::vector<model::Boundary>&) {
    model::add_raw_counts(predicted, predict_raw(env, image, settings).outcomes);
  };

  bench.periods(4, kSpacing);
  drain_and_close(bench);
  CHECK_GE(bench.compare(), 5);

  const RawCheck check = predict_raw(env, image, settings);
  std::printf("  model: %zu offers, %llu sent, %llu dropped\n", check.outcomes.size(),
              static_cast<unsigned long long>(check.sent), static_cast<unsigned long long>(check.dropped));
  CHECK_GT(check.sent, 20u);
  CHECK_GT(check.dropped, 20u);
  compare_raw(env.epoch(), check, kSourceA, image.version);
  CHECK_EQ(uint64_t{env.read(reg::kRawSentTotal)}, check.sent);
  CHECK_EQ(uint64_t{env.read(reg::kRawDroppedTotal)}, check.dropped);
  CHECK_EQ(raw_packets(env.epoch()).size(), std::size_t(check.sent));
  bench.summary("raw_selection_200k");
  env.check_clean();
}

// Flagged events at about half of the classified ones, one in 4 of every class and of
// the ambiguous events, one in 2 of the flagged ones. Every raw payload, word 7 with the
// score and the flag included, and every counter, ANOMALOUS included, must equal the
// model.
TEST_CASE(raw_selection_anomalous) {
  BenchOptions options;
  options.rate         = 100000;
  options.budget       = 60000000;
  options.backpressure = Backpressure{1.0, 0.0, 0, 0};
  Bench bench(options);
  TopEnv& env = bench.env();

  GeneratorConfig generator;
  generator.rate = options.rate;
  generator.seed = seed() ^ 0x5151;
  Image image = bench.image_a();
  enable_anomaly(image, rng(), 0);
  image.params.anom_thresh   = static_cast<uint8_t>(median_anomaly_score(image, generator, 400000));
  image.params.prescale.fill(4);
  image.params.token_bucket  = 4;
  image.params.anom_prescale = 2;
  replace_image_a(bench, image);
  std::printf("  ANOM_THRESH %d\n", image.params.anom_thresh);

  TelemetrySetup setup;
  setup.rate  = 65535;
  setup.burst = 255;
  bench.reset_and_configure();
  REQUIRE(bench.boot(false));
  start_telemetry(bench, setup);
  const model::RawSettings settings{setup.rate, setup.burst};
  env.epoch().add_counts = [&](std::map<uint32_t, model::Counters>& predicted, const std::vector<model::Boundary>&) {
    model::add_raw_counts(predicted, predict_raw(env, image, settings).outcomes);
  };

  bench.periods(6, kSpacing);
  drain_and_close(bench);
  CHECK_GE(bench.compare(), 7);

  const RawCheck check = predict_raw(env, image, settings);
  compare_raw(env.epoch(), check, kSourceA, image.version);
  CHECK_EQ(raw_packets(env.epoch()).size(), std::size_t(check.sent));
  CHECK_EQ(uint64_t{env.read(reg::kRawSentTotal)}, check.sent);

  uint64_t flagged_sent = 0;
  uint64_t plain_sent   = 0;
  uint64_t plain_scored = 0;
  for (const RawPacket& raw : raw_packets(env.epoch())) {
    flagged_sent += raw.anomalous;
    plain_sent += !raw.anomalous;
    plain_scored += !raw.anomalous && raw.score != 0;
  }
  std::printf("  %llu flagged and %llu other raw events sent\n", static_cast<unsigned long long>(flagged_sent),
              static_cast<unsigned long long>(plain_sent));
  CHECK_GT(flagged_sent, 10u);
  CHECK_GT(plain_sent, 5u);
  CHECK_GT(plain_scored, 0u);
  CHECK_GT(flagged_sent, plain_sent);

  uint64_t anomalous = 0;
  for (const HistogramPacket& hist : env.histograms(env.epoch())) anomalous += hist.counters[model::kCntAnomalous];
  CHECK_GT(anomalous, 20u);
  bench.summary("raw_selection_anomalous");
  env.check_clean();
}

BENCH_CASE(raw_every_event_1k,
           BenchOptions{.rate = 1000, .backpressure = Backpressure{0.7, 0.0, 0, 0}, .budget = 60000000}, false,
           kEveryClass) {
  TopEnv& env = bench.env();
  const Image image = bench.image_a();

  TelemetrySetup setup;
  setup.rate  = 65535;
  setup.burst = 255;
  start_telemetry(bench, setup);
  const model::RawSettings settings{setup.rate, setup.burst};
  env.epoch().add_counts = [&](std::map<uint32_t, model::Counters>& predicted, const std::vector<model::Boundary>&) {
    model::add_raw_counts(predicted, predict_raw(env, image, settings).outcomes);
  };

  bench.periods(3, 350000);
  drain_and_close(bench);
  CHECK_GE(bench.compare(), 3);

  const RawCheck check = predict_raw(env, image, settings);
  std::printf("  model: %zu offers, %llu sent\n", check.outcomes.size(), static_cast<unsigned long long>(check.sent));
  CHECK_GE(check.outcomes.size(), 5u);
  CHECK_EQ(check.sent, uint64_t(check.outcomes.size()));
  CHECK_EQ(check.dropped, 0u);
  compare_raw(env.epoch(), check, kSourceA, image.version);
  CHECK_EQ(uint64_t{env.read(reg::kRawSentTotal)}, check.sent);
  CHECK_EQ(env.read(reg::kRawDroppedTotal), 0u);
  env.check_clean();
}

// ---- All four packet types under backpressure ------------------------------------------------

BENCH_CASE(packets_under_backpressure,
           BenchOptions{.rate = 50000, .backpressure = Backpressure{0.6, 3e-4, 200, 3000}, .budget = 60000000},
           false, kEveryClass) {
  TopEnv& env = bench.env();
  const Image image = bench.image_a();

  TelemetrySetup setup;
  setup.rate      = 65535;
  setup.burst     = 255;
  setup.hk_period = 1;
  start_telemetry(bench, setup);
  const std::size_t seconds_before = env.epoch().second_ticks.size();

  // Raw outcomes depend on the stalls through the raw buffer, so the counters are
  // checked against the packets that arrived and the events the model selects.
  const model::RawSettings settings{setup.rate, setup.burst};
  env.epoch().add_counts = [&](std::map<uint32_t, model::Counters>& predicted,
                               const std::vector<model::Boundary>& bounds) {
    const RawCheck check = predict_raw(env, image, settings);
    std::map<uint32_t, uint32_t> sent;
    for (const RawPacket& raw : raw_packets(env.epoch())) {
      for (const model::RawOutcome& outcome : check.outcomes) {
        if (outcome.offer.local_t0 == raw.t0) ++sent[outcome.offer.period];
      }
    }
    for (const model::RawOutcome& outcome : check.outcomes) {
      if (outcome.fate != model::RawFate::kNotSelected) ++predicted[outcome.offer.period][model::kCntRawDropped];
    }
    for (const auto& entry : sent) {
      predicted[entry.first][model::kCntRawSent] += entry.second;
      predicted[entry.first][model::kCntRawDropped] -= entry.second;
    }
    (void)bounds;
  };

  bench.periods(3, kSpacing);
  // A stall across two due ticks skips one housekeeping packet.
  const uint64_t stall = env.now() + 2000;
  env.sink().hold_off(stall, stall + 2 * kSpacing + 6000);
  bench.periods(4, kSpacing);
  drain_and_close(bench);
  CHECK_GE(bench.compare(), 6);

  const Epoch& epoch = env.epoch();
  check_type_counts(epoch, 2);
  int changes = 0;
  for (std::size_t index = 1; index < epoch.packets.size(); ++index) {
    changes += epoch.packets[index].type != epoch.packets[index - 1].type;
  }
  CHECK_GE(changes, 12);

  const RawCheck check = predict_raw(env, image, settings);
  const auto raws = raw_packets(epoch);
  uint64_t selected = 0;
  for (const model::RawOutcome& outcome : check.outcomes) selected += outcome.fate != model::RawFate::kNotSelected;
  std::map<uint32_t, RawPacket> expected;
  for (const model::RawOutcome& outcome : check.outcomes) {
    expected[outcome.offer.local_t0] = model::expected_raw(outcome.offer, outcome.offer.local_t0, kSourceA, image.version);
  }
  int shown = 0;
  for (const RawPacket& raw : raws) {
    note_check();
    const auto found = expected.find(raw.t0);
    if ((found == expected.end() || !same_raw(raw, found->second)) && shown++ < 8) {
      FAIL_CHECK("raw event not predicted: " << describe_raw(raw));
    }
  }
  CHECK_EQ(uint64_t{env.read(reg::kRawSentTotal)}, uint64_t(raws.size()));
  CHECK_EQ(uint64_t{env.read(reg::kRawDroppedTotal)}, selected - raws.size());

  // Housekeeping: every due tick gave a packet or a skip.
  const std::size_t due = epoch.second_ticks.size() - seconds_before;
  const uint32_t skipped = env.read(reg::kHkSkipped);
  std::printf("  housekeeping: %zu due, %zu sent, %u skipped\n", due, packets_of(epoch, kPacketHousekeep).size(),
              skipped);
  CHECK_GE(skipped, 1u);
  CHECK_EQ(packets_of(epoch, kPacketHousekeep).size() + skipped, due);
  CHECK_GT(env.sink().stalled_ticks(), 10000u);
  env.check_clean();
}

// ---- Housekeeping contents ---------------------------------------------------------------------

namespace {

constexpr int      kCodeBits    = 39;  // SECDED codeword of one snapshot word
constexpr int      kHkMemErr10  = 39;
constexpr int      kHkActAnom   = 40;
constexpr int      kHkSelAnom   = 41;
constexpr uint64_t kStateHeader = 1;
constexpr uint64_t kStateHk     = 8;
constexpr uint64_t kKindHk      = 1;

// With upsets, one bit of each of several snapshot words is flipped after the rising
// edge while a housekeeping packet waits and is sent. The words move to the front as
// they are sent, so a word is hit at most once, by its place counted from the front.
// Every packet must then carry the words that the snapshot took.
void housekeeping_run(bool upsets, uint32_t hk_period, int periods) {
  BenchOptions options;
  options.rate         = 20000;
  options.budget       = 60000000;
  options.backpressure = Backpressure{1.0, 0.0, 0, 0};
  Bench bench(options);
  TopEnv& env = bench.env();
  Image image = bench.image_a();
  image.params.prescale.fill(2);
  image.params.token_bucket = 1;
  replace_image_a(bench, image);

  TelemetrySetup setup;
  setup.rate      = 2000;
  setup.burst     = 2;
  setup.hk_period = hk_period;
  bench.reset_and_configure();
  REQUIRE(bench.boot(false));
  start_telemetry(bench, setup);
  const model::RawSettings settings{setup.rate, setup.burst};
  env.epoch().add_counts = [&](std::map<uint32_t, model::Counters>& predicted, const std::vector<model::Boundary>&) {
    model::add_raw_counts(predicted, predict_raw(env, image, settings).outcomes);
  };
  CHECK(env.write_ok(reg::kActClear, 1));
  const uint64_t cleared = env.now();
  const std::size_t seconds_before = env.epoch().second_ticks.size();

  // Last current-sense sample of each rail, by tick.
  std::array<std::vector<std::pair<uint64_t, uint16_t>>, 4> sense;
  env.add_hook([&](uint64_t tick) {
    Vbrn_top& top = env.top();
    if (top.sense_strobe) sense[top.sense_rail & 3].push_back({tick, static_cast<uint16_t>(top.sense_data)});
  });

  Probe probe;
  vpiHandle snapshot = nullptr;
  vpiHandle state    = nullptr;
  vpiHandle kind     = nullptr;
  vpiHandle index    = nullptr;
  std::vector<std::array<uint32_t, kHousekeepPayload>> held;
  std::array<bool, kHousekeepPayload> flipped{};
  bool in_packet = false;
  int flips      = 0;
  if (upsets) {
    snapshot = probe.handle("brn_top.u_tlm.u_hk.snapshot_reg");
    state    = probe.handle("brn_top.u_tlm.state_reg");
    kind     = probe.handle("brn_top.u_tlm.kind_reg");
    index    = probe.handle("brn_top.u_tlm.index_reg");
    REQUIRE(snapshot && state && kind && index);
    REQUIRE(probe.width(snapshot) == kHousekeepPayload * kCodeBits);
    env.add_hook([&](uint64_t) {
      const uint64_t current = probe.get(state);
      const bool sending = probe.get(kind) == kKindHk && (current == kStateHeader || current == kStateHk);
      if (sending && !in_packet) {
        std::array<uint32_t, kHousekeepPayload> words{};
        for (int word = 0; word < kHousekeepPayload; ++word) {
          for (int bit = 0; bit < 32; ++bit) {
            words[word] |= uint32_t{probe.get_bit(snapshot, word * kCodeBits + bit)} << bit;
          }
        }
        held.push_back(words);
        flipped.fill(false);
      }
      in_packet = sending;
      if (!sending || rng()() % 2 != 0) return;
      const int sent  = current == kStateHk ? static_cast<int>(probe.get(index)) : 0;
      const int place = static_cast<int>(rng()() % (kHousekeepPayload - sent));
      if (flipped[sent + place]) return;
      flipped[sent + place] = true;
      CHECK(probe.flip_bit(snapshot, place * kCodeBits + static_cast<int>(rng()() % kCodeBits)));
      ++flips;
    });
  }

  bench.periods(periods, kSpacing);
  drain_and_close(bench);
  const Epoch& epoch = env.epoch();
  const auto hk = packets_of(epoch, kPacketHousekeep);
  if (upsets) {
    std::printf("  %d snapshot bits flipped in %zu housekeeping packets\n", flips, held.size());
    CHECK_EQ(held.size(), hk.size());
    CHECK_GE(flips, 10 * static_cast<int>(hk.size()));
    for (std::size_t packet = 0; packet < std::min(held.size(), hk.size()); ++packet) {
      for (int word = 0; word < kHousekeepPayload; ++word) CHECK_EQ(hk[packet]->payload(word), held[packet][word]);
    }
  }
  const auto hists = env.histograms(epoch);
  REQUIRE(hk.size() >= 3u);

  // Due once every HK_PERIOD second ticks after the HK_PERIOD write.
  std::vector<uint64_t> due;
  for (std::size_t index = seconds_before; index < epoch.second_ticks.size(); ++index) {
    if ((index - seconds_before) % hk_period == hk_period - 1) due.push_back(epoch.second_ticks[index]);
  }
  CHECK_EQ(hk.size(), due.size());

  const uint32_t boot_status = env.read(reg::kBootStatus);
  const uint32_t bank0       = env.read(reg::kBank0Record);
  const uint32_t bank1       = env.read(reg::kBank1Record);
  const uint32_t passes      = env.read(kScrubPasses);
  int64_t first_lag = 0;
  const Packet* previous = nullptr;
  for (std::size_t index = 0; index < std::min(hk.size(), due.size()); ++index) {
    const Packet& packet = *hk[index];
    const uint64_t second = due[index];
    CHECK_LE(packet.offer_tick - second, 40u);

    // The packet starts in the boundary tick or after it, so it names the new period.
    // The period begun at the last second tick has sent no histogram yet, and it
    // follows the last one sent.
    uint32_t period = ~0u;
    for (const HistogramPacket& hist : hists) {
      if (epoch.bench_tick(hist.start_tick, env.now()) == second + 1) period = hist.period;
    }
    if (second == epoch.second_ticks.back() && !hists.empty()) period = hists.back().period + 1;
    CHECK_EQ(packet.payload(reg::kHkPeriodNum), period);
    CHECK_EQ(packet.payload(reg::kHkBootStatus), boot_status);
    CHECK_EQ(packet.payload(reg::kHkBank0Record), bank0);
    CHECK_EQ(packet.payload(reg::kHkBank1Record), bank1);

    // Every driven edge is a jump, the one of this second tick included.
    uint32_t jumps = 0;
    for (uint64_t tick : epoch.second_ticks) jumps += tick <= second;
    CHECK_EQ(packet.payload(reg::kHkPpsStatus), jumps | 1u << 16);
    CHECK_EQ(packet.payload(reg::kHkWatchdog), 0u);
    CHECK_EQ(packet.payload(reg::kHkRailStatus), 0u);
    CHECK_EQ(packet.payload(reg::kHkLatchupMask), 0u);
    CHECK_EQ(packet.payload(reg::kHkRailTrips), 0u);

    // Rails are off, so the sample is the last one seen before the snapshot.
    for (int rail = 0; rail < 4; ++rail) {
      const uint32_t word  = packet.payload(reg::kHkRailCurrent + rail / 2);
      const uint16_t value = (word >> (rail % 2 ? 16 : 0)) & 0xFFF;
      bool matched = false;
      for (const auto& sample : sense[rail]) {
        if (sample.first + 80 >= packet.offer_tick && sample.first <= packet.offer_tick) matched |= sample.second == value;
      }
      note_check();
      if (!matched) FAIL_CHECK("rail " << rail << " current " << value << " in housekeeping packet " << index);
    }
    CHECK_EQ(packet.payload(reg::kHkScrubStatus), 0u);
    for (int kind = 0; kind < 10; ++kind) CHECK_EQ(packet.payload(reg::kHkMemErr0 + kind), 0u);
    CHECK_EQ(packet.payload(kHkMemErr10), 0u);
    CHECK_LE(packet.payload(reg::kHkScrubPasses), passes);

    // Activity counters from the ACT_CLEAR write, each gate at most every tick. The
    // snapshot is taken a fixed number of ticks before the first word is offered.
    const uint32_t ticks = packet.payload(reg::kHkActTicks);
    const int64_t lag    = static_cast<int64_t>(packet.offer_tick - cleared) - static_cast<int64_t>(ticks);
    if (!previous) first_lag = lag;
    CHECK_EQ(lag, first_lag);
    CHECK_LE(std::abs(lag), 40);
    std::vector<int> activity_words = {kHkActAnom, kHkSelAnom};
    for (int word = reg::kHkActTicks + 1; word <= reg::kHkSelCounters; ++word) activity_words.push_back(word);
    for (int word : activity_words) {
      CHECK_LE(packet.payload(word), ticks);
      if (previous) CHECK_GE(packet.payload(word), previous->payload(word));
    }
    CHECK_LE(packet.payload(kHkSelAnom), packet.payload(kHkActAnom));
    const uint32_t high_water = packet.payload(reg::kHkHighWater);
    CHECK_LE(high_water & 0x1F, 16u);
    CHECK_LE((high_water >> 8) & 0x1F, 16u);
    CHECK_EQ(high_water & ~0x1F1Fu, 0u);
    CHECK_EQ(packet.payload(reg::kHkLogDropped), 0u);

    // Raw totals: every raw packet ahead in the stream was counted, and at most the
    // sampler and the two buffer entries more.
    uint32_t ahead = 0;
    for (const Packet& other : epoch.packets) {
      if (&other == &packet) break;
      ahead += other.type == kPacketRaw;
    }
    CHECK_GE(packet.payload(reg::kHkRawSent), ahead);
    CHECK_LE(packet.payload(reg::kHkRawSent), ahead + 2);
    if (previous) CHECK_GE(packet.payload(reg::kHkRawDropped), previous->payload(reg::kHkRawDropped));
    CHECK_EQ(packet.payload(reg::kHkSkippedWord), 0u);
    previous = &packet;
  }
  CHECK_EQ(env.read(reg::kHkSkipped), 0u);
  const RawCheck check = predict_raw(env, image, settings);
  CHECK_EQ(uint64_t{env.read(reg::kRawDroppedTotal)}, check.dropped);
  CHECK_GT(check.dropped, 0u);
  compare_raw(epoch, check, kSourceA, image.version);
  if (previous) CHECK_LE(uint64_t{previous->payload(reg::kHkRawDropped)}, check.dropped);
  CHECK_GE(bench.compare(), periods);
  env.check_clean();
}

}  // namespace

TEST_CASE(housekeeping_contents) { housekeeping_run(false, 2, 6); }

TEST_CASE(housekeeping_snapshot_upsets) { housekeeping_run(true, 1, 3); }

// ---- Reset in the middle of each packet type ----------------------------------------------------

namespace {

BenchOptions reset_options() {
  BenchOptions options;
  options.rate         = 50000;
  options.budget       = 60000000;
  options.backpressure = Backpressure{0.3, 0.0, 0, 0};
  return options;
}

void reset_mid_packet(Bench& bench, int type) {
  TopEnv& env = bench.env();
  const Image image = bench.image_a();

  TelemetrySetup setup;
  setup.rate      = 65535;
  setup.burst     = 255;
  setup.hk_period = 1;
  start_telemetry(bench, setup);

  // Second ticks bring histogram, housekeeping and log packets; raw packets come with
  // the traffic.
  bool caught = false;
  for (int edge = 0; edge < 6 && !caught; ++edge) {
    env.pps_at(env.now() + 1000);
    caught = env.run_until([&] { return env.sink().current_type() == type && env.sink().packets().size() > 3; },
                           kSpacing);
  }
  REQUIRE(caught);
  env.run(3);
  REQUIRE(env.sink().current_type() == type);
  const std::size_t before = env.epoch().packets.size();
  std::printf("  reset inside a packet of type %d after %zu whole packets\n", type, before);

  // Reset, with tready high and the registers written from the first tick after it.
  env.sink().set_backpressure(Backpressure{1.0, 0.0, 0, 0});
  env.reset();
  const uint64_t origin = env.epoch().origin;
  const int first = env.axil().write(reg::kHkPeriod, 1, 0xF, true);
  env.axil().write(reg::kChanEn, 0xFFFF);
  env.axil().write(reg::kPeriodLen, 1);
  env.axil().write(reg::kRawRate, setup.rate);
  env.axil().write(reg::kRawBurst, setup.burst);
  env.axil().write(reg::kCtrl, reg::kCtrlLogEn | reg::kCtrlRawEn);
  env.run_until([&] { return env.axil().idle(); }, 5000);
  CHECK_EQ(env.axil().result(first).offer_tick, origin);
  CHECK_EQ(int(env.axil().result(first).resp), int(kRespOkay));
  CHECK_LE(env.axil().result(first).accept_tick, origin + kInitTicks + 2);
  CHECK(env.epoch().packets.empty());

  REQUIRE(bench.boot(false));
  env.start_stimulus();
  const model::RawSettings settings{setup.rate, setup.burst};
  env.epoch().add_counts = [&](std::map<uint32_t, model::Counters>& predicted, const std::vector<model::Boundary>&) {
    model::add_raw_counts(predicted, predict_raw(env, image, settings).outcomes);
  };
  bench.periods(2, kSpacing);
  drain_and_close(bench);

  // The new epoch starts at sequence 0 (checked by the sink) with whole packets only.
  const Epoch& epoch = env.epoch();
  REQUIRE(!epoch.packets.empty());
  CHECK_EQ(epoch.packets.front().sequence, 0u);
  check_type_counts(epoch, 1);
  CHECK_GE(bench.compare(), 2);
  compare_raw(epoch, predict_raw(env, image, settings), kSourceA, image.version);
  CHECK_EQ(env.read(reg::kLogDropped), 0u);
  const auto entries = log_entries(epoch);
  CHECK_GE(count_code(entries, reg::kLogPpsJump), 2);
  env.check_clean();
}

}  // namespace

BENCH_CASE(reset_mid_histogram_packet, reset_options(), false, kEveryClass) {
  reset_mid_packet(bench, kPacketHistogram);
}

BENCH_CASE(reset_mid_raw_packet, reset_options(), false, kEveryClass) { reset_mid_packet(bench, kPacketRaw); }

BENCH_CASE(reset_mid_housekeeping_packet, reset_options(), false, kEveryClass) {
  reset_mid_packet(bench, kPacketHousekeep);
}

BENCH_CASE(reset_mid_log_packet, reset_options(), false, kEveryClass) { reset_mid_packet(bench, kPacketLog); }

// ---- Event-log drops ----------------------------------------------------------------------------

namespace {

constexpr int      kLogFifoEntries = 32;
constexpr int      kCoincSlots     = 16;
constexpr uint32_t kUnitHist       = 3;
constexpr uint32_t kUnitBnn        = 4;
constexpr uint32_t kUnitCoinc      = 7;

// Illegal encodings of the coincidence slots, the histogram close sequencer and the
// classifier row sequencer, each of which recovers in one tick and logs FSM_RECOVER.
// The close state is triplicated, so its other two copies are written along.
struct IllegalState {
  std::string            name;
  uint64_t               value  = 0;
  vpiHandle              handle = nullptr;
  std::vector<vpiHandle> copies;
};

std::vector<IllegalState> illegal_states(const Probe& probe) {
  std::vector<IllegalState> states;
  for (int slot = 0; slot < kCoincSlots; ++slot) {
    states.push_back({"brn_top.u_coinc.g_slot[" + std::to_string(slot) + "].u_slot.state_reg", 7});
  }
  states.push_back({"brn_top.u_hist.u_close.u_state.copy_a_reg", 0xB});
  states.push_back({"brn_top.u_bnn.u_seq.seq_state_reg", 3});
  for (IllegalState& state : states) {
    state.handle = probe.handle(state.name);
    if (!state.handle) FAIL_CHECK("no public signal " << state.name);
  }
  IllegalState& close = states[kCoincSlots];
  for (const char* copy : {"brn_top.u_hist.u_close.u_state.copy_b_reg", "brn_top.u_hist.u_close.u_state.copy_c_reg"}) {
    close.copies.push_back(probe.handle(copy));
    if (!close.copies.back()) FAIL_CHECK("no public signal " << copy);
  }
  return states;
}

// Writes the illegal value, runs one tick and checks that the state has left it.
bool force_for_one_tick(TopEnv& env, const Probe& probe, const std::vector<const IllegalState*>& states) {
  for (const IllegalState* state : states) {
    probe.put(state->handle, state->value);
    for (vpiHandle copy : state->copies) {
      if (copy) probe.put(copy, state->value);
    }
  }
  env.run(1);
  bool recovered = true;
  for (const IllegalState* state : states) {
    if (probe.get(state->handle) == state->value) {
      FAIL_CHECK(state->name << " still illegal one tick after it was written");
      recovered = false;
    }
  }
  return recovered;
}

std::vector<LogEntry> entries_from(const Epoch& epoch, std::size_t first_packet) {
  std::vector<LogEntry> entries;
  for (std::size_t index = first_packet; index < epoch.packets.size(); ++index) {
    if (epoch.packets[index].type != kPacketLog) continue;
    for (const LogEntry& entry : decode_log(epoch.packets[index])) entries.push_back(entry);
  }
  return entries;
}

}  // namespace

// The log FIFO is filled behind a stalled stream, then the coincidence, histogram and
// classifier units log in the same ticks. With the FIFO full every entry raised is lost,
// at its unit or at the FIFO, and each one must count in LOG_DROPPED.
TEST_CASE(log_drops_one_tick) {
  BenchOptions options;
  options.rate         = 1000;
  options.backpressure = Backpressure{1.0, 0.0, 0, 0};
  Bench bench(options);
  TopEnv& env = bench.env();
  bench.reset_and_configure();
  REQUIRE(bench.boot(false));
  env.run(20000);
  REQUIRE(!env.sink().mid_packet());
  REQUIRE(!env.outputs().tvalid);
  CHECK_EQ(env.read(reg::kLogDropped), 0u);
  CHECK(env.write_ok(reg::kIrqStatus, reg::kIrqLogDrop));

  Probe probe;
  const std::vector<IllegalState> states = illegal_states(probe);
  for (const IllegalState& state : states) REQUIRE(state.handle);

  // Stall and fill
  const std::size_t first_packet = env.epoch().packets.size();
  env.sink().hold_off(env.now(), ~uint64_t{0});
  env.run(10);
  constexpr int kFills       = kLogFifoEntries + 8;
  constexpr uint64_t kFillGap = 20;
  for (int fill = 0; fill < kFills; ++fill) {
    REQUIRE(force_for_one_tick(env, probe, {&states[fill % kCoincSlots]}));
    env.run(kFillGap - 1);
  }
  env.run(200);
  const uint32_t fifo_drops = kFills - kLogFifoEntries;
  CHECK_EQ(env.read(reg::kLogDropped), fifo_drops);
  CHECK(env.read(reg::kIrqStatus) & reg::kIrqLogDrop);

  // Every slot, the close sequencer and the row sequencer together, twice. A quiet tick
  // between the two lets the checkers see each recovery end in idle.
  constexpr int kBurstTicks = 2;
  std::array<uint32_t, 16> pulses{};
  vpiHandle pulse_bits = probe.handle("brn_top.u_sys.log_drop_pulse");
  bool counting        = true;
  env.add_hook([&](uint64_t) {
    if (!counting || !pulse_bits) return;
    const uint64_t bits = probe.get(pulse_bits);
    for (std::size_t source = 0; source < pulses.size(); ++source) pulses[source] += (bits >> source) & 1;
  });
  std::vector<const IllegalState*> all;
  for (const IllegalState& state : states) all.push_back(&state);
  for (int tick = 0; tick < kBurstTicks; ++tick) {
    REQUIRE(force_for_one_tick(env, probe, all));
    env.run(1);
  }
  const uint32_t raised = kBurstTicks * static_cast<uint32_t>(states.size());
  env.run(500);
  const uint32_t expected = fifo_drops + raised;
  const uint32_t dropped  = env.read(reg::kLogDropped);
  std::printf("  %d entries behind the stall, %u raised in %d ticks with the FIFO full: LOG_DROPPED %u, expected %u\n",
              kFills, raised, kBurstTicks, dropped, expected);
  counting = false;
  std::printf("  drop pulses by source in the burst:");
  for (uint32_t count : pulses) std::printf(" %u", count);
  std::printf("\n");
  CHECK_EQ(dropped, expected);
  CHECK_EQ(env.outputs().tvalid, true);
  CHECK(!env.sink().mid_packet() || env.sink().current_type() == kPacketLog);

  // Release: the 32 kept entries, then one LOG_OVERFLOW with the FIFO's own drops
  env.sink().clear_holds();
  env.run(5000);
  const std::vector<LogEntry> entries = entries_from(env.epoch(), first_packet);
  std::printf("  %zu entries sent after the release\n", entries.size());
  REQUIRE(entries.size() == std::size_t(kLogFifoEntries + 1));
  for (int index = 0; index < kLogFifoEntries; ++index) {
    CHECK_EQ(int(entries[index].code), int(reg::kLogFsmRecover));
    CHECK_EQ(entries[index].argument, kUnitCoinc);
    if (index > 0) CHECK_EQ(entries[index].mtime - entries[index - 1].mtime, kFillGap);
  }
  const LogEntry& overflow = entries.back();
  std::printf("  LOG_OVERFLOW argument %u\n", overflow.argument);
  CHECK_EQ(int(overflow.code), 0xFF);
  // Each unit hands at least its first entry of the burst to the FIFO, the rest may be
  // lost in the unit, so only the total is exact.
  CHECK_GE(overflow.argument, fifo_drops + 3);
  CHECK_LE(overflow.argument, expected);
  CHECK_EQ(env.read(reg::kLogDropped), expected);
  CHECK(env.write_ok(reg::kLogDropped, 0));
  CHECK_EQ(env.read(reg::kLogDropped), 0u);
  env.check_clean();
}

// No unit can raise an entry by itself in the first tick after reset, so the output
// registers of the histogram and classifier units are written through public access
// after the last reset edge. The coincidence unit is left out because its checker
// asserts that it offers nothing in that tick. Each entry must be held and taken in
// priority order from the second tick on.
TEST_CASE(log_entry_first_tick) {
  BenchOptions options;
  options.rate         = 1000;
  options.backpressure = Backpressure{1.0, 0.0, 0, 0};
  Bench bench(options);
  TopEnv& env = bench.env();

  Probe probe;
  struct Source {
    const char* unit;
    uint32_t    code;
    vpiHandle   valid = nullptr;
    vpiHandle   data  = nullptr;
  };
  std::array<Source, 2> sources{{{"u_bnn.u_log", kUnitBnn}, {"u_hist", kUnitHist}}};
  for (Source& source : sources) {
    source.valid = probe.handle(std::string("brn_top.") + source.unit + ".log_valid_reg");
    source.data  = probe.handle(std::string("brn_top.") + source.unit + ".log_data_reg");
    REQUIRE(source.valid && source.data);
  }

  env.reset();
  const uint64_t origin = env.epoch().origin;
  for (const Source& source : sources) {
    probe.put(source.data, uint64_t{reg::kLogFsmRecover} << 24 | source.code);
    probe.put(source.valid, 1);
  }
  const int first = env.axil().write(reg::kCtrl, reg::kCtrlLogEn, 0xF, true);
  env.run_until([&] { return env.axil().idle(); }, 5000);
  CHECK_EQ(env.axil().result(first).offer_tick, origin);
  CHECK_EQ(int(env.axil().result(first).resp), int(kRespOkay));
  REQUIRE(bench.boot(false));
  env.run(5000);

  // Histogram, then classifier: taken in the second and third tick
  const std::vector<LogEntry> entries = log_entries(env.epoch());
  REQUIRE(entries.size() >= 2u);
  const uint32_t order[] = {kUnitHist, kUnitBnn};
  for (int index = 0; index < 2; ++index) {
    CHECK_EQ(int(entries[index].code), int(reg::kLogFsmRecover));
    CHECK_EQ(entries[index].argument, order[index]);
    CHECK_EQ(entries[index].mtime, uint64_t(index + 1));
  }
  int recovered = 0;
  for (const LogEntry& entry : entries) recovered += entry.code == reg::kLogFsmRecover;
  CHECK_EQ(recovered, 2);
  CHECK_EQ(env.read(reg::kLogDropped), 0u);
  CHECK_EQ(env.read(reg::kIrqStatus) & reg::kIrqLogDrop, 0u);
  CHECK(env.epoch().packets.front().type == kPacketLog);
  env.check_clean();
}

// ---- Activity with raw events and housekeeping on ----------------------------------------------

TEST_CASE(measure_activity_raw_1k) {
  // The PPS edges come far more often than in flight to give housekeeping packets, so
  // periods are made long enough that they do not also end a period each.
  BenchOptions options;
  options.rate       = 1000;
  options.budget     = 400000000;
  options.period_len = 60;
  Bench bench(options);
  TopEnv& env = bench.env();
  Image image = bench.image_a();
  image.params.prescale.fill(1);
  image.params.token_bucket = 1;
  replace_image_a(bench, image);
  TelemetrySetup setup;
  setup.rate      = 65535;
  setup.burst     = 255;
  setup.hk_period = 1;
  bench.reset_and_configure();
  REQUIRE(bench.boot(false));
  start_telemetry(bench, setup);
  env.run(20000);

  Probe probe;
  std::string path;
  if (!plusarg_value("names", path)) path = "build/top/tb_telemetry/names.txt";
  REQUIRE(probe.load_names(path));
  ActivitySampler activity(probe);
  CHECK_GE(activity.selects.size(), 3u);

  const uint64_t window = plusarg_number("window", 3200000);
  CHECK(env.write_ok(reg::kActClear, 1));
  activity.attach(env);
  const uint64_t start = env.now();
  const std::size_t packets_before = env.epoch().packets.size();
  const int edges = 8;
  for (int edge = 0; edge < edges; ++edge) {
    env.pps_at(start + (edge + 1) * (window / (edges + 1)));
  }
  env.run(window);
  const uint32_t ticks = env.read(reg::kActTicks);

  const std::regex limited("u_feat|u_bnn|u_hist");
  const auto sampled = static_cast<unsigned long long>(activity.sampled);
  for (std::size_t gate = 0; gate < activity.gates.size(); ++gate) {
    const double percent = activity.percent(activity.gates[gate]);
    std::printf("TARGET activity_raw_1k public %s: %.4f %% of %llu ticks%s\n", activity.gates[gate].name.c_str(),
                percent, sampled, gate < 3 ? ", limit 1 %" : "");
    if (gate < 3) CHECK_LE(percent, 1.0);
  }
  for (const ActivitySampler::Sampled& entry : activity.selects) {
    if (!std::regex_search(entry.name, limited)) continue;
    const double percent = activity.percent(entry);
    std::printf("TARGET activity_raw_1k public %s select: %.4f %% of %llu ticks, limit 1 %%\n", entry.name.c_str(),
                percent, sampled);
    CHECK_LE(percent, 1.0);
  }
  struct Item {
    const char* name;
    uint16_t    address;
  };
  const Item items[] = {{"feature gate", reg::kActFeat},   {"classifier gate", reg::kActBnn},
                        {"histogram gate", reg::kActHist}, {"network select", reg::kSelNetwork},
                        {"queue select", reg::kSelQueue},  {"counter select", reg::kSelCounters},
                        {"telemetry gate", reg::kActTlm},  {"configuration gate", reg::kActCfg}};
  CHECK_GE(ticks, uint32_t(window));
  for (const Item& item : items) {
    const uint32_t active = env.read(item.address);
    const double percent  = 100.0 * active / std::max<uint32_t>(ticks, 1);
    const bool limited_item = item.address != reg::kActTlm && item.address != reg::kActCfg;
    std::printf("TARGET activity_raw_1k %s: %.4f %% of %u ticks%s\n", item.name, percent, ticks,
                limited_item ? ", limit 1 %" : "");
    if (limited_item) CHECK_LE(percent, 1.0);
  }

  // The raw events and housekeeping packets were really on.
  int raw = 0;
  int housekeeping = 0;
  for (std::size_t index = packets_before; index < env.epoch().packets.size(); ++index) {
    raw += env.epoch().packets[index].type == kPacketRaw;
    housekeeping += env.epoch().packets[index].type == kPacketHousekeep;
  }
  std::printf("  %d raw-event and %d housekeeping packets in the window, %llu particles\n", raw, housekeeping,
              static_cast<unsigned long long>(env.generator().particles_between(start, env.now())));
  CHECK_GT(raw, 0);
  CHECK_GE(housekeeping, edges - 1);
  env.check_clean();
}

int main(int argc, char** argv) { return brn::run(argc, argv); }
