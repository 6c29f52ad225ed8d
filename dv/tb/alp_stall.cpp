#include <algorithm>
#include <cstdio>

#include "alp_env.h"

// register offsets used by the power traffic
namespace {
const uint32_t kCtrl = 0x008;
const uint32_t kBankStateInt = 0x020;
const uint32_t kBankStateFp = 0x024;
const uint32_t kCntCtrl = 0x02C;
const uint32_t kGateEn = 0x10;
const uint32_t kRetEn = 0x20;
const int kFirstPowerCounter = 14;
}  // namespace

// LONG-MISS STALL
int AlpEnv::inflight(int tid) const {
  const Thread& th = threads_[tid];
  int n = static_cast<int>(th.rob.size());
  for (auto& g : th.accepted)
    for (auto& p : g.slots) n += static_cast<bool>(p);
  for (auto& p : th.pending) n += static_cast<bool>(p);
  return n;
}

bool AlpEnv::decode_capped(int tid) const {
  return stall_on_ && tid == k_.power.lm_thread && inflight(tid) >= k_.power.lm_inflight;
}

void AlpEnv::update_stall() {
  const PowerKnobs& pk = k_.power;
  if (pk.lm_thread < 0 || pk.lm_cycles <= 0 || !measuring_ || stalls_over_) return;
  const long rel = cycle_ - traffic_start_;
  int active = -1;
  for (int i = 0; i < pk.lm_count; i++) {
    const long s = pk.lm_at + i * (pk.lm_cycles + pk.lm_gap);
    if (rel >= s && rel < s + pk.lm_cycles) active = i;
  }
  if (active >= 0 && !stall_on_) {
    stall_on_ = true;
    stall_index_ = active;
    stall_start_ = cycle_;
    stall_end_ = cycle_ + pk.lm_cycles;
    std::printf("INFO cycle %ld: thread %d stalls on a long miss until %ld\n", cycle_, pk.lm_thread, stall_end_);
    // the oldest micro-op still waiting for its result is the missing load
    miss_pending_ = true;
    for (auto& p : threads_[pk.lm_thread].rob) {
      Uop& u = *p;
      if (u.squashed || u.elim || !u.d.dst.valid || u.wb_cycle >= 0) continue;
      u.miss_until = stall_end_ - pk.lm_result_early;
      miss_pending_ = false;
      break;
    }
    if (active == 0) {
      power_.window(true);
      if (pk.measure) {
        ApbOp clear;
        clear.write = true;
        clear.addr = kCntCtrl;
        clear.data = 2;
        clear.done = [this](uint32_t, bool) { power_.counters_start(cycle_); };
        apb(clear);
      }
    }
  } else if (active < 0 && stall_on_) {
    end_stall();
  }
}

void AlpEnv::end_stall() {
  if (!stall_on_) return;
  stall_on_ = false;
  miss_pending_ = false;
  std::printf("INFO cycle %ld: thread %d long-miss stall ends\n", cycle_, k_.power.lm_thread);
  for (int t = 0; t < 2; t++)
    for (auto& p : threads_[t].rob) p->miss_until = -1;
  for (auto& p : exec_) p->miss_until = -1;
  if (stall_index_ != 0 || !power_.in_window()) return;
  power_.window(false);
  if (!k_.power.measure) return;
  // freeze the counters, read the power ones, then let them run again
  ApbOp freeze;
  freeze.write = true;
  freeze.addr = kCntCtrl;
  freeze.data = 1;
  freeze.done = [this](uint32_t, bool) { power_.counters_stop(cycle_); };
  apb(freeze);
  for (int i = 0; i < 5; i++) {
    ApbOp r;
    r.addr = 0x100 + 4 * (kFirstPowerCounter + i);
    r.done = [this, i](uint32_t data, bool) {
      power_counters_[i] = data;
      if (i == 4) power_.counters_read(power_counters_);
    };
    apb(r);
  }
  ApbOp run;
  run.write = true;
  run.addr = kCntCtrl;
  run.data = 0;
  apb(run);
}

// POWER POLICY TRAFFIC
void AlpEnv::queue_state_read(bool after_reset) {
  for (int c = 1; c >= 0; c--) {
    ApbOp r;
    r.addr = c ? kBankStateFp : kBankStateInt;
    r.done = [this, c](uint32_t data, bool) {
      // every bank is on in the first cycle after reset
      if (cycle_ - 1 == reset_cycle_ && data != 0)
        fail(std::string("BANK_STATE_") + (c ? "FP" : "INT") + " reads " + std::to_string(data) +
             " with its setup phase in the first cycle after reset, expected 0");
      power_.check_state(cycle_ - 1, c, data);
    };
    // after a reset the integer read goes first, so its setup phase is the first cycle
    if (after_reset)
      apb_queue_.push_front(r);
    else
      apb(r);
  }
}

