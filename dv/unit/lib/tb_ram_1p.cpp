// ============================================================================
// tb_ram_1p.cpp : brn_ram_1p random traffic against a model
// ============================================================================

#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbrn_ram_1p.h"
#include "tb_lib_util.h"
#include "verilated.h"

#if !defined(TB_WIDTH) || !defined(TB_DEPTH)
#error "TB_WIDTH and TB_DEPTH must describe the build"
#endif

namespace {

constexpr int kWidth = TB_WIDTH;
constexpr int kDepth = TB_DEPTH;
using Word = std::bitset<kWidth>;

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  setup_context(context, argc, argv);
  auto top = std::make_unique<Vbrn_ram_1p>(&context);
  TestReport report;
  std::mt19937 rng(0x1b1b + kWidth);
  std::vector<Word> model(kDepth);
  const std::string suffix = "_" + std::to_string(kDepth) + "x" + std::to_string(kWidth);

  auto random_word = [&]() {
    Word word;
    for (int index = 0; index < kWidth; ++index) word[index] = rng() & 1;
    return word;
  };
  auto step = [&]() {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
  };
  top->clk = 0;
  top->cs = 0;
  top->eval();

  // ---- Fill and read back --------------------------------------------------
  report.begin(context);
  {
    std::string reason;
    for (int addr = 0; addr < kDepth; ++addr) {
      model[addr] = random_word();
      top->cs = 1;
      top->we = 1;
      top->addr = addr;
      set_bits(top->wdata, model[addr], kWidth);
      step();
    }
    for (int addr = 0; addr < kDepth && reason.empty(); ++addr) {
      top->cs = 1;
      top->we = 0;
      top->addr = addr;
      step();
      if (get_bits<kWidth>(top->rdata, kWidth) != model[addr]) reason = "word " + std::to_string(addr) + " differs";
    }
    report.end(context, "ram_1p_fill_read" + suffix, reason);
  }

  // ---- Random traffic, rdata held between reads ----------------------------
  report.begin(context);
  {
    std::string reason;
    Word expected = get_bits<kWidth>(top->rdata, kWidth);
    for (int cycle = 0; cycle < 5000 && reason.empty(); ++cycle) {
      const bool select = rng() & 1;
      const bool write = rng() & 1;
      const int addr = rng() % kDepth;
      const Word value = random_word();
      top->cs = select;
      top->we = write;
      top->addr = addr;
      set_bits(top->wdata, value, kWidth);
      if (select && !write) expected = model[addr];
      if (select && write) model[addr] = value;
      step();
      if (get_bits<kWidth>(top->rdata, kWidth) != expected) reason = "rdata wrong or not held";
    }
    report.end(context, "ram_1p_random_traffic" + suffix, reason);
  }

  top->final();
  return report.finish();
}
