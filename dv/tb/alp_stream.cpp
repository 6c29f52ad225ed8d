#include "alp_stream.h"

#include <algorithm>
#include <cstdio>
#include <fstream>
#include <sstream>

std::string lreg_name(const Lreg& r) {
  if (!r.valid) return "-";
  return std::string(r.fp ? "f" : "x") + std::to_string(r.num);
}

static uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ULL;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
  return x ^ (x >> 31);
}

uint64_t toy_alu(uint64_t pos, int dst, const uint64_t* src) {
  return mix64(src[0] * 3 + src[1] * 5 + src[2] * 7 + (static_cast<uint64_t>(dst) << 56) + pos);
}

// STREAM FILE
static bool parse_reg(const std::string& word, Lreg& r, bool is_dst, std::string& err) {
  r = Lreg();
  if (word == "-") return true;
  if (word.size() < 2 || (word[0] != 'x' && word[0] != 'f')) {
    err = "bad register " + word;
    return false;
  }
  char* end = nullptr;
  const long num = std::strtol(word.c_str() + 1, &end, 10);
  if (*end != '\0' || num < 0 || num > 31) {
    err = "bad register " + word;
    return false;
  }
  r.valid = true;
  r.fp = word[0] == 'f';
  r.num = static_cast<int>(num);
  if (is_dst && !r.fp && num == 0) {
    err = "x0 as a destination";
    return false;
  }
  return true;
}

bool parse_stream_line(const std::string& text, UopDesc& out, bool& empty, std::string& err) {
  std::string line = text.substr(0, text.find('#'));
  std::istringstream in(line);
  std::string words[6];
  int n = 0;
  std::string w;
  while (in >> w) {
    if (n == 6) {
      err = "too many fields";
      return false;
    }
    words[n++] = w;
  }
  empty = n == 0;
  if (empty) return true;
  if (n != 6) {
    err = "expected 6 fields";
    return false;
  }
  out = UopDesc();
  if (words[0] != "-") {
    for (char c : words[0]) {
      if (c == 'm')
        out.move = true;
      else if (c == 'z')
        out.zero = true;
      else if (c == 'b')
        out.branch = true;
      else {
        err = "bad flags " + words[0];
        return false;
      }
    }
  }
  if (!parse_reg(words[1], out.dst, true, err)) return false;
  for (int k = 0; k < 3; k++)
    if (!parse_reg(words[2 + k], out.src[k], false, err)) return false;
  if (out.dst.valid) {
    if (words[5].size() != 16) {
      err = "value must have 16 hex digits";
      return false;
    }
    char* end = nullptr;
    out.value = std::strtoull(words[5].c_str(), &end, 16);
    if (*end != '\0') {
      err = "bad value " + words[5];
      return false;
    }
  } else if (words[5] != "-") {
    err = "value without a destination";
    return false;
  }
  if (out.move && (!out.dst.valid || !out.src[0].valid)) {
    err = "move needs a destination and source 0";
    return false;
  }
  return true;
}

bool UopStream::open_file(const std::string& path, std::string& err) {
  kind_ = FILE_STREAM;
  std::ifstream in(path);
  if (!in) {
    err = "cannot open stream " + path;
    return false;
  }
  std::string text;
  long line = 0;
  while (std::getline(in, text)) {
    line++;
    UopDesc d;
    bool empty = false;
    std::string why;
    if (!parse_stream_line(text, d, empty, why)) {
      err = path + ":" + std::to_string(line) + ": " + why;
      return false;
    }
    if (!empty) ops_.push_back(d);
  }
  if (ops_.empty()) {
    err = "stream " + path + " holds no micro-op";
    return false;
  }
  return true;
}

void UopStream::set_random(uint64_t seed, const MixKnobs& knobs, Kind kind) {
  kind_ = kind;
  knobs_ = knobs;
  rng_.seed(seed);
  ops_.clear();
  for (int i = 0; i < 64; i++) arch_[i] = 0;
  rewrites_ = 0;
}

bool UopStream::at(long pos, UopDesc& out) {
  if (kind_ == FILE_STREAM) {
    if (pos >= static_cast<long>(ops_.size())) return false;
    out = ops_[pos];
    return true;
  }
  while (pos >= static_cast<long>(ops_.size())) {
    if (kind_ == MOVE_CHAIN)
      chain_block();
    else
      generate_one();
  }
  out = ops_[pos];
  return true;
}

