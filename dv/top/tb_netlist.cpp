// ============================================================================
// tb_netlist.cpp : synthesized netlist with upsets in triplicated copies
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <fstream>
#include <iterator>
#include <map>
#include <random>
#include <regex>
#include <string>

#include "brn_bench.h"
#include "verilated_vpi.h"

using namespace brn;

namespace {

constexpr uint64_t kSpacing      = 24000;
constexpr uint64_t kUpsetGap     = 29;
constexpr uint64_t kSettleTicks  = 20000;
constexpr uint32_t kRailOnStep   = 600;
constexpr uint64_t kTraceEvery   = 4096;

// Registers hit by the upset case: rail state, period state (period parity in bit 0,
// bank in force in bit 32) and the bank records and release tracking.
const char* const kTargets[] = {
    "u_sel.g_rail[0].u_rail.u_state", "u_sel.g_rail[1].u_rail.u_state", "u_sel.g_rail[2].u_rail.u_state",
    "u_sel.g_rail[3].u_rail.u_state", "u_sys.u_period.u_state",         "u_cfg.u_banks.u_records",
    "u_cfg.u_banks.u_track",
};
const char* const kPeriodState = "u_sys.u_period.u_state";
constexpr int kParityBit = 0;
constexpr int kBankBit   = 32;
constexpr int kRailEnableBit = 111;

// ---- Copy flip-flops -----------------------------------------------------------------

// One bit of a triplicated register: the stored state of its three copy cells.
struct TmrBit {
  std::string                register_name;
  int                        bit = 0;
  std::array<vpiHandle, 3>   state{};
};

class CopyCells {
 public:
  // Walks the cells below the top and keeps the copy cells of the target registers.
  bool find(const std::vector<std::string>& targets) {
    targets_ = targets;
    visit(nullptr);
    for (const auto& [key, entry] : bits_) {
      for (vpiHandle handle : entry.state) {
        if (!handle) FAIL_CHECK("copy missing for " << key.first << "[" << key.second << "]");
      }
    }
    return !bits_.empty();
  }

  std::vector<TmrBit*> of(const std::string& register_name) {
    std::vector<TmrBit*> result;
    for (auto& [key, entry] : bits_) {
      if (key.first == register_name) result.push_back(&entry);
    }
    return result;
  }

  TmrBit* at(const std::string& register_name, int bit) {
    const auto found = bits_.find({register_name, bit});
    return found == bits_.end() ? nullptr : &found->second;
  }

  std::size_t size() const { return bits_.size(); }

  static bool value(vpiHandle state) {
    s_vpi_value value{};
    value.format = vpiIntVal;
    vpi_get_value(state, &value);
    return value.value.integer & 1;
  }

  static bool agree(const TmrBit& entry) {
    const bool a = value(entry.state[0]);
    return a == value(entry.state[1]) && a == value(entry.state[2]);
  }

  // Inverts one copy; returns whether it reads back inverted.
  static bool flip(const TmrBit& entry, int copy) {
    const bool before = value(entry.state[copy]);
    s_vpi_value value{};
    value.format        = vpiIntVal;
    value.value.integer = before ? 0 : 1;
    vpi_put_value(entry.state[copy], &value, nullptr, vpiNoDelay);
    return CopyCells::value(entry.state[copy]) != before;
  }

 private:
  // The cell model keeps its state in a variable named after the Liberty state (IQ).
  static vpiHandle stored_value(vpiHandle cell) {
    vpiHandle variables = vpi_iterate(vpiReg, cell);
    vpiHandle found = nullptr;
    if (!variables) return nullptr;
    while (vpiHandle variable = vpi_scan(variables)) {
      const std::string name = vpi_get_str(vpiName, variable);
      if (name == "IQ" || (name.size() > 3 && name.compare(name.size() - 3, 3, ".IQ") == 0)) found = variable;
    }
    return found;
  }

