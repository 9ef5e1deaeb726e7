// ============================================================================
// tb_upload.cpp : top-level cases of uploads, staging and the swap
// ============================================================================

#include <cstdio>
#include <functional>
#include <string>

#include "brn_probe.h"
#include "brn_upload.h"

using namespace brn;

namespace {

constexpr uint64_t kSpacing      = 24000;  // ticks between driven PPS edges
constexpr uint16_t kNewVersion   = 0x0A55;
constexpr uint64_t kEraseTicks   = 40000;  // flash busy time of a sector erase
constexpr uint64_t kProgramTicks = 4000;   // flash busy time of a page program in a full upload
constexpr uint64_t kOffBound     = 132;    // first over-threshold strobe to rail_en low
constexpr double   kRailBase     = 600.0;
constexpr double   kLatchExtra   = 800.0;

uint32_t stage_boot_status(int result_a, uint32_t boot_status) {
  return (boot_status & (reg::kBootSafe | reg::kBootDone)) | uint32_t(result_a & 7);
}

// Headers name the old image up to the swap boundary and the new one from it on.
void check_image_names(TopEnv& env, uint64_t swap_tick, const Image& old_image, uint16_t new_version) {
  int before = 0;
  int after  = 0;
  for (const HistogramPacket& hist : env.histograms(env.epoch())) {
    const uint64_t start = env.epoch().bench_tick(hist.start_tick, env.now());
    CHECK_EQ(hist.source, int(kSourceA));
    if (start < swap_tick) {
      ++before;
      CHECK_EQ(hist.version, old_image.version);
    } else {
      ++after;
      CHECK_EQ(hist.version, new_version);
      if (start == swap_tick) note_check();
    }
  }
  CHECK_GE(before, 1);
  CHECK_GE(after, 1);
}

// Tick of the first expected second tick at or after a tick, plus one: the boundary.
uint64_t next_boundary(const Epoch& epoch, uint64_t from) {
  for (uint64_t tick : epoch.second_ticks) {
    if (tick >= from) return tick + 1;
  }
  return ~uint64_t{0};
}

void check_upload_log(TopEnv& env, const Uploader& uploader) {
  const auto entries = log_entries(env.epoch());
  const auto done    = arguments_of(entries, reg::kLogUploadDone);
  CHECK_EQ(done.size(), uploader.done_entries().size());
  for (std::size_t index = 0; index < std::min(done.size(), uploader.done_entries().size()); ++index) {
    CHECK_EQ(done[index], uploader.done_entries()[index]);
  }
}

// A full upload of a new image A with the given corrupted page (or none), then STAGE.
// Returns the tick at which the stage was seen finished.
struct UploadRun {
  uint64_t staged_tick = 0;
  uint32_t status      = 0;
};

UploadRun upload_and_stage(Bench& bench, Uploader& uploader, const Image& next, int corrupt_page) {
  TopEnv& env = bench.env();
  UploadRun run;
  const std::vector<uint8_t> bytes = build_image(next);

  // The fastest SCLK halves the flash transfers. The REBOOT cases test the dividers.
  CHECK(env.write_ok(reg::kSpiDiv, 0));
  REQUIRE(uploader.upload(bytes, corrupt_page));
  const int pages = static_cast<int>(model::image_pages(bytes).size());
  const auto crc  = uploader.flash_crc(0, pages);
  REQUIRE(crc.has_value());
  CHECK_EQ(*crc, uploader.model().crc(0, pages));
  std::vector<uint8_t> padded;
  for (const auto& page : model::image_pages(bytes)) padded.insert(padded.end(), page.begin(), page.end());
  const uint32_t intended = crc32_bytes(padded.data(), padded.size());
  if (corrupt_page < 0) {
    CHECK_EQ(*crc, intended);
  } else {
    CHECK_NE(*crc, intended);
  }
  check_flash_contents(env, uploader.model());

  // Erase and program leave bank 0, loaded from A, without its intact flag.
  CHECK_EQ(env.read(reg::kBank0Record), model::bank_record(kSourceA, false, false, bench.image_a().version));

  const ParsedImage parsed = uploader.model().stage();
  const uint32_t before    = env.read(reg::kBootStatus);
  CHECK(env.write_ok(reg::kIrqStatus, reg::kIrqBootDone));
  CHECK(!(env.read(reg::kIrqStatus) & reg::kIrqBootDone));
  const auto status = uploader.run(reg::kCmdStage, reg::kUploadStage, 0, parsed.result);
  REQUIRE(status.has_value());
  run.staged_tick = env.now();
  run.status      = *status;
  CHECK_EQ(env.read(reg::kBootStatus), stage_boot_status(parsed.result, before));
  CHECK(env.read(reg::kIrqStatus) & reg::kIrqBootDone);
  return run;
}

}  // namespace

// ---- Full upload under traffic ----------------------------------------------------------

