// ============================================================================
// tb_table_2bank.cpp : brn_table_2bank upset counting and write-back
// ============================================================================

#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbrn_table_2bank.h"
#include "Vbrn_table_2bank___024root.h"
#include "tb_lib_util.h"
#include "verilated.h"

namespace {

constexpr int kMems = 2;
constexpr int kDepth = 8;
constexpr int kDataW = 16;
constexpr uint64_t kDataMask = (uint64_t{1} << kDataW) - 1;

struct Bench {
  VerilatedContext context;
  std::unique_ptr<Vbrn_table_2bank> top;
  SecdedReference reference{kDataW};
  std::mt19937_64 rng{0x7ab1e};
  std::vector<std::vector<uint64_t>> data = std::vector<std::vector<uint64_t>>(kMems, std::vector<uint64_t>(kDepth, 0));
  uint64_t now = 0;
  uint64_t corrected = 0;
  uint64_t uncorrectable = 0;
  uint64_t scrub_corrected = 0;
  uint64_t ue_reports = 0;

  Bench(int argc, char** argv) {
    setup_context(context, argc, argv);
    top = std::make_unique<Vbrn_table_2bank>(&context);
    top->clk = 0;
    idle();
    top->eval();
  }

  void idle() {
    top->rd_en = 0;
    top->wr_valid = 0;
    top->s_scrub_valid = 0;
  }

  auto& word(int mem, int addr) {
    if (mem == 0) return top->rootp->brn_table_2bank__DOT__g_mem__BRA__0__KET____DOT__u_ram__DOT__u_ram__DOT__mem[addr];
    return top->rootp->brn_table_2bank__DOT__g_mem__BRA__1__KET____DOT__u_ram__DOT__u_ram__DOT__mem[addr];
  }

  Bits stored(int mem, int addr) { return get_bits(word(mem, addr), reference.code_w); }

  // Copy 0 to 2 of the corrected count, of the uncorrectable count or of the counted map
  uint32_t copy_value(int reg, int copy) {
    auto* root = top->rootp;
    const uint32_t copies[3][3] = {
        {root->brn_table_2bank__DOT__u_err_report__DOT__u_corrected__DOT__copy_a_reg,
         root->brn_table_2bank__DOT__u_err_report__DOT__u_corrected__DOT__copy_b_reg,
         root->brn_table_2bank__DOT__u_err_report__DOT__u_corrected__DOT__copy_c_reg},
        {root->brn_table_2bank__DOT__u_err_report__DOT__u_uncorrectable__DOT__copy_a_reg,
         root->brn_table_2bank__DOT__u_err_report__DOT__u_uncorrectable__DOT__copy_b_reg,
         root->brn_table_2bank__DOT__u_err_report__DOT__u_uncorrectable__DOT__copy_c_reg},
        {root->brn_table_2bank__DOT__u_counted_ue__DOT__copy_a_reg,
         root->brn_table_2bank__DOT__u_counted_ue__DOT__copy_b_reg,
         root->brn_table_2bank__DOT__u_counted_ue__DOT__copy_c_reg}};
    return copies[reg][copy];
  }

  void flip_copy(int reg, int copy, uint32_t mask) {
    auto* root = top->rootp;
    if (reg == 0 && copy == 0) root->brn_table_2bank__DOT__u_err_report__DOT__u_corrected__DOT__copy_a_reg ^= mask;
    if (reg == 0 && copy == 1) root->brn_table_2bank__DOT__u_err_report__DOT__u_corrected__DOT__copy_b_reg ^= mask;
    if (reg == 0 && copy == 2) root->brn_table_2bank__DOT__u_err_report__DOT__u_corrected__DOT__copy_c_reg ^= mask;
    if (reg == 1 && copy == 0) root->brn_table_2bank__DOT__u_err_report__DOT__u_uncorrectable__DOT__copy_a_reg ^= mask;
    if (reg == 1 && copy == 1) root->brn_table_2bank__DOT__u_err_report__DOT__u_uncorrectable__DOT__copy_b_reg ^= mask;
    if (reg == 1 && copy == 2) root->brn_table_2bank__DOT__u_err_report__DOT__u_uncorrectable__DOT__copy_c_reg ^= mask;
    if (reg == 2 && copy == 0) root->brn_table_2bank__DOT__u_counted_ue__DOT__copy_a_reg ^= mask;
    if (reg == 2 && copy == 1) root->brn_table_2bank__DOT__u_counted_ue__DOT__copy_b_reg ^= mask;
    if (reg == 2 && copy == 2) root->brn_table_2bank__DOT__u_counted_ue__DOT__copy_c_reg ^= mask;
  }

