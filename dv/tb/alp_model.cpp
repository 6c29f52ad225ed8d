#include "alp_model.h"

#include <cstdio>
#include <sstream>

void AlpModel::init(const AlpCfg* cfg) {
  cfg_ = cfg;
  reset();
}

void AlpModel::reset() {
  for (int t = 0; t < 2; t++)
    for (int i = 0; i < 64; i++) {
      map_[t][i] = cfg_->zero_tag;
      cmap_[t][i] = cfg_->zero_tag;
    }
  for (int c = 0; c < 2; c++) regs_[c].assign(cfg_->tag_space(), Reg());
  ckpts_.assign(cfg_->num_ckpts, Ckpt());
}

void AlpModel::error(long cycle, const std::string& what) {
  errors++;
  if (!quiet && errors <= max_errors) std::printf("ERROR cycle %ld: %s\n", cycle, what.c_str());
}

int AlpModel::live_ckpts(int tid) const {
  int n = 0;
  for (const auto& c : ckpts_) n += c.live && c.tid == tid;
  return n;
}

int AlpModel::free_regs(int cls) const {
  int n = 0;
  for (int tag = 0; tag < cfg_->tag_space(); tag++)
    if (cfg_->tag_in_range(cls, tag) && regs_[cls][tag].count == 0) n++;
  return n;
}

void AlpModel::note_dec(long cycle, Reg& r) {
  const int slot = cycle & 3;
  if (r.dec_cycle[slot] != cycle) {
    r.dec_cycle[slot] = cycle;
    r.dec_count[slot] = 0;
  }
  r.dec_count[slot]++;
}

void AlpModel::add_ref(int cls, int tag) { regs_[cls][tag].count++; }

// a register released in cycle X is a new destination on the output from X+4
static const int kReallocDelay = 4;

static std::string tag_str(int tag) {
  std::ostringstream s;
  s << tag;
  return s.str();
}

int AlpModel::rename_group(long cycle, int tid, std::vector<UopP>& slots) {
  const int before = errors;
  const int zero = cfg_->zero_tag;
  int* map = map_[tid];
  std::vector<int> new_in_bank[2];
  new_in_bank[0].assign(cfg_->num_banks, 0);
  new_in_bank[1].assign(cfg_->num_banks, 0);

  for (std::size_t s = 0; s < slots.size(); s++) {
    if (!slots[s]) continue;
    Uop& u = *slots[s];
    const std::string where = "thread " + std::to_string(tid) + " slot " + std::to_string(s) + " seq " +
                              std::to_string(u.seq) + ": ";
    renamed_uops++;

    // SOURCES
    for (int k = 0; k < 3; k++) {
      const Lreg& r = u.d.src[k];
      if (!r.valid) {
        if (u.src_tag[k] != zero || !u.src_ready[k])
          error(cycle, where + "unused source " + std::to_string(k) + " not ZERO_TAG and ready");
        continue;
      }
      const int want = (!r.fp && r.num == 0) ? zero : map[r.index()];
      if (u.src_tag[k] != want) {
        error(cycle, where + "source " + std::to_string(k) + " " + lreg_name(r) + " tag " + tag_str(u.src_tag[k]) +
                         ", model " + tag_str(want));
        continue;
      }
      if (want == zero) {
        if (!u.src_ready[k]) error(cycle, where + "ZERO_TAG source not ready");
        continue;
      }
      const Reg& reg = regs_[r.fp][want];
      const bool must = reg.written >= 0 && reg.written <= cycle - 1;
      if (must && !u.src_ready[k])
        error(cycle, where + "source " + std::to_string(k) + " tag " + tag_str(want) + " written in cycle " +
                         std::to_string(reg.written) + " but not ready");
      if (reg.written < 0 && u.src_ready[k])
        error(cycle, where + "source " + std::to_string(k) + " tag " + tag_str(want) + " ready without a value");
    }

    // DESTINATION
    if (u.d.dst.valid) {
      const int cls = u.d.dst.fp;
      const int idx = u.d.dst.index();
      if (u.prev_tag != map[idx])
        error(cycle, where + "previous mapping of " + lreg_name(u.d.dst) + " " + tag_str(u.prev_tag) + ", model " +
                         tag_str(map[idx]));

      bool ordinary = true;
      if (u.d.zero && zero_en) {
        ordinary = false;
        if (!u.elim || u.dst_tag != zero)
          error(cycle, where + "zero idiom not mapped to ZERO_TAG (elim " + std::to_string(u.elim) + " tag " +
                           tag_str(u.dst_tag) + ")");
        else
          zero_idioms++;
      } else if (u.d.move && move_en && u.d.src[0].valid && u.d.src[0].fp == cls) {
        const int src = (!u.d.src[0].fp && u.d.src[0].num == 0) ? zero : map[u.d.src[0].index()];
        if (src == zero) {
          // x0, or a register last written by an eliminated zero idiom
          ordinary = false;
          if (!u.elim || u.dst_tag != zero)
            error(cycle, where + "move of a ZERO_TAG source not eliminated onto ZERO_TAG (elim " +
                             std::to_string(u.elim) + " tag " + tag_str(u.dst_tag) + ")");
        } else {
          // count at the second rename stage: releases of the cycle before the output are not yet in it
          const Reg& reg = regs_[cls][src];
          int late = 0;
          int lagged = 0;
          for (int i = 0; i < 4; i++) {
            if (reg.dec_cycle[i] == cycle - 1) late += reg.dec_count[i];
            if (reg.dec_cycle[i] >= cycle - count_lag && reg.dec_cycle[i] <= cycle - 1) lagged += reg.dec_count[i];
          }
          const int seen = reg.count + late;
          const bool fits = seen + 1 <= cfg_->count_max;
          const bool may_copy = reg.count + lagged + 1 > cfg_->count_max;
          if (u.elim) {
            ordinary = false;
            if (u.dst_tag != src)
              error(cycle, where + "eliminated move onto " + tag_str(u.dst_tag) + ", source tag " + tag_str(src));
            else if (!fits)
              error(cycle, where + "move elimination takes count of tag " + tag_str(src) + " past " +
                               std::to_string(cfg_->count_max) + " (model count " + std::to_string(seen) +
                               " at the second rename stage)");
            else
              eliminated_moves++;
          } else {
            if (fits && !may_copy)
              error(cycle, where + "move not eliminated, count of tag " + tag_str(src) + " is " +
                               std::to_string(seen) + " at the second rename stage");
            saturated_moves++;
          }
        }
      }

      if (ordinary) {
        if (u.elim) error(cycle, where + "ordinary micro-op marked eliminated");
        const int tag = u.dst_tag;
        if (!cfg_->tag_in_range(cls, tag)) {
          error(cycle, where + "new tag " + tag_str(tag) + " out of range for its class");
        } else {
          Reg& reg = regs_[cls][tag];
          if (reg.count != 0)
            error(cycle, where + "new tag " + tag_str(tag) + " has count " + std::to_string(reg.count) +
                             " (reallocated while referenced)");
          else if (reg.freed >= 0 && cycle < reg.freed + kReallocDelay)
            error(cycle, where + "new tag " + tag_str(tag) + " shown in cycle " + std::to_string(cycle) +
                             ", last reference released in cycle " + std::to_string(reg.freed));
          if (++new_in_bank[cls][cfg_->bank_of(tag)] > 2)
            error(cycle, where + "more than two new tags in bank " + std::to_string(cfg_->bank_of(tag)));
          if (reg.freed >= 0) reallocations++;
          reg.count = 0;
          reg.written = -1;
          reg.producer = slots[s];
          reg.owner = tid;
        }
      }

      if (cfg_->tag_in_range(cls, u.dst_tag)) {
        if (ordinary)
          regs_[cls][u.dst_tag].count = 1;
        else
          add_ref(cls, u.dst_tag);
      }
      map[idx] = u.dst_tag;
    } else if (u.elim) {
      error(cycle, where + "micro-op without destination marked eliminated");
    }

    // CHECKPOINT
    const bool want_ckpt = u.d.branch && !u.no_ckpt;
    if (u.ckpt_valid != want_ckpt)
      error(cycle, where + "checkpoint valid " + std::to_string(u.ckpt_valid) + ", expected " +
                       std::to_string(want_ckpt));
    if (u.ckpt_valid) {
      if (u.ckpt_id < 0 || u.ckpt_id >= cfg_->num_ckpts) {
        error(cycle, where + "checkpoint id " + std::to_string(u.ckpt_id) + " out of range");
      } else {
        Ckpt& c = ckpts_[u.ckpt_id];
        if (c.live) error(cycle, where + "checkpoint " + std::to_string(u.ckpt_id) + " given while live");
        c.live = true;
        c.tid = tid;
        c.seq = u.seq;
        for (int i = 0; i < 64; i++) c.map[i] = map[i];
      }
    }
  }
  return errors - before;
}

