// ============================================================================
// test_runner.h : test case registry, checks and cycle watchdog
// ============================================================================

#ifndef BRN_TEST_RUNNER_H
#define BRN_TEST_RUNNER_H

#include <cerrno>
#include <chrono>
#include <ctime>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <exception>
#include <functional>
#include <random>
#include <sstream>
#include <string>
#include <type_traits>
#include <vector>

#if __has_include("verilated.h")
#include <memory>

#include "brn_coverage.h"
#include "verilated.h"
#define BRN_TEST_RUNNER_VERILATED 1
#endif

namespace brn {

// ---- Registry ---------------------------------------------------------------

struct TestCase {
  std::string name;
  std::function<void()> body;
};

inline std::vector<TestCase>& registry() {
  static std::vector<TestCase> cases;
  return cases;
}

struct Registrar {
  Registrar(const char* name, std::function<void()> body) {
    registry().push_back({name, std::move(body)});
  }
};

// ---- Run state --------------------------------------------------------------

struct RunState {
  std::string current;
  uint64_t base_seed = 1;
  uint64_t test_seed = 0;
  uint64_t checks = 0;
  std::vector<std::string> failures;
  std::mt19937_64 rng;
  std::vector<std::string> plusargs;
  std::vector<char*> plusarg_ptrs;
};

inline RunState& state() {
  static RunState run_state;
  return run_state;
}

// Per-test random source, reseeded from the base seed and the test name.
inline std::mt19937_64& rng() { return state().rng; }
inline uint64_t seed() { return state().test_seed; }

// Plusargs (+name or +name=value) given to the binary, for the simulator context.
inline int plus_argc() { return static_cast<int>(state().plusarg_ptrs.size()); }
inline char** plus_argv() { return state().plusarg_ptrs.data(); }

inline bool plusarg_value(const std::string& name, std::string& value) {
  const std::string prefix = "+" + name + "=";
  for (const std::string& arg : state().plusargs) {
    if (arg.compare(0, prefix.size(), prefix) == 0) {
      value = arg.substr(prefix.size());
      return true;
    }
  }
  return false;
}

// ---- Failures ---------------------------------------------------------------

// Thrown by REQUIRE and by the watchdog to end the current test case.
struct TestAbort : std::exception {
  const char* what() const noexcept override { return "test aborted"; }
};

// Thrown by the watchdog on an exceeded budget or a design error.
struct WatchdogExpired : std::exception {
  std::string message;
  explicit WatchdogExpired(std::string text) : message(std::move(text)) {}
  const char* what() const noexcept override { return message.c_str(); }
};

inline void record_failure(const char* file, int line, const std::string& text) {
  std::ostringstream out;
  out << file << ":" << line << ": " << text;
  state().failures.push_back(out.str());
}

inline void note_check() { ++state().checks; }

template <typename T>
std::string show(const T& value) {
  std::ostringstream out;
  if constexpr (std::is_same_v<T, bool>) {
    out << (value ? "true" : "false");
  } else if constexpr (std::is_enum_v<T>) {
    out << show(static_cast<std::underlying_type_t<T>>(value));
  } else if constexpr (std::is_integral_v<T>) {
    using Wide = std::conditional_t<std::is_signed_v<T>, long long, unsigned long long>;
    const Wide wide = static_cast<Wide>(value);
    out << wide << " (0x" << std::hex << static_cast<unsigned long long>(wide) << ")";
  } else {
    out << value;
  }
  return out.str();
}

template <typename A, typename B>
bool compare(const char* file, int line, bool holds, const char* text, const A& lhs, const B& rhs) {
  note_check();
  if (!holds) {
    record_failure(file, line, std::string(text) + " failed: " + show(lhs) + " vs " + show(rhs));
  }
  return holds;
}

// ---- Design errors ----------------------------------------------------------

#ifdef BRN_TEST_RUNNER_VERILATED
inline std::vector<std::shared_ptr<VerilatedContext>>& contexts() {
  static std::vector<std::shared_ptr<VerilatedContext>> list;
  return list;
}

// Simulator context with the plusargs of the run (random reset, seed) applied.
// A failed assertion, $error or $stop marks the context instead of ending the
// process, so the runner fails only the current test.
inline std::shared_ptr<VerilatedContext> make_context() {
  // The simulator reads errno after parsing a plusarg, so a stale value left by a
  // math underflow would reject the random-reset option.
  errno = 0;
  auto context = std::make_shared<VerilatedContext>();
  context->commandArgs(plus_argc(), plus_argv());
  context->fatalOnError(false);
  contexts().push_back(context);
  return context;
}

inline bool design_error() {
  for (const auto& context : contexts()) {
    if (context->gotError()) return true;
  }
  return false;
}
#else
inline bool design_error() { return false; }
#endif

constexpr const char* kDesignError = "the design reported an error (assertion, $error or $stop)";

// ---- Cycle watchdog ---------------------------------------------------------

// Counts clock cycles of one test. Exceeding the budget fails the test with
// "watchdog", and a design error ends it at once.
class Watchdog {
 public:
  explicit Watchdog(uint64_t budget) : budget_(budget) {}

