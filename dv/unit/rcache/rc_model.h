#ifndef RC_MODEL_H
#define RC_MODEL_H

#include <algorithm>
#include <cstdint>
#include <vector>

struct RcConfig {
  int rn_width;
  int num_srcs;
  int tag_w;
  int entry_w;
  int bank_regs;
  int num_threads;
  int opnds;
  int wb_ports;
  int fills;        // fill lanes, zero for the integer cache
  int fill_ports;   // width of the fill bus, present in both classes
  int fill_slot;    // fill entries per FP read slot
  int ops;          // operands per FP read slot
  int rl_slots;
  int entries;
  int use_max;  // largest remaining-use count, held once reached
  bool is_fp;

  int uses() const { return rn_width * num_srcs; }
  uint32_t zero_tag() const { return (1u << tag_w) - 1; }
  int tag_space() const { return 1 << tag_w; }
  bool legal(uint32_t tag) const {
    return tag != zero_tag() && (int)(tag & ((1u << entry_w) - 1)) < bank_regs;
  }
  int cands() const { return wb_ports; }
  int list_len() const { return 2 * cands(); }
  int fill_slots() const { return fills / fill_slot; }
};

struct RcInputs {
  bool en = true;
  std::vector<uint32_t> look_tag;
  std::vector<bool> served_valid;
  std::vector<uint32_t> served_tag;
  std::vector<bool> served_cache;
  std::vector<bool> wb_valid;
  std::vector<uint32_t> wb_tag;
  std::vector<uint64_t> wb_data;
  std::vector<bool> use_valid;
  std::vector<uint32_t> use_tag;
  std::vector<bool> alloc_valid;
  std::vector<uint32_t> alloc_tag;
  std::vector<bool> free_valid;
  std::vector<uint32_t> free_tag;
  std::vector<bool> fill_valid;
  std::vector<uint32_t> fill_tag;
  std::vector<uint64_t> fill_data;
  std::vector<int> fill_tid;
  std::vector<bool> fill_first;  // per FP read slot, first attempt of a three-source micro-op in R1
  std::vector<bool> redir;

  void clear(const RcConfig& c) {
    en = true;
    look_tag.assign(c.opnds, c.zero_tag());
    served_valid.assign(c.opnds, false);
    served_tag.assign(c.opnds, 0);
    served_cache.assign(c.opnds, false);
    wb_valid.assign(c.wb_ports, false);
    wb_tag.assign(c.wb_ports, 0);
    wb_data.assign(c.wb_ports, 0);
    use_valid.assign(c.uses(), false);
    use_tag.assign(c.uses(), 0);
    alloc_valid.assign(c.rn_width, false);
    alloc_tag.assign(c.rn_width, 0);
    free_valid.assign(c.rl_slots, false);
    free_tag.assign(c.rl_slots, 0);
    fill_valid.assign(c.fill_ports, false);
    fill_tag.assign(c.fill_ports, 0);
    fill_data.assign(c.fill_ports, 0);
    fill_tid.assign(c.fill_ports, 0);
    fill_first.assign(c.fill_ports / c.fill_slot, false);
    redir.assign(c.num_threads, false);
  }
};

class RcModel {
 public:
  struct Entry {
    bool valid = false;
    uint32_t tag = 0;
    uint64_t data = 0;
    int rem = 0;
  };
  struct Fill {
    bool valid = false;
    uint32_t tag = 0;
    uint64_t data = 0;
  };

  explicit RcModel(const RcConfig& c) : cfg(c) { reset(); }

  void reset() {
    ent.assign(cfg.entries, Entry());
    fill.assign(cfg.fills, Fill());
    fill_tid.assign(cfg.fill_slots(), 0);
    lru.clear();
    for (int i = 0; i < cfg.entries; i++) lru.push_back(i);  // front is least recent
    victims.clear();
    for (int i = 0; i < cfg.entries && i < cfg.list_len(); i++) victims.push_back(i);
    wrote.assign(cfg.entries, false);
    use.assign(cfg.tag_space(), 0);
    pend_use.clear();
    pend_alloc.clear();
    pend_served.clear();
    redir_hist[0].assign(cfg.num_threads, false);
    redir_hist[1].assign(cfg.num_threads, false);
    err_fill = false;
  }

  // Error output of the slot rule, registered: a slot taken over last cycle
  bool fill_error() const { return err_fill; }

  // Lookup of the current state, as seen at the ports in R0.
  bool lookup(const RcInputs& in, uint32_t tag, uint64_t* data) const {
    for (int f = 0; f < cfg.rl_slots; f++)
      if (in.free_valid[f] && in.free_tag[f] == tag) return false;
    for (const Entry& e : ent) {
      if (e.valid && e.tag == tag && in.en) {
        *data = e.data;
        return true;
      }
    }
    for (const Fill& f : fill) {
      if (f.valid && f.tag == tag) {
        *data = f.data;
        return true;
      }
    }
    return false;
  }

