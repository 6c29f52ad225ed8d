#include "alp_env.h"

#include <algorithm>
#include <cstdio>
#include <map>

// error status bits
static const uint32_t kErrCredit = 0x080;
static const uint32_t kErrRename = 0x100;

AlpEnv::AlpEnv(VerilatedContext* ctx, Valp_top* top, const AlpCfg* cfg, const EnvKnobs& knobs, uint64_t seed)
    : ctx_(ctx),
      top_(top),
      cfg_(cfg),
      k_(knobs),
      rng_(seed),
      power_(top, cfg, &model_, knobs.power, seed * 31 + 7, [this](const std::string& what) { fail(what); }) {
  model_.init(cfg);
  if (k_.threads > cfg->num_threads) k_.threads = cfg->num_threads;
  if (k_.power.lm_thread >= k_.threads) k_.power.lm_thread = -1;
  if (k_.fp3_bound < 0) k_.fp3_bound = cfg->large ? 7 : 3;
  for (int c = 0; c < 2; c++) {
    last_read_alloc_[c].assign(cfg->tag_space(), -1);
    alloc_cycle_[c].assign(cfg->tag_space(), -1);
    stale_free_[c].assign(cfg->tag_space(), -1);
    stale_alloc_[c].assign(cfg->tag_space(), -1);
    stale_queued_[c].assign(cfg->tag_space(), 0);
  }
}

// CLOCK
void AlpEnv::eval_low() {
  top_->clk = 0;
  top_->eval();
}

void AlpEnv::eval_high() {
  top_->clk = 1;
  top_->eval();
  ctx_->timeInc(1);
  if (ctx_->gotError() || ctx_->gotFinish()) {
    fail("simulation stopped by an assertion or $finish");
    stopped_ = true;
  }
}

void AlpEnv::clear_inputs() {
  top_->rn_in_valid = 0;
  top_->rn_in_tid = 0;
  clear_port(top_->rn_in_slot_valid);
  clear_port(top_->rn_in_dst_valid);
  clear_port(top_->rn_in_dst_fp);
  clear_port(top_->rn_in_dst_lreg);
  clear_port(top_->rn_in_src_valid);
  clear_port(top_->rn_in_src_fp);
  clear_port(top_->rn_in_src_lreg);
  clear_port(top_->rn_in_move);
  clear_port(top_->rn_in_zero);
  clear_port(top_->rn_in_branch);
  top_->rn_out_credit = 0;
  clear_port(top_->op_int_valid);
  clear_port(top_->op_int_tid);
  clear_port(top_->op_int_retry);
  clear_port(top_->op_int_opnd_valid);
  clear_port(top_->op_int_tag);
  clear_port(top_->op_int_hint);
  clear_port(top_->op_fp_valid);
  clear_port(top_->op_fp_tid);
  clear_port(top_->op_fp_retry);
  clear_port(top_->op_fp_opnd_valid);
  clear_port(top_->op_fp_tag);
  clear_port(top_->op_fp_hint);
  clear_port(top_->wb_int_valid);
  clear_port(top_->wb_int_tag);
  clear_port(top_->wb_int_data);
  clear_port(top_->wb_fp_valid);
  clear_port(top_->wb_fp_tag);
  clear_port(top_->wb_fp_data);
  clear_port(top_->rl_valid);
  clear_port(top_->rl_commit);
  clear_port(top_->rl_tid);
  clear_port(top_->rl_fp);
  clear_port(top_->rl_lreg);
  clear_port(top_->rl_tag);
  clear_port(top_->rl_prev_tag);
  clear_port(top_->redir_valid);
  clear_port(top_->redir_kind);
  clear_port(top_->redir_ckpt);
  clear_port(top_->br_valid);
  clear_port(top_->br_ckpt);
  clear_port(top_->lm_stall);
  top_->PSEL = 0;
  top_->PENABLE = 0;
  top_->PWRITE = 0;
  top_->PADDR = 0;
  top_->PWDATA = 0;
  top_->PSTRB = 0;
  top_->PPROT = 0;
}

// RESET
void AlpEnv::do_reset(int cycles, bool garbage) {
  stats_.resets++;
  model_.reset();
  expected_errors = 0;
  for (int t = 0; t < 2; t++) {
    Thread& th = threads_[t];
    UopStream* s = th.stream;
    th = Thread();
    th.stream = s;
  }
  pool_.clear();
  exec_.clear();
  issued_.clear();
  credit_granted_ = 0;
  groups_since_reset_ = 0;
  credit_to_grant_ = k_.credit;
  credit_returns_.clear();
  apb_phase_ = 0;
  review_reset();
  collide_reset();
  for (int c = 0; c < 2; c++) {
    aim_[c].clear();
    aim_release_[c] = -1;
    aim_wake_[c].reset();
  }
  rename_empty_since_ = -1;
  for (int c = 0; c < 2; c++) {
    std::fill(last_read_alloc_[c].begin(), last_read_alloc_[c].end(), -1);
    std::fill(alloc_cycle_[c].begin(), alloc_cycle_[c].end(), -1);
    std::fill(stale_free_[c].begin(), stale_free_[c].end(), -1);
    std::fill(stale_alloc_[c].begin(), stale_alloc_[c].end(), -1);
    std::fill(stale_queued_[c].begin(), stale_queued_[c].end(), 0);
    bank_live_[c].clear();
  }
  chain_tid_ = -1;
  chain_len_ = 0;
  for (int s = 0; s < 8; s++) fp3_sure_[s] = false;

  // assert the reset with a falling edge, as the flops reset asynchronously
  top_->rst_n = 1;
  eval_low();
  top_->rst_n = 0;
  eval_low();
  power_.reset_asserted(cycle_);
  for (int i = 0; i < cycles; i++) {
    clear_inputs();
    if (garbage) {
      // Inputs are ignored in reset; the mask picks the ports that get random values
      const int m = k_.reset_garbage;
      if (m & 1) {
        top_->rn_in_valid = rng_() & 1;
        put_field(top_->rn_in_slot_valid, 0, cfg_->rn_width, rng_());
        put_field(top_->rn_in_dst_valid, 0, cfg_->rn_width, rng_());
      }
      if (m & 2) {
        put_field(top_->rl_valid, 0, cfg_->rl_slots, rng_());
        put_field(top_->rl_tag, 0, cfg_->tag_w, rng_() % cfg_->bank_regs[0]);
      }
      if (m & 4) put_field(top_->op_int_valid, 0, cfg_->rd_slots[0], rng_());
      if (m & 8) put_field(top_->wb_int_valid, 0, cfg_->wb_ports[0], rng_());
      if (m & 16) put_field(top_->redir_valid, 0, cfg_->num_threads, rng_());
      if (m & 32) put_field(top_->br_valid, 0, cfg_->br_resolve, rng_());
      if (m & 64) top_->rn_out_credit = rng_() & 1;
      if (m & 128) {
        top_->PSEL = rng_() & 1;
        top_->PENABLE = rng_() & 1;
      }
    }
    top_->rst_n = 0;
    drive_power();
    eval_low();
    check_reset_outputs();
    power_.sample(cycle_, true, 0);
    eval_high();
    cycle_++;
  }
  top_->rst_n = 1;
  in_reset_ = false;
  since_reset_ = 0;
  reset_cycle_ = cycle_;
  last_progress_ = cycle_;
  miss_pending_ = stall_on_;
  if (k_.power.power_resets > 0 || k_.power.state_reads > 0 || k_.power.reset_ack_resets > 0) queue_state_read(true);
  if (on_reset) on_reset(*this);
}

void AlpEnv::check_reset_outputs() {
  bool ok = true;
  for (int t = 0; t < cfg_->num_threads; t++) ok &= get_field(top_->rn_in_ready, t, 1) == 0;
  ok &= top_->wb_int_ready == 0 && top_->wb_fp_ready == 0 && top_->PREADY == 0;
  if (!ok) fail("ready or PREADY high in reset");
}

// SAMPLING
void AlpEnv::sample_outputs() {
  for (int t = 0; t < 2; t++) rdy_[t] = t < cfg_->num_threads ? get_field(top_->rn_in_ready, t, 1) : 0;
  wb_rdy_[0] = top_->wb_int_ready;
  wb_rdy_[1] = top_->wb_fp_ready;

  if (since_reset_ == 1) {
    for (int t = 0; t < cfg_->num_threads; t++)
      if (rdy_[t]) fail("rename ready high in the first cycle after reset");
    if (wb_rdy_[0] || wb_rdy_[1]) fail("writeback ready high in the first cycle after reset");
  }
  if (since_reset_ > 2 && (!wb_rdy_[0] || !wb_rdy_[1])) stats_.wb_ready_low++;
  if (since_reset_ == 2) {
    for (int t = 0; t < cfg_->num_threads; t++)
      if (!rdy_[t]) fail("rename ready of thread " + std::to_string(t) + " low in the second cycle after reset");
    if (!wb_rdy_[0] || !wb_rdy_[1]) fail("writeback ready low in the second cycle after reset");
  }
}

