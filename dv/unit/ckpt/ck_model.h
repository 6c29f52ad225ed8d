#pragma once

#include <cstdint>
#include <vector>

struct CkConfig {
  int threads;
  int ckpts;
  int per_group;
  int reserve;
  int walk_rate;
  int br_resolve;
  int rl_slots;
  int tag_w;
  int map_entries;
  int walk_steps() const { return map_entries / walk_rate; }
  uint32_t zero_tag() const { return (1u << tag_w) - 1; }
};

enum RedirectKind { KIND_MISPREDICT = 0, KIND_EXCEPTION = 1, KIND_FLUSH = 2, KIND_RESERVED = 3 };

using MapImage = std::vector<uint32_t>;

struct CkIn {
  int tid = 0;
  std::vector<bool> reserve;
  std::vector<bool> write;
  std::vector<int> write_id;
  int write_tid = 0;
  std::vector<MapImage> write_map;
  std::vector<bool> redir;
  std::vector<int> kind;
  std::vector<int> redir_ckpt;
  std::vector<bool> br;
  std::vector<int> br_ckpt;
  std::vector<bool> rl_valid;
  std::vector<bool> rl_commit;
  std::vector<int> rl_tid;
  std::vector<int> rl_fp;
  std::vector<int> rl_lreg;
  std::vector<uint32_t> rl_tag;

  void clear(const CkConfig& c) {
    tid = 0;
    reserve.assign(c.per_group, false);
    write.assign(c.per_group, false);
    write_id.assign(c.per_group, 0);
    write_tid = 0;
    write_map.assign(c.per_group, MapImage(c.map_entries, c.zero_tag()));
    redir.assign(c.threads, false);
    kind.assign(c.threads, 0);
    redir_ckpt.assign(c.threads, 0);
    br.assign(c.br_resolve, false);
    br_ckpt.assign(c.br_resolve, 0);
    rl_valid.assign(c.rl_slots, false);
    rl_commit.assign(c.rl_slots, false);
    rl_tid.assign(c.rl_slots, 0);
    rl_fp.assign(c.rl_slots, 0);
    rl_lreg.assign(c.rl_slots, 0);
    rl_tag.assign(c.rl_slots, 0);
  }
};

struct CkOut {
  std::vector<int> avail_id;  // offered ids, one per valid slot
  std::vector<bool> restore_valid;
  std::vector<MapImage> restore_map;
  std::vector<bool> walk_busy;
  std::vector<bool> walk_valid;
  std::vector<int> walk_step;
  std::vector<std::vector<uint32_t>> walk_tag;
  int free_count = 0;
  bool err = false;
};

class CkModel {
 public:
  explicit CkModel(const CkConfig& c) : cfg(c) { reset(); }

  void reset() {
    live_.assign(cfg.ckpts, false);
    releasing_.assign(cfg.ckpts, false);
    restore_valid_.assign(cfg.threads, false);
    restore_map_.assign(cfg.threads, MapImage(cfg.map_entries, cfg.zero_tag()));
    owner_.assign(cfg.ckpts, 0);
    age_.assign(cfg.ckpts, 0);
    map_.assign(cfg.ckpts, MapImage(cfg.map_entries, cfg.zero_tag()));
    commit_.assign(cfg.threads, MapImage(cfg.map_entries, cfg.zero_tag()));
    walk_active_.assign(cfg.threads, false);
    walk_step_.assign(cfg.threads, 0);
    next_age_ = 0;
    started_ = false;
    err_q_ = false;
  }

  // STATE QUERIES
  // A checkpoint freed in one cycle is no longer held from the next, and it
  // stays live, neither free nor offered, until the cycle after that.
  bool live(int c) const { return live_[c]; }
  bool releasing(int c) const { return releasing_[c]; }
  int owner(int c) const { return owner_[c]; }

  // Held by thread t in this cycle, which the thread-live output shows
  bool thread_live(int t, int c) const { return holds(t, c); }

