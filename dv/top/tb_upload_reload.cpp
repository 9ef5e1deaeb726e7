// ============================================================================
// tb_upload_reload.cpp : region reload meeting a stage at the top
// ============================================================================

#include <cstdio>
#include <optional>
#include <string>

#include "brn_scrub_bench.h"
#include "brn_upload.h"

using namespace brn;

namespace {

constexpr uint64_t kSpacing = 24000;

struct Handshake {
  std::optional<uint64_t> requested;
  std::optional<uint64_t> taken;
  std::optional<uint64_t> done;
  bool                    done_ok = false;
};

}  // namespace

// A double upset in a network row of the bank in force, found by the scrub while a STAGE
// loads the shadow bank: the reload request waits until the load has ended, then the
// region is read again from A and the row repaired. The stage still sets the swap.
TEST_CASE(upload_reload_during_stage) {
  Probe probe;
  REQUIRE(load_public_names(probe, "build/top/tb_scrub/names.txt"));
  BenchOptions options;
  options.rate   = 0;
  options.budget = 60000000;
  Bench bench(options);
  TopEnv& env = bench.env();
  bench.reset_and_configure();
  REQUIRE(bench.boot(false));
  CHECK(env.write_ok(reg::kScrubPeriod, 1));
  bench.periods(1, kSpacing, 8000);

  WordMap map(probe);
  MemoryWord row = map.word(model::kMemNetwork, 10, "network bank 0 row 10");
  REQUIRE(resolve(probe, row));

  // Reload handshake on the engine ports
  const char* const ports[] = {"reload_req_valid", "reload_req_ready", "reload_done_valid", "reload_done_ok"};
  std::vector<vpiHandle> handles;
  for (const char* port : ports) {
    const std::string name = find_name(probe, std::string("\\.u_cfg\\.") + port + "$");
    handles.push_back(name.empty() ? nullptr : probe.handle(name));
    if (!handles.back()) FAIL_CHECK("no public signal for brn_cfg port " << port);
  }
  for (vpiHandle handle : handles) REQUIRE(handle != nullptr);
  Handshake reload;
  std::optional<std::size_t> stage_read;
  std::optional<uint64_t> last_byte;
  env.add_hook([&](uint64_t tick) {
    if (env.in_reset()) return;
    if (stage_read && !last_byte && env.flash().commands()[*stage_read].bytes_out >= uint64_t(kImageBytes)) {
      last_byte = tick;
    }
    const bool valid = probe.get(handles[0]);
    if (valid && !reload.requested) reload.requested = tick;
    if (valid && probe.get(handles[1]) && !reload.taken) reload.taken = tick;
    if (probe.get(handles[2]) && !reload.done) {
      reload.done    = tick;
      reload.done_ok = probe.get(handles[3]);
    }
  });

  // Stage of the same image A, upset planted once its read is under way
  Uploader uploader(env);
  const uint32_t record = env.read(reg::kBank0Record);
  const std::size_t first = env.flash().commands().size();
  auto find_stage_read = [&] {
    const auto& commands = env.flash().commands();
    for (std::size_t index = first; index < commands.size(); ++index) {
      if (commands[index].opcode == 0x03 && commands[index].address == kImageAAddress) stage_read = index;
    }
    return stage_read.has_value() && env.flash().commands()[*stage_read].bytes_out > 1000;
  };
  CHECK(env.write_ok(reg::kIrqStatus, reg::kIrqUploadDone));
  REQUIRE(int(uploader.command(reg::kCmdStage, 0)) == int(kRespOkay));
  REQUIRE(env.run_until(find_stage_read, 100000));
  CHECK(upset(probe, row, true, 3));

  // The next pass starts within 65,536 ticks and finds the row long before the load ends.
  REQUIRE(env.run_until([&] { return reload.requested.has_value(); }, 3 * model::kScrubPeriodUnit));
  const FlashCommand& read = env.flash().commands()[*stage_read];
  CHECK_EQ(read.end_tick, 0u);
  std::printf("  reload requested at %llu, %llu bytes of the stage read out\n",
              static_cast<unsigned long long>(*reload.requested), static_cast<unsigned long long>(read.bytes_out));

  // Commands are refused while the reload runs
  REQUIRE(env.run_until([&] { return reload.taken.has_value(); }, 600000));
  CHECK(!reload.done.has_value());
  CHECK_EQ(int(uploader.command(reg::kCmdErase, 3)), int(kRespSlverr));
  CHECK_EQ(int(env.write(reg::kCommand, reg::kCmdReboot)), int(kRespSlverr));
  CHECK(!reload.done.has_value());

  const auto status = uploader.wait_done();
  REQUIRE(status.has_value());
  CHECK_EQ(*status, reg::upload_status(reg::kUploadStage, false, reg::kResultGood, 0));
  REQUIRE(env.run_until([&] { return reload.done.has_value(); }, 200000));
  const FlashCommand& ended = env.flash().commands()[*stage_read];
  CHECK_GE(ended.bytes_out, uint64_t(kImageBytes));
  REQUIRE(last_byte.has_value());
  CHECK_GE(*reload.taken, *last_byte);
  CHECK(reload.done_ok);
  std::printf("  reload taken %lld ticks after the last image byte\n",
              static_cast<long long>(*reload.taken) - static_cast<long long>(*last_byte));

  // Region 2 (rows 8 to 15) and its table word, read after the stage read
  const uint32_t table_word = kRegionTableOffset + 4 * 2;
  const uint32_t region     = kNetOffset + kRegionRows * kRowBytes;
  CHECK(flash_read_of(env, *stage_read + 1, table_word, 4));
  CHECK(flash_read_of(env, *stage_read + 1, region, kRegionRows * kRowBytes));
  CHECK(env.run_until([&] { return unchanged(probe, row); }, 20000));

  env.run(2000);
  const uint32_t after = env.read(reg::kStatus);
  CHECK_EQ(after & (reg::kStatusPaused | reg::kStatusCfgBusy), 0u);
  CHECK(after & reg::kStatusSwapPending);
  CHECK_EQ(env.read(reg::kBank0Record), record);
  CHECK_EQ(env.read(reg::kBank1Record), model::bank_record(kSourceA, true, false, bench.image_a().version));

  bench.periods(2, kSpacing);
  CHECK(env.read(reg::kStatus) & reg::kStatusBank);
  for (const HistogramPacket& hist : env.histograms(env.epoch())) {
    CHECK_EQ(hist.source, int(kSourceA));
    CHECK_EQ(hist.version, bench.image_a().version);
  }
  const auto entries = log_entries(env.epoch());
  CHECK_EQ(arguments_of(entries, reg::kLogBootGood).size(), 2u);
  CHECK_EQ(arguments_of(entries, reg::kLogImageBad).size(), 0u);
  for (const FlashCommand& command : env.flash().commands()) CHECK_NE(int(command.opcode), 0x20);
  check_flash_writes(env);
  env.check_clean();
}