TEST_CASE(upload_during_traffic_200k) {
  BenchOptions options;
  options.rate   = 200000;
  options.budget = 120000000;
  Bench bench(options);
  TopEnv& env = bench.env();
  env.flash().set_erase_ticks(kEraseTicks);
  env.flash().set_program_ticks(kProgramTicks);
  const Image next = default_image(kNewVersion, rng(), options.lanes);
  env.set_model_image(bench.image_a(), &next);
  bench.reset_and_configure();
  REQUIRE(bench.boot());
  env.epoch().image_slots[uint32_t(kSourceA) << 16 | kNewVersion] = 1;
  bench.periods(1, kSpacing, 8000);

  Uploader uploader(env);
  const UploadRun run = upload_and_stage(bench, uploader, next, -1);
  CHECK_EQ(run.status, reg::upload_status(reg::kUploadStage, false, reg::kResultGood, 0));
  CHECK(env.read(reg::kStatus) & reg::kStatusSwapPending);
  CHECK_EQ(env.read(reg::kBank1Record), model::bank_record(kSourceA, true, false, kNewVersion));

  bench.periods(3, kSpacing);
  const uint64_t swap_tick = next_boundary(env.epoch(), run.staged_tick);
  const uint32_t status    = env.read(reg::kStatus);
  CHECK(status & reg::kStatusBank);
  CHECK(!(status & reg::kStatusSwapPending));
  check_image_names(env, swap_tick, bench.image_a(), kNewVersion);
  CHECK_GE(bench.compare(), 4);

  const auto entries = log_entries(env.epoch());
  const auto good    = arguments_of(entries, reg::kLogBootGood);
  REQUIRE(good.size() == 2u);
  CHECK_EQ(good[1], uint32_t(kSourceA) | uint32_t(kNewVersion) << 8);
  check_upload_log(env, uploader);
  check_flash_writes(env);
  bench.summary("upload_during_traffic_200k");
  env.check_clean();
}

// ---- Corrupted page ----------------------------------------------------------------------

BENCH_CASE(upload_corrupt_page, BenchOptions{.rate = 50000, .budget = 120000000}) {
  TopEnv& env = bench.env();
  env.flash().set_erase_ticks(kEraseTicks);
  env.flash().set_program_ticks(kProgramTicks);
  const Image next = default_image(kNewVersion, rng(), bench.options().lanes);
  bench.periods(1, kSpacing, 8000);

  Uploader uploader(env);
  const UploadRun run = upload_and_stage(bench, uploader, next, 20);
  CHECK(env.write_ok(reg::kIrqEnable, reg::kIrqUploadDone));
  env.run(4);
  CHECK(env.outputs().irq);
  CHECK(env.write_ok(reg::kIrqEnable, 0));
  const ParsedImage parsed = uploader.model().stage();
  CHECK_EQ(int(parsed.result), int(kBootBadCrc));
  CHECK_EQ(run.status, reg::upload_status(reg::kUploadStage, false, reg::kResultBadCrc, 0));
  CHECK(!(env.read(reg::kStatus) & reg::kStatusSwapPending));
  CHECK_EQ(env.read(reg::kBank1Record), 0u);

  bench.periods(3, kSpacing);
  const uint32_t status = env.read(reg::kStatus);
  CHECK(!(status & reg::kStatusBank));
  CHECK(!(status & reg::kStatusSwapPending));
  for (const HistogramPacket& hist : env.histograms(env.epoch())) {
    CHECK_EQ(hist.source, int(kSourceA));
    CHECK_EQ(hist.version, bench.image_a().version);
  }
  CHECK_GE(bench.compare(), 4);

  const auto entries = log_entries(env.epoch());
  const auto bad     = arguments_of(entries, reg::kLogImageBad);
  REQUIRE(bad.size() == 1u);
  CHECK_EQ(bad[0], uint32_t(kSourceA) | uint32_t(kBootBadCrc) << 2);
  CHECK_EQ(arguments_of(entries, reg::kLogBootGood).size(), 1u);
  check_upload_log(env, uploader);
  check_flash_writes(env);
  env.check_clean();
}

// ---- Latch-up across the swap of an uploaded image ------------------------------------------

