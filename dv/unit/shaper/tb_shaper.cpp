// ============================================================================
// tb_shaper.cpp : shaper unit tests against the integer and double models
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <set>
#include <type_traits>
#include <utility>
#include <vector>

#include "shaper_bench.h"

using namespace shaper;

namespace {

// ---- Common set-up -----------------------------------------------------------------

// Settings drawn over the legal range, now and then outside it (clamped by the design).
Words random_words(std::mt19937_64& rng, double& tau_out) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::uniform_int_distribution<int> rise_legal(8, 64);
  std::uniform_int_distribution<int> flat_legal(4, 32);
  const int rise = unit(rng) < 0.85 ? rise_legal(rng) : int(rng() & 0x7f);
  const int flat = unit(rng) < 0.85 ? flat_legal(rng) : int(rng() & 0x3f);
  const int pre = unit(rng) < 0.5 ? 0 : int(rng() & 0xff);
  const double tau = std::uniform_real_distribution<double>(10.0, 200.0)(rng);
  tau_out = tau;
  const int64_t pz = unit(rng) < 0.85 ? pz_for_tau(tau) : int64_t(rng() & 0xffffff);
  int64_t gain;
  int shift;
  const int k = std::clamp(rise, 8, 64);
  if (unit(rng) < 0.85) {
    norm_for(k, pz, std::uniform_real_distribution<double>(0.5, 4.0)(rng), gain, shift);
  } else {
    gain = int64_t(rng() & 0xffff);
    shift = int(rng() % 64);
  }
  return make_words(rise, flat, pre, pz, gain, shift);
}

// Pulses with a trigger a sample or two after the start; some arrive in pairs.
void fill_pulses(std::mt19937_64& rng, ChannelSource& src, int64_t from, int64_t to, double spacing,
                 double pair_rate, double stray_rate) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::exponential_distribution<double> gap(1.0 / spacing);
  std::exponential_distribution<double> amplitude(1.0 / 2500.0);
  double t = double(from) + gap(rng);
  while (t < double(to)) {
    const double amp = std::min(11000.0, 20.0 + amplitude(rng));
    src.pulses.push_back({t, amp});
    if (unit(rng) < 0.9) src.triggers.insert(int64_t(std::ceil(t)) + int64_t(rng() % 3));
    if (unit(rng) < pair_rate) {
      const double second = t + std::uniform_real_distribution<double>(3.0, 110.0)(rng);
      src.pulses.push_back({second, std::min(11000.0, 20.0 + amplitude(rng))});
      src.triggers.insert(int64_t(std::ceil(second)) + 1);
      t = second;
    }
    t += gap(rng);
  }
  for (int64_t n = from; n < to; ++n)
    if (unit(rng) < stray_rate) src.triggers.insert(n);
  std::sort(src.pulses.begin(), src.pulses.end(),
            [](const Pulse& a, const Pulse& b) { return a.start < b.start; });
}

void start(Bench& bench) {
  bench.reset();
  bench.wait_init();
}

// Program one bank of all lanes and run idle samples of `bank` until the writes are in.
void program(Bench& bench, Stream& stream, int bank, const Words words[kLanes]) {
  for (int lane = 0; lane < kLanes; ++lane) bench.queue_words(bank, lane, words[lane]);
  while (bench.writes_pending()) stream.tick();
}

void flush(Stream& stream, int ticks = 4 * 110 + 64) { stream.run(ticks); }

void check_all_triggers_answered(Bench& bench) {
  for (int lane = 0; lane < kLanes; ++lane)
    CHECK_EQ(uint64_t(bench.got[lane].size()), bench.triggers_sent[lane]);
}

const Result* find_tag(const std::vector<Result>& results, uint64_t tag) {
  for (const Result& result : results)
    if (result.tag == tag) return &result;
  return nullptr;
}

// ---- Random traffic against the exact model ------------------------------------------

void random_traffic(double frame_jump_rate, double gap_rate, int ticks) {
  Bench bench;
  start(bench);
  auto& rng = bench.rng();
  Stream stream(bench);
  stream.frame_jump_rate = frame_jump_rate;
  stream.gap_rate = gap_rate;
  bench.log_ready_rate = 0.5;

  Words words[kLanes];
  double tau[kLanes];
  for (int lane = 0; lane < kLanes; ++lane) words[lane] = random_words(rng, tau[lane]);
  program(bench, stream, 0, words);

  const int64_t horizon = ticks / 4 + 2000;
  for (int lane = 0; lane < kLanes; ++lane) {
    for (int channel = 0; channel < kChannels; ++channel) {
      ChannelSource& src = stream.source[lane][channel];
      src.tau = tau[lane];
      src.tau_rise = std::uniform_real_distribution<double>(0.3, 2.5)(rng);
      src.noise = std::uniform_real_distribution<double>(0.0, 4.0)(rng);
      src.offset = std::uniform_real_distribution<double>(-3.0, 3.0)(rng);
      fill_pulses(rng, src, src.index + 10, horizon, 160.0, 0.2, 0.002);
    }
  }

  // Bank switches with new settings, some of them keeping RISE, FLAT and PZ
  int done = 0;
  while (done < ticks) {
    const int run = 3000 + int(rng() % 2000);
    stream.run(run);
    done += run;
    const int next = stream.bank ^ 1;
    for (int lane = 0; lane < kLanes; ++lane) {
      Words fresh = random_words(rng, tau[lane]);
      if (rng() % 3 == 0) {
        fresh.shape = (fresh.shape & 0xff0000u) | (words[lane].shape & 0xffffu);
        fresh.pz = words[lane].pz;
      }
      words[lane] = fresh;
      bench.queue_words(next, lane, fresh);
    }
    while (bench.writes_pending()) {
      stream.tick();
      ++done;
    }
    stream.bank = next;
    stream.toggle_parity();
  }

  // Stop triggering and let every capture close
  for (int lane = 0; lane < kLanes; ++lane)
    for (int channel = 0; channel < kChannels; ++channel) stream.source[lane][channel].triggers.clear();
  flush(stream, 4 * 200);

  bench.compare("random traffic");
  check_all_triggers_answered(bench);
  CHECK(bench.log_entries.empty());
  uint64_t total = 0;
  for (int lane = 0; lane < kLanes; ++lane) total += bench.got[lane].size();
  CHECK_GT(total, uint64_t(400));
}

}  // namespace

// ---- Accuracy at every setting -----------------------------------------------------------

