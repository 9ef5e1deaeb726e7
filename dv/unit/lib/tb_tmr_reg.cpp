// ============================================================================
// tb_tmr_reg.cpp : upsets in each copy of brn_tmr_reg
// ============================================================================

#include <memory>
#include <random>
#include <string>

#include "Vbrn_tmr_reg.h"
#include "Vbrn_tmr_reg___024root.h"
#include "tb_lib_util.h"
#include "verilated.h"

namespace {

constexpr uint32_t kResetValue = 0xa5;

struct Bench {
  VerilatedContext context;
  std::unique_ptr<Vbrn_tmr_reg> top;

  Bench(int argc, char** argv) {
    setup_context(context, argc, argv);
    top = std::make_unique<Vbrn_tmr_reg>(&context);
    top->clk = 0;
    top->we = 0;
    top->eval();
  }

  void step() {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
  }

  CData& copy(int index) {
    auto* root = top->rootp;
    if (index == 0) return root->brn_tmr_reg__DOT__copy_a_reg;
    if (index == 1) return root->brn_tmr_reg__DOT__copy_b_reg;
    return root->brn_tmr_reg__DOT__copy_c_reg;
  }

  bool copies_equal(uint32_t value) { return copy(0) == value && copy(1) == value && copy(2) == value; }
};

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  TestReport report;
  std::mt19937 rng(0x7a7a);

  // ---- Reset value ---------------------------------------------------------
  report.begin(bench.context);
  {
    std::string reason;
    bench.top->rst_n = 0;
    bench.step();
    bench.step();
    bench.top->rst_n = 1;
    bench.top->eval();
    if (bench.top->q != kResetValue || !bench.copies_equal(kResetValue) || bench.top->mismatch)
      reason = "copies not at the reset value";
    report.end(bench.context, "tmr_reset_value", reason);
  }

  // ---- Single upset in each copy -------------------------------------------
  report.begin(bench.context);
  {
    std::string reason;
    for (int trial = 0; trial < 300 && reason.empty(); ++trial) {
      const uint32_t value = rng() & 0xff;
      bench.top->we = 1;
      bench.top->wdata = value;
      bench.step();
      bench.top->we = 0;
      bench.top->wdata = rng() & 0xff;
      bench.top->eval();
      const int victim = trial % 3;
      const uint32_t flips = (rng() & 0xff) | 1;
      bench.copy(victim) ^= flips;
      bench.top->eval();
      if (bench.top->q != value) reason = "q changed by an upset in copy " + std::to_string(victim);
      else if (!bench.top->mismatch) reason = "mismatch low with a damaged copy";
      bench.step();
      if (reason.empty() && !bench.copies_equal(value)) reason = "copy not repaired after one clock";
      if (reason.empty() && (bench.top->mismatch || bench.top->q != value)) reason = "mismatch or q wrong after repair";
    }
    report.end(bench.context, "tmr_upset_each_copy_repaired", reason);
  }

  // ---- Write beside an upset -----------------------------------------------
  report.begin(bench.context);
  {
    std::string reason;
    for (int victim = 0; victim < 3 && reason.empty(); ++victim) {
      const uint32_t value = rng() & 0xff;
      bench.copy(victim) ^= 0x81;
      bench.top->we = 1;
      bench.top->wdata = value;
      bench.step();
      bench.top->we = 0;
      bench.top->eval();
      if (!bench.copies_equal(value) || bench.top->q != value) reason = "write lost beside an upset";
    }
    report.end(bench.context, "tmr_write_beside_upset", reason);
  }

  // ---- Hold without writes -------------------------------------------------
  report.begin(bench.context);
  {
    std::string reason;
    const uint32_t value = bench.top->q;
    for (int cycle = 0; cycle < 100 && reason.empty(); ++cycle) {
      bench.top->wdata = rng() & 0xff;
      bench.step();
      if (bench.top->q != value) reason = "q changed without a write";
    }
    report.end(bench.context, "tmr_hold", reason);
  }

  bench.top->final();
  return report.finish();
}
