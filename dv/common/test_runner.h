// ============================================================================
// test_runner.h : test case registry, checks and cycle watchdog
// ============================================================================

#ifndef BRN_TEST_RUNNER_H
#define BRN_TEST_RUNNER_H

#include <fcntl.h>
#include <signal.h>
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <cerrno>
#include <chrono>
#include <ctime>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <fstream>
#include <functional>
#include <map>
#include <random>
#include <sstream>
#include <string>
#include <thread>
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

// The boot a case starts from. Cases of one key start from the same state, which the
// runner can build once and hand to each case in a process forked from it.
struct Boot {
  std::string                key;
  std::function<void()>      run;      // builds and boots the state
  std::function<void(bool)>  release;  // drops it, writing its coverage when true
};

struct TestCase {
  std::string             name;
  std::function<void()>   body;
  std::function<Boot()>   boot;  // unset for a case that builds everything in its body
};

inline std::vector<TestCase>& registry() {
  static std::vector<TestCase> cases;
  return cases;
}

struct Registrar {
  Registrar(const char* name, std::function<void()> body, std::function<Boot()> boot = {}) {
    registry().push_back({name, std::move(body), std::move(boot)});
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

inline void reseed(uint64_t value) {
  state().test_seed = value;
  state().rng.seed(value);
}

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
  // The models are single-threaded. One simulation thread keeps the context from
  // starting an idle thread pool, whose threads a forked case would not have.
  context->threads(1);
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
  void set_budget(uint64_t budget) { budget_ = budget; }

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

// A shared boot draws its random values from the base seed and its key, so every case
// of the key starts from the same images whether it boots alone or not.
inline uint64_t boot_seed(const std::string& key) { return state().base_seed ^ name_hash("boot " + key); }

// Result of a boot, inherited by every case that starts from it.
struct BootRecord {
  std::string              key;
  std::size_t              cases     = 1;
  bool                     completed = false;
  uint64_t                 checks    = 0;
  std::vector<std::string> failures;
  std::string              reason;
  std::string              output;
  double                   seconds   = 0.0;
  double                   processor = 0.0;
};

// Runs one step of a case. Returns false if the step ended the case, with the reason
// unless a failed REQUIRE already holds it.
inline bool guarded(const std::function<void()>& step, std::string& reason) {
  try {
    step();
    return true;
  } catch (const WatchdogExpired& expired) {
    reason = expired.message;
  } catch (const TestAbort&) {
  } catch (const std::exception& error) {
    reason = std::string("exception: ") + error.what();
  } catch (...) {
    reason = "unknown exception";
  }
  return false;
}

inline BootRecord run_boot(const Boot& boot) {
  RunState& run = state();
  BootRecord record;
  record.key = boot.key;
  run.checks = 0;
  run.failures.clear();
  reseed(boot_seed(boot.key));
  const auto start = std::chrono::steady_clock::now();
  const std::clock_t processor_start = std::clock();
  record.completed = guarded(boot.run, record.reason);
  if (record.reason.empty() && design_error()) record.reason = kDesignError;
  record.checks    = run.checks;
  record.failures  = run.failures;
  record.seconds   = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  record.processor = double(std::clock() - processor_start) / CLOCKS_PER_SEC;
  return record;
}

// Runs one case. A case with a boot starts from the shared record when given, and
// otherwise boots in this process first. Checks and failures of the boot count as the
// case's own.
inline bool run_one(const TestCase& test, const BootRecord* shared = nullptr) {
  RunState& run = state();
  run.current = test.name;
  const uint64_t case_seed = run.base_seed ^ name_hash(test.name);
  std::printf("RUN  %s seed=0x%016llx\n", test.name.c_str(), static_cast<unsigned long long>(case_seed));
  std::fflush(stdout);
  const auto start = std::chrono::steady_clock::now();
  const std::clock_t processor_start = std::clock();

  std::string reason;
  bool        booted = true;
  Boot        boot;
  run.checks = 0;
  run.failures.clear();
  if (test.boot) {
    boot = test.boot();
    BootRecord own;
    if (!shared) own = run_boot(boot);
    const BootRecord& record = shared ? *shared : own;
    if (shared) {
      std::printf("  boot shared by %zu cases (%s): %.1f s and %.1f s of processor time in the runner\n",
                  record.cases, record.key.c_str(), record.seconds, record.processor);
      std::fputs(record.output.c_str(), stdout);
    }
    run.checks   = record.checks;
    run.failures = record.failures;
    reason       = record.reason;
    booted       = record.completed;
  }

  reseed(case_seed);
  if (booted && reason.empty()) guarded(test.body, reason);
  if (test.boot) {
    std::string dropped;
    guarded([&] { boot.release(true); }, dropped);
    if (reason.empty()) reason = dropped;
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

// ---- Forked runs ------------------------------------------------------------

// With +jobs=N the runner starts every case as a process of its own, at most N at
// once, writes its output to LOGS/CASE.log and its exit status to LOGS/CASE.rc, and
// stops a case after +timeout seconds of wall time. Cases of one boot key are forked
// from this process after it has booted once for them; every other case runs in a
// fresh copy of the program.
class ForkedRun {
 public:
  ForkedRun(std::vector<const TestCase*> cases, int jobs, std::string logs, double timeout, int argc, char** argv)
      : cases_(std::move(cases)), jobs_(std::max(1, jobs)), logs_(std::move(logs)), timeout_(timeout) {
    arguments_.push_back(argv[0]);
    for (int index = 1; index < argc; ++index) {
      const std::string arg = argv[index];
      if (arg.rfind("+jobs=", 0) == 0 || arg.rfind("+logs=", 0) == 0 || arg.rfind("+timeout=", 0) == 0) continue;
      if (!arg.empty() && arg[0] == '+') arguments_.push_back(arg);
    }
    plan();
  }

  int run() {
    while (true) {
      reap();
      const bool groups_left = next_group_ < groups_.size();
      const bool forks_left  = current_ && next_member_ < current_->members.size();
      if (running_.empty() && !groups_left && !forks_left && next_alone_ >= alone_.size()) break;
      if (int(running_.size()) < jobs_) {
        if (forks_left) {
          fork_member(*cases_[current_->members[next_member_++]]);
          continue;
        }
        const bool room_for_alone = !groups_left || int(running_.size()) + 1 < jobs_;
        if (next_alone_ < alone_.size() && room_for_alone) {
          start_alone(*cases_[alone_[next_alone_++]]);
          continue;
        }
        if (groups_left) {
          boot_group(groups_[next_group_++]);
          continue;
        }
      }
      std::this_thread::sleep_for(std::chrono::milliseconds(100));
    }
    drop_group();
    std::printf("%u of %zu cases passed\n", passed_, cases_.size());
    std::fflush(stdout);
    return failed_ == 0 ? 0 : 1;
  }

 private:
  struct Group {
    std::string              key;
    std::vector<std::size_t> members;
    Boot                     boot;
    BootRecord               record;
  };

  struct Child {
    std::size_t                            index;
    std::chrono::steady_clock::time_point  start;
    double                                 limit;
    bool                                   killed = false;
  };

  // Cases that share a key with another case are grouped; the rest run alone.
  void plan() {
    std::map<std::string, std::size_t> by_key;
    for (std::size_t index = 0; index < cases_.size(); ++index) {
      if (!cases_[index]->boot) continue;
      const std::string key = cases_[index]->boot().key;
      const auto found = by_key.find(key);
      if (found == by_key.end()) {
        by_key[key] = groups_.size();
        groups_.push_back({key, {index}, {}, {}});
      } else {
        groups_[found->second].members.push_back(index);
      }
    }
    std::vector<bool> grouped(cases_.size(), false);
    std::vector<Group> shared;
    for (Group& group : groups_) {
      if (group.members.size() < 2) continue;
      for (std::size_t index : group.members) grouped[index] = true;
      shared.push_back(std::move(group));
    }
    groups_ = std::move(shared);
    for (std::size_t index = 0; index < cases_.size(); ++index) {
      if (!grouped[index]) alone_.push_back(index);
    }
  }

  std::string path(const TestCase& test, const char* suffix) const { return logs_ + "/" + test.name + suffix; }

  // Boots a group in this process, with its output kept for the case logs.
  void boot_group(Group& group) {
    drop_group();
    current_     = &group;
    next_member_ = 0;
    group.boot   = cases_[group.members.front()]->boot();
    std::printf("BOOT %s: %zu cases\n", group.key.c_str(), group.members.size());
    std::fflush(nullptr);
    const std::string output = logs_ + "/boot." + std::to_string(getpid()) + ".log";
    const int saved_out = dup(1), saved_err = dup(2);
    const int file = open(output.c_str(), O_WRONLY | O_CREAT | O_TRUNC, 0644);
    if (file >= 0) {
      dup2(file, 1);
      dup2(file, 2);
      close(file);
    }
    // A boot past the time limit of one case ends the runner, whose cases then have no result.
    alarm(static_cast<unsigned>(timeout_));
    group.record       = run_boot(group.boot);
    group.record.cases = group.members.size();
    alarm(0);
    std::fflush(nullptr);
    dup2(saved_out, 1);
    dup2(saved_err, 2);
    close(saved_out);
    close(saved_err);
    std::ifstream text(output);
    std::stringstream content;
    content << text.rdbuf();
    group.record.output = content.str();
    std::remove(output.c_str());
    std::fputs(group.record.output.c_str(), stdout);
    std::printf("  %.1f s, %.1f s of processor time\n", group.record.seconds, group.record.processor);
    if (!group.record.completed || !group.record.failures.empty() || !group.record.reason.empty()) {
      std::printf("  the boot failed, so every case of it fails\n");
    }
    std::fflush(stdout);
  }

  // The booted state of the last group is dropped without its coverage, which every
  // case forked from it writes with its own.
  void drop_group() {
    if (!current_) return;
    std::string ignored;
    guarded([this] { current_->boot.release(false); }, ignored);
#ifdef BRN_TEST_RUNNER_VERILATED
    contexts().clear();
#endif
    current_ = nullptr;
  }

  static void redirect(const std::string& file) {
    const int handle = open(file.c_str(), O_WRONLY | O_CREAT | O_TRUNC, 0644);
    if (handle < 0) _exit(126);
    dup2(handle, 1);
    dup2(handle, 2);
    close(handle);
  }

  void fork_member(const TestCase& test) {
    const double limit = std::max(1.0, timeout_ - current_->record.seconds);
    std::fflush(nullptr);
    const pid_t pid = fork();
    if (pid == 0) {
      redirect(path(test, ".log"));
      alarm(static_cast<unsigned>(limit));
      const bool passed = run_one(test, &current_->record);
      std::fflush(nullptr);
      _exit(passed ? 0 : 1);
    }
    started(test, pid, limit);
  }

  void start_alone(const TestCase& test) {
    std::vector<std::string> arguments = arguments_;
    arguments.push_back(test.name);
    std::vector<char*> pointers;
    for (std::string& argument : arguments) pointers.push_back(&argument[0]);
    pointers.push_back(nullptr);
    std::fflush(nullptr);
    const pid_t pid = fork();
    if (pid == 0) {
      redirect(path(test, ".log"));
      alarm(static_cast<unsigned>(timeout_));
      execv("/proc/self/exe", pointers.data());
      std::printf("FAIL %s: cannot start the testbench again: %s\n", test.name.c_str(), std::strerror(errno));
      std::fflush(stdout);
      _exit(127);
    }
    started(test, pid, timeout_);
  }

  void started(const TestCase& test, pid_t pid, double limit) {
    if (pid < 0) {
      std::ofstream(path(test, ".log")) << "FAIL " << test.name << ": fork failed: " << std::strerror(errno) << "\n";
      finish(test, 1);
      return;
    }
    std::size_t position = 0;
    while (cases_[position] != &test) ++position;
    running_[pid] = Child{position, std::chrono::steady_clock::now(), limit};
  }

  // Collects ended cases and stops those past their limit. The case's own alarm
  // ends it first, so the kill here only catches a case that ignored it.
  void reap() {
    int status = 0;
    pid_t pid;
    while ((pid = waitpid(-1, &status, WNOHANG)) > 0) {
      const auto found = running_.find(pid);
      if (found == running_.end()) continue;
      const Child child = found->second;
      running_.erase(found);
      close_case(*cases_[child.index], status, child);
    }
    const auto now = std::chrono::steady_clock::now();
    for (auto& entry : running_) {
      Child& child = entry.second;
      if (!child.killed && std::chrono::duration<double>(now - child.start).count() > child.limit + 10) {
        kill(entry.first, SIGKILL);
        child.killed = true;
      }
    }
  }

  // A case that timed out, crashed or printed no result gets a FAIL line of its own.
  void close_case(const TestCase& test, int status, const Child& child) {
    int         code = 1;
    std::string problem;
    const bool  alarmed = WIFSIGNALED(status) && WTERMSIG(status) == SIGALRM;
    if (child.killed || alarmed) {
      code = 124;
      std::ostringstream text;
      text << "time-out after " << static_cast<long>(child.limit) << " s";
      problem = text.str();
    } else if (WIFSIGNALED(status)) {
      code    = 128 + WTERMSIG(status);
      problem = "ended by signal " + std::to_string(WTERMSIG(status)) + " without a result";
    } else {
      code = WEXITSTATUS(status);
      if (!has_result(test)) {
        problem = "exit " + std::to_string(code) + " without a result";
        if (code == 0) code = 1;
      }
    }
    if (!problem.empty()) std::ofstream(path(test, ".log"), std::ios::app) << "FAIL " << test.name << ": " << problem << "\n";
    finish(test, code);
  }

  bool has_result(const TestCase& test) const {
    std::ifstream log(path(test, ".log"));
    std::string line;
    while (std::getline(log, line)) {
      if (line == "PASS " + test.name || line.rfind("FAIL " + test.name + ":", 0) == 0) return true;
    }
    return false;
  }

  void finish(const TestCase& test, int code) {
    std::ofstream(path(test, ".rc")) << code << "\n";
    (code == 0 ? passed_ : failed_)++;
  }

  std::vector<const TestCase*>  cases_;
  int                           jobs_;
  std::string                   logs_;
  double                        timeout_;
  std::vector<std::string>      arguments_;
  std::vector<Group>            groups_;
  std::vector<std::size_t>      alone_;
  std::size_t                   next_group_  = 0;
  std::size_t                   next_alone_  = 0;
  std::size_t                   next_member_ = 0;
  Group*                        current_     = nullptr;
  std::map<pid_t, Child>        running_;
  unsigned                      passed_ = 0;
  unsigned                      failed_ = 0;
};

// Arguments: +plusargs go to the simulator, +seed=N sets the base seed,
// +jobs=N with +logs=DIR and +timeout=S runs each case as a process of its own,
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

  std::string jobs_text, logs, timeout_text;
  const bool forked = plusarg_value("jobs", jobs_text);
  if (forked && !plusarg_value("logs", logs)) {
    std::printf("error: +jobs needs +logs\n");
    return 1;
  }
  const double timeout = plusarg_value("timeout", timeout_text) ? std::strtod(timeout_text.c_str(), nullptr) : 1200.0;

  unsigned passed = 0;
  unsigned failed = 0;
  std::vector<const TestCase*> wanted;
  for (const std::string& name : selected) {
    bool known = false;
    for (const TestCase& test : registry()) known = known || test.name == name;
    if (known) continue;
    ++failed;
    if (forked) {
      std::ofstream(logs + "/" + name + ".log") << "FAIL " << name << ": no such test\n";
      std::ofstream(logs + "/" + name + ".rc") << 1 << "\n";
    } else {
      std::printf("FAIL %s: no such test\n", name.c_str());
    }
  }
  for (const TestCase& test : registry()) {
    bool chosen = selected.empty();
    for (const std::string& name : selected) chosen = chosen || test.name == name;
    if (chosen) wanted.push_back(&test);
  }

  if (forked && !wanted.empty()) {
    ForkedRun runs(wanted, std::atoi(jobs_text.c_str()), logs, timeout, argc, argv);
    return runs.run() == 0 && failed == 0 ? 0 : 1;
  }
  for (const TestCase* test : wanted) {
    if (run_one(*test)) {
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
