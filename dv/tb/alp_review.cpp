#include <algorithm>
#include <cstdio>

#include "alp_env.h"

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
    if (sr.ops.size() == 3 && !(u.fp3_slot >= 0 && fp3_owner_[u.fp3_slot] == p)) {
      u.fp3_slot = sr.slot;
      fp3_owner_[sr.slot] = p;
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
  fp3_owner_[s].reset();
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
      if (o->squashed) {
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
