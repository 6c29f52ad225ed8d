#include <algorithm>
#include <cstdio>
#include <limits>

#include "alp_env.h"
#include "alp_regmap.h"

// LONG-MISS STALL
int AlpEnv::inflight(int tid) const {
  const Thread& th = threads_[tid];
  int n = static_cast<int>(th.rob.size());
  for (auto& g : th.accepted)
    for (auto& p : g.slots) n += static_cast<bool>(p);
  for (auto& p : th.pending) n += static_cast<bool>(p);
  return n;
}

int AlpEnv::accepted_uops(int tid) const {
  const Thread& th = threads_[tid];
  int n = static_cast<int>(th.rob.size());
  for (auto& g : th.accepted)
    for (auto& p : g.slots) n += static_cast<bool>(p);
  return n;
}

bool AlpEnv::decode_capped(int tid) const {
  if (stall_on_ && tid == k_.power.lm_thread) return inflight(tid) >= k_.power.lm_inflight;
  // issue window of the traffic: the next group is presented only if all of it fits
  if (measuring_ && k_.inflight_max > 0) {
    const Thread& th = threads_[tid];
    int group = cfg_->rn_width;
    if (th.has_pending) {
      group = 0;
      for (auto& p : th.pending) group += static_cast<bool>(p);
    }
    if (accepted_uops(tid) + group > k_.inflight_max) return true;
  }
  // the running threads' window, which sets the occupancy of the long-miss run
  return measuring_ && k_.power.run_inflight > 0 && inflight(tid) >= k_.power.run_inflight;
}

void AlpEnv::update_stall() {
  const PowerKnobs& pk = k_.power;
  if (pk.lm_thread < 0 || pk.lm_cycles <= 0 || !measuring_ || stalls_over_) return;
  const long rel = cycle_ - traffic_start_;
  if (pk.stall_report > 0 && rel % pk.stall_report == 0) report_stall("at");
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
    if (pk.stall_report > 0) report_stall("start");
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
  queue_power_counters();
}

// STALL REPORT
// In-flight state of the long-miss thread before this cycle's edge. Every live integer register of the model is
// counted once: mapped by the thread, the destination of a squashed micro-op whose release is still due, or the
// destination of an in-flight micro-op that a younger one has overwritten in the map.
void AlpEnv::report_stall(const char* when) {
  const int t = k_.power.lm_thread;
  const Thread& th = threads_[t];
  int rob_int = 0;
  int rob_written = 0;
  int rob_branches = 0;
  int rob_open_branches = 0;
  for (auto& p : th.rob) {
    rob_int += p->d.dst.valid && !p->d.dst.fp && cfg_->tag_in_range(0, p->dst_tag) && !p->elim;
    rob_written += p->wb_cycle >= 0;
    rob_branches += p->d.branch;
    rob_open_branches += p->d.branch && !p->resolved;
  }
  int groups = 0;
  int group_slots = 0;
  for (auto& g : th.accepted) {
    groups++;
    for (auto& p : g.slots) group_slots += static_cast<bool>(p);
  }
  int pending = 0;
  for (auto& p : th.pending) pending += static_cast<bool>(p);
  std::vector<char> squash_due(cfg_->tag_space(), 0);
  int squash_int = 0;
  for (auto& e : th.squashq)
    if (!e.second->d.dst.fp && cfg_->tag_in_range(0, e.second->dst_tag)) {
      squash_due[e.second->dst_tag] = 1;
      squash_int++;
    }
  std::vector<char> mapped(cfg_->tag_space(), 0);
  for (int i = 1; i < 32; i++) {
    const int tag = model_.spec_map(t, i);
    if (cfg_->tag_in_range(0, tag)) mapped[tag] = 1;
  }
  int live = 0;
  int live_mapped = 0;
  int live_squash = 0;
  for (int b = 0; b < cfg_->num_banks; b++)
    for (int e = 0; e < cfg_->bank_regs[0]; e++) {
      const int tag = (b << cfg_->entry_w) | e;
      if (model_.reg(0, tag).count <= 0) continue;
      live++;
      if (mapped[tag])
        live_mapped++;
      else if (squash_due[tag])
        live_squash++;
    }
  std::printf("STALL %s cycle %ld rel %ld stall %d inflight %d rob %d (int dst %d written %d branches %d "
              "unresolved %d) groups %d slots %d pending %d squash due %d (int %d) ckpts live %d live int %d "
              "(mapped %d squash due %d overwritten %d) renamed %ld mispredicts %ld\n",
              when, cycle_, cycle_ - traffic_start_, stall_on_ ? 1 : 0, inflight(t), static_cast<int>(th.rob.size()),
              rob_int, rob_written, rob_branches, rob_open_branches, groups, group_slots, pending,
              static_cast<int>(th.squashq.size()), squash_int, model_.live_ckpts(t), live, live_mapped, live_squash,
              live - live_mapped - live_squash, model_.renamed_uops, stats_.mispredicts);

  // live registers and power state per integer bank
  const int nb = cfg_->num_banks;
  std::printf("STALL %s cycle %ld integer banks live", when, cycle_);
  for (int b = 0; b < nb; b++) {
    int n = 0;
    for (int e = 0; e < cfg_->bank_regs[0]; e++) n += model_.reg(0, (b << cfg_->entry_w) | e).count > 0;
    std::printf(" %d", n);
  }
  std::printf(" switch_en %lx iso %lx ret %lx\n", static_cast<unsigned long>(get_field(top_->pw_int_switch_en, 0, nb)),
              static_cast<unsigned long>(get_field(top_->pw_int_iso, 0, nb)),
              static_cast<unsigned long>(get_field(top_->pw_int_ret, 0, nb)));
}

// freeze, read the power counters against the ports, run again
void AlpEnv::queue_power_counters() {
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
  run.done = [this](uint32_t, bool) { power_.counters_resume(cycle_); };
  apb(run);
}