// Noiseless pulses at all 57 x 29 RISE and FLAT settings, four lanes at a time. The height
// is compared with the same filter in double precision (M = PZ / 256 exactly, the same window,
// H = Q G / 2^S as a real number) on the same samples. The same filter fed with the pulse
// before ADC rounding is printed for information.
TEST_CASE(accuracy_all_settings) {
  Bench bench;
  start(bench);
  auto& rng = bench.rng();
  Stream stream(bench);

  std::vector<std::pair<int, int>> configs;
  for (int k = 8; k <= 64; ++k)
    for (int m = 4; m <= 32; ++m) configs.push_back({k, m});
  const int rounds = int((configs.size() + kLanes - 1) / kLanes);
  constexpr int kPulses = 2;

  struct LaneSetup {
    int k = 8;
    int m = 4;
    int64_t pz = 0;
    int64_t gain = 0;
    int shift = 0;
    double tau = 20.0;
    int config = 0;
  };
  auto draw = [&](int round, LaneSetup previous[kLanes], LaneSetup setup[kLanes]) {
    for (int lane = 0; lane < kLanes; ++lane) {
      const int index = std::min<int>(round * kLanes + lane, int(configs.size()) - 1);
      LaneSetup& s = setup[lane];
      s.config = index;
      s.k = configs[index].first;
      s.m = configs[index].second;
      s.tau = std::uniform_real_distribution<double>(12.0, 64.0)(rng);
      s.pz = pz_for_tau(s.tau);
      if (s.pz == previous[lane].pz) ++s.pz;
      norm_for(s.k, s.pz, 4.0, s.gain, s.shift);
    }
  };

  // Double filters per channel: same integer samples, and the pulse before rounding
  DoubleFilter same[kLanes][kChannels];
  DoubleFilter ideal[kLanes][kChannels];
  int last_bank[kLanes][kChannels];
  for (auto& row : last_bank) std::fill(std::begin(row), std::end(row), -1);

  struct Open {
    int64_t trigger = 0;
    double same_peak = 0.0;
    double ideal_peak = 0.0;
    uint64_t tag = 0;
    int config = 0;
    LaneSetup setup;
  };
  struct Measured {
    double same = 0.0;
    double ideal = 0.0;
    int config = 0;
  };
  std::vector<Open> open[kLanes][kChannels];
  std::map<std::pair<int, uint64_t>, Measured> expected;
  LaneSetup current[kLanes];

  bench.on_sample = [&](int lane, int slot, int64_t index, int value, bool trigger, uint64_t tag) {
    const LaneSetup& s = current[lane];
    const int bank = int((tag >> 33) & 1);
    if (bank != last_bank[lane][slot]) {
      same[lane][slot].restart();
      ideal[lane][slot].restart();
      last_bank[lane][slot] = bank;
    }
    const int l = s.k + s.m;
    const double m = double(s.pz) / 256.0;
    const double q_same = same[lane][slot].step(double(value), s.k, l, m);
    const double q_ideal = ideal[lane][slot].step(stream.source[lane][slot].ideal(index), s.k, l, m);
    if (trigger) {
      Open entry;
      entry.trigger = index;
      entry.tag = tag;
      entry.config = s.config;
      entry.setup = s;
      open[lane][slot].push_back(entry);
    }
    auto& list = open[lane][slot];
    for (auto it = list.begin(); it != list.end();) {
      const int64_t distance = index - it->trigger;
      const int il = it->setup.k + it->setup.m;
      if (distance == it->setup.k) {
        it->same_peak = q_same;
        it->ideal_peak = q_ideal;
      } else if (distance > it->setup.k) {
        it->same_peak = std::max(it->same_peak, q_same);
        it->ideal_peak = std::max(it->ideal_peak, q_ideal);
      }
      if (distance == il) {
        const double scale = 256.0 * double(it->setup.gain) / std::ldexp(1.0, it->setup.shift);
        expected[{lane, it->tag}] = {it->same_peak * scale, it->ideal_peak * scale, it->config};
        it = list.erase(it);
      } else {
        ++it;
      }
    }
  };

  LaneSetup next[kLanes];
  draw(0, current, next);
  {
    Words words[kLanes];
    for (int lane = 0; lane < kLanes; ++lane)
      words[lane] = make_words(next[lane].k, next[lane].m, 0, next[lane].pz, next[lane].gain,
                               next[lane].shift);
    program(bench, stream, 1, words);
  }

  for (int round = 0; round < rounds; ++round) {
    stream.bank ^= 1;
    for (int lane = 0; lane < kLanes; ++lane) current[lane] = next[lane];

    int longest = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      const LaneSetup& s = current[lane];
      const int l = s.k + s.m;
      const int spacing = std::max(s.k + l + 24, int(std::ceil(4.0 * s.tau)));
      const int settle = 2 * s.k + s.m;
      for (int channel = 0; channel < kChannels; ++channel) {
        ChannelSource& src = stream.source[lane][channel];
        src.tau = s.tau;
        src.tau_rise = std::uniform_real_distribution<double>(0.3, 1.5)(rng);
        const int64_t base = src.index + settle + 6;
        for (int pulse = 0; pulse < kPulses; ++pulse) {
          const double t0 = double(base + pulse * spacing) + std::uniform_real_distribution<double>(0, 1)(rng);
          const double amp = std::uniform_real_distribution<double>(50.0, 12000.0)(rng);
          src.pulses.push_back({t0, amp});
          src.triggers.insert(int64_t(std::ceil(t0)) + 1);
        }
      }
      longest = std::max(longest, settle + 6 + kPulses * spacing + 8);
    }

    if (round + 1 < rounds) {
      draw(round + 1, current, next);
      for (int lane = 0; lane < kLanes; ++lane)
        bench.queue_words(stream.bank ^ 1, lane,
                          make_words(next[lane].k, next[lane].m, 0, next[lane].pz, next[lane].gain,
                                     next[lane].shift));
    }
    stream.run(4 * longest);
    while (bench.writes_pending()) stream.tick();
  }
  flush(stream);

  // ---- Figures ----
  double sum_same = 0.0;
  double max_same = 0.0;
  double sum_ideal = 0.0;
  double max_ideal = 0.0;
  uint64_t count = 0;
  uint64_t missing = 0;
  uint64_t flagged = 0;
  uint64_t saturated = 0;
  std::set<int> covered;
  for (const auto& [key, measured] : expected) {
    const Result* result = find_tag(bench.got[key.first], key.second);
    if (result == nullptr) {
      ++missing;
      continue;
    }
    if (result->pileup || result->settle) {
      ++flagged;
      continue;
    }
    if (measured.same > 65535.0 || measured.same < 0.0) {
      ++saturated;
      continue;
    }
    const double dev_same = double(result->height) - measured.same;
    const double dev_ideal = double(result->height) - measured.ideal;
    sum_same += dev_same * dev_same;
    sum_ideal += dev_ideal * dev_ideal;
    max_same = std::max(max_same, std::fabs(dev_same));
    max_ideal = std::max(max_ideal, std::fabs(dev_ideal));
    covered.insert(measured.config);
    ++count;
  }
  const double rms_same = count ? std::sqrt(sum_same / double(count)) : 0.0;
  const double rms_ideal = count ? std::sqrt(sum_ideal / double(count)) : 0.0;
  std::printf("shaper accuracy: %zu of %zu settings, %llu pulses, rms %.3f LSB, max %.3f LSB "
              "(target 0.5 rms, 2 max)\n",
              covered.size(), configs.size(), static_cast<unsigned long long>(count), rms_same,
              max_same);
  std::printf("shaper accuracy, pulse before ADC rounding (information): rms %.3f LSB, max %.3f LSB\n",
              rms_ideal, max_ideal);

  CHECK_EQ(covered.size(), configs.size());
  CHECK_EQ(missing, uint64_t(0));
  CHECK_EQ(flagged, uint64_t(0));
  CHECK_EQ(saturated, uint64_t(0));
  CHECK_GE(count, uint64_t(configs.size() * kPulses * kChannels));
  CHECK_LE(rms_same, 0.5);
  CHECK_LE(max_same, 2.0);
  bench.compare("accuracy stream");
  check_all_triggers_answered(bench);
}

// ---- Exact model on random traffic ------------------------------------------------------

TEST_CASE(exact_random) { random_traffic(0.0, 0.01, 60000); }

// Frame markers at unexpected slots bring one channel back one or two ticks apart.
TEST_CASE(exact_irregular_slots) { random_traffic(0.25, 0.02, 30000); }

// ---- Pile-up at the interval edges --------------------------------------------------------

TEST_CASE(pileup_edges) {
  Bench bench;
  start(bench);
  Stream stream(bench);
  struct LaneSet {
    int k, m, pre;
  };
  const LaneSet sets[kLanes] = {{16, 8, 0}, {16, 8, 40}, {20, 10, 0}, {12, 6, 30}};
  Words words[kLanes];
  for (int lane = 0; lane < kLanes; ++lane) {
    const int64_t pz = pz_for_tau(40.0);
    int64_t gain;
    int shift;
    norm_for(sets[lane].k, pz, 2.0, gain, shift);
    words[lane] = make_words(sets[lane].k, sets[lane].m, sets[lane].pre, pz, gain, shift);
  }
  program(bench, stream, 0, words);

  // Pairs of triggers at distances P-1, P, P+1, l and l+1 on every lane
  struct Pair {
    int lane;
    int channel;
    int64_t first;
    int64_t second;
    int distance;
  };
  std::vector<Pair> pairs;
  for (int lane = 0; lane < kLanes; ++lane) {
    const int l = sets[lane].k + sets[lane].m;
    const int p = std::max(sets[lane].pre, l);
    const int distances[5] = {p - 1, p, p + 1, l, l + 1};
    for (int index = 0; index < 5; ++index) {
      const int channel = index % kChannels;
      ChannelSource& src = stream.source[lane][channel];
      src.tau = 40.0;
      src.tau_rise = 0.8;
      const int64_t first = stream.index(lane, channel) + 200 + 400 * (index / kChannels);
      const int64_t second = first + distances[index];
      src.pulses.push_back({double(first) - 1.4, 3000.0});
      src.pulses.push_back({double(second) - 1.4, 2000.0});
      src.triggers.insert(first);
      src.triggers.insert(second);
      pairs.push_back({lane, channel, first, second, distances[index]});
    }
  }

  std::map<std::tuple<int, int, int64_t>, uint64_t> tag_of;
  bench.on_sample = [&](int lane, int slot, int64_t index, int, bool trigger, uint64_t tag) {
    if (trigger) tag_of[{lane, slot, index}] = tag;
  };
  stream.run(4 * 1000);
  flush(stream);

  for (const Pair& pair : pairs) {
    const int l = sets[pair.lane].k + sets[pair.lane].m;
    const int p = std::max(sets[pair.lane].pre, l);
    const Result* first = find_tag(bench.got[pair.lane], tag_of[{pair.lane, pair.channel, pair.first}]);
    const Result* second = find_tag(bench.got[pair.lane], tag_of[{pair.lane, pair.channel, pair.second}]);
    REQUIRE(first != nullptr);
    REQUIRE(second != nullptr);
    if (first->pileup != (pair.distance <= l) || second->pileup != (pair.distance <= p)) {
      FAIL_CHECK("lane " << pair.lane << " distance " << pair.distance << " (l " << l << ", P " << p
                         << "): first pileup " << first->pileup << ", second pileup " << second->pileup);
    }
    CHECK(!first->settle && !second->settle);
    if (!first->pileup) CHECK_GT(first->height, 0);
    if (!second->pileup) CHECK_GT(second->height, 0);
  }
  bench.compare("pile-up edges");
  check_all_triggers_answered(bench);
}