// RENAME OUTPUT
void AlpEnv::observe_rename() {
  if (!top_->rn_out_valid) return;
  const int tid = top_->rn_out_tid;
  Thread& th = threads_[tid];
  stats_.groups_out++;
  last_progress_ = cycle_;
  if (tid >= k_.threads || th.accepted.empty()) {
    fail("renamed group of thread " + std::to_string(tid) + " that was never accepted or was killed");
    return;
  }
  Thread::Group g = th.accepted.front();
  th.accepted.pop_front();
  if (cycle_ - g.accept_cycle < 3)
    fail("group accepted in cycle " + std::to_string(g.accept_cycle) + " shown after fewer than three cycles");

  // credit
  groups_since_reset_++;
  if (groups_since_reset_ > credit_granted_) fail("renamed group shown without an output credit");
  credit_returns_.push_back(cycle_ + rnd(1, k_.credit_delay_max));

  const int W = cfg_->rn_width;
  for (int s = 0; s < W; s++) {
    const bool sv = get_field(top_->rn_out_slot_valid, s, 1);
    if (sv != static_cast<bool>(g.slots[s])) {
      fail("slot valid of slot " + std::to_string(s) + " differs from the accepted group");
      return;
    }
    if (!g.slots[s]) continue;
    Uop& u = *g.slots[s];
    const bool dv = get_field(top_->rn_out_dst_valid, s, 1);
    if (dv != u.d.dst.valid) fail("destination valid of slot " + std::to_string(s) + " differs from the input");
    u.dst_tag = static_cast<int>(get_field(top_->rn_out_dst_tag, s * cfg_->tag_w, cfg_->tag_w));
    u.prev_tag = static_cast<int>(get_field(top_->rn_out_prev_tag, s * cfg_->tag_w, cfg_->tag_w));
    u.elim = get_field(top_->rn_out_elim, s, 1);
    u.ckpt_valid = get_field(top_->rn_out_ckpt_valid, s, 1);
    u.ckpt_id = static_cast<int>(get_field(top_->rn_out_ckpt_id, s * cfg_->ckpt_w, cfg_->ckpt_w));
    for (int k = 0; k < 3; k++) {
      const int idx = s * 3 + k;
      u.src_tag[k] = static_cast<int>(get_field(top_->rn_out_src_tag, idx * cfg_->tag_w, cfg_->tag_w));
      u.src_ready[k] = get_field(top_->rn_out_src_ready, idx, 1);
    }
    u.out_cycle = cycle_;
    if (u.x0_dst || u.no_ckpt) expected_errors |= kErrRename;
    x0_done_ |= u.x0_dst;
    third_done_ |= u.no_ckpt;
  }
  // the last new tag of the group in a bank that held no live register for the whole gating delay
  const long gate_delay = k_.power.gate_delay < 0 ? 64 : k_.power.gate_delay;
  for (int s = W - 1; s >= 0; s--) {
    const UopP& p = g.slots[s];
    if (!p || !p->d.dst.valid || p->elim || !cfg_->tag_in_range(p->d.dst.fp, p->dst_tag)) continue;
    const int c = p->d.dst.fp;
    const int b = cfg_->bank_of(p->dst_tag);
    if (!bank_live_[c].empty() && bank_live_[c][b] < cycle_ - 2 - gate_delay) stats_.empty_bank_last++;
    break;
  }
  note_shown_banks(tid, g.accept_cycle, g.slots);
  if (k_.power.check_wakes) {
    power_.note_shown(cycle_);
    for (auto& p : g.slots) {
      if (!p || !p->d.dst.valid) continue;
      if (!p->elim && cfg_->tag_in_range(p->d.dst.fp, p->dst_tag))
        power_.note_new_tag(cycle_, p->d.dst.fp, p->dst_tag);
      else
        power_.note_no_tag(cycle_, p->d.dst.fp);
    }
  }
  note_chain(tid, g, true);
  const long sat_before = model_.saturated_moves;
  model_.rename_group(cycle_, tid, g.slots);
  collide_shown_ = g.slots;
  note_chain(tid, g, false);
  if (model_.saturated_moves != sat_before) {
    last_sat_cycle_ = cycle_;
    // the saturating group was in the second rename stage while a mispredict was presented
    if (last_mispredict_cycle_ == cycle_ - 1) stats_.mispredict_sat++;
  }

  int n = 0;
  for (auto& p : g.slots) {
    if (!p) continue;
    n++;
    Uop& u = *p;
    th.rob.push_back(p);
    if (u.d.dst.valid && !u.elim && cfg_->tag_in_range(u.d.dst.fp, u.dst_tag)) {
      alloc_cycle_[u.d.dst.fp][u.dst_tag] = cycle_;
      long& freed = stale_free_[u.d.dst.fp][u.dst_tag];
      char& queued = stale_queued_[u.d.dst.fp][u.dst_tag];
      if (queued == 1) {
        stats_.stale_queued_reallocs++;
        queued = 2;
      }
      if (freed >= 0) {
        stats_.stale_reallocs++;
        stale_alloc_[u.d.dst.fp][u.dst_tag] = cycle_;
        freed = -1;
      }
      power_.on_alloc(cycle_, u.d.dst.fp, u.dst_tag);
      // the stalled thread's first destination after the stall starts is the missing load
      if (miss_pending_ && stall_on_ && tid == k_.power.lm_thread) {
        u.miss_until = stall_end_ - k_.power.lm_result_early;
        miss_pending_ = false;
      }
    }
    if (u.elim) {
      u.executed = true;
      u.done_cycle = cycle_;
    } else {
      u.needs_issue = true;
      pool_.push_back(p);
    }
  }
  stats_.uops_out += n;
  if (measuring_ && cycle_ - reset_cycle_ > k_.warmup) stats_.window_uops += n;
  // the running thread's renames over the first long-miss stall
  if (stall_on_ && power_.in_window() && tid != k_.power.lm_thread) stats_.lm_run_uops += n;
}

// OPERAND REPLAY (R1)
void AlpEnv::observe_replays() {
  IssueRec* found = nullptr;
  for (auto& r : issued_)
    if (r.cycle == cycle_ - 1) found = &r;
  if (!found) {
    if (get_field(top_->op_int_replay, 0, cfg_->rd_slots[0]) || get_field(top_->op_fp_replay, 0, cfg_->rd_slots[1]))
      fail("replay for a slot that was not issued");
    return;
  }
  IssueRec& rec = *found;
  uint64_t replay[2] = {get_field(top_->op_int_replay, 0, cfg_->rd_slots[0]),
                        get_field(top_->op_fp_replay, 0, cfg_->rd_slots[1])};
  if (k_.trace)
    std::printf("TRACE %ld replay int %lx fp %lx\n", cycle_, static_cast<unsigned long>(replay[0]),
                static_cast<unsigned long>(replay[1]));
  uint64_t used[2] = {0, 0};
  std::vector<UopP> uops;
  for (auto& sr : rec.slots) {
    used[sr.cls] |= 1ULL << sr.slot;
    if (std::find(uops.begin(), uops.end(), sr.u) == uops.end()) uops.push_back(sr.u);
  }
  for (int c = 0; c < 2; c++)
    if (replay[c] & ~used[c]) fail("replay for a slot that was not issued");

  // read tallies: delivered operands and replayed slots
  if (rec.tallied)
    for (auto& sr : rec.slots) {
      ReadTally& t = stats_.reads[sr.cls];
      const bool r = (replay[sr.cls] >> sr.slot) & 1;
      bool miss = false;
      t.slots++;
      for (auto& op : sr.ops) {
        miss |= op.bus_miss;
        t.requests++;
        if (op.tag == cfg_->zero_tag) {
          t.zero++;
        } else if (r) {
          t.replayed++;
        } else {
          t.read++;
          if (op.hint == 2 || op.hint == 1 || op.producer_wb == rec.cycle - 1) t.bypass++;
        }
      }
      if (r) t.replayed_slots++;
      if (r && miss) t.hint_replayed_slots++;
    }

  for (auto& p : uops) {
    bool replayed = false;
    bool conflict = false;
    bool miss = false;
    bool held = false;
    for (auto& sr : rec.slots) {
      if (sr.u != p) continue;
      const bool r = (replay[sr.cls] >> sr.slot) & 1;
      bool slot_miss = false;
      for (auto& op : sr.ops) {
        slot_miss |= op.bus_miss;
        held |= op.held;
      }
      if (slot_miss && !r)
        fail("slot " + std::to_string(sr.slot) + " with an unmatched bus hint not replayed (seq " +
             std::to_string(p->seq) + ")");
      sr.replayed = r;
      replayed |= r;
      conflict |= r && !slot_miss;
      miss |= slot_miss;
    }
    Uop& u = *p;
    if (replayed) fp3_on_replay(p, rec);
    else fp3_on_served(p);
    if (replayed) {
      stats_.replays++;
      if (conflict) stats_.conflict_replays++;
      if (miss) stats_.hint_replays++;
      if (held) stats_.hint_replays_held++;
      u.attempts++;
      u.issue_cycle = -1;
      const int bound = retry_bound(u);
      if (bound > 0 && u.bounded_run >= bound)
        fail("micro-op seq " + std::to_string(u.seq) + " replayed on attempt " + std::to_string(u.bounded_run) +
             ", retried in its slots two cycles after each replay, bound " + std::to_string(bound));
      if (u.attempts >= k_.max_attempts)
        fail("micro-op seq " + std::to_string(u.seq) + " replayed " + std::to_string(u.attempts) + " times");
      continue;
    }
    // granted: execute
    u.needs_issue = false;
    if (u.squashed) continue;
    const int lat = exec_latency(u);
    u.exec_ready = std::max(cycle_ + 1 + lat, u.out_cycle + 3);
    if (u.d.dst.valid)
      exec_.push_back(p);
    else {
      u.executed = true;
      u.done_cycle = u.exec_ready;
    }
    if (u.d.branch) u.resolve_cycle = u.exec_ready + rnd(k_.branch_delay_min, k_.branch_delay_max);
  }
}

// OPERAND DATA (R2)
void AlpEnv::observe_data() {
  IssueRec* rec = nullptr;
  for (auto& r : issued_)
    if (r.cycle == cycle_ - 2) rec = &r;
  uint64_t want_valid[2] = {0, 0};
  if (rec) {
    for (auto& sr : rec->slots) {
      const int ops = cfg_->rd_ops[sr.cls];
      if (sr.replayed) continue;
      for (std::size_t i = 0; i < sr.ops.size(); i++) {
        const Operand& op = sr.ops[i];
        const int idx = sr.slot * ops + static_cast<int>(i);
        if (op.hint == 2) continue;
        want_valid[sr.cls] |= 1ULL << idx;
        const uint64_t data = sr.cls ? get_field(top_->op_fp_data, idx * 64, 64) : get_field(top_->op_int_data, idx * 64, 64);
        const bool dv = sr.cls ? get_field(top_->op_fp_data_valid, idx, 1) : get_field(top_->op_int_data_valid, idx, 1);
        const uint64_t expect = op.tag == cfg_->zero_tag ? 0 : sr.u->src_value[op.k];
        stats_.operands_checked++;
        if (op.tag != cfg_->zero_tag && op.hint == 0) {
          const long age = rec->cycle - op.producer_wb;
          if (age >= 1 && age <= 3) stats_.read_age[age]++;
          long& stale = stale_alloc_[sr.cls][op.tag];
          char& queued = stale_queued_[sr.cls][op.tag];
          if (queued == 2) {
            stats_.stale_queued_rereads++;
            queued = 0;
          }
          if (stale >= 0) {
            stats_.stale_rereads++;
            stale = -1;
          }
        }
        if (!dv) {
          fail(std::string(sr.cls ? "FP" : "integer") + " operand " + std::to_string(idx) + " of seq " +
               std::to_string(sr.u->seq) + " not delivered");
          continue;
        }
        if (data != expect) {
          char buf[256];
          std::snprintf(buf, sizeof buf,
                        "%s operand %d of seq %lu (%s, tag %d, hint %d, producer accepted %ld) data %016lx, "
                        "model %016lx",
                        sr.cls ? "FP" : "integer", idx, static_cast<unsigned long>(sr.u->seq),
                        lreg_name(sr.u->d.src[op.k]).c_str(), op.tag, op.hint, op.producer_wb,
                        static_cast<unsigned long>(data), static_cast<unsigned long>(expect));
          fail(buf);
        }
      }
    }
  }
  // nothing else may be delivered
  const uint64_t got[2] = {get_field(top_->op_int_data_valid, 0, cfg_->rd_slots[0] * cfg_->rd_ops[0]),
                           get_field(top_->op_fp_data_valid, 0, cfg_->rd_slots[1] * cfg_->rd_ops[1])};
  if (k_.trace && (got[0] || got[1] || want_valid[0] || want_valid[1]))
    std::printf("TRACE %ld data valid int %lx fp %lx, expected int %lx fp %lx\n", cycle_,
                static_cast<unsigned long>(got[0]), static_cast<unsigned long>(got[1]),
                static_cast<unsigned long>(want_valid[0]), static_cast<unsigned long>(want_valid[1]));
  for (int c = 0; c < 2; c++)
    if (got[c] & ~want_valid[c])
      fail(std::string(c ? "FP" : "integer") + " operand data valid without a granted request");
  while (!issued_.empty() && issued_.front().cycle <= cycle_ - 2) issued_.pop_front();
}