  // The flat netlist is one module below the model's top, so its cells are two or three
  // levels down; a cell holds no further cells but for the SRAM models.
  void visit(vpiHandle scope) {
    static const std::regex copy_name(R"(^(.*)\.copy_([abc])_reg(\[(\d+)\])?(\$.*)?\s*$)");
    vpiHandle children = vpi_iterate(vpiModule, scope);
    if (!children) return;
    while (vpiHandle cell = vpi_scan(children)) {
      std::string name = vpi_get_str(vpiName, cell);
      if (!name.empty() && name[0] == '\\') name.erase(0, 1);
      std::replace(name.begin(), name.end(), '/', '.');
      std::smatch match;
      if (!std::regex_match(name, match, copy_name)) {
        visit(cell);
        continue;
      }
      const std::string owner = match[1];
      if (std::find(targets_.begin(), targets_.end(), owner) == targets_.end()) continue;
      vpiHandle state = stored_value(cell);
      if (!state) {
        FAIL_CHECK("no stored value in cell " << name);
        continue;
      }
      const int bit = match[4].matched ? std::stoi(match[4]) : 0;
      TmrBit& entry = bits_[{owner, bit}];
      entry.register_name = owner;
      entry.bit = bit;
      entry.state[match[2].str()[0] - 'a'] = state;
    }
  }

  std::vector<std::string>                       targets_;
  std::map<std::pair<std::string, int>, TmrBit> bits_;
};

// ---- Output trace --------------------------------------------------------------------

// A running hash of every output in every tick, written out at fixed ticks, so that two
// runs of the same stimulus can be compared line by line.
class OutputTrace {
 public:
  explicit OutputTrace(TopEnv& env) : env_(env) {
    std::string path;
    if (plusarg_value("trace", path)) file_.open(path);
    env.add_hook([this](uint64_t tick) { take(tick); });
  }

  bool open() const { return file_.is_open(); }

  void finish() {
    if (file_.is_open()) file_ << "end " << env_.now() << " " << std::hex << hash_ << std::dec << "\n";
  }

 private:
  void mix(uint64_t value) {
    for (int byte = 0; byte < 8; ++byte) {
      hash_ ^= (value >> (8 * byte)) & 0xFF;
      hash_ *= 0x100000001B3ull;
    }
  }

  void take(uint64_t tick) {
    const TopOutputs& out = env_.outputs();
    mix(uint64_t{out.axil.awready} | uint64_t{out.axil.wready} << 1 | uint64_t{out.axil.bvalid} << 2 |
        uint64_t{out.axil.arready} << 3 | uint64_t{out.axil.rvalid} << 4 | uint64_t{out.tvalid} << 5 |
        uint64_t{out.tlast} << 6 | uint64_t{out.sclk} << 7 | uint64_t{out.cs_n} << 8 | uint64_t{out.mosi} << 9 |
        uint64_t{out.irq} << 10 | uint64_t{out.axil.bresp} << 12 | uint64_t{out.axil.rresp} << 14 |
        uint64_t{out.rail_en} << 16 | uint64_t{out.chan_en} << 24);
    mix(uint64_t{out.tdata} | uint64_t{out.axil.rdata} << 32);
    if (file_.is_open() && tick % kTraceEvery == 0) file_ << tick << " " << std::hex << hash_ << std::dec << "\n";
  }

  TopEnv&       env_;
  std::ofstream file_;
  uint64_t      hash_ = 0xCBF29CE484222325ull;
};

// ---- Shared run ----------------------------------------------------------------------

// Boot, rails on, traffic over a few periods and a drain. The upset hook, if given, runs
// after every tick from the first period on; the last step runs after the trace ends.
void run_netlist_case(const std::function<void(TopEnv&, uint64_t)>& upset_hook,
                      const std::function<void(TopEnv&)>&           last_step) {
  // Both cases draw the same stimulus, whatever their names.
  RunState& run = state();
  run.test_seed = run.base_seed ^ name_hash("netlist");
  run.rng.seed(run.test_seed);

  BenchOptions options;
  options.rate = 100000;
  Bench bench(options);
  TopEnv& env = bench.env();
  OutputTrace trace(env);
  REQUIRE(trace.open());

  bench.reset_and_configure();
  REQUIRE(bench.boot());
  bench.check_boot_registers();
  for (int rail = 0; rail < 4; ++rail) CHECK(env.write_ok(reg::kRailOnStep0 + 4 * rail, kRailOnStep));
  CHECK(env.write_ok(reg::kRailEn, 0xF));
  env.run(kSettleTicks);
  CHECK_EQ(int(env.outputs().rail_en), 0xF);

  bool enables_moved = false;
  env.add_hook([&](uint64_t) {
    if (env.outputs().chan_en != 0xFFFF || env.outputs().rail_en != 0xF) enables_moved = true;
  });
  bool upsets_on = true;
  if (upset_hook) env.add_hook([&](uint64_t tick) {
    if (upsets_on) upset_hook(env, tick);
  });

  const int periods = static_cast<int>(plusarg_number("periods", 5));
  bench.periods(periods, kSpacing, 30000);
  CHECK(!enables_moved);

  bench.summary("netlist");
  CHECK_GE(bench.compare(), periods);
  trace.finish();
  env.check_clean();

  upsets_on = false;
  if (last_step) last_step(env);
}

}  // namespace

