#pragma once

#include <cstdint>
#include <type_traits>

#include "verilated.h"

namespace ask {

template <typename T>
inline std::enable_if_t<std::is_integral<T>::value> put_bits(T& signal, int lsb, int width,
                                                            uint64_t value) {
  uint64_t mask = width >= 64 ? ~uint64_t(0) : ((uint64_t(1) << width) - 1);
  uint64_t current = uint64_t(signal);
  current = (current & ~(mask << lsb)) | ((value & mask) << lsb);
  signal = T(current);
}

template <std::size_t N>
inline void put_bits(VlWide<N>& signal, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      signal[bit / 32] |= mask;
    } else {
      signal[bit / 32] &= ~mask;
    }
  }
}

template <typename T>
inline std::enable_if_t<std::is_integral<T>::value, uint64_t> get_bits(const T& signal, int lsb,
                                                                      int width) {
  uint64_t mask = width >= 64 ? ~uint64_t(0) : ((uint64_t(1) << width) - 1);
  return (uint64_t(signal) >> lsb) & mask;
}

template <std::size_t N>
inline uint64_t get_bits(const VlWide<N>& signal, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= uint64_t((signal[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

}  // namespace ask
