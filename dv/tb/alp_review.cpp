#include <algorithm>
#include <cstdio>

#include "alp_env.h"

static const uint32_t kErrFillSlot = 0x200;

void AlpEnv::review_reset() {
  park_hold_ = false;
  park_phase_start_ = cycle_;
  parked_run_ = 0;
  parked_now_ = false;
  for (int s = 0; s < 8; s++) {
    fp3_owner_[s].reset();
    fp3_free_at_[s] = 0;
    fp3_served_at_[s] = -10;
  }
}

// PARKED RENAME GROUPS

// The thread's oldest group in the block is overdue, its ready is low, and the
// checkpoints it may take do not cover its branches, while registers and credit
// do not hold it. Groups of the other thread in the second rename stage hold
// checkpoints that the model does not count yet, so a miss is possible but a
// false hit is not.
bool AlpEnv::park_detect(int tid) const {
  const Thread& th = threads_[tid];
  if (rdy_[tid] || th.accepted.empty() || th.walk_until > cycle_ || cycle_ - last_redirect_[tid] < 3) return false;
  const Thread::Group& g = th.accepted.front();
  if (cycle_ - g.accept_cycle < 4) return false;
  int branches = 0;
  for (const auto& p : g.slots) branches += p && p->d.branch && !p->no_ckpt;
  if (branches == 0) return false;
  const int other = 1 - tid;
  const int live_other = k_.threads == 2 ? model_.live_ckpts(other) : 0;
  const int kept = k_.threads == 2 ? std::max(live_other, cfg_->ckpt_reserve) : 0;
  const int free_for = cfg_->num_ckpts - model_.live_ckpts(tid) - kept;
  if (free_for >= branches) return false;
  if (credit_granted_ - groups_since_reset_ < 2) return false;
  for (int c = 0; c < 2; c++)
    if (model_.free_regs(c) < 2 * cfg_->rn_width) return false;
  return true;
}

// Every correct-path branch of the held thread mispredicts while a mispredict
// phase waits for its branch, and none does otherwise.
double AlpEnv::park_mispredict_chance(int tid) const {
  if (!park_active() || tid != k_.park_thread) return k_.mispredict;
  const Thread& th = threads_[tid];
  return park_hold_ && park_kind_ == 0 && !th.wbranch ? 1.0 : 0.0;
}

// resolutions, mispredicts and random exceptions of the parked thread wait for the directed redirect
bool AlpEnv::park_holds(int tid) const { return park_active() && tid == k_.park_thread && park_hold_; }

void AlpEnv::park_redirect() {
  if (!park_active()) return;
  const int t = k_.park_thread;
  Thread& th = threads_[t];
  if (!park_hold_) {
    if (cycle_ - park_phase_start_ >= k_.park_release) {
      park_hold_ = true;
      park_phase_start_ = cycle_;
      parked_run_ = 0;
    }
    return;
  }
  if (cycle_ - park_phase_start_ > k_.park_wait) {
    std::printf("INFO cycle %ld: thread %d not parked within %ld cycles\n", cycle_, t, k_.park_wait);
    stats_.park_timeouts++;
    park_hold_ = false;
    park_phase_start_ = cycle_;
    return;
  }
  if (redirect_[t] || parked_run_ < k_.park_settle) return;

  if (park_kind_ == 0) {
    UopP b = th.wbranch;
    if (!b || b->squashed || b->resolved || !b->ckpt_valid || b->out_cycle < 0 || b->resolve_cycle < 0 ||
        b->resolve_cycle > cycle_)
      return;
    redirect_[t] = true;
    last_redirect_[t] = cycle_;
    redirect_kind_[t] = 0;
    redirect_ckpt_[t] = b->ckpt_id;
    b->resolved = true;
    stats_.mispredicts++;
    last_mispredict_cycle_ = cycle_;
    squash_thread(t, b->seq, false);
    th.pos = b->pos + 1;
    th.ended = false;
    for (int i = 0; i < 64; i++) th.lval[i] = th.snap[i];
    th.wrong = false;
    th.wbranch.reset();
  } else {
    // restart at the oldest micro-op not committed
    UopP oldest;
    if (!th.rob.empty()) oldest = th.rob.front();
    if (!oldest && !th.accepted.empty())
      for (auto& p : th.accepted.front().slots)
        if (p) {
          oldest = p;
          break;
        }
    if (!oldest || oldest->wrong) return;
    redirect_[t] = true;
    last_redirect_[t] = cycle_;
    redirect_kind_[t] = park_kind_;
    redirect_ckpt_[t] = 0;
    stats_.exceptions++;
    squash_thread(t, 0, true);
    th.pos = oldest->pos;
    th.ended = false;
    for (int i = 0; i < 64; i++) th.lval[i] = th.arch[i];
    th.wrong = false;
    th.wbranch.reset();
    th.walk_until = cycle_ + cfg_->walk_steps + 1;
  }
  static const char* const kinds[3] = {"mispredict", "exception", "flush"};
  std::printf("INFO cycle %ld: %s of thread %d with its group parked for %d cycles\n", cycle_, kinds[park_kind_], t,
              parked_run_);
  stats_.parked_redirects[park_kind_]++;
  park_kind_ = (park_kind_ + 1) % 3;
  park_hold_ = false;
  park_phase_start_ = cycle_;
  parked_run_ = 0;
}

