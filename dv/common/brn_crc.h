// ============================================================================
// brn_crc.h : zlib CRC-32 helpers for images and packets
// ============================================================================

#ifndef BRN_CRC_H
#define BRN_CRC_H

#include <zlib.h>

#include <cstddef>
#include <cstdint>
#include <vector>

namespace brn {

inline uint32_t crc32_bytes(const uint8_t* data, std::size_t length) {
  return static_cast<uint32_t>(::crc32(::crc32(0L, Z_NULL, 0), data, static_cast<uInt>(length)));
}

inline uint32_t crc32_bytes(const std::vector<uint8_t>& data, std::size_t offset, std::size_t length) {
  return crc32_bytes(data.data() + offset, length);
}

// Words go out least significant byte first.
inline uint32_t crc32_words(const uint32_t* words, std::size_t count) {
  std::vector<uint8_t> bytes;
  bytes.reserve(count * 4);
  for (std::size_t index = 0; index < count; ++index) {
    for (int shift = 0; shift < 32; shift += 8) bytes.push_back(static_cast<uint8_t>(words[index] >> shift));
  }
  return crc32_bytes(bytes.data(), bytes.size());
}

inline uint32_t load_le32(const uint8_t* bytes) {
  return uint32_t{bytes[0]} | uint32_t{bytes[1]} << 8 | uint32_t{bytes[2]} << 16 | uint32_t{bytes[3]} << 24;
}

inline uint16_t load_le16(const uint8_t* bytes) { return static_cast<uint16_t>(bytes[0] | bytes[1] << 8); }

inline void store_le32(uint8_t* bytes, uint32_t value) {
  for (int index = 0; index < 4; ++index) bytes[index] = static_cast<uint8_t>(value >> (8 * index));
}

inline void store_le16(uint8_t* bytes, uint16_t value) {
  bytes[0] = static_cast<uint8_t>(value);
  bytes[1] = static_cast<uint8_t>(value >> 8);
}

}  // namespace brn

#endif  // BRN_CRC_H
