// ============================================================================
// tb_sync.cpp : brn_sync reset value and stage latency
// ============================================================================

#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vbrn_sync.h"
#include "tb_lib_util.h"
#include "verilated.h"

namespace {

constexpr int kStages = 3;
constexpr uint32_t kResetValue = 0x5;

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  setup_context(context, argc, argv);
  auto top = std::make_unique<Vbrn_sync>(&context);
  TestReport report;
  std::mt19937 rng(0x5c5c);

  auto step = [&]() {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
  };

  // ---- Reset value ---------------------------------------------------------
  report.begin(context);
  {
    std::string reason;
    top->clk = 0;
    top->rst_n = 0;
    top->d = 0xa;
    top->eval();
    step();
    if (top->q != kResetValue) reason = "q not at the reset value";
    top->rst_n = 1;
    for (int cycle = 0; cycle < kStages - 1 && reason.empty(); ++cycle) {
      step();
      if (top->q != kResetValue) reason = "reset value left early";
    }
    step();
    if (reason.empty() && top->q != 0xa) reason = "input not through after the stage count";
    report.end(context, "sync_reset_value", reason);
  }

  // ---- Latency -------------------------------------------------------------
  report.begin(context);
  {
    std::string reason;
    std::deque<uint32_t> history(kStages, 0xa);
    for (int cycle = 0; cycle < 1000 && reason.empty(); ++cycle) {
      top->d = rng() & 0xf;
      history.push_back(top->d);
      step();
      history.pop_front();
      if (top->q != history.front()) reason = "q is not d delayed by the stage count";
    }
    report.end(context, "sync_stage_latency", reason);
  }

  top->final();
  return report.finish();
}
