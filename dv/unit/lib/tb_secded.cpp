// ============================================================================
// tb_secded.cpp : SECDED encoder and decoder against a reference code
// ============================================================================

#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "Vtb_secded_top.h"
#include "tb_lib_util.h"
#include "verilated.h"

#ifndef TB_DATA_W
#error "TB_DATA_W must give the data width of the build"
#endif

namespace {

constexpr int kDataW = TB_DATA_W;
constexpr int kSampledPairs = 4000;

struct Bench {
  VerilatedContext context;
  std::unique_ptr<Vtb_secded_top> top;
  SecdedReference reference{kDataW};
  std::mt19937_64 rng{0x5ecded00u + kDataW};

  Bench(int argc, char** argv) {
    setup_context(context, argc, argv);
    top = std::make_unique<Vtb_secded_top>(&context);
  }

  Bits random_data() {
    Bits data;
    for (int index = 0; index < kDataW; ++index) data[index] = rng() & 1;
    return data;
  }

  Bits encode(const Bits& data) {
    set_bits(top->enc_data, data, kDataW);
    top->eval();
    return get_bits(top->enc_code, reference.code_w);
  }

  void decode(const Bits& code) {
    set_bits(top->dec_code, code, reference.code_w);
    top->eval();
  }

  Bits decoded() { return get_bits(top->dec_data, kDataW); }
};

std::string describe(const char* what, int first, int second = -1) {
  std::string text = std::string(what) + " at bit " + std::to_string(first);
  if (second >= 0) text += " and " + std::to_string(second);
  return text;
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  TestReport report;
  const int code_w = bench.reference.code_w;
  const std::string suffix = "_w" + std::to_string(kDataW);

  std::vector<Bits> words;
  words.push_back(Bits{});
  for (int index = 0; index < kDataW; ++index) words.push_back(Bits{}.set(index));
  for (int count = 0; count < 64; ++count) words.push_back(bench.random_data());

  // ---- Geometry ------------------------------------------------------------
  report.begin(bench.context);
  {
    std::string reason;
    const int expected = kDataW == 16 ? 22 : kDataW == 22 ? 28 : kDataW == 32 ? 39 : kDataW == 64 ? 72 : kDataW == 128 ? 137 : code_w;
    if (code_w != expected) reason = "code width " + std::to_string(code_w) + " not " + std::to_string(expected);
    report.end(bench.context, "secded_code_width" + suffix, reason);
  }

  // ---- Zero word -----------------------------------------------------------
  report.begin(bench.context);
  {
    std::string reason;
    if (bench.encode(Bits{}).any()) reason = "zero data gives a non-zero codeword";
    bench.decode(Bits{});
    if (bench.decoded().any() || bench.top->dec_corrected || bench.top->dec_uncorrectable)
      reason = "zero codeword does not decode cleanly";
    report.end(bench.context, "secded_zero_word" + suffix, reason);
  }

  // ---- Encoder against reference -------------------------------------------
  report.begin(bench.context);
  {
    std::string reason;
    for (const Bits& data : words) {
      if (bench.encode(data) != bench.reference.encode(data)) {
        reason = "codeword differs from reference";
        break;
      }
      bench.decode(bench.reference.encode(data));
      if (bench.decoded() != data || bench.top->dec_corrected || bench.top->dec_uncorrectable) {
        reason = "clean codeword decoded wrongly or flagged";
        break;
      }
    }
    report.end(bench.context, "secded_encode_reference" + suffix, reason);
  }

  // ---- Every single-bit error ----------------------------------------------
  report.begin(bench.context);
  {
    std::string reason;
    for (std::size_t word = 0; word < 8 && reason.empty(); ++word) {
      const Bits data = words[word * 9 % words.size()];
      const Bits code = bench.reference.encode(data);
      for (int flip = 0; flip < code_w; ++flip) {
        Bits damaged = code;
        damaged.flip(flip);
        bench.decode(damaged);
        if (bench.decoded() != data) reason = describe("data not corrected", flip);
        else if (!bench.top->dec_corrected) reason = describe("corrected not set", flip);
        else if (bench.top->dec_uncorrectable) reason = describe("uncorrectable set", flip);
        if (!reason.empty()) break;
      }
    }
    report.end(bench.context, "secded_single_error_all_bits" + suffix, reason);
  }

  // ---- Double-bit errors ---------------------------------------------------
  std::vector<std::pair<int, int>> pairs;
  if (kDataW <= 64) {
    for (int first = 0; first < code_w; ++first)
      for (int second = first + 1; second < code_w; ++second) pairs.emplace_back(first, second);
  } else {
    std::uniform_int_distribution<int> pick(0, code_w - 1);
    while (static_cast<int>(pairs.size()) < kSampledPairs) {
      const int first = pick(bench.rng);
      const int second = pick(bench.rng);
      if (first != second) pairs.emplace_back(first, second);
    }
  }

  report.begin(bench.context);
  {
    std::string reason;
    for (std::size_t index = 0; index < pairs.size(); ++index) {
      const Bits data = words[index % words.size()];
      Bits damaged = bench.reference.encode(data);
      damaged.flip(pairs[index].first);
      damaged.flip(pairs[index].second);
      bench.decode(damaged);
      if (!bench.top->dec_uncorrectable)
        reason = describe("uncorrectable not set", pairs[index].first, pairs[index].second);
      else if (bench.top->dec_corrected)
        reason = describe("false correction", pairs[index].first, pairs[index].second);
      if (!reason.empty()) break;
    }
    const std::string name = kDataW <= 64 ? "secded_double_error_all_pairs" : "secded_double_error_sampled";
    report.end(bench.context, name + suffix + "_" + std::to_string(pairs.size()), reason);
  }

  // ---- Triple errors that point past the codeword -------------------------
  // The syndrome of any error pattern is the XOR of the flipped Hamming
  // positions (overall parity bit at position 0); an odd pattern whose
  // syndrome lies past the last position can't be a single error.
  report.begin(bench.context);
  {
    std::string reason;
    auto hamming_position = [&](int bit) {
      if (bit < kDataW) return bench.reference.position[bit];
      if (bit < code_w - 1) return 1 << (bit - kDataW);
      return 0;
    };
    std::uniform_int_distribution<int> pick(0, code_w - 1);
    int tried = 0;
    for (int trial = 0; trial < 200000 && tried < 2000 && reason.empty(); ++trial) {
      const int first = pick(bench.rng);
      const int second = pick(bench.rng);
      const int third = pick(bench.rng);
      if (first == second || second == third || first == third) continue;
      const int syndrome = hamming_position(first) ^ hamming_position(second) ^ hamming_position(third);
      if (syndrome < code_w) continue;
      ++tried;
      Bits damaged = bench.reference.encode(words[trial % words.size()]);
      damaged.flip(first);
      damaged.flip(second);
      damaged.flip(third);
      bench.decode(damaged);
      if (!bench.top->dec_uncorrectable || bench.top->dec_corrected)
        reason = describe("out-of-range syndrome not flagged", first, second) + " and " + std::to_string(third);
    }
    if (reason.empty() && tried < 100) reason = "only " + std::to_string(tried) + " patterns found";
    report.end(bench.context, "secded_triple_error_out_of_range" + suffix, reason);
  }

  bench.top->final();
  return report.finish();
}