void AlpEnv::power_traffic() {
  const PowerKnobs& pk = k_.power;
  const long rel = cycle_ - traffic_start_;
  hold_now_ = measuring_ && pk.hold_period > 0 && rel % pk.hold_period < pk.hold_len;
  if (!measuring_ || !traffic_) return;
  if (pk.state_reads > 0 && rel % pk.state_reads == 0 && apb_idle()) queue_state_read(false);
  if (pk.policy_toggle > 0 && rel > 0 && rel % pk.policy_toggle == 0 && apb_idle()) {
    // both off, on, gating off, on, retention off, on
    static const int kPattern[6] = {0, 3, 2, 3, 1, 3};
    const int bits = kPattern[toggle_index_++ % 6];
    const bool gate = bits & 1;
    const bool ret = bits & 2;
    ApbOp w;
    w.write = true;
    w.addr = kCtrl;
    w.data = (ctrl_value & ~(kGateEn | kRetEn)) | (gate ? kGateEn : 0) | (ret ? kRetEn : 0);
    // the units see a control write from the cycle after its access phase
    w.done = [this, gate, ret](uint32_t, bool) { power_.policy(cycle_ + 1, gate, ret); };
    apb(w);
  }
}

// a reset taken while a bank is gated, waking or retained, in turn
bool AlpEnv::power_reset_due() {
  const PowerKnobs& pk = k_.power;
  if (power_resets_done_ >= pk.power_resets || !measuring_ || since_reset_ < 150) return false;
  PowerStats& s = power_.stats();
  for (int i = 0; i < 3; i++) {
    const int kind = (power_resets_done_ + i) % 3;
    // take a later kind only when the wanted one has not shown up for a while
    if (i > 0 && since_reset_ < 1500) break;
    if (kind == 0 && power_.any_gated()) {
      s.resets_gated++;
    } else if (kind == 1 && power_.any_waking()) {
      s.resets_waking++;
    } else if (kind == 2 && power_.any_retained()) {
      s.resets_retained++;
    } else {
      continue;
    }
    power_resets_done_++;
    std::printf("INFO cycle %ld: reset with a bank %s\n", cycle_,
                kind == 0 ? "gated" : kind == 1 ? "waking" : "retained");
    return true;
  }
  return false;
}

// A group waits at the input although registers, checkpoints, credit and the thread's walk allow it
void AlpEnv::note_wait() {
  bool waiting = false;
  bool need[2] = {false, false};
  if (traffic_ && measuring_ && decode_on_ && since_reset_ > 3) {
    int groups = 0;
    int branches = 0;
    for (int t = 0; t < k_.threads; t++)
      for (auto& g : threads_[t].accepted) {
        groups++;
        for (auto& p : g.slots) branches += p && p->d.branch;
      }
    const bool credit = credit_granted_ - groups_since_reset_ - groups >= 1;
    const bool ckpts = model_.live_ckpts(0) + model_.live_ckpts(1) + branches + 2 + 2 * cfg_->ckpt_reserve <=
                       cfg_->num_ckpts;
    // free registers in total, and what one group can take at two per bank
    bool regs = true;
    for (int c = 0; c < 2; c++) {
      int total = 0;
      int group = 0;
      for (int b = 0; b < cfg_->num_banks; b++) {
        int n = 0;
        for (int e = 0; e < cfg_->bank_regs[c]; e++) n += model_.reg(c, (b << cfg_->entry_w) | e).count == 0;
        total += n;
        group += std::min(n, 2);
      }
      regs = regs && total >= 2 * cfg_->rn_width && group >= cfg_->rn_width;
    }
    for (int t = 0; t < k_.threads && credit && ckpts && regs; t++) {
      const Thread& th = threads_[t];
      if (rdy_[t] || decode_capped(t) || (th.ended && !th.has_pending)) continue;
      if (th.walk_until >= cycle_ || cycle_ - last_redirect_[t] < 4) continue;
      waiting = true;
      // a group not formed yet may write either class
      if (!th.has_pending) need[0] = need[1] = true;
      for (auto& p : th.pending)
        if (p && p->d.dst.valid) need[p->d.dst.fp] = true;
    }
  }
  power_.on_wait(cycle_, waiting, need[0], need[1]);
}