TEST_CASE(upload_latchup_during_swap) {
  constexpr int kRail = 1;
  BenchOptions options;
  options.rate   = 20000;
  options.budget = 120000000;
  Bench bench(options);
  TopEnv& env = bench.env();
  env.flash().set_erase_ticks(kEraseTicks);
  env.flash().set_program_ticks(kProgramTicks);
  const Image next = default_image(kNewVersion, rng(), options.lanes);
  env.set_model_image(bench.image_a(), &next);
  bench.reset_and_configure();
  for (int rail = 0; rail < 4; ++rail) CHECK(env.write_ok(reg::kRailOnStep0 + 4 * rail, uint32_t(kRailBase)));
  CHECK(env.write_ok(reg::kRailHoldoff, 1));
  CHECK(env.write_ok(reg::kRailEn, 0xF));
  REQUIRE(bench.boot());
  env.epoch().image_slots[uint32_t(kSourceA) << 16 | kNewVersion] = 1;
  bench.periods(1, kSpacing, 8000);

  Uploader uploader(env);
  const UploadRun run = upload_and_stage(bench, uploader, next, -1);
  CHECK_EQ(run.status, reg::upload_status(reg::kUploadStage, false, reg::kResultGood, 0));
  REQUIRE(env.read(reg::kStatus) & reg::kStatusSwapPending);
  CHECK_EQ(env.read(reg::kRailStatus), 0x3333u);

  // The first over-threshold strobe lands in the 64 ticks before the boundary tick and
  // the third after it.
  const uint64_t pps      = env.now() + 20000;
  const uint64_t boundary = pps + 4;
  env.pps_at(pps);
  const int index = env.sense().inject_latchup(kRail, boundary - 66, kLatchExtra);
  REQUIRE(env.run_until([&] { return env.sense().latchup(index).done; }, boundary + 2000 - env.now()));
  const Latchup& latchup = env.sense().latchup(index);
  CHECK_LT(latchup.first_over, boundary);
  CHECK_GE(latchup.first_over + 128, boundary);
  CHECK_LE(latchup.rail_off - latchup.first_over, kOffBound);
  std::printf("  rail %d off %llu ticks after the first over-threshold strobe\n", kRail,
              static_cast<unsigned long long>(latchup.rail_off - latchup.first_over));

  env.run(8);
  const uint32_t status = env.read(reg::kStatus);
  CHECK(status & reg::kStatusBank);
  CHECK(!(status & reg::kStatusSwapPending));
  const uint64_t end = env.now() + 150000;
  while (env.now() < end && env.read(reg::kRailStatus) != 0x3333u) env.run(2048);
  CHECK_EQ(env.read(reg::kRailStatus), 0x3333u);
  bench.periods(2, kSpacing);
  check_image_names(env, boundary, bench.image_a(), kNewVersion);
  CHECK_GE(bench.compare(), 3);

  const auto entries = log_entries(env.epoch());
  CHECK_EQ(arguments_of(entries, 0x20).size(), 1u);
  CHECK_EQ(arguments_of(entries, 0x22).size(), 0u);
  check_upload_log(env, uploader);
  check_flash_writes(env);
  env.check_clean();
}

// ---- Reset during a write sequence ------------------------------------------------------------

namespace {

// Reset while the part is busy with the erase or program just sent, then a boot that
// must poll until the part is idle and fall back to B.
void reset_during_write(Bench& bench, bool program) {
  TopEnv& env = bench.env();
  env.flash().set_erase_ticks(kEraseTicks);
  bench.periods(1, kSpacing, 8000);

  Uploader uploader(env);
  const Image next = default_image(kNewVersion, rng(), bench.options().lanes);
  const auto pages = model::image_pages(build_image(next));
  if (program) {
    REQUIRE(uploader.erase(0));
    REQUIRE(uploader.fill(pages[0]));
    uploader.model().program(0, pages[0]);
  } else {
    uploader.model().erase(0);
  }

  // Wait until the write command has left the pins and the part is busy.
  const uint8_t opcode = program ? 0x02 : 0x20;
  const std::size_t first = env.flash().commands().size();
  CHECK_EQ(int(uploader.command(program ? reg::kCmdProgram : reg::kCmdErase, 0)), int(kRespOkay));
  const bool busy = env.run_until(
      [&] {
        const auto& commands = env.flash().commands();
        for (std::size_t index = first; index < commands.size(); ++index) {
          if (commands[index].opcode == opcode && commands[index].end_tick != 0) return env.flash().busy(env.now());
        }
        return false;
      },
      200000);
  REQUIRE(busy);
  env.run(500);
  REQUIRE(env.flash().busy(env.now()));

  // The engine polls the busy part; reset between two polls so that no byte is cut.
  REQUIRE(env.run_until([&] { return !env.outputs().cs_n; }, 4000));
  REQUIRE(env.run_until([&] { return env.outputs().cs_n; }, 4000));
  REQUIRE(env.flash().busy(env.now()));
  const std::size_t boot_first = env.flash().commands().size();

  std::vector<uint8_t> expected_flash = env.flash().memory();
  std::copy(uploader.model().slot_a().begin(), uploader.model().slot_a().end(), expected_flash.begin() + kImageAAddress);
  bench.set_prediction(model::predict_boot(expected_flash, false, false));
  CHECK_EQ(int(bench.prediction().source), int(kSourceB));
  CHECK(uploader.model().stage().result != kBootGood);
  CHECK_EQ(int(bench.prediction().result_a), int(uploader.model().stage().result));
  bench.reset_and_configure();
  REQUIRE(bench.boot());
  bench.check_boot_registers();
  check_flash_contents(env, uploader.model());

  bool busy_seen = false;
  uint64_t first_read = 0;
  for (std::size_t index = boot_first; index < env.flash().commands().size(); ++index) {
    const FlashCommand& command = env.flash().commands()[index];
    busy_seen = busy_seen || command.busy_seen;
    if (command.opcode == 0x03 && first_read == 0) first_read = command.start_tick;
    CHECK(command.opcode == 0x03 || command.opcode == 0x05);
  }
  CHECK(busy_seen);
  CHECK_GT(first_read, 0u);
  CHECK(!env.flash().busy(first_read));

  bench.periods(2, kSpacing);
  for (const HistogramPacket& hist : env.histograms(env.epoch())) {
    CHECK_EQ(hist.source, int(kSourceB));
    CHECK_EQ(hist.version, bench.image_b().version);
  }
  CHECK_GE(bench.compare(), 2);
  CHECK_EQ(env.read(reg::kUploadStatus), 0u);
  check_flash_writes(env);
  env.check_clean();
}

}  // namespace