  Bits encoded(uint64_t value) {
    Bits bits;
    for (int index = 0; index < kDataW; ++index) bits[index] = (value >> index) & 1;
    return reference.encode(bits);
  }

  bool clean(int mem, int addr) { return stored(mem, addr) == encoded(data[mem][addr]); }

  void inject(int mem, int addr, int bit) {
    Bits value = stored(mem, addr);
    value.flip(bit);
    set_bits(word(mem, addr), value, reference.code_w);
  }

  void cycle() {
    top->eval();
    if (top->wr_valid && top->wr_ready) data[top->wr_mem][top->wr_addr] = top->wr_data & kDataMask;
    corrected += top->fn_corrected;
    uncorrectable += top->fn_uncorrectable;
    scrub_corrected += top->scrub_rsp_corrected;
    ue_reports += top->ue_report;
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
    ++now;
  }

  void idle_cycles(int count) {
    idle();
    for (int index = 0; index < count; ++index) cycle();
  }

  void read(int addr) {
    top->rd_en = 1;
    top->rd_addr = addr;
  }

  void write(int mem, int addr, uint64_t value) {
    top->wr_valid = 1;
    top->wr_mem = mem;
    top->wr_addr = addr;
    top->wr_data = value & kDataMask;
  }

  void fill() {
    for (int mem = 0; mem < kMems; ++mem)
      for (int addr = 0; addr < kDepth; ++addr) {
        idle();
        write(mem, addr, rng());
        cycle();
      }
    idle_cycles(4);
  }

  // One scrub read of flat word mem * kDepth + addr, granted in a free tick
  void scrub(int mem, int addr) {
    idle();
    top->s_scrub_valid = 1;
    top->s_scrub_addr = mem * kDepth + addr;
    for (int count = 0; count < 20; ++count) {
      top->eval();
      const bool granted = top->s_scrub_ready;
      cycle();
      if (granted) break;
    }
    idle_cycles(6);
  }

  void reset() {
    top->rst_n = 0;
    idle();
    for (int index = 0; index < 3; ++index) cycle();
    top->rst_n = 1;
    for (int count = 0; count < 4 * kDepth && !top->init_done; ++count) cycle();
    for (auto& memory : data)
      for (auto& value : memory) value = 0;
    // Outputs before the first edge in reset are not defined
    corrected = 0;
    uncorrectable = 0;
    scrub_corrected = 0;
    ue_reports = 0;
  }
};

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  TestReport report;

  bench.reset();
  bench.fill();

  // ---- A word of the bank in force read on every tick ------------------------
  report.begin(bench.context);
  {
    std::string reason;
    const int addr = 3;
    bench.inject(0, addr, 7);
    const uint64_t before = bench.corrected;
    for (int count = 0; count < 50; ++count) {
      bench.idle();
      bench.read(addr);
      bench.cycle();
    }
    bench.idle_cycles(4);
    if (bench.corrected - before != 1) reason = "counted " + std::to_string(bench.corrected - before) + " times";
    if (reason.empty() && !bench.clean(0, addr)) reason = "word not written back";
    const uint64_t scrub_before = bench.scrub_corrected;
    bench.scrub(0, addr);
    if (reason.empty() && bench.scrub_corrected != scrub_before) reason = "scrub found the word damaged";
    if (reason.empty() && bench.uncorrectable != 0) reason = "uncorrectable count moved";
    report.end(bench.context, "table_upset_read_every_tick_counted_once", reason);
  }

  // ---- Both memories upset at one address --------------------------------------
  report.begin(bench.context);
  {
    std::string reason;
    const int addr = 5;
    bench.inject(0, addr, 2);
    bench.inject(1, addr, bench.reference.code_w - 1);
    const uint64_t before = bench.corrected;
    for (int count = 0; count < 20; ++count) {
      bench.idle();
      bench.read(addr);
      bench.cycle();
    }
    bench.idle_cycles(4);
    if (bench.corrected - before != 2) reason = "counted " + std::to_string(bench.corrected - before) + " times";
    if (reason.empty() && !(bench.clean(0, addr) && bench.clean(1, addr))) reason = "words not written back";
    report.end(bench.context, "table_two_memories_counted_once_each", reason);
  }