// POWER POLICY TRAFFIC
void AlpEnv::queue_state_read(bool after_reset) {
  for (int c = 1; c >= 0; c--) {
    ApbOp r;
    r.addr = c ? kBankStateFp : kBankStateInt;
    r.done = [this, c](uint32_t data, bool) {
      // every bank is gated in the first cycle after reset
      if (since_reset_ == 2) {
        uint32_t gated = 0;
        for (int b = 0; b < cfg_->num_banks; b++) gated |= 2u << (3 * b);
        if (data != gated)
          fail(std::string("BANK_STATE_") + (c ? "FP" : "INT") + " reads " + std::to_string(data) +
               " with its setup phase in the first cycle after reset, expected every bank gated");
      }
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
  if (k_.cache_fp_toggle > 0 && rel > 0 && rel % k_.cache_fp_toggle == 0 && apb_idle()) {
    // FP cache enable flipped, then read back
    ctrl_value ^= kCacheFp;
    const bool on = ctrl_value & kCacheFp;
    ApbOp w;
    w.write = true;
    w.addr = kCtrl;
    w.data = ctrl_value;
    w.done = [this, on](uint32_t, bool) { k_.cache_fp = on; };
    apb(w);
    ApbOp r;
    r.addr = kCtrl;
    const uint32_t want = ctrl_value;
    r.done = [this, want](uint32_t data, bool) {
      if (data != want) fail("CTRL reads " + std::to_string(data) + " after the FP cache toggle, expected " +
                             std::to_string(want));
    };
    apb(r);
    stats_.cache_fp_toggles++;
  }
  if (pk.floor_toggle > 0 && rel > 0 && rel % pk.floor_toggle == 0 && apb_idle()) {
    // one floor register rewritten: a legal pair from the lowest to the reset values or above, and one write in
    // four a pair less than two apart, which must be refused and keep the value
    const int index = rnd(0, kFloorRegs - 1);
    const int wake = rnd(0, cfg_->rn_width + 2);
    const bool bad = rnd(0, 3) == 0;
    const int gate = bad ? rnd(0, wake + 1) : rnd(wake + kFloorMinGap, cfg_->rn_width + 4);
    ApbOp w;
    w.write = true;
    w.addr = kFloorInt + 4 * index;
    w.data = floor_value(gate, wake) | (static_cast<uint32_t>(rng_()) & ~(kFloorGateMask | kFloorWakeMask));
    w.expect_error = power_.floor_refused(w.addr, w.data, w.strb);
    const uint32_t keep = power_.floor_register(index);
    uint32_t want = keep;
    if (!w.expect_error) floor_write(keep, w.data, w.strb, &want);
    apb(w);
    ApbOp r;
    r.addr = w.addr;
    r.done = [this, want, index](uint32_t data, bool) {
      if (data != want)
        fail("floor register " + std::to_string(index) + " reads " + std::to_string(data) + " after a rewrite, expected " +
             std::to_string(want));
    };
    apb(r);
  }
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
  // a reset while a switch acknowledge still lags its enable, turning off and turning on in turn
  if (power_ack_resets_done_ < pk.reset_ack_resets && measuring_ && since_reset_ >= 150) {
    PowerStats& s = power_.stats();
    const bool off_wanted = power_ack_resets_done_ % 2 == 0;
    const bool off = power_.any_off_ack_high();
    const bool on = power_.any_on_ack_low();
    if ((off_wanted && off) || (!off_wanted && on) || (since_reset_ >= 1500 && (off || on))) {
      if (off) s.resets_ack_high++;
      if (on) s.resets_ack_low++;
      power_ack_resets_done_++;
      std::printf("INFO cycle %ld: reset with a switch acknowledge lagging its enable (%s)\n", cycle_,
                  off ? "turning off" : "turning on");
      return true;
    }
  }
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

// GROUP WAITING AT THE INPUT
// Free registers are the model's own, counted in every bank whatever its power state, less the destinations of
// groups still in rename. A register freed in the last three cycles is left out, because the block offers a freed
// register from the second cycle after its release and its ready is registered.
bool AlpEnv::group_covered(int tid, bool* need) {
  const Thread& th = threads_[tid];
  int want[2] = {0, 0};
  int branches = 0;
  if (th.has_pending) {
    for (auto& p : th.pending) {
      if (!p) continue;
      if (p->d.dst.valid && !(p->d.zero && model_.zero_en)) want[p->d.dst.fp]++;
      branches += p->d.branch;
    }
  } else {
    // a group not formed yet may be full and write either class
    want[0] = want[1] = cfg_->rn_width;
    branches = cfg_->ckpt_per_group;
  }
  need[0] = want[0] > 0;
  need[1] = want[1] > 0;
  group_want_[tid][0] = want[0];
  group_want_[tid][1] = want[1];

  int groups = 0;
  int flight_branches[2] = {0, 0};
  int flight_dst[2] = {0, 0};
  for (int t = 0; t < 2; t++)
    for (auto& g : threads_[t].accepted) {
      groups++;
      for (auto& p : g.slots) {
        if (!p) continue;
        flight_branches[t] += p->d.branch;
        if (p->d.dst.valid && !(p->d.zero && model_.zero_en)) flight_dst[p->d.dst.fp]++;
      }
    }
  if (credit_granted_ - groups_since_reset_ - groups < 1) return false;

  int held = 0;
  for (int t = 0; t < 2; t++) held += model_.live_ckpts(t) + flight_branches[t];
  int keep = 0;
  if (k_.threads == 2) {
    const int other = 1 - tid;
    keep = std::max(0, cfg_->ckpt_reserve - model_.live_ckpts(other) - flight_branches[other]);
  }
  if (cfg_->num_ckpts - held - keep < branches) return false;

  for (int c = 0; c < 2; c++) {
    if (!want[c]) continue;
    int free_regs = 0;
    for (int b = 0; b < cfg_->num_banks; b++)
      for (int e = 0; e < cfg_->bank_regs[c]; e++) {
        const AlpModel::Reg& r = model_.reg(c, (b << cfg_->entry_w) | e);
        free_regs += r.count == 0 && r.freed <= cycle_ - 3;
      }
    if (free_regs - flight_dst[c] < want[c]) return false;
  }
  return true;
}

// Before the edge: which thread has a group waiting and whether it is covered, the rename figure, and the free
// registers for the wake check
void AlpEnv::note_group_wait() {
  rename_counted_ = false;
  const bool active = traffic_ && measuring_ && decode_on_ && !hold_decode_ && since_reset_ > 3;
  bool covered_ready = false;
  bool covered_any = false;
  for (int t = 0; t < 2; t++) {
    group_waits_[t] = group_cover_[t] = false;
    group_need_[t][0] = group_need_[t][1] = false;
    if (!active || t >= k_.threads) continue;
    Thread& th = threads_[t];
    if (decode_capped(t)) continue;
    if (k_.form_early && !th.has_pending && !th.ended && !redirect_[t]) form_group(t);
    if (th.ended && !th.has_pending) continue;
    group_waits_[t] = true;
    // a walk, a recent redirect or the stall model holds the thread for reasons of its own
    if (th.walk_until >= cycle_ || cycle_ - last_redirect_[t] < 4 || redirect_[t]) continue;
    group_cover_[t] = group_covered(t, group_need_[t]);
    if (!group_cover_[t]) continue;
    covered_any = true;
    covered_ready |= rdy_[t] != 0;
  }

  // A covered cycle counts unless decode sat idle with a ready thread. The two-per-bank test needs the banks of the
  // groups ahead, which show on the output a cycle or two later, so the cycle is recorded and counted then.
  if (covered_any && cycle_ - reset_cycle_ > k_.warmup) {
    RenameRecord r;
    r.cycle = cycle_;
    r.presented = presented_tid_;
    for (int t = 0; t < 2; t++) {
      r.cover[t] = group_cover_[t];
      r.ready[t] = rdy_[t] != 0;
      for (int c = 0; c < 2; c++) r.want[t][c] = group_want_[t][c];
    }
    const int p = presented_tid_;
    if (p >= 0 && rdy_[p] && !redirect_[p])
      for (auto& u : threads_[p].pending) r.uops += static_cast<bool>(u);
    for (int c = 0; c < 2; c++) {
      r.free_regs[c].assign(cfg_->num_banks, 0);
      for (int b = 0; b < cfg_->num_banks; b++)
        for (int e = 0; e < cfg_->bank_regs[c]; e++) {
          const AlpModel::Reg& reg = model_.reg(c, (b << cfg_->entry_w) | e);
          r.free_regs[c][b] += reg.count == 0 && reg.freed <= cycle_ - 3;
        }
    }
    for (int t = 0; t < 2; t++)
      for (auto& g : threads_[t].accepted) r.ahead.push_back({t, g.accept_cycle});
    r.stall_window = stall_on_ && power_.in_window();
    rename_records_.push_back(r);
  }
  resolve_rename(false);

  // The model drops a count in the cycle of its release, while the block's count reaches zero at the end of the
  // cycle after it, so a register released in the cycle before is still live in this one.
  if (k_.power.check_wakes) {
    FreeView v;
    v.cycle = cycle_;
    for (int c = 0; c < 2; c++) {
      v.free_regs[c].assign(cfg_->num_banks, 0);
      v.just_freed[c].assign(cfg_->num_banks, 0);
      for (int b = 0; b < cfg_->num_banks; b++)
        for (int e = 0; e < cfg_->bank_regs[c]; e++) {
          const AlpModel::Reg& r = model_.reg(c, (b << cfg_->entry_w) | e);
          if (r.count != 0) continue;
          if (r.freed >= cycle_ - 1)
            v.just_freed[c][b]++;
          else
            v.free_regs[c][b]++;
        }
    }
    const Thread::Group* young = nullptr;
    int owner = -1;
    int ahead = 0;
    for (int t = 0; t < k_.threads; t++)
      for (auto& g : threads_[t].accepted) {
        if (g.accept_cycle >= cycle_) continue;
        v.rn1_groups++;
        int need[2] = {0, 0};
        int branches = 0;
        for (auto& p : g.slots) {
          if (!p) continue;
          if (p->d.dst.valid && !(p->d.zero && model_.zero_en)) need[p->d.dst.fp]++;
          branches += p->d.branch;
        }
        for (int c = 0; c < 2; c++) v.need_max[c] = std::max(v.need_max[c], need[c]);
        if (!young || g.accept_cycle > young->accept_cycle) {
          young = &g;
          owner = t;
          v.young_need[0] = need[0];
          v.young_need[1] = need[1];
        }
      }
    // the youngest group can wait only for registers when credit and checkpoints cover it and no walk or redirect
    // holds its thread
    if (young) {
      int ahead_branches[2] = {0, 0};
      int young_branches = 0;
      for (auto& p : young->slots) young_branches += p && p->d.branch;
      for (int t = 0; t < k_.threads; t++)
        for (auto& g : threads_[t].accepted) {
          if (&g == young || g.accept_cycle >= cycle_) continue;
          ahead++;
          for (auto& p : g.slots) ahead_branches[t] += p && p->d.branch;
        }
      const int held = model_.live_ckpts(0) + model_.live_ckpts(1) + ahead_branches[0] + ahead_branches[1];
      int keep = 0;
      if (k_.threads == 2)
        keep = std::max(0, cfg_->ckpt_reserve - model_.live_ckpts(1 - owner) - ahead_branches[1 - owner]);
      const bool credit = credit_granted_ - groups_since_reset_ - (ahead + 1) >= 0;
      const bool ckpts = cfg_->num_ckpts - held - keep >= young_branches;
      const Thread& th = threads_[owner];
      v.young_only_registers = credit && ckpts && th.walk_until < cycle_ - 1 && cycle_ - last_redirect_[owner] >= 4 &&
                               !redirect_[owner];
    }
    power_.note_free(v);
  }
}

// RENAME FIGURE
// A recorded cycle counts when a covered group's destinations of each class fit in what one group can take from the
// offered banks of the next cycle, its first rename stage: the sum over those banks of the free registers, less the
// new tags of the groups ahead, capped at two. A bank whose iso rises up to three cycles after that was decided for
// an entry by then and is not offered. A group ahead that a redirect kills holds nothing. A destination ahead that
// takes no new tag (an eliminated move or a zero idiom) is not taken off any bank.
void AlpEnv::note_shown_banks(int tid, long accept_cycle, const std::vector<UopP>& slots) {
  std::vector<int>& banks = shown_banks_[{tid, accept_cycle}];
  std::vector<std::pair<int, int>>& tags = shown_tags_[{tid, accept_cycle}];
  shown_cycle_[{tid, accept_cycle}] = cycle_;
  banks.assign(2 * cfg_->num_banks, 0);
  tags.clear();
  for (auto& p : slots)
    if (p && p->d.dst.valid && !p->elim && cfg_->tag_in_range(p->d.dst.fp, p->dst_tag)) {
      banks[p->d.dst.fp * cfg_->num_banks + cfg_->bank_of(p->dst_tag)]++;
      tags.push_back({p->d.dst.fp, p->dst_tag});
    }
}

void AlpEnv::resolve_rename(bool all) {
  while (!rename_records_.empty()) {
    const RenameRecord& r = rename_records_.front();
    if (!all && cycle_ < r.cycle + 5) break;
    bool waiting = false;
    for (auto& a : r.ahead) {
      if (shown_banks_.count(a)) continue;
      for (auto& g : threads_[a.first].accepted) waiting |= g.accept_cycle == a.second;
    }
    if (waiting && !all && cycle_ < r.cycle + 64) break;
    bool cover[2] = {false, false};
    bool covered_any = false;
    bool covered_ready = false;
    for (int t = 0; t < 2; t++) {
      if (!r.cover[t]) continue;
      cover[t] = true;
      for (int c = 0; c < 2 && cover[t]; c++) {
        if (!r.want[t][c]) continue;
        int capacity = 0;
        for (int b = 0; b < cfg_->num_banks; b++) {
          const int offered = power_.offered_at(r.cycle + 1, c, b);
          if (offered < 0) cover[t] = false;
          if (offered != 1 || power_.iso_rose_in(c, b, r.cycle + 2, r.cycle + 4)) continue;
          int held = 0;
          for (auto& a : r.ahead) {
            auto it = shown_banks_.find(a);
            if (it != shown_banks_.end()) held += it->second[c * cfg_->num_banks + b];
          }
          capacity += std::min(std::max(r.free_regs[c][b] - held, 0), 2);
        }
        if (capacity < r.want[t][c]) cover[t] = false;
      }
      covered_any |= cover[t];
      covered_ready |= cover[t] && r.ready[t];
    }
    if (covered_any && (r.presented >= 0 || !covered_ready)) {
      stats_.rename_counted_cycles++;
      if (!covered_ready) stats_.rename_counted_ready_low++;
      stats_.rename_counted_uops += r.uops;
      if (r.stall_window) {
        stats_.lm_counted_cycles++;
        stats_.lm_counted_uops += r.uops;
      }
      if (!covered_ready && k_.trace) {
        std::printf("TRACE %ld counted rename cycle with ready low, integer free per bank", r.cycle);
        for (int b = 0; b < cfg_->num_banks; b++) {
          int held = 0;
          for (auto& a : r.ahead) {
            auto it = shown_banks_.find(a);
            if (it != shown_banks_.end()) held += it->second[b];
          }
          std::printf(" %d-%d", r.free_regs[0][b], held);
        }
        std::printf(", need %d %d, groups ahead %zu\n", r.want[0][0], r.want[1][0], r.ahead.size());
      }
    } else if (r.cover[0] || r.cover[1]) {
      stats_.rename_two_per_bank++;
    }
    rename_records_.pop_front();
  }
  // groups ahead of no record left are forgotten
  long oldest = rename_records_.empty() ? cycle_ : rename_records_.front().cycle;
  if (!wait_records_.empty()) oldest = std::min(oldest, wait_records_.front().cycle);
  for (auto it = shown_banks_.begin(); it != shown_banks_.end();)
    it = it->second.empty() || it->first.second < oldest - 128 ? shown_banks_.erase(it) : std::next(it);
  for (auto it = shown_tags_.begin(); it != shown_tags_.end();)
    it = it->first.second < oldest - 128 ? shown_tags_.erase(it) : std::next(it);
  for (auto it = shown_cycle_.begin(); it != shown_cycle_.end();)
    it = it->second < oldest - 128 ? shown_cycle_.erase(it) : std::next(it);
  for (auto it = killed_at_.begin(); it != killed_at_.end();)
    it = it->second < oldest - 128 ? killed_at_.erase(it) : std::next(it);
}

// After the edge: a covered group whose thread's ready is low, and whether the wait is a wake stall. The verdict
// needs the banks of the groups ahead, which show on the output a cycle or two later, so it is given then.
void AlpEnv::note_wait() {
  bool waiting = false;
  for (int t = 0; t < k_.threads; t++)
    if (group_waits_[t] && group_cover_[t] && !rdy_[t]) waiting = true;
  // the first wakes after a reset are not counted
  const bool counted = since_reset_ - 1 >= k_.power.reset_window;
  note_blame(waiting, counted);
  note_closing();
  resolve_waits(false);
}

// WAKE STALL BLAME
// A cycle is a wake stall when rename takes no group, a thread has a group at
// the input and its ready low, and the group in the first rename stage waits
// only because the offer falls short of its destinations in a class while a
// bank of that class that is not offered has free registers, and no class is
// short with every bank offered. Nothing else may hold that group: no walk or
// recent redirect of the waiting thread, credit and checkpoints enough, and the
// model's free registers in the whole file enough. Free registers are the
// model's, per bank, freed at least three cycles before, less the new tags of
// the groups ahead of it (in the second stage). The offered banks are those on,
// waking or leaving retention at the ports. Which group was in the first stage
// shows only once the groups in rename have shown or been killed, so every
// group in rename is recorded and the verdict is given then.
AlpEnv::WaitGroup AlpEnv::wait_group(int tid, const Thread::Group& g) const {
  WaitGroup w;
  w.tid = tid;
  w.accept = g.accept_cycle;
  for (auto& u : g.slots) {
    if (!u) continue;
    if (u->d.dst.valid && !(u->d.zero && model_.zero_en)) w.want[u->d.dst.fp]++;
    w.branches += u->d.branch;
  }
  return w;
}

void AlpEnv::note_blame(bool waiting, bool counted) {
  WaitRecord r;
  r.cycle = cycle_;
  r.waiting = waiting;
  r.counted = counted;
  wait_records_.push_back(r);
  WaitRecord& w = wait_records_.back();

  // rename takes no group in this cycle
  const int p = presented_tid_;
  if (p >= 0 && rdy_[p] && !redirect_[p]) return;
  bool held = false;
  for (int t = 0; t < k_.threads; t++) {
    if (!group_waits_[t] || rdy_[t]) continue;
    if (threads_[t].walk_until >= cycle_ || cycle_ - last_redirect_[t] < 4 || redirect_[t]) continue;
    held = true;
  }
  if (!held) return;

  // every group in rename in this cycle, those killed in it included, oldest first
  for (int t = 0; t < 2; t++)
    for (auto& g : threads_[t].accepted)
      if (g.accept_cycle < cycle_) w.groups.push_back(wait_group(t, g));
  if (killed_now_cycle_ == cycle_) w.groups.insert(w.groups.end(), killed_now_.begin(), killed_now_.end());
  if (w.groups.empty()) return;
  std::sort(w.groups.begin(), w.groups.end(),
            [](const WaitGroup& a, const WaitGroup& b) { return a.accept < b.accept; });

  // a credit granted in this cycle can be taken from the next
  w.credit = credit_granted_ - (credit_now_ ? 1 : 0) - groups_since_reset_;
  for (int t = 0; t < 2; t++) w.live_ckpts[t] = model_.live_ckpts(t);

  // free registers and the offer per bank
  for (int c = 0; c < 2; c++) {
    w.free_regs[c].assign(cfg_->num_banks, 0);
    w.free_tags[c].assign(cfg_->num_banks << cfg_->entry_w, 0);
    w.offered[c].assign(cfg_->num_banks, 0);
    for (int b = 0; b < cfg_->num_banks; b++) {
      for (int e = 0; e < cfg_->bank_regs[c]; e++) {
        const int tag = (b << cfg_->entry_w) | e;
        const AlpModel::Reg& reg = model_.reg(c, tag);
        const bool free_reg = reg.count == 0 && reg.freed <= cycle_ - 3;
        w.free_regs[c][b] += free_reg;
        w.free_tags[c][tag] = free_reg;
      }
      w.offered[c][b] = power_.offered(c, b);
    }
  }
  w.open = true;
}

// A bank whose iso rises now was decided for an entry four cycles before, and was closed to the offer from the cycle
// after, so the open records of the three cycles before count it as not offered. A wake can take back a bank that is
// closing for gating or retention, so a group short on it is a wake stall.
void AlpEnv::note_closing() {
  for (int c = 0; c < 2; c++)
    for (int b = 0; b < cfg_->num_banks; b++) {
      if (!power_.iso_rose_in(c, b, cycle_, cycle_)) continue;
      for (auto& r : wait_records_) {
        if (r.cycle < cycle_ - 3 || r.cycle >= cycle_ || !r.open) continue;
        if (static_cast<int>(r.offered[c].size()) > b) r.offered[c][b] = 0;
      }
    }
}

// Groups pass the first rename stage one at a time, in the order they were
// accepted, and the second stage never stalls. A group shown in C left the
// first stage in C-2, so in cycle X the groups shown in X+1 are in the second
// stage, and the first group in acceptance order that is not shown by X+1 is
// in the first stage. A group killed in X two or more cycles after it was
// accepted may have been in the second stage instead, with the next group in
// the first, so both are judged. A later group that shows before the first one
// left (parked for checkpoints) may have held the first stage too. The cycle
// is a wake stall only if it is one for every group that may have been in the
// first stage.
bool AlpEnv::wake_blame(const WaitRecord& r) const {
  const long x = r.cycle;
  const long never = std::numeric_limits<long>::max();
  struct Seen {
    const WaitGroup* group;
    long shown;   // cycle on the output, or never
    long killed;  // kill cycle, X when unknown (lost to a reset), or -1
  };
  std::vector<Seen> seen;
  for (auto& g : r.groups) {
    Seen s{&g, never, -1};
    const std::pair<int, long> key{g.tid, g.accept};
    auto shown = shown_cycle_.find(key);
    auto killed = killed_at_.find(key);
    if (shown != shown_cycle_.end()) {
      s.shown = shown->second;
    } else if (killed != killed_at_.end()) {
      s.killed = killed->second;
    } else {
      bool live = false;
      for (auto& a : threads_[g.tid].accepted) live |= a.accept_cycle == g.accept;
      if (!live) s.killed = x;
    }
    seen.push_back(s);
  }

  bool second_known = false;
  for (auto& s : seen) second_known |= s.shown == x + 1;
  std::vector<const WaitGroup*> ahead;
  std::vector<const WaitGroup*> maybe_ahead;
  std::vector<const WaitGroup*> first;
  long first_left = never;
  for (auto& s : seen) {
    if (s.shown <= x + 1) {
      ahead.push_back(s.group);
      continue;
    }
    if (first_left != never || (!first.empty() && maybe_ahead.empty())) {
      // behind the first group, unless it overtook it
      if (s.shown != never && s.shown < first_left) first.push_back(s.group);
      continue;
    }
    first.push_back(s.group);
    if (first.size() == 1 && s.killed == x && !second_known && s.group->accept <= x - 2) {
      maybe_ahead.push_back(s.group);
      continue;
    }
    first_left = s.killed >= 0 ? s.killed + 2 : s.shown;
  }
  if (first.empty()) return false;

  for (auto* g : first) {
    std::vector<const WaitGroup*> before = ahead;
    for (auto* m : maybe_ahead)
      if (m != g) before.push_back(m);
    if (k_.trace)
      std::printf("TRACE %ld blame judges the group of thread %d accepted in %ld, %zu ahead, %zu may have held the "
                  "first stage\n",
                  x, g->tid, g->accept, before.size(), first.size());
    if (!offer_blame(r, *g, before)) return false;
  }
  return true;
}

// A group ahead that never shows (killed in rename or by a reset) may have held
// a candidate in an offered bank for each of its destinations, or none, since an
// eliminated move takes no tag. Its banks are unknown, so the cycle is a wake
// stall only if it is one whatever it held. It holds a credit and its branches'
// checkpoints in any case.
bool AlpEnv::offer_blame(const WaitRecord& r, const WaitGroup& group,
                         const std::vector<const WaitGroup*>& ahead) const {
  // credit and checkpoints
  if (r.credit - static_cast<int>(ahead.size()) < 1) return false;
  int ahead_branches[2] = {0, 0};
  for (auto* a : ahead) ahead_branches[a->tid] += a->branches;
  const int live = r.live_ckpts[0] + r.live_ckpts[1] + ahead_branches[0] + ahead_branches[1];
  int keep = 0;
  if (k_.threads == 2) {
    const int other = 1 - group.tid;
    keep = std::max(0, cfg_->ckpt_reserve - r.live_ckpts[other] - ahead_branches[other]);
  }
  if (cfg_->num_ckpts - live - keep < group.branches) return false;

  bool blamed = false;
  bool held_by_offer = false;
  for (int c = 0; c < 2; c++) {
    if (!group.want[c]) continue;
    std::vector<int> taken(cfg_->num_banks, 0);
    int unknown = 0;
    for (auto* a : ahead) {
      auto it = shown_tags_.find({a->tid, a->accept});
      if (it == shown_tags_.end()) {
        unknown += a->want[c];
        continue;
      }
      // a tag freed after this cycle was picked later and takes nothing from the registers counted here
      for (auto& t : it->second)
        if (t.first == c && r.free_tags[c][t.second]) taken[cfg_->bank_of(t.second)]++;
    }
    int total = 0;
    int capacity = 0;
    int offered = 0;
    bool usable = false;
    for (int b = 0; b < cfg_->num_banks; b++) {
      const int n = std::max(r.free_regs[c][b] - taken[b], 0);
      total += n;
      if (r.offered[c][b]) {
        capacity += std::min(n, 2);
        offered += n;
      } else if (n > 0) {
        usable = true;
      }
    }
    if (total - unknown < group.want[c]) return false;
    const bool surely_short = capacity < group.want[c];
    const bool maybe_short = capacity - unknown < group.want[c] || offered - unknown < group.want[c];
    if (surely_short && usable) blamed = true;
    // a class short with every bank offered holds the group whatever the other class's banks do
    if (maybe_short && !usable) held_by_offer = true;
    if (k_.trace) {
      std::printf("TRACE %ld %s offer %s: need %d capacity %d offered free %d, %s, groups ahead %zu, free less ahead per bank",
                  r.cycle, c ? "FP" : "integer", surely_short ? "short" : maybe_short ? "maybe short" : "covers",
                  group.want[c], capacity, offered,
                  usable ? "a bank not offered has free registers" : "every bank with free registers offered",
                  ahead.size());
      for (int b = 0; b < cfg_->num_banks; b++)
        std::printf(" %d-%d%s", r.free_regs[c][b], taken[b], r.offered[c][b] ? "" : "o");
      std::printf(", ahead not shown %d\n", unknown);
    }
  }
  return blamed && !held_by_offer;
}

// Verdicts in cycle order, each once the groups in rename in its cycle have shown or left rename
void AlpEnv::resolve_waits(bool all) {
  while (!wait_records_.empty()) {
    const WaitRecord& r = wait_records_.front();
    if (r.open && !all && cycle_ < r.cycle + 64) {
      // entries whose iso rises up to three cycles later show first
      if (cycle_ < r.cycle + 3) break;
      bool pending = false;
      for (auto& g : r.groups) {
        if (shown_cycle_.count({g.tid, g.accept})) continue;
        for (auto& a : threads_[g.tid].accepted) pending |= a.accept_cycle == g.accept;
      }
      if (pending) break;
    }
    const bool blamed = r.open && wake_blame(r);
    if (blamed && k_.trace) std::printf("TRACE %ld wake stall\n", r.cycle);
    power_.on_wait(r.cycle, r.waiting || blamed, blamed, r.counted);
    wait_records_.pop_front();
  }
}

// BLAME CASES
// Fixed bank states with the verdict the rule gives, checked before the run. Unless a case says otherwise, the
// group in the first rename stage in cycle X was accepted in X-1 and shows in X+2, and the group ahead of it was
// accepted in X-2 and shows in X+1 with one integer tag in bank 2.
bool AlpEnv::blame_cases() {
  const int nb = cfg_->num_banks;
  const long x = -1000;
  const std::pair<int, long> ahead = {0, x - 2};
  const std::pair<int, long> first = {0, x - 1};
  auto group = [](int tid, long accept, int want_int, int want_fp) {
    WaitGroup g;
    g.tid = tid;
    g.accept = accept;
    g.want[0] = want_int;
    g.want[1] = want_fp;
    return g;
  };
  auto blank = [&]() {
    WaitRecord r;
    r.cycle = x;
    r.open = true;
    r.credit = 4;
    for (int c = 0; c < 2; c++) {
      r.free_regs[c].assign(nb, 0);
      r.free_tags[c].assign(nb << cfg_->entry_w, 1);
      r.offered[c].assign(nb, 1);
    }
    r.groups.push_back(group(ahead.first, ahead.second, 1, 0));
    r.groups.push_back(group(first.first, first.second, 0, 0));
    return r;
  };
  auto set_want = [](WaitRecord& r, size_t i, int want_int, int want_fp) {
    r.groups[i].want[0] = want_int;
    r.groups[i].want[1] = want_fp;
  };
  // the groups of the cases and what the ports showed of them
  const std::pair<int, long> older = {0, x - 4};
  const std::pair<int, long> younger = {0, x - 1};
  const std::pair<int, long> killed = {1, x - 3};
  const std::pair<int, long> killed_later = {1, x - 1};
  shown_cycle_[ahead] = x + 1;
  shown_tags_[ahead] = {{0, 2 << cfg_->entry_w}};
  shown_cycle_[first] = x + 2;
  shown_cycle_[older] = x + 50;
  killed_at_[killed] = x;
  killed_at_[killed_later] = x + 5;

  struct Case {
    const char* name;
    WaitRecord r;
    bool blamed;
  };
  std::vector<Case> cases;

  // integer 0, 23, 1, 0 free, every bank on, the one of bank 2 taken ahead: short with nothing to wake
  WaitRecord held = blank();
  set_want(held, 1, 3, 1);
  held.free_regs[0][1] = 23;
  held.free_regs[0][2] = 1;
  held.free_regs[1][3] = 1;
  held.offered[1][3] = 0;
  cases.push_back({"integer short with every bank offered", held, false});

  // the same without the FP need: a wait for the two-per-bank rule alone
  WaitRecord plain = held;
  set_want(plain, 1, 3, 0);
  cases.push_back({"integer short, no FP need", plain, false});

  // integer covered, FP short by one with a gated bank full of free registers
  WaitRecord stall = held;
  stall.free_regs[0][0] = 4;
  stall.free_regs[1][0] = 2;
  stall.free_regs[1][3] = 32;
  set_want(stall, 1, 3, 3);
  cases.push_back({"FP short with a gated bank free", stall, true});

  // the same with bank 3 waking, so offered
  WaitRecord woken = stall;
  woken.offered[1][3] = 1;
  cases.push_back({"FP short bank woken", woken, false});

  // integer short only because the tag ahead is taken off bank 2, with integer bank 3 gated and free
  WaitRecord integer = held;
  set_want(integer, 1, 3, 0);
  integer.free_regs[0][3] = 8;
  integer.offered[0][3] = 0;
  cases.push_back({"integer short with a gated bank free", integer, true});

  // The FP stall group is the younger one: an older group accepted in X-4, shown in X+50, holds the first stage
  // with four integer destinations and one integer register free in the file, so the younger group waits behind
  // it and the cycle is a wait for registers.
  WaitRecord behind = stall;
  behind.groups[1].accept = younger.second;
  behind.groups.insert(behind.groups.begin(), group(older.first, older.second, 4, 0));
  behind.free_regs[0].assign(nb, 0);
  behind.free_regs[0][0] = 1;
  shown_cycle_[younger] = x + 51;
  cases.push_back({"FP short behind an older group waiting for registers", behind, false});

  // the same older group with its integer destinations covered by the offer: no wake stall either, because the
  // group in the first stage does not wait for the offer
  WaitRecord behind_covered = behind;
  behind_covered.free_regs[0][0] = 2;
  behind_covered.free_regs[0][1] = 2;
  cases.push_back({"FP short behind an older group the offer covers", behind_covered, false});

  // the older group in the first stage with an integer shortfall and a gated integer bank free: a wake stall of
  // that group, whatever the younger one needs
  WaitRecord older_short = behind;
  older_short.free_regs[0][0] = 1;
  older_short.free_regs[0][3] = 36;
  older_short.offered[0][3] = 0;
  cases.push_back({"older group in the first stage short with a gated bank free", older_short, true});

  // A group of the other thread accepted in X-3 and killed in X may have been in the second stage or in the first,
  // in place of the ahead group. Judged as the one in the first stage, its one integer destination is covered, so
  // the FP stall of the next group is not a wake stall.
  WaitRecord killed_stall = stall;
  killed_stall.groups[0] = group(killed.first, killed.second, 1, 0);
  cases.push_back({"FP short after a group killed in the cycle", killed_stall, false});

  // the same killed group with four integer destinations, as held candidates of unknown banks ahead of the FP group
  // or as the group in the first stage: integer may be short with every bank offered in either case
  WaitRecord killed_held = killed_stall;
  killed_held.groups[0].want[0] = 4;
  cases.push_back({"integer maybe short after a group killed in the cycle", killed_held, false});

  // a group of the other thread accepted after the one in the first stage and killed later is behind it
  WaitRecord killed_behind = stall;
  killed_behind.groups.push_back(group(killed_later.first, killed_later.second, 4, 0));
  killed_behind.groups[1].accept = x - 3;
  shown_cycle_[{0, x - 3}] = x + 2;
  cases.push_back({"FP short with a group killed later behind it", killed_behind, true});

  // the file cannot cover the group: a wait for registers
  WaitRecord empty = blank();
  set_want(empty, 1, 0, 2);
  empty.free_regs[1][0] = 1;
  empty.offered[1][1] = 0;
  cases.push_back({"FP file short", empty, false});

  // the FP stall without a credit for the group in the first stage
  WaitRecord no_credit = stall;
  no_credit.credit = 1;
  cases.push_back({"FP short without output credit", no_credit, false});

  bool ok = true;
  for (auto& c : cases) {
    const bool blamed = wake_blame(c.r);
    std::printf("INFO blame case %s: %s\n", c.name, blamed ? "wake stall" : "no wake stall");
    if (blamed != c.blamed) {
      fail(std::string("blame case ") + c.name + (c.blamed ? " not blamed" : " blamed"));
      ok = false;
    }
  }
  for (auto& key : {ahead, first, older, younger, std::pair<int, long>{0, x - 3}}) shown_cycle_.erase(key);
  shown_tags_.erase(ahead);
  killed_at_.erase(killed);
  killed_at_.erase(killed_later);
  return ok;
}

// AIMED RESULT BURSTS
// A bank that the stalled thread holds alone keeps that thread's results until
// at least four (every port of a narrower file) are ready, and gets them all in
// one cycle while it closes for retention and before ret rises. The harness
// estimates the decision cycle from the retention rules: the bank is on, owned,
// idle for RET_IDLE cycles and has no result on the way, the stall input was
// high in the cycle before, and rename holds no group, so that no candidate is
// offered in the bank and no group waits. Decode is held for the few cycles
// before it to empty rename. Writes follow the two write ports of the bank with
// the queue behind them, each counted in the cycle after its writeback stage,
// when the write register writes the array. Every read without an execution
// hint counts as an array read, because the ports do not show which reads the
// register cache, the writeback stage or the queue served, so the estimate can
// be late by several cycles. It can also be early, when a rule the harness does
// not follow holds the bank back. The estimate therefore only starts bank state
// reads, and the results go out once a read or iso rising shows the entry.
void AlpEnv::aim_track() {
  const int nb = cfg_->num_banks;
  aim_pause_ = false;
  bool empty = true;
  for (int t = 0; t < 2; t++) empty = empty && threads_[t].accepted.empty();
  if (!empty)
    rename_empty_since_ = -1;
  else if (rename_empty_since_ < 0)
    rename_empty_since_ = cycle_;

  for (int c = 0; c < 2; c++) {
    if (aim_[c].empty()) {
      aim_[c].assign(nb, AimBank());
      aim_accepted_[c].assign(nb, 0);
    }
    const uint64_t en = c ? get_field(top_->pw_fp_switch_en, 0, nb) : get_field(top_->pw_int_switch_en, 0, nb);
    const uint64_t iso = c ? get_field(top_->pw_fp_iso, 0, nb) : get_field(top_->pw_int_iso, 0, nb);
    const uint64_t ret = c ? get_field(top_->pw_fp_ret, 0, nb) : get_field(top_->pw_int_ret, 0, nb);

    // release of the cycle before
    if (aim_release_[c] >= 0 && aim_sent_[c] > 0) {
      AimBank& a = aim_[c][aim_release_[c]];
      stats_.aimed_bursts++;
      a.plan = -1;
      a.released = cycle_ - 1;
      if (k_.trace)
        std::printf("TRACE %ld aimed burst of %d %s results for bank %d\n", cycle_ - 1, aim_sent_[c], c ? "FP" : "integer",
                    aim_release_[c]);
    }
    aim_release_[c] = -1;
    aim_wake_[c].reset();
    aim_sent_[c] = 0;

    for (int b = 0; b < nb; b++) {
      AimBank& a = aim_[c][b];
      const bool on = (en >> b & 1) && !(iso >> b & 1) && !(ret >> b & 1);

      // results accepted in the cycle before take the two write ports, the rest queue and drain after them, and
      // the write register writes the array in the next cycle
      const int wb1 = aim_accepted_[c][b];
      aim_accepted_[c][b] = 0;
      if (on) {
        const int now = std::min(wb1, 2);
        const int drain = std::min(a.queued, 2 - now);
        a.queued += wb1 - now - drain;
        if (now + drain > 0) a.last_write = cycle_ + 1;
      } else {
        a.queued += wb1;
      }
      if (!on)
        a.on_since = -1;
      else if (a.on_since < 0)
        a.on_since = cycle_;
      if (on) a.woken = false;

      int owners = 0;
      for (int e = 0; e < cfg_->bank_regs[c]; e++) {
        const AlpModel::Reg& r = model_.reg(c, (b << cfg_->entry_w) | e);
        if (r.count > 0) owners |= 1 << r.owner;
      }
      if (k_.power.lm_thread < 0 || owners != 1 << k_.power.lm_thread)
        a.owned_since = -1;
      else if (a.owned_since < 0)
        a.owned_since = cycle_;

      // An entry raises iso four cycles after its decision. A bank with live registers is never gated.
      if ((iso >> b & 1) && !(aim_iso_[c] >> b & 1) && (en >> b & 1) && !(ret >> b & 1) && owners) {
        a.entry = cycle_ - 4;
        if (a.released >= 0) {
          const long offset = a.released - a.entry;
          stats_.aimed_at[std::max(0L, std::min(4L, offset))]++;
          a.released = -1;
        }
      } else if (on && a.entry >= 0 && cycle_ > a.entry + 4) {
        a.entry = -1;
      }
      if (a.released >= 0 && a.entry >= 0 && a.released > a.entry && a.released <= a.entry + 4) {
        stats_.aimed_at[a.released - a.entry]++;
        a.released = -1;
      }
      if (a.released >= 0 && cycle_ > a.released + 8) {
        stats_.aimed_no_entry++;
        a.released = -1;
      }
    }
    aim_iso_[c] = iso;
  }
}

void AlpEnv::aim_result(const UopP& p) {
  const int c = p->d.dst.fp;
  if (!cfg_->tag_in_range(c, p->dst_tag) || aim_accepted_[c].empty()) return;
  const int b = cfg_->bank_of(p->dst_tag);
  aim_accepted_[c][b]++;
  if (!stall_on_ || p->tid != k_.power.lm_thread) return;
  if (b == aim_release_[c]) aim_sent_[c]++;
  if (p == aim_wake_[c]) {
    aim_[c][b].woken = true;
    stats_.aim_wakes++;
  }
}

// earliest cycle in which the bank can enter retention, by what the harness has seen
long AlpEnv::aim_decision(int c, int b) const {
  const AimBank& a = aim_[c][b];
  if (a.queued > 0 || a.on_since < 0 || a.owned_since < 0) return cycle_ + 1000;
  const long idle = k_.power.ret_idle >= 0 ? k_.power.ret_idle : 256;
  // a read issued in R0 uses its port in R1
  const long access = std::max(a.last_write, power_.last_read(c, b) + 1);
  long x = access + idle + 1;
  x = std::max(x, a.on_since + idle);
  x = std::max(x, stall_start_ + 1);
  // the model frees a register up to two cycles before the block counts it free
  x = std::max(x, a.owned_since + 3);
  // no group in rename in the cycle before and in the cycle itself
  x = std::max(x, rename_empty_since_ < 0 ? cycle_ + 2 : rename_empty_since_ + 1);
  // The capacity test: the spare capacity of the other offered banks, with no held candidate or offer while rename
  // is empty, must reach the gating floor of the long-miss pair. Lower-numbered banks of the stalled thread that are
  // due by then are tested first and take their share, so they are left out. A bank that fails it is not aimed at.
  int spare = 0;
  for (int o = 0; o < cfg_->num_banks; o++) {
    if (o == b || power_.offered_at(power_.last_cycle(), c, o) != 1) continue;
    if (o < b && aim_[c][o].owned_since >= 0 && aim_decision(c, o) <= x) continue;
    int free_regs = 0;
    for (int e = 0; e < cfg_->bank_regs[c]; e++) {
      const AlpModel::Reg& r = model_.reg(c, (o << cfg_->entry_w) | e);
      free_regs += r.count == 0 && r.freed <= cycle_ - 2;
    }
    spare += std::min(std::max(free_regs - 2, 0), 2);
  }
  if (spare < floor_gate(power_.floor_register(c + 2))) return cycle_ + 1000;
  return x;
}

void AlpEnv::aim_banks(const std::vector<UopP>& ready) {
  const int nb = cfg_->num_banks;
  bool hold = false;
  for (int c = 0; c < 2; c++) {
    aim_owned_[c] = 0;
    aim_release_[c] = -1;
    aim_wake_[c].reset();
    const uint64_t en = c ? get_field(top_->pw_fp_switch_en, 0, nb) : get_field(top_->pw_int_switch_en, 0, nb);
    const uint64_t iso = c ? get_field(top_->pw_fp_iso, 0, nb) : get_field(top_->pw_int_iso, 0, nb);
    const uint64_t ret = c ? get_field(top_->pw_fp_ret, 0, nb) : get_field(top_->pw_int_ret, 0, nb);
    std::vector<int> held(nb, 0);
    std::vector<UopP> oldest(nb);
    for (auto& p : ready) {
      if (p->tid != k_.power.lm_thread || p->d.dst.fp != c || !cfg_->tag_in_range(c, p->dst_tag)) continue;
      const int b = cfg_->bank_of(p->dst_tag);
      held[b]++;
      if (!oldest[b] || p->exec_ready < oldest[b]->exec_ready) oldest[b] = p;
    }
    const int need = std::min(4, cfg_->wb_ports[c]);
    bool poll = false;
    for (int b = 0; b < nb; b++) {
      AimBank& a = aim_[c][b];
      if (a.owned_since < 0) {
        a.plan = -1;
        continue;
      }
      aim_owned_[c] |= 1ULL << b;
      const bool on = (en >> b & 1) && !(iso >> b & 1) && !(ret >> b & 1);
      const bool entering = a.entry >= 0 && cycle_ <= a.entry + 4;

      // The estimate is reached: hold decode and read the bank states
      if (a.plan < 0 && !entering && on && held[b] >= need && (ctrl_value & kRetEn)) {
        const long x = aim_decision(c, b);
        if (x - cycle_ <= 4) {
          hold = true;
          poll = true;
        }
        if (x <= cycle_) a.plan = std::max(x, cycle_ - 3);
      }

      // Held results go out only once the decision is seen, so that an early estimate spends none of them. A state
      // read in setup cycle s that shows the bank closing places the decision in s-3 to s-1, and its data is back
      // for s+2. An entry that no read caught is seen when iso rises in X+4, the last cycle before ret rises.
      const bool seen = a.closing_seen >= 0 && cycle_ >= a.closing_seen + 2 && cycle_ <= a.closing_seen + 3;
      const bool at_iso = cycle_ == a.entry + 4 && (iso >> b & 1);
      if (a.plan >= 0) {
        poll = true;
        if (cycle_ <= a.plan + 1) hold = true;
        if (held[b] < need || cycle_ > a.plan + 12) a.plan = -1;
      }
      if ((seen || at_iso) && held[b] >= need && (en >> b & 1) && !(ret >> b & 1) && (ctrl_value & kRetEn) &&
          wb_rdy_[c] && aim_release_[c] < 0) {
        aim_release_[c] = b;
        a.closing_seen = -1;
        if (seen)
          stats_.aimed_seen++;
        else
          stats_.aimed_at_iso++;
        continue;
      }
      if (a.plan >= 0) continue;

      // A retained bank with held results gets one of them, which brings it out, and the rest wait for its next
      // entry. Otherwise the thread's work behind those results would wait for the end of the stall.
      if ((ret >> b & 1) && !entering && !a.woken && held[b] > 0 && !aim_wake_[c]) aim_wake_[c] = oldest[b];
    }
    // an aimed release takes every port
    if (aim_release_[c] >= 0) aim_wake_[c].reset();

    // one state read of the file at a time
    if (poll && !aim_state_read_[c]) {
      aim_state_read_[c] = true;
      ApbOp r;
      r.addr = c ? kBankStateFp : kBankStateInt;
      r.done = [this, c](uint32_t data, bool) { aim_state(c, cycle_ - 1, data); };
      apb(r);
    }
  }

  // decode holds for at most 24 cycles in a row, then runs for 16
  if (hold && cycle_ >= aim_pause_rest_) {
    aim_pause_ = true;
    stats_.aim_pause_cycles++;
    if (++aim_pause_run_ > 24) {
      aim_pause_ = false;
      aim_pause_run_ = 0;
      aim_pause_rest_ = cycle_ + 16;
    }
  } else {
    aim_pause_run_ = 0;
  }
}

// A bank that reads retained (code 4) while the ports of the setup cycle still show it on is closing
void AlpEnv::aim_state(int cls, long setup, uint32_t data) {
  aim_state_read_[cls] = false;
  power_.check_state(setup, cls, data);
  for (int b = 0; b < static_cast<int>(aim_[cls].size()); b++)
    if ((data >> (3 * b) & 7) == 4 && power_.offered_at(setup, cls, b) == 1) aim_[cls][b].closing_seen = setup;
}