// ---- Setting change in mid-stream -----------------------------------------------------------

TEST_CASE(setting_change_settle) {
  Bench bench;
  start(bench);
  Stream stream(bench);
  const int64_t pz_a = pz_for_tau(40.0);
  const int64_t pz_b = pz_for_tau(55.0);
  int64_t gain;
  int shift;
  norm_for(16, pz_a, 2.0, gain, shift);
  Words bank0[kLanes];
  Words bank1[kLanes];
  for (int lane = 0; lane < kLanes; ++lane) bank0[lane] = make_words(16, 8, 0, pz_a, gain, shift);
  bank1[0] = make_words(24, 8, 0, pz_a, gain, shift);           // RISE changes
  bank1[1] = make_words(16, 8, 0, pz_b, gain, shift);           // PZ changes
  bank1[2] = make_words(16, 8, 50, pz_a, gain + 7, shift);      // only PILEUP_PRE and gain change
  bank1[3] = make_words(16, 20, 0, pz_a, gain, shift);          // FLAT changes
  program(bench, stream, 0, bank0);
  for (int lane = 0; lane < kLanes; ++lane) bench.queue_words(1, lane, bank1[lane]);
  while (bench.writes_pending()) stream.tick();

  // Every channel: a capture open across the switch, then triggers every 40 samples
  while (stream.slot != 0) stream.tick();
  const int64_t lead = 300;
  const int spacing = 40;
  int64_t switch_index[kLanes][kChannels];
  for (int lane = 0; lane < kLanes; ++lane) {
    for (int channel = 0; channel < kChannels; ++channel) {
      ChannelSource& src = stream.source[lane][channel];
      src.tau = 40.0;
      const int64_t at = stream.index(lane, channel) + lead;
      switch_index[lane][channel] = at;
      src.pulses.push_back({double(at) - 6.5, 2500.0});
      src.triggers.insert(at - 5);
      for (int step = 1; step <= 6; ++step) {
        src.pulses.push_back({double(at + spacing * step) - 0.5, 1500.0});
        src.triggers.insert(at + spacing * step);
      }
    }
  }

  std::map<std::tuple<int, int, int64_t>, uint64_t> tag_of;
  bench.on_sample = [&](int lane, int slot, int64_t index, int, bool trigger, uint64_t tag) {
    if (trigger) tag_of[{lane, slot, index}] = tag;
  };

  // Switch the bank when lane 0 channel 0 reaches its switch sample
  while (stream.index(0, 0) < switch_index[0][0] || stream.slot != 0) stream.tick();
  stream.bank = 1;
  stream.toggle_parity();
  stream.run(4 * 400);
  flush(stream);

  for (int lane = 0; lane < kLanes; ++lane) {
    const bool restarts = lane != 2;
    const Settings s = Settings::from(bank1[lane]);
    for (int channel = 0; channel < kChannels; ++channel) {
      const int64_t at = switch_index[lane][channel];
      const Result* open_capture = find_tag(bench.got[lane], tag_of[{lane, channel, at - 5}]);
      REQUIRE(open_capture != nullptr);
      CHECK_EQ(open_capture->settle, restarts);
      if (restarts) CHECK_EQ(open_capture->height, 0);
      for (int step = 1; step <= 6; ++step) {
        const Result* result = find_tag(bench.got[lane], tag_of[{lane, channel, at + spacing * step}]);
        REQUIRE(result != nullptr);
        // The first new-bank sample of a channel is its first filter sample
        const bool in_settle = restarts && (spacing * step < 2 * s.k() + s.m());
        if (result->settle != in_settle)
          FAIL_CHECK("lane " << lane << " channel " << channel << " trigger +" << spacing * step
                             << " settle " << result->settle << " expected " << in_settle);
      }
    }
  }
  bench.compare("setting change");
  check_all_triggers_answered(bench);
}

// ---- Uncorrectable delay word ------------------------------------------------------------------

namespace {

// The restart sample is not predicted from the pipeline: the model is replayed from the
// moment of the upset with the restart at each candidate sample, and one must match.
void delay_word_case(bool u_line) {
  Bench bench;
  start(bench);
  auto& rng = bench.rng();
  Stream stream(bench);
  Words words[kLanes];
  for (int lane = 0; lane < kLanes; ++lane) {
    int64_t gain;
    int shift;
    const int64_t pz = pz_for_tau(40.0);
    norm_for(20, pz, 2.0, gain, shift);
    words[lane] = make_words(20, 10, 0, pz, gain, shift);
  }
  program(bench, stream, 0, words);
  for (int lane = 0; lane < kLanes; ++lane) {
    for (int channel = 0; channel < kChannels; ++channel) {
      ChannelSource& src = stream.source[lane][channel];
      src.tau = 40.0;
      src.noise = 1.0;
      fill_pulses(rng, src, src.index + 5, src.index + 3000, 90.0, 0.0, 0.0);
    }
  }
  const int lane = 1;
  const int channel = 2;
  stream.run(4 * 1000);

  // A capture open at the upset and triggers inside the settle time that follows
  ChannelSource& target = stream.source[lane][channel];
  const int64_t here = target.index;
  target.pulses.push_back({double(here) + 2.5, 4000.0});
  target.triggers.insert(here + 4);
  for (int64_t n = here + 10; n < here + 80; n += 9) {
    target.pulses.push_back({double(n) - 0.5, 1000.0});
    target.triggers.insert(n);
  }
  std::sort(target.pulses.begin(), target.pulses.end(),
            [](const Pulse& a, const Pulse& b) { return a.start < b.start; });
  while (target.index < here + 12) stream.tick();

  // Two flipped bits in every delay word of the channel
  const Model snapshot = bench.model();
  size_t base[kLanes];
  for (int index = 0; index < kLanes; ++index) base[index] = bench.want[index].size();
  const int64_t planted_at = bench.model().count(lane, channel);
  if (u_line) {
    SHAPER_ON_LANE(bench.root(), lane, u_filter__DOT__u_delay__DOT__u_u_line__DOT__u_ram__DOT__mem,
                   for (int word = 0; word < 128; ++word) signal[channel * 128 + word] ^= 0x3u);
  } else {
    SHAPER_ON_LANE(bench.root(), lane, u_filter__DOT__u_delay__DOT__u_v_line__DOT__u_ram__DOT__mem,
                   for (int word = 0; word < 64; ++word) signal[channel * 64 + word] ^= 0x3u);
  }

  struct Recorded {
    bool run;
    int slot;
    int value[kLanes];
    bool trigger[kLanes];
    uint64_t tag;
  };
  std::vector<Recorded> record;
  bench.on_sample = [&](int lane_index, int slot, int64_t, int value, bool trigger, uint64_t tag) {
    if (lane_index == 0) record.push_back({true, slot, {}, {}, tag});
    record.back().value[lane_index] = value;
    record.back().trigger[lane_index] = trigger;
  };
  stream.run(4 * 400);
  for (int l = 0; l < kLanes; ++l)
    for (int c = 0; c < kChannels; ++c) stream.source[l][c].triggers.clear();
  flush(stream);

  // Channel results after the upset: some settle, and one restart point explains all
  int settled = 0;
  for (size_t index = base[lane]; index < bench.got[lane].size(); ++index)
    if (bench.got[lane][index].slot == channel && bench.got[lane][index].settle) ++settled;
  CHECK_GE(settled, 2);

  int matches = 0;
  for (int64_t candidate = planted_at - 4; candidate <= planted_at + 4; ++candidate) {
    Model replay = snapshot;
    std::vector<Result> out[kLanes];
    for (int index = 0; index < kLanes; ++index)
      out[index].assign(bench.want[index].begin(), bench.want[index].begin() + base[index]);
    for (const Recorded& rec : record) {
      for (int l = 0; l < kLanes; ++l) {
        const bool forced = l == lane && rec.slot == channel && replay.count(l, channel) == candidate;
        replay.sample(l, rec.run, rec.slot, rec.value[l], rec.trigger[l], rec.tag, false, forced, out[l]);
      }
    }
    bool all = true;
    for (int l = 0; l < kLanes; ++l) all = all && out[l] == bench.got[l];
    if (all) ++matches;
  }
  if (matches == 0) FAIL_CHECK("no restart point explains the results after the upset");
  check_all_triggers_answered(bench);
}

}  // namespace

