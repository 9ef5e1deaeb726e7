// ============================================================================
// tb_clock_gate.cpp : behavioral brn_clock_gate enable timing
// ============================================================================

#include <memory>
#include <random>
#include <string>

#include "Vbrn_clock_gate.h"
#include "tb_lib_util.h"
#include "verilated.h"

int main(int argc, char** argv) {
  VerilatedContext context;
  setup_context(context, argc, argv);
  auto top = std::make_unique<Vbrn_clock_gate>(&context);
  TestReport report;
  std::mt19937 rng(0xc6c6);

  // ---- Gating against a latch model ----------------------------------------
  report.begin(context);
  {
    std::string reason;
    bool latched = false;
    top->clk = 0;
    top->enable = 0;
    top->force_on = 0;
    top->eval();
    for (int cycle = 0; cycle < 2000 && reason.empty(); ++cycle) {
      // Low phase: the latch follows the enables
      top->enable = rng() & 1;
      top->force_on = (rng() % 4) == 0;
      top->clk = 0;
      top->eval();
      latched = top->enable || top->force_on;
      if (top->gclk) reason = "gclk high while clk low";

      // High phase: enable changes must not reach gclk
      top->clk = 1;
      top->eval();
      if (reason.empty() && top->gclk != latched) reason = "gclk does not follow the latched enable";
      top->enable = rng() & 1;
      top->force_on = rng() & 1;
      top->eval();
      if (reason.empty() && top->gclk != latched) reason = "enable change passed while clk high";
    }
    report.end(context, "clock_gate_latched_enable", reason);
  }

  top->final();
  return report.finish();
}
