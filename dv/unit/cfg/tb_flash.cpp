// ============================================================================
// tb_flash.cpp : rules of the SPI NOR flash model
// ============================================================================

#include <cstdio>
#include <vector>

#include "brn_flash.h"
#include "test_runner.h"

namespace {

// ---- Pin driver ----------------------------------------------------------------

// Mode 0 master with two ticks per SCLK half period.
class Master {
 public:
  explicit Master(brn::SpiFlash& flash) : flash_(flash) {}

  uint64_t now() const { return tick_; }

  void idle(uint64_t ticks) {
    for (uint64_t index = 0; index < ticks; ++index) pins(true, false, false);
  }

  // Sends the bytes in one command; returns the bytes shifted in meanwhile.
  // cut_bits > 0 raises chip select after that many bits of the last byte.
  std::vector<uint8_t> command(const std::vector<uint8_t>& bytes, int cut_bits = 0) {
    std::vector<uint8_t> received;
    pins(false, false, false);
    pins(false, false, false);
    for (std::size_t index = 0; index < bytes.size(); ++index) {
      const bool last = index + 1 == bytes.size();
      const int  bits = (last && cut_bits > 0) ? cut_bits : 8;
      uint8_t    in   = 0;
      for (int bit = 7; bit > 7 - bits; --bit) {
        const bool out = (bytes[index] >> bit) & 1;
        pins(false, false, out);
        pins(false, false, out);
        pins(false, true, out);
        in = static_cast<uint8_t>(in << 1 | (miso_ ? 1 : 0));
        pins(false, true, out);
      }
      received.push_back(in);
    }
    pins(false, false, false);
    pins(false, false, false);
    idle(8);
    return received;
  }

  uint8_t status() { return command({0x05, 0x00})[1]; }

  void wait_idle() {
    while (status() & 1) idle(1000);
  }

  std::vector<uint8_t> read(uint32_t address, std::size_t count) {
    std::vector<uint8_t> bytes = {0x03, static_cast<uint8_t>(address >> 16), static_cast<uint8_t>(address >> 8),
                                  static_cast<uint8_t>(address)};
    bytes.resize(4 + count, 0);
    const auto received = command(bytes);
    return std::vector<uint8_t>(received.begin() + 4, received.end());
  }

  std::vector<uint8_t> addressed(uint8_t opcode, uint32_t address) {
    return {opcode, static_cast<uint8_t>(address >> 16), static_cast<uint8_t>(address >> 8),
            static_cast<uint8_t>(address)};
  }

 private:
  void pins(bool cs_n, bool sclk, bool mosi) {
    miso_ = flash_.step(tick_, cs_n, sclk, mosi);
    ++tick_;
  }