  // A redirect acts when it is an exception, a flush, or a mispredict on a
  // checkpoint of its own thread. Any other one only sets the error.
  bool acts(const CkIn& in, int t) const {
    return is_flush(in, t) || (is_mispredict(in, t) && holds(t, in.redir_ckpt[t]));
  }
  bool walking(int t) const { return walk_active_[t]; }
  const MapImage& commit_map(int t) const { return commit_[t]; }

  int held(int t) const {
    int n = 0;
    for (int c = 0; c < cfg.ckpts; c++) n += live_[c] && owner_[c] == t;
    return n;
  }

  int free_count() const {
    int n = 0;
    for (int c = 0; c < cfg.ckpts; c++) n += !live_[c];
    return n;
  }

  // Checkpoints of thread t, oldest first
  std::vector<int> held_by_age(int t) const {
    std::vector<int> ids;
    for (int c = 0; c < cfg.ckpts; c++)
      if (holds(t, c)) ids.push_back(c);
    for (size_t i = 1; i < ids.size(); i++)
      for (size_t j = i; j > 0 && age_[ids[j]] < age_[ids[j - 1]]; j--) std::swap(ids[j], ids[j - 1]);
    return ids;
  }

  // OFFER
  // The lowest free ids, as many as leave the reserve owed to every other
  // thread (its reserve less what it holds) still free.
  // Checkpoints thread t may take, with every other thread's reserve kept
  int takeable(int t) const {
    int owed = 0;
    for (int u = 0; u < cfg.threads; u++) {
      if (u == t) continue;
      int h = held(u);
      if (h < cfg.reserve) owed += cfg.reserve - h;
    }
    int n = free_count() - owed;
    return n < 0 ? 0 : n;
  }

  std::vector<int> offer(int t) const {
    int n = takeable(t);
    if (n > cfg.per_group) n = cfg.per_group;
    std::vector<int> ids;
    for (int c = 0; c < cfg.ckpts && (int)ids.size() < n; c++)
      if (!live_[c]) ids.push_back(c);
    return ids;
  }

  // A resolution of a free checkpoint, or a mispredict of one its thread
  // does not hold. The error output shows it in the next cycle.
  bool bad_request(const CkIn& in) const {
    bool bad = false;
    for (int t = 0; t < cfg.threads; t++)
      if (is_mispredict(in, t) && !holds(t, in.redir_ckpt[t])) bad = true;
    for (int i = 0; i < cfg.br_resolve; i++)
      if (in.br[i] && !owned(in.br_ckpt[i])) bad = true;
    return bad;
  }

  // OUTPUTS OF ONE CYCLE
  CkOut outputs(const CkIn& in) const {
    CkOut o;
    o.avail_id = offer(in.tid);
    o.restore_valid.assign(cfg.threads, false);
    o.restore_map.assign(cfg.threads, MapImage());
    o.walk_busy.assign(cfg.threads, false);
    o.walk_valid.assign(cfg.threads, false);
    o.walk_step.assign(cfg.threads, 0);
    o.walk_tag.assign(cfg.threads, std::vector<uint32_t>(cfg.walk_rate, 0));
    for (int t = 0; t < cfg.threads; t++) {
      o.restore_valid[t] = restore_valid_[t];
      o.restore_map[t] = restore_map_[t];
      o.walk_busy[t] = walk_active_[t];
      o.walk_valid[t] = walk_active_[t];
      o.walk_step[t] = walk_step_[t];
      for (int k = 0; k < cfg.walk_rate; k++) o.walk_tag[t][k] = commit_[t][walk_step_[t] * cfg.walk_rate + k];
    }
    o.err = err_q_;
    o.free_count = free_count();
    return o;
  }