// ---- Reload requests meeting the engine's own work ------------------------------------------

namespace {

// Ports of the engine that the meeting cases watch, and what they saw.
struct EngineWatch {
  vpiHandle                  reload_valid = nullptr;
  vpiHandle                  reload_ready = nullptr;
  vpiHandle                  done_valid   = nullptr;
  vpiHandle                  done_ok      = nullptr;
  vpiHandle                  command      = nullptr;
  vpiHandle                  second       = nullptr;
  std::optional<uint64_t>    reload_rise;
  std::optional<uint64_t>    reload_taken;
  std::optional<uint64_t>    reload_done;
  bool                       reload_ok    = false;
  std::vector<uint64_t>      commands;
  std::vector<uint64_t>      seconds;
  bool                       previous_valid   = false;
  bool                       previous_command = false;

  bool attach(TopEnv& env, const Probe& probe) {
    const std::pair<vpiHandle*, const char*> ports[] = {
        {&reload_valid, "\\.u_cfg\\.reload_req_valid$"}, {&reload_ready, "\\.u_cfg\\.reload_req_ready$"},
        {&done_valid, "\\.u_cfg\\.reload_done_valid$"},  {&done_ok, "\\.u_cfg\\.reload_done_ok$"},
        {&command, "^brn_top\\.upl_cmd_valid$"},         {&second, "^brn_top\\.second_tick$"}};
    bool found = true;
    for (const auto& [handle, pattern] : ports) {
      const std::string name = find_name(probe, pattern);
      *handle = name.empty() ? nullptr : probe.handle(name);
      if (!*handle) {
        FAIL_CHECK("no public signal for " << pattern);
        found = false;
      }
    }
    if (!found) return false;
    env.add_hook([this, &env, &probe](uint64_t tick) {
      if (env.in_reset()) return;
      const bool valid = probe.get(reload_valid) != 0;
      if (valid && !previous_valid && !reload_rise) reload_rise = tick;
      if (valid && probe.get(reload_ready) && !reload_taken) reload_taken = tick;
      if (probe.get(done_valid) && !reload_done) {
        reload_done = tick;
        reload_ok   = probe.get(done_ok) != 0;
      }
      const bool offered = probe.get(command) != 0;
      if (offered && !previous_command) commands.push_back(tick);
      if (probe.get(second)) seconds.push_back(tick);
      previous_valid   = valid;
      previous_command = offered;
    });
    return true;
  }