TEST_CASE(delay_word_uncorrectable_v_line) { delay_word_case(false); }

TEST_CASE(delay_word_uncorrectable_u_line) { delay_word_case(true); }

// ---- Four lanes in one tick ---------------------------------------------------------------------

TEST_CASE(four_lanes_one_tick) {
  Bench bench;
  start(bench);
  Stream stream(bench);
  Words words[kLanes];
  for (int lane = 0; lane < kLanes; ++lane) {
    int64_t gain;
    int shift;
    const int64_t pz = pz_for_tau(30.0);
    norm_for(8 + 8 * lane, pz, 3.0, gain, shift);
    words[lane] = make_words(8 + 8 * lane, 4 + lane, 0, pz, gain, shift);
  }
  program(bench, stream, 0, words);

  // A completed capture leaves 17 ticks after its sample nt + l arrived, which with
  // regular slots is 4 l ticks after the trigger sample
  std::vector<uint64_t> arrival[kLanes];
  bench.on_result = [&](int lane, const Result&, uint64_t tick) { arrival[lane].push_back(tick); };
  for (int repeat = 0; repeat < 8; ++repeat) {
    const int channel = repeat % kChannels;
    const int64_t at = stream.index(0, channel) + 150;
    for (int lane = 0; lane < kLanes; ++lane) {
      ChannelSource& src = stream.source[lane][channel];
      src.tau = 30.0;
      src.pulses.push_back({double(at) - 1.3, 1000.0 + 1500.0 * lane});
      src.triggers.insert(at);
    }
    // Every lane's channel sits at the same sample index, so the triggers share a tick
    for (int lane = 1; lane < kLanes; ++lane) CHECK_EQ(stream.index(lane, channel), stream.index(0, channel));
    stream.run(4 * 160);
  }
  flush(stream);
  stream.run(4 * 200);
  bench.compare("four lanes");
  for (int lane = 0; lane < kLanes; ++lane) {
    const int l = Settings::from(words[lane]).l();
    for (size_t index = 0; index < arrival[lane].size() && index < bench.got[lane].size(); ++index) {
      const uint64_t trigger_tick = bench.got[lane][index].tag & 0xffffffffu;
      CHECK_EQ(arrival[lane][index], trigger_tick + 4 * uint64_t(l) + 17);
    }
  }
  check_all_triggers_answered(bench);
  for (int lane = 0; lane < kLanes; ++lane) {
    for (const Result& result : bench.got[lane]) {
      CHECK(!result.pileup && !result.settle);
      CHECK_GT(result.height, 0);
    }
    CHECK_EQ(bench.got[lane].size(), size_t(8));
  }
  // Each tag was triggered on all four lanes in one tick
  for (int lane = 1; lane < kLanes; ++lane)
    for (size_t index = 0; index < bench.got[lane].size() && index < bench.got[0].size(); ++index)
      CHECK_EQ(bench.got[lane][index].tag, bench.got[0][index].tag);
}

// ---- Reset in mid-traffic ---------------------------------------------------------------------------

TEST_CASE(reset_mid_traffic) {
  Bench bench;
  start(bench);
  auto& rng = bench.rng();
  Stream stream(bench);
  Words words[kLanes];
  double tau[kLanes];
  for (int lane = 0; lane < kLanes; ++lane) words[lane] = random_words(rng, tau[lane]);
  program(bench, stream, 0, words);
  for (int lane = 0; lane < kLanes; ++lane)
    for (int channel = 0; channel < kChannels; ++channel) {
      ChannelSource& src = stream.source[lane][channel];
      src.tau = tau[lane];
      fill_pulses(rng, src, src.index + 5, src.index + 8000, 60.0, 0.3, 0.01);
    }
  stream.run(4 * 700 + 3);

  // Reset for five ticks with samples and triggers still arriving
  std::vector<Result> got_before[kLanes];
  std::vector<Result> want_before[kLanes];
  for (int tick = 0; tick < 5; ++tick) {
    TickInput in;
    in.slot = tick & 3;
    for (int lane = 0; lane < kLanes; ++lane) in.trigger[lane] = true;
    bench.step(in, false);
    if (tick > 0) {
      CHECK_EQ(int(bench.dut().pk_valid), 0);
      CHECK_EQ(int(bench.dut().m_log_valid), 0);
      CHECK_EQ(int(bench.dut().cfg_wr_ready), 0);
      CHECK_EQ(int(bench.dut().init_done), 0);
    }
  }
  for (int lane = 0; lane < kLanes; ++lane) {
    got_before[lane] = bench.got[lane];
    want_before[lane] = bench.want[lane];
    bench.got[lane].clear();
    bench.want[lane].clear();
    bench.triggers_sent[lane] = 0;
  }
  bench.model().reset();

  // A write presented in the first tick after reset is taken when init ends
  uint64_t taken_at = 0;
  bench.on_write_taken = [&](const CfgWrite&) { taken_at = bench.ticks(); };
  for (int lane = 0; lane < kLanes; ++lane) bench.queue_words(0, lane, words[lane]);
  const uint64_t released = bench.ticks();
  uint64_t init_at = 0;
  while (!bench.dut().init_done && bench.ticks() - released < 600) {
    stream.tick();
    if (bench.dut().init_done) init_at = bench.ticks();
  }
  REQUIRE(bench.dut().init_done);
  CHECK_LE(init_at - released, kInitBudget);
  stream.run(40);
  CHECK_EQ(taken_at, init_at + 11);
  stream.run(4 * 2000);
  for (int l = 0; l < kLanes; ++l)
    for (int c = 0; c < kChannels; ++c) stream.source[l][c].triggers.clear();
  flush(stream);

  // Before the reset: what came out is the model's first results; the rest was in flight
  for (int lane = 0; lane < kLanes; ++lane) {
    REQUIRE(got_before[lane].size() <= want_before[lane].size());
    CHECK_LE(want_before[lane].size() - got_before[lane].size(), size_t(40));
    for (size_t index = 0; index < got_before[lane].size(); ++index) {
      if (!(got_before[lane][index] == want_before[lane][index])) {
        FAIL_CHECK("before reset: lane " << lane << " result " << index);
        break;
      }
    }
  }
  bench.compare("after reset");
  check_all_triggers_answered(bench);
  int orphans = 0;
  for (int lane = 0; lane < kLanes; ++lane)
    for (const Result& result : bench.got[lane])
      if (result.settle && !result.pileup && result.height == 0) ++orphans;
  CHECK_GT(orphans, 0);
}

// ---- Upsets in the triplicated running state -------------------------------------------------------

