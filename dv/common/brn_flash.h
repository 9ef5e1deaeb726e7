// ============================================================================
// brn_flash.h : SPI NOR flash model, mode 0
// ============================================================================

#ifndef BRN_FLASH_H
#define BRN_FLASH_H

#include <algorithm>
#include <cstdint>
#include <string>
#include <vector>

namespace brn {

struct FlashCommand {
  uint8_t  opcode         = 0;
  uint32_t address        = 0;
  uint64_t bytes_out      = 0;  // bytes shifted out after the command and address
  uint64_t bytes_in       = 0;  // data bytes received after the address
  uint64_t start_tick     = 0;  // chip select fell
  uint64_t end_tick       = 0;  // chip select rose
  uint64_t cs_high_before = 0;  // ticks of chip select high before this command
  uint64_t min_half       = ~uint64_t{0};  // shortest SCLK high or low phase, ticks
  uint64_t max_half       = 0;
  bool     busy_seen      = false;  // a status byte with write in progress was sent
};

struct FlashWrite {
  uint8_t     opcode  = 0;
  uint32_t    address = 0;
  uint64_t    tick    = 0;  // chip select rose
  std::size_t bytes   = 0;  // data bytes of a program
  std::string reason;       // why an ignored command was ignored
};

class SpiFlash {
 public:
  static constexpr uint32_t kSize        = 1u << 20;
  static constexpr uint32_t kSectorBytes = 4096;
  static constexpr uint32_t kPageBytes   = 256;
  static constexpr uint32_t kBlockBytes  = 65536;

  SpiFlash() : memory_(kSize, 0xFF) {}

  std::vector<uint8_t>& memory() { return memory_; }
  const std::vector<uint8_t>& memory() const { return memory_; }
  void load(uint32_t address, const std::vector<uint8_t>& bytes) {
    std::copy(bytes.begin(), bytes.end(), memory_.begin() + address);
  }

  // Write in progress from now until the given tick.
  void set_busy_until(uint64_t tick) { busy_until_ = tick; }
  bool busy(uint64_t tick) const { return tick < busy_until_; }
  void set_erase_ticks(uint64_t ticks) { erase_ticks_ = ticks; }
  void set_block_erase_ticks(uint64_t ticks) { block_erase_ticks_ = ticks; }
  void set_program_ticks(uint64_t ticks) { program_ticks_ = ticks; }
  bool write_enabled() const { return write_enable_; }
  int bits_taken() const { return bit_count_; }  // of the byte in progress

  // One call per tick with the pin values of that tick; returns spi_miso for the tick.
  bool step(uint64_t tick, bool cs_n, bool sclk, bool mosi);

  const std::vector<FlashCommand>& commands() const { return commands_; }
  const std::vector<std::string>& errors() const { return errors_; }
  // Erases and programs that the part carried out, and write commands it ignored.
  const std::vector<FlashWrite>& writes() const { return writes_; }
  const std::vector<FlashWrite>& ignored() const { return ignored_; }
  void clear_log() { commands_.clear(); }

 private:
  void start_command(uint64_t tick);
  void end_command(uint64_t tick);
  void take_byte(uint8_t value);
  uint8_t next_out_byte(uint64_t tick);
  uint8_t status_byte(uint64_t tick) const {
    return static_cast<uint8_t>((busy(tick) ? 1 : 0) | (write_enable_ ? 2 : 0));
  }

  std::vector<uint8_t>      memory_;
  std::vector<FlashCommand> commands_;
  std::vector<std::string>  errors_;
  std::vector<FlashWrite>   writes_;
  std::vector<FlashWrite>   ignored_;
  uint64_t busy_until_        = 0;
  uint64_t erase_ticks_       = 200000;
  uint64_t block_erase_ticks_ = 800000;
  uint64_t program_ticks_     = 20000;
  bool     have_previous_ = false;
  bool     prev_cs_n_     = true;
  bool     prev_sclk_     = false;
  uint64_t last_edge_     = 0;
  uint64_t cs_rise_tick_  = 0;
  bool     selected_      = false;
  int      bit_count_     = 0;
  uint8_t  shift_in_      = 0;
  int      byte_count_    = 0;
  uint8_t  opcode_        = 0;
  uint32_t address_       = 0;
  bool     output_        = false;
  uint8_t  out_byte_      = 0;
  int      out_bit_       = -1;
  bool     miso_          = true;
  bool     write_enable_  = false;
  bool     busy_at_start_ = false;
  std::vector<uint8_t> program_data_;

