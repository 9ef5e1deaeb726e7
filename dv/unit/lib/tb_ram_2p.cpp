// ============================================================================
// tb_ram_2p.cpp : brn_ram_2p read-first and latency against a model
// ============================================================================

#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbrn_ram_2p.h"
#include "tb_lib_util.h"
#include "verilated.h"

#if !defined(TB_WIDTH) || !defined(TB_DEPTH)
#error "TB_WIDTH and TB_DEPTH must describe the build"
#endif

namespace {

constexpr int kWidth = TB_WIDTH;
constexpr int kDepth = TB_DEPTH;
constexpr uint64_t kMask = kWidth >= 64 ? ~uint64_t{0} : (uint64_t{1} << kWidth) - 1;

struct Bench {
  VerilatedContext context;
  std::unique_ptr<Vbrn_ram_2p> top;
  std::vector<uint64_t> model = std::vector<uint64_t>(kDepth);

  Bench(int argc, char** argv) {
    setup_context(context, argc, argv);
    top = std::make_unique<Vbrn_ram_2p>(&context);
    top->clk = 0;
    idle();
    top->eval();
  }

  void idle() {
    top->a_rd_en = 0;
    top->b_cs = 0;
    top->b_we = 0;
  }

  void step() {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
  }
};

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  TestReport report;
  std::mt19937_64 rng(0x2b2b + kWidth);
  const std::string suffix = "_" + std::to_string(kDepth) + "x" + std::to_string(kWidth);

  // Fill through port B
  for (int addr = 0; addr < kDepth; ++addr) {
    bench.model[addr] = rng() & kMask;
    bench.top->b_cs = 1;
    bench.top->b_we = 1;
    bench.top->b_addr = addr;
    bench.top->b_wdata = bench.model[addr];
    bench.step();
  }
  bench.idle();

  // ---- Read-first on a same-address collision -------------------------------
  report.begin(bench.context);
  {
    std::string reason;
    for (int trial = 0; trial < 200 && reason.empty(); ++trial) {
      const int addr = rng() % kDepth;
      const uint64_t fresh = rng() & kMask;
      bench.top->a_rd_en = 1;
      bench.top->a_rd_addr = addr;
      bench.top->b_cs = 1;
      bench.top->b_we = 1;
      bench.top->b_addr = addr;
      bench.top->b_wdata = fresh;
      bench.step();
      bench.idle();
      bench.top->eval();
      if (bench.top->a_rd_data != bench.model[addr]) reason = "port A did not return the old word";
      bench.model[addr] = fresh;
      bench.top->a_rd_en = 1;
      bench.step();
      bench.idle();
      bench.top->eval();
      if (reason.empty() && bench.top->a_rd_data != fresh) reason = "new word missing on the next read";
    }
    report.end(bench.context, "ram_2p_read_first" + suffix, reason);
  }

  // ---- Random traffic with held outputs -------------------------------------
  report.begin(bench.context);
  {
    std::string reason;
    uint64_t a_expected = bench.top->a_rd_data;
    uint64_t b_expected = bench.top->b_rdata;
    for (int cycle = 0; cycle < 20000 && reason.empty(); ++cycle) {
      const bool a_read = rng() & 1;
      const bool b_access = rng() & 1;
      const bool b_write = rng() & 1;
      const int a_addr = rng() % kDepth;
      const int b_addr = rng() % kDepth;
      bench.top->a_rd_en = a_read;
      bench.top->a_rd_addr = a_addr;
      bench.top->b_cs = b_access;
      bench.top->b_we = b_write;
      bench.top->b_addr = b_addr;
      bench.top->b_wdata = rng() & kMask;
      if (a_read) a_expected = bench.model[a_addr];
      if (b_access && !b_write) b_expected = bench.model[b_addr];
      if (b_access && b_write) bench.model[b_addr] = bench.top->b_wdata;
      bench.step();
      if (bench.top->a_rd_data != a_expected) reason = "port A data wrong or not held";
      else if (bench.top->b_rdata != b_expected) reason = "port B data wrong or not held";
    }
    report.end(bench.context, "ram_2p_random_traffic" + suffix, reason);
  }

  bench.top->final();
  return report.finish();
}
