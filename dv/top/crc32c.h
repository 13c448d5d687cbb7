// CRC-32C reference
#pragma once

#include <cstddef>
#include <cstdint>

namespace iol {

// Return the reflected Castagnoli table, built once
inline const uint32_t* crc32c_table() {
  static uint32_t table[256];
  static bool built = false;
  if (!built) {
    for (uint32_t n = 0; n < 256; ++n) {
      uint32_t c = n;
      for (int k = 0; k < 8; ++k) c = (c & 1) ? (c >> 1) ^ 0x82f63b78u : c >> 1;
      table[n] = c;
    }
    built = true;
  }
  return table;
}

// Continue a CRC over bytes; start with FFFFFFFFh and invert at the end
inline uint32_t crc32c_update(uint32_t crc, const uint8_t* data, size_t len) {
  const uint32_t* table = crc32c_table();
  for (size_t i = 0; i < len; ++i) crc = table[(crc ^ data[i]) & 0xff] ^ (crc >> 8);
  return crc;
}

inline uint32_t crc32c(const uint8_t* data, size_t len) {
  return ~crc32c_update(0xffffffffu, data, len);
}

}  // namespace iol