TEST_CASE(running_sum_upset) {
  Bench bench;
  start(bench);
  auto& rng = bench.rng();
  Stream stream(bench);
  Words words[kLanes];
  double tau[kLanes];
  for (int lane = 0; lane < kLanes; ++lane) {
    tau[lane] = 40.0;
    int64_t gain;
    int shift;
    const int64_t pz = pz_for_tau(40.0);
    norm_for(16, pz, 2.0, gain, shift);
    words[lane] = make_words(16, 8, 0, pz, gain, shift);
  }
  program(bench, stream, 0, words);
  for (int lane = 0; lane < kLanes; ++lane)
    for (int channel = 0; channel < kChannels; ++channel) {
      ChannelSource& src = stream.source[lane][channel];
      src.tau = tau[lane];
      src.noise = 2.0;
      fill_pulses(rng, src, src.index + 5, src.index + 6000, 80.0, 0.1, 0.0);
    }

  // One copy of p, q, the sample count or the age gets a bit flip every few hundred ticks
  auto& top = bench.root();
#define COPIES(L, C, reg) \
  { &SHAPER_COPY(top, L, C, reg, a), &SHAPER_COPY(top, L, C, reg, b), &SHAPER_COPY(top, L, C, reg, c) }
#define LANE_COPIES(L, reg) \
  { COPIES(L, 0, reg), COPIES(L, 1, reg), COPIES(L, 2, reg), COPIES(L, 3, reg) }
  IData* p_copies[kLanes][kChannels][3] = {LANE_COPIES(0, p), LANE_COPIES(1, p), LANE_COPIES(2, p),
                                           LANE_COPIES(3, p)};
  QData* q_copies[kLanes][kChannels][3] = {LANE_COPIES(0, q), LANE_COPIES(1, q), LANE_COPIES(2, q),
                                           LANE_COPIES(3, q)};
  CData* count_copies[kLanes][kChannels][3] = {LANE_COPIES(0, count), LANE_COPIES(1, count),
                                               LANE_COPIES(2, count), LANE_COPIES(3, count)};
  CData* age_copies[kLanes][kChannels][3] = {LANE_COPIES(0, age), LANE_COPIES(1, age),
                                             LANE_COPIES(2, age), LANE_COPIES(3, age)};
#undef LANE_COPIES
#undef COPIES
  int upsets = 0;
  for (int round = 0; round < 40; ++round) {
    stream.run(200 + int(rng() % 200));
    const int lane = int(rng() % kLanes);
    const int channel = int(rng() % kChannels);
    const int copy = int(rng() % 3);
    const int bit = int(rng() % 48);
    switch (rng() % 4) {
      case 0: *p_copies[lane][channel][copy] ^= 1u << (bit % 22); break;
      case 1: *q_copies[lane][channel][copy] ^= uint64_t(1) << bit; break;
      case 2: *count_copies[lane][channel][copy] ^= uint8_t(1u << (bit % 7)); break;
      default: *age_copies[lane][channel][copy] ^= uint8_t(1u << (bit % 8)); break;
    }
    ++upsets;
  }
  for (int l = 0; l < kLanes; ++l)
    for (int c = 0; c < kChannels; ++c) stream.source[l][c].triggers.clear();
  flush(stream);
  CHECK_EQ(upsets, 40);
  bench.compare("upsets in one copy");
  check_all_triggers_answered(bench);
}

// ---- Uncorrectable settings word -----------------------------------------------------------------------

TEST_CASE(table_word_uncorrectable) {
  Bench bench;
  start(bench);
  auto& rng = bench.rng();
  Stream stream(bench);
  bench.log_ready_rate = 0.3;
  Words words[kLanes];
  for (int lane = 0; lane < kLanes; ++lane) {
    int64_t gain;
    int shift;
    const int64_t pz = pz_for_tau(35.0);
    norm_for(12, pz, 2.0, gain, shift);
    words[lane] = make_words(12, 6, 0, pz, gain, shift);
  }
  program(bench, stream, 0, words);
  for (int lane = 0; lane < kLanes; ++lane)
    for (int channel = 0; channel < kChannels; ++channel) {
      ChannelSource& src = stream.source[lane][channel];
      src.tau = 35.0;
      fill_pulses(rng, src, src.index + 5, src.index + 5000, 70.0, 0.0, 0.0);
    }
  stream.run(4 * 500);

  // Corrupt the PZ word of lane 2 in the bank in force; reads from the next tick see it
  SHAPER_LANE(bench.root(), 2, u_table__DOT__u_table__DOT__g_mem__BRA__1__KET____DOT__u_ram__DOT__u_ram__DOT__mem)[0] ^= 0x5u;
  bench.table_ue[2] = true;
  const uint64_t planted = bench.ticks();
  stream.run(4 * 600);

  // Rewriting the word repairs it from the next tick on
  uint64_t repaired = 0;
  bench.on_write_taken = [&](const CfgWrite& write) {
    if (write.address == 9) {
      bench.table_ue[2] = false;
      repaired = bench.ticks();
    }
  };
  bench.queue_write({0, 1, 9, words[2].pz});
  stream.run(4 * 600);
  for (int l = 0; l < kLanes; ++l)
    for (int c = 0; c < kChannels; ++c) stream.source[l][c].triggers.clear();
  flush(stream);

  // Every trigger that read the bad word is flagged settle
  CHECK(!bench.table_ue[2]);
  int during = 0;
  for (const Result& result : bench.got[2]) {
    const uint64_t time = result.tag & 0xffffffffu;
    if (time < planted || time > repaired) continue;
    CHECK(result.settle);
    ++during;
  }
  CHECK_GT(during, 10);
  REQUIRE(bench.log_entries.size() == 1);
  CHECK_EQ(bench.log_entries[0], kTableUeEntry);
  CHECK_EQ(bench.log_drops, 0);
  CHECK_EQ(bench.param_ue_pulses[0], 1);
  CHECK_EQ(bench.param_ue_pulses[1], 0);
  CHECK_EQ(bench.fn_uncorrectable, uint64_t(1));
  bench.compare("settings word upset");
  check_all_triggers_answered(bench);
}

// Two and then three lanes find a settings word bad in the same read, with the log port
// free and then held by an entry. Each bad word gives one entry or one drop pulse.
TEST_CASE(table_words_uncorrectable_same_read) {
  Bench bench;
  start(bench);
  auto& rng = bench.rng();
  Stream stream(bench);
  Words words[kLanes];
  for (int lane = 0; lane < kLanes; ++lane) {
    int64_t gain;
    int shift;
    const int64_t pz = pz_for_tau(35.0);
    norm_for(12, pz, 2.0, gain, shift);
    words[lane] = make_words(12, 6, 0, pz, gain, shift);
  }
  program(bench, stream, 0, words);
  for (int lane = 0; lane < kLanes; ++lane)
    for (int channel = 0; channel < kChannels; ++channel) {
      ChannelSource& src = stream.source[lane][channel];
      src.tau = 35.0;
      fill_pulses(rng, src, src.index + 5, src.index + 4000, 70.0, 0.0, 0.0);
    }
  stream.run(4 * 300);
  auto& top = bench.root();

  // Port free, two words
  bench.log_ready_rate = 1.0;
  SHAPER_LANE(top, 0, u_table__DOT__u_table__DOT__g_mem__BRA__1__KET____DOT__u_ram__DOT__u_ram__DOT__mem)[0] ^= 0x5u;
  SHAPER_LANE(top, 1, u_table__DOT__u_table__DOT__g_mem__BRA__1__KET____DOT__u_ram__DOT__u_ram__DOT__mem)[0] ^= 0x5u;
  bench.table_ue[0] = true;
  bench.table_ue[1] = true;
  stream.run(4 * 50);
  CHECK_EQ(bench.fn_uncorrectable, uint64_t(2));
  CHECK_EQ(bench.log_entries.size(), size_t(1));
  CHECK_EQ(bench.log_drops, 1);

  // Port free, three words
  SHAPER_LANE(top, 0, u_table__DOT__u_table__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem)[0] ^= 0x5u;
  SHAPER_LANE(top, 1, u_table__DOT__u_table__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem)[0] ^= 0x5u;
  SHAPER_LANE(top, 2, u_table__DOT__u_table__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem)[0] ^= 0x5u;
  bench.table_ue[2] = true;
  stream.run(4 * 50);
  CHECK_EQ(bench.fn_uncorrectable, uint64_t(5));
  CHECK_EQ(bench.log_entries.size(), size_t(2));
  CHECK_EQ(bench.log_drops, 3);

  // Port held by the entry of lane 3, then three words
  bench.log_ready_rate = 0.0;
  SHAPER_LANE(top, 3, u_table__DOT__u_table__DOT__g_mem__BRA__1__KET____DOT__u_ram__DOT__u_ram__DOT__mem)[0] ^= 0x5u;
  bench.table_ue[3] = true;
  stream.run(4 * 50);
  CHECK(bench.dut().m_log_valid);
  CHECK_EQ(bench.log_drops, 3);
  SHAPER_LANE(top, 0, u_table__DOT__u_table__DOT__g_mem__BRA__2__KET____DOT__u_ram__DOT__u_ram__DOT__mem)[0] ^= 0x5u;
  SHAPER_LANE(top, 1, u_table__DOT__u_table__DOT__g_mem__BRA__2__KET____DOT__u_ram__DOT__u_ram__DOT__mem)[0] ^= 0x5u;
  SHAPER_LANE(top, 2, u_table__DOT__u_table__DOT__g_mem__BRA__2__KET____DOT__u_ram__DOT__u_ram__DOT__mem)[0] ^= 0x5u;
  stream.run(4 * 50);
  CHECK_EQ(bench.fn_uncorrectable, uint64_t(9));
  CHECK_EQ(bench.log_drops, 6);
  bench.log_ready_rate = 1.0;
  stream.run(4 * 50);
  CHECK_EQ(bench.log_entries.size(), size_t(3));
  for (uint32_t entry : bench.log_entries) CHECK_EQ(entry, kTableUeEntry);
  CHECK_EQ(uint64_t(bench.log_entries.size()) + uint64_t(bench.log_drops), bench.fn_uncorrectable);
}