// THREE-SOURCE FP SLOT RULE

// An owner is retried in its own slot, and a three-source micro-op takes a
// slot whose fill entries are free. -1 leaves the choice to the issue model,
// -2 keeps the micro-op back this cycle.
int AlpEnv::fp3_pick_slot(const UopP& p, int fp_ops, uint64_t taken, uint64_t held) const {
  const Uop& u = *p;
  if (u.fp3_slot >= 0 && fp3_owner_[u.fp3_slot] == p) return ((taken >> u.fp3_slot) & 1) ? -2 : u.fp3_slot;
  if (fp_ops < 3) return -1;
  for (int s = 0; s < cfg_->rd_slots[1]; s++)
    if (!(((taken | held) >> s) & 1) && !fp3_owner_[s] && cycle_ >= fp3_free_at_[s]) return s;
  return -2;
}

// The bound of the interface holds for a series of attempts with no bus hint
// and no closed bank, each retry in the owner's slot two cycles after the
// previous attempt, and no redirect of the thread from the cycle before the
// first attempt. Fills taken in the cycle of a redirect or the next are not
// kept, so such an attempt does not start a series.
void AlpEnv::fp3_on_attempt(const UopP& p, const std::vector<Operand>& fp_ops, int slot, bool clean, bool timed) {
  Uop& u = *p;
  const bool owner = u.fp3_slot >= 0 && fp3_owner_[u.fp3_slot] == p;
  if (fp_ops.size() < 3 && !owner) return;
  if (!clean || cycle_ - last_redirect_[u.tid] <= 1) {
    u.fp3_attempts = 0;
    u.fp3_timed = false;
  } else if (u.fp3_attempts == 0) {
    u.fp3_attempts = 1;
    u.fp3_timed = true;
  } else {
    u.fp3_attempts++;
    u.fp3_timed &= owner && timed;
  }
  if (owner || fp_ops.size() < 3) return;

  // first attempt with the slot's fill entries free
  bool one_bank = true;
  for (int i = 0; i < 3; i++) {
    const int tag = fp_ops[i].tag;
    if (tag == cfg_->zero_tag || fp_ops[i].hint != 0 || cfg_->bank_of(tag) != cfg_->bank_of(fp_ops[0].tag))
      one_bank = false;
    for (int j = 0; j < i; j++)
      if (fp_ops[j].tag == tag) one_bank = false;
  }
  u.fp3_one_bank = one_bank;
  if (!one_bank || u.attempts > 0) return;
  stats_.fp3_first[slot]++;
  if (cycle_ - fp3_served_at_[slot] <= 1) stats_.fp3_back_to_back[slot]++;
}