// WRITEBACK
// Results of one bank are held until wb_bunch of them are ready, or the oldest
// has waited wb_bunch_wait cycles, and then go out ahead of every other result
// on all ports until none is left. While none is ready the bank is the one
// with the most registers awaiting results.
void AlpEnv::bunch_order(int cls, std::vector<UopP>& list) {
  const int bank = bunch_bank_[cls];
  int held = 0;
  long oldest = cycle_;
  for (auto& p : list)
    if (cfg_->bank_of(p->dst_tag) == bank) {
      held++;
      oldest = std::min(oldest, p->exec_ready);
    }
  if (held == 0) {
    bunch_open_[cls] = false;
    std::vector<int> due(cfg_->num_banks, 0);
    for (auto& p : exec_)
      if (!p->squashed && p->wb_cycle < 0 && p->d.dst.fp == cls && cfg_->tag_in_range(cls, p->dst_tag))
        due[cfg_->bank_of(p->dst_tag)]++;
    bunch_bank_[cls] = static_cast<int>(std::max_element(due.begin(), due.end()) - due.begin());
    return;
  }
  if (!bunch_open_[cls] && held > 0 && (held >= k_.wb_bunch || cycle_ - oldest >= k_.wb_bunch_wait)) {
    bunch_open_[cls] = true;
    stats_.wb_bunches++;
    stats_.wb_bunch_max = std::max<long>(stats_.wb_bunch_max, held);
  }
  if (bunch_open_[cls])
    std::stable_partition(list.begin(), list.end(), [&](const UopP& p) { return cfg_->bank_of(p->dst_tag) == bank; });
}

void AlpEnv::drive_writeback() {
  accepted_now_.clear();
  accepted_results_.clear();
  presented_wb_.clear();
  std::vector<UopP> ready[2];
  std::vector<UopP> due;
  for (auto& p : exec_)
    if (!p->squashed && p->wb_cycle < 0 && p->exec_ready <= cycle_ && p->miss_until <= cycle_) due.push_back(p);
  const bool aim = stall_on_ && k_.power.lm_wb_burst > 0 && k_.power.lm_burst_aim;
  if (aim) aim_banks(due);
  for (auto& p : due) {
    // the stalled thread's results go out together in bursts
    if (stall_on_ && k_.power.lm_wb_burst > 0 && p->tid == k_.power.lm_thread) {
      const int c = p->d.dst.fp;
      const int b = cfg_->bank_of(p->dst_tag);
      if (aim && (aim_owned_[c] >> b & 1)) {
        if (aim_release_[c] != b && p != aim_wake_[c]) continue;
      } else if ((cycle_ - stall_start_) % k_.power.lm_wb_burst >= 3) {
        continue;
      }
    }
    ready[p->d.dst.fp].push_back(p);
  }

  // focus bank changes every 16 cycles
  const int focus = static_cast<int>((cycle_ / 16) % cfg_->num_banks);
  for (int c = 0; c < 2; c++) {
    auto& list = ready[c];
    std::sort(list.begin(), list.end(), [](const UopP& a, const UopP& b) {
      return a->exec_ready != b->exec_ready ? a->exec_ready < b->exec_ready : a->seq < b->seq;
    });
    if (k_.wb_bunch > 0) bunch_order(c, list);
    const auto aimed = [&](const UopP& p) {
      return aim && p->tid == k_.power.lm_thread &&
             (cfg_->bank_of(p->dst_tag) == aim_release_[c] || p == aim_wake_[c]);
    };
    if (aim && (aim_release_[c] >= 0 || aim_wake_[c])) std::stable_partition(list.begin(), list.end(), aimed);
    if (k_.wake_result_aim)
      std::stable_partition(list.begin(), list.end(), [&](const UopP& p) { return writes_waking_bank(*p); });
    int port = 0;
    for (auto& p : list) {
      if (port >= cfg_->wb_ports[c]) break;
      const bool bunched = k_.wb_bunch > 0 && cfg_->bank_of(p->dst_tag) == bunch_bank_[c];
      if (bunched && !bunch_open_[c]) continue;
      const bool waking = k_.wake_result_aim && writes_waking_bank(*p);
      if (!wb_rdy_[c] && !k_.wb_present_not_ready) continue;
      // While ready is low every due result is shown, so that held bus hints find producers on the bus
      const bool show_held = !wb_rdy_[c] && k_.held_bus_hint > 0;
      if (!show_held && !bunched && !aimed(p) && !waking && chance(k_.wb_hold)) continue;
      if (!show_held && k_.bank_focus && cfg_->bank_of(p->dst_tag) != focus && cycle_ - p->exec_ready < 40)
        continue;
      if (c)
        put_field(top_->wb_fp_valid, port, 1, 1);
      else
        put_field(top_->wb_int_valid, port, 1, 1);
      if (c) {
        put_field(top_->wb_fp_tag, port * cfg_->tag_w, cfg_->tag_w, p->dst_tag);
        put_field(top_->wb_fp_data, port * 64, 64, p->d.value);
      } else {
        put_field(top_->wb_int_tag, port * cfg_->tag_w, cfg_->tag_w, p->dst_tag);
        put_field(top_->wb_int_data, port * 64, 64, p->d.value);
      }
      port++;
      if (!wb_rdy_[c]) presented_wb_.push_back({c, p->dst_tag});
      if (wb_rdy_[c]) {
        accepted_now_.insert({c, p->dst_tag});
        accepted_results_.push_back(p);
      }
    }
    // write to a free register
    if (inject_write_free_ && c == inject_cls_ && port < cfg_->wb_ports[c] && wb_rdy_[c]) {
      if (c) {
        put_field(top_->wb_fp_valid, port, 1, 1);
        put_field(top_->wb_fp_tag, port * cfg_->tag_w, cfg_->tag_w, inject_tag_);
        put_field(top_->wb_fp_data, port * 64, 64, 0xdeadbeefULL);
      } else {
        put_field(top_->wb_int_valid, port, 1, 1);
        put_field(top_->wb_int_tag, port * cfg_->tag_w, cfg_->tag_w, inject_tag_);
        put_field(top_->wb_int_data, port * 64, 64, 0xdeadbeefULL);
      }
      inject_write_free_ = false;
      std::printf("INFO cycle %ld: result for free %s tag %d\n", cycle_, c ? "FP" : "integer", inject_tag_);
    }
  }
}

// REORDER BUFFER
bool AlpEnv::committable(const UopP& u) const {
  if (collide_commit_now(u)) return true;
  if (u->squashed || !u->executed || u->done_cycle >= cycle_) return false;
  if (u->d.branch && !u->resolved) return false;
  return true;
}

void AlpEnv::squash_thread(int tid, uint64_t from_seq, bool inclusive) {
  Thread& th = threads_[tid];
  std::deque<UopP> keep;
  for (auto& p : th.rob) {
    const bool gone = inclusive ? p->seq >= from_seq : p->seq > from_seq;
    if (!gone) {
      keep.push_back(p);
      continue;
    }
    p->squashed = true;
    if (p->d.dst.valid) th.squashq.push_back({cycle_ + rnd(1, k_.squash_delay_max), p});
  }
  th.rob.swap(keep);
  // killed inside the block
  if (killed_now_cycle_ != cycle_) killed_now_.clear();
  killed_now_cycle_ = cycle_;
  for (auto& g : th.accepted) {
    killed_at_[{tid, g.accept_cycle}] = cycle_;
    if (g.accept_cycle < cycle_) killed_now_.push_back(wait_group(tid, g));
  }
  th.accepted.clear();
  th.has_pending = false;
  th.pending.clear();
}

// Only the oldest group of the thread can be in the second rename stage, and only from two cycles after it was
// accepted.
void AlpEnv::note_kill(int t) {
  int groups = 0;
  int rn2_dst[2] = {0, 0};
  int need[2] = {0, 0};
  const Thread& th = threads_[t];
  for (auto& g : th.accepted) {
    if (g.accept_cycle >= cycle_) continue;
    groups++;
    int group_need[2] = {0, 0};
    for (auto& p : g.slots)
      if (p && p->d.dst.valid && !(p->d.zero && model_.zero_en)) group_need[p->d.dst.fp]++;
    for (int c = 0; c < 2; c++) need[c] = std::max(need[c], group_need[c]);
  }
  if (!th.accepted.empty() && th.accepted.front().accept_cycle <= cycle_ - 2)
    for (auto& p : th.accepted.front().slots)
      if (p && p->d.dst.valid) rn2_dst[p->d.dst.fp]++;
  power_.note_kill(cycle_, groups, rn2_dst, need);
}

