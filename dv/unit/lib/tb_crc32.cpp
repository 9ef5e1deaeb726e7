// ============================================================================
// tb_crc32.cpp : brn_crc32 against zlib crc32()
// ============================================================================

#include <zlib.h>

#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbrn_crc32.h"
#include "tb_lib_util.h"
#include "verilated.h"

#ifndef TB_DATA_W
#error "TB_DATA_W must give the CRC data width of the build"
#endif

namespace {

constexpr int kDataW = TB_DATA_W;
constexpr int kBytesPerWord = kDataW / 8;

uint32_t design_crc(Vbrn_crc32& top, const std::vector<uint8_t>& bytes) {
  uint32_t crc = 0xffffffffu;
  for (std::size_t offset = 0; offset < bytes.size(); offset += kBytesPerWord) {
    uint32_t word = 0;
    for (int lane = 0; lane < kBytesPerWord; ++lane) word |= uint32_t{bytes[offset + lane]} << (8 * lane);
    top.crc_in = crc;
    top.data = word;
    top.eval();
    crc = top.crc_out;
  }
  return ~crc;
}

uint32_t zlib_crc(const std::vector<uint8_t>& bytes) {
  return static_cast<uint32_t>(crc32(crc32(0L, Z_NULL, 0), bytes.data(), static_cast<uInt>(bytes.size())));
}

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  setup_context(context, argc, argv);
  auto top = std::make_unique<Vbrn_crc32>(&context);
  TestReport report;
  std::mt19937 rng(0xc3c32 + kDataW);
  const std::string suffix = "_w" + std::to_string(kDataW);

  // ---- Known value ---------------------------------------------------------
  report.begin(context);
  {
    const std::string text = "123456789";
    const std::vector<uint8_t> bytes(text.begin(), text.end() - (text.size() % kBytesPerWord));
    std::string reason;
    if (design_crc(*top, bytes) != zlib_crc(bytes)) reason = "check string differs from zlib";
    report.end(context, "crc32_check_string" + suffix, reason);
  }

  // ---- Random streams ------------------------------------------------------
  report.begin(context);
  {
    std::string reason;
    std::uniform_int_distribution<int> length(0, 256);
    for (int trial = 0; trial < 500 && reason.empty(); ++trial) {
      std::vector<uint8_t> bytes(length(rng) / kBytesPerWord * kBytesPerWord);
      for (uint8_t& byte : bytes) byte = rng() & 0xff;
      const uint32_t expected = zlib_crc(bytes);
      const uint32_t actual = design_crc(*top, bytes);
      if (actual != expected) {
        char text[96];
        std::snprintf(text, sizeof text, "length %zu gives %08x, zlib %08x", bytes.size(), actual, expected);
        reason = text;
      }
    }
    report.end(context, std::string(kDataW == 8 ? "crc32_random_byte_strings" : "crc32_random_word_streams") + suffix,
               reason);
  }

  top->final();
  return report.finish();
}