  int use_count(uint32_t tag) const { return use[tag]; }
  // fill entries a slot keeps
  int slot_fills(int slot) const {
    int n = 0;
    for (int k = 0; k < cfg.fill_slot; k++) n += fill[slot * cfg.fill_slot + k].valid ? 1 : 0;
    return n;
  }
  const Fill& fill_entry(int f) const { return fill[f]; }
  bool filled(uint32_t tag) const {
    for (const Fill& f : fill)
      if (f.valid && f.tag == tag) return true;
    return false;
  }
  const Entry& entry(int i) const { return ent[i]; }
  int find(uint32_t tag) const {
    for (int i = 0; i < cfg.entries; i++)
      if (ent[i].valid && ent[i].tag == tag) return i;
    return -1;
  }
  bool cached(uint32_t tag) const { return find(tag) >= 0; }

  // A count takes its increments first, saturating at use_max. A count that
  // is then at use_max means "use_max or more" and stays there, otherwise the
  // decrements are taken off down to zero.
  int count_next(int count, int inc, int dec) const {
    int sum = std::min(cfg.use_max, count + inc);
    if (sum == cfg.use_max) return sum;
    return std::max(0, sum - dec);
  }

  // The count of a tag with the events of the previous cycle taken in, the
  // count an insert of this cycle starts from.
  int use_now(uint32_t tag) const {
    int inc = 0, dec = 0;
    bool clr = false;
    for (uint32_t t : pend_use) inc += t == tag ? 1 : 0;
    for (uint32_t t : pend_served) dec += t == tag ? 1 : 0;
    for (uint32_t t : pend_alloc) clr = clr || t == tag;
    if (clr) return std::min(cfg.use_max, inc);
    return count_next(use[tag], inc, dec);
  }