BENCH_CASE(upload_reset_during_erase, BenchOptions{.rate = 20000, .budget = 60000000}) {
  reset_during_write(bench, false);
}

BENCH_CASE(upload_reset_during_program, BenchOptions{.rate = 20000, .budget = 60000000}) {
  reset_during_write(bench, true);
}

// ---- Page buffer -------------------------------------------------------------------------------

TEST_CASE(upload_page_buffer_first_tick) {
  BenchOptions options;
  options.rate = 0;
  Bench bench(options);
  TopEnv& env = bench.env();
  env.reset();
  const uint64_t origin = env.epoch().origin;

  // Both channels presented in the first tick after reset.
  const int read  = env.axil().read(reg::kPageBuffer + 4 * 5, true);
  const int write = env.axil().write(reg::kPageBuffer + 4 * 9, 0xC0FFEE09u, 0xF, true);
  env.run_until([&] { return env.axil().idle(); }, 5000);
  const AxilResult& read_result  = env.axil().result(read);
  const AxilResult& write_result = env.axil().result(write);
  REQUIRE(read_result.done && write_result.done);
  CHECK_EQ(read_result.offer_tick, origin);
  CHECK_EQ(write_result.offer_tick, origin);
  CHECK_LE(read_result.accept_tick, origin + kInitTicks + 2);
  CHECK_LE(write_result.accept_tick, origin + kInitTicks + 2);
  CHECK_EQ(int(read_result.resp), int(kRespOkay));
  CHECK_EQ(int(write_result.resp), int(kRespOkay));
  CHECK_EQ(read_result.data, 0u);

  Uploader uploader(env);
  const auto words = uploader.read_buffer();
  for (int word = 0; word < reg::kPageWords; ++word) CHECK_EQ(words[word], word == 9 ? 0xC0FFEE09u : 0u);

  // A strobe other than 4'hF is refused and changes nothing.
  CHECK_EQ(int(env.write(reg::kPageBuffer + 4 * 9, 0x12345678u, 0x3)), int(kRespSlverr));
  CHECK_EQ(env.read(reg::kPageBuffer + 4 * 9), 0xC0FFEE09u);
  CHECK_EQ(env.read(reg::kUploadStatus), 0u);
  CHECK_EQ(env.read(reg::kFlashCrc), 0u);
  env.check_clean();
}

// While a PROGRAM runs, a buffer write is refused at once and a read is served, so the
// bus never waits for the flash and the page goes out as it was at acceptance.
BENCH_CASE(upload_buffer_write_during_program, BenchOptions{.rate = 0, .budget = 30000000}, false) {
  constexpr uint64_t kZeroPassTicks = 64;
  TopEnv& env = bench.env();
  env.flash().set_erase_ticks(kEraseTicks);

  Uploader uploader(env);
  REQUIRE(uploader.erase(4));
  std::vector<uint8_t> page(256);
  for (int index = 0; index < 256; ++index) page[index] = static_cast<uint8_t>(index * 7 + 3);
  REQUIRE(uploader.fill(page));
  uploader.model().program(64, page);
  const uint32_t first_word = load_le32(page.data());
  const uint32_t last_word  = load_le32(page.data() + 252);

  // Write offered right behind the command
  const int command = env.axil().write(reg::kCommand, uint32_t(reg::kCmdProgram) | 64u << 16, 0xF, true);
  const int late    = env.axil().write(reg::kPageBuffer, 0xA5A5A5A5u, 0xF, true);
  REQUIRE(env.run_until([&] { return env.axil().idle(); }, 5000));
  const AxilResult& refused = env.axil().result(late);
  CHECK_EQ(int(env.axil().result(command).resp), int(kRespOkay));
  CHECK_EQ(int(refused.resp), int(kRespSlverr));
  CHECK_LE(refused.done_tick - refused.accept_tick, kZeroPassTicks);
  std::printf("  buffer write answered %llu ticks after its handshake\n",
              static_cast<unsigned long long>(refused.done_tick - refused.accept_tick));

  // Later accesses while the program runs
  CHECK_EQ(env.read(reg::kUploadStatus), reg::upload_status(reg::kUploadProgram, true, reg::kResultRunning, 64));
  CHECK_EQ(int(env.write(reg::kPageBuffer + 4 * 63, 0x5A5A5A5Au)), int(kRespSlverr));
  for (const auto& [word, value] : {std::pair<int, uint32_t>{0, first_word}, {63, last_word}}) {
    const int read = env.axil().read(reg::kPageBuffer + 4 * word, true);
    REQUIRE(env.run_until([&] { return env.axil().done(read); }, 5000));
    const AxilResult& result = env.axil().result(read);
    CHECK_EQ(int(result.resp), int(kRespOkay));
    CHECK_EQ(result.data, value);
    CHECK_LE(result.done_tick - result.accept_tick, kZeroPassTicks);
  }
  CHECK(env.read(reg::kUploadStatus) & reg::kUploadBusyBit);

  const auto status = uploader.wait_done();
  REQUIRE(status.has_value());
  CHECK_EQ(*status, reg::upload_status(reg::kUploadProgram, false, reg::kResultGood, 64));
  CHECK_EQ(env.read(reg::kPageBuffer), first_word);
  CHECK_EQ(env.read(reg::kPageBuffer + 4 * 63), last_word);
  CHECK_EQ(int(env.write(reg::kPageBuffer, 0xA5A5A5A5u)), int(kRespOkay));
  CHECK_EQ(env.read(reg::kPageBuffer), 0xA5A5A5A5u);
  check_flash_contents(env, uploader.model());
  check_flash_writes(env);
  env.check_clean();
}

