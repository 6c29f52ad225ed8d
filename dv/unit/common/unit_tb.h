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

// REDIRECT PORTS
// Units act on a redirect only if it is an exception, a flush, or a
// mispredict on a checkpoint that the thread-live input shows held by the
// thread. A testbench decides which threads' redirects act, and this encodes
// them with a random checkpoint ownership that agrees. A thread whose redirect
// does not act gets, with probability dead_pct percent, a redirect that must
// be ignored: a mispredict on a checkpoint not live for it, or kind 3. The
// draws come from their own generator, seeded by the caller, so the rest of a
// testbench's traffic is unchanged.
struct RedirPorts {
  uint64_t valid = 0;
  uint64_t kind = 0;
  uint64_t ckpt = 0;
  uint64_t live = 0;  // thread t, checkpoint c at bit t * ckpts + c
  uint64_t dead = 0;  // threads with a redirect that must be ignored
};

static inline uint64_t redir_mix(uint64_t& state) {
  uint64_t z = (state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static inline RedirPorts redir_encode(const bool* act, int threads, int ckpts, int ckpt_w, int dead_pct,
                                      uint64_t seed) {
  RedirPorts r;
  uint64_t state = seed;
  int owner[64];
  bool claimed[64] = {};
  for (int c = 0; c < ckpts; c++) owner[c] = (int)(redir_mix(state) % (uint64_t)(threads + 1)) - 1;
  for (int t = 0; t < threads; t++) {
    const int c = (int)(redir_mix(state) % (uint64_t)ckpts);
    int kind = -1;
    if (act[t]) {
      kind = (int)(redir_mix(state) % 3);
      if (kind == 0 && claimed[c]) kind = 1 + (int)(redir_mix(state) % 2);
      if (kind == 0) {
        owner[c] = t;
        claimed[c] = true;
      }
    } else if ((int)(redir_mix(state) % 100) < dead_pct) {
      kind = (redir_mix(state) % 4 == 0) ? 3 : 0;
      if (owner[c] == t) owner[c] = -1;
      r.dead |= 1ull << t;
    }
    if (kind < 0) continue;
    r.valid |= 1ull << t;
    r.kind |= (uint64_t)kind << (2 * t);
    r.ckpt |= (uint64_t)c << (ckpt_w * t);
  }
  for (int c = 0; c < ckpts; c++) {
    if (owner[c] >= 0) r.live |= 1ull << (owner[c] * ckpts + c);
  }
  return r;
}

#endif
