#pragma once

#include <cstdint>

namespace ask {

// A table row as the four TBL_DATA words, bit 0 in bit 0 of the first word.
struct Row {
  uint32_t word[4] = {0, 0, 0, 0};

  uint64_t get(int lsb, int width) const {
    uint64_t value = 0;
    for (int i = 0; i < width; i++) {
      int bit = lsb + i;
      value |= uint64_t((word[bit / 32] >> (bit % 32)) & 1) << i;
    }
    return value;
  }

  Row& set(int lsb, int width, uint64_t value) {
    for (int i = 0; i < width; i++) {
      int bit = lsb + i;
      uint32_t mask = 1u << (bit % 32);
      if ((value >> i) & 1) {
        word[bit / 32] |= mask;
      } else {
        word[bit / 32] &= ~mask;
      }
    }
    return *this;
  }

  Row masked(const Row& mask) const {
    Row out;
    for (int i = 0; i < 4; i++) out.word[i] = word[i] & mask.word[i];
    return out;
  }

  bool operator==(const Row& other) const {
    for (int i = 0; i < 4; i++) {
      if (word[i] != other.word[i]) return false;
    }
    return true;
  }
  bool operator!=(const Row& other) const { return !(*this == other); }
};

inline Row low_bits(int width) {
  Row row;
  row.set(0, width < 64 ? width : 64, ~uint64_t(0));
  if (width > 64) row.set(64, width - 64, ~uint64_t(0));
  return row;
}

}  // namespace ask
