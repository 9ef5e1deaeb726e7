// ============================================================================
// tb_lib_util.h : common code for the primitive library testbenches
// ============================================================================

#pragma once

#include <bitset>
#include <cstdint>
#include <cstdio>
#include <string>

#include "brn_coverage.h"
#include "verilated.h"

using Bits = std::bitset<256>;

// ---- Signal access -----------------------------------------------------------

template <typename T, std::size_t M>
inline void set_bits(T& signal, const std::bitset<M>& value, int width) {
  uint64_t word = 0;
  for (int index = 0; index < width; ++index)
    if (value[index]) word |= uint64_t{1} << index;
  signal = static_cast<T>(word);
}

template <std::size_t N, std::size_t M>
inline void set_bits(VlWide<N>& signal, const std::bitset<M>& value, int width) {
  for (std::size_t word = 0; word < N; ++word) signal[word] = 0;
  for (int index = 0; index < width; ++index)
    if (value[index]) signal[index / 32] |= 1u << (index % 32);
}

template <std::size_t M = 256, typename T>
inline std::bitset<M> get_bits(const T& signal, int width) {
  std::bitset<M> value;
  const uint64_t word = static_cast<uint64_t>(signal);
  for (int index = 0; index < width; ++index) value[index] = (word >> index) & 1;
  return value;
}

template <std::size_t M = 256, std::size_t N>
inline std::bitset<M> get_bits(const VlWide<N>& signal, int width) {
  std::bitset<M> value;
  for (int index = 0; index < width; ++index) value[index] = (signal[index / 32] >> (index % 32)) & 1;
  return value;
}

// ---- Reference SECDED code ---------------------------------------------------

// Written from the code description: data bits at the non-power-of-two Hamming
// positions in ascending order, check bit j covers positions with bit j set,
// overall parity over data and check bits in the top bit.
struct SecdedReference {
  int data_w;
  int check_w;
  int code_w;
  int position[256];

  explicit SecdedReference(int width) : data_w(width), check_w(0), code_w(0) {
    while ((1 << check_w) < data_w + check_w + 1) ++check_w;
    code_w = data_w + check_w + 1;
    int next = 1;
    for (int index = 0; index < data_w; ++index) {
      while ((next & (next - 1)) == 0) ++next;
      position[index] = next++;
    }
  }

  Bits encode(const Bits& data) const {
    Bits code;
    for (int index = 0; index < data_w; ++index) code[index] = data[index];
    for (int bit = 0; bit < check_w; ++bit) {
      bool parity = false;
      for (int index = 0; index < data_w; ++index)
        if (data[index] && ((position[index] >> bit) & 1)) parity = !parity;
      code[data_w + bit] = parity;
    }
    bool overall = false;
    for (int index = 0; index < data_w + check_w; ++index) overall ^= code[index];
    code[code_w - 1] = overall;
    return code;
  }
};

// ---- Coverage -----------------------------------------------------------------

inline VerilatedContext*& coverage_context() {
  static VerilatedContext* context = nullptr;
  return context;
}

// ---- Result lines ------------------------------------------------------------

struct TestReport {
  int passed = 0;
  int failed = 0;
  int errors_at_start = 0;

  void begin(VerilatedContext& context) { errors_at_start = context.errorCount(); }

  // A case fails on its own checks or on any assertion that fired during it
  void end(VerilatedContext& context, const std::string& name, std::string reason) {
    const int fired = context.errorCount() - errors_at_start;
    if (reason.empty() && fired > 0) reason = std::to_string(fired) + " assertion(s) fired";
    if (reason.empty()) {
      std::printf("PASS %s\n", name.c_str());
      ++passed;
    } else {
      std::printf("FAIL %s: %s\n", name.c_str(), reason.c_str());
      ++failed;
    }
    std::fflush(stdout);
  }

  // The last model is still alive when the report finishes.
  int finish() const {
    if (coverage_context() != nullptr) brn::write_coverage(*coverage_context());
    std::printf("%d passed, %d failed\n", passed, failed);
    return failed == 0 && passed > 0 ? 0 : 1;
  }
};

// A testbench replaces its model after setup_context, so the counts of the old
// model are written here, while it still exists.
inline void setup_context(VerilatedContext& context, int argc, char** argv) {
  brn::write_coverage(context);
  coverage_context() = &context;
  context.commandArgs(argc, argv);
  context.fatalOnError(false);
  context.errorLimit(1 << 30);
}
