// ============================================================================
// tb_cfg.cpp : configuration engine unit tests
// ============================================================================

#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "cfg_checks.h"

using namespace cfgtb;

namespace {

// ---- Boot ---------------------------------------------------------------------------

TEST_CASE(boot_good_a) {
  Bench bench;
  const auto image_a = make_image(0x1234, 11);
  const auto image_b = make_image(0x5678, 12);
  load_flash(bench, image_a, image_b);
  bench.reset();
  REQUIRE(bench.wait_boot());

  check_writes(bench.writes, 0, image_writes(image_a, 0), "image A");
  CHECK_EQ(bench.dut().boot_status, boot_status(1, 0, false));
  check_last_record(bench, 0, brn::kSourceA, 0x1234, true, false);
  REQUIRE(bench.activations.size() == 1);
  CHECK_EQ(bench.activations[0].bank, 0);
  CHECK_EQ(bench.activations[0].safe, false);
  check_log(bench.logs, {{kLogBootGood, good_arg(brn::kSourceA, 0x1234)}});
  CHECK_EQ(bench.boot_done_pulses.size(), std::size_t{1});
  CHECK(bench.swap_sets.empty());

  // One status poll, then one read of the whole image from slot A
  const auto& commands = bench.flash().commands();
  REQUIRE(commands.size() == 2);
  CHECK_EQ(commands[0].opcode, 0x05);
  CHECK_EQ(commands[1].opcode, 0x03);
  CHECK_EQ(commands[1].address, brn::kImageAAddress);
  CHECK_EQ(commands[1].bytes_out, uint64_t(brn::kImageBytes));
  CHECK_GE(commands[0].start_tick, bench.init_done_tick);
  check_spi_timing(bench, 1, false);
}

struct BadCase {
  brn::Corruption kind;
  int             region;
  int             result;
};

void run_bad_a(const BadCase& bad) {
  Bench bench;
  const auto image_a = make_image(0x0A0A, 21, {bad.kind, bad.region});
  const auto image_b = make_image(0x0B0B, 22);
  load_flash(bench, image_a, image_b);
  bench.reset();
  REQUIRE(bench.wait_boot());

  CHECK_EQ(bench.dut().boot_status, boot_status(bad.result, 1, false));
  check_last_record(bench, 0, brn::kSourceB, 0x0B0B, true, false);
  REQUIRE(bench.activations.size() == 1);
  CHECK_EQ(bench.activations[0].bank, 0);
  check_log(bench.logs, {{kLogImageBad, bad_arg(brn::kSourceA, bad.result)},
                         {kLogBootGood, good_arg(brn::kSourceB, 0x0B0B)}});

  // A's writes stop where its fault shows, then B is written in full.
  const auto want_b = image_writes(image_b, 0);
  REQUIRE(bench.writes.size() >= want_b.size());
  const std::size_t a_count = bench.writes.size() - want_b.size();
  const std::vector<TableWrite> a_part(bench.writes.begin(), bench.writes.begin() + a_count);
  CHECK_EQ(check_prefix(a_part, image_writes(image_a, 0)), a_count);
  check_writes(bench.writes, a_count, want_b, "image B");

  const auto& commands = bench.flash().commands();
  REQUIRE(commands.size() == 4);
  CHECK_EQ(commands[3].address, brn::kImageBAddress);
  if (bad.result == 2 || bad.result == 3) {
    // A header fault stops the read at once, with at most two bytes in flight.
    CHECK_EQ(a_count, std::size_t{0});
    CHECK_LE(commands[1].bytes_out, uint64_t(12 + 2));
  }
  check_spi_timing(bench, 1, false);
}

TEST_CASE(bad_magic_falls_back_to_b) { run_bad_a({brn::Corruption::kMagic, 0, 2}); }
TEST_CASE(bad_format_falls_back_to_b) { run_bad_a({brn::Corruption::kFormat, 0, 2}); }
TEST_CASE(bad_length_falls_back_to_b) { run_bad_a({brn::Corruption::kLength, 0, 3}); }
TEST_CASE(bad_image_crc_falls_back_to_b) { run_bad_a({brn::Corruption::kImageCrc, 0, 4}); }
TEST_CASE(bad_region_crc_falls_back_to_b) { run_bad_a({brn::Corruption::kRegionCrc, 7, 4}); }
TEST_CASE(bad_region_data_falls_back_to_b) { run_bad_a({brn::Corruption::kRegionData, 0, 4}); }
TEST_CASE(bad_last_region_falls_back_to_b) { run_bad_a({brn::Corruption::kRegionData, 17, 4}); }
TEST_CASE(bad_anomaly_region_crc_falls_back_to_b) { run_bad_a({brn::Corruption::kRegionCrc, 18, 4}); }
TEST_CASE(bad_anomaly_region_data_falls_back_to_b) { run_bad_a({brn::Corruption::kRegionData, 21, 4}); }
TEST_CASE(bad_last_anomaly_region_falls_back_to_b) { run_bad_a({brn::Corruption::kRegionData, 25, 4}); }

// Format version 1 fails the header check of both slots, and the boot writes the safe
// set, whose CLASSIFIER word 0 leaves ENABLE and ANOM_ENABLE clear.
TEST_CASE(format_1_images_write_safe_set) {
  Bench bench;
  const auto image_a = make_image(0x0A0A, 33, {brn::Corruption::kFormat, 0});
  const auto image_b = make_image(0x0B0B, 34, {brn::Corruption::kFormat, 0});
  load_flash(bench, image_a, image_b);
  bench.reset();
  REQUIRE(bench.wait_boot());

  CHECK_EQ(bench.dut().boot_status, boot_status(2, 2, true));
  check_last_record(bench, 0, brn::kSourceSafe, 0, false, false);
  REQUIRE(bench.activations.size() == 1);
  CHECK_EQ(bench.activations[0].safe, true);
  check_log(bench.logs, {{kLogImageBad, bad_arg(brn::kSourceA, 2)},
                         {kLogImageBad, bad_arg(brn::kSourceB, 2)},
                         {kLogSafeMode, 0}});
  const auto want = safe_writes();
  CHECK_EQ(bench.writes.size(), want.size());
  check_writes(bench.writes, 0, want, "safe set");

  int classifier_words = 0;
  for (const TableWrite& write : bench.writes) {
    CHECK_NE(write.table, kTableAnomaly);
    CHECK_NE(write.table, kTableNetwork);
    if (write.table == 6 && write.addr == 0) {
      ++classifier_words;
      CHECK_EQ(write.data, 0u);
    }
    if (write.table == 7 && write.addr == 16) CHECK_EQ(write.data, 0u);
  }
  CHECK_EQ(classifier_words, 1);

  // Both reads stop after the format field, with at most two bytes in flight
  const auto& commands = bench.flash().commands();
  REQUIRE(commands.size() == 4);
  CHECK_EQ(commands[1].address, brn::kImageAAddress);
  CHECK_LE(commands[1].bytes_out, uint64_t(8 + 2));
  CHECK_EQ(commands[3].address, brn::kImageBAddress);
  CHECK_LE(commands[3].bytes_out, uint64_t(8 + 2));
  check_spi_timing(bench, 1, false);
}

// The anomaly rows follow the network rows on table 9, six words a row at {row, word},
// in the boot and in a stage into the shadow bank.
void check_anomaly_writes(const std::vector<TableWrite>& writes, std::size_t first, const std::vector<uint8_t>& image,
                          int bank) {
  const std::size_t start = first + kParamWritten + 18 * brn::kNetRows;
  REQUIRE(writes.size() >= start + 6 * 64);
  CHECK_EQ(writes[start - 1].table, kTableNetwork);
  CHECK_EQ(writes[start - 1].addr, (brn::kNetRows - 1) << 5 | 17);
  std::size_t anomaly_writes = 0;
  for (std::size_t index = first; index < writes.size(); ++index) anomaly_writes += writes[index].table == kTableAnomaly;
  CHECK_EQ(anomaly_writes, std::size_t{6 * 64});
  for (int row = 0; row < 64; ++row) {
    for (int word = 0; word < 6; ++word) {
      const TableWrite& write = writes[start + 6 * row + word];
      CHECK_EQ(write.bank, bank);
      CHECK_EQ(write.table, kTableAnomaly);
      CHECK_EQ(write.addr, row << 5 | word);
      CHECK_EQ(write.data, brn::load_le32(&image[10448 + 24 * row + 4 * word]));
    }
  }
}

TEST_CASE(anomaly_rows_in_boot_and_stage) {
  Bench bench;
  const auto image_a = make_image(0x0101, 41);
  const auto image_b = make_image(0x0202, 42);
  boot_good(bench, image_a, image_b);
  check_anomaly_writes(bench.writes, 0, image_a, 0);

  const auto image_a2 = make_image(0x0111, 43);
  bench.flash().load(brn::kImageAAddress, image_a2);
  const std::size_t writes_before = bench.writes.size();
  bench.request_reboot();
  bench.step();
  REQUIRE(bench.wait_idle());
  REQUIRE(bench.swap_sets.size() == 1);
  check_anomaly_writes(bench.writes, writes_before, image_a2, 1);
  check_last_record(bench, 1, brn::kSourceA, 0x0111, true, false);
}

TEST_CASE(both_bad_writes_safe_set) {
  Bench bench;
  const auto image_a = make_image(0x0A0A, 31, {brn::Corruption::kRegionData, 3});
  const auto image_b = make_image(0x0B0B, 32, {brn::Corruption::kMagic, 0});
  load_flash(bench, image_a, image_b);
  bench.reset();
  REQUIRE(bench.wait_boot());

  CHECK_EQ(bench.dut().boot_status, boot_status(4, 2, true));
  check_last_record(bench, 0, brn::kSourceSafe, 0, false, false);
  REQUIRE(bench.activations.size() == 1);
  CHECK_EQ(bench.activations[0].bank, 0);
  CHECK_EQ(bench.activations[0].safe, true);
  check_log(bench.logs, {{kLogImageBad, bad_arg(brn::kSourceA, 4)},
                         {kLogImageBad, bad_arg(brn::kSourceB, 2)},
                         {kLogSafeMode, 0}});
  const auto want = safe_writes();
  REQUIRE(bench.writes.size() >= want.size());
  check_writes(bench.writes, bench.writes.size() - want.size(), want, "safe set");
  check_spi_timing(bench, 1, false);
}

// ---- Flash busy -----------------------------------------------------------------------

// The boot polls at the reset value of FLASH_TIMEOUT, so the time-outs of both images are
// reached in a stage, at the written value of 1.
TEST_CASE(flash_busy_longer_than_timeout) {
  Bench bench;
  const auto image_a = make_image(0x0A0A, 41, {brn::Corruption::kMagic, 0});
  const auto image_b = make_image(0x0B0B, 42, {brn::Corruption::kMagic, 0});
  load_flash(bench, image_a, image_b);
  bench.dut().flash_timeout = 1;
  bench.reset();
  REQUIRE(bench.wait_boot());
  CHECK_EQ(bench.dut().boot_status, boot_status(2, 2, true));
  check_writes(bench.writes, 0, safe_writes(), "safe set");

  const auto& commands = bench.flash().commands();
  const std::size_t boot_commands = commands.size();
  const std::size_t boot_writes = bench.writes.size();
  bench.logs.clear();
  bench.flash().set_busy_until(bench.now() + 400000);
  bench.request_reboot();
  bench.step();
  REQUIRE(bench.wait_idle());

  CHECK_EQ(bench.dut().boot_status, boot_status(5, 5, true));
  check_log(bench.logs, {{kLogTimeout, 0},
                         {kLogImageBad, bad_arg(brn::kSourceA, 5)},
                         {kLogTimeout, 0},
                         {kLogImageBad, bad_arg(brn::kSourceB, 5)}});
  CHECK_EQ(bench.writes.size(), boot_writes);
  CHECK(bench.swap_sets.empty());
  check_last_record(bench, 1, brn::kSourceNone, 0, false, false);

  // Every command of the stage was a status poll, and each image gave up after 65,536 ticks.
  const auto timeouts = bench.logs_with(kLogTimeout);
  REQUIRE(timeouts.size() == 2);
  REQUIRE(commands.size() > boot_commands);
  for (std::size_t index = boot_commands; index < commands.size(); ++index) CHECK_EQ(commands[index].opcode, 0x05);
  const uint64_t first_poll = commands[boot_commands].start_tick;
  CHECK_GE(timeouts[0].tick - first_poll, uint64_t{65536});
  CHECK_LE(timeouts[0].tick - first_poll, uint64_t{65536 + 400});
  CHECK_GE(timeouts[1].tick - timeouts[0].tick, uint64_t{65536});
  CHECK_LE(timeouts[1].tick - timeouts[0].tick, uint64_t{65536 + 400});
  check_spi_timing(bench, 1, false);
}

TEST_CASE(flash_busy_shorter_than_timeout) {
  Bench bench;
  const auto image_a = make_image(0x0A0A, 43);
  const auto image_b = make_image(0x0B0B, 44);
  load_flash(bench, image_a, image_b);
  bench.dut().flash_timeout = 1;
  bench.flash().set_busy_until(40000);
  bench.reset();
  REQUIRE(bench.wait_boot());

  CHECK_EQ(bench.dut().boot_status, boot_status(1, 0, false));
  check_writes(bench.writes, 0, image_writes(image_a, 0), "image A");
  const auto& commands = bench.flash().commands();
  REQUIRE(commands.size() >= 3);
  CHECK(commands.front().busy_seen);
  CHECK_EQ(commands.back().opcode, 0x03);
  CHECK_GE(commands.back().start_tick, uint64_t{40000});
  CHECK(bench.logs_with(kLogTimeout).empty());
  check_spi_timing(bench, 1, false);
}

// ---- Register writes during the boot -------------------------------------------------------

// SPI_DIV is written while the boot's first status poll is on the pins. Every command of
// the boot still runs at the reset value, and the stage that follows at the written one.
void run_divider_write_during_boot(int div) {
  Bench bench;
  const auto image_a = make_image(0x0A0A, 191 + div, {brn::Corruption::kMagic, 0});
  const auto image_b = make_image(0x0B0B, 195 + div, {brn::Corruption::kMagic, 0});
  load_flash(bench, image_a, image_b);
  bench.reset();
  const auto& commands = bench.flash().commands();
  REQUIRE(bench.run_until([&] { return !commands.empty(); }, 10000));
  REQUIRE(commands.size() == 1 && commands[0].end_tick == 0);
  bench.dut().spi_div = div;
  REQUIRE(bench.wait_boot());

  CHECK_EQ(bench.dut().boot_status, boot_status(2, 2, true));
  check_log(bench.logs, {{kLogImageBad, bad_arg(brn::kSourceA, 2)},
                         {kLogImageBad, bad_arg(brn::kSourceB, 2)},
                         {kLogSafeMode, 0}});
  REQUIRE(commands.size() == 4);
  CHECK_EQ(commands[1].opcode, 0x03);
  CHECK_EQ(commands[3].address, brn::kImageBAddress);
  check_spi_timing(bench, 1, false);

  const std::size_t boot_commands = commands.size();
  bench.logs.clear();
  bench.request_reboot();
  bench.step();
  REQUIRE(bench.wait_idle());
  check_log(bench.logs, {{kLogImageBad, bad_arg(brn::kSourceA, 2)}, {kLogImageBad, bad_arg(brn::kSourceB, 2)}});
  REQUIRE(commands.size() == boot_commands + 4);
  check_spi_timing(bench, div, false, boot_commands);
}

TEST_CASE(spi_div_write_during_boot_0) { run_divider_write_during_boot(0); }
TEST_CASE(spi_div_write_during_boot_2) { run_divider_write_during_boot(2); }

// FLASH_TIMEOUT is written to 1 as the boot starts. After A's read the part stays busy
// for 100,000 ticks, longer than the written time-out, so B must be polled at the reset
// value until the part is idle. The stage that follows times out at the written value.
TEST_CASE(flash_timeout_write_during_boot) {
  constexpr uint64_t kBusyTicks = 100000;
  Bench bench;
  const auto image_a = make_image(0x0A0A, 201, {brn::Corruption::kMagic, 0});
  const auto image_b = make_image(0x0B0B, 202, {brn::Corruption::kLength, 0});
  load_flash(bench, image_a, image_b);
  bench.reset();
  REQUIRE(bench.run_until([&] { return bench.dut().init_done; }, 10000));
  bench.dut().flash_timeout = 1;
  const auto& commands = bench.flash().commands();
  REQUIRE(bench.run_until([&] { return commands.size() >= 2 && commands[1].end_tick != 0; }, 100000));
  CHECK_EQ(commands[1].opcode, 0x03);
  const uint64_t idle_tick = bench.now() + kBusyTicks;
  bench.flash().set_busy_until(idle_tick);
  REQUIRE(bench.wait_boot());

  CHECK_EQ(bench.dut().boot_status, boot_status(2, 3, true));
  check_log(bench.logs, {{kLogImageBad, bad_arg(brn::kSourceA, 2)},
                         {kLogImageBad, bad_arg(brn::kSourceB, 3)},
                         {kLogSafeMode, 0}});
  REQUIRE(commands.size() >= 4);
  CHECK(commands[2].busy_seen);
  CHECK_EQ(commands.back().opcode, 0x03);
  CHECK_EQ(commands.back().address, brn::kImageBAddress);
  CHECK_GE(commands.back().start_tick, idle_tick);
  check_writes(bench.writes, 0, safe_writes(), "safe set");
  check_spi_timing(bench, 1, false);

  // A stage with the part busy again gives up on A after 65,536 ticks and reads B.
  const std::size_t boot_commands = commands.size();
  bench.logs.clear();
  bench.flash().set_busy_until(bench.now() + kBusyTicks);
  bench.request_reboot();
  bench.step();
  REQUIRE(bench.wait_idle());
  check_log(bench.logs, {{kLogTimeout, 0},
                         {kLogImageBad, bad_arg(brn::kSourceA, 5)},
                         {kLogImageBad, bad_arg(brn::kSourceB, 3)}});
  CHECK_EQ(bench.dut().boot_status, boot_status(5, 3, true));
  const auto timeouts = bench.logs_with(kLogTimeout);
  REQUIRE(timeouts.size() == 1);
  REQUIRE(commands.size() > boot_commands);
  const uint64_t first_poll = commands[boot_commands].start_tick;
  CHECK_GE(timeouts[0].tick - first_poll, uint64_t{65536});
  CHECK_LE(timeouts[0].tick - first_poll, uint64_t{65536 + 400});
  check_spi_timing(bench, 1, false);
}

// ---- Reset, divider, back-pressure and boot time -------------------------------------------

TEST_CASE(reset_during_boot_restarts) {
  Bench bench;
  const auto image_a = make_image(0x0A0A, 51);
  const auto image_b = make_image(0x0B0B, 52);
  load_flash(bench, image_a, image_b);
  bench.reset();
  REQUIRE(bench.run_until([&] { return bench.writes.size() > 700; }, 2000000));

  // Reset in the middle of the network section, then boot again from the start.
  bench.reset(7);
  const std::size_t writes_before = bench.writes.size();
  const std::size_t errors_before = bench.flash().errors().size();
  const std::size_t commands_before = bench.flash().commands().size();
  bench.records.clear();
  bench.logs.clear();
  REQUIRE(bench.wait_boot());

  check_writes(bench.writes, writes_before, image_writes(image_a, 0), "image A after reset");
  CHECK_EQ(bench.dut().boot_status, boot_status(1, 0, false));
  check_last_record(bench, 0, brn::kSourceA, 0x0A0A, true, false);
  check_log(bench.logs, {{kLogBootGood, good_arg(brn::kSourceA, 0x0A0A)}});
  CHECK_EQ(bench.flash().errors().size(), errors_before);
  CHECK(bench.pin_errors.empty());
  const auto& commands = bench.flash().commands();
  REQUIRE(commands.size() == commands_before + 2);
  CHECK_EQ(commands[commands_before].opcode, 0x05);
  CHECK_GE(commands[commands_before].start_tick, bench.init_done_tick);
  CHECK_EQ(commands[commands_before + 1].bytes_out, uint64_t(brn::kImageBytes));
}

TEST_CASE(request_in_first_cycle_after_reset) {
  Bench bench;
  const auto image_a = make_image(0x0A0A, 55);
  const auto image_b = make_image(0x0B0B, 56);
  load_flash(bench, image_a, image_b);

  // A reload request waits from reset on; it is taken only once the boot is done.
  bench.request_reload(0, 3);
  bench.reset();
  CHECK(!bench.dut().reload_req_ready);
  REQUIRE(bench.run_until([&] { return !bench.reload_waiting(); }, 2000000));
  CHECK_EQ(bench.dut().boot_status, boot_status(1, 0, false));
  CHECK_EQ(bench.activations.size(), std::size_t{1});
  REQUIRE(bench.wait_idle());
  const auto boot = image_writes(image_a, 0);
  check_writes(bench.writes, boot.size(), region_writes(image_a, 0, 3), "region 3");
  CHECK(bench.reload_results == std::vector<bool>({true}));
  CHECK(bench.pin_errors.empty());
}

// Nothing has been loaded, logged or dropped in the first ticks after a reset.
void check_quiet_after_reset(Bench& bench, const char* when) {
  bench.reset();
  const uint64_t drops_before = bench.log_drops;
  for (int tick = 0; tick < 16; ++tick) {
    const Vbrn_cfg& dut = bench.dut();
    if (dut.log_drop_pulse || dut.m_log_valid || dut.rec_wr_valid || dut.cfg_wr_valid || dut.activate_valid ||
        dut.swap_set_valid || dut.swap_clear_valid || dut.boot_done_pulse || dut.reload_done_valid) {
      FAIL_CHECK(when << ": tick " << tick << " after reset shows drop " << int(dut.log_drop_pulse) << " log "
                      << int(dut.m_log_valid) << " record " << int(dut.rec_wr_valid) << " write "
                      << int(dut.cfg_wr_valid) << " activate " << int(dut.activate_valid) << " swap "
                      << int(dut.swap_set_valid) << int(dut.swap_clear_valid) << " done "
                      << int(dut.boot_done_pulse) << int(dut.reload_done_valid));
    }
    CHECK_EQ(uint32_t(dut.boot_status), uint32_t{0});
    CHECK(dut.cfg_busy);
    CHECK(dut.spi_cs_n);
    bench.step();
  }
  CHECK_EQ(bench.log_drops, drops_before);
}

TEST_CASE(no_spurious_outputs_after_reset) {
  Bench bench;
  const auto image_a = make_image(0x0A0A, 57);
  const auto image_b = make_image(0x0B0B, 58);
  load_flash(bench, image_a, image_b);

  // From the random power-on state
  check_quiet_after_reset(bench, "power-on");

  // In the middle of the image read, with writes held
  bench.write_ready_chance = 0.1;
  REQUIRE(bench.run_until([&] { return bench.writes.size() > 40 && bench.dut().cfg_wr_valid; }, 2000000));
  check_quiet_after_reset(bench, "during boot");

  // With an entry waiting that the log never takes
  bench.write_ready_chance = 1.0;
  bench.log_ready_chance   = 0.0;
  REQUIRE(bench.run_until([&] { return bench.dut().m_log_valid; }, 2000000));
  bench.run(50);
  check_quiet_after_reset(bench, "log entry waiting");

  // The boot then runs normally and drops nothing.
  bench.log_ready_chance = 1.0;
  bench.logs.clear();
  REQUIRE(bench.wait_boot());
  CHECK_EQ(bench.dut().boot_status, boot_status(1, 0, false));
  check_log(bench.logs, {{kLogBootGood, good_arg(brn::kSourceA, 0x0A0A)}});
  CHECK_EQ(bench.log_drops, uint64_t{0});
}

// The boot runs at the reset value whatever SPI_DIV holds, so the divider is measured on
// the stage of a whole image that follows.
void run_divider(int div) {
  Bench bench(60000000);
  const auto bad_a = make_image(0x0A0A, 160 + div, {brn::Corruption::kMagic, 0});
  const auto bad_b = make_image(0x0B0B, 170 + div, {brn::Corruption::kMagic, 0});
  load_flash(bench, bad_a, bad_b);
  bench.dut().spi_div = div;
  bench.reset();
  REQUIRE(bench.wait_boot());
  CHECK_EQ(bench.dut().boot_status, boot_status(2, 2, true));
  check_spi_timing(bench, 1, false);

  const auto image_a = make_image(0x0A1A, 60 + div);
  bench.flash().load(brn::kImageAAddress, image_a);
  const std::size_t boot_commands = bench.flash().commands().size();
  const std::size_t boot_writes = bench.writes.size();
  bench.logs.clear();
  bench.request_reboot();
  bench.step();
  REQUIRE(bench.wait_idle(30000000));
  check_writes(bench.writes, boot_writes, image_writes(image_a, 1), "image A");
  check_log(bench.logs, {{kLogBootGood, good_arg(brn::kSourceA, 0x0A1A)}});
  CHECK_EQ(bench.swap_sets.size(), std::size_t{1});
  check_spi_timing(bench, div, false, boot_commands);
  const auto& read = bench.flash().commands().back();
  const double ticks_per_byte = double(read.end_tick - read.start_tick) / double(read.bytes_out + 4);
  std::printf("  SPI_DIV %d: half period %llu ticks, %.2f ticks per byte\n", div,
              static_cast<unsigned long long>(read.min_half), ticks_per_byte);
  CHECK_LE(ticks_per_byte, 16.0 * (div + 1) + 0.5);
}

TEST_CASE(spi_div_0) { run_divider(0); }
TEST_CASE(spi_div_15) { run_divider(15); }

TEST_CASE(write_backpressure) {
  Bench bench;
  const auto image_a = make_image(0x0A0A, 81);
  const auto image_b = make_image(0x0B0B, 82);
  load_flash(bench, image_a, image_b);
  bench.write_ready_chance = 0.03;
  bench.log_ready_chance   = 0.2;
  bench.reset();
  REQUIRE(bench.wait_boot(30000000));
  check_writes(bench.writes, 0, image_writes(image_a, 0), "image A");
  CHECK_EQ(bench.dut().boot_status, boot_status(1, 0, false));
  check_spi_timing(bench, 1, true);
  // The slow sink must have stopped SCLK between bytes.
  CHECK_GT(bench.flash().commands().back().max_half, uint64_t{2});
}

TEST_CASE(boot_time_div1) {
  Bench bench;
  const auto image_a = make_image(0x0A0A, 91);
  const auto image_b = make_image(0x0B0B, 92);
  load_flash(bench, image_a, image_b);
  bench.reset();
  REQUIRE(bench.wait_boot());
  REQUIRE(bench.activations.size() == 1);
  const uint64_t ticks = bench.activations[0].tick - bench.init_done_tick;
  std::printf("  boot time at SPI_DIV 1: %llu ticks, %.3f ms for %d bytes\n", static_cast<unsigned long long>(ticks),
              double(ticks) / double(kTicksPerMs), brn::kImageBytes);
  // Boot budget of the format 2 image, about 6.1 ms
  CHECK_LE(ticks, 61 * kTicksPerMs / 10);
}

// ---- Reboot into the shadow bank -------------------------------------------------------

void run_reboot_stages(bool gated) {
  Bench bench;
  const auto image_a = make_image(0x0101, 101);
  const auto image_b = make_image(0x0202, 102);
  boot_good(bench, image_a, image_b);
  REQUIRE(bench.sys_active && bench.sys_bank == 0 && bench.sys_parity == 0);
  bench.gate_clock = gated;

  // First reboot: bank 1 is not used by any open period.
  const auto image_a2 = make_image(0x0111, 103);
  bench.flash().load(brn::kImageAAddress, image_a2);
  std::size_t writes_before = bench.writes.size();
  bench.logs.clear();
  bench.run(100);
  const uint64_t request_tick = bench.now();
  bench.request_reboot();
  bench.step();
  CHECK(bench.dut().cfg_busy);
  REQUIRE(bench.wait_idle());
  REQUIRE(bench.swap_clears.size() == 1);
  REQUIRE(bench.swap_sets.size() == 1);
  CHECK_GE(bench.swap_clears[0], request_tick);
  CHECK_LT(bench.swap_clears[0], bench.swap_sets[0]);
  check_writes(bench.writes, writes_before, image_writes(image_a2, 1), "image A2 into bank 1");
  check_last_record(bench, 1, brn::kSourceA, 0x0111, true, false);
  check_log(bench.logs, {{kLogBootGood, good_arg(brn::kSourceA, 0x0111)}});
  CHECK_EQ(bench.boot_done_pulses.size(), std::size_t{2});
  CHECK_EQ(bench.dut().boot_status, boot_status(1, 0, false));
  CHECK(bench.sys_pending);

  // The scheduled boundary takes the swap. Period 0 on bank 0 stays open.
  bench.schedule_boundary();
  bench.run(3);
  REQUIRE(bench.sys_bank == 1 && bench.sys_parity == 1);

  // Second reboot: bank 0 is still used by half 0, so loading waits for its close.
  const auto image_a3 = make_image(0x0121, 104);
  bench.flash().load(brn::kImageAAddress, image_a3);
  writes_before = bench.writes.size();
  const std::size_t commands_before = bench.flash().commands().size();
  bench.request_reboot();
  bench.run(20000);
  CHECK_EQ(bench.writes.size(), writes_before);
  CHECK_EQ(bench.flash().commands().size(), commands_before);
  CHECK(bench.dut().cfg_busy);
  CHECK_EQ(bench.swap_clears.size(), std::size_t{2});
  bench.close_half(0);
  REQUIRE(bench.wait_idle());
  check_writes(bench.writes, writes_before, image_writes(image_a3, 0), "image A3 into bank 0");
  check_last_record(bench, 0, brn::kSourceA, 0x0121, true, false);
  CHECK_EQ(bench.swap_sets.size(), std::size_t{2});
  CHECK(bench.sys_pending);
  check_spi_timing(bench, 1, false);
  if (gated) CHECK_GT(bench.gated_ticks, uint64_t{15000});
}

TEST_CASE(reboot_stages_shadow_bank) { run_reboot_stages(false); }

// With the clock gated while idle, boundaries and closes still reach the release tracking.
TEST_CASE(reboot_stages_shadow_bank_gated) { run_reboot_stages(true); }

// A reboot request that arrives while a stage runs is kept and served after it.
TEST_CASE(reboot_during_stage_queued) {
  Bench bench;
  const auto image_a = make_image(0x0101, 121);
  const auto image_b = make_image(0x0202, 122);
  boot_good(bench, image_a, image_b);
  REQUIRE(bench.sys_active && bench.sys_bank == 0);

  const auto image_a2 = make_image(0x0131, 123);
  bench.flash().load(brn::kImageAAddress, image_a2);
  const std::size_t writes_before = bench.writes.size();
  bench.logs.clear();
  bench.request_reboot();
  bench.run(400);
  REQUIRE(bench.dut().cfg_busy);
  bench.request_reboot();
  bench.step();
  REQUIRE(bench.wait_idle());

  auto expected = image_writes(image_a2, 1);
  const auto second = image_writes(image_a2, 1);
  expected.insert(expected.end(), second.begin(), second.end());
  check_writes(bench.writes, writes_before, expected, "image A2 into bank 1, twice");
  CHECK_EQ(bench.swap_clears.size(), std::size_t{2});
  CHECK_EQ(bench.swap_sets.size(), std::size_t{2});
  CHECK_LT(bench.swap_sets[0], bench.swap_clears[1]);
  check_last_record(bench, 1, brn::kSourceA, 0x0131, true, false);
  check_log(bench.logs, {{kLogBootGood, good_arg(brn::kSourceA, 0x0131)},
                         {kLogBootGood, good_arg(brn::kSourceA, 0x0131)}});
  CHECK(bench.sys_pending);
  CHECK_EQ(bench.sys_bank, 0);
}

TEST_CASE(reboot_bad_images_leave_active) {
  Bench bench;
  const auto image_a = make_image(0x0101, 111);
  const auto image_b = make_image(0x0202, 112);
  boot_good(bench, image_a, image_b);

  // A bad, B good: B is staged.
  bench.flash().load(brn::kImageAAddress, make_image(0x0111, 113, {brn::Corruption::kImageCrc, 0}));
  bench.logs.clear();
  bench.request_reboot();
  bench.step();
  REQUIRE(bench.wait_idle());
  check_last_record(bench, 1, brn::kSourceB, 0x0202, true, false);
  CHECK_EQ(bench.swap_sets.size(), std::size_t{1});
  CHECK_EQ(bench.dut().boot_status, boot_status(4, 1, false));
  check_log(bench.logs, {{kLogImageBad, bad_arg(brn::kSourceA, 4)}, {kLogBootGood, good_arg(brn::kSourceB, 0x0202)}});

  // Both bad: the pending swap is cleared and nothing is staged.
  bench.flash().load(brn::kImageBAddress, make_image(0x0222, 114, {brn::Corruption::kLength, 0}));
  bench.logs.clear();
  bench.request_reboot();
  bench.step();
  REQUIRE(bench.wait_idle());
  CHECK_EQ(bench.swap_clears.size(), std::size_t{2});
  CHECK_EQ(bench.swap_sets.size(), std::size_t{1});
  CHECK(!bench.sys_pending);
  CHECK_EQ(bench.sys_bank, 0);
  check_last_record(bench, 1, brn::kSourceNone, 0, false, false);
  CHECK_EQ(bench.dut().boot_status, boot_status(4, 3, false));
  check_log(bench.logs, {{kLogImageBad, bad_arg(brn::kSourceA, 4)}, {kLogImageBad, bad_arg(brn::kSourceB, 3)}});
  CHECK_EQ(bench.activations.size(), std::size_t{1});
  // No write ever reached the bank in force.
  for (std::size_t index = image_writes(image_a, 0).size(); index < bench.writes.size(); ++index) {
    CHECK_EQ(bench.writes[index].bank, 1);
  }
}

// ---- Region reload ---------------------------------------------------------------------------

void check_reload_commands(const Bench& bench, std::size_t first, uint32_t slot, int region, int attempts) {
  const auto& commands = bench.flash().commands();
  REQUIRE(commands.size() == first + 4 * std::size_t(attempts));
  for (int attempt = 0; attempt < attempts; ++attempt) {
    const auto* command = &commands[first + 4 * attempt];
    CHECK_EQ(command[0].opcode, 0x05);
    CHECK_EQ(command[1].opcode, 0x03);
    CHECK_EQ(command[1].address, slot + kRegionTable + 4 * region);
    CHECK_EQ(command[1].bytes_out, uint64_t{4});
    CHECK_EQ(command[2].opcode, 0x05);
    CHECK_EQ(command[3].opcode, 0x03);
    CHECK_EQ(command[3].address, slot + region_offset(region));
    CHECK_EQ(command[3].bytes_out, uint64_t(region_length(region)));
  }
}

TEST_CASE(region_reload_good) {
  Bench bench;
  const auto image_a = make_image(0x0101, 121);
  const auto image_b = make_image(0x0202, 122);
  boot_good(bench, image_a, image_b);

  for (int region : {5, 0, 17}) {
    const std::size_t writes_before   = bench.writes.size();
    const std::size_t commands_before = bench.flash().commands().size();
    bench.request_reload(0, region);
    bench.step();
    REQUIRE(bench.wait_idle());
    check_writes(bench.writes, writes_before, region_writes(image_a, 0, region), "region");
    check_reload_commands(bench, commands_before, brn::kImageAAddress, region, 1);
  }
  CHECK(bench.reload_results == std::vector<bool>({true, true, true}));
  CHECK(bench.swap_clears.empty());
  check_last_record(bench, 0, brn::kSourceA, 0x0101, true, false);
  check_spi_timing(bench, 1, false);
}

// Regions 18 to 25 reread and rewrite their eight anomaly rows, 192 bytes from the
// anomaly section, against region table words 18 to 25.
TEST_CASE(region_reload_anomaly) {
  Bench bench;
  const auto image_a = make_image(0x0101, 125);
  const auto image_b = make_image(0x0202, 126);
  boot_good(bench, image_a, image_b);

  for (int region : {18, 25, 21}) {
    const std::size_t writes_before   = bench.writes.size();
    const std::size_t commands_before = bench.flash().commands().size();
    bench.request_reload(0, region);
    bench.step();
    REQUIRE(bench.wait_idle());
    REQUIRE(bench.writes.size() == writes_before + 48);
    check_writes(bench.writes, writes_before, region_writes(image_a, 0, region), "anomaly region");
    const int first_row = 8 * (region - 18);
    CHECK_EQ(bench.writes[writes_before].addr, first_row << 5);
    CHECK_EQ(bench.writes[writes_before + 47].addr, (first_row + 7) << 5 | 5);
    check_reload_commands(bench, commands_before, brn::kImageAAddress, region, 1);
    const auto& commands = bench.flash().commands();
    CHECK_EQ(commands[commands_before + 1].address, brn::kImageAAddress + 11984 + 4 * region);
    CHECK_EQ(commands[commands_before + 3].address, brn::kImageAAddress + 10448 + 192 * (region - 18));
  }
  CHECK(bench.reload_results == std::vector<bool>({true, true, true}));
  check_last_record(bench, 0, brn::kSourceA, 0x0101, true, false);
  check_spi_timing(bench, 1, false);
}

// A wrong anomaly row in the flash fails both attempts of region 25, the bank is marked
// bad and B is staged.
TEST_CASE(region_reload_anomaly_bad) {
  Bench bench;
  const auto image_a = make_image(0x0101, 127);
  const auto image_b = make_image(0x0202, 128);
  boot_good(bench, image_a, image_b);

  bench.flash().memory()[brn::kImageAAddress + region_offset(25) + 191] ^= 0x80;
  const std::size_t commands_before = bench.flash().commands().size();
  bench.logs.clear();
  bench.request_reload(0, 25);
  bench.step();
  REQUIRE(bench.run_until([&] { return !bench.reload_results.empty(); }, 400000));
  CHECK(bench.reload_results == std::vector<bool>({false}));
  check_last_record(bench, 0, brn::kSourceA, 0x0101, true, true);
  check_reload_commands(bench, commands_before, brn::kImageAAddress, 25, 2);
  REQUIRE(bench.wait_idle());
  check_last_record(bench, 1, brn::kSourceB, 0x0202, true, false);
  check_log(bench.logs, {{kLogImageBad, bad_arg(brn::kSourceA, 4)}, {kLogBootGood, good_arg(brn::kSourceB, 0x0202)}});
}

// A region number above 25 names no region, so the request reads nothing and fails as
// for a bank without a flash copy, and B is staged.
TEST_CASE(region_reload_unknown_region) {
  Bench bench;
  const auto image_a = make_image(0x0101, 129);
  const auto image_b = make_image(0x0202, 130);
  boot_good(bench, image_a, image_b);

  const std::size_t commands_before = bench.flash().commands().size();
  const std::size_t writes_before   = bench.writes.size();
  bench.logs.clear();
  bench.request_reload(0, 26);
  bench.step();
  REQUIRE(bench.run_until([&] { return !bench.reload_results.empty(); }, 1000));
  CHECK(bench.reload_results == std::vector<bool>({false}));
  check_last_record(bench, 0, brn::kSourceA, 0x0101, true, true);
  CHECK_EQ(bench.flash().commands().size(), commands_before);
  CHECK_EQ(bench.writes.size(), writes_before);
  REQUIRE(bench.wait_idle());
  check_writes(bench.writes, writes_before, image_writes(image_b, 1), "image B into bank 1");
  check_last_record(bench, 1, brn::kSourceB, 0x0202, true, false);
  check_log(bench.logs, {{kLogBootGood, good_arg(brn::kSourceB, 0x0202)}});
}

TEST_CASE(region_reload_retry) {
  Bench bench;
  const auto image_a = make_image(0x0101, 131);
  const auto image_b = make_image(0x0202, 132);
  boot_good(bench, image_a, image_b);

  // One byte of region 9 reads wrong until the first region read has ended.
  const uint32_t address = brn::kImageAAddress + region_offset(9) + 100;
  bench.flash().memory()[address] ^= 0x04;
  const std::size_t writes_before   = bench.writes.size();
  const std::size_t commands_before = bench.flash().commands().size();
  bench.request_reload(0, 9);
  bench.step();
  REQUIRE(bench.run_until([&] { return bench.flash().commands().size() >= commands_before + 4 &&
                                       bench.flash().commands().back().end_tick != 0; }, 200000));
  bench.flash().memory()[address] ^= 0x04;
  REQUIRE(bench.wait_idle());

  check_reload_commands(bench, commands_before, brn::kImageAAddress, 9, 2);
  const auto want = region_writes(image_a, 0, 9);
  REQUIRE(bench.writes.size() == writes_before + 2 * want.size());
  check_writes(bench.writes, writes_before + want.size(), want, "region 9 retry");
  CHECK(bench.reload_results == std::vector<bool>({true}));
  check_last_record(bench, 0, brn::kSourceA, 0x0101, true, false);
  CHECK(bench.swap_clears.empty());
}

TEST_CASE(region_reload_bad_stages_b) {
  Bench bench;
  const auto image_a = make_image(0x0101, 141);
  const auto image_b = make_image(0x0202, 142);
  boot_good(bench, image_a, image_b);

  bench.flash().memory()[brn::kImageAAddress + region_offset(2) + 7] ^= 0x20;
  const std::size_t commands_before = bench.flash().commands().size();
  bench.logs.clear();
  bench.request_reload(0, 2);
  bench.step();
  REQUIRE(bench.run_until([&] { return !bench.reload_results.empty(); }, 400000));
  CHECK(bench.reload_results == std::vector<bool>({false}));
  check_last_record(bench, 0, brn::kSourceA, 0x0101, true, true);
  check_reload_commands(bench, commands_before, brn::kImageAAddress, 2, 2);

  // B is staged into the shadow bank.
  const std::size_t writes_before = bench.writes.size();
  REQUIRE(bench.wait_idle());
  CHECK_EQ(bench.swap_clears.size(), std::size_t{1});
  CHECK_EQ(bench.swap_sets.size(), std::size_t{1});
  check_writes(bench.writes, writes_before, image_writes(image_b, 1), "image B into bank 1");
  check_last_record(bench, 1, brn::kSourceB, 0x0202, true, false);
  CHECK_EQ(bench.flash().commands()[commands_before + 9].address, brn::kImageBAddress);
  check_log(bench.logs, {{kLogImageBad, bad_arg(brn::kSourceA, 4)}, {kLogBootGood, good_arg(brn::kSourceB, 0x0202)}});
  CHECK(bench.sys_pending);

  // A second failure while that staged image waits stages nothing more.
  bench.flash().memory()[brn::kImageAAddress + region_offset(4) + 3] ^= 0x01;
  bench.request_reload(0, 4);
  bench.step();
  REQUIRE(bench.wait_idle());
  CHECK(bench.reload_results == std::vector<bool>({false, false}));
  CHECK_EQ(bench.swap_clears.size(), std::size_t{1});
  CHECK(bench.sys_pending);
}

TEST_CASE(region_reload_safe_bank_fails) {
  Bench bench;
  load_flash(bench, make_image(1, 151, {brn::Corruption::kMagic, 0}), make_image(2, 152, {brn::Corruption::kMagic, 0}));
  bench.reset();
  REQUIRE(bench.wait_boot());
  const std::size_t commands_before = bench.flash().commands().size();
  bench.request_reload(0, 1);
  bench.step();
  REQUIRE(bench.run_until([&] { return !bench.reload_results.empty(); }, 1000));
  CHECK(bench.reload_results == std::vector<bool>({false}));
  check_last_record(bench, 0, brn::kSourceSafe, 0, false, true);
  // The stage of B then fails as well and nothing is swapped.
  REQUIRE(bench.wait_idle());
  CHECK_EQ(bench.flash().commands()[commands_before].opcode, 0x05);
  CHECK(bench.swap_sets.empty());
}

TEST_CASE(region_reload_flash_timeout) {
  Bench bench;
  const auto image_a = make_image(0x0101, 171);
  const auto image_b = make_image(0x0202, 172);
  boot_good(bench, image_a, image_b);

  // The flash stays busy from here on, so both attempts and the stage of B time out.
  bench.dut().flash_timeout = 1;
  bench.flash().set_busy_until(~uint64_t{0});
  const std::size_t writes_before   = bench.writes.size();
  const std::size_t commands_before = bench.flash().commands().size();
  bench.logs.clear();
  bench.request_reload(0, 6);
  bench.step();
  REQUIRE(bench.run_until([&] { return !bench.reload_results.empty(); }, 400000));
  CHECK(bench.reload_results == std::vector<bool>({false}));
  check_last_record(bench, 0, brn::kSourceA, 0x0101, true, true);

  // Each attempt gives up 65,536 ticks after its first poll.
  const auto timeouts = bench.logs_with(kLogTimeout);
  REQUIRE(timeouts.size() == 2);
  REQUIRE(bench.flash().commands().size() > commands_before);
  const uint64_t first_poll = bench.flash().commands()[commands_before].start_tick;
  CHECK_GE(timeouts[0].tick - first_poll, uint64_t{65536});
  CHECK_LE(timeouts[0].tick - first_poll, uint64_t{65536 + 400});
  CHECK_GE(timeouts[1].tick - timeouts[0].tick, uint64_t{65536});
  CHECK_LE(timeouts[1].tick - timeouts[0].tick, uint64_t{65536 + 400});

  // B alone is staged into bank 1 and times out as well, so nothing is swapped.
  REQUIRE(bench.wait_idle());
  check_log(bench.logs, {{kLogTimeout, 0},
                         {kLogTimeout, 0},
                         {kLogImageBad, bad_arg(brn::kSourceA, 5)},
                         {kLogTimeout, 0},
                         {kLogImageBad, bad_arg(brn::kSourceB, 5)}});
  CHECK(bench.reload_results == std::vector<bool>({false}));
  CHECK_EQ(bench.swap_clears.size(), std::size_t{1});
  CHECK(bench.swap_sets.empty());
  check_last_record(bench, 1, brn::kSourceNone, 0, false, false);
  CHECK_EQ(bench.dut().boot_status, boot_status(0, 5, false));
  CHECK_EQ(bench.writes.size(), writes_before);
  for (std::size_t index = commands_before; index < bench.flash().commands().size(); ++index) {
    CHECK_EQ(bench.flash().commands()[index].opcode, 0x05);
  }
  CHECK_EQ(bench.log_drops, uint64_t{0});
  check_spi_timing(bench, 1, false);
}

// ---- Illegal state ---------------------------------------------------------------------------

// The state registers are triplicated, so an illegal state needs all three copies.
void plant_jobs_state(Bench& bench, int value) {
  auto* root = bench.dut().rootp;
  root->brn_cfg__DOT__u_jobs__DOT__u_state__DOT__copy_a_reg = value;
  root->brn_cfg__DOT__u_jobs__DOT__u_state__DOT__copy_b_reg = value;
  root->brn_cfg__DOT__u_jobs__DOT__u_state__DOT__copy_c_reg = value;
}

TEST_CASE(illegal_state_recovers) {
  Bench bench;
  const auto image_a = make_image(0x0101, 161);
  const auto image_b = make_image(0x0202, 162);
  load_flash(bench, image_a, image_b);
  bench.reset();
  REQUIRE(bench.run_until([&] { return bench.writes.size() > 300; }, 2000000));

  // An upset in the engine state during boot restarts the boot.
  plant_jobs_state(bench, 0xF);
  const std::size_t writes_before = bench.writes.size();
  bench.step();
  REQUIRE(bench.wait_boot());
  const auto recovers = bench.logs_with(kLogFsmRecover);
  REQUIRE(recovers.size() == 1);
  CHECK_EQ(recovers[0].arg, uint32_t(kLogUnitCfg));
  std::size_t start = writes_before;
  while (start < bench.writes.size() && !(bench.writes[start] == image_writes(image_a, 0)[0])) ++start;
  check_writes(bench.writes, start, image_writes(image_a, 0), "image A after recovery");
  CHECK_EQ(bench.dut().boot_status, boot_status(1, 0, false));
  CHECK(bench.flash().errors().size() <= 1);  // chip select may rise inside a byte

  // An illegal state in all three copies of the byte engine, and one in the parser, while
  // idle. The byte engine state is the top field of its triplicated register.
  auto* root = bench.dut().rootp;
  root->brn_cfg__DOT__u_spi__DOT__u_engine__DOT__copy_a_reg |= 7u << 29;
  root->brn_cfg__DOT__u_spi__DOT__u_engine__DOT__copy_b_reg |= 7u << 29;
  root->brn_cfg__DOT__u_spi__DOT__u_engine__DOT__copy_c_reg |= 7u << 29;
  bench.run(10);
  // The parser state is bits 125:123 of its triplicated register
  for (auto* copy : {&root->brn_cfg__DOT__u_parse__DOT__u_parse_state__DOT__copy_a_reg,
                     &root->brn_cfg__DOT__u_parse__DOT__u_parse_state__DOT__copy_b_reg,
                     &root->brn_cfg__DOT__u_parse__DOT__u_parse_state__DOT__copy_c_reg}) {
    (*copy)[3] = ((*copy)[3] & ~(7u << 27)) | (6u << 27);
  }
  bench.step();
  REQUIRE(bench.wait_idle());
  CHECK_EQ(bench.logs_with(kLogFsmRecover).size(), std::size_t{3});
  CHECK(bench.dut().spi_cs_n);
  CHECK(!bench.dut().cfg_busy);
}

// Section code 7, planted in all three parser copies while the anomaly rows are written,
// is illegal. The engine recovers and the boot starts again from image A.
TEST_CASE(illegal_parser_section_recovers) {
  Bench bench;
  const auto image_a = make_image(0x0101, 165);
  const auto image_b = make_image(0x0202, 166);
  load_flash(bench, image_a, image_b);
  bench.reset();
  const std::size_t network_end = kParamWritten + 18 * brn::kNetRows;
  REQUIRE(bench.run_until([&] { return bench.writes.size() > network_end + 100; }, 2000000));
  REQUIRE(bench.writes.back().table == kTableAnomaly);

  // The section is bits 122:120 of the parser register
  auto* root = bench.dut().rootp;
  for (auto* copy : {&root->brn_cfg__DOT__u_parse__DOT__u_parse_state__DOT__copy_a_reg,
                     &root->brn_cfg__DOT__u_parse__DOT__u_parse_state__DOT__copy_b_reg,
                     &root->brn_cfg__DOT__u_parse__DOT__u_parse_state__DOT__copy_c_reg}) {
    (*copy)[3] = ((*copy)[3] & ~(7u << 24)) | (7u << 24);
  }
  const std::size_t writes_before = bench.writes.size();
  REQUIRE(bench.wait_boot());
  CHECK_EQ(bench.logs_with(kLogFsmRecover).size(), std::size_t{1});
  const auto want = image_writes(image_a, 0);
  std::size_t start = writes_before;
  while (start < bench.writes.size() && !(bench.writes[start] == want[0])) ++start;
  REQUIRE(start < bench.writes.size());
  CHECK_EQ(bench.writes.size() - start, want.size());
  check_writes(bench.writes, start, want, "image A after recovery");
  CHECK_EQ(bench.dut().boot_status, boot_status(1, 0, false));
  check_last_record(bench, 0, brn::kSourceA, 0x0101, true, false);
}

// Upsets in single copies of the byte engine and of the parser during the boot read
// change nothing: every command keeps its bytes and every table word is written as if
// undisturbed.
TEST_CASE(control_upsets_during_boot) {
  Bench bench;
  const auto image_a = make_image(0x3456, 171);
  const auto image_b = make_image(0x789A, 172);
  load_flash(bench, image_a, image_b);
  bench.reset();
  auto* root = bench.dut().rootp;
  std::mt19937 rng(173);
  uint64_t ticks = 0;
  int flips = 0;
  REQUIRE(bench.run_until(
      [&] {
        if (++ticks % 29 == 0) {
          const uint32_t mask = 1u << (rng() % 32);
          const int copy = static_cast<int>(rng() % 3);
          if (copy == 0) root->brn_cfg__DOT__u_spi__DOT__u_engine__DOT__copy_a_reg ^= mask;
          if (copy == 1) root->brn_cfg__DOT__u_spi__DOT__u_engine__DOT__copy_b_reg ^= mask;
          if (copy == 2) root->brn_cfg__DOT__u_spi__DOT__u_engine__DOT__copy_c_reg ^= mask;
          const int bit = static_cast<int>(rng() % 126);
          auto& parse = copy == 0   ? root->brn_cfg__DOT__u_parse__DOT__u_parse_state__DOT__copy_b_reg
                        : copy == 1 ? root->brn_cfg__DOT__u_parse__DOT__u_parse_state__DOT__copy_c_reg
                                    : root->brn_cfg__DOT__u_parse__DOT__u_parse_state__DOT__copy_a_reg;
          parse[bit / 32] ^= 1u << (bit % 32);
          ++flips;
        }
        return (bench.dut().boot_status >> 9 & 1) && !bench.dut().cfg_busy && !bench.dut().busy;
      },
      8000000));
  CHECK_GT(flips, 1000);
  check_writes(bench.writes, 0, image_writes(image_a, 0), "image A");
  CHECK_EQ(bench.dut().boot_status, boot_status(1, 0, false));
  check_log(bench.logs, {{kLogBootGood, good_arg(brn::kSourceA, 0x3456)}});
  CHECK(bench.flash().errors().empty());
  check_spi_timing(bench, 1, false);
}

// ---- Upsets while the gate is closed ---------------------------------------------------

template <typename T>
bool bit_of(const T& value, int bit) {
  return (static_cast<uint64_t>(value) >> bit) & 1u;
}

template <std::size_t N>
bool bit_of(const VlWide<N>& value, int bit) {
  return (value[bit / 32] >> (bit % 32)) & 1u;
}

template <typename T>
void flip(T& value, int bit) {
  value = static_cast<T>(value ^ (uint64_t{1} << bit));
}

template <std::size_t N>
void flip(VlWide<N>& value, int bit) {
  value[bit / 32] ^= 1u << (bit % 32);
}

// The three copies of one triplicated register of the engine.
struct Triplicated {
  std::string                            name;
  int                                    width = 0;
  std::function<bool(int copy, int bit)> get;
  std::function<void(int copy, int bit)> upset;

