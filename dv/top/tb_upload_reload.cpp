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

int main(int argc, char** argv) { return brn::run(argc, argv); }
