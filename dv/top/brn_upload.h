// ============================================================================
// brn_upload.h : upload commands and flash checks for top-level cases
// ============================================================================

#ifndef BRN_UPLOAD_H
#define BRN_UPLOAD_H

#include <optional>
#include <vector>

#include "brn_bench.h"
#include "brn_model_tlm.h"
#include "brn_tb_regs_tlm.h"

namespace brn {

// Drives the upload commands through the register port and keeps the model of slot A
// and the UPLOAD_DONE entries the log must carry.
class Uploader {
 public:
  explicit Uploader(TopEnv& env) : env_(env), model_(env.flash().memory()) {}

  model::UploadModel& model() { return model_; }
  const std::vector<uint32_t>& done_entries() const { return done_entries_; }

  bool fill(const std::vector<uint8_t>& page) {
    bool good = true;
    for (int word = 0; word < reg::kPageWords; ++word) {
      const uint32_t value = load_le32(page.data() + 4 * word);
      good = env_.write(reg::kPageBuffer + 4 * word, value) == kRespOkay && good;
    }
    CHECK(good);
    return good;
  }

  std::vector<uint32_t> read_buffer() {
    std::vector<uint32_t> words;
    for (int word = 0; word < reg::kPageWords; ++word) {
      uint8_t response = 0xFF;
      words.push_back(env_.read(reg::kPageBuffer + 4 * word, &response));
      CHECK_EQ(int(response), int(kRespOkay));
    }
    return words;
  }

  uint8_t command(uint8_t opcode, uint16_t value) {
    return env_.write(reg::kCommand, uint32_t(opcode) | uint32_t(value) << 16);
  }

  // Polls UPLOAD_STATUS until BUSY clears.
  std::optional<uint32_t> wait_done(uint64_t limit = 4000000, uint64_t poll = 1024) {
    const uint64_t end = env_.now() + limit;
    while (env_.now() < end) {
      const uint32_t status = env_.read(reg::kUploadStatus);
      if (!(status & reg::kUploadBusyBit)) return status;
      env_.run(poll);
    }
    FAIL_CHECK("upload command still busy after " << limit << " ticks");
    return std::nullopt;
  }

  // One accepted command to its end, with the register and interrupt checks.
  std::optional<uint32_t> run(uint8_t opcode, int command_code, uint16_t value, int result = reg::kResultGood) {
    CHECK(env_.write_ok(reg::kIrqStatus, reg::kIrqUploadDone));
    const uint8_t response = command(opcode, value);
    CHECK_EQ(int(response), int(kRespOkay));
    if (response != kRespOkay) return std::nullopt;
    const uint32_t running = env_.read(reg::kUploadStatus);
    if (running & reg::kUploadBusyBit) {
      CHECK_EQ(running, reg::upload_status(command_code, true, reg::kResultRunning, value));
      CHECK(env_.read(reg::kStatus) & reg::kStatusUploadBusy);
    }
    const auto status = wait_done();
    if (!status) return status;
    CHECK_EQ(*status, reg::upload_status(command_code, false, result, value));
    CHECK(!(env_.read(reg::kStatus) & reg::kStatusUploadBusy));
    CHECK(env_.read(reg::kIrqStatus) & reg::kIrqUploadDone);
    if (command_code != reg::kUploadStage) done_entries_.push_back(reg::upload_done_argument(command_code, result, value));
    return status;
  }

  bool erase(int sector) {
    model_.erase(sector);
    return run(reg::kCmdErase, reg::kUploadErase, static_cast<uint16_t>(sector)).has_value();
  }

  bool program(int page, const std::vector<uint8_t>& bytes) {
    if (!fill(bytes)) return false;
    model_.program(page, bytes);
    return run(reg::kCmdProgram, reg::kUploadProgram, static_cast<uint16_t>(page)).has_value();
  }

