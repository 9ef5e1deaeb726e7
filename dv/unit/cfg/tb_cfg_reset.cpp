// ============================================================================
// tb_cfg_reset.cpp : one-tick resets of the configuration engine
// ============================================================================

#include <cstdint>
#include <string>
#include <vector>

#include "cfg_bench.h"
#include "cfg_checks.h"

using namespace cfgtb;

namespace {

// ---- Helpers ----------------------------------------------------------------------

// rst_n is low for exactly one rising edge. The bench changes it in the low phase of
// the clock, in an evaluation of its own before the edge that samples it.
void one_tick_reset(Bench& bench) {
  bench.set_reset(true);
  bench.step();
  bench.set_reset(false);
}

// Outputs after the reset edge, as the outputs-during-reset table gives them
void check_reset_outputs(Bench& bench) {
  const Vbrn_cfg& dut = bench.dut();
  CHECK_EQ(int(dut.spi_cs_n), 1);
  CHECK_EQ(int(dut.spi_sclk), 0);
  CHECK_EQ(int(dut.spi_mosi), 0);
  CHECK_EQ(uint32_t(dut.boot_status), 0u);
  CHECK_EQ(int(dut.cfg_busy), 1);
}

// The boot after the reset starts with a status poll once the memories are
// initialized, after chip select has been high for at least 8 half periods.
void check_restart(const Bench& bench, std::size_t first_command, uint64_t reset_tick) {
  const auto& commands = bench.flash().commands();
  REQUIRE(commands.size() >= first_command + 2);
  CHECK_EQ(commands[first_command].opcode, 0x05);
  CHECK_GE(commands[first_command].start_tick, bench.init_done_tick);
  CHECK_GT(bench.init_done_tick, reset_tick);
  CHECK_GE(commands[first_command].cs_high_before, uint64_t(8 * 2));
  CHECK_EQ(commands[first_command + 1].opcode, 0x03);
  CHECK_EQ(commands[first_command + 1].address, brn::kImageAAddress);
}

// ---- Cases ------------------------------------------------------------------------

// A boot has ended, and a one-tick reset clears BOOT_DONE and boots again from slot A.
TEST_CASE(one_tick_reset_after_boot) {
  Bench bench;
  const auto image_a = make_image(0x0A0A, 91);
  const auto image_b = make_image(0x0B0B, 92);
  boot_good(bench, image_a, image_b);
  REQUIRE(bench.dut().boot_status & kBootDone);
  bench.run(64);

  const std::size_t commands_before = bench.flash().commands().size();
  const std::size_t writes_before   = bench.writes.size();
  const std::size_t pulses_before   = bench.boot_done_pulses.size();
  const uint64_t    reset_tick      = bench.now();
  one_tick_reset(bench);
  check_reset_outputs(bench);

  // BOOT_DONE stays clear while the new boot writes the start of image A
  bench.logs.clear();
  REQUIRE(bench.run_until([&] { return bench.writes.size() >= writes_before + 200; }, 200000));
  CHECK_EQ(bench.dut().boot_status & kBootDone, 0u);
  CHECK_EQ(int(bench.dut().cfg_busy), 1);
  CHECK_EQ(bench.boot_done_pulses.size(), pulses_before);
  CHECK(bench.logs.empty());
  check_restart(bench, commands_before, reset_tick);
  const std::vector<TableWrite> restarted(bench.writes.begin() + writes_before, bench.writes.end());
  CHECK_EQ(check_prefix(restarted, image_writes(image_a, 0)), restarted.size());
  CHECK(bench.flash().errors().empty());
  CHECK(bench.pin_errors.empty());
}

// A one-tick reset cuts the image read of slot A while SCLK is high. The reset edge
// takes chip select high and SCLK low together, and the boot starts again and ends
// with image A.
TEST_CASE(one_tick_reset_in_flash_command_with_sclk_high) {
  Bench bench;
  const auto image_a = make_image(0x0A0A, 93);
  const auto image_b = make_image(0x0B0B, 94);
  load_flash(bench, image_a, image_b);
  bench.reset();
  REQUIRE(bench.run_until(
      [&] {
        const auto& commands = bench.flash().commands();
        return commands.size() == 2 && commands[1].bytes_out > 64 && !bench.dut().spi_cs_n &&
               bench.dut().spi_sclk;
      },
      2000000));

  const std::size_t commands_before = bench.flash().commands().size();
  const std::size_t writes_before   = bench.writes.size();
  const std::size_t errors_before   = bench.flash().errors().size();
  const uint64_t    reset_tick      = bench.now();
  one_tick_reset(bench);
  check_reset_outputs(bench);

  bench.records.clear();
  bench.logs.clear();
  REQUIRE(bench.wait_boot());
  check_writes(bench.writes, writes_before, image_writes(image_a, 0), "image A after the reset");
  CHECK_EQ(bench.dut().boot_status, boot_status(1, 0, false));
  check_last_record(bench, 0, brn::kSourceA, 0x0A0A, true, false);
  check_log(bench.logs, {{kLogBootGood, good_arg(brn::kSourceA, 0x0A0A)}});
  CHECK_EQ(bench.boot_done_pulses.size(), std::size_t{1});
  check_restart(bench, commands_before, reset_tick);
  CHECK_EQ(bench.flash().commands().size(), commands_before + 2);
  CHECK_EQ(bench.flash().commands().back().bytes_out, uint64_t(brn::kImageBytes));

  // The cut read may end inside a byte, but chip select never moves with SCLK high.
  const auto& errors = bench.flash().errors();
  CHECK_LE(errors.size(), errors_before + 1);
  for (std::size_t index = errors_before; index < errors.size(); ++index) {
    CHECK_EQ(errors[index].find("SCLK high"), std::string::npos);
  }
  CHECK(bench.pin_errors.empty());
}

}  // namespace