// ---- Refusals ------------------------------------------------------------------------------------

TEST_CASE(upload_refusals) {
  BenchOptions options;
  options.rate   = 0;
  options.budget = 60000000;
  Bench bench(options);
  TopEnv& env = bench.env();
  env.flash().set_erase_ticks(kEraseTicks);
  bench.reset_and_configure();
  Uploader uploader(env);

  // During the boot
  CHECK(env.read(reg::kStatus) & reg::kStatusCfgBusy);
  CHECK_EQ(int(uploader.command(reg::kCmdErase, 3)), int(kRespSlverr));
  CHECK_EQ(int(uploader.command(reg::kCmdStage, 0)), int(kRespSlverr));
  CHECK_EQ(env.read(reg::kUploadStatus), 0u);
  REQUIRE(bench.boot(false));
  CHECK(env.write_ok(reg::kSpiDiv, 0));
  const std::size_t after_boot = env.flash().commands().size();

  // Values out of range
  CHECK_EQ(int(uploader.command(reg::kCmdErase, 16)), int(kRespSlverr));
  CHECK_EQ(int(uploader.command(reg::kCmdProgram, 256)), int(kRespSlverr));
  CHECK_EQ(int(uploader.command(reg::kCmdStage, 1)), int(kRespSlverr));
  CHECK_EQ(int(uploader.command(reg::kCmdFlashCrc, 200 | 56 << 8)), int(kRespSlverr));
  CHECK_EQ(int(uploader.command(0x24, 0)), int(kRespSlverr));
  CHECK_EQ(env.read(reg::kUploadStatus), 0u);
  CHECK_EQ(env.flash().commands().size(), after_boot);
  CHECK_EQ(env.read(reg::kBank0Record), model::bank_record(kSourceA, true, false, bench.image_a().version));

  // During an erase: every command and REBOOT refused, the erase runs on.
  CHECK_EQ(int(uploader.command(reg::kCmdErase, 15)), int(kRespOkay));
  uploader.model().erase(15);
  env.run(2000);
  CHECK(env.read(reg::kStatus) & reg::kStatusCfgBusy);
  for (uint8_t opcode : {reg::kCmdErase, reg::kCmdProgram, reg::kCmdStage, reg::kCmdFlashCrc, reg::kCmdReboot}) {
    CHECK_EQ(int(uploader.command(opcode, 0)), int(kRespSlverr));
  }
  CHECK_EQ(env.read(reg::kUploadStatus), reg::upload_status(reg::kUploadErase, true, reg::kResultRunning, 15));
  auto status = uploader.wait_done();
  REQUIRE(status.has_value());
  CHECK_EQ(*status, reg::upload_status(reg::kUploadErase, false, reg::kResultGood, 15));

  // During a program
  REQUIRE(uploader.fill(std::vector<uint8_t>(256, 0x5A)));
  CHECK_EQ(int(uploader.command(reg::kCmdProgram, 255)), int(kRespOkay));
  uploader.model().program(255, std::vector<uint8_t>(256, 0x5A));
  env.run(300);
  CHECK_EQ(int(uploader.command(reg::kCmdErase, 1)), int(kRespSlverr));
  CHECK_EQ(int(uploader.command(reg::kCmdReboot, 0)), int(kRespSlverr));
  status = uploader.wait_done();
  REQUIRE(status.has_value());
  CHECK_EQ(*status, reg::upload_status(reg::kUploadProgram, false, reg::kResultGood, 255));

  // During a CRC read
  CHECK_EQ(int(uploader.command(reg::kCmdFlashCrc, 0 | 39 << 8)), int(kRespOkay));
  env.run(300);
  CHECK_EQ(int(uploader.command(reg::kCmdStage, 0)), int(kRespSlverr));
  status = uploader.wait_done();
  REQUIRE(status.has_value());
  CHECK_EQ(*status, reg::upload_status(reg::kUploadCrc, false, reg::kResultGood, 39 << 8));
  CHECK_EQ(env.read(reg::kFlashCrc), uploader.model().crc(0, 40));

  // During a REBOOT stage
  CHECK_EQ(int(env.write(reg::kCommand, reg::kCmdReboot)), int(kRespOkay));
  env.run(300);
  CHECK_EQ(int(uploader.command(reg::kCmdProgram, 3)), int(kRespSlverr));
  CHECK_EQ(int(uploader.command(reg::kCmdStage, 0)), int(kRespSlverr));
  CHECK_EQ(env.read(reg::kUploadStatus), reg::upload_status(reg::kUploadCrc, false, reg::kResultGood, 39 << 8));

  // A only lost its erased last sector, which holds no image byte, so the REBOOT stage
  // still finds A good.
  const uint64_t end = env.now() + 2000000;
  while (env.now() < end && (env.read(reg::kStatus) & reg::kStatusCfgBusy)) env.run(4096);
  CHECK(!(env.read(reg::kStatus) & reg::kStatusCfgBusy));
  CHECK(env.read(reg::kStatus) & reg::kStatusSwapPending);
  check_flash_contents(env, uploader.model());
  check_flash_writes(env);
  env.check_clean();
}