  void tick(uint64_t cycles = 1) {
    count_ += cycles;
    if (design_error()) throw WatchdogExpired(kDesignError);
    if (count_ > budget_) {
      std::ostringstream out;
      out << "watchdog: " << count_ << " cycles exceed the budget of " << budget_;
      throw WatchdogExpired(out.str());
    }
  }

  uint64_t cycles() const { return count_; }
  uint64_t budget() const { return budget_; }

 private:
  uint64_t budget_;
  uint64_t count_ = 0;
};

// ---- Runner -----------------------------------------------------------------

inline uint64_t name_hash(const std::string& text) {
  uint64_t hash = 1469598103934665603ull;
  for (unsigned char c : text) {
    hash = (hash ^ c) * 1099511628211ull;
  }
  return hash;
}

inline bool run_one(const TestCase& test) {
  RunState& run = state();
  run.current = test.name;
  run.checks = 0;
  run.failures.clear();
  run.test_seed = run.base_seed ^ name_hash(test.name);
  run.rng.seed(run.test_seed);
  std::printf("RUN  %s seed=0x%016llx\n", test.name.c_str(), static_cast<unsigned long long>(run.test_seed));
  std::fflush(stdout);
  const auto start = std::chrono::steady_clock::now();
  const std::clock_t processor_start = std::clock();

  std::string reason;
  try {
    test.body();
  } catch (const WatchdogExpired& expired) {
    reason = expired.message;
  } catch (const TestAbort&) {
  } catch (const std::exception& error) {
    reason = std::string("exception: ") + error.what();
  } catch (...) {
    reason = "unknown exception";
  }
  if (reason.empty() && design_error()) reason = kDesignError;
#ifdef BRN_TEST_RUNNER_VERILATED
  contexts().clear();
#endif

  // Every failed check is listed, the first one also goes into the FAIL line.
  for (const std::string& failure : run.failures) {
    std::printf("  %s\n", failure.c_str());
  }
  if (reason.empty() && !run.failures.empty()) {
    reason = run.failures.front();
    if (run.failures.size() > 1) {
      reason += " (+" + std::to_string(run.failures.size() - 1) + " more)";
    }
  }
  if (reason.empty() && run.checks == 0) {
    reason = "no check was made";
  }

  // Processor time beside the wall time, because the machine may be shared.
  const std::chrono::duration<double> elapsed = std::chrono::steady_clock::now() - start;
  const double processor = double(std::clock() - processor_start) / CLOCKS_PER_SEC;
  std::printf("  %.1f s, %.1f s of processor time\n", elapsed.count(), processor);
  if (reason.empty()) {
    std::printf("PASS %s\n", test.name.c_str());
  } else {
    std::printf("FAIL %s: %s\n", test.name.c_str(), reason.c_str());
  }
  std::fflush(stdout);
  return reason.empty();
}

// Arguments: +plusargs go to the simulator, +seed=N sets the base seed,
// --list prints the test names, any other word selects a test by name.
inline int run(int argc, char** argv) {
  RunState& run_state = state();
  std::vector<std::string> selected;
  bool list_only = false;

  run_state.plusargs.clear();
  for (int index = 1; index < argc; ++index) {
    const std::string arg = argv[index];
    if (arg.empty()) continue;
    if (arg[0] == '+') {
      run_state.plusargs.push_back(arg);
    } else if (arg == "--list") {
      list_only = true;
    } else {
      selected.push_back(arg);
    }
  }
  run_state.plusarg_ptrs.clear();
  run_state.plusarg_ptrs.push_back(argv[0]);
  for (std::string& arg : run_state.plusargs) {
    run_state.plusarg_ptrs.push_back(&arg[0]);
  }

  std::string seed_text;
  if (plusarg_value("seed", seed_text)) {
    run_state.base_seed = std::strtoull(seed_text.c_str(), nullptr, 0);
  }

  if (list_only) {
    for (const TestCase& test : registry()) std::printf("%s\n", test.name.c_str());
    return registry().empty() ? 1 : 0;
  }

  std::printf("seed 0x%llx\n", static_cast<unsigned long long>(run_state.base_seed));

  unsigned passed = 0;
  unsigned failed = 0;
  for (const std::string& name : selected) {
    bool known = false;
    for (const TestCase& test : registry()) known = known || test.name == name;
    if (!known) {
      std::printf("FAIL %s: no such test\n", name.c_str());
      ++failed;
    }
  }
  for (const TestCase& test : registry()) {
    bool wanted = selected.empty();
    for (const std::string& name : selected) wanted = wanted || test.name == name;
    if (!wanted) continue;
    if (run_one(test)) {
      ++passed;
    } else {
      ++failed;
    }
  }

  if (passed + failed == 0) {
    std::printf("error: no test was run\n");
    return 1;
  }
  return failed == 0 ? 0 : 1;
}

}  // namespace brn