  void restart() {
    reload_rise.reset();
    reload_taken.reset();
    reload_done.reset();
    reload_ok = false;
  }
};

// Index of the first flash read of the given address from command index first on.
std::optional<std::size_t> read_index(TopEnv& env, std::size_t first, uint32_t address, uint64_t bytes) {
  const auto& commands = env.flash().commands();
  for (std::size_t index = first; index < commands.size(); ++index) {
    if (commands[index].opcode == 0x03 && commands[index].address == address && commands[index].bytes_out >= bytes) {
      return index;
    }
  }
  return std::nullopt;
}

const BenchOptions kReloadOptions{.rate = 0, .budget = 60000000};
const ScrubStart   kReloadStart{.names = "build/top/tb_upload_reload/names.txt", .period = 1};

// The fastest SCLK halves the flash transfers; the REBOOT cases test the dividers.
void fastest_sclk(ScrubRun& run) { CHECK(run.env().write_ok(reg::kSpiDiv, 0)); }

// Runs to the end of a running pass, then to a number of ticks before the next start.
uint64_t before_next_pass(ScrubRun& run, uint64_t lead) {
  TopEnv& env = run.env();
  if (run.monitor.running()) next_pass_end(run);
  uint64_t pass = next_start(run);
  if (pass < env.now() + lead + 100) {
    next_pass_end(run);
    pass = next_start(run);
  }
  env.run(pass - lead - env.now());
  return pass;
}

}  // namespace