bool AlpModel::drop_ref(long cycle, int cls, int tag) {
  if (tag == cfg_->zero_tag) return true;
  Reg& reg = regs_[cls][tag];
  if (reg.count == 0) return false;
  reg.count--;
  note_dec(cycle, reg);
  if (reg.count == 0) {
    reg.freed = cycle;
    reg.written = -1;
    reg.producer.reset();
  }
  return true;
}

void AlpModel::commit(long cycle, int tid, const Uop& u) {
  const int cls = u.d.dst.fp;
  cmap_[tid][u.d.dst.index()] = u.dst_tag;
  if (!drop_ref(cycle, cls, u.prev_tag))
    error(cycle, "testbench: commit of seq " + std::to_string(u.seq) + " releases tag " + tag_str(u.prev_tag) +
                     " with count zero");
}

void AlpModel::squash(long cycle, const Uop& u) {
  if (!drop_ref(cycle, u.d.dst.fp, u.dst_tag))
    error(cycle, "testbench: squash of seq " + std::to_string(u.seq) + " releases tag " + tag_str(u.dst_tag) +
                     " with count zero");
}

void AlpModel::result(long cycle, int cls, int tag, uint64_t data) {
  Reg& reg = regs_[cls][tag];
  if (reg.count == 0) {
    error(cycle, "testbench: result for free tag " + tag_str(tag));
    return;
  }
  if (reg.written >= 0) error(cycle, "testbench: second result for tag " + tag_str(tag));
  reg.written = cycle;
  reg.value = data;
}

bool AlpModel::redirect_acts(int tid, int kind, int id) const {
  if (kind == 1 || kind == 2) return true;
  if (kind != 0 || id < 0 || id >= cfg_->num_ckpts) return false;
  return ckpts_[id].live && ckpts_[id].tid == tid;
}

bool AlpModel::mispredict(long cycle, int tid, int id) {
  (void)cycle;
  if (!redirect_acts(tid, 0, id)) return false;
  Ckpt& c = ckpts_[id];
  for (int i = 0; i < 64; i++) map_[tid][i] = c.map[i];
  const uint64_t seq = c.seq;
  for (auto& other : ckpts_)
    if (other.live && other.tid == tid && other.seq >= seq) other.live = false;
  return true;
}

void AlpModel::flush(long cycle, int tid) {
  (void)cycle;
  for (int i = 0; i < 64; i++) map_[tid][i] = cmap_[tid][i];
  for (auto& c : ckpts_)
    if (c.tid == tid) c.live = false;
}

void AlpModel::resolve(int id) { ckpts_[id].live = false; }