void AlpEnv::drive_redirects_and_commits() {
  commits_now_.clear();
  squashes_now_.clear();
  redirect_[0] = redirect_[1] = false;
  const int zero = cfg_->zero_tag;

  // MISPREDICTS
  for (int t = 0; t < k_.threads; t++) {
    Thread& th = threads_[t];
    UopP b = th.wbranch;
    if (!b || b->squashed || b->resolved || b->resolve_cycle < 0 || b->resolve_cycle > cycle_) continue;
    if (park_holds(t) || hold_resolve_[t] || steer_on(t)) continue;
    if (!b->ckpt_valid) {
      fail("mispredicted branch seq " + std::to_string(b->seq) + " holds no checkpoint");
      th.wbranch.reset();
      continue;
    }
    redirect_[t] = true;
    last_redirect_[t] = cycle_;
    redirect_kind_[t] = 0;
    redirect_ckpt_[t] = b->ckpt_id;
    b->resolved = true;
    stats_.mispredicts++;
    last_mispredict_cycle_ = cycle_;
    for (auto& g : th.accepted) stats_.rn2_kills += g.accept_cycle <= cycle_ - 2;
    if (k_.power.check_wakes) note_kill(t);
    // cover: a killed group whose moves would saturate a count, and one whose move would fill the count of the tag
    // that the last link of a running chain of two groups or more read or wrote
    const bool chain_on = chain_tid_ == t && chain_len_ >= 2 && cycle_ - chain_cycle_ <= 4;
    const int chain_read = chain_on ? model_.spec_map(t, chain_src_) : -1;
    const int chain_root = chain_on ? model_.spec_map(t, chain_dst_) : -1;
    for (auto& g : th.accepted) {
      std::map<int, int> extra;
      bool sat = false;
      bool chain_sat = false;
      for (auto& p : g.slots) {
        if (!p || !p->d.move || !p->d.src[0].valid || p->d.src[0].fp != p->d.dst.fp) continue;
        const int tag = model_.spec_map(t, p->d.src[0].index());
        if (tag == cfg_->zero_tag || (!p->d.src[0].fp && p->d.src[0].num == 0)) continue;
        if (model_.count_of(p->d.src[0].fp, tag) + ++extra[tag] > cfg_->count_max) {
          sat = true;
          chain_sat |= tag == chain_root || tag == chain_read;
        }
      }
      if (sat) stats_.mispredict_sat++;
      if (chain_sat) stats_.chain_mispredict_sat++;
    }
    collide_note_kill(t);
    squash_thread(t, b->seq, false);
    th.pos = b->pos + 1;
    th.ended = false;
    for (int i = 0; i < 64; i++) th.lval[i] = th.snap[i];
    th.wrong = false;
    th.wbranch.reset();
  }

  // COMMITS
  int slots = cfg_->rl_slots;
  int order[2] = {0, 1};
  if (rng_() & 1) std::swap(order[0], order[1]);
  if (commit_on_) {
    for (int i = 0; i < 2; i++) {
      const int t = order[i];
      if (t >= k_.threads) continue;
      Thread& th = threads_[t];
      if (chance(k_.commit_stall)) continue;
      // the stalled thread's oldest load misses, and commit holds of every thread
      if ((stall_on_ && t == k_.power.lm_thread) || hold_now_) continue;
      int n = 0;
      while (!th.rob.empty() && n < k_.commit_rate) {
        UopP u = th.rob.front();
        if (!committable(u)) break;
        if (u->d.dst.valid) {
          if (slots == 0) break;
          slots--;
        }
        th.rob.pop_front();
        u->committed = true;
        commits_now_.push_back(u);
        if (u->d.dst.valid) th.arch[u->d.dst.index()] = u->d.value;
        n++;
      }
    }
  }
  if (!commits_now_.empty()) last_progress_ = cycle_;

  park_redirect();

  // EXCEPTIONS AND FLUSHES
  for (int t = 0; t < k_.threads; t++) {
    if (redirect_[t] || (park_active() && t == k_.park_thread) || steer_on(t) || !chance(k_.exception)) continue;
    Thread& th = threads_[t];
    const bool empty = th.rob.empty();
    if (empty && !chance(k_.flush_empty)) continue;
    // restart point: oldest micro-op not committed
    long restart = th.pos;
    UopP oldest;
    if (!th.rob.empty()) oldest = th.rob.front();
    if (!oldest && !th.accepted.empty())
      for (auto& p : th.accepted.front().slots)
        if (p) {
          oldest = p;
          break;
        }
    if (!oldest && th.has_pending)
      for (auto& p : th.pending)
        if (p) {
          oldest = p;
          break;
        }
    if (oldest) {
      if (oldest->wrong) continue;
      restart = oldest->pos;
    } else if (th.wrong && th.wbranch) {
      restart = th.wbranch->pos + 1;
    }
    redirect_[t] = true;
    last_redirect_[t] = cycle_;
    redirect_kind_[t] = rng_() & 1 ? 1 : 2;
    redirect_ckpt_[t] = 0;
    stats_.exceptions++;
    for (auto& g : th.accepted) stats_.rn2_kills += g.accept_cycle <= cycle_ - 2;
    if (k_.power.check_wakes) note_kill(t);
    squash_thread(t, 0, true);
    th.pos = restart;
    th.ended = false;
    for (int i = 0; i < 64; i++) th.lval[i] = th.arch[i];
    th.wrong = false;
    th.wbranch.reset();
    th.walk_until = cycle_ + cfg_->walk_steps + 1;
  }

  // SQUASH RELEASES
  for (int i = 0; i < 2 && slots > 0; i++) {
    const int t = order[i];
    Thread& th = threads_[t];
    while (slots > 0 && !th.squashq.empty() && th.squashq.front().first <= cycle_ && !redirect_[t]) {
      UopP u = th.squashq.front().second;
      th.squashq.pop_front();
      if (u->dst_tag == zero && chance(0.5)) continue;  // a ZERO_TAG release may be left out
      squashes_now_.push_back(u);
      slots--;
    }
  }

  // DRIVE THE RELEASE BUS
  int s = 0;
  auto put_slot = [&](bool commit, const Uop& u) {
    put_field(top_->rl_valid, s, 1, 1);
    put_field(top_->rl_commit, s, 1, commit);
    put_field(top_->rl_tid, s, 1, u.tid);
    put_field(top_->rl_fp, s, 1, u.d.dst.fp);
    put_field(top_->rl_lreg, s * 5, 5, commit ? u.d.dst.num : rng_() & 31);
    put_field(top_->rl_tag, s * cfg_->tag_w, cfg_->tag_w, u.dst_tag);
    put_field(top_->rl_prev_tag, s * cfg_->tag_w, cfg_->tag_w, commit ? u.prev_tag : rng_() % cfg_->bank_regs[0]);
    s++;
  };
  for (auto& u : commits_now_)
    if (u->d.dst.valid) put_slot(true, *u);
  for (auto& u : squashes_now_) put_slot(false, *u);
  if (inject_release_free_ && s < cfg_->rl_slots) {
    put_field(top_->rl_valid, s, 1, 1);
    put_field(top_->rl_commit, s, 1, 0);
    put_field(top_->rl_fp, s, 1, inject_cls_);
    put_field(top_->rl_tag, s * cfg_->tag_w, cfg_->tag_w, inject_tag_);
    std::printf("INFO cycle %ld: release of free %s tag %d\n", cycle_, inject_cls_ ? "FP" : "integer", inject_tag_);
    inject_release_free_ = false;
    s++;
  }

  for (int t = 0; t < k_.threads; t++) {
    if (!redirect_[t]) continue;
    put_field(top_->redir_valid, t, 1, 1);
    put_field(top_->redir_kind, t * 2, 2, redirect_kind_[t]);
    put_field(top_->redir_ckpt, t * cfg_->ckpt_w, cfg_->ckpt_w, redirect_ckpt_[t]);
  }
}

void AlpEnv::drive_resolutions() {
  resolves_now_.clear();
  for (int t = 0; t < k_.threads; t++) {
    if (park_holds(t) || hold_resolve_[t]) continue;
    const int cap = steer_on(t) ? steer_resolve_cap(t) : -1;
    int mine = 0;
    for (auto& p : threads_[t].rob) {
      if (static_cast<int>(resolves_now_.size()) >= cfg_->br_resolve) break;
      if (cap >= 0 && mine >= cap) break;
      Uop& u = *p;
      if (!u.d.branch || u.resolved || u.mispredict || u.squashed) continue;
      if (u.resolve_cycle < 0 || u.resolve_cycle > cycle_) continue;
      if (!u.ckpt_valid) {
        u.resolved = true;
        continue;
      }
      u.resolved = true;
      resolves_now_.push_back(u.ckpt_id);
      mine++;
    }
  }
  for (std::size_t i = 0; i < resolves_now_.size(); i++) {
    put_field(top_->br_valid, i, 1, 1);
    put_field(top_->br_ckpt, i * cfg_->ckpt_w, cfg_->ckpt_w, resolves_now_[i]);
  }
}

// DECODE
UopP AlpEnv::next_uop(int tid) {
  Thread& th = threads_[tid];
  auto u = std::make_shared<Uop>();
  if (th.wrong) {
    if (th.wrong_len >= k_.wrong_path_max) return nullptr;
    wrong_mix_.fp = k_.thread_fp[tid] >= 0 ? k_.thread_fp[tid] : 0.25;
    u->d = wrong_path_uop(rng_, wrong_mix_, th.lval);
    if (k_.wrong_moves && rng_() % 4) {
      // wrong paths of the move loop pile more references on x5
      UopDesc m;
      m.move = true;
      m.dst.valid = true;
      m.dst.num = 6 + static_cast<int>(rng_() % 20);
      m.src[0].valid = true;
      m.src[0].num = 5;
      m.value = th.lval[5];
      u->d = m;
    }
    u->wrong = true;
    th.wrong_len++;
  } else {
    if (!th.stream || !th.stream->at(th.pos, u->d)) {
      th.ended = true;
      return nullptr;
    }
    u->pos = th.pos;
  }
  u->seq = ++seq_;
  u->tid = tid;
  for (int k = 0; k < 3; k++) {
    const Lreg& r = u->d.src[k];
    u->src_value[k] = (r.valid && (r.fp || r.num)) ? th.lval[r.index()] : 0;
  }
  if (!u->wrong && u->d.dst.valid) {
    if (u->d.move && u->d.value != u->src_value[0])
      fail("stream: move at position " + std::to_string(u->pos) + " writes a value other than its source");
    if (u->d.zero && u->d.value != 0)
      fail("stream: zero idiom at position " + std::to_string(u->pos) + " writes a nonzero value");
  }
  return u;
}

// Integer offer drain for shortfall wakes. While commits are held, groups of one micro-op take the integer registers
// that the powered banks can offer down to an aimed size, two or none in turn from one hold to the next, and a full
// group then meets that offer. The powered banks are then full but for that offer, so one decision must bring back
// enough banks for the rest of the width.
int AlpEnv::aimed_group_size(int width) {
  const AlpPower& pw = power();
  int offer = 0;
  for (int b = 0; b < cfg_->num_banks; b++) {
    if (!pw.offered(0, b)) continue;
    int free_regs = 0;
    for (int n = 0; n < cfg_->bank_regs[0]; n++) free_regs += model_.reg(0, (b << cfg_->entry_w) | n).count == 0;
    offer += std::min(free_regs, 2);
  }

  // destinations of groups accepted and not yet shown
  int pending = 0;
  for (int t = 0; t < 2; t++)
    for (auto& g : threads_[t].accepted)
      for (auto& u : g.slots)
        if (u && u->d.dst.valid && !u->d.dst.fp) pending++;

  const long holds = k_.power.hold_period > 0 ? (cycle_ - traffic_start_) / k_.power.hold_period : 0;
  const int target = holds % 2 ? 0 : 2;
  return offer - pending > target ? 1 : width;
}