  bool agree(int bit) const { return get(0, bit) == get(1, bit) && get(1, bit) == get(2, bit); }
};

template <typename T>
Triplicated triplicated(const char* name, int width, T& copy_a, T& copy_b, T& copy_c) {
  T* copies[3] = {&copy_a, &copy_b, &copy_c};
  Triplicated entry;
  entry.name  = name;
  entry.width = width;
  entry.get   = [=](int copy, int bit) { return bit_of(*copies[copy], bit); };
  entry.upset = [=](int copy, int bit) { flip(*copies[copy], bit); };
  return entry;
}

#define BRN_TRIPLICATED(path, width)                                                \
  triplicated(#path, width, root->brn_cfg__DOT__##path##__DOT__copy_a_reg,         \
              root->brn_cfg__DOT__##path##__DOT__copy_b_reg,                       \
              root->brn_cfg__DOT__##path##__DOT__copy_c_reg)

// Every triplicated register of the engine, with its width in the RTL.
std::vector<Triplicated> engine_registers(Bench& bench) {
  auto* root = bench.dut().rootp;
  return {
      BRN_TRIPLICATED(u_spi__DOT__u_engine, 32),
      BRN_TRIPLICATED(u_seq__DOT__u_control, 57),
      BRN_TRIPLICATED(u_parse__DOT__u_parse_state, 126),
      BRN_TRIPLICATED(u_jobs__DOT__u_state, 4),
      BRN_TRIPLICATED(u_jobs__DOT__u_persist, 12),
      BRN_TRIPLICATED(u_reload__DOT__u_state, 4),
      BRN_TRIPLICATED(u_reload__DOT__u_request, 7),
      BRN_TRIPLICATED(u_reload__DOT__u_result, 2),
      BRN_TRIPLICATED(u_upload__DOT__u_keep, 56),
      BRN_TRIPLICATED(u_upload__DOT__u_state, 3),
      BRN_TRIPLICATED(u_upload__DOT__u_step, 24),
      BRN_TRIPLICATED(u_banks__DOT__u_records, 40),
      BRN_TRIPLICATED(u_banks__DOT__u_track, 6),
  };
}

#undef BRN_TRIPLICATED

// One copy of a bit is upset while the engine is idle and its clock gated, the engine
// stays idle for kIdleSpan ticks, and then a second copy of the same bit is upset. The
// first copy must have been repaired meanwhile, so the vote keeps the right value, the
// pins stay idle, and a region reload and a stage afterwards run as if undisturbed.
// Each register is hit three times, once in each pair of copies.
TEST_CASE(upsets_repaired_while_gated) {
  constexpr uint64_t kIdleSpan = 4096;
  Bench bench;
  const auto image_a = make_image(0x0101, 181);
  const auto image_b = make_image(0x0202, 182);
  boot_good(bench, image_a, image_b);
  bench.gate_clock = true;
  bench.run(200);
  const uint32_t boot_value = boot_status(1, 0, false);
  REQUIRE(bench.dut().boot_status == boot_value);

  auto registers = engine_registers(bench);
  std::vector<std::vector<bool>> before;
  for (const Triplicated& entry : registers) {
    std::vector<bool> bits(static_cast<std::size_t>(entry.width));
    for (int bit = 0; bit < entry.width; ++bit) {
      if (!entry.agree(bit)) FAIL_CHECK(entry.name << " bit " << bit << " differs before any upset");
      bits[bit] = entry.get(0, bit);
    }
    before.push_back(bits);
  }

  // The engine's outputs while idle, from the port table and the boot above
  const std::size_t writes   = bench.writes.size();
  const std::size_t records  = bench.records.size();
  const std::size_t logs     = bench.logs.size();
  const std::size_t commands = bench.flash().commands().size();
  int idle_errors = 0;
  auto check_idle = [&](const char* when, const Triplicated& entry, int bit) {
    const Vbrn_cfg& d = bench.dut();
    const bool idle = d.spi_cs_n && !d.spi_sclk && !d.spi_mosi && !d.busy && !d.cfg_busy && !d.cfg_wr_valid &&
                      !d.rec_wr_valid && !d.activate_valid && !d.swap_set_valid && !d.swap_clear_valid &&
                      !d.m_log_valid && !d.log_drop_pulse && !d.boot_done_pulse && !d.reload_done_valid &&
                      !d.upload_busy && !d.upload_done_pulse && d.upload_status == 0 && d.flash_crc == 0 &&
                      d.boot_status == boot_value && d.reload_req_ready && d.pb_req_ready;
    if (!idle && idle_errors++ < 4) {
      FAIL_CHECK("outputs leave idle after " << when << " upset of " << entry.name << " bit " << bit);
    }
  };

  std::mt19937 rng(183);
  int upsets = 0;
  for (int pair = 0; pair < 3; ++pair) {
    const int first  = pair;
    const int second = (pair + 1) % 3;
    for (std::size_t index = 0; index < registers.size(); ++index) {
      const Triplicated& entry = registers[index];
      const int bit = static_cast<int>(rng() % static_cast<uint32_t>(entry.width));
      const uint64_t gated_before = bench.gated_ticks;

      entry.upset(first, bit);
      CHECK(!entry.agree(bit));
      for (uint64_t tick = 0; tick < kIdleSpan; ++tick) {
        bench.step();
        check_idle("one", entry, bit);
      }
      if (bench.gated_ticks != gated_before + kIdleSpan) {
        FAIL_CHECK("the gate opened " << kIdleSpan - (bench.gated_ticks - gated_before) << " times after an upset of "
                                      << entry.name << " bit " << bit);
      }
      if (!entry.agree(bit)) FAIL_CHECK(entry.name << " bit " << bit << " not repaired while the gate was closed");

      entry.upset(second, bit);
      for (int tick = 0; tick < 64; ++tick) {
        bench.step();
        check_idle("a second", entry, bit);
      }
      upsets += 2;

      for (std::size_t other = 0; other < registers.size(); ++other) {
        int wrong = 0;
        for (int check = 0; check < registers[other].width; ++check) {
          wrong += !registers[other].agree(check) || registers[other].get(0, check) != before[other][check];
        }
        if (wrong) {
          FAIL_CHECK(wrong << " bits of " << registers[other].name << " wrong after two upsets of " << entry.name
                           << " bit " << bit);
        }
      }
    }
  }
  std::printf("  %d upsets in %zu registers, %llu gated ticks\n", upsets, registers.size(),
              static_cast<unsigned long long>(bench.gated_ticks));
  CHECK_EQ(upsets, static_cast<int>(6 * registers.size()));
  CHECK_EQ(idle_errors, 0);
  CHECK_EQ(bench.writes.size(), writes);
  CHECK_EQ(bench.records.size(), records);
  CHECK_EQ(bench.logs.size(), logs);
  CHECK_EQ(bench.flash().commands().size(), commands);

  // A region reload and a stage afterwards behave as without upsets.
  const std::size_t reload_commands = bench.flash().commands().size();
  bench.request_reload(0, 3);
  bench.step();
  REQUIRE(bench.wait_idle());
  check_writes(bench.writes, writes, region_writes(image_a, 0, 3), "region 3");
  check_reload_commands(bench, reload_commands, brn::kImageAAddress, 3, 1);
  CHECK(bench.reload_results == std::vector<bool>({true}));

  const auto image_a2 = make_image(0x0111, 184);
  bench.flash().load(brn::kImageAAddress, image_a2);
  const std::size_t stage_writes = bench.writes.size();
  bench.logs.clear();
  bench.request_reboot();
  bench.step();
  REQUIRE(bench.wait_idle());
  check_writes(bench.writes, stage_writes, image_writes(image_a2, 1), "image A2 into bank 1");
  check_last_record(bench, 1, brn::kSourceA, 0x0111, true, false);
  check_log(bench.logs, {{kLogBootGood, good_arg(brn::kSourceA, 0x0111)}});
  CHECK_EQ(bench.dut().boot_status, boot_status(1, 0, false));
  CHECK_EQ(bench.swap_sets.size(), std::size_t{1});
  check_spi_timing(bench, 1, false);
  CHECK_EQ(bench.log_drops, uint64_t{0});
}

}  // namespace

int main(int argc, char** argv) { return brn::run(argc, argv); }