// ---- A second stage while a swap is pending -------------------------------------------------

TEST_CASE(upload_stage_while_swap_pending) {
  BenchOptions options;
  options.rate   = 20000;
  options.budget = 80000000;
  Bench bench(options);
  TopEnv& env = bench.env();
  const Image next = default_image(kNewVersion, rng(), options.lanes);
  env.set_model_image(bench.image_a(), &next);
  bench.reset_and_configure();
  REQUIRE(bench.boot());
  env.epoch().image_slots[uint32_t(kSourceA) << 16 | kNewVersion] = 1;
  bench.periods(1, kSpacing, 8000);

  // A written straight into the part, as an upload would leave it.
  env.flash().load(kImageAAddress, build_image(next));
  CHECK(env.write_ok(reg::kSpiDiv, 0));
  Uploader uploader(env);
  REQUIRE(uploader.run(reg::kCmdStage, reg::kUploadStage, 0).has_value());
  REQUIRE(env.read(reg::kStatus) & reg::kStatusSwapPending);

  // The second stage clears the pending swap at its start and sets it again at its end.
  CHECK_EQ(int(uploader.command(reg::kCmdStage, 0)), int(kRespOkay));
  env.run(2000);
  CHECK(!(env.read(reg::kStatus) & reg::kStatusSwapPending));
  CHECK_EQ(env.read(reg::kBank1Record), 0u);
  const auto status = uploader.wait_done();
  REQUIRE(status.has_value());
  CHECK_EQ(*status, reg::upload_status(reg::kUploadStage, false, reg::kResultGood, 0));
  CHECK(env.read(reg::kStatus) & reg::kStatusSwapPending);
  CHECK_EQ(env.read(reg::kBank1Record), model::bank_record(kSourceA, true, false, kNewVersion));
  const uint64_t staged = env.now();

  // A stage right after the swap waits for bank 0, still used by the period that just
  // ended; meanwhile every other command is refused.
  const uint64_t pps = env.now() + 2000;
  env.pps_at(pps);
  env.run(pps + 40 - env.now());
  CHECK(env.read(reg::kStatus) & reg::kStatusBank);
  CHECK_EQ(int(uploader.command(reg::kCmdStage, 0)), int(kRespOkay));
  env.run(100);
  CHECK(env.read(reg::kStatus) & reg::kStatusCfgBusy);
  CHECK_EQ(int(uploader.command(reg::kCmdProgram, 7)), int(kRespSlverr));
  CHECK_EQ(int(env.write(reg::kCommand, reg::kCmdReboot)), int(kRespSlverr));
  CHECK_EQ(env.read(reg::kUploadStatus), reg::upload_status(reg::kUploadStage, true, reg::kResultRunning, 0));
  const auto third = uploader.wait_done();
  REQUIRE(third.has_value());
  CHECK_EQ(*third, reg::upload_status(reg::kUploadStage, false, reg::kResultGood, 0));
  CHECK_EQ(env.read(reg::kBank0Record), model::bank_record(kSourceA, true, false, kNewVersion));

  bench.periods(2, kSpacing);
  check_image_names(env, next_boundary(env.epoch(), staged), bench.image_a(), kNewVersion);
  CHECK_GE(bench.compare(), 3);
  CHECK_EQ(arguments_of(log_entries(env.epoch()), reg::kLogBootGood).size(), 4u);
  env.check_clean();
}

// ---- Meetings in one tick, found through public signals ---------------------------------------

namespace {

struct PulseWatch {
  Probe                 probe;
  std::vector<vpiHandle> signals;
  std::vector<std::vector<uint64_t>> ticks;

