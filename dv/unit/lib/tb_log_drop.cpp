// ============================================================================
// tb_log_drop.cpp : lost-entry counts of brn_log_drop
// ============================================================================

#include <algorithm>
#include <memory>
#include <random>
#include <string>

#include "Vbrn_log_drop.h"
#include "Vbrn_log_drop___024root.h"
#include "tb_lib_util.h"
#include "verilated.h"

namespace {

constexpr int kCountW = TB_COUNT_W;
constexpr int kLostW = TB_LOST_W;
constexpr int kFull = (1 << kCountW) - 1;
constexpr int kLostMax = (1 << kLostW) - 1;

// ---- Reference count ---------------------------------------------------------

// One pulse a tick while entries wait, and the count stops at its largest value
struct Reference {
  int pending = 0;

  bool pulse() const { return pending != 0; }

  void step(int lost) { pending = std::min(kFull, pending + lost - (pending != 0 ? 1 : 0)); }
};

struct Bench {
  VerilatedContext context;
  std::unique_ptr<Vbrn_log_drop> top;
  Reference reference;
  std::string reason;
  long pulses = 0;

  Bench(int argc, char** argv) {
    setup_context(context, argc, argv);
    top = std::make_unique<Vbrn_log_drop>(&context);
    top->clk = 0;
    top->rst_n = 0;
    top->lost = 0;
    top->eval();
  }

  void reset() {
    top->rst_n = 0;
    top->lost = 0;
    clock();
    clock();
    top->rst_n = 1;
    top->eval();
    reference = Reference{};
    pulses = 0;
  }

  void clock() {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
  }

  // One tick with `lost` entries lost, compared with the reference before the edge
  void tick(int lost) {
    top->lost = lost;
    top->eval();
    if (reason.empty() && bool(top->log_drop_pulse) != reference.pulse())
      reason = "pulse " + std::to_string(top->log_drop_pulse) + ", expected " +
               std::to_string(reference.pulse()) + " with " + std::to_string(reference.pending) + " waiting";
    if (top->log_drop_pulse) ++pulses;
    reference.step(lost);
    clock();
  }

  // Ticks without losses until the reference is empty, plus a few more
  void drain() {
    while (reference.pending != 0) tick(0);
    for (int extra = 0; extra < 4; ++extra) tick(0);
  }

#if TB_TMR
  CData& copy(int index) {
    auto* root = top->rootp;
    if (index == 0) return root->brn_log_drop__DOT__g_tmr__DOT__u_drop_pending__DOT__copy_a_reg;
    if (index == 1) return root->brn_log_drop__DOT__g_tmr__DOT__u_drop_pending__DOT__copy_b_reg;
    return root->brn_log_drop__DOT__g_tmr__DOT__u_drop_pending__DOT__copy_c_reg;
  }
#endif
};

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  TestReport report;
  std::mt19937 rng(0x1d70);
  const std::string prefix = TB_TMR ? "log_drop_tmr_" : "log_drop_";

  // ---- Reset -----------------------------------------------------------------
  report.begin(bench.context);
  bench.reason.clear();
  bench.reset();
  for (int cycle = 0; cycle < 8; ++cycle) bench.tick(0);
  if (bench.reason.empty() && bench.pulses != 0) bench.reason = "pulse without a loss";
  report.end(bench.context, prefix + "reset_quiet", bench.reason);

  // ---- Several entries lost in one tick --------------------------------------
  report.begin(bench.context);
  bench.reason.clear();
  bench.reset();
  for (int lost = 1; lost <= kLostMax && bench.reason.empty(); ++lost) {
    bench.pulses = 0;
    bench.tick(lost);
    bench.drain();
    if (bench.reason.empty() && bench.pulses != lost)
      bench.reason = std::to_string(lost) + " lost in one tick gave " + std::to_string(bench.pulses) + " pulses";
  }
  report.end(bench.context, prefix + "several_in_one_tick", bench.reason);

  // ---- Losses while pulses leave ---------------------------------------------
  report.begin(bench.context);
  bench.reason.clear();
  bench.reset();
  {
    long lost_total = 0;
    for (int cycle = 0; cycle < 6; ++cycle) {
      bench.tick(2);
      lost_total += 2;
    }
    bench.drain();
    if (bench.reason.empty() && bench.pulses != lost_total)
      bench.reason = std::to_string(lost_total) + " lost gave " + std::to_string(bench.pulses) + " pulses";
  }
  report.end(bench.context, prefix + "losses_beside_pulses", bench.reason);

  // ---- Saturation --------------------------------------------------------------
  report.begin(bench.context);
  bench.reason.clear();
  bench.reset();
  {
    const int ticks = 3 * kFull / kLostMax + 4;
    long pulses_while_losing = 0;
    for (int cycle = 0; cycle < ticks; ++cycle) bench.tick(kLostMax);
    pulses_while_losing = bench.pulses;
    if (bench.reason.empty() && bench.reference.pending != kFull) bench.reason = "reference did not saturate";
    bench.pulses = 0;
    bench.drain();
    if (bench.reason.empty() && bench.pulses != kFull)
      bench.reason = "saturated count drained in " + std::to_string(bench.pulses) + " pulses, expected " +
                     std::to_string(kFull);
    if (bench.reason.empty() && pulses_while_losing != ticks - 1)
      bench.reason = "pulses missing while losing";
  }
  report.end(bench.context, prefix + "saturation", bench.reason);

  // ---- Drain ---------------------------------------------------------------------
  report.begin(bench.context);
  bench.reason.clear();
  bench.reset();
  {
    bench.tick(kLostMax);
    int high = 0;
    while (bench.top->log_drop_pulse && high < 4 * kFull) {
      bench.tick(0);
      ++high;
    }
    for (int cycle = 0; cycle < 20; ++cycle) bench.tick(0);
    if (bench.reason.empty() && high != kLostMax)
      bench.reason = "pulse high for " + std::to_string(high) + " ticks, expected " + std::to_string(kLostMax);
    if (bench.reason.empty() && bench.pulses != kLostMax) bench.reason = "pulse came back after the drain";
  }
  report.end(bench.context, prefix + "drain", bench.reason);

  // ---- Random losses ---------------------------------------------------------------
  report.begin(bench.context);
  bench.reason.clear();
  bench.reset();
  for (int cycle = 0; cycle < 20000 && bench.reason.empty(); ++cycle) {
    const int mode = (cycle / 500) % 3;
    int lost = 0;
    if (mode == 0 && rng() % 4 == 0) lost = rng() % (kLostMax + 1);
    if (mode == 1) lost = rng() % (kLostMax + 1);
    bench.tick(lost);
  }
  bench.drain();
  report.end(bench.context, prefix + "random", bench.reason);

#if TB_TMR
  // ---- Upset in one copy ---------------------------------------------------------
  report.begin(bench.context);
  bench.reason.clear();
  bench.reset();
  for (int trial = 0; trial < 200 && bench.reason.empty(); ++trial) {
    bench.pulses = 0;
    const int lost = 1 + rng() % kLostMax;
    bench.tick(lost);
    bench.copy(trial % 3) ^= static_cast<CData>(1u << (rng() % kCountW));
    bench.drain();
    if (bench.reason.empty() && bench.pulses != lost)
      bench.reason = "upset in copy " + std::to_string(trial % 3) + " changed the pulses";
  }
  report.end(bench.context, prefix + "upset_one_copy", bench.reason);
#endif

  bench.top->final();
  return report.finish();
}