  // ---- Configuration write meets the write-back ----------------------------------
  report.begin(bench.context);
  {
    std::string reason;
    // The write goes in the response tick (read stale, not counted) or in the tick
    // after it, when the write-back is due and the write wins
    const int offsets[] = {2, 3};
    for (int offset : offsets) {
      const int addr = 6;
      bench.inject(1, addr, 4);
      const uint64_t before = bench.corrected;
      const uint64_t value = bench.rng() & kDataMask;
      for (int step = 0; step <= offset; ++step) {
        bench.idle();
        if (step == 0) bench.read(addr);
        if (step == offset) bench.write(1, addr, value);
        bench.cycle();
      }
      bench.idle_cycles(4);
      const uint64_t expected = offset == 2 ? 0 : 1;
      if (reason.empty() && bench.corrected - before != expected)
        reason = "counted " + std::to_string(bench.corrected - before) + " times, write at " + std::to_string(offset);
      if (reason.empty() && bench.stored(1, addr) != bench.encoded(value)) reason = "write-back overwrote the write";
    }
    report.end(bench.context, "table_writeback_cancelled_by_write", reason);
  }

  // ---- Read meets the scrub of the word -------------------------------------------
  report.begin(bench.context);
  {
    std::string reason;
    for (int offset = -3; offset <= 3 && reason.empty(); ++offset) {
      const int addr = 1;
      bench.inject(0, addr, 9);
      const uint64_t before = bench.corrected + bench.scrub_corrected;
      for (int step = -3; step <= 3; ++step) {
        bench.idle();
        if (step == offset) bench.read(addr);
        if (step == 0) {
          bench.top->s_scrub_valid = 1;
          bench.top->s_scrub_addr = addr;
        }
        bench.cycle();
      }
      bench.idle_cycles(6);
      const uint64_t total = bench.corrected + bench.scrub_corrected - before;
      if (total != 1) reason = "counted " + std::to_string(total) + " times, read at " + std::to_string(offset);
      if (reason.empty() && !bench.clean(0, addr)) reason = "word not repaired";
    }
    report.end(bench.context, "table_read_meets_scrub_counted_once", reason);
  }

  // ---- Uncorrectable word counted once until rewritten --------------------------
  report.begin(bench.context);
  {
    std::string reason;
    const int addr = 4;
    bench.inject(0, addr, 1);
    bench.inject(0, addr, 3);
    const uint64_t before = bench.uncorrectable;
    const uint64_t reports_before = bench.ue_reports;
    for (int count = 0; count < 10; ++count) {
      bench.idle();
      bench.read(addr);
      bench.cycle();
    }
    bench.idle_cycles(4);
    if (bench.uncorrectable - before != 1) reason = "uncorrectable counted " + std::to_string(bench.uncorrectable - before);
    if (reason.empty() && bench.ue_reports - reports_before != 1) reason = "uncorrectable reported more than once";
    bench.idle();
    bench.write(0, addr, 0x1234);
    bench.cycle();
    bench.idle_cycles(3);
    bench.inject(0, addr, 0);
    bench.inject(0, addr, 5);
    bench.read(addr);
    bench.cycle();
    bench.idle_cycles(4);
    if (reason.empty() && bench.uncorrectable - before != 2) reason = "rewritten word not counted again";
    bench.idle();
    bench.write(0, addr, 0x4321);
    bench.cycle();
    bench.idle_cycles(3);
    report.end(bench.context, "table_uncorrectable_counted_once_until_rewritten", reason);
  }

  // ---- Random upsets under reads, writes and scrub ---------------------------------
  report.begin(bench.context);
  {
    std::string reason;
    bench.fill();
    uint64_t planted = 0;
    std::vector<std::vector<bool>> hit(kMems, std::vector<bool>(kDepth, false));
    const uint64_t before = bench.corrected + bench.scrub_corrected;
    for (int count = 0; count < 20000; ++count) {
      if (bench.rng() % 48 == 0) {
        const int mem = bench.rng() % kMems;
        const int addr = bench.rng() % kDepth;
        if (bench.clean(mem, addr)) {
          bench.inject(mem, addr, bench.rng() % bench.reference.code_w);
          ++planted;
        }
      }
      bench.idle();
      if (bench.rng() % 4 != 0) bench.read(bench.rng() % kDepth);
      bench.top->s_scrub_valid = bench.rng() & 1;
      bench.top->s_scrub_addr = bench.rng() % (kMems * kDepth);
      bench.cycle();
    }
    bench.idle_cycles(4);
    for (int mem = 0; mem < kMems; ++mem)
      for (int addr = 0; addr < kDepth; ++addr) bench.scrub(mem, addr);
    const uint64_t total = bench.corrected + bench.scrub_corrected - before;
    if (total != planted) reason = std::to_string(planted) + " upsets counted " + std::to_string(total) + " times";
    for (int mem = 0; mem < kMems && reason.empty(); ++mem)
      for (int addr = 0; addr < kDepth && reason.empty(); ++addr)
        if (!bench.clean(mem, addr)) reason = "word left damaged";
    report.end(bench.context, "table_random_upsets_counted_once", reason);
  }