  bool attach(TopEnv& env, const std::vector<std::string>& names) {
    for (const std::string& name : names) {
      vpiHandle handle = probe.handle("brn_top." + name);
      if (!handle) {
        FAIL_CHECK("no public signal brn_top." << name);
        return false;
      }
      signals.push_back(handle);
    }
    ticks.resize(signals.size());
    env.add_hook([this](uint64_t tick) {
      for (std::size_t index = 0; index < signals.size(); ++index) {
        if (probe.get(signals[index])) ticks[index].push_back(tick);
      }
    });
    return true;
  }

  std::optional<uint64_t> first_after(std::size_t index, uint64_t tick) const {
    for (uint64_t seen : ticks[index]) {
      if (seen >= tick) return seen;
    }
    return std::nullopt;
  }
};

}  // namespace

// The scheduled boundary is decided in the tick of swap_set_valid: the new period must
// run on the staged bank.
TEST_CASE(upload_boundary_at_stage_end) {
  BenchOptions options;
  options.rate   = 0;
  options.budget = 60000000;
  Bench bench(options);
  TopEnv& env = bench.env();
  const Image next = default_image(kNewVersion, rng(), options.lanes);
  bench.reset_and_configure();
  PulseWatch watch;
  REQUIRE(watch.attach(env, {"upl_cmd_valid", "swap_set_valid", "second_tick"}));
  REQUIRE(bench.boot(false));
  bench.periods(1, kSpacing, 8000);
  env.flash().load(kImageAAddress, build_image(next));
  Uploader uploader(env);

  // Offset of the watched second_tick from the tick pps_at gives for it
  REQUIRE(!env.epoch().second_ticks.empty());
  const uint64_t driven_second = env.epoch().second_ticks.back();
  const auto seen_second       = watch.first_after(2, driven_second - 8);
  REQUIRE(seen_second);
  const int64_t second_offset = int64_t(*seen_second) - int64_t(driven_second);

  // Last image byte of every read of A
  std::vector<uint64_t> last_byte;
  std::function<void(uint64_t)> at_last_byte;
  std::size_t marked = 0;
  env.add_hook([&](uint64_t tick) {
    const auto& commands = env.flash().commands();
    if (commands.empty() || commands.size() == marked) return;
    const FlashCommand& command = commands.back();
    if (command.opcode != 0x03 || command.address != kImageAAddress) return;
    if (command.bytes_out + 1 < uint64_t(kImageBytes)) return;
    marked = commands.size();
    last_byte.push_back(tick);
    if (at_last_byte) at_last_byte(tick);
  });

  // The stage time depends on waits for the table write bus, so the swap_set_valid tick
  // is predicted from the start of the last image byte, after which nothing waits.
  const uint64_t first = env.now();
  REQUIRE(uploader.run(reg::kCmdStage, reg::kUploadStage, 0).has_value());
  const auto set = watch.first_after(1, first);
  REQUIRE(set && !last_byte.empty() && last_byte.back() > first);
  const uint64_t tail = *set - last_byte.back();
  std::printf("  last image byte to swap_set_valid: %llu ticks\n", static_cast<unsigned long long>(tail));
  REQUIRE(int64_t(tail) > second_offset + 8);

  // The second stage of the same image gets its second tick in that tick.
  uint64_t planned = 0;
  at_last_byte = [&](uint64_t tick) {
    planned = tick + tail;
    env.pps_at(planned - second_offset - 3);
    at_last_byte = nullptr;
  };
  const uint64_t second_start = env.now();
  const auto status = uploader.run(reg::kCmdStage, reg::kUploadStage, 0);
  REQUIRE(status.has_value());
  REQUIRE(planned != 0);
  const auto second_set = watch.first_after(1, second_start);
  const auto second     = watch.first_after(2, planned - 8);
  REQUIRE(second_set && second);
  std::printf("  second stage: swap_set_valid at %llu, second_tick at %llu, planned %llu\n",
              static_cast<unsigned long long>(*second_set), static_cast<unsigned long long>(*second),
              static_cast<unsigned long long>(planned));
  CHECK_EQ(*second_set, planned);
  CHECK_EQ(*second_set, *second);

  const uint64_t boundary = env.epoch().second_ticks.back() + 1;
  env.run(8000);
  const uint32_t after = env.read(reg::kStatus);
  CHECK(after & reg::kStatusBank);
  CHECK(!(after & reg::kStatusSwapPending));
  bench.periods(2, kSpacing);
  const auto hists = env.histograms(env.epoch());
  REQUIRE(hists.size() >= 3u);
  check_image_names(env, boundary, bench.image_a(), kNewVersion);
  env.check_clean();
}

