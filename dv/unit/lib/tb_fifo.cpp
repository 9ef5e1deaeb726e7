// ============================================================================
// tb_fifo.cpp : brn_fifo against a C++ queue
// ============================================================================

#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vbrn_fifo.h"
#include "Vbrn_fifo___024root.h"
#include "tb_lib_util.h"
#include "verilated.h"

#ifndef TB_DEPTH
#error "TB_DEPTH must give the FIFO depth of the build"
#endif

namespace {

constexpr int kDepth = TB_DEPTH;
constexpr uint32_t kDataMask = TB_WIDTH >= 32 ? 0xffffffffu : (1u << TB_WIDTH) - 1;

struct Bench {
  VerilatedContext context;
  std::unique_ptr<Vbrn_fifo> top;
  std::mt19937 rng{0xf1f0u + kDepth};
  std::deque<uint32_t> model;
  bool holding = false;
  bool first_after_reset = false;

  Bench(int argc, char** argv) {
    setup_context(context, argc, argv);
    top = std::make_unique<Vbrn_fifo>(&context);
    top->clk = 0;
    top->s_valid = 0;
    top->m_ready = 0;
    top->eval();
  }

  void step() {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
  }

  void reset(int cycles) {
    top->rst_n = 0;
    top->s_valid = 0;
    holding = false;
    for (int cycle = 0; cycle < cycles; ++cycle) step();
    top->rst_n = 1;
    top->eval();
    model.clear();
    first_after_reset = true;
  }

  // Compares outputs with the queue before the clock edge
  std::string compare() {
    if (top->m_valid != !model.empty()) return "m_valid disagrees with queue";
    if (!model.empty() && top->m_data != model.front()) return "m_data is not the oldest word";
    if (top->count != model.size()) return "count disagrees with queue";
    return "";
  }

  // One cycle of traffic; the source holds a word until it is taken
  std::string cycle(int valid_percent, int ready_percent, bool& pushed, bool& popped) {
    std::uniform_int_distribution<int> percent(0, 99);
    if (!holding && percent(rng) < valid_percent) {
      top->s_valid = 1;
      top->s_data = rng() & kDataMask;
      holding = true;
    }
    top->m_ready = percent(rng) < ready_percent;
    top->eval();
    std::string reason = compare();
    // s_ready is registered, so it rises one cycle after reset ends
    const bool ready_expected = model.size() < static_cast<std::size_t>(kDepth) && !first_after_reset;
    first_after_reset = false;
    if (reason.empty() && top->s_ready != ready_expected) reason = "s_ready disagrees with queue";
    pushed = top->s_valid && top->s_ready;
    popped = top->m_valid && top->m_ready;
    if (popped) model.pop_front();
    if (pushed) {
      model.push_back(top->s_data);
      holding = false;
    }
    step();
    if (!holding) top->s_valid = 0;
    return reason;
  }
};

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  TestReport report;
  const std::string suffix = "_d" + std::to_string(kDepth);
  bench.reset(2);

  // ---- Random traffic ------------------------------------------------------
  report.begin(bench.context);
  {
    std::string reason;
    bool seen_full = false;
    bool seen_empty_pop_attempt = false;
    bool seen_push_while_full = false;
    const int phases[][2] = {{90, 20}, {20, 90}, {60, 60}, {100, 100}, {50, 50}};
    for (int round = 0; round < 40 && reason.empty(); ++round) {
      for (const auto& phase : phases) {
        for (int count = 0; count < 200 && reason.empty(); ++count) {
          if (bench.model.size() == static_cast<std::size_t>(kDepth)) {
            seen_full = true;
            if (bench.top->s_valid) seen_push_while_full = true;
          }
          if (bench.model.empty()) seen_empty_pop_attempt = true;
          bool pushed = false;
          bool popped = false;
          reason = bench.cycle(phase[0], phase[1], pushed, popped);
        }
      }
    }
    if (reason.empty() && !(seen_full && seen_empty_pop_attempt && seen_push_while_full))
      reason = "traffic never reached both full and empty";
    report.end(bench.context, "fifo_random_against_queue" + suffix, reason);
  }

  // ---- Throughput ----------------------------------------------------------
  report.begin(bench.context);
  {
    std::string reason;
    bench.reset(1);
    int pops = 0;
    for (int count = 0; count < 200 && reason.empty(); ++count) {
      bool pushed = false;
      bool popped = false;
      reason = bench.cycle(100, 100, pushed, popped);
      if (count >= 10 && popped) ++pops;
    }
    // A one-deep FIFO is full whenever it holds a word, so it moves every other cycle
    const int expected = kDepth >= 2 ? 190 : 95;
    if (reason.empty() && pops != expected)
      reason = std::to_string(pops) + " words in 190 cycles, expected " + std::to_string(expected);
    report.end(bench.context, "fifo_full_throughput" + suffix, reason);
  }