void AlpEnv::fp3_on_replay(const UopP& p, const IssueRec& rec) {
  Uop& u = *p;
  for (const auto& sr : rec.slots) {
    if (sr.u != p || sr.cls != 1) continue;
    // a retry in a slot that another micro-op holds gets no fill
    const bool other = fp3_owner_[sr.slot] && fp3_owner_[sr.slot] != p;
    if (sr.ops.size() == 3 && !(u.fp3_slot >= 0 && fp3_owner_[u.fp3_slot] == p) && !(other && u.attempts > 0)) {
      u.fp3_slot = sr.slot;
      fp3_owner_[sr.slot] = p;
      for (auto& op : sr.ops) fp3_maybe_[sr.slot].push_back(op.tag);
    }
    if (sr.fp3_sure && fp3_owner_[sr.slot] == p) {
      fp3_sure_[sr.slot] = true;
      fp3_fill_at_[sr.slot] = cycle_;
    }
  }
  if (u.fp3_slot < 0 || fp3_owner_[u.fp3_slot] != p || u.last_slots[0]) return;
  stats_.fp3_attempts_max = std::max<long>(stats_.fp3_attempts_max, u.fp3_attempts);
  if (u.fp3_timed) stats_.fp3_timed_max = std::max<long>(stats_.fp3_timed_max, u.fp3_attempts);
  if (k_.fp3_bound > 0 && u.fp3_timed && u.fp3_attempts >= k_.fp3_bound)
    fail("three-source micro-op seq " + std::to_string(u.seq) + " replayed on attempt " +
         std::to_string(u.fp3_attempts) + " in FP slot " + std::to_string(u.fp3_slot) + ", retried there first, bound " +
         std::to_string(k_.fp3_bound));
}

void AlpEnv::fp3_on_served(const UopP& p) {
  Uop& u = *p;
  if (u.fp3_slot < 0 || fp3_owner_[u.fp3_slot] != p) return;
  const int s = u.fp3_slot;
  // served in another slot, the fill entries stay held until a redirect
  if (k_.fp3_breach > 0 && !((u.last_slots[1] >> s) & 1)) return;
  fp3_owner_[s].reset();
  fp3_sure_[s] = false;
  fp3_maybe_[s].clear();
  fp3_served_at_[s] = cycle_;
  if (u.last_slots[0]) return;
  stats_.fp3_served++;
  stats_.fp3_attempts_max = std::max<long>(stats_.fp3_attempts_max, u.fp3_attempts);
  if (u.fp3_timed) {
    stats_.fp3_timed_served++;
    stats_.fp3_timed_max = std::max<long>(stats_.fp3_timed_max, u.fp3_attempts);
  }
  if (u.fp3_one_bank) stats_.fp3_fills++;
}

// END OF CYCLE ACCOUNTING
void AlpEnv::review_cycle_end() {
  // parked state of this cycle
  if (park_active()) {
    const int t = k_.park_thread;
    parked_now_ = park_detect(t);
    parked_run_ = parked_now_ ? parked_run_ + 1 : 0;
    if (parked_now_) {
      stats_.parked_cycles++;
      const int other = 1 - t;
      const bool other_accepted = k_.threads == 2 && presented_tid_ == other && rdy_[other] && !redirect_[other];
      if (other_accepted) {
        int n = 0;
        for (const auto& p : threads_[other].accepted.back().slots) n += static_cast<bool>(p);
        if (n == cfg_->rn_width) stats_.parked_other_full++;
      }
    }
  }

  // fill entries of a redirected thread are free from the next cycle
  for (int t = 0; t < k_.threads; t++) {
    if (!redirect_[t]) continue;
    for (int s = 0; s < cfg_->rd_slots[1]; s++) {
      const UopP& o = fp3_owner_[s];
      if (!o || o->tid != t) continue;
      o->fp3_attempts = 0;
      o->fp3_timed = false;
      fp3_sure_[s] = false;
      fp3_maybe_[s].clear();
      if (o->squashed || (k_.fp3_breach > 0 && !o->needs_issue)) {
        fp3_owner_[s].reset();
        fp3_free_at_[s] = cycle_ + 1;
      }
    }
  }

  if (k_.fp3_slot_rule) {
    long live = 0;
    for (const auto& p : pool_) {
      if (p->squashed || !p->needs_issue) continue;
      int n = 0;
      for (int k = 0; k < 3; k++) n += p->d.src[k].valid && p->d.src[k].fp;
      live += n == 3;
    }
    stats_.fp3_live_max = std::max(stats_.fp3_live_max, live);
  }
}

