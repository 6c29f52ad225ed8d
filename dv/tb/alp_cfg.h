#ifndef ALP_CFG_H
#define ALP_CFG_H

#include <cstdint>
#include <map>
#include <string>
#include <type_traits>

#include "alp_options.h"
#include "alp_regmap.h"
#include "verilated.h"

// BUILD CONSTANTS
struct AlpCfg {
  int num_threads = 0;
  int rn_width = 0;
  int num_srcs = 3;
  int lreg_w = 5;
  int tag_w = 0;
  int bank_w = 0;
  int entry_w = 0;
  int num_banks = 0;
  int bank_regs[2] = {0, 0};  // integer, FP
  int zero_tag = 0;
  int rd_slots[2] = {0, 0};
  int rd_ops[2] = {0, 0};
  int wb_ports[2] = {0, 0};
  int rl_slots = 0;
  int num_ckpts = 0;
  int ckpt_w = 0;
  int ckpt_per_group = 2;
  int ckpt_reserve = 0;
  int walk_rate = 0;
  int walk_steps = 0;
  int br_resolve = 0;
  int credit_max = 0;
  int count_max = 7;
  int wq_entries = 0;
  int rc_entries[2] = {0, 0};
  bool large = false;
  std::map<std::string, long> raw;

  bool load(const std::string& path, std::string& err);
  long get(const std::string& name, bool& ok) const;

  int bank_of(int tag) const { return tag >> entry_w; }
  int entry_of(int tag) const { return tag & ((1 << entry_w) - 1); }
  bool tag_in_range(int cls, int tag) const {
    return tag != zero_tag && bank_of(tag) < num_banks && entry_of(tag) < bank_regs[cls];
  }
  int tag_space() const { return 1 << tag_w; }
};

// PORT FIELD ACCESS
template <class T>
inline typename std::enable_if<std::is_integral<T>::value>::type put_field(T& sig, int lsb, int width,
                                                                             uint64_t value) {
  const uint64_t mask = width >= 64 ? ~0ULL : ((1ULL << width) - 1);
  uint64_t word = static_cast<uint64_t>(sig);
  word = (word & ~(mask << lsb)) | ((value & mask) << lsb);
  sig = static_cast<T>(word);
}

template <class T>
inline typename std::enable_if<std::is_integral<T>::value, uint64_t>::type get_field(const T& sig, int lsb,
                                                                                   int width) {
  const uint64_t mask = width >= 64 ? ~0ULL : ((1ULL << width) - 1);
  return (static_cast<uint64_t>(sig) >> lsb) & mask;
}

template <std::size_t N>
inline void put_field(VlWide<N>& sig, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    const EData one = 1U << (bit & 31);
    if ((value >> i) & 1)
      sig[bit >> 5] |= one;
    else
      sig[bit >> 5] &= ~one;
  }
}

template <std::size_t N>
inline uint64_t get_field(const VlWide<N>& sig, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    if ((sig[bit >> 5] >> (bit & 31)) & 1) value |= 1ULL << i;
  }
  return value;
}

template <class T>
inline void clear_port(T& sig) {
  sig = 0;
}

template <std::size_t N>
inline void clear_port(VlWide<N>& sig) {
  for (std::size_t i = 0; i < N; i++) sig[i] = 0;
}

// CAPACITY FLOOR TESTS
// Registers 0 to 3 are FLOOR_INT, FLOOR_FP, FLOOR_INT_LM and FLOOR_FP_LM, each {wake at 12:8, gate at 4:0}
struct FloorKnobs {
  int preset[4][2] = {{-1, -1}, {-1, -1}, {-1, -1}, {-1, -1}};  // gate, wake written before traffic, -1 keeps reset
  long rewrite = 0;              // mean cycles between floor writes in traffic, 0 for none
  double aim = 0.0;              // chance that a write waits for a bank of its file gating or waking
  double lowest = 0.2;           // share of rewrites to the lowest legal pair
  double refused = 0.15;         // share of rewrites that break the two-register gap
  long state_reads = 0;          // bank state read every N cycles, for the closing cycles of a gating
  bool phase_aim = false;        // decode held for 0 to 4 cycles from an integer bank's first isolated cycle
  bool covers_named = false;     // a test names one of the floor covers
  long trace_from = -1;          // ports, waits and floors printed per cycle from this cycle
  long trace_to = -1;
  bool active() const;
};

// --floors G,W sets all four registers, --floor-int, --floor-fp, --floor-int-lm and --floor-fp-lm one each
bool floor_options(const Options& o, FloorKnobs& k, std::string& err);
// reset value of a floor register by the register map (normal pair: rename width plus two and rename width)
uint32_t floor_reset(const AlpCfg& cfg, int reg);
inline bool floor_legal(uint32_t v) { return floor_gate(v) >= floor_wake(v) + 2; }

#endif