// ---- Scrub client -----------------------------------------------------------------

// Every address of the four lanes and past them, a single error in a word read by the
// samples, and a single and a double error in the bank not in force.
TEST_CASE(scrub_client) {
  Bench bench;
  start(bench);
  auto& rng = bench.rng();
  Stream stream(bench);
  Words words[kLanes];
  for (int lane = 0; lane < kLanes; ++lane) {
    int64_t gain;
    int shift;
    const int64_t pz = pz_for_tau(30.0);
    norm_for(10, pz, 2.0, gain, shift);
    words[lane] = make_words(10, 5, 0, pz, gain, shift);
  }
  program(bench, stream, 0, words);
  program(bench, stream, 1, words);
  for (int lane = 0; lane < kLanes; ++lane)
    for (int channel = 0; channel < kChannels; ++channel) {
      ChannelSource& src = stream.source[lane][channel];
      src.tau = 30.0;
      fill_pulses(rng, src, src.index + 5, src.index + 4000, 60.0, 0.0, 0.0);
    }
  stream.run(4 * 200);

  // Flat address 8 l + 2 w + b: word w of bank b in lane l
  auto& top = bench.root();
  auto& read_word = SHAPER_LANE(top, 0, u_table__DOT__u_table__DOT__g_mem__BRA__2__KET____DOT__u_ram__DOT__u_ram__DOT__mem)[0];
  auto& idle_word = SHAPER_LANE(top, 1, u_table__DOT__u_table__DOT__g_mem__BRA__1__KET____DOT__u_ram__DOT__u_ram__DOT__mem)[1];
  auto& bad_word = SHAPER_LANE(top, 3, u_table__DOT__u_table__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem)[1];
  const int read_addr = 8 * 0 + 2 * 2 + 0;
  const int idle_addr = 8 * 1 + 2 * 1 + 1;
  const int bad_addr = 8 * 3 + 2 * 0 + 1;
  const auto clean_read = read_word;
  const auto clean_idle = idle_word;
  read_word ^= 1u << 3;
  idle_word ^= 1u << 12;
  bad_word ^= 0x300u;
  stream.run(40);
  CHECK_EQ(bench.fn_corrected, uint64_t(1));
  // The read that counted the word in force also wrote it back
  CHECK_EQ(read_word, clean_read);

  std::vector<uint32_t> addresses;
  for (uint32_t addr = 0; addr < 32; ++addr) addresses.push_back(addr);
  addresses.push_back(32);
  addresses.push_back(4095);
  for (uint32_t addr : addresses) {
    bench.scrub_valid = true;
    bench.scrub_addr = addr;
    int waited = 0;
    while (bench.scrub_valid) {
      stream.run(1);
      REQUIRE(++waited < 50);
    }
    stream.run(int(rng() % 3));
  }
  stream.run(8);
  REQUIRE(bench.scrub_taken.size() == addresses.size());
  REQUIRE(bench.scrub_responses.size() == addresses.size());
  for (size_t index = 0; index < addresses.size(); ++index) {
    const int addr = int(addresses[index]);
    CHECK_EQ(bench.scrub_responses[index].tick, bench.scrub_taken[index].tick + 2);
    CHECK_EQ(bench.scrub_responses[index].corrected, int(addr == idle_addr));
    CHECK_EQ(bench.scrub_responses[index].uncorrectable, int(addr == bad_addr));
  }
  CHECK_EQ(read_word, clean_read);
  CHECK_EQ(idle_word, clean_idle);
  CHECK_EQ(bench.fn_corrected, uint64_t(1));
  CHECK_EQ(bench.fn_uncorrectable, uint64_t(0));
  CHECK_EQ(bench.param_ue_pulses[0], 0);
  CHECK_EQ(bench.param_ue_pulses[1], 1);
  for (int l = 0; l < kLanes; ++l)
    for (int c = 0; c < kChannels; ++c) stream.source[l][c].triggers.clear();
  flush(stream);
  bench.compare("scrub during traffic");
  check_all_triggers_answered(bench);
}

// ---- Self-heal ------------------------------------------------------------------------

namespace {

// Steady traffic on all lanes with settings that never change after programming
void steady_traffic(Bench& bench, Stream& stream, int64_t samples) {
  Words words[kLanes];
  for (int lane = 0; lane < kLanes; ++lane) {
    int64_t gain;
    int shift;
    const int64_t pz = pz_for_tau(40.0);
    norm_for(16, pz, 2.0, gain, shift);
    words[lane] = make_words(16, 8, 0, pz, gain, shift);
  }
  program(bench, stream, 0, words);
  for (int lane = 0; lane < kLanes; ++lane)
    for (int channel = 0; channel < kChannels; ++channel) {
      ChannelSource& src = stream.source[lane][channel];
      src.tau = 40.0;
      src.noise = 2.0;
      fill_pulses(bench.rng(), src, src.index + 5, src.index + samples, 60.0, 0.1, 0.001);
    }
}

// One register of the filter stages, flipped through its public name
struct StageRegister {
  const char* name;
  int stage;
  int width;
  bool select;
  void (*flip)(Bench& bench, int lane, int bit);
};

#define STAGE_REGISTER(reg, stage, width, select)                                            \
  StageRegister {                                                                            \
    #reg, stage, width, select, [](Bench& bench, int lane, int bit) {                        \
      auto& top = bench.root();                                                              \
      SHAPER_ON_LANE(top, lane, u_filter__DOT__##reg,                                        \
                     signal = static_cast<std::decay_t<decltype(signal)>>(                   \
                         uint64_t(signal) ^ (uint64_t(1) << bit)));                          \
    }                                                                                        \
  }