  void ignore(uint64_t tick, const char* reason) {
    ignored_.push_back({opcode_, address_, tick, program_data_.size(), reason});
  }
};

inline bool SpiFlash::step(uint64_t tick, bool cs_n, bool sclk, bool mosi) {
  if (!have_previous_) {
    have_previous_ = true;
    prev_cs_n_     = cs_n;
    prev_sclk_     = sclk;
    cs_rise_tick_  = tick;
  }

  if (prev_cs_n_ && !cs_n) {
    if (sclk) errors_.push_back("chip select fell with SCLK high at tick " + std::to_string(tick));
    start_command(tick);
  }
  if (!prev_cs_n_ && cs_n) {
    if (sclk) errors_.push_back("chip select rose with SCLK high at tick " + std::to_string(tick));
    end_command(tick);
  }

  if (selected_ && sclk != prev_sclk_) {
    FlashCommand& command = commands_.back();
    const uint64_t half   = tick - last_edge_;
    if (last_edge_ != 0 && (bit_count_ > 0 || byte_count_ > 0)) {
      command.min_half = std::min(command.min_half, half);
      command.max_half = std::max(command.max_half, half);
    }
    last_edge_ = tick;

    if (sclk) {
      shift_in_ = static_cast<uint8_t>(shift_in_ << 1 | (mosi ? 1 : 0));
      if (++bit_count_ == 8) {
        bit_count_ = 0;
        take_byte(shift_in_);
      }
    } else if (output_) {
      if (out_bit_ < 0) {
        out_byte_ = next_out_byte(tick);
        out_bit_  = 7;
      }
      miso_ = (out_byte_ >> out_bit_) & 1;
      if (--out_bit_ < 0) command.bytes_out++;
    }
  }

  if (cs_n) miso_ = true;
  prev_cs_n_ = cs_n;
  prev_sclk_ = sclk;
  return miso_;
}

inline void SpiFlash::start_command(uint64_t tick) {
  FlashCommand command;
  command.start_tick     = tick;
  command.cs_high_before = tick - cs_rise_tick_;
  commands_.push_back(command);
  selected_   = true;
  bit_count_  = 0;
  byte_count_ = 0;
  output_     = false;
  out_bit_    = -1;
  opcode_     = 0;
  address_    = 0;
  last_edge_  = 0;
  busy_at_start_ = busy(tick);
  program_data_.clear();
}

inline void SpiFlash::end_command(uint64_t tick) {
  selected_     = false;
  cs_rise_tick_ = tick;
  if (commands_.empty()) return;
  FlashCommand& command = commands_.back();
  command.end_tick      = tick;
  const bool whole_bytes = bit_count_ == 0;
  if (!whole_bytes) errors_.push_back("chip select rose inside a byte at tick " + std::to_string(tick));
  if (byte_count_ == 0) return;

  // As a real part: a write command counts only when chip select rises on a byte
  // boundary, while the part is idle and after a write enable.
  const bool write_command = opcode_ == 0x02 || opcode_ == 0x20 || opcode_ == 0xD8;
  if (opcode_ == 0x06 || opcode_ == 0x04 || write_command) {
    if (!whole_bytes) {
      ignore(tick, "chip select rose inside a byte");
      return;
    }
    if (busy_at_start_ || busy(tick)) {
      ignore(tick, "part busy");
      return;
    }
  }

  switch (opcode_) {
    case 0x06:
      if (byte_count_ == 1) write_enable_ = true;
      break;
    case 0x04:
      if (byte_count_ == 1) write_enable_ = false;
      break;
    case 0x02: {
      if (!write_enable_) {
        ignore(tick, "no write enable");
        break;
      }
      if (byte_count_ < 5) {
        ignore(tick, "no data byte");
        break;
      }
      // Bytes past the end of the page wrap to its start and replace the ones
      // latched there; the part then programs the latch as an AND.
      std::vector<uint8_t> latch(kPageBytes, 0xFF);
      const uint32_t page = address_ % kSize & ~(kPageBytes - 1);
      for (std::size_t index = 0; index < program_data_.size(); ++index) {
        latch[(address_ + index) & (kPageBytes - 1)] = program_data_[index];
      }
      for (uint32_t offset = 0; offset < kPageBytes; ++offset) memory_[page | offset] &= latch[offset];
      writes_.push_back({opcode_, address_, tick, program_data_.size(), ""});
      busy_until_   = tick + program_ticks_;
      write_enable_ = false;
      break;
    }
    case 0x20:
    case 0xD8: {
      if (!write_enable_) {
        ignore(tick, "no write enable");
        break;
      }
      if (byte_count_ != 4) {
        ignore(tick, "wrong length");
        break;
      }
      const uint32_t size  = opcode_ == 0x20 ? kSectorBytes : kBlockBytes;
      const uint32_t first = (address_ % kSize) & ~(size - 1);
      std::fill(memory_.begin() + first, memory_.begin() + first + size, 0xFF);
      writes_.push_back({opcode_, address_, tick, 0, ""});
      busy_until_   = tick + (opcode_ == 0x20 ? erase_ticks_ : block_erase_ticks_);
      write_enable_ = false;
      break;
    }
    default:
      break;
  }
}

inline void SpiFlash::take_byte(uint8_t value) {
  FlashCommand& command = commands_.back();
  if (byte_count_ == 0) {
    opcode_         = value;
    command.opcode  = value;
    if (value == 0x05) output_ = true;
  } else if ((opcode_ == 0x03 || opcode_ == 0x02 || opcode_ == 0x20 || opcode_ == 0xD8) && byte_count_ <= 3) {
    address_        = address_ << 8 | value;
    command.address = address_;
    if (opcode_ == 0x03 && byte_count_ == 3) output_ = true;
  } else if (opcode_ == 0x02) {
    program_data_.push_back(value);
    command.bytes_in++;
  } else {
    command.bytes_in++;
  }
  ++byte_count_;
}

inline uint8_t SpiFlash::next_out_byte(uint64_t tick) {
  FlashCommand& command = commands_.back();
  if (opcode_ == 0x05) {
    const uint8_t status = status_byte(tick);
    if (status & 1) command.busy_seen = true;
    return status;
  }
  // A busy part ignores the read.
  if (busy(tick)) return 0xFF;
  const uint8_t value = memory_[address_ % kSize];
  address_            = (address_ + 1) % kSize;
  return value;
}

}  // namespace brn

#endif  // BRN_FLASH_H
