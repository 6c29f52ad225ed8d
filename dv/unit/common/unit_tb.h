#ifndef UNIT_TB_H
#define UNIT_TB_H

#include <cstddef>
#include <cstdint>
#include <type_traits>

#include "verilated.h"

// PORT FIELDS
// Verilator keeps a port of up to 64 bits in an unsigned integer and a wider
// one in 32-bit words (VlWide). A field is given by its lowest bit and width,
// and bits of the value above the width are ignored.
template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
static inline void field_put(T& sig, int lsb, int width, uint64_t value) {
  for (int k = 0; k < width; k++) {
    const T mask = (T)((T)1 << (lsb + k));
    sig = ((value >> k) & 1) ? (T)(sig | mask) : (T)(sig & ~mask);
  }
}

template <std::size_t N>
static inline void field_put(VlWide<N>& sig, int lsb, int width, uint64_t value) {
  for (int k = 0; k < width; k++) {
    const int bit = lsb + k;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> k) & 1)
      sig[bit / 32] |= mask;
    else
      sig[bit / 32] &= ~mask;
  }
}

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
static inline uint64_t field_get(const T& sig, int lsb, int width) {
  uint64_t value = 0;
  for (int k = 0; k < width; k++) value |= (uint64_t)((sig >> (lsb + k)) & 1) << k;
  return value;
}

template <std::size_t N>
static inline uint64_t field_get(const VlWide<N>& sig, int lsb, int width) {
  uint64_t value = 0;
  for (int k = 0; k < width; k++) {
    const int bit = lsb + k;
    value |= (uint64_t)((sig[bit / 32] >> (bit % 32)) & 1) << k;
  }
  return value;
}

// SINGLE BITS
template <typename T>
static inline void bit_put(T& sig, int pos, bool value) {
  field_put(sig, pos, 1, value);
}

template <typename T>
static inline bool bit_get(const T& sig, int pos) {
  return field_get(sig, pos, 1) != 0;
}

// WHOLE PORTS
template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
static inline void field_clear(T& sig) {
  sig = 0;
}

template <std::size_t N>
static inline void field_clear(VlWide<N>& sig) {
  for (std::size_t i = 0; i < N; i++) sig[i] = 0;
}

#endif