void UopStream::push(const UopDesc& d) {
  ops_.push_back(d);
  if (d.dst.valid) {
    arch_[d.dst.index()] = d.value;
    auto& recent = recent_[d.dst.fp];
    recent.push_back(d.dst);
    if (static_cast<int>(recent.size()) > knobs_.near_window) recent.erase(recent.begin());
  }
}

Lreg UopStream::pick_src(int fp) {
  Lreg r;
  r.valid = true;
  r.fp = fp;
  std::uniform_real_distribution<double> u(0, 1);
  const auto& recent = recent_[fp];
  if (!fp && knobs_.x0 >= 1) {
    r.num = 0;
    return r;
  }
  if (!recent.empty() && u(rng_) < knobs_.near) {
    r = recent[rng_() % recent.size()];
    return r;
  }
  // x0 now and then
  if (!fp && u(rng_) < knobs_.x0) {
    r.num = 0;
    return r;
  }
  r.num = fp ? static_cast<int>(rng_() % knobs_.regs) : 1 + static_cast<int>(rng_() % knobs_.regs);
  return r;
}

Lreg UopStream::pick_dst(int fp) {
  Lreg r;
  r.valid = true;
  r.fp = fp;
  r.num = fp ? static_cast<int>(rng_() % knobs_.regs) : 1 + static_cast<int>(rng_() % knobs_.regs);
  return r;
}