// ---- Macros -----------------------------------------------------------------

#define BRN_CONCAT_INNER(a, b) a##b
#define BRN_CONCAT(a, b) BRN_CONCAT_INNER(a, b)

#define TEST_CASE(name)                                                       \
  static void BRN_CONCAT(test_body_, name)();                                 \
  static const ::brn::Registrar BRN_CONCAT(test_registrar_, name)(#name,      \
                                                                  BRN_CONCAT(test_body_, name)); \
  static void BRN_CONCAT(test_body_, name)()

#define CHECK(cond)                                                       \
  do {                                                                    \
    ::brn::note_check();                                                  \
    if (!(cond)) ::brn::record_failure(__FILE__, __LINE__, "CHECK(" #cond ") failed"); \
  } while (0)

#define BRN_CHECK_OP(a, op, b)                                                          \
  do {                                                                                  \
    const auto& brn_lhs = (a);                                                          \
    const auto& brn_rhs = (b);                                                          \
    ::brn::compare(__FILE__, __LINE__, (brn_lhs op brn_rhs), #a " " #op " " #b, brn_lhs, brn_rhs); \
  } while (0)

#define CHECK_EQ(a, b) BRN_CHECK_OP(a, ==, b)
#define CHECK_NE(a, b) BRN_CHECK_OP(a, !=, b)
#define CHECK_LT(a, b) BRN_CHECK_OP(a, <, b)
#define CHECK_LE(a, b) BRN_CHECK_OP(a, <=, b)
#define CHECK_GT(a, b) BRN_CHECK_OP(a, >, b)
#define CHECK_GE(a, b) BRN_CHECK_OP(a, >=, b)

// Ends the test case at once when the condition fails.
#define REQUIRE(cond)                                                              \
  do {                                                                             \
    ::brn::note_check();                                                           \
    if (!(cond)) {                                                                 \
      ::brn::record_failure(__FILE__, __LINE__, "REQUIRE(" #cond ") failed");      \
      throw ::brn::TestAbort();                                                    \
    }                                                                              \
  } while (0)

// Records a failure with a message built from stream operands.
#define FAIL_CHECK(stream_expr)                                      \
  do {                                                               \
    ::brn::note_check();                                             \
    std::ostringstream brn_message;                                  \
    brn_message << stream_expr;                                      \
    ::brn::record_failure(__FILE__, __LINE__, brn_message.str());    \
  } while (0)

#endif  // BRN_TEST_RUNNER_H