// BROKEN SLOT RULE
// With --fp3-breach the issue model breaks the slot rule on purpose: an owner
// is retried in another slot, and a first attempt takes a slot that another
// micro-op holds. With one FP slot the owner is held back instead, so that a
// first attempt can take its slot. -1 leaves the slot to the rule, -2 keeps the
// micro-op back this cycle.
int AlpEnv::fp3_breach_slot(const UopP& p, uint64_t taken) {
  const Uop& u = *p;
  const int slots = cfg_->rd_slots[1];
  if (u.fp3_slot >= 0 && fp3_owner_[u.fp3_slot] == p) {
    if (!chance(k_.fp3_breach)) return -1;
    if (slots < 2) return -2;
    for (int s = 0; s < slots; s++)
      if (s != u.fp3_slot && !((taken >> s) & 1)) return s;
    return -1;
  }
  if (u.attempts > 0 || !chance(k_.fp3_breach)) return -1;
  for (int s = 0; s < slots; s++)
    if (fp3_owner_[s] && fp3_owner_[s] != p && !((taken >> s) & 1)) return s;
  return -1;
}

// Three reads of one bank surely need three ports when the FP cache holds
// fills only, none of the tags may sit in fill entries, every producer was
// accepted at least four cycles before (so neither the writeback stage nor the
// queue holds it), the bank is on and no other FP slot reads that bank.
bool AlpEnv::fp3_sure_fill(const SlotRec& sr) const {
  if (k_.cache_fp) return false;
  const int bank = cfg_->bank_of(sr.ops[0].tag);
  for (int i = 0; i < 3; i++) {
    const Operand& op = sr.ops[i];
    if (op.tag == cfg_->zero_tag || op.hint != 0 || cfg_->bank_of(op.tag) != bank) return false;
    if (op.producer_wb < 0 || op.producer_wb > cycle_ - 4) return false;
    for (int j = 0; j < i; j++)
      if (sr.ops[j].tag == op.tag) return false;
  }
  if (bank_closed(1, bank)) return false;
  for (int s = 0; s < cfg_->rd_slots[1]; s++)
    for (int tag : fp3_maybe_[s])
      for (auto& op : sr.ops)
        if (op.tag == tag) return false;
  return true;
}

// A first-attempt three-source micro-op in a slot that surely holds the fill
// entries of another micro-op sets FILL_SLOT and takes the entries over.
void AlpEnv::fp3_note_breaches(IssueRec& rec) {
  for (auto& sr : rec.slots) {
    if (sr.cls != 1 || !sr.fp3_sure) continue;
    const int bank = cfg_->bank_of(sr.ops[0].tag);
    for (auto& other : rec.slots)
      if (&other != &sr && other.cls == 1)
        for (auto& op : other.ops)
          if (op.tag != cfg_->zero_tag && op.hint == 0 && cfg_->bank_of(op.tag) == bank) sr.fp3_sure = false;
  }
  for (auto& sr : rec.slots) {
    if (sr.cls != 1 || sr.ops.size() != 3 || sr.u->attempts != 0) continue;
    const UopP owner = fp3_owner_[sr.slot];
    if (!owner || owner == sr.u) continue;
    bool three = true;
    for (auto& op : sr.ops) three &= op.hint != 2 && op.tag != cfg_->zero_tag;
    const long fill = fp3_fill_at_[sr.slot];
    if (three && fp3_sure_[sr.slot] && cycle_ > fill && last_redirect_[owner->tid] < fill - 1) {
      stats_.fp3_breaches++;
      expected_errors |= kErrFillSlot;
      for (auto& other : rec.slots)
        if (other.u == owner && other.cls == 1 && other.slot != sr.slot) stats_.fp3_breach_pairs++;
      if (k_.trace)
        std::printf("TRACE %ld FP slot %d held by seq %lu taken by first attempt seq %lu\n", cycle_, sr.slot,
                    static_cast<unsigned long>(owner->seq), static_cast<unsigned long>(sr.u->seq));
    }
    fp3_sure_[sr.slot] = false;
    fp3_owner_[sr.slot] = sr.u;
    sr.u->fp3_slot = sr.slot;
    for (auto& op : sr.ops) fp3_maybe_[sr.slot].push_back(op.tag);
  }
}