  std::optional<uint32_t> flash_crc(int first, int count) {
    const uint16_t value = static_cast<uint16_t>(first | (count - 1) << 8);
    if (!run(reg::kCmdFlashCrc, reg::kUploadCrc, value)) return std::nullopt;
    return env_.read(reg::kFlashCrc);
  }

  // Erases the sectors the image needs and programs its pages; corrupt_page, if given,
  // gets one byte flipped on its way into the page buffer.
  bool upload(const std::vector<uint8_t>& image, int corrupt_page = -1) {
    const auto pages   = model::image_pages(image);
    const int sectors  = static_cast<int>((pages.size() * model::kPageBytes + model::kSectorBytes - 1) /
                                         model::kSectorBytes);
    for (int sector = 0; sector < sectors; ++sector) {
      if (!erase(sector)) return false;
    }
    for (std::size_t page = 0; page < pages.size(); ++page) {
      std::vector<uint8_t> bytes = pages[page];
      if (static_cast<int>(page) == corrupt_page) bytes[77] ^= 0x10;
      if (!program(static_cast<int>(page), bytes)) return false;
    }
    return true;
  }

 private:
  TopEnv&               env_;
  model::UploadModel    model_;
  std::vector<uint32_t> done_entries_;
};

// Write commands on the flash pins: every erase or program lies in slot A, follows its
// own write enable and is followed by a status poll; no 64 KiB erase is ever sent.
inline void check_flash_writes(TopEnv& env) {
  const auto& commands = env.flash().commands();
  int writes = 0;
  for (std::size_t index = 0; index < commands.size(); ++index) {
    const FlashCommand& command = commands[index];
    if (command.opcode != 0x02 && command.opcode != 0x20 && command.opcode != 0xD8) continue;
    ++writes;
    note_check();
    if (command.opcode == 0xD8) FAIL_CHECK("64 KiB erase sent at tick " << command.start_tick);
    if (command.address >= kSlotBytes) {
      FAIL_CHECK("opcode 0x" << std::hex << int(command.opcode) << " with address 0x" << command.address
                             << std::dec << " outside slot A at tick " << command.start_tick);
    }
    if (command.opcode == 0x02) {
      CHECK_EQ(command.address % model::kPageBytes, 0u);
      CHECK_EQ(command.bytes_in, uint64_t{model::kPageBytes});
    }
    if (command.opcode == 0x20) CHECK_EQ(command.address % model::kSectorBytes, 0u);
    CHECK(index > 0 && commands[index - 1].opcode == 0x06);
    if (index + 1 < commands.size()) CHECK_EQ(int(commands[index + 1].opcode), 0x05);
  }
  for (const FlashWrite& ignored : env.flash().ignored()) {
    FAIL_CHECK("the part ignored opcode 0x" << std::hex << int(ignored.opcode) << std::dec << " at tick "
                                            << ignored.tick << ": " << ignored.reason);
  }
  for (const FlashWrite& write : env.flash().writes()) CHECK_LT(write.address, kSlotBytes);
  note_check();
  if (writes == 0) std::printf("  no erase or program on the flash pins\n");
}

// Slot A as the model has it, and slot B as loaded before the upload.
inline void check_flash_contents(TopEnv& env, const model::UploadModel& model) {
  const auto& memory = env.flash().memory();
  int differing = 0;
  for (uint32_t index = 0; index < kSlotBytes; ++index) {
    differing += memory[kImageAAddress + index] != model.slot_a()[index];
    differing += memory[kImageBAddress + index] != model.slot_b()[index];
  }
  CHECK_EQ(differing, 0);
}

inline std::vector<uint32_t> arguments_of(const std::vector<LogEntry>& entries, uint8_t code) {
  std::vector<uint32_t> result;
  for (const LogEntry& entry : entries) {
    if (entry.code == code) result.push_back(entry.argument);
  }
  return result;
}

}  // namespace brn

#endif  // BRN_UPLOAD_H
