// ============================================================================
// tb_clock_gate.cpp : behavioral brn_clock_gate timing and latch upsets
// ============================================================================

#include <memory>
#include <random>
#include <string>

#include "Vbrn_clock_gate.h"
#include "Vbrn_clock_gate___024root.h"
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

  // ---- Latch upsets -----------------------------------------------------------
  // Each copy is flipped with the gate closed and open, once while clk is high and
  // once while clk is low. The copy stays flipped in the model until the latch is next
  // evaluated, so a flip in the low phase is carried through the high phase after it.
  report.begin(context);
  {
    std::string reason;
    auto& latches = top->rootp->brn_clock_gate__DOT__enable_latch;
    const int copies = 3;
    int upsets = 0;
    for (int copy = 0; copy < copies && reason.empty(); ++copy) {
      for (int open = 0; open < 2 && reason.empty(); ++open) {
        for (int high = 0; high < 2 && reason.empty(); ++high) {
          const std::string label = "copy " + std::to_string(copy) + (open ? " open" : " closed") +
                                    (high ? ", clk high: " : ", clk low: ");
          const uint8_t all = open ? 0x7 : 0x0;
          top->enable = open;
          top->force_on = 0;
          top->clk = 0;
          top->eval();
          top->clk = 1;
          top->eval();
          if (top->gclk != open || latches != all) {
            reason = label + "gate not settled before the upset";
            break;
          }

          // Upset
          if (!high) {
            top->clk = 0;
            top->eval();
          }
          latches ^= uint8_t(1u << copy);
          top->eval();
          ++upsets;
          const bool want_now = high && open;
          if (top->gclk != want_now) reason = label + "gclk changed at the upset";

          // Rest of the phase, with the enable moving while clk is high
          if (reason.empty() && high) {
            top->enable = !open;
            top->eval();
            if (top->gclk != want_now) reason = label + "gclk changed with the enable while clk high";
            top->enable = open;
            top->eval();
          }

          // A flip in the low phase is still in the copy through the next high phase
          if (reason.empty() && !high) {
            top->clk = 1;
            top->eval();
            if (top->gclk != open) reason = label + "gclk wrong in the high phase after the upset";
          }

          // Reload in the next low phase
          if (reason.empty()) {
            top->clk = 0;
            top->eval();
            if (top->gclk) reason = label + "gclk high while clk low";
            if (reason.empty() && latches != all) reason = label + "copy not reloaded in the low phase";
          }
          if (reason.empty()) {
            top->clk = 1;
            top->eval();
            if (top->gclk != open) reason = label + "gclk wrong after the reload";
          }
        }
      }
    }
    if (reason.empty() && upsets != 12) reason = "ran " + std::to_string(upsets) + " upsets instead of 12";
    report.end(context, "clock_gate_latch_upsets", reason);
  }

  top->final();
  return report.finish();
}