// A STAGE accepted in the tick of a watchdog reboot_req runs first; the REBOOT stages A
// once more afterwards.
TEST_CASE(upload_stage_and_reboot_same_tick) {
  BenchOptions options;
  options.rate   = 0;
  options.budget = 80000000;
  Bench bench(options);
  TopEnv& env = bench.env();
  const Image next = default_image(kNewVersion, rng(), options.lanes);
  bench.reset_and_configure();
  PulseWatch watch;
  REQUIRE(watch.attach(env, {"upl_cmd_valid", "reboot_req", "second_tick"}));
  REQUIRE(bench.boot(false));
  env.flash().load(kImageAAddress, build_image(next));
  Uploader uploader(env);

  // Watchdog of one second: the second tick e of the next PPS edge expires it and
  // reboot_req is high in e + 1. A COMMAND write executes in the tick after its
  // handshake and its upload command leaves a tick later, so the STAGE is offered
  // to an idle bus in e - 1.
  CHECK(env.write_ok(reg::kWdogLimit, 1));
  CHECK(env.write_ok(reg::kCtrl, reg::kCtrlLogEn | reg::kCtrlWdogEn));
  const uint64_t pps    = env.now() + 10000;
  const uint64_t expiry = pps + 3;
  env.pps_at(pps);
  env.run(expiry - 1 - env.now());
  const int command = env.axil().write(reg::kCommand, uint32_t(reg::kCmdStage), 0xF, true);
  REQUIRE(env.run_until([&] { return env.axil().done(command); }, 2000));
  CHECK_EQ(env.axil().result(command).accept_tick, expiry - 1);
  CHECK_EQ(int(env.axil().result(command).resp), int(kRespOkay));
  CHECK(env.write_ok(reg::kCtrl, reg::kCtrlLogEn));
  const auto reboot = watch.first_after(1, expiry - 8);
  const auto stage  = watch.first_after(0, expiry - 8);
  const auto second = watch.first_after(2, expiry - 8);
  auto shown = [](const std::optional<uint64_t>& tick) { return tick ? static_cast<long long>(*tick) : -1LL; };
  std::printf("  expiry tick %llu: watched second_tick %lld, reboot_req %lld, upl_cmd_valid %lld\n",
              static_cast<unsigned long long>(expiry), shown(second), shown(reboot), shown(stage));
  REQUIRE(reboot && stage);
  CHECK_EQ(*reboot, *stage);

  const uint64_t end = env.now() + 3000000;
  while (env.now() < end && (env.read(reg::kStatus) & reg::kStatusCfgBusy)) env.run(4096);
  REQUIRE(!(env.read(reg::kStatus) & reg::kStatusCfgBusy));
  CHECK_EQ(env.read(reg::kUploadStatus), reg::upload_status(reg::kUploadStage, false, reg::kResultGood, 0));
  CHECK(env.read(reg::kStatus) & reg::kStatusSwapPending);
  CHECK_EQ(env.read(reg::kBank1Record), model::bank_record(kSourceA, true, false, kNewVersion));

  // Two full reads of A after the meeting, the stage's and the REBOOT's.
  int reads = 0;
  for (const FlashCommand& flash_command : env.flash().commands()) {
    if (flash_command.opcode == 0x03 && flash_command.start_tick > expiry) {
      ++reads;
      CHECK_EQ(flash_command.address, kImageAAddress);
      CHECK_GE(flash_command.bytes_out, uint64_t(kImageBytes));
    }
  }
  CHECK_EQ(reads, 2);
  env.run(40000);
  const auto entries = log_entries(env.epoch());
  CHECK_EQ(arguments_of(entries, reg::kLogWatchdog).size(), 1u);
  CHECK_EQ(arguments_of(entries, reg::kLogBootGood).size(), 3u);
  env.check_clean();
}

// ---- Measurement ----------------------------------------------------------------------------------

// Stage of a full image at the reset value of SPI_DIV, from the execution tick of the
// command to the interrupt.
TEST_CASE(measure_stage_time) {
  BenchOptions options;
  options.rate   = 0;
  options.budget = 20000000;
  Bench bench(options);
  TopEnv& env = bench.env();
  bench.reset_and_configure();
  REQUIRE(bench.boot(false));
  CHECK_EQ(env.read(reg::kSpiDiv), 1u);
  CHECK(env.write_ok(reg::kIrqEnable, reg::kIrqUploadDone));
  const int command = env.axil().write(reg::kCommand, uint32_t(reg::kCmdStage), 0xF, true);
  REQUIRE(env.run_until([&] { return env.axil().done(command); }, 2000));
  const uint64_t executed = env.axil().result(command).accept_tick + 1;
  REQUIRE(env.run_until([&] { return env.outputs().irq; }, 1000000));
  const uint64_t ticks = env.now() - executed;
  std::printf("TARGET stage_time: %llu ticks (%.2f ms) for a %d-byte image at SPI_DIV 1\n",
              static_cast<unsigned long long>(ticks), ticks / 64000.0, kImageBytes);
  CHECK_EQ(env.read(reg::kUploadStatus), reg::upload_status(reg::kUploadStage, false, reg::kResultGood, 0));
  CHECK_GT(ticks, uint64_t(kImageBytes) * 16);
  env.check_clean();
}

int main(int argc, char** argv) { return brn::run(argc, argv); }