// The unprotected registers of ticks a+4 to a+10 that reach the sums or the delay lines,
// with a data shadow and two select shadows. Stage = ticks after the sample arrived.
const std::vector<StageRegister>& stage_registers() {
  static const std::vector<StageRegister> registers = {
      STAGE_REGISTER(s4_value_reg, 4, 15, false),    STAGE_REGISTER(s4_count_reg, 4, 7, false),
      STAGE_REGISTER(s4_rise_reg, 4, 7, false),      STAGE_REGISTER(s4_span_reg, 4, 7, false),
      STAGE_REGISTER(s4_pz_reg, 4, 24, false),       STAGE_REGISTER(s4_restart_reg, 4, 1, false),
      STAGE_REGISTER(s4_run_reg, 4, 1, true),        STAGE_REGISTER(s4_slot_reg, 4, 2, true),
      STAGE_REGISTER(s5_value_reg, 5, 15, false),    STAGE_REGISTER(s5_count_reg, 5, 7, false),
      STAGE_REGISTER(s5_rise_reg, 5, 7, false),      STAGE_REGISTER(s5_span_reg, 5, 7, false),
      STAGE_REGISTER(s5_pz_reg, 5, 24, false),       STAGE_REGISTER(s5_restart_reg, 5, 1, false),
      STAGE_REGISTER(s5_run_reg, 5, 1, true),        STAGE_REGISTER(s5_slot_reg, 5, 2, true),
      STAGE_REGISTER(s6_value_reg, 6, 15, false),    STAGE_REGISTER(s6_count_reg, 6, 7, false),
      STAGE_REGISTER(s6_rise_reg, 6, 7, false),      STAGE_REGISTER(s6_span_reg, 6, 7, false),
      STAGE_REGISTER(s6_pz_reg, 6, 24, false),       STAGE_REGISTER(s6_restart_reg, 6, 1, false),
      STAGE_REGISTER(s6_v_tap_reg, 6, 15, false),    STAGE_REGISTER(s6_u_tap_reg, 6, 16, false),
      STAGE_REGISTER(s6_v_ue_reg, 6, 1, false),      STAGE_REGISTER(s6_u_ue_reg, 6, 1, false),
      STAGE_REGISTER(s6_run_reg, 6, 1, true),        STAGE_REGISTER(s6_slot_reg, 6, 2, true),
      STAGE_REGISTER(s6_forward_reg, 6, 1, true),    STAGE_REGISTER(s7_value_reg, 7, 15, false),
      STAGE_REGISTER(s7_count_reg, 7, 7, false),     STAGE_REGISTER(s7_pz_reg, 7, 24, false),
      STAGE_REGISTER(s7_restart_reg, 7, 1, false),   STAGE_REGISTER(s7_diff_k_reg, 7, 16, false),
      STAGE_REGISTER(s7_diff_kl_reg, 7, 17, false),  STAGE_REGISTER(s7_tap_k_reg, 7, 1, false),
      STAGE_REGISTER(s7_tap_l_reg, 7, 1, false),     STAGE_REGISTER(s7_age_reg, 7, 8, false),
      STAGE_REGISTER(s7_p_base_reg, 7, 22, false),   STAGE_REGISTER(s7_run_reg, 7, 1, true),
      STAGE_REGISTER(s7_slot_reg, 7, 2, true),       STAGE_REGISTER(s7_write_reg, 7, 4, true),
      STAGE_REGISTER(s8_count_reg, 8, 7, false),     STAGE_REGISTER(s8_pz_reg, 8, 24, false),
      STAGE_REGISTER(s8_restart_reg, 8, 1, false),   STAGE_REGISTER(s8_u_reg, 8, 16, false),
      STAGE_REGISTER(s8_e_reg, 8, 17, false),        STAGE_REGISTER(s8_p_reg, 8, 22, false),
      STAGE_REGISTER(s8_run_reg, 8, 1, true),        STAGE_REGISTER(s8_slot_reg, 8, 2, true),
      STAGE_REGISTER(s9_restart_reg, 9, 1, false),   STAGE_REGISTER(s9_product_reg, 9, 42, false),
      STAGE_REGISTER(s9_p_reg, 9, 22, false),        STAGE_REGISTER(s9_run_reg, 9, 1, true),
      STAGE_REGISTER(s9_slot_reg, 9, 2, true),       STAGE_REGISTER(s9_forward_reg, 9, 1, true),
      STAGE_REGISTER(s10_r_reg, 10, 42, false),      STAGE_REGISTER(s10_q_base_reg, 10, 48, false),
      STAGE_REGISTER(s10_write_reg, 10, 4, true),    STAGE_REGISTER(u_shadow__DOT__s4_shadow_reg, 4, 61, false),
      STAGE_REGISTER(u_shadow__DOT__run_shadow_reg, 9, 6, true),
      STAGE_REGISTER(u_shadow__DOT__write_shadow_reg, 10, 8, true),
  };
  return registers;
}

#undef STAGE_REGISTER

struct Upset {
  uint64_t tick;
  int stage;
  int lane;
  unsigned channels;
};

// Results of one lane by tag. Every trigger has exactly one result on each side.
std::map<uint64_t, Result> by_tag(const std::vector<Result>& results) {
  std::map<uint64_t, Result> map;
  for (const Result& result : results) {
    CHECK(map.count(result.tag) == 0);
    map[result.tag] = result;
  }
  return map;
}

// The register set in a tick with a filtered sample in its stage, which lasts
// with the stream below
void flip_stage_register(Bench& bench, const StageRegister& reg, int lane, int bit, Upset& upset) {
  const uint64_t now = bench.ticks();
  const Bench::Arrival sample = bench.arrival(now - uint64_t(reg.stage));
  REQUIRE(sample.run);
  reg.flip(bench, lane, bit);
  upset.tick = now;
  upset.stage = reg.stage;
  upset.lane = lane;
  upset.channels = reg.select ? 0xfu : (1u << sample.slot);
  bench.model().heal(lane, upset.channels);
}

}  // namespace

// Long steady traffic: no channel is flagged, no trigger after the first filter start is
// settle-flagged, and every result equals the model, which never restarts a channel.
TEST_CASE(no_upset_no_restart) {
  Bench bench;
  start(bench);
  Stream stream(bench);
  const int64_t samples = 60000;
  steady_traffic(bench, stream, samples);
  auto& top = bench.root();
  int flagged = 0;
  for (int64_t tick = 0; tick < 4 * samples; ++tick) {
    stream.tick();
    for (int lane = 0; lane < kLanes; ++lane) {
      SHAPER_ON_LANE(top, lane, u_filter__DOT__u_shadow__DOT__upset_reg, if (signal != 0)++ flagged);
      SHAPER_ON_LANE(top, lane, u_pending__DOT__copy_a_reg, if (tick > 64 && signal != 0)++ flagged);
    }
  }
  for (int l = 0; l < kLanes; ++l)
    for (int c = 0; c < kChannels; ++c) stream.source[l][c].triggers.clear();
  flush(stream);
  bench.compare("steady traffic");
  check_all_triggers_answered(bench);
  CHECK_EQ(flagged, 0);
  CHECK_EQ(bench.model().heals, uint64_t(0));

  // Only the first 2k + m = 40 samples of each channel's first filter start may be flagged
  const uint64_t settled_from = 4 * 40 + 1000;
  int settle_late = 0;
  int results = 0;
  for (int lane = 0; lane < kLanes; ++lane)
    for (const Result& result : bench.got[lane]) {
      ++results;
      if (result.settle && (result.tag & 0xffffffffu) > settled_from) ++settle_late;
    }
  CHECK_EQ(settle_late, 0);
  CHECK_GT(results, 10000);
}