// The REBOOT stage puts image A into bank 1, and a boundary swaps it in. A STAGE issued
// right after that boundary waits for bank 0, which the closing half uses for at least
// the 4,112-tick guard. An uncorrectable CLASSIFIER word of bank 1, read by a scrub pass
// that starts about 1,000 ticks after the boundary, raises a region 0 reload inside that
// wait. The reload must be taken and read its region first, and the stage must then
// load image A into bank 0 and set the swap.
SCRUB_CASE(upload_reload_in_release_wait, kReloadOptions, kReloadStart) {
  fastest_sclk(run);
  TopEnv& env = run.env();
  WordMap map(run.probe);
  Uploader uploader(env);
  EngineWatch watch;
  REQUIRE(watch.attach(env, run.probe));
  const uint16_t version = run.bench->image_a().version;

  CHECK(env.write_ok(reg::kCommand, reg::kCmdReboot));
  REQUIRE(env.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusSwapPending) != 0; }, 2000000));
  REQUIRE(env.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusCfgBusy) == 0; }, 100000));
  const uint32_t record = env.read(reg::kBank1Record);
  CHECK_EQ(record, model::bank_record(kSourceA, true, false, version));

  // Boundary with the swap, about 1,000 ticks before the next pass start
  const uint64_t pass = before_next_pass(run, 1400);
  const std::size_t seconds_before = watch.seconds.size();
  env.pps_at(pass - 1000);
  REQUIRE(env.run_until([&] { return watch.seconds.size() > seconds_before; }, 2000));
  const uint64_t boundary = watch.seconds.back() + 1;
  env.run(4);
  MemoryWord word = map.word(model::kMemClass, 1, "CLASSIFIER bank 1");
  REQUIRE(resolve(run.probe, word));
  CHECK(upset(run.probe, word, true, 2));
  CHECK(env.read(reg::kStatus) & reg::kStatusBank);

  const std::size_t first_command = env.flash().commands().size();
  watch.restart();
  CHECK(env.write_ok(reg::kIrqStatus, reg::kIrqUploadDone));
  const std::size_t seen_commands = watch.commands.size();
  REQUIRE(int(uploader.command(reg::kCmdStage, 0)) == int(kRespOkay));
  REQUIRE(watch.commands.size() == seen_commands + 1);
  const uint64_t accepted = watch.commands.back();
  REQUIRE(env.run_until([&] { return watch.reload_done.has_value(); }, 3 * model::kScrubPeriodUnit));
  const auto status = uploader.wait_done();
  REQUIRE(status.has_value());
  REQUIRE(watch.reload_rise && watch.reload_taken);
  const uint64_t rise = *watch.reload_rise;
  std::printf("  boundary %llu, STAGE on the engine port %+lld, reload request %+lld, taken %+lld, done %+lld\n",
              static_cast<unsigned long long>(boundary), static_cast<long long>(accepted - boundary),
              static_cast<long long>(rise - boundary), static_cast<long long>(*watch.reload_taken - boundary),
              static_cast<long long>(*watch.reload_done - boundary));

  // The request came inside the release wait: after the STAGE, within the guard of the
  // closing half, and before the stage sent any flash command.
  CHECK_GT(rise, accepted);
  CHECK_LT(rise, boundary + 4112);
  const auto& commands = env.flash().commands();
  for (std::size_t index = first_command; index < commands.size(); ++index) {
    if (commands[index].start_tick <= rise) FAIL_CHECK("flash command before the reload request at tick " << commands[index].start_tick);
  }

  // Reload first, then the stage
  const auto table_read  = read_index(env, first_command, kImageAAddress + kRegionTableOffset, 4);
  const auto region_read = read_index(env, first_command, kImageAAddress + kParamOffset, 4 * kParamWords);
  const auto image_read  = read_index(env, first_command, kImageAAddress, kImageBytes);
  REQUIRE(table_read && region_read && image_read);
  CHECK_LT(*table_read, *region_read);
  CHECK_LT(*region_read, *image_read);
  CHECK(watch.reload_ok);
  CHECK_LT(*watch.reload_done, commands[*image_read].start_tick);
  CHECK(unchanged(run.probe, word));

  CHECK_EQ(*status, reg::upload_status(reg::kUploadStage, false, reg::kResultGood, 0));
  const uint32_t after = env.read(reg::kStatus);
  CHECK(after & reg::kStatusSwapPending);
  CHECK(after & reg::kStatusBank);
  CHECK_EQ(after & reg::kStatusPaused, 0u);
  CHECK_EQ(env.read(reg::kBank0Record), model::bank_record(kSourceA, true, false, version));
  CHECK_EQ(env.read(reg::kBank1Record), record);

  // The next boundary swaps back to bank 0
  finish(run, 2, 2);
  CHECK_EQ(env.read(reg::kStatus) & reg::kStatusBank, 0u);
  check_flash_writes(env);
}