bool AlpEnv::form_group(int tid) {
  Thread& th = threads_[tid];
  const int W = cfg_->rn_width;
  th.pending.assign(W, nullptr);
  int want = std::min(k_.group_max, chance(k_.group_full) ? W : rnd(1, W));
  if (k_.short_aim && hold_now_) want = aimed_group_size(W);
  int branch_cap = cfg_->ckpt_per_group;
  if (steer_on(tid)) {
    branch_cap = steer_branch_cap(tid);
    if (steer_phase_ == 2) want = W;
  }
  int got = 0;
  int branches = 0;
  for (int s = 0; s < W && got < want; s++) {
    if (s > 0 && chance(k_.slot_hole)) continue;
    const long save_pos = th.pos;
    const long save_len = th.wrong_len;
    UopP u = next_uop(tid);
    if (!u) break;
    if (u->d.branch && branches == branch_cap) {
      // put it back for the next group
      th.pos = save_pos;
      th.wrong_len = save_len;
      seq_--;
      break;
    }
    branches += u->d.branch;
    if (!u->wrong) th.pos++;
    if (u->d.dst.valid) th.lval[u->d.dst.index()] = u->d.value;
    if (u->d.branch && !u->wrong && !th.wrong && chance(steer_on(tid) ? 0.0 : park_mispredict_chance(tid))) {
      u->mispredict = true;
      th.wrong = true;
      th.wrong_len = 0;
      std::copy(th.lval, th.lval + 64, th.snap);
      th.wbranch = u;
    }
    th.pending[s] = u;
    got++;
  }
  th.has_pending = got > 0;
  return th.has_pending;
}

void AlpEnv::drive_decode() {
  presented_tid_ = -1;
  if (decode_on_ && !hold_decode_ && steer_decode()) return;
  if (!decode_on_ || hold_decode_ || aim_pause_ || cycle_ < phase_pause_until_ || chance(k_.decode_idle)) return;
  std::vector<int> order;
  for (int t = 0; t < k_.threads; t++)
    if (!decode_capped(t)) order.push_back(t);
  if (order.empty()) return;
  if (order.size() == 2) {
    const bool swap = k_.prefer0 == 0.5 ? (rng_() & 1) != 0 : !chance(k_.prefer0);
    if (swap) std::swap(order[0], order[1]);
  }
  int pick = -1;
  for (int t : order)
    if (rdy_[t]) {
      pick = t;
      break;
    }
  if (pick < 0 && measuring_) {
    stats_.ready_low_cycles++;
    if (model_.free_regs(0) >= 2 * cfg_->rn_width && model_.free_regs(1) >= 2 * cfg_->rn_width &&
        model_.live_ckpts(0) + model_.live_ckpts(1) + 2 <= cfg_->num_ckpts &&
        credit_granted_ - groups_since_reset_ >= 3)
      stats_.ready_low_ample++;
    if (k_.trace) {
      std::printf("TRACE %ld no ready thread: credit %ld ckpts live %d free int by bank", cycle_,
                  credit_granted_ - groups_since_reset_, model_.live_ckpts(0) + model_.live_ckpts(1));
      for (int b = 0; b < cfg_->num_banks; b++) {
        int n = 0;
        for (int e = 0; e < cfg_->bank_regs[0]; e++) n += model_.reg(0, (b << cfg_->entry_w) | e).count == 0;
        std::printf(" %d", n);
      }
      std::printf("\n");
    }
  }
  if (pick < 0) {
    if (!chance(k_.present_not_ready)) return;
    pick = order[0];
  }
  Thread& th = threads_[pick];
  if (!th.has_pending && !form_group(pick)) return;

  if (rdy_[pick] && !redirect_[pick]) inject_rename_errors(pick);
  present_group(pick);
}

void AlpEnv::present_group(int pick) {
  Thread& th = threads_[pick];
  presented_tid_ = pick;
  top_->rn_in_valid = 1;
  top_->rn_in_tid = pick;
  for (int s = 0; s < cfg_->rn_width; s++) {
    UopP& p = th.pending[s];
    if (!p) {
      // idle slot fields are ignored
      put_field(top_->rn_in_dst_lreg, s * 5, 5, rng_() & 31);
      continue;
    }
    const UopDesc& d = p->d;
    put_field(top_->rn_in_slot_valid, s, 1, 1);
    put_field(top_->rn_in_dst_valid, s, 1, d.dst.valid || p->x0_dst);
    put_field(top_->rn_in_dst_fp, s, 1, p->x0_dst ? 0 : d.dst.fp);
    put_field(top_->rn_in_dst_lreg, s * 5, 5, p->x0_dst ? 0 : d.dst.num);
    put_field(top_->rn_in_move, s, 1, d.move);
    put_field(top_->rn_in_zero, s, 1, d.zero);
    put_field(top_->rn_in_branch, s, 1, d.branch);
    for (int k = 0; k < 3; k++) {
      const int idx = s * 3 + k;
      put_field(top_->rn_in_src_valid, idx, 1, d.src[k].valid);
      put_field(top_->rn_in_src_fp, idx, 1, d.src[k].fp);
      put_field(top_->rn_in_src_lreg, idx * 5, 5, d.src[k].num);
    }
  }
}