void UopStream::generate_one() {
  std::uniform_real_distribution<double> u(0, 1);
  UopDesc d;
  const uint64_t pos = ops_.size();
  phase_++;

  switch (kind_) {
    case MOVE_LOOP: {
      // A seed value, then runs of moves from one register in back-to-back groups
      const long step = phase_ % 40;
      if (step == 0) {
        d.dst.valid = true;
        d.dst.num = 5;
        d.src[0] = pick_src(0);
        d.src[0].num = 5;
      } else if (step % 13 == 7) {
        d.branch = true;
        d.src[0].valid = true;
        d.src[0].num = 5;
      } else {
        d.move = true;
        d.dst.valid = true;
        d.dst.fp = (step % 17 == 3) ? 1 : 0;
        d.dst.num = d.dst.fp ? 1 + static_cast<int>(rng_() % 8) : 6 + static_cast<int>(rng_() % 20);
        d.src[0].valid = true;
        d.src[0].fp = d.dst.fp;
        d.src[0].num = d.dst.fp ? 0 : 5;
      }
      break;
    }
    case BOUNDARY: {
      // Dense reuse of six registers so that every dependency kind crosses groups
      const double r = u(rng_);
      d.dst.valid = true;
      d.dst.num = 1 + static_cast<int>(rng_() % 6);
      if (r < 0.15) {
        d.move = true;
        d.src[0].valid = true;
        d.src[0].num = 1 + static_cast<int>(rng_() % 6);
      } else if (r < 0.25) {
        d.branch = true;
        d.dst.valid = rng_() % 2;
        d.src[0].valid = true;
        d.src[0].num = 1 + static_cast<int>(rng_() % 6);
      } else if (r < 0.3) {
        d.zero = true;
        d.src[0].valid = true;
        d.src[0].num = d.dst.num;
        d.src[1] = d.src[0];
      } else {
        for (int k = 0; k < 2; k++) {
          d.src[k].valid = true;
          d.src[k].num = 1 + static_cast<int>(rng_() % 6);
        }
      }
      break;
    }
    case FP3: {
      // Three-source FP micro-ops over a few registers
      if (u(rng_) < 0.8) {
        d.dst.valid = true;
        d.dst.fp = 1;
        d.dst.num = static_cast<int>(rng_() % 6);
        for (int k = 0; k < 3; k++) {
          d.src[k].valid = true;
          d.src[k].fp = 1;
          d.src[k].num = static_cast<int>(rng_() % 6);
        }
      } else {
        d.dst.valid = true;
        d.dst.num = 1 + static_cast<int>(rng_() % 8);
        d.src[0] = pick_src(0);
      }
      break;
    }
    case FP3_BANK: {
      // Full groups of three-source FP micro-ops. Each reads the registers
      // written by one pair of slots in the group before and by one slot of
      // that pair two groups before. The allocator gives a pair of slots two
      // registers of one bank, and the most occupied bank again in the next
      // group, so the three sources mostly sit in one bank.
      const int width = std::max(2, knobs_.group_width);
      const long group = static_cast<long>(pos) / width;
      const int slot = static_cast<int>(pos % width);
      const int pairs = width / 2;
      auto reg_of = [&](long g, int s) { return static_cast<int>((g % 3) * width + s); };
      d.dst.valid = true;
      d.dst.fp = 1;
      d.dst.num = reg_of(group, slot);
      const int pair = static_cast<int>((slot / 2 + group) % pairs);
      for (int k = 0; k < 3; k++) {
        d.src[k].valid = true;
        d.src[k].fp = 1;
      }
      if (group >= 2) {
        d.src[0].num = reg_of(group - 1, 2 * pair);
        d.src[1].num = reg_of(group - 1, 2 * pair + 1);
        d.src[2].num = reg_of(group - 2, 2 * pair + (slot & 1));
      } else {
        for (int k = 0; k < 3; k++) d.src[k].num = static_cast<int>(rng_() % 32);
      }
      break;
    }
    case THREE_BACK: {
      // Seven micro-ops write x25 to x31. After them micro-op i writes
      // x(1 + i mod 24), reads the result of the micro-op three full groups
      // before it and reads x(25 + i mod 7). With old_rewrite N, one micro-op in
      // N writes the next of x25 to x31 instead.
      const int width = std::max(1, knobs_.group_width);
      const long lead = 7;
      d.dst.valid = true;
      if (static_cast<long>(pos) < lead) {
        d.dst.num = 25 + static_cast<int>(pos);
        break;
      }
      const long i = static_cast<long>(pos) - lead;
      const long back = static_cast<long>(pos) - 3 * width;
      d.dst.num = 1 + static_cast<int>(i % 24);
      if (knobs_.old_rewrite > 0 && i % knobs_.old_rewrite == knobs_.old_rewrite - 1)
        d.dst.num = 25 + static_cast<int>(rewrites_++ % 7);
      d.src[0].valid = true;
      d.src[0].num = back >= 0 ? ops_[back].dst.num : 1 + static_cast<int>(((i - 3 * width) % 24 + 24) % 24);
      d.src[1].valid = true;
      d.src[1].num = 25 + static_cast<int>(i % 7);
      break;
    }
    case BRANCHY:
    case RANDOM:
    default: {
      const double branch_share = kind_ == BRANCHY ? 0.3 : knobs_.branch;
      const double r = u(rng_);
      const int fp = u(rng_) < knobs_.fp ? 1 : 0;
      if (r < branch_share) {
        d.branch = true;
        d.src[0] = pick_src(0);
        if (rng_() % 2) d.src[1] = pick_src(0);
        if (rng_() % 6 == 0) d.dst = pick_dst(0);  // jal and jalr link
      } else if (r < branch_share + knobs_.move) {
        d.move = true;
        d.dst = pick_dst(fp);
        const int src_fp = u(rng_) < knobs_.cross_move ? 1 - fp : fp;
        d.src[0] = pick_src(src_fp);
      } else if (r < branch_share + knobs_.move + knobs_.zero) {
        d.zero = true;
        d.dst = pick_dst(fp);
        d.src[0].valid = true;
        d.src[0].fp = fp;
        d.src[0].num = d.dst.num;
        d.src[1] = d.src[0];
      } else if (r < branch_share + knobs_.move + knobs_.zero + knobs_.no_dst) {
        d.src[0] = pick_src(0);
        d.src[1] = pick_src(fp);
      } else {
        d.dst = pick_dst(fp);
        const int nsrc = fp && u(rng_) < knobs_.three_src ? 3 : 1 + static_cast<int>(rng_() % 2);
        for (int k = 0; k < nsrc; k++) d.src[k] = pick_src(fp && rng_() % 8 ? 1 : (k == 0 ? 0 : fp));
      }
      break;
    }
  }

  // Values follow the stream's own semantics
  uint64_t sv[3] = {0, 0, 0};
  for (int k = 0; k < 3; k++)
    if (d.src[k].valid) sv[k] = (d.src[k].fp || d.src[k].num) ? arch_[d.src[k].index()] : 0;
  if (d.dst.valid) {
    if (d.zero)
      d.value = 0;
    else if (d.move)
      d.value = sv[0];
    else
      d.value = toy_alu(pos, d.dst.index(), sv);
  }
  push(d);
}