  // Clock edge with the inputs of the cycle that ends.
  void step(const RcInputs& in) {
    const int n = cfg.entries;
    // stale: freed now, or allocated in the previous cycle
    auto freed = [&](uint32_t tag) {
      for (int f = 0; f < cfg.rl_slots; f++)
        if (in.free_valid[f] && in.free_tag[f] == tag) return true;
      for (uint32_t t : pend_alloc)
        if (t == tag) return true;
      return false;
    };
    // redirected in this cycle or one of the two before
    auto redirected = [&](int tid) { return in.redir[tid] || redir_hist[0][tid] || redir_hist[1][tid]; };

    // insert requests: the WB1 results
    struct Cand {
      bool valid;
      uint32_t tag;
      uint64_t data;
    };
    std::vector<Cand> cands;
    for (int p = 0; p < cfg.wb_ports; p++) cands.push_back({(bool)in.wb_valid[p], in.wb_tag[p], in.wb_data[p]});

    std::vector<bool> named(n, false);
    for (const Cand& c : cands) {
      int i = find(c.tag);
      if (c.valid && i >= 0) named[i] = true;
    }

    // the victim list of this cycle, without the entries written last cycle
    std::vector<int> usable;
    for (int i : victims)
      if (!wrote[i]) usable.push_back(i);
    size_t next_victim = 0;

    std::vector<bool> write(n, false);
    std::vector<Entry> next = ent;
    std::vector<bool> touched(n, false);

    // a served cache hit makes its entry the most recently used
    for (int i = 0; i < n; i++) {
      if (!ent[i].valid) continue;
      for (int o = 0; o < cfg.opnds; o++)
        if (in.served_valid[o] && in.served_cache[o] && in.served_tag[o] == ent[i].tag) touched[i] = true;
    }

    // remaining uses follow the use events a cycle late: sources renamed to
    // the entry's tag add, served requests of it from any source take off
    std::vector<int> rem_next(n, 0);
    for (int i = 0; i < n; i++) {
      int inc = 0, dec = 0;
      for (uint32_t t : pend_use) inc += t == ent[i].tag ? 1 : 0;
      for (uint32_t t : pend_served) dec += t == ent[i].tag ? 1 : 0;
      rem_next[i] = count_next(ent[i].rem, inc, dec);
    }

    for (size_t k = 0; k < cands.size(); k++) {
      const Cand& c = cands[k];
      bool ok = c.valid && c.tag != cfg.zero_tag() && !freed(c.tag);
      for (size_t j = 0; j < k; j++)
        if (cands[j].valid && cands[j].tag == c.tag) ok = false;
      // every valid request reserves a victim
      int victim = -1;
      if (c.valid && next_victim < usable.size()) victim = usable[next_victim++];
      bool take = ok && in.en && use_now(c.tag) != 0;
      if (!take) continue;
      int target = find(c.tag);
      if (target < 0) {
        // no victim, or one that a request of this cycle names: dropped
        if (victim < 0 || named[victim]) continue;
        target = victim;
      }
      Entry& e = next[target];
      e.valid = true;
      e.tag = c.tag;
      e.data = c.data;
      e.rem = use_now(c.tag);
      write[target] = true;
      touched[target] = true;
    }

    for (int i = 0; i < n; i++) {
      if (write[i]) continue;
      Entry& e = next[i];
      bool kill = ent[i].valid && freed(ent[i].tag);
      e.valid = ent[i].valid && !kill && in.en;
      e.rem = rem_next[i];
    }

    // fill entries of each FP read slot
    std::vector<Fill> fill_next = fill;
    bool takeover_any = false;
    for (int s = 0; s < cfg.fill_slots(); s++) {
      // the retry of the filling micro-op: three operands served, every
      // kept fill among their tags
      bool three = true;
      for (int k = 0; k < cfg.ops; k++) three = three && in.served_valid[s * cfg.ops + k];
      bool covered = three;
      bool kept = false;
      for (int k = 0; k < cfg.fill_slot; k++) {
        const Fill& f = fill[s * cfg.fill_slot + k];
        if (!f.valid) continue;
        kept = true;
        bool seen = false;
        for (int q = 0; q < cfg.ops; q++) seen = seen || in.served_tag[s * cfg.ops + q] == f.tag;
        covered = covered && seen;
      }
      // a first attempt that finds the slot keeping fills breaks the slot
      // rule and takes the slot over: the kept fills go, its own come in
      bool takeover = kept && in.fill_first[s];
      takeover_any = takeover_any || takeover;
      bool release = covered || in.redir[fill_tid[s]] || takeover;
      for (int k = 0; k < cfg.fill_slot; k++) {
        int f = s * cfg.fill_slot + k;
        bool kill = fill[f].valid && freed(fill[f].tag);
        fill_next[f].valid = fill[f].valid && !release && !kill;
      }
      // new fills only into a slot that kept none at the start of the
      // cycle, or that this micro-op takes over
      for (int k = 0; k < cfg.fill_slot; k++) {
        int f = s * cfg.fill_slot + k;
        if ((kept && !takeover) || !in.fill_valid[f]) continue;
        if (in.fill_tag[f] == cfg.zero_tag() || freed(in.fill_tag[f]) || redirected(in.fill_tid[f])) continue;
        fill_next[f] = {true, in.fill_tag[f], in.fill_data[f]};
        fill_tid[s] = in.fill_tid[f];
      }
    }
    fill = fill_next;
    err_fill = takeover_any;

    // victim list for the next cycle, ranked on this cycle's state
    std::vector<int> order;
    for (int i : lru) order.push_back(i);
    auto cls = [&](int i) { return !ent[i].valid ? 0 : (ent[i].rem == 0 ? 1 : 2); };
    std::stable_sort(order.begin(), order.end(), [&](int a, int b) { return cls(a) < cls(b); });
    if ((int)order.size() > cfg.list_len()) order.resize(cfg.list_len());
    victims = order;

    // recency: touched entries go to the back in their old order
    std::vector<int> rest;
    std::vector<int> moved;
    for (int i : lru) (touched[i] ? moved : rest).push_back(i);
    rest.insert(rest.end(), moved.begin(), moved.end());
    lru = rest;

    ent = next;
    wrote = write;
    redir_hist[1] = redir_hist[0];
    redir_hist[0] = in.redir;

    // use table, one cycle behind its events
    std::vector<int> inc(cfg.tag_space(), 0), dec(cfg.tag_space(), 0);
    std::vector<bool> clr(cfg.tag_space(), false);
    for (uint32_t t : pend_use) inc[t]++;
    for (uint32_t t : pend_served) dec[t]++;
    for (uint32_t t : pend_alloc) clr[t] = true;
    for (int t = 0; t < cfg.tag_space(); t++) {
      if (!cfg.legal(t)) continue;
      if (clr[t])
        use[t] = std::min(cfg.use_max, inc[t]);
      else
        use[t] = count_next(use[t], inc[t], dec[t]);
    }
    pend_use.clear();
    pend_alloc.clear();
    pend_served.clear();
    for (int k = 0; k < cfg.uses(); k++)
      if (in.use_valid[k]) pend_use.push_back(in.use_tag[k]);
    for (int k = 0; k < cfg.rn_width; k++)
      if (in.alloc_valid[k]) pend_alloc.push_back(in.alloc_tag[k]);
    for (int k = 0; k < cfg.opnds; k++)
      if (in.served_valid[k]) pend_served.push_back(in.served_tag[k]);
  }

 private:
  RcConfig cfg;
  std::vector<Entry> ent;
  std::vector<Fill> fill;
  std::vector<int> fill_tid;
  std::vector<int> lru;
  std::vector<int> victims;
  std::vector<bool> wrote;
  std::vector<int> use;
  std::vector<uint32_t> pend_use;
  std::vector<uint32_t> pend_alloc;
  std::vector<uint32_t> pend_served;
  std::vector<bool> redir_hist[2];
  bool err_fill = false;
};

#endif