// ISSUE
void AlpEnv::drive_issue() {
  if (issue_hold) return;
  IssueRec rec;
  rec.cycle = cycle_;
  rec.tallied = measuring_;
  int free_slots[2] = {std::min(cfg_->rd_slots[0], k_.int_issue_limit), std::min(cfg_->rd_slots[1], k_.fp_issue_limit)};
  uint64_t taken[2] = {0, 0};
  // slots held for the timed retries of this cycle
  uint64_t held[2] = {0, 0};
  if (k_.retry_timed)
    for (auto& p : pool_)
      if (!p->squashed && p->needs_issue && p->attempts > 0 && p->issue_cycle < 0 && p->last_issue == cycle_ - 2)
        for (int c = 0; c < 2; c++) held[c] |= p->last_slots[c];

  if (k_.collide.ret_read_aim) collide_ret_release();

  // drop finished and squashed entries
  pool_.erase(std::remove_if(pool_.begin(), pool_.end(),
                             [](const UopP& p) { return p->squashed || !p->needs_issue; }),
              pool_.end());
  std::vector<UopP> order(pool_.begin(), pool_.end());
  std::stable_sort(order.begin(), order.end(), [](const UopP& a, const UopP& b) {
    if ((a->attempts > 0) != (b->attempts > 0)) return a->attempts > 0;
    return a->seq < b->seq;
  });
  if (k_.issue_random) std::shuffle(order.begin(), order.end(), rng_);
  if (k_.wake_result_aim)
    std::stable_partition(order.begin(), order.end(),
                          [&](const UopP& p) { return p->attempts > 0 || writes_waking_bank(*p); });

  // consumers of results held by writeback ready go first
  const auto on_bus_held = [&](int cls, int tag) {
    return std::find(presented_wb_.begin(), presented_wb_.end(), std::make_pair(cls, tag)) != presented_wb_.end();
  };
  if (k_.held_bus_hint > 0 && !presented_wb_.empty())
    std::stable_partition(order.begin(), order.end(), [&](const UopP& p) {
      for (int k = 0; k < 3; k++)
        if (p->d.src[k].valid && on_bus_held(p->d.src[k].fp, p->src_tag[k])) return true;
      return false;
    });

  for (auto& p : order) {
    Uop& u = *p;
    if (u.issue_cycle >= 0 || u.out_cycle >= cycle_) continue;
    if (k_.retry_timed && u.attempts > 0 && u.last_issue > cycle_ - 2) continue;
    if (u.attempts == 0 && chance(k_.issue_skip)) continue;
    int aim_bank = -1;
    if (stall_on_ && u.tid == k_.power.lm_thread && u.attempts == 0) {
      const bool drawn = chance(k_.power.lm_issue);
      aim_bank = collide_ret_aim(p, drawn);
      if (aim_bank == -2 || (!drawn && aim_bank < 0)) continue;
    }
    std::vector<Operand> ops[2];
    bool ok = true;
    for (int k = 0; k < 3 && ok; k++) {
      const Lreg& r = u.d.src[k];
      if (!r.valid) continue;
      const int cls = r.fp;
      const int tag = u.src_tag[k];
      Operand op{k, tag, 0, false, -1};
      if (tag == cfg_->zero_tag) {
        if (!chance(k_.zero_request)) continue;
        op.hint = static_cast<int>(rng_() % 2);
        ops[cls].push_back(op);
        continue;
      }
      const AlpModel::Reg& reg = model_.reg(cls, tag);
      const UopP& prod = reg.producer;
      op.producer_wb = reg.written;
      if (reg.written >= 0 && reg.written <= cycle_ - 1) {
        if (prod && prod->exec_ready >= cycle_ - 1 && chance(k_.exec_hint)) op.hint = 2;
      } else if (accepted_now_.count({cls, tag})) {
        if (chance(k_.bus_hint))
          op.hint = 1;
        else if (k_.bus_exec_hint > 0 && k_.bus_hint < 1 && chance(k_.bus_exec_hint / (1 - k_.bus_hint)))
          op.hint = 2;
        else
          ok = false;
      } else if (k_.held_bus_hint > 0 && on_bus_held(cls, tag) && chance(k_.held_bus_hint)) {
        // producer on the bus while writeback ready is low
        op.hint = 1;
        op.bus_miss = true;
        op.held = true;
      } else if (prod && prod->exec_ready >= 0 && prod->exec_ready == cycle_ && chance(k_.spec_bus_hint)) {
        op.hint = 1;
        op.bus_miss = true;
      } else if (prod && prod->exec_ready >= cycle_ + 1 && prod->exec_ready <= cycle_ + 2 && chance(k_.exec_hint)) {
        op.hint = 2;
      } else {
        ok = false;
      }
      if (ok) ops[cls].push_back(op);
    }
    if (!ok) continue;
    // first attempts aimed at one, two or three cycles after the last producer was accepted, or held for a delay
    if ((k_.read_age_aim || k_.issue_delay > 0) && u.attempts == 0) {
      long last = -1;
      for (int c = 0; c < 2; c++)
        for (auto& op : ops[c])
          if (op.tag != cfg_->zero_tag && op.hint == 0) last = std::max(last, op.producer_wb);
      if (last >= 0) {
        if (u.read_age == 0) u.read_age = k_.read_age_aim ? rnd(1, 3) : k_.issue_delay;
        if (cycle_ - last < u.read_age) continue;
      }
    }
    int need[2];
    for (int c = 0; c < 2; c++) need[c] = (static_cast<int>(ops[c].size()) + cfg_->rd_ops[c] - 1) / cfg_->rd_ops[c];
    if (need[0] > free_slots[0] || need[1] > free_slots[1]) continue;
    int fp3_slot = k_.fp3_slot_rule || k_.fp3_breach > 0
                       ? fp3_pick_slot(p, static_cast<int>(ops[1].size()), taken[1], held[1])
                       : -1;
    if (k_.fp3_breach > 0 && need[1] == 1 && ops[1].size() == 3) {
      const int breach = fp3_breach_slot(p, taken[1]);
      if (breach != -1) fp3_slot = breach;
    }
    if (fp3_slot == -2) continue;

    if (need[0] + need[1] == 0) {
      // nothing to read
      u.needs_issue = false;
      const int lat = exec_latency(u);
      u.exec_ready = std::max(cycle_ + 2 + lat, u.out_cycle + 3);
      if (u.d.dst.valid)
        exec_.push_back(p);
      else {
        u.executed = true;
        u.done_cycle = u.exec_ready;
      }
      if (u.d.branch) u.resolve_cycle = u.exec_ready + rnd(k_.branch_delay_min, k_.branch_delay_max);
      continue;
    }

    if (aim_bank >= 0) {
      collide_ret_aimed_[aim_bank] = true;
      collide_ret_hold_[aim_bank] = nullptr;
      collide_.ret_read_aims++;
    }
    if (u.attempts == 0) stats_.issued_uops++;
    if (u.attempts == 0 && measuring_) stats_.read_issued_uops++;
    if (measuring_ && cycle_ - reset_cycle_ > k_.warmup) stats_.window_attempts++;
    stats_.attempts++;
    u.issue_cycle = cycle_;
    // a timed retry takes its old slots when it needs the same number
    const bool timed = u.attempts > 0 && u.last_issue == cycle_ - 2;
    bool same = timed;
    for (int c = 0; c < 2; c++)
      if (__builtin_popcountll(u.last_slots[c]) != need[c] || (u.last_slots[c] & taken[c])) same = false;
    bool clean = true;
    uint64_t slots_now[2] = {0, 0};
    for (int c = 0; c < 2; c++) {
      const int per = cfg_->rd_ops[c];
      uint64_t own = same ? u.last_slots[c] : 0;
      for (std::size_t i = 0; i < ops[c].size(); i += per) {
        SlotRec sr;
        sr.cls = c;
        sr.slot = 0;
        if (c == 1 && fp3_slot >= 0) {
          sr.slot = fp3_slot;
        } else if (own) {
          while (!((own >> sr.slot) & 1)) sr.slot++;
          own &= ~(1ULL << sr.slot);
        } else {
          while (((taken[c] | held[c]) >> sr.slot) & 1) sr.slot++;
          if (sr.slot >= cfg_->rd_slots[c]) {
            sr.slot = 0;
            while ((taken[c] >> sr.slot) & 1) sr.slot++;
          }
        }
        taken[c] |= 1ULL << sr.slot;
        slots_now[c] |= 1ULL << sr.slot;
        for (std::size_t j = i; j < ops[c].size() && j < i + per; j++)
          if (ops[c][j].hint == 1 || (ops[c][j].tag != cfg_->zero_tag && bank_closed(c, cfg_->bank_of(ops[c][j].tag))))
            clean = false;
        sr.u = p;
        for (std::size_t j = i; j < ops[c].size() && j < i + per; j++) sr.ops.push_back(ops[c][j]);
        if (c == 1 && sr.ops.size() == 3) sr.fp3_sure = fp3_sure_fill(sr);
        free_slots[c]--;
        rec.slots.push_back(sr);
      }
    }
    // retry bound series: a clean first attempt, then clean retries in the same slots two cycles apart
    if (!clean) {
      u.bounded_run = 0;
    } else if (same && u.bounded_run > 0) {
      u.bounded_run++;
      stats_.timed_retries++;
    } else {
      u.bounded_run = 1;
    }
    u.last_issue = cycle_;
    u.last_slots[0] = slots_now[0];
    u.last_slots[1] = slots_now[1];
    if (k_.fp3_slot_rule && need[1] == 1) fp3_on_attempt(p, ops[1], __builtin_ctzll(slots_now[1]), clean, same);
  }

  if (k_.fp3_breach > 0) fp3_note_breaches(rec);

  // drive the ports and collect figures
  for (auto& sr : rec.slots) {
    const int c = sr.cls;
    const int per = cfg_->rd_ops[c];
    const Uop& u = *sr.u;
    if (c) {
      put_field(top_->op_fp_valid, sr.slot, 1, 1);
      put_field(top_->op_fp_tid, sr.slot, 1, u.tid);
      put_field(top_->op_fp_retry, sr.slot, 1, u.attempts > 0);
    } else {
      put_field(top_->op_int_valid, sr.slot, 1, 1);
      put_field(top_->op_int_tid, sr.slot, 1, u.tid);
      put_field(top_->op_int_retry, sr.slot, 1, u.attempts > 0);
    }
    for (std::size_t i = 0; i < sr.ops.size(); i++) {
      const Operand& op = sr.ops[i];
      const int idx = sr.slot * per + static_cast<int>(i);
      if (c) {
        put_field(top_->op_fp_opnd_valid, idx, 1, 1);
        put_field(top_->op_fp_tag, idx * cfg_->tag_w, cfg_->tag_w, op.tag);
        put_field(top_->op_fp_hint, idx * 2, 2, op.hint);
      } else {
        put_field(top_->op_int_opnd_valid, idx, 1, 1);
        put_field(top_->op_int_tag, idx * cfg_->tag_w, cfg_->tag_w, op.tag);
        put_field(top_->op_int_hint, idx * 2, 2, op.hint);
      }
      if (op.tag == cfg_->zero_tag) {
        stats_.operands_zero++;
        continue;
      }
      if (op.hint == 2) {
        stats_.operands_exec++;
        continue;
      }
      stats_.operands++;
      power_.on_read(cycle_, c, op.tag);
      if (op.hint == 1 && !op.bus_miss) stats_.operands_bus++;
      const long age = op.hint == 1 ? 0 : cycle_ - op.producer_wb;
      if (op.hint == 0 && age == 1) stats_.operands_wb1++;
      if (age <= 3) stats_.operands_near++;
      if (measuring_ && cycle_ - reset_cycle_ > k_.warmup) {
        stats_.window_operands++;
        if (age <= 3) stats_.window_operands_near++;
      }
      // stale-tag cover: a read of a tag reallocated since an earlier read of it
      long& seen = last_read_alloc_[c][op.tag];
      if (seen >= 0 && seen != alloc_cycle_[c][op.tag]) stats_.stale_reads++;
      seen = alloc_cycle_[c][op.tag];
    }
  }
  if (k_.trace)
    for (auto& sr : rec.slots) {
      std::printf("TRACE %ld issue %s slot %d seq %lu retry %d", cycle_, sr.cls ? "fp" : "int", sr.slot,
                  static_cast<unsigned long>(sr.u->seq), sr.u->attempts > 0);
      for (auto& op : sr.ops) std::printf(" [src%d tag %d hint %d]", op.k, op.tag, op.hint);
      std::printf("\n");
    }
  if (!rec.slots.empty()) issued_.push_back(rec);
}

// PROTOCOL ERRORS
bool AlpEnv::block_empty() const {
  for (int t = 0; t < 2; t++)
    if (!threads_[t].accepted.empty()) return false;
  return true;
}

void AlpEnv::inject_rename_errors(int tid) {
  Thread& th = threads_[tid];
  if (k_.x0_dst_at >= 0 && !x0_armed_ && cycle_ >= k_.x0_dst_at)
    for (auto& p : th.pending)
      if (p && !p->d.dst.valid && !p->d.branch) {
        p->x0_dst = true;
        x0_armed_ = true;
        break;
      }
  if (k_.third_branch_at >= 0 && !third_armed_ && cycle_ >= k_.third_branch_at) {
    int branches = 0;
    int convertible = 0;
    for (auto& p : th.pending)
      if (p) {
        branches += p->d.branch;
        convertible += !p->d.branch && !p->d.move && !p->d.zero;
      }
    // Moves and zero idioms are not turned into branches. A group without room for a third branch is left as it
    // is, and a later group is tried.
    if (branches + convertible >= 3) {
      for (auto it = th.pending.rbegin(); it != th.pending.rend() && branches < 3; ++it)
        if (*it && !(*it)->d.branch && !(*it)->d.move && !(*it)->d.zero) {
          (*it)->d.branch = true;
          branches++;
        }
      int seen = 0;
      for (auto& p : th.pending)
        if (p && p->d.branch && ++seen == 3) p->no_ckpt = true;
      third_armed_ = true;
    }
  }
}

void AlpEnv::inject_stray_ckpt() {
  const bool res = k_.stray_resolve_at >= 0 && !stray_resolve_done_ && cycle_ >= k_.stray_resolve_at;
  const bool mis = k_.stray_mispredict_at >= 0 && !stray_mispredict_done_ && cycle_ >= k_.stray_mispredict_at;
  if (!res && !mis) return;
  // no group in the rename stages, so no checkpoint is being taken, and no
  // redirect in this cycle or the two before, whose freed checkpoints the
  // model drops at once while the checkpoint unit holds them to the next cycle
  if (!block_empty() || presented_tid_ >= 0) return;
  for (int t = 0; t < 2; t++)
    if (redirect_[t] || cycle_ - last_redirect_[t] < 3) return;
  int id = -1;
  for (int i = 0; i < cfg_->num_ckpts && id < 0; i++)
    if (!model_.ckpt_live(i) && std::find(resolves_now_.begin(), resolves_now_.end(), i) == resolves_now_.end()) id = i;
  if (id < 0) return;
  if (res && static_cast<int>(resolves_now_.size()) < cfg_->br_resolve) {
    const int i = static_cast<int>(resolves_now_.size());
    put_field(top_->br_valid, i, 1, 1);
    put_field(top_->br_ckpt, i * cfg_->ckpt_w, cfg_->ckpt_w, id);
    stray_resolve_done_ = true;
    expected_errors |= kErrCkpt;
    std::printf("INFO cycle %ld: resolution of free checkpoint %d\n", cycle_, id);
    if (on_stray_ckpt) on_stray_ckpt(*this);
  } else if (mis && !redirect_[0]) {
    put_field(top_->redir_valid, 0, 1, 1);
    put_field(top_->redir_kind, 0, 2, 0);
    put_field(top_->redir_ckpt, 0, cfg_->ckpt_w, id);
    stray_mispredict_done_ = true;
    expected_errors |= kErrCkpt;
    std::printf("INFO cycle %ld: mispredict of free checkpoint %d\n", cycle_, id);
    if (on_stray_ckpt) on_stray_ckpt(*this);
  }
}

// A checkpoint is surely free when the model holds it free, no group with a branch is inside rename, where it
// could be taking one, and no redirect of the last two cycles may still be freeing the checkpoints of killed groups.
bool AlpEnv::ckpt_surely_free(int id) const {
  if (model_.ckpt_live(id)) return false;
  for (int t = 0; t < 2; t++) {
    if (cycle_ - last_redirect_[t] < 3) return false;
    for (const auto& g : threads_[t].accepted)
      for (const auto& p : g.slots)
        if (p && p->d.branch) return false;
  }
  return true;
}