  // ---- Full FIFO does not take a word beside a pop -------------------------
  report.begin(bench.context);
  {
    std::string reason;
    bench.reset(1);
    bool pushed = false;
    bool popped = false;
    while (bench.model.size() < static_cast<std::size_t>(kDepth) && reason.empty())
      reason = bench.cycle(100, 0, pushed, popped);
    bench.top->s_valid = 1;
    bench.top->s_data = 0x5a & kDataMask;
    bench.holding = true;
    bench.top->m_ready = 1;
    bench.top->eval();
    if (reason.empty() && bench.top->s_ready) reason = "s_ready high while full";
    if (reason.empty()) reason = bench.cycle(100, 100, pushed, popped);
    if (reason.empty() && (pushed || !popped)) reason = "full FIFO pushed beside a pop";
    report.end(bench.context, "fifo_full_ignores_pop" + suffix, reason);
  }

  // ---- Reset in mid-traffic ------------------------------------------------
  report.begin(bench.context);
  {
    std::string reason;
    bool pushed = false;
    bool popped = false;
    for (int count = 0; count < 50 && reason.empty(); ++count) reason = bench.cycle(70, 40, pushed, popped);
    bench.top->rst_n = 0;
    bench.top->s_valid = 1;
    bench.step();
    bench.top->eval();
    if (reason.empty() && (bench.top->s_ready || bench.top->m_valid)) reason = "handshake open in reset";
    bench.step();
    bench.top->rst_n = 1;
    bench.model.clear();
    bench.first_after_reset = true;
    bench.holding = true;
    bench.top->s_data = 0x3c & kDataMask;
    bench.top->eval();
    if (reason.empty() && (bench.top->s_ready || bench.top->m_valid || bench.top->count != 0))
      reason = "state left over after reset";
    // Access held from the first cycle after reset is taken once s_ready rises
    for (int count = 0; count < 200 && reason.empty(); ++count) reason = bench.cycle(70, 40, pushed, popped);
    report.end(bench.context, "fifo_reset_mid_traffic" + suffix, reason);
  }

  // ---- Upset in a pointer or the count --------------------------------------
  // The checker flags the upset itself, so only the traffic after the FIFO has
  // drained is checked, assertions included
  {
    std::string reason;
    int fired = 0;
    for (int target = 0; target < 3 && reason.empty(); ++target) {
      bench.reset(1);
      bool pushed = false;
      bool popped = false;
      for (int count = 0; count < 30 && reason.empty(); ++count) reason = bench.cycle(80, 30, pushed, popped);
      auto* root = bench.top->rootp;
      if (target == 0) root->brn_fifo__DOT__wr_ptr_reg ^= 1;
      if (target == 1) root->brn_fifo__DOT__rd_ptr_reg ^= 1;
      if (target == 2) root->brn_fifo__DOT__count_reg ^= 1;
      // Words around the upset may be lost or repeated until the FIFO drains
      bench.top->s_valid = 0;
      bench.holding = false;
      for (int count = 0; count < 4 * kDepth + 8; ++count) {
        bench.top->m_ready = 1;
        bench.step();
      }
      bench.top->eval();
      if (reason.empty() && (bench.top->m_valid || bench.top->count != 0)) reason = "FIFO did not drain";
      bench.model.clear();
      const int errors_before = bench.context.errorCount();
      for (int count = 0; count < 2000 && reason.empty(); ++count) reason = bench.cycle(60, 50, pushed, popped);
      fired += bench.context.errorCount() - errors_before;
      if (!reason.empty()) reason += " after an upset of " + std::string(target == 0 ? "wr_ptr" : target == 1 ? "rd_ptr" : "count");
    }
    if (reason.empty() && fired > 0) reason = std::to_string(fired) + " assertion(s) fired after the drain";
    report.begin(bench.context);
    report.end(bench.context, "fifo_upset_realigned_when_empty" + suffix, reason);
  }

  // ---- Read pointer upset --------------------------------------------------
  // The words of that fill come out in the wrong order, and once the FIFO has
  // emptied the read pointer is back on the write pointer.
  if (kDepth >= 2) {
    report.begin(bench.context);
    std::string reason;
    bench.reset(1);
    bool pushed = false;
    bool popped = false;
    while (bench.model.size() < static_cast<std::size_t>(kDepth) && reason.empty())
      reason = bench.cycle(100, 0, pushed, popped);
    if (reason.empty()) reason = bench.cycle(0, 100, pushed, popped);
    auto& pointer = bench.top->rootp->brn_fifo__DOT__rd_ptr_reg;
    pointer = static_cast<CData>((pointer + 1) % kDepth);
    bench.top->s_valid = 0;
    bench.top->m_ready = 1;
    for (int count = 0; count < 4 * kDepth && bench.top->m_valid; ++count) bench.step();
    if (reason.empty() && bench.top->m_valid) reason = "FIFO did not empty";
    bench.model.clear();
    bench.holding = false;
    for (int count = 0; count < 2000 && reason.empty(); ++count) reason = bench.cycle(60, 50, pushed, popped);
    report.end(bench.context, "fifo_pointer_upset_realigns" + suffix, reason);
  }

  bench.top->final();
  return report.finish();
}