  // ---- One copy of the error report or of the counted map upset ------------------
  // Every tick one copy of one of the three registers takes a one-bit upset, in ticks
  // whose register holds a detection (or a counted word) and in ticks where it holds
  // none. Single upsets are counted exactly once, and an uncorrectable word exactly
  // once while it is not rewritten.
  report.begin(bench.context);
  {
    std::string reason;
    bench.fill();
    const int widths[3] = {3, 3, kMems * kDepth};
    uint64_t planted_single = 0;
    uint64_t planted_double = 0;
    std::vector<std::vector<bool>> lost(kMems, std::vector<bool>(kDepth, false));
    int with_detection[3][3] = {};
    int without_detection[3][3] = {};
    const uint64_t corrected_before = bench.corrected + bench.scrub_corrected;
    const uint64_t uncorrectable_before = bench.uncorrectable;
    int with_total[3] = {};
    int without_total[3] = {};
    // A count that holds a detection takes the upset, otherwise the registers take turns
    auto upset_one = [&](int count) {
      int reg = count % 3;
      for (int candidate = 0; candidate < 2; ++candidate)
        if (bench.copy_value(candidate, 0) != 0) reg = candidate;
      const uint32_t value = bench.copy_value(reg, 0);
      if (value != bench.copy_value(reg, 1) || value != bench.copy_value(reg, 2)) {
        reason = "copies of register " + std::to_string(reg) + " differ before an upset";
        return;
      }
      const int copy = value != 0 ? with_total[reg]++ % 3 : without_total[reg]++ % 3;
      bench.flip_copy(reg, copy, 1u << (bench.rng() % widths[reg]));
      if (value != 0) ++with_detection[reg][copy];
      else ++without_detection[reg][copy];
    };
    for (int count = 0; count < 30000 && reason.empty(); ++count) {
      if (bench.rng() % 40 == 0) {
        const int mem = bench.rng() % kMems;
        const int addr = bench.rng() % kDepth;
        if (bench.clean(mem, addr) && !lost[mem][addr]) {
          const int bit = bench.rng() % bench.reference.code_w;
          bench.inject(mem, addr, bit);
          if (bench.rng() % 4 == 0) {
            bench.inject(mem, addr, (bit + 1 + bench.rng() % (bench.reference.code_w - 1)) % bench.reference.code_w);
            lost[mem][addr] = true;
            ++planted_double;
          } else {
            ++planted_single;
          }
        }
      }
      bench.idle();
      if (bench.rng() % 4 != 0) bench.read(bench.rng() % kDepth);
      bench.top->s_scrub_valid = bench.rng() & 1;
      bench.top->s_scrub_addr = bench.rng() % (kMems * kDepth);
      upset_one(count);
      bench.cycle();
    }
    for (int addr = 0; addr < kDepth; ++addr) {
      bench.idle();
      bench.read(addr);
      bench.cycle();
    }
    bench.idle_cycles(4);
    for (int mem = 0; mem < kMems; ++mem)
      for (int addr = 0; addr < kDepth; ++addr)
        if (!lost[mem][addr]) bench.scrub(mem, addr);
    const uint64_t corrected = bench.corrected + bench.scrub_corrected - corrected_before;
    const uint64_t uncorrectable = bench.uncorrectable - uncorrectable_before;
    if (reason.empty() && corrected != planted_single)
      reason = std::to_string(planted_single) + " single upsets counted " + std::to_string(corrected) + " times";
    if (reason.empty() && uncorrectable != planted_double)
      reason = std::to_string(planted_double) + " lost words counted " + std::to_string(uncorrectable) + " times";
    for (int reg = 0; reg < 3 && reason.empty(); ++reg)
      for (int copy = 0; copy < 3 && reason.empty(); ++copy)
        if (with_detection[reg][copy] == 0 || without_detection[reg][copy] == 0)
          reason = "register " + std::to_string(reg) + " copy " + std::to_string(copy) + " not upset in both kinds of tick";
    if (reason.empty() && planted_double == 0) reason = "no uncorrectable word planted";
    for (int mem = 0; mem < kMems; ++mem)
      for (int addr = 0; addr < kDepth; ++addr)
        if (lost[mem][addr]) {
          bench.idle();
          bench.write(mem, addr, bench.rng());
          bench.cycle();
        }
    bench.idle_cycles(4);
    report.end(bench.context, "table_report_and_map_copy_upsets", reason);
  }

  bench.top->final();
  return report.finish();
}
