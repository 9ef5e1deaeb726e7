// ============================================================================
// brn_coverage.h : coverage counts of an instrumented model
// ============================================================================

#ifndef BRN_COVERAGE_H
#define BRN_COVERAGE_H

#include "verilated.h"

#if VM_COVERAGE
#include <unistd.h>

#include <cerrno>
#include <cstdlib>
#include <filesystem>
#include <string>

#include "verilated_cov.h"
#endif

namespace brn {

// Set while the runner drops a booted state whose counts the cases forked from it write.
inline bool& coverage_muted() {
  static bool muted = false;
  return muted;
}

// Writes one file of counts below BRN_COVERAGE_DIR and drops the points from the
// context. Call it before the model is destroyed, because the context keeps
// pointers to the model's counters.
inline void write_coverage(VerilatedContext& context) {
#if VM_COVERAGE
  if (coverage_muted()) return;
  static unsigned written = 0;
  const char* folder = std::getenv("BRN_COVERAGE_DIR");
  if (folder == nullptr || *folder == '\0') return;
  std::error_code error;
  std::filesystem::create_directories(folder, error);
  const std::string name = std::string(folder) + "/" + program_invocation_short_name + "." +
                           std::to_string(getpid()) + "." + std::to_string(written++) + ".dat";
  context.coveragep()->write(name);
  context.coveragep()->clear();
#else
  (void)context;
#endif
}

}  // namespace brn

#endif  // BRN_COVERAGE_H