// Every unprotected stage register is flipped in turn, in a random lane and bit. The
// flagged channels restart at their first sample that arrives in the upset tick or later,
// as the model does. Results of triggers before the upset on a flagged channel may differ
// (their sums were wrong until the restart); every other result must equal the model.
TEST_CASE(upset_each_stage_register) {
  Bench bench;
  start(bench);
  auto& rng = bench.rng();
  Stream stream(bench);
  const auto& registers = stage_registers();
  const int rounds = 2;
  const int spacing = 4 * 160;
  steady_traffic(bench, stream, int64_t(rounds * registers.size() + 4) * spacing / 4);
  stream.run(4 * 300);

  auto& top = bench.root();
  std::vector<Upset> upsets;
  for (int round = 0; round < rounds; ++round)
    for (const StageRegister& reg : registers) {
      stream.run(spacing - 200 + int(rng() % 200));
      Upset upset{};
      flip_stage_register(bench, reg, int(rng() % kLanes), int(rng() % reg.width), upset);
      upsets.push_back(upset);

      // The flagged channels reach the lane two ticks after the upset tick
      stream.run(2);
      unsigned flagged = 0;
      SHAPER_ON_LANE(top, upset.lane, u_filter__DOT__u_shadow__DOT__upset_reg, flagged = signal);
      if (flagged != upset.channels)
        FAIL_CHECK(reg.name << " in lane " << upset.lane << " flagged channels 0x" << std::hex << flagged
                            << " want 0x" << upset.channels << std::dec);
    }
  for (int l = 0; l < kLanes; ++l)
    for (int c = 0; c < kChannels; ++c) stream.source[l][c].triggers.clear();
  flush(stream);
  check_all_triggers_answered(bench);
  CHECK_EQ(bench.model().heals, uint64_t(0) + [&] {
    uint64_t channels = 0;
    for (const Upset& upset : upsets) channels += uint64_t(__builtin_popcount(upset.channels));
    return channels;
  }());

  // A capture closes at most l = 24 samples (96 ticks) after its trigger
  const uint64_t reach = 4 * 24 + 16;
  auto excused = [&](int lane, const Result& result) {
    const uint64_t time = result.tag & 0xffffffffu;
    for (const Upset& upset : upsets)
      if (upset.lane == lane && ((upset.channels >> result.slot) & 1) &&
          time + reach + uint64_t(upset.stage) >= upset.tick && time < upset.tick)
        return true;
    return false;
  };
  // The heal restart flags the triggers of the next 2k + m = 40 samples of the channel
  auto in_heal_settle = [&](int lane, const Result& result) {
    const uint64_t time = result.tag & 0xffffffffu;
    for (const Upset& upset : upsets)
      if (upset.lane == lane && ((upset.channels >> result.slot) & 1) && time >= upset.tick &&
          time < upset.tick + 4 * 40)
        return true;
    return false;
  };

  // A run or slot upset also reaches the capture stage, which can miss or misplace the
  // sample in the upset stage, so the distance to the last trigger of a channel can be off
  // and the pile-up decision of each channel's first trigger after the upset tick may differ
  std::set<std::pair<int, uint64_t>> first_after_select;
  for (const Upset& upset : upsets) {
    if (upset.channels != 0xfu) continue;
    for (int slot = 0; slot < kChannels; ++slot) {
      uint64_t first = ~uint64_t(0);
      for (const Result& result : bench.want[upset.lane]) {
        const uint64_t time = result.tag & 0xffffffffu;
        if (result.slot == slot && time >= upset.tick && time < first) first = time;
      }
      if (first != ~uint64_t(0)) first_after_select.insert({upset.lane, first});
    }
  }

  int differ_excused = 0;
  int heal_settles = 0;
  int checked_after = 0;
  for (int lane = 0; lane < kLanes; ++lane) {
    const auto got = by_tag(bench.got[lane]);
    const auto want = by_tag(bench.want[lane]);
    CHECK_EQ(got.size(), want.size());
    for (const auto& [tag, expected] : want) {
      const auto found = got.find(tag);
      if (found == got.end()) {
        FAIL_CHECK("lane " << lane << " no result for " << Bench::describe(expected));
        continue;
      }
      if (excused(lane, expected) || first_after_select.count({lane, tag & 0xffffffffu})) {
        if (!(found->second == expected)) ++differ_excused;
        continue;
      }
      if (in_heal_settle(lane, expected)) {
        ++checked_after;
        if (expected.settle) ++heal_settles;
      }
      if (!(found->second == expected))
        FAIL_CHECK("lane " << lane << " got " << Bench::describe(found->second) << " want "
                           << Bench::describe(expected));
    }
  }
  CHECK_GT(heal_settles, 20);
  CHECK_GT(checked_after, 40);
  std::printf("upset_each_stage_register: %zu upsets, %d excused results differ, %d heal settles\n",
              upsets.size(), differ_excused, heal_settles);
}

// ---- Upsets in the capture and queue state ---------------------------------------------

// One copy of the open flags, the pending restarts, the queue pointers, the queue count and
// the queue's not-full flag is flipped many times, which must change nothing. An open capture whose distance is flipped past the window ends at the
// channel's next sample, and a pile-up distance flipped to a value above 256 counts as no
// earlier trigger. Every result other than the one of the flipped distance equals the model.
TEST_CASE(capture_and_queue_upsets) {
  Bench bench;
  start(bench);
  auto& rng = bench.rng();
  Stream stream(bench);
  steady_traffic(bench, stream, 12000);
  stream.run(4 * 300);
  auto& top = bench.root();
  std::map<uint64_t, uint64_t> result_tick[kLanes];
  bench.on_result = [&](int lane, const Result& result, uint64_t tick) { result_tick[lane][result.tag] = tick; };

  // Single copies of the triplicated flags, pointers and count. The queue pointers are
  // three bits wide, its count four and its not-full flag one.
  for (int round = 0; round < 105; ++round) {
    stream.run(40 + int(rng() % 80));
    const int lane = int(rng() % kLanes);
    const uint8_t bit = uint8_t(1u << (rng() % 4));
    const uint8_t pointer_bit = uint8_t(1u << (rng() % 3));
    switch (round % 7) {
      case 5: SHAPER_ON_LANE(top, lane, u_queue__DOT__g_tmr__DOT__u_not_full__DOT__copy_b_reg, signal ^= 1u); break;
      case 4: SHAPER_ON_LANE(top, lane, u_pending__DOT__copy_b_reg, signal ^= bit); break;
      case 0: SHAPER_ON_LANE(top, lane, u_capture__DOT__u_open__DOT__copy_a_reg, signal ^= bit); break;
      case 1: SHAPER_ON_LANE(top, lane, u_capture__DOT__u_open__DOT__copy_c_reg, signal ^= bit); break;
      case 2: SHAPER_ON_LANE(top, lane, u_queue__DOT__g_tmr__DOT__u_wr_ptr__DOT__copy_b_reg, signal ^= pointer_bit); break;
      case 3: SHAPER_ON_LANE(top, lane, u_queue__DOT__g_tmr__DOT__u_count__DOT__copy_c_reg, signal ^= bit); break;
      default: SHAPER_ON_LANE(top, lane, u_queue__DOT__g_tmr__DOT__u_rd_ptr__DOT__copy_a_reg, signal ^= pointer_bit); break;
    }
  }

  // Distances of open captures flipped past the window, in lane 2
  std::vector<std::pair<uint64_t, uint64_t>> cut_short;  // tag, upset tick
  for (int round = 0; round < 12; ++round) {
    stream.run(200 + int(rng() % 100));
    uint8_t open = 0;
    for (int wait = 0; wait < 400 && open == 0; ++wait) {
      stream.run(1);
      open = SHAPER_LANE(top, 2, u_capture__DOT__u_open__DOT__copy_a_reg);
    }
    REQUIRE(open != 0);
    const int slot = __builtin_ctz(open);
    SHAPER_LANE(top, 2, u_capture__DOT__count_reg)[slot] |= 0x40;
    cut_short.push_back({SHAPER_LANE(top, 2, u_capture__DOT__tag_reg)[slot], bench.ticks()});
  }

  // Pile-up distances of lane 3 flipped above 256 after a channel was idle for 300
  // samples. Without the limit the distance would wrap to 0 within 12 samples and pile up
  // the trigger placed 20 samples later.
  int idle_flips = 0;
  for (int round = 0; round < 8; ++round) {
    ChannelSource& src = stream.source[3][round % kChannels];
    src.triggers.erase(src.triggers.lower_bound(src.index), src.triggers.lower_bound(src.index + 340));
    stream.run(4 * 300);
    auto& gap = SHAPER_LANE(top, 3, u_capture__DOT__gap_reg)[round % kChannels];
    CHECK_EQ(int(gap), 256);
    gap = uint16_t(500);
    src.triggers.insert(src.index + 20);
    ++idle_flips;
    stream.run(4 * 60);
  }

  for (int l = 0; l < kLanes; ++l)
    for (int c = 0; c < kChannels; ++c) stream.source[l][c].triggers.clear();
  flush(stream);
  check_all_triggers_answered(bench);

  // The cut captures close at the next sample of their channel: 4 ticks, then 17 to the port
  // and at most five queued results ahead
  std::set<uint64_t> cut_tags;
  for (const auto& [tag, tick] : cut_short) {
    cut_tags.insert(tag);
    const auto found = result_tick[2].find(tag);
    REQUIRE(found != result_tick[2].end());
    CHECK_LE(found->second, tick + 4 * 2 + 17 + 5);
  }
  int exact = 0;
  for (int lane = 0; lane < kLanes; ++lane) {
    const auto got = by_tag(bench.got[lane]);
    const auto want = by_tag(bench.want[lane]);
    CHECK_EQ(got.size(), want.size());
    for (const auto& [tag, expected] : want) {
      const auto found = got.find(tag);
      if (found == got.end()) {
        FAIL_CHECK("lane " << lane << " no result for " << Bench::describe(expected));
        continue;
      }
      if (lane == 2 && cut_tags.count(tag)) continue;
      if (!(found->second == expected))
        FAIL_CHECK("lane " << lane << " got " << Bench::describe(found->second) << " want "
                           << Bench::describe(expected));
      else
        ++exact;
    }
  }
  CHECK_GT(idle_flips, 3);
  CHECK_GT(exact, 500);
}

int main(int argc, char** argv) { return brn::run(argc, argv); }