// MOVE CHAINS
// One block per call, laid out by group: x5 is written and then moved into S-1
// holding registers (x21 up), so its count reaches S; a group of fillers
// follows; then L back-to-back groups each carry one link, mv x(11+j), x(10+j)
// from the link before, or mv x(11+j), x5 when the block re-reads the root. Every
// third block adds a second move onto the link in the same group. S and L run
// over 3 to 6. A branch ends each chain group, so a mispredict restarts at a
// group boundary and the layout holds.
void UopStream::chain_block() {
  const int width = std::max(2, knobs_.group_width);
  const long block = phase_++;
  const int start = 3 + static_cast<int>((block / 2) % 4);
  const int links = 3 + static_cast<int>((block / 8) % 4);
  const bool reread = block % 2 == 1;
  const bool pair = block % 3 == 0;
  auto reg = [](int num) {
    Lreg r;
    r.valid = true;
    r.num = num;
    return r;
  };
  auto value_of = [&](const Lreg& r) -> uint64_t { return r.valid && (r.fp || r.num) ? arch_[r.index()] : 0; };
  auto emit = [&](UopDesc d) {
    uint64_t sv[3];
    for (int k = 0; k < 3; k++) sv[k] = value_of(d.src[k]);
    if (d.dst.valid) d.value = d.move ? sv[0] : toy_alu(ops_.size(), d.dst.index(), sv);
    push(d);
  };
  auto filler = [&]() {
    UopDesc d;
    d.dst = reg(1 + static_cast<int>(rng_() % 4));
    d.src[0] = reg(1 + static_cast<int>(rng_() % 4));
    d.src[1] = reg(1 + static_cast<int>(rng_() % 4));
    emit(d);
  };
  auto branch = [&]() {
    UopDesc d;
    d.branch = true;
    d.src[0] = reg(1 + static_cast<int>(rng_() % 4));
    emit(d);
  };
  auto move = [&](int dst, int src) {
    UopDesc d;
    d.move = true;
    d.dst = reg(dst);
    d.src[0] = reg(src);
    emit(d);
  };
  auto pad = [&]() {
    while (ops_.size() % width) filler();
  };

  // root and its holding references
  UopDesc root;
  root.dst = reg(5);
  root.src[0] = reg(1 + static_cast<int>(rng_() % 4));
  emit(root);
  for (int i = 1; i < start; i++) move(20 + i, 5);
  pad();
  for (int i = 0; i < width; i++) filler();

  // the chain
  for (int j = 1; j <= links; j++) {
    move(10 + j, reread ? 5 : (j == 1 ? 5 : 9 + j));
    if (pair) move(25 + j, 10 + j);
    while (static_cast<int>(ops_.size() % width) < width - 1) filler();
    branch();
  }
}

UopDesc wrong_path_uop(std::mt19937_64& rng, const MixKnobs& knobs, const uint64_t* values) {
  UopDesc d;
  std::uniform_real_distribution<double> u(0, 1);
  const int fp = u(rng) < knobs.fp ? 1 : 0;
  auto reg = [&](int cls, bool dst) {
    Lreg r;
    r.valid = true;
    r.fp = cls;
    r.num = (cls || !dst) ? static_cast<int>(rng() % 32) : 1 + static_cast<int>(rng() % 31);
    return r;
  };
  const double r = u(rng);
  if (r < 0.1) {
    d.branch = true;
    d.src[0] = reg(0, false);
  } else if (r < 0.2) {
    d.move = true;
    d.dst = reg(fp, true);
    d.src[0] = reg(fp, false);
  } else if (r < 0.25) {
    d.zero = true;
    d.dst = reg(fp, true);
    d.src[0] = d.dst;
  } else {
    d.dst = reg(fp, true);
    d.src[0] = reg(fp, false);
    if (rng() % 2) d.src[1] = reg(0, false);
  }
  if (d.dst.valid) {
    if (d.zero)
      d.value = 0;
    else if (d.move)
      d.value = (d.src[0].fp || d.src[0].num) ? values[d.src[0].index()] : 0;
    else
      d.value = rng();
  }
  return d;
}
