// ============================================================================
// tb_err_report.cpp : upsets in the copies of brn_err_report
// ============================================================================

#include <memory>
#include <random>
#include <string>

#include "Vbrn_err_report.h"
#include "Vbrn_err_report___024root.h"
#include "tb_lib_util.h"
#include "verilated.h"

namespace {

constexpr int kWidth = TB_WIDTH;
constexpr uint32_t kMask = (1u << kWidth) - 1;

struct Bench {
  VerilatedContext context;
  std::unique_ptr<Vbrn_err_report> top;

  Bench(int argc, char** argv) {
    setup_context(context, argc, argv);
    top = std::make_unique<Vbrn_err_report>(&context);
    top->clk = 0;
    top->rst_n = 0;
    top->we = 1;
    top->corrected_next = 0;
    top->uncorrectable_next = 0;
    top->eval();
  }

  void step() {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
  }

  // Copy index 0 to 2 of the corrected count, 3 to 5 of the uncorrectable count
  auto& copy(int index) {
    auto* root = top->rootp;
    switch (index) {
      case 0: return root->brn_err_report__DOT__u_corrected__DOT__copy_a_reg;
      case 1: return root->brn_err_report__DOT__u_corrected__DOT__copy_b_reg;
      case 2: return root->brn_err_report__DOT__u_corrected__DOT__copy_c_reg;
      case 3: return root->brn_err_report__DOT__u_uncorrectable__DOT__copy_a_reg;
      case 4: return root->brn_err_report__DOT__u_uncorrectable__DOT__copy_b_reg;
      default: return root->brn_err_report__DOT__u_uncorrectable__DOT__copy_c_reg;
    }
  }
};

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  TestReport report;
  std::mt19937 rng(0x5e11);

  // ---- Reset ---------------------------------------------------------------
  report.begin(bench.context);
  {
    std::string reason;
    bench.top->corrected_next = kMask;
    bench.top->uncorrectable_next = kMask;
    bench.step();
    bench.step();
    if (bench.top->corrected != 0 || bench.top->uncorrectable != 0) reason = "report not zero in reset";
    bench.top->rst_n = 1;
    bench.top->corrected_next = 0;
    bench.top->uncorrectable_next = 0;
    bench.step();
    report.end(bench.context, "err_report_reset", reason);
  }

  // ---- One tick late, every tick -------------------------------------------
  report.begin(bench.context);
  {
    std::string reason;
    for (int tick = 0; tick < 2000 && reason.empty(); ++tick) {
      const uint32_t corrected = rng() & kMask;
      const uint32_t uncorrectable = rng() & kMask;
      bench.top->corrected_next = corrected;
      bench.top->uncorrectable_next = uncorrectable;
      bench.step();
      if (bench.top->corrected != corrected || bench.top->uncorrectable != uncorrectable)
        reason = "report differs from the inputs of the tick before, tick " + std::to_string(tick);
    }
    report.end(bench.context, "err_report_follows", reason);
  }

  // ---- One copy upset, in ticks with and without a detection ---------------
  // The bench's own sum of the reported counts must match the sum of the inputs.
  report.begin(bench.context);
  {
    std::string reason;
    uint64_t sent_corrected = 0;
    uint64_t sent_uncorrectable = 0;
    uint64_t seen_corrected = 0;
    uint64_t seen_uncorrectable = 0;
    int upsets_with = 0;
    int upsets_without = 0;
    for (int tick = 0; tick < 4000 && reason.empty(); ++tick) {
      const bool detection = (rng() % 3) == 0;
      const uint32_t corrected = detection ? (rng() & kMask) | 1u : 0;
      const uint32_t uncorrectable = detection ? rng() & kMask : 0;
      bench.top->corrected_next = corrected;
      bench.top->uncorrectable_next = uncorrectable;
      bench.step();
      sent_corrected += corrected;
      sent_uncorrectable += uncorrectable;

      const int victim = rng() % 6;
      const uint32_t flips = (rng() & kMask) | 1u;
      bench.copy(victim) ^= flips;
      bench.top->eval();
      if (detection) ++upsets_with;
      else ++upsets_without;

      if (bench.top->corrected != corrected || bench.top->uncorrectable != uncorrectable)
        reason = "copy " + std::to_string(victim) + " upset changed the report, tick " + std::to_string(tick);
      seen_corrected += bench.top->corrected;
      seen_uncorrectable += bench.top->uncorrectable;
    }
    bench.top->corrected_next = 0;
    bench.top->uncorrectable_next = 0;
    bench.step();
    if (reason.empty() && (bench.top->corrected != 0 || bench.top->uncorrectable != 0))
      reason = "upset copy not repaired by the next write";
    if (reason.empty() && (seen_corrected != sent_corrected || seen_uncorrectable != sent_uncorrectable))
      reason = "reported totals differ from the inputs";
    if (reason.empty() && (upsets_with == 0 || upsets_without == 0)) reason = "an upset kind was never planted";
    report.end(bench.context, "err_report_upset_one_copy", reason);
  }

  // ---- Held without a write, one copy upset ---------------------------------------
  // With the write enable low the report holds its value, as on a gated clock, and an
  // upset copy is still repaired on the next edge.
  report.begin(bench.context);
  {
    std::string reason;
    for (int trial = 0; trial < 200 && reason.empty(); ++trial) {
      const uint32_t corrected = rng() & kMask;
      const uint32_t uncorrectable = rng() & kMask;
      bench.top->we = 1;
      bench.top->corrected_next = corrected;
      bench.top->uncorrectable_next = uncorrectable;
      bench.step();
      bench.top->we = 0;
      bench.top->corrected_next = rng() & kMask;
      bench.top->uncorrectable_next = rng() & kMask;
      const int victim = trial % 6;
      bench.copy(victim) ^= (rng() & kMask) | 1u;
      bench.top->eval();
      for (int hold = 0; hold < 3 && reason.empty(); ++hold) {
        if (bench.top->corrected != corrected || bench.top->uncorrectable != uncorrectable)
          reason = "held report changed, trial " + std::to_string(trial);
        bench.step();
      }
      if (reason.empty() && bench.copy(victim) != (victim < 3 ? corrected : uncorrectable))
        reason = "upset copy not repaired while held";
    }
    bench.top->we = 1;
    report.end(bench.context, "err_report_hold_upset_repaired", reason);
  }

  bench.top->final();
  return report.finish();
}