  brn::SpiFlash& flash_;
  uint64_t       tick_ = 1;
  bool           miso_ = true;
};

struct Fixture {
  brn::SpiFlash flash;
  Master        master{flash};
  Fixture() {
    flash.set_erase_ticks(5000);
    flash.set_program_ticks(2000);
    master.idle(16);
  }
};

// ---- Cases ---------------------------------------------------------------------

TEST_CASE(erase_needs_write_enable) {
  Fixture fixture;
  fixture.flash.memory()[0x1000] = 0x12;
  fixture.master.command(fixture.master.addressed(0x20, 0x001000));
  CHECK_EQ(fixture.flash.memory()[0x1000], 0x12);
  CHECK_EQ(fixture.flash.ignored().size(), 1u);
  CHECK_EQ(fixture.flash.writes().size(), 0u);
  CHECK_EQ(fixture.master.status() & 1, 0);
}

TEST_CASE(erase_sets_ff_and_busy) {
  Fixture fixture;
  for (uint32_t address = 0x0F00; address < 0x2100; ++address) fixture.flash.memory()[address] = 0x00;
  fixture.master.command({0x06});
  CHECK_EQ(fixture.master.status(), 0x02);
  fixture.master.command(fixture.master.addressed(0x20, 0x001234));
  const uint64_t start = fixture.master.now();
  CHECK_EQ(fixture.master.status(), 0x01);
  CHECK_EQ(fixture.flash.memory()[0x0FFF], 0x00);
  CHECK_EQ(fixture.flash.memory()[0x1000], 0xFF);
  CHECK_EQ(fixture.flash.memory()[0x1FFF], 0xFF);
  CHECK_EQ(fixture.flash.memory()[0x2000], 0x00);
  fixture.master.wait_idle();
  const uint64_t busy_ticks = fixture.master.now() - start;
  CHECK(busy_ticks >= 4900 && busy_ticks < 7000);
  CHECK_EQ(fixture.master.status(), 0x00);
}

TEST_CASE(program_is_and_and_wraps) {
  Fixture fixture;
  for (uint32_t offset = 0; offset < 256; ++offset) fixture.flash.memory()[0x300 + offset] = 0xF0;
  fixture.master.command({0x06});
  std::vector<uint8_t> bytes = fixture.master.addressed(0x02, 0x0003FE);
  bytes.push_back(0x3C);  // offset 0xFE
  bytes.push_back(0x0F);  // offset 0xFF
  bytes.push_back(0xAA);  // wraps to offset 0x00
  fixture.master.command(bytes);
  CHECK_EQ(fixture.flash.memory()[0x3FE], 0x30);
  CHECK_EQ(fixture.flash.memory()[0x3FF], 0x00);
  CHECK_EQ(fixture.flash.memory()[0x300], 0xA0);
  CHECK_EQ(fixture.flash.memory()[0x301], 0xF0);
  CHECK_EQ(fixture.flash.memory()[0x400], 0xFF);
  CHECK_EQ(fixture.master.status() & 1, 1);
  fixture.master.wait_idle();
  CHECK_EQ(fixture.flash.writes().size(), 1u);
}

TEST_CASE(program_past_page_keeps_last_bytes) {
  Fixture fixture;
  fixture.master.command({0x06});
  std::vector<uint8_t> bytes = fixture.master.addressed(0x02, 0x000500);
  for (int index = 0; index < 258; ++index) bytes.push_back(static_cast<uint8_t>(index == 256 ? 0x11 : 0xFE));
  fixture.master.command(bytes);
  CHECK_EQ(fixture.flash.memory()[0x500], 0x11);
  CHECK_EQ(fixture.flash.memory()[0x501], 0xFE);
  CHECK_EQ(fixture.flash.memory()[0x600], 0xFF);
}

TEST_CASE(program_needs_write_enable_and_idle) {
  Fixture fixture;
  std::vector<uint8_t> bytes = fixture.master.addressed(0x02, 0x000000);
  bytes.push_back(0x00);
  fixture.master.command(bytes);
  CHECK_EQ(fixture.flash.memory()[0], 0xFF);

  // Busy part: the write enable and the program are both ignored
  fixture.flash.set_busy_until(fixture.master.now() + 100000);
  fixture.master.command({0x06});
  CHECK_EQ(fixture.flash.write_enabled(), false);
  fixture.master.command(bytes);
  CHECK_EQ(fixture.flash.memory()[0], 0xFF);
  CHECK_EQ(fixture.flash.ignored().size(), 3u);
}

TEST_CASE(write_disable_clears_latch) {
  Fixture fixture;
  fixture.master.command({0x06});
  fixture.master.command({0x04});
  std::vector<uint8_t> bytes = fixture.master.addressed(0x02, 0x000000);
  bytes.push_back(0x00);
  fixture.master.command(bytes);
  CHECK_EQ(fixture.flash.memory()[0], 0xFF);
}

TEST_CASE(cut_inside_a_byte_is_ignored) {
  Fixture fixture;
  fixture.master.command({0x06});
  std::vector<uint8_t> bytes = fixture.master.addressed(0x02, 0x000000);
  bytes.push_back(0x00);
  bytes.push_back(0x00);
  fixture.master.command(bytes, 5);
  CHECK_EQ(fixture.flash.memory()[0], 0xFF);
  CHECK_EQ(fixture.flash.write_enabled(), true);
  CHECK_EQ(fixture.flash.ignored().size(), 1u);
  fixture.master.command(fixture.master.addressed(0x20, 0x000000), 3);
  CHECK_EQ(fixture.flash.writes().size(), 0u);
}

TEST_CASE(busy_part_reads_ff) {
  Fixture fixture;
  fixture.flash.memory()[0x10] = 0x5A;
  const uint8_t idle_value = fixture.master.read(0x10, 1)[0];
  CHECK_EQ(idle_value, 0x5A);
  fixture.flash.set_busy_until(fixture.master.now() + 100000);
  const uint8_t busy_value = fixture.master.read(0x10, 1)[0];
  CHECK_EQ(busy_value, 0xFF);
}

TEST_CASE(block_erase) {
  Fixture fixture;
  fixture.flash.memory()[0x10000] = 0;
  fixture.flash.memory()[0x1FFFF] = 0;
  fixture.flash.memory()[0x20000] = 0;
  fixture.master.command({0x06});
  fixture.master.command(fixture.master.addressed(0xD8, 0x018000));
  CHECK_EQ(fixture.flash.memory()[0x10000], 0xFF);
  CHECK_EQ(fixture.flash.memory()[0x1FFFF], 0xFF);
  CHECK_EQ(fixture.flash.memory()[0x20000], 0x00);
}

}  // namespace

int main(int argc, char** argv) { return brn::run(argc, argv); }
