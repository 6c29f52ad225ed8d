#ifndef ALP_STREAM_H
#define ALP_STREAM_H

#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "alp_uop.h"

// RANDOM MIX KNOBS
struct MixKnobs {
  double fp = 0.25;         // FP destination share
  double move = 0.08;
  double zero = 0.04;
  double branch = 0.10;
  double no_dst = 0.08;     // stores and the like
  double cross_move = 0.1;  // share of moves across classes
  double near = 0.6;        // source taken from a recent destination
  int near_window = 4;      // recent destinations considered
  int regs = 31;            // logical registers used per class
  double three_src = 0.3;   // FP micro-ops with three sources
  double x0 = 0.06;         // integer source x0
  int group_width = 8;      // rename slots, for streams laid out by group
  int old_rewrite = 0;      // three-back stream: one micro-op in N rewrites x25 to x31, 0 for never
};

// Result of a micro-op from its sources, the team's toy ALU
uint64_t toy_alu(uint64_t pos, int dst, const uint64_t* src);

// Micro-op stream of one thread, from a file or generated on demand
class UopStream {
 public:
  enum Kind { RANDOM, FILE_STREAM, MOVE_LOOP, BOUNDARY, FP3, BRANCHY, FP3_BANK, MOVE_CHAIN, THREE_BACK };

  UopStream() {}
  bool open_file(const std::string& path, std::string& err);
  void set_random(uint64_t seed, const MixKnobs& knobs, Kind kind);
  // Stream entry at a position, generated if needed; false past the end of a file
  bool at(long pos, UopDesc& out);
  long length_known() const { return static_cast<long>(ops_.size()); }
  bool finite() const { return kind_ == FILE_STREAM; }

 private:
  void generate_one();
  void chain_block();
  void push(const UopDesc& d);
  Lreg pick_src(int fp);
  Lreg pick_dst(int fp);

  Kind kind_ = RANDOM;
  std::vector<UopDesc> ops_;
  std::mt19937_64 rng_;
  MixKnobs knobs_;
  uint64_t arch_[64] = {};
  std::vector<Lreg> recent_[2];
  long phase_ = 0;
  long rewrites_ = 0;
};

// Wrong-path micro-ops: random values, move and zero semantics kept
UopDesc wrong_path_uop(std::mt19937_64& rng, const MixKnobs& knobs, const uint64_t* values);

bool parse_stream_line(const std::string& text, UopDesc& out, bool& empty, std::string& err);

#endif