// MOVE CHAINS
// A link is the first move of a group that stays in its class. It continues
// the chain of the group shown in the cycle before, of the same thread, when it
// reads that link's destination or re-reads that link's source. The root's
// count is taken before the first link.
void AlpEnv::note_chain(int tid, const Thread::Group& g, bool before) {
  if (!before) {
    if (chain_link_ < 0) return;
    const Uop& u = *g.slots[chain_link_];
    if (!u.elim && model_.move_en && chain_len_ >= 2) {
      stats_.chain_saturated++;
      // the link was in the second rename stage while the other thread's mispredict was presented
      if (last_mispredict_cycle_ == cycle_ - 1) stats_.chain_mispredict_sat++;
    }
    return;
  }
  chain_link_ = -1;
  for (std::size_t s = 0; s < g.slots.size() && chain_link_ < 0; s++) {
    const UopP& p = g.slots[s];
    if (!p || !p->d.move || !p->d.dst.valid || !p->d.src[0].valid || p->d.src[0].fp != p->d.dst.fp) continue;
    if (!p->d.src[0].fp && p->d.src[0].num == 0) continue;
    chain_link_ = static_cast<int>(s);
  }
  if (chain_link_ < 0) return;
  const Uop& u = *g.slots[chain_link_];
  const int src = u.d.src[0].index();
  const int dst = u.d.dst.index();
  int mode = 0;
  if (chain_tid_ == tid && chain_cycle_ == cycle_ - 1) {
    if (src == chain_dst_ && chain_mode_ != 2)
      mode = 1;
    else if (src == chain_src_ && chain_mode_ != 1)
      mode = 2;
  }
  if (mode) {
    chain_len_++;
    chain_mode_ = mode;
  } else {
    chain_len_ = 1;
    chain_mode_ = 0;
    chain_count_ = model_.count_of(u.d.src[0].fp, model_.spec_map(tid, src));
  }
  chain_src_ = src;
  chain_dst_ = dst;
  chain_tid_ = tid;
  chain_cycle_ = cycle_;
  stats_.chain_reach[std::min(chain_len_, 7)]++;
  if (chain_len_ == 3) {
    stats_.chain_start[std::min(chain_count_, 7)]++;
    if (chain_mode_ == 2) stats_.chain_reread++;
  }
}

// BANK OCCUPANCY
void AlpEnv::note_bank_live() {
  for (int c = 0; c < 2; c++) {
    if (bank_live_[c].empty()) bank_live_[c].assign(cfg_->num_banks, -1000);
    for (int b = 0; b < cfg_->num_banks; b++)
      for (int e = 0; e < cfg_->bank_regs[c]; e++)
        if (model_.reg(c, (b << cfg_->entry_w) | e).count > 0) {
          bank_live_[c][b] = cycle_;
          break;
        }
  }
}

// A register freed one or two cycles after its result was accepted, whose
// array write can land after the free
// A result accepted while its bank was isolated waits in the delayed-write queue until the bank is on, so a release
// before that meets it there.
void AlpEnv::note_release(int cls, int tag, long written) {
  if (!cfg_->tag_in_range(cls, tag) || written < 0 || model_.reg(cls, tag).count != 0) return;
  if (power_.isolated_since(cls, cfg_->bank_of(tag), written)) {
    stats_.stale_queued_frees++;
    stale_queued_[cls][tag] = 1;
  }
  if (cycle_ - written > 2) return;
  stats_.stale_frees++;
  stale_free_[cls][tag] = cycle_;
}