// A mispredict naming a checkpoint not live for its thread acts in no unit. The harness keeps every group of the
// thread, the group presented in the same cycle included, and expects the checkpoint error bit alone.
bool AlpEnv::drive_stray_mispredict(int tid, int id) {
  if (redirect_[tid] || get_field(top_->redir_valid, tid, 1)) return false;
  if (model_.redirect_acts(tid, 0, id)) {
    fail("testbench: stray mispredict of thread " + std::to_string(tid) + " names its live checkpoint " +
         std::to_string(id));
    return false;
  }
  put_field(top_->redir_valid, tid, 1, 1);
  put_field(top_->redir_kind, tid * 2, 2, 0);
  put_field(top_->redir_ckpt, tid * cfg_->ckpt_w, cfg_->ckpt_w, id);
  expected_errors |= kErrCkpt;
  const int owner = model_.ckpt_owner(id);
  if (owner < 0) stats_.strays_free++;
  else stats_.strays_other++;
  if (presented_tid_ == tid && rdy_[tid]) stats_.strays_group_taken++;
  for (const auto& g : threads_[tid].accepted)
    if (g.accept_cycle < cycle_) {
      stats_.strays_groups_inside++;
      break;
    }
  if (k_.trace || !measuring_ || k_.stray_mispredict <= 0)
    std::printf("INFO cycle %ld: mispredict of thread %d names checkpoint %d, %s\n", cycle_, tid, id,
                owner < 0 ? "free" : "held by the other thread");
  return true;
}

void AlpEnv::inject_strays() {
  if (k_.stray_mispredict <= 0 || !measuring_) return;
  for (int t = 0; t < k_.threads; t++) {
    if (redirect_[t] || !chance(k_.stray_mispredict)) continue;
    const int other = 1 - t;
    const bool held = k_.threads == 2 && (rng_() & 1);
    std::vector<int> ids;
    for (int id = 0; id < cfg_->num_ckpts; id++) {
      const bool resolving = std::find(resolves_now_.begin(), resolves_now_.end(), id) != resolves_now_.end();
      if (held ? model_.ckpt_owner(id) == other && !redirect_[other] && !resolving : ckpt_surely_free(id))
        ids.push_back(id);
    }
    if (!ids.empty()) drive_stray_mispredict(t, ids[rng_() % ids.size()]);
  }
}

std::string AlpEnv::injections_missed() const {
  std::string s;
  if (k_.x0_dst_at >= 0 && !x0_done_) s += " x0-destination";
  if (k_.third_branch_at >= 0 && !third_done_) s += " third-branch";
  if (k_.stray_resolve_at >= 0 && !stray_resolve_done_) s += " stray-resolution";
  if (k_.stray_mispredict_at >= 0 && !stray_mispredict_done_) s += " stray-mispredict";
  if (k_.credit_over_at >= 0 && !credit_over_done_) s += " credit-overflow";
  return s;
}

// RETRY BOUND
bool AlpEnv::bank_closed(int cls, int bank) const {
  const uint64_t ret = cls ? get_field(top_->pw_fp_ret, 0, cfg_->num_banks) : get_field(top_->pw_int_ret, 0, cfg_->num_banks);
  const uint64_t iso = cls ? get_field(top_->pw_fp_iso, 0, cfg_->num_banks) : get_field(top_->pw_int_iso, 0, cfg_->num_banks);
  return !power_.ack(cls, bank) || ((ret >> bank) & 1) || ((iso >> bank) & 1);
}

// A result for a waking bank is accepted while iso is high only when it comes three cycles after its group and the
// acknowledge is late, so these micro-ops go first and take the shortest latency.
bool AlpEnv::writes_waking_bank(const Uop& u) const {
  return u.d.dst.valid && !u.elim && cfg_->tag_in_range(u.d.dst.fp, u.dst_tag) &&
         power_.waking(u.d.dst.fp, cfg_->bank_of(u.dst_tag));
}

int AlpEnv::exec_latency(const Uop& u) {
  const int lat = chance(k_.short_lat) ? k_.lat_min : rnd(k_.lat_min, k_.lat_max);
  if (!k_.wake_result_aim || !writes_waking_bank(u)) return lat;
  stats_.wake_aimed++;
  return k_.lat_min;
}

// attempts within which a micro-op is granted, 0 for no bound
int AlpEnv::retry_bound(const Uop& u) const {
  int bound = 0;
  if (u.last_slots[0]) bound = cfg_->large ? 8 : 4;
  if (u.last_slots[1]) {
    // the FP figure holds only while the FP cache keeps the fills
    if (!k_.cache_fp) return 0;
    bound = std::max(bound, cfg_->large ? 7 : 3);
  }
  return bound;
}

// CREDIT
void AlpEnv::drive_credit() {
  credit_now_ = false;
  if (k_.credit_over_at >= 0 && !credit_over_done_ && cycle_ >= k_.credit_over_at) {
    // fill the credit count to its maximum with the block empty, then one more
    if (credit_to_grant_ == 0 && credit_returns_.empty() && block_empty()) {
      if (credit_granted_ - groups_since_reset_ < cfg_->credit_max) {
        credit_now_ = true;
      } else {
        credit_over_done_ = true;
        expected_errors |= kErrCredit;
        std::printf("INFO cycle %ld: credit beyond the maximum\n", cycle_);
      }
      top_->rn_out_credit = 1;
      return;
    }
  }
  if (credit_to_grant_ > 0) {
    credit_now_ = true;
    credit_to_grant_--;
  } else if (!hold_credit_ && !credit_returns_.empty() && credit_returns_.front() <= cycle_) {
    credit_now_ = true;
    credit_returns_.pop_front();
  }
  top_->rn_out_credit = credit_now_;
}

// APB MASTER
void AlpEnv::drive_apb() {
  if (apb_phase_ == 0) {
    if (apb_queue_.empty()) return;
    const ApbOp& op = apb_queue_.front();
    top_->PSEL = 1;
    top_->PENABLE = 0;
    top_->PWRITE = op.write;
    top_->PADDR = op.addr;
    apb_pwdata_ = op.write ? op.data : static_cast<uint32_t>(rng_());
    apb_pprot_ = rng_() & 7;
    top_->PWDATA = apb_pwdata_;
    top_->PSTRB = op.write ? op.strb : 0;
    top_->PPROT = apb_pprot_;
    apb_phase_ = 1;
    return;
  }
  // every setup signal holds through the access phase
  const ApbOp& op = apb_queue_.front();
  top_->PSEL = 1;
  top_->PENABLE = 1;
  top_->PWRITE = op.write;
  top_->PADDR = op.addr;
  top_->PWDATA = apb_pwdata_;
  top_->PSTRB = op.write ? op.strb : 0;
  top_->PPROT = apb_pprot_;
  apb_phase_ = 2;
}

// POWER SWITCHES
void AlpEnv::drive_power() { power_.drive_ack(cycle_); }

bool AlpEnv::work_left() const {
  for (int t = 0; t < k_.threads; t++) {
    const Thread& th = threads_[t];
    if (!th.rob.empty() || !th.accepted.empty() || !th.squashq.empty() || th.has_pending) return true;
  }
  return false;
}