  // CLOCK EDGE
  // Returns false when the inputs broke a rule of the rename side (a
  // reservation beyond the offer), which the harness reports.
  bool step(const CkIn& in) {
    bool ok = true;
    err_q_ = bad_request(in);

    // last cycle's releases leave, this cycle's are collected
    std::vector<bool> next_live = live_;
    for (int c = 0; c < cfg.ckpts; c++)
      if (releasing_[c]) next_live[c] = false;
    std::vector<bool> release(cfg.ckpts, false);

    // resolutions
    for (int i = 0; i < cfg.br_resolve; i++)
      if (in.br[i] && owned(in.br_ckpt[i])) release[in.br_ckpt[i]] = true;

    // mispredicts free the named checkpoint and every younger one of the
    // thread, and restore its map in the next cycle
    for (int t = 0; t < cfg.threads; t++) {
      restore_valid_[t] = false;
      if (!is_mispredict(in, t) || !holds(t, in.redir_ckpt[t])) continue;
      restore_valid_[t] = true;
      restore_map_[t] = map_[in.redir_ckpt[t]];
      uint64_t from = age_[in.redir_ckpt[t]];
      for (int c = 0; c < cfg.ckpts; c++)
        if (holds(t, c) && age_[c] >= from) release[c] = true;
    }

    // exceptions and flushes free every checkpoint of the thread and (re)start the walk,
    // except in the first cycle after reset, where the maps already agree
    for (int t = 0; t < cfg.threads; t++) {
      if (is_flush(in, t)) {
        for (int c = 0; c < cfg.ckpts; c++)
          if (holds(t, c)) release[c] = true;
      }
      if (is_flush(in, t) && started_) {
        walk_active_[t] = true;
        walk_step_[t] = 0;
      } else if (walk_active_[t]) {
        if (walk_step_[t] == cfg.walk_steps() - 1)
          walk_active_[t] = false;
        else
          walk_step_[t]++;
      }
    }

    // reservations, slot 0 the oldest; a redirected thread reserves nothing
    bool killed = acts(in, in.tid);
    std::vector<int> ids = offer(in.tid);
    for (int i = 0; i < cfg.per_group; i++) {
      if (!in.reserve[i] || killed) continue;
      if (i >= (int)ids.size()) {
        ok = false;
        continue;
      }
      next_live[ids[i]] = true;
      owner_[ids[i]] = in.tid;
      age_[ids[i]] = ++next_age_;
    }

    // checkpoint writes, only into a checkpoint the thread holds, and none
    // from a group that a redirect of its thread kills in this cycle
    bool write_killed = acts(in, in.write_tid);
    for (int i = 0; i < cfg.per_group; i++)
      if (in.write[i] && !write_killed && holds(in.write_tid, in.write_id[i]))
        map_[in.write_id[i]] = in.write_map[i];

    // commits in slot order, the youngest last
    for (int s = 0; s < cfg.rl_slots; s++) {
      if (!in.rl_valid[s] || !in.rl_commit[s]) continue;
      int index = in.rl_fp[s] * 32 + in.rl_lreg[s];
      if (index == 0) continue;
      commit_[in.rl_tid[s]][index] = in.rl_tag[s];
    }

    live_ = next_live;
    releasing_ = release;
    started_ = true;
    return ok;
  }

 private:
  bool owned(int c) const { return live_[c] && !releasing_[c]; }
  bool holds(int t, int c) const { return owned(c) && owner_[c] == t; }
  static bool is_mispredict(const CkIn& in, int t) { return in.redir[t] && in.kind[t] == KIND_MISPREDICT; }
  static bool is_flush(const CkIn& in, int t) {
    return in.redir[t] && (in.kind[t] == KIND_EXCEPTION || in.kind[t] == KIND_FLUSH);
  }

  CkConfig cfg;
  std::vector<bool> live_;
  std::vector<bool> releasing_;
  std::vector<bool> restore_valid_;
  std::vector<MapImage> restore_map_;
  std::vector<int> owner_;
  std::vector<uint64_t> age_;
  std::vector<MapImage> map_;
  std::vector<MapImage> commit_;
  std::vector<bool> walk_active_;
  std::vector<int> walk_step_;
  uint64_t next_age_ = 0;
  bool started_ = false;
  bool err_q_ = false;
};