// REDIRECT PHASES
// After ordinary traffic and a drain, traffic runs with commits held, so
// every redirect only kills and squashes. A flush of every thread then returns
// the speculative state to the commit maps, the model's free registers must
// equal their count before the phase, and the probe checks that the block
// offers every one of them.
bool AlpEnv::kill_phase() {
  // Groups not presented are dropped and decode starts again at their first
  // micro-op, so the thread's values follow the stream.
  auto drop_pending = [this]() {
    for (int t = 0; t < 2; t++) {
      Thread& th = threads_[t];
      for (auto& p : th.pending) {
        if (!p || p->wrong) continue;
        th.pos = std::min(th.pos, p->pos);
        if (th.wbranch == p) {
          th.wbranch.reset();
          th.wrong = false;
        }
      }
      th.has_pending = false;
      th.pending.clear();
    }
  };
  auto values_from_commits = [this]() {
    for (int t = 0; t < 2; t++)
      for (int i = 0; i < 64; i++) threads_[t].lval[i] = threads_[t].arch[i];
  };
  // ordinary traffic first, so the commit maps hold registers
  long start = cycle_;
  while (cycle_ - start < k_.kill_phase_cycles)
    if (!step()) return false;
  decode_on_ = false;
  drop_pending();
  start = cycle_;
  while (work_left() && cycle_ - start < 5000)
    if (!step()) return false;
  if (work_left()) {
    fail("redirect phase: the block did not drain before the phase");
    return false;
  }
  values_from_commits();
  const int before[2] = {model_.free_regs(0), model_.free_regs(1)};

  commit_on_ = false;
  decode_on_ = true;
  const long end = cycle_ + k_.kill_phase_cycles;
  while (cycle_ < end)
    if (!step()) return false;

  // flush until no thread holds a micro-op
  decode_on_ = false;
  drop_pending();
  const double exception = k_.exception;
  const double flush_empty = k_.flush_empty;
  k_.exception = 1;
  k_.flush_empty = 1;
  start = cycle_;
  auto empty = [this]() {
    for (int t = 0; t < k_.threads; t++)
      if (!threads_[t].rob.empty() || !threads_[t].accepted.empty()) return false;
    return true;
  };
  do {
    if (!step()) return false;
    drop_pending();
  } while (!empty() && cycle_ - start < 50);
  k_.exception = exception;
  k_.flush_empty = flush_empty;
  while (work_left() && cycle_ - start < 5000)
    if (!step()) return false;
  if (work_left()) {
    fail("redirect phase: squashes did not drain");
    return false;
  }
  for (int c = 0; c < 2; c++)
    if (model_.free_regs(c) != before[c]) {
      fail(std::string("redirect phase: ") + (c ? "FP" : "integer") + " free registers " +
           std::to_string(model_.free_regs(c)) + " in the model, " + std::to_string(before[c]) + " before the phase");
      return false;
    }
  std::printf("INFO cycle %ld: redirect phase done, free registers %d integer %d FP\n", cycle_, before[0], before[1]);
  if (!free_probe()) return false;
  commit_on_ = true;
  decode_on_ = true;
  return !failed();
}

// Runs the leak check in the middle of a test and puts the traffic back
bool AlpEnv::free_probe() {
  const EnvKnobs saved = k_;
  UopStream* streams[2] = {threads_[0].stream, threads_[1].stream};
  long pos[2] = {threads_[0].pos, threads_[1].pos};
  const bool ok = leak_check();
  k_ = saved;
  for (int t = 0; t < 2; t++) {
    Thread& th = threads_[t];
    th.stream = streams[t];
    th.pos = pos[t];
    th.ended = false;
    th.wrong = false;
    th.wbranch.reset();
    for (int i = 0; i < 64; i++) th.lval[i] = th.arch[i];
  }
  stats_.free_probes++;
  return ok;
}