// ONE CYCLE
bool AlpEnv::step() {
  if (stopped_) return false;
  // mid-traffic reset
  for (long at : k_.reset_at)
    if (at == cycle_) {
      std::printf("INFO cycle %ld: reset in traffic, walks end at %ld %ld\n", cycle_, threads_[0].walk_until,
                  threads_[1].walk_until);
      do_reset(rnd(1, 4), k_.reset_garbage);
      last_progress_ = cycle_;
      return !failed();
    }

  if (power_reset_due()) {
    do_reset(rnd(1, 4), k_.reset_garbage);
    last_progress_ = cycle_;
    return !failed();
  }

  since_reset_++;
  sample_outputs();
  observe_rename();
  observe_replays();
  observe_data();

  // error injection
  if (cycle_ == k_.release_free_at || cycle_ == k_.write_free_at) {
    inject_cls_ = rng_() & 1;
    inject_tag_ = -1;
    for (int tries = 0; tries < 1000 && inject_tag_ < 0; tries++) {
      const int tag = rng_() % cfg_->tag_space();
      if (cfg_->tag_in_range(inject_cls_, tag) && model_.reg(inject_cls_, tag).count == 0) inject_tag_ = tag;
    }
    if (inject_tag_ < 0) fail("no free register found for error injection");
    else if (cycle_ == k_.release_free_at) {
      inject_release_free_ = true;
      expected_errors |= inject_cls_ ? 0x2 : 0x1;
    } else {
      inject_write_free_ = true;
      expected_errors |= inject_cls_ ? 0x8 : 0x4;
    }
  }

  clear_inputs();
  top_->rst_n = 1;
  update_stall();
  power_traffic();
  if (on_cycle) on_cycle(*this);
  if (k_.power.lm_burst_aim) aim_track();
  if (traffic_) {
    steer_cycle();
    drive_writeback();
    collide_pick_commits();
    drive_redirects_and_commits();
    drive_resolutions();
    collide_resolutions();
    hold_decode_ = (k_.stray_resolve_at >= 0 && !stray_resolve_done_ && cycle_ >= k_.stray_resolve_at) ||
                   (k_.stray_mispredict_at >= 0 && !stray_mispredict_done_ && cycle_ >= k_.stray_mispredict_at) ||
                   (k_.credit_over_at >= 0 && !credit_over_done_ && cycle_ >= k_.credit_over_at);
    if (on_decode) {
      presented_tid_ = -1;
      on_decode(*this);
    } else {
      drive_decode();
    }
    inject_stray_ckpt();
    inject_strays();
    drive_issue();
  } else {
    accepted_now_.clear();
    accepted_results_.clear();
    commits_now_.clear();
    squashes_now_.clear();
    resolves_now_.clear();
    redirect_[0] = redirect_[1] = false;
    presented_tid_ = -1;
  }
  drive_credit();
  drive_apb();
  drive_power();
  uint64_t lm = stall_on_ ? 1ULL << k_.power.lm_thread : 0;
  if (k_.lm_stall_toggle) lm |= (cycle_ / 97) & 3;
  lm &= lm_stall_mask;
  put_field(top_->lm_stall, 0, cfg_->num_threads, lm);
  note_group_wait();

  eval_low();
  // ready outputs are registered
  for (int t = 0; t < cfg_->num_threads; t++)
    if (static_cast<int>(get_field(top_->rn_in_ready, t, 1)) != rdy_[t])
      fail("rename ready changed with the inputs of its own cycle");
  if (top_->wb_int_ready != wb_rdy_[0] || top_->wb_fp_ready != wb_rdy_[1])
    fail("writeback ready changed with the inputs of its own cycle");

  // APB access phase completes here
  if (apb_phase_ == 2) {
    ApbOp op = apb_queue_.front();
    apb_queue_.pop_front();
    apb_phase_ = 0;
    if (!top_->PREADY) fail("PREADY low in an access phase");
    const bool err = top_->PSLVERR;
    if (err != op.expect_error)
      fail("APB " + std::string(op.write ? "write" : "read") + " of address " + std::to_string(op.addr) +
           (err ? " answered with PSLVERR" : " answered without PSLVERR"));
    if (op.write) power_.apb_write(cycle_, op.addr, op.data, op.strb, err);
    if (op.done) op.done(top_->PRDATA, err);
  } else if (top_->PSLVERR && top_->PSEL && top_->PENABLE) {
    fail("PSLVERR outside an access phase");
  }

  // TRANSFERS AT THE EDGE
  for (auto& p : accepted_results_) {
    power_.on_result(cycle_, p->d.dst.fp, p->dst_tag);
    if (k_.power.lm_burst_aim) aim_result(p);
    p->wb_cycle = cycle_;
    p->executed = true;
    p->done_cycle = cycle_;
    model_.result(cycle_, p->d.dst.fp, p->dst_tag, p->d.value);
    stats_.results++;
    last_progress_ = cycle_;
  }
  if (!accepted_results_.empty())
    exec_.erase(std::remove_if(exec_.begin(), exec_.end(), [](const UopP& p) { return p->wb_cycle >= 0 || p->squashed; }),
                exec_.end());
  auto written = [this](int cls, int tag) {
    return cfg_->tag_in_range(cls, tag) ? model_.reg(cls, tag).written : -1L;
  };
  for (auto& u : commits_now_) {
    stats_.commits++;
    if (!u->d.dst.valid) continue;
    const long w = written(u->d.dst.fp, u->prev_tag);
    model_.commit(cycle_, u->tid, *u);
    note_release(u->d.dst.fp, u->prev_tag, w);
  }
  for (auto& u : squashes_now_) {
    stats_.squashes++;
    const long w = written(u->d.dst.fp, u->dst_tag);
    model_.squash(cycle_, *u);
    note_release(u->d.dst.fp, u->dst_tag, w);
  }
  for (int t = 0; t < k_.threads; t++) {
    if (!redirect_[t]) continue;
    if (redirect_kind_[t] == 0) {
      if (!model_.mispredict(cycle_, t, redirect_ckpt_[t]))
        fail("testbench: mispredict of thread " + std::to_string(t) + " names checkpoint " +
             std::to_string(redirect_ckpt_[t]) + " not live for it");
    } else
      model_.flush(cycle_, t);
  }
  for (int id : resolves_now_) model_.resolve(id);
  if (credit_now_) credit_granted_++;

  if (presented_tid_ >= 0) {
    Thread& th = threads_[presented_tid_];
    if (redirect_[presented_tid_]) {
      // Taken and discarded, so decode presents it again. Only a redirect that acts sets redirect_, and a
      // mispredict of a checkpoint not live for the thread leaves the group accepted.
    } else if (rdy_[presented_tid_]) {
      if (k_.trace) {
        int n = 0;
        int branches = 0;
        int need[2] = {0, 0};
        for (auto& p : th.pending) {
          if (!p) continue;
          n++;
          branches += p->d.branch;
          if (p->d.dst.valid && !(p->d.zero && model_.zero_en)) need[p->d.dst.fp]++;
        }
        std::printf("TRACE %ld accept thread %d slots %d branches %d need %d %d\n", cycle_, presented_tid_, n, branches,
                    need[0], need[1]);
      }
      Thread::Group g;
      g.slots = th.pending;
      g.accept_cycle = cycle_;
      th.accepted.push_back(g);
      th.has_pending = false;
      th.pending.clear();
      last_progress_ = cycle_;
      // walk cover: a full group of one thread while the other walks
      const int other = 1 - presented_tid_;
      if (k_.threads == 2 && threads_[other].walk_until > cycle_) {
        int n = 0;
        for (auto& p : g.slots) n += static_cast<bool>(p);
        if (n == cfg_->rn_width) stats_.walk_other_full++;
      }
    }
  }
  for (int t = 0; t < k_.threads; t++)
    if (threads_[t].walk_until > cycle_) stats_.walk_cycles++;
  collide_cycle_end();
  review_cycle_end();

  // port checks of the power manager, after this cycle's allocations and releases reach the model
  power_.sample(cycle_, false, get_field(top_->lm_stall, 0, cfg_->num_threads));
  if (on_sample) on_sample(*this);
  note_wait();
  note_bank_live();
  if (stall_on_) last_progress_ = cycle_;

  if (measuring_ && cycle_ - reset_cycle_ > k_.warmup) {
    stats_.window_cycles++;
    long held = 0;
    for (int t = 0; t < k_.threads; t++) held += accepted_uops(t);
    stats_.window_inflight += held;
    stats_.window_inflight_max = std::max(stats_.window_inflight_max, held);
  }
  eval_high();
  cycle_++;
  stats_.cycles++;

  if (work_left() && cycle_ - last_progress_ > k_.watchdog) {
    fail("no progress for " + std::to_string(k_.watchdog) + " cycles");
    stopped_ = true;
  }
  if (model_.errors >= model_.max_errors) stopped_ = true;
  return !stopped_;
}

void AlpEnv::restart_window() {
  stats_.attempts = 0;
  stats_.issued_uops = 0;
  stats_.replays = 0;
  stats_.conflict_replays = 0;
  stats_.hint_replays = 0;
  stats_.hint_replays_held = 0;
  stats_.operands = 0;
  stats_.operands_exec = 0;
  stats_.operands_zero = 0;
  stats_.operands_bus = 0;
  stats_.operands_wb1 = 0;
  stats_.operands_near = 0;
  stats_.reads[0] = stats_.reads[1] = ReadTally();
  stats_.read_issued_uops = 0;
  stats_.window_attempts = 0;
  stats_.window_operands = 0;
  stats_.window_operands_near = 0;
  stats_.window_cycles = 0;
  stats_.window_uops = 0;
  stats_.window_inflight = 0;
  stats_.window_inflight_max = 0;
}

bool AlpEnv::apb_flush(long limit) {
  for (long i = 0; i < limit && !apb_idle(); i++)
    if (!step()) return false;
  if (!apb_idle()) fail("APB access did not complete");
  return !failed();
}

// LEAK CHECK: with commits off, every register the model holds free must be offered
bool AlpEnv::leak_check() {
  // a directed case ends with the traffic, and the fill phase takes the random decode
  on_decode = nullptr;
  commit_on_ = false;
  decode_on_ = true;
  k_.mispredict = 0;
  k_.exception = 0;
  k_.decode_idle = 0;
  k_.present_not_ready = 0;
  k_.group_max = 1;
  for (int cls = 0; cls < 2; cls++) {
    UopStream fill;
    MixKnobs mk;
    mk.fp = cls;
    mk.move = mk.zero = mk.branch = mk.no_dst = 0;
    mk.near = 0;
    fill.set_random(rng_(), mk, UopStream::RANDOM);
    for (int t = 0; t < k_.threads; t++) {
      threads_[t].stream = &fill;
      threads_[t].pos = 0;
      threads_[t].ended = false;
      threads_[t].wrong = false;
      threads_[t].wbranch.reset();
      for (int i = 0; i < 64; i++) threads_[t].lval[i] = threads_[t].arch[i];
    }
    const long start = cycle_;
    long last_accept = cycle_;
    long last_groups = stats_.groups_out;
    while (cycle_ - last_accept < 60 && cycle_ - start < 5000) {
      if (!step()) return false;
      if (stats_.groups_out != last_groups) {
        last_groups = stats_.groups_out;
        last_accept = cycle_;
      }
    }
    const int left = model_.free_regs(cls);
    std::printf("LEAK %s free registers never offered: %d\n", cls ? "fp" : "int", left);

    // a flush of every thread kills the group left waiting in rename and squashes the phase
    decode_on_ = false;
    for (int t = 0; t < k_.threads; t++) {
      threads_[t].has_pending = false;
      threads_[t].pending.clear();
    }
    k_.exception = 1;
    k_.flush_empty = 1;
    if (!step()) return false;
    k_.exception = 0;
    const long drain_start = cycle_;
    while (work_left() && cycle_ - drain_start < 5000)
      if (!step()) return false;
    if (work_left()) fail("leak check: squash of the fill phase did not finish");
    decode_on_ = true;
    if (left > 0) fail(std::string("leak check: ") + std::to_string(left) + " free " + (cls ? "FP" : "integer") + " registers never offered");
  }
  return !failed();
}

bool AlpEnv::run(long cycles) {
  do_reset(rnd(2, 5), k_.reset_garbage);

  // register set-up before traffic
  if (!apb_idle()) {
    traffic_ = false;
    if (!apb_flush()) return false;
    traffic_ = true;
    reset_cycle_ = cycle_;
  }

  const long end = cycle_ + cycles;
  measuring_ = true;
  traffic_start_ = cycle_;
  for (int i = 0; i < k_.kill_phases; i++)
    if (!kill_phase()) return false;
  while (cycle_ < (traffic_end >= 0 ? traffic_end : end) && k_.kill_phases == 0) {
    if (!step()) return false;
    // file streams that have ended
    bool ended = true;
    for (int t = 0; t < k_.threads; t++) ended &= threads_[t].ended && !threads_[t].wrong;
    if (ended && !work_left()) break;
  }
  measuring_ = false;
  end_stall();
  stalls_over_ = true;
  for (int t = 0; t < k_.threads; t++)
    if (threads_[t].stream && threads_[t].stream->finite())
      std::printf("INFO thread %d stream position %ld of %ld\n", t, threads_[t].pos, threads_[t].stream->length_known());
  if (on_traffic_end) on_traffic_end(*this);
  const std::string missed = injections_missed();
  if (!missed.empty()) fail("protocol errors never driven:" + missed);

  // DRAIN
  decode_on_ = false;
  k_.mispredict = 0;
  for (int t = 0; t < 2; t++) {
    threads_[t].has_pending = false;
    threads_[t].pending.clear();
  }
  const long drain_start = cycle_;
  while (work_left() && cycle_ - drain_start < 20000)
    if (!step()) return false;
  if (work_left()) fail("drain did not finish");
  std::printf("INFO drained at cycle %ld\n", cycle_);
  if (failed()) return false;
  if (k_.power.check_counters) {
    traffic_ = false;
    queue_power_counters();
    if (!apb_flush()) return false;
    traffic_ = true;
  }

  // every register is free or mapped by a commit map
  for (int cls = 0; cls < 2; cls++) {
    std::vector<int> refs(cfg_->tag_space(), 0);
    for (int t = 0; t < k_.threads; t++)
      for (int i = cls * 32; i < cls * 32 + 32; i++) {
        const int tag = model_.commit_map(t, i);
        if (tag != cfg_->zero_tag) refs[tag]++;
      }
    for (int tag = 0; tag < cfg_->tag_space(); tag++)
      if (model_.count_of(cls, tag) != refs[tag])
        fail("model count of tag " + std::to_string(tag) + " is " + std::to_string(model_.count_of(cls, tag)) +
             " with " + std::to_string(refs[tag]) + " commit-map references");
  }
  if (k_.leak_check && !failed()) leak_check();
  return !failed();
}
