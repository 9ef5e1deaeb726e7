// ============================================================================
// cfg_checks.h : shared checks of the configuration engine tests
// ============================================================================

#ifndef CFG_CHECKS_H
#define CFG_CHECKS_H

#include <utility>
#include <vector>

#include "cfg_bench.h"

namespace cfgtb {

// ---- Helpers ----------------------------------------------------------------------

inline constexpr uint64_t kTicksPerMs = 64000;
inline constexpr uint32_t kBootDone   = 1u << 9;

inline uint32_t boot_status(int result_a, int result_b, bool safe) {
  return uint32_t(result_a) | uint32_t(result_b) << 4 | uint32_t(safe) << 8 | kBootDone;
}

inline uint32_t good_arg(int source, int version) { return uint32_t(version) << 8 | uint32_t(source); }
inline uint32_t bad_arg(int source, int result) { return uint32_t(result) << 2 | uint32_t(source); }

inline void load_flash(Bench& bench, const std::vector<uint8_t>& image_a, const std::vector<uint8_t>& image_b) {
  bench.flash().load(brn::kImageAAddress, image_a);
  bench.flash().load(brn::kImageBAddress, image_b);
}

// Every command keeps SCLK at the divider's half period, and chip select
// is high for four SCLK periods before it. Pauses only lengthen a half period.
inline void check_spi_timing(const Bench& bench, int div, bool pauses_allowed, std::size_t first = 0) {
  const auto& commands = bench.flash().commands();
  const uint64_t half  = uint64_t(div) + 1;
  for (std::size_t index = first; index < commands.size(); ++index) {
    const auto& command = commands[index];
    if (command.end_tick == 0) continue;
    CHECK_EQ(command.min_half, half);
    if (!pauses_allowed) CHECK_EQ(command.max_half, half);
    if (index > first) CHECK_GE(command.cs_high_before, 8 * half);
  }
  CHECK(bench.flash().errors().empty());
  for (const auto& error : bench.flash().errors()) FAIL_CHECK("flash: " << error);
  CHECK(bench.pin_errors.empty());
}

inline void check_writes(const std::vector<TableWrite>& got, std::size_t first, const std::vector<TableWrite>& want,
                  const char* what) {
  const std::size_t available = got.size() >= first ? got.size() - first : 0;
  if (available != want.size()) FAIL_CHECK(what << ": " << available << " writes, expected " << want.size());
  std::size_t mismatches = 0;
  for (std::size_t index = 0; index < want.size() && index < available; ++index) {
    const TableWrite& w = got[first + index];
    if (!(w == want[index])) {
      if (mismatches++ < 4) {
        FAIL_CHECK(what << ": write " << index << " is bank " << w.bank << " table " << w.table << " addr "
                        << w.addr << " data 0x" << std::hex << w.data << ", expected bank " << std::dec
                        << want[index].bank << " table " << want[index].table << " addr " << want[index].addr
                        << " data 0x" << std::hex << want[index].data);
      }
    }
  }
  CHECK_EQ(mismatches, std::size_t{0});
}

// Writes of a failed load form a prefix of the image's writes.
inline std::size_t check_prefix(const std::vector<TableWrite>& got, const std::vector<TableWrite>& want) {
  std::size_t count = 0;
  while (count < got.size() && count < want.size() && got[count] == want[count]) ++count;
  return count;
}

inline void check_log(const std::vector<LogEntry>& logs, const std::vector<std::pair<int, uint32_t>>& want) {
  CHECK_EQ(logs.size(), want.size());
  for (std::size_t index = 0; index < logs.size() && index < want.size(); ++index) {
    CHECK_EQ(logs[index].code, want[index].first);
    CHECK_EQ(logs[index].arg, want[index].second);
  }
}

inline void check_last_record(const Bench& bench, int bank, int source, int version, bool intact, bool bad) {
  REQUIRE(!bench.records.empty());
  const RecordWrite& record = bench.records.back();
  CHECK_EQ(record.bank, bank);
  CHECK_EQ(record.source, source);
  CHECK_EQ(record.version, version);
  CHECK_EQ(record.intact, intact);
  CHECK_EQ(record.bad, bad);
}

// Boots good images A (version 0x0101) and B (0x0202) into bank 0.
inline void boot_good(Bench& bench, const std::vector<uint8_t>& image_a, const std::vector<uint8_t>& image_b) {
  load_flash(bench, image_a, image_b);
  bench.reset();
  REQUIRE(bench.wait_boot());
  CHECK_EQ(bench.dut().boot_status, boot_status(1, 0, false));
  check_writes(bench.writes, 0, image_writes(image_a, 0), "boot A");
}

}  // namespace cfgtb

#endif  // CFG_CHECKS_H