// ---- Cases ---------------------------------------------------------------------------

TEST_CASE(netlist_clean) { run_netlist_case(nullptr, nullptr); }

TEST_CASE(netlist_upsets) {
  CopyCells cells;
  std::vector<TmrBit*> rotation;
  TmrBit* parity = nullptr;
  TmrBit* bank   = nullptr;

  // The cells exist once the model is built, so they are looked up at the first upset.
  auto prepare = [&] {
    REQUIRE(cells.find(std::vector<std::string>(std::begin(kTargets), std::end(kTargets))));
    std::printf("  %zu bits of %zu triplicated registers found in the netlist\n", cells.size(),
                std::size(kTargets));
    for (const char* target : kTargets) {
      const auto bits = cells.of(target);
      if (bits.empty()) FAIL_CHECK("no copy cells of " << target);
      rotation.insert(rotation.end(), bits.begin(), bits.end());
    }
    parity = cells.at(kPeriodState, kParityBit);
    bank   = cells.at(kPeriodState, kBankBit);
    REQUIRE(parity && bank);
  };

  // The stimulus draws from the shared generator, so the upsets take a generator of
  // their own to keep the stimulus equal to that of the clean case.
  std::mt19937_64 draw(seed() ^ 0xF11Bull);
  std::size_t next = 0;
  int upsets = 0;
  int skipped = 0;
  int boundary_upsets = 0;
  uint64_t start = 0;

  auto hit = [&](TmrBit& entry) {
    if (!CopyCells::agree(entry)) {
      ++skipped;
      return false;
    }
    CHECK(CopyCells::flip(entry, static_cast<int>(draw() % 3)));
    ++upsets;
    return true;
  };

  // Two copies of the rail enable of rail 0 must turn that rail off at once, which
  // shows that the injected values reach the logic.
  auto double_upset = [&](TopEnv& env) {
    TmrBit* enable = cells.at(kTargets[0], kRailEnableBit);
    REQUIRE(enable);
    REQUIRE(CopyCells::agree(*enable) && CopyCells::value(enable->state[0]));
    CHECK(CopyCells::flip(*enable, 0));
    CHECK(CopyCells::flip(*enable, 1));
    env.top().eval();
    const int rail_en = env.top().rail_en;
    CHECK_EQ(rail_en, 0xE);
    std::printf("  two copies of rail 0's enable flipped: rail_en 0x%x\n", rail_en);
  };

  // Period parity and bank in force are hit in the ticks around every second tick,
  // where a boundary reads them, and every bit of the targets in rotation.
  run_netlist_case([&](TopEnv& env, uint64_t tick) {
    if (start == 0) {
      start = tick;
      prepare();
    }
    const auto& seconds = env.epoch().second_ticks;
    const bool near_second = std::any_of(seconds.begin(), seconds.end(), [&](uint64_t second) {
      return tick + 2 >= second && tick <= second + 2;
    });
    if (near_second) {
      boundary_upsets += hit(tick % 2 ? *parity : *bank);
    } else if ((tick - start) % kUpsetGap == 0) {
      hit(*rotation[next % rotation.size()]);
      ++next;
    }
  }, double_upset);

  std::printf("  %d upsets (%d at second ticks), %d skipped while copies differed, %zu of %zu bits visited\n",
              upsets, boundary_upsets, skipped, std::min(next, rotation.size()), rotation.size());
  CHECK_GE(next, rotation.size());
  CHECK_GT(boundary_upsets, 0);
}

int main(int argc, char** argv) { return brn::run(argc, argv); }