// An uncorrectable CLASSIFIER word of the bank in force raises a region 0 reload in the
// tick a FLASH_CRC command reaches the engine. The scrub walk is quiet (no particles), so
// the command can be aimed from the scrub grant of GAIN/THERMO word 150: the first
// attempt measures the ticks from that grant to the reload request and from the offer
// to the engine port, the later ones aim with them. Both are taken, the reload reads its
// region first, and the command then runs and gives the model's CRC.
SCRUB_CASE(upload_reload_at_command_accept, kReloadOptions, kReloadStart) {
  fastest_sclk(run);
  TopEnv& env = run.env();
  WordMap map(run.probe);
  Uploader uploader(env);
  EngineWatch watch;
  REQUIRE(watch.attach(env, run.probe));
  MemoryWord word = map.word(model::kMemClass, 0, "CLASSIFIER bank 0");
  REQUIRE(resolve(run.probe, word));
  const uint32_t record = env.read(reg::kBank0Record);

  vpiHandle scrub_valid = run.probe.handle(find_name(run.probe, "\\.u_scrub\\.scrub_req_valid$"));
  vpiHandle scrub_ready = run.probe.handle(find_name(run.probe, "\\.u_scrub\\.scrub_req_ready$"));
  vpiHandle scrub_addr  = run.probe.handle(find_name(run.probe, "\\.u_scrub\\.scrub_req_addr$"));
  REQUIRE(scrub_valid && scrub_ready && scrub_addr);

  constexpr uint32_t kAnchorWord = 150;
  constexpr uint16_t kCrcValue   = 4 | 1 << 8;
  int64_t to_request = -1;  // anchor grant to the reload request
  int64_t to_port    = 4;   // offer to the command on the engine port, first guess
  std::optional<uint64_t> anchor;
  std::optional<uint64_t> offered;
  int request = -1;
  bool armed  = false;
  env.add_hook([&](uint64_t tick) {
    if (env.in_reset() || !armed) return;
    const uint64_t granted = run.probe.get(scrub_valid) & run.probe.get(scrub_ready);
    if (!anchor && ((granted >> model::kMemFeat) & 1) && run.probe.get(scrub_addr) == kAnchorWord) anchor = tick;
    const int64_t aim = to_request < 0 ? 40 : to_request;
    if (anchor && !offered && int64_t(tick) >= int64_t(*anchor) + aim - to_port) {
      offered = tick;
      request = env.axil().write(reg::kCommand, uint32_t(reg::kCmdFlashCrc) | uint32_t(kCrcValue) << 16, 0xF, true);
    }
  });

  bool met = false;
  std::size_t first_command = 0;
  for (int attempt = 0; attempt < 4 && !met; ++attempt) {
    before_next_pass(run, 3000);
    watch.restart();
    anchor.reset();
    offered.reset();
    request       = -1;
    first_command = env.flash().commands().size();
    const std::size_t seen_commands = watch.commands.size();
    CHECK(upset(run.probe, word, true, 4 + attempt));
    CHECK(env.write_ok(reg::kIrqStatus, reg::kIrqUploadDone));
    armed = true;
    REQUIRE(env.run_until([&] { return watch.reload_done.has_value() && env.axil().idle(); }, 3 * model::kScrubPeriodUnit));
    armed = false;
    REQUIRE(anchor && offered && watch.reload_rise && request >= 0);
    REQUIRE(watch.commands.size() > seen_commands);
    const uint64_t on_port = watch.commands[seen_commands];
    const uint8_t response = env.axil().result(request).resp;
    const auto status      = uploader.wait_done();
    REQUIRE(status.has_value());
    REQUIRE(env.run_until([&] { return (env.read(reg::kStatus) & (reg::kStatusPaused | reg::kStatusCfgBusy)) == 0; }, 100000));
    to_request = int64_t(*watch.reload_rise) - int64_t(*anchor);
    to_port    = int64_t(on_port) - int64_t(*offered);
    met        = on_port == *watch.reload_rise;
    std::printf("  attempt %d: reload request %lld ticks after the anchor grant, command on the port %+lld ticks from it, %s\n",
                attempt, static_cast<long long>(to_request),
                static_cast<long long>(on_port) - static_cast<long long>(*watch.reload_rise),
                response == kRespOkay ? "accepted" : "refused");
    CHECK(unchanged(run.probe, word));
    if (!met) continue;

    // Both taken in the meeting tick, the reload served first
    CHECK_EQ(int(response), int(kRespOkay));
    REQUIRE(watch.reload_taken.has_value());
    CHECK_EQ(*watch.reload_taken, on_port);
    CHECK(watch.reload_ok);
    const auto table_read  = read_index(env, first_command, kImageAAddress + kRegionTableOffset, 4);
    const auto region_read = read_index(env, first_command, kImageAAddress + kParamOffset, 4 * kParamWords);
    const auto crc_read    = read_index(env, first_command, kImageAAddress + 256 * (kCrcValue & 0xFF), 512);
    REQUIRE(table_read && region_read && crc_read);
    CHECK_LT(*table_read, *region_read);
    CHECK_LT(*region_read, *crc_read);
    CHECK_LT(*watch.reload_done, env.flash().commands()[*crc_read].start_tick);
    CHECK_EQ(*status, reg::upload_status(reg::kUploadCrc, false, reg::kResultGood, kCrcValue));
    CHECK_EQ(env.read(reg::kFlashCrc), uploader.model().crc(kCrcValue & 0xFF, (kCrcValue >> 8) + 1));
  }
  CHECK(met);
  CHECK_EQ(env.read(reg::kBank0Record), record);
  finish(run, 2, 2);
  check_flash_writes(env);
}

int main(int argc, char** argv) { return brn::run(argc, argv); }
