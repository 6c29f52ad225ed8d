// Unit testbench of alp_pwrmgr with a reference model of the bank states
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "Valp_pwrmgr.h"
#include "verilated.h"
#include "unit_tb.h"
#include "pwrmgr_cfg.h"

// BUILD CONSTANTS
static const int NB = CFG_NUM_BANKS;
static const int NT = CFG_NUM_THREADS;
static const int EW = CFG_ENTRY_W;
static const int TW = CFG_TAG_W;
static const int OW = CFG_OCC_W;
static const int EVW = CFG_EV_W;
static const int RW = CFG_RN_WIDTH;
static const int CAPW = CFG_CAP_W;
static const int ZERO_TAG = (1 << TW) - 1;
static const int BANK_REGS[2] = {CFG_INT_BANK_REGS, CFG_FP_BANK_REGS};
static const int WBP[2] = {CFG_INT_WB_PORTS, CFG_FP_WB_PORTS};
static const int WRP = CFG_WR_PORTS;
static const int RDP = CFG_RD_PORTS;
static const int MAX_WBP = 8;

// BANK STATES OF THE MODEL
enum State {
  ON, GCLOSE1, GCLOSE2, GCLOSE3, GISO, GOFF, GATED, WAKING, RCLOSE1, RCLOSE2, RCLOSE3, RISO, RETAINED, EXITING, WAKE_WAIT,
  WAKE_BACK
};
enum Code { C_ON = 0, C_GATING = 1, C_GATED = 2, C_WAKING = 3, C_RETAINED = 4, C_EXITING = 5 };

static bool gating_state(State s) { return s == GCLOSE1 || s == GCLOSE2 || s == GCLOSE3 || s == GISO || s == GOFF; }
// retention decided, ret not yet high
static bool ret_closing_state(State s) { return s == RCLOSE1 || s == RCLOSE2 || s == RCLOSE3 || s == RISO; }
// ranked as retained by a shortfall wake
static bool ret_kind(State s) { return s == RETAINED || ret_closing_state(s); }

static int code_of(State s) {
  switch (s) {
    case ON: return C_ON;
    case GCLOSE1: case GCLOSE2: case GCLOSE3: case GISO: case GOFF: return C_GATING;
    case GATED: case WAKE_WAIT: return C_GATED;
    case WAKING: case WAKE_BACK: return C_WAKING;
    case EXITING: return C_EXITING;
    default: return C_RETAINED;
  }
}

// INPUTS OF ONE FILE IN ONE CYCLE
struct FileIn {
  int live[16][2] = {};
  int awaiting[16] = {};
  bool offer_bank[16] = {};
  bool held_bank[16] = {};
  int short_n = 0;  // the waiting group's need less its offer
  int group_cap = 0;
  int gate_cap = 0;
  int spare[16] = {};
  int rn_alloc_bank[16] = {};  // allocations on rename's output register, by bank
  bool acc_valid[MAX_WBP] = {};
  int acc_tag[MAX_WBP] = {};
  bool wb1_valid[MAX_WBP] = {};
  int wb1_tag[MAX_WBP] = {};
  bool wb_bank_req[16] = {};
  bool wr_en[16][2] = {};
  bool rd_en[16][2] = {};
  bool ra_bank_req[16] = {};
  bool ack[16] = {};
};

struct Policy {
  bool gate_en = true;
  bool ret_en = true;
  int headroom = 16;
  int gate_delay = 64;
  int ret_idle = 256;
  int floor_gate = RW + 2;
  int floor_wake = RW;
  int floor_lm_gate = 4;
  int floor_lm_wake = 2;
};

// OUTPUTS OF ONE FILE
struct FileOut {
  bool sw[16], iso[16], ret[16], on[16], offer[16], waking[16], rd_ok[16], wr_ok[16], closing[16], clk_en[16];
  int state[16];
  int ev_gated, ev_ret;
};

// WHY A BANK MOVED, FOR COVERAGE
struct Causes {
  long gate = 0, abandon = 0, ret = 0, ret_deferred = 0;
  long gate_held = 0, abandon_held = 0, gate_short = 0;
  long wake_policy = 0, wake_req = 0, wake_room = 0, wake_wait = 0;
  long wake_cap = 0, wake_multi = 0, wake_wait_hold = 0, wake_stale = 0;
  long exit_policy = 0, exit_owner = 0, exit_req = 0, exit_wait = 0;
  long back_close = 0, back_iso = 0, back_off_high = 0, back_off_low = 0, back_room = 0;
  long back_ret[4] = {};  // retention entries taken back in RCLOSE1, RCLOSE2, RCLOSE3, RISO
  long short_multi = 0, short_exit_mixed = 0, ret_refused = 0, ret_multi = 0, gate_lm = 0, wake_lm = 0;
  long free_live_out = 0;
  long shared_multi = 0;  // shortfall wakes taking two or more banks of the shared rank
  long ret_chain = 0;     // the same with retained banks alone, where bank order would have left the group short
  long full_short = 0;    // shortfall wakes reaching the shared rank with a full retained or closing bank
  long gated_cycles = 0, ret_cycles = 0;
};

// REFERENCE MODEL OF ONE FILE
// Written from the bank power section of the interface specification: the
// decisions of a cycle take the registered request, stall and free count of
// the cycle before, and the ports follow the state of the cycle after.
struct FileModel {
  int fp;
  State st[16];
  int wake_cnt[16];
  int settle[16];  // acknowledge-low cycles in a row while waiting to power up
  int empty_run[16];
  int idle_run[16];
  bool begin[16];
  bool rd_ok[16];
  bool wr_ok[16];
  bool write_q[16];  // array write of the register file in this cycle
  bool queued_q[16];  // queue requests and WB1 banks of the cycle before
  bool ack1[16];
  bool ack2[16];
  bool read_req[16];
  int short_q;
  bool served_q;
  int floor_gate_q;
  int floor_wake_q;
  bool roomy_q[16];  // two free registers or more, a cycle late
  bool full_q[16];   // no free register, a cycle late
  bool hold_q;
  int free_q;
  int headroom_q;  // GATE_HEADROOM of the cycle before
  int ret_idle_q;  // RET_IDLE of the cycle before
  int shared_code[16];  // state code due in the next cycle for a bank of the shared rank brought back, or -1
  int full_code[16];    // the same for a full bank that a shortfall reaching the shared rank must leave, or -1
  Causes causes;

  void reset() {
    for (int b = 0; b < NB; b++) {
      st[b] = WAKE_WAIT;
      wake_cnt[b] = 0;
      settle[b] = 0;
      empty_run[b] = 0;
      idle_run[b] = 0;
      begin[b] = false;
      rd_ok[b] = false;
      wr_ok[b] = false;
      write_q[b] = false;
      queued_q[b] = false;
      ack1[b] = true;
      ack2[b] = true;
      read_req[b] = false;
      roomy_q[b] = false;
      full_q[b] = false;
      shared_code[b] = -1;
      full_code[b] = -1;
    }
    short_q = 0;
    served_q = false;
    floor_gate_q = RW + 2;
    floor_wake_q = RW;
    hold_q = false;
    free_q = 0;
    headroom_q = 0;
    ret_idle_q = 65535;
  }

  FileOut out() const {
    FileOut o;
    o.ev_gated = 0;
    o.ev_ret = 0;
    for (int b = 0; b < NB; b++) {
      State s = st[b];
      o.sw[b] = !(s == GOFF || s == GATED || s == WAKE_WAIT || s == WAKE_BACK);
      o.on[b] = s == ON || s == GCLOSE1 || s == GCLOSE2 || s == GCLOSE3 || s == RCLOSE1 || s == RCLOSE2 ||
                s == RCLOSE3;
      o.iso[b] = !o.on[b];
      o.ret[b] = s == RETAINED;
      o.offer[b] = s == ON;
      o.waking[b] = s == WAKING || s == EXITING || s == WAKE_BACK;
      o.rd_ok[b] = rd_ok[b];
      o.wr_ok[b] = wr_ok[b];
      o.closing[b] = s == GCLOSE1 || s == GCLOSE2 || s == GCLOSE3 || s == RCLOSE1 || s == RCLOSE2 || s == RCLOSE3;
      o.state[b] = code_of(s);
      o.ev_gated += !o.sw[b];
      o.ev_ret += o.ret[b];
    }
    return o;
  }

  int begins() const {
    int n = 0;
    for (int b = 0; b < NB; b++) n += begin[b];
    return n;
  }

  void step(const FileIn& in, const Policy& p, const bool* stall) {
    const int regs = BANK_REGS[fp];
    const FileOut o = out();
    bool empty[16], owned[16], access[16], busy[16], req[16];
    int free_now = 0;
    for (int b = 0; b < NB; b++) {
      int total = 0;
      empty[b] = in.awaiting[b] == 0;
      owned[b] = false;
      for (int t = 0; t < NT; t++) {
        total += in.live[b][t];
        if (in.live[b][t]) empty[b] = false;
        bool others = false;
        for (int u = 0; u < NT; u++)
          if (u != t && in.live[b][u]) others = true;
        if (stall[t] && in.live[b][t] && !others) owned[b] = true;
      }
      // The arrays are written a cycle after the write ports, so an array
      // write, and a write still held for the array, is the registered one
      access[b] = in.rd_en[b][0] || in.rd_en[b][1] || write_q[b];
      // The queue takes results only from WB1, so the queue and WB1 of the
      // cycle before cover the queue of this cycle
      busy[b] = queued_q[b] || write_q[b];
      req[b] = read_req[b] || in.ra_bank_req[b] || queued_q[b];
      // registers of the group on rename's output register are live already
      if (o.offer[b] || o.waking[b]) {
        free_now += regs - total - in.rn_alloc_bank[b];
        if (in.rn_alloc_bank[b]) causes.free_live_out++;
      }
    }
    free_now = std::max(0, free_now);
    for (int w = 0; w < WBP[fp]; w++) {
      if (in.acc_valid[w] && in.acc_tag[w] != ZERO_TAG) busy[in.acc_tag[w] >> EW] = true;
      if (in.wb1_valid[w]) busy[in.wb1_tag[w] >> EW] = true;
    }

    // decisions
    // Free registers (a cycle late) and the capacity left after one more full
    // offer must stay at their floors without the bank, and k more banks
    // brought back restore them. The floors are those in force a cycle ago.
    auto room_ok = [&](int k) { return free_q + k * regs >= headroom_q && in.gate_cap + 2 * k >= floor_wake_q; };
    const bool waiting = short_q > 0;
    const bool short_serve = waiting && !served_q;
    const int short_banks = short_serve ? (short_q + 1) / 2 : 0;
    const bool long_miss = [&] {
      for (int t = 0; t < NT; t++)
        if (stall[t]) return true;
      return false;
    }();

    // retention candidates, and the capacity left after each in bank order
    bool ret_cand[16], ret_go[16];
    bool any_ret_cand = false;
    int ret_need = floor_gate_q, ret_count = 0;
    for (int b = 0; b < NB; b++) {
      const bool taken = in.offer_bank[b] || in.held_bank[b];
      const bool due = p.ret_en && !waiting && !hold_q && st[b] == ON && !access[b] && idle_run[b] >= ret_idle_q &&
                       owned[b] && !taken;
      if (due && busy[b]) causes.ret_deferred++;
      ret_cand[b] = due && !busy[b] && !req[b];
      ret_go[b] = false;
      if (ret_cand[b]) {
        any_ret_cand = true;
        ret_need += in.spare[b];
        ret_go[b] = in.gate_cap >= ret_need;
        if (!ret_go[b]) causes.ret_refused++;
        ret_count += ret_go[b];
      }
    }
    if (ret_count > 1) causes.ret_multi++;

    int gate_bank = -1;
    int n_gating = 0, n_gated = 0;
    const bool free_gate = free_q >= headroom_q + regs;
    for (int b = 0; b < NB; b++) {
      const bool ready = st[b] == ON && empty[b] && empty_run[b] >= p.gate_delay;
      const bool policy_ok = p.gate_en && !waiting && !hold_q && !any_ret_cand && ready && !in.offer_bank[b] &&
                             !busy[b] && !req[b];
      const bool cap_ok = in.gate_cap >= floor_gate_q + in.spare[b];
      if (gate_bank < 0 && policy_ok && free_gate && cap_ok && !in.held_bank[b]) gate_bank = b;
      if (policy_ok && free_gate && cap_ok && in.held_bank[b]) causes.gate_held++;
      if (policy_ok && !in.held_bank[b] && free_gate && !cap_ok) causes.gate_short++;
      if (gating_state(st[b])) n_gating++;
      if (st[b] == GATED) n_gated++;
    }
    if (gate_bank >= 0 && long_miss) causes.gate_lm++;

    // wake order: banks in their gating handshake, gated banks, then retained
    // banks that can give two registers, each in bank order. Retained banks
    // with one free register share the next rank, so they come back together.
    // A full retained bank takes no rank, so no shortfall brings it back. A
    // bank closing for retention ranks as a retained bank.
    int rank[16];
    int room_n = 0;  // banks needed by the ahead-of-demand rule
    bool roomy[16], single[16], full[16];
    int n_roomy = 0, n_single = 0, n_full = 0;
    for (int b = 0; b < NB; b++) {
      roomy[b] = ret_kind(st[b]) && roomy_q[b];
      full[b] = ret_kind(st[b]) && full_q[b];
      single[b] = ret_kind(st[b]) && !roomy[b] && !full[b];
      n_roomy += roomy[b];
      n_single += single[b];
      n_full += full[b];
    }
    const int r_shared = n_gating + n_gated + n_roomy;
    {
      int r_gating = 0, r_gated = n_gating, r_roomy = n_gating + n_gated;
      for (int b = 0; b < NB; b++) {
        rank[b] = -1;
        if (gating_state(st[b])) rank[b] = r_gating++;
        if (st[b] == GATED) rank[b] = r_gated++;
        if (roomy[b]) rank[b] = r_roomy++;
        if (single[b]) rank[b] = r_shared;
      }
      for (int k = 0; k < n_gating + n_gated && !room_ok(k); k++) room_n = k + 1;
    }
    const bool room_en = !hold_q || short_serve;
    bool take[16];
    int short_taken = 0, ret_taken = 0, back_taken = 0;
    for (int b = 0; b < NB; b++) {
      take[b] = false;
      if (rank[b] < 0) continue;
      if (ret_kind(st[b])) {
        take[b] = rank[b] < short_banks;
        ret_taken += take[b];
      } else {
        const bool by_room = rank[b] < room_n && room_en;
        const bool by_short = rank[b] < short_banks;
        take[b] = by_room || by_short;
        back_taken += by_short;
        if (by_room && !by_short && gating_state(st[b])) causes.back_room++;
      }
      short_taken += take[b] && rank[b] < short_banks;
    }
    if (short_taken > 1) causes.short_multi++;

    // shortfall reaching the shared rank
    int shared_taken = 0;
    bool ret_closing_any = false;
    for (int b = 0; b < NB; b++) {
      const bool shared = take[b] && single[b];
      shared_code[b] = !shared ? -1 : st[b] == RETAINED ? C_EXITING : C_ON;
      shared_taken += shared;
      ret_closing_any |= ret_closing_state(st[b]);
    }

    // A full bank stays retained, or goes on closing, through a shortfall
    // that reaches the shared rank, unless it leaves for a reason of its own
    const bool past_shared = short_banks > r_shared;
    for (int b = 0; b < NB; b++) {
      full_code[b] = -1;
      if (!full[b] || !past_shared) continue;
      bool stays = !in.held_bank[b] || st[b] == RISO;
      if (st[b] == RETAINED) stays = p.ret_en && owned[b] && !req[b];
      if (stays) full_code[b] = C_RETAINED;
    }
    if (past_shared && n_full > 0) causes.full_short++;

    if (shared_taken > 1) {
      causes.shared_multi++;
      // Bank order among the retained banks with fewer than two free
      // registers would have taken only the first few, and a shortfall they
      // left open would have been served two cycles later
      int old_n = short_banks - r_shared, old_cover = 2 * r_shared;
      for (int b = 0; b < NB && old_n > 0; b++) {
        if (!single[b] && !full[b]) continue;
        int total = 0;
        for (int t = 0; t < NT; t++) total += in.live[b][t];
        old_cover += std::min(2, std::max(0, regs - total));
        old_n--;
      }
      if (!ret_closing_any && short_banks - r_shared < n_single + n_full && old_cover < short_q) causes.ret_chain++;
    }
    if (short_taken > 0 && hold_q) causes.wake_wait_hold++;
    if (ret_taken > 0 && back_taken > 0) causes.short_exit_mixed++;

    int woken = 0;
    bool any = false;
    State next[16];
    for (int b = 0; b < NB; b++) {
      next[b] = st[b];
      switch (st[b]) {
        case ON:
          if (b == gate_bank) {
            next[b] = GCLOSE1;
            causes.gate++;
            any = true;
          } else if (ret_go[b]) {
            next[b] = RCLOSE1;
            causes.ret++;
            any = true;
          }
          break;
        case GCLOSE1:
        case GCLOSE2:
        case GCLOSE3: {
          const bool abandon = !empty[b] || in.held_bank[b] || !p.gate_en || req[b];
          if (abandon || take[b]) {
            next[b] = ON;
            causes.abandon++;
            if (empty[b] && in.held_bank[b]) causes.abandon_held++;
            if (take[b]) {
              causes.back_close++;
              any = true;
            }
          } else {
            next[b] = st[b] == GCLOSE1 ? GCLOSE2 : st[b] == GCLOSE2 ? GCLOSE3 : GISO;
          }
          break;
        }
        case GISO:
          if (take[b]) {
            next[b] = WAKING;
            causes.back_iso++;
            any = true;
          } else {
            next[b] = GOFF;
          }
          break;
        case GOFF:
          if (take[b]) {
            next[b] = ack2[b] ? WAKE_BACK : WAKING;
            if (ack2[b])
              causes.back_off_high++;
            else
              causes.back_off_low++;
            any = true;
          } else if (!ack2[b]) {
            next[b] = GATED;
          }
          break;
        case WAKE_BACK:
          if (!ack2[b]) next[b] = WAKING;
          break;
        case GATED: {
          const bool by_take = take[b];
          if (!p.gate_en || req[b] || by_take) {
            next[b] = ack2[b] ? WAKE_WAIT : WAKING;
            any = true;
            woken++;
            if (ack2[b]) causes.wake_stale++;
            if (long_miss) causes.wake_lm++;
            if (!p.gate_en)
              causes.wake_policy++;
            else if (req[b])
              causes.wake_req++;
            else if (rank[b] < short_banks) {
              causes.wake_wait++;
            } else {
              causes.wake_room++;
              if (free_q >= headroom_q) causes.wake_cap++;
            }
          }
          break;
        }
        case WAKE_WAIT:
          if (!ack2[b] && settle[b] == 15) next[b] = WAKING;
          break;
        case WAKING:
          if (ack2[b] && wake_cnt[b] == 3) next[b] = ON;
          break;
        case RCLOSE1:
        case RCLOSE2:
        case RCLOSE3:
          // the offer of the decision cycle can still reach the bank, and a
          // shortfall wake takes the bank back as a retained one
          if (in.held_bank[b] || take[b]) {
            next[b] = ON;
            if (take[b]) {
              causes.back_ret[st[b] - RCLOSE1]++;
              any = true;
            }
          } else {
            next[b] = st[b] == RCLOSE1 ? RCLOSE2 : st[b] == RCLOSE2 ? RCLOSE3 : RISO;
          }
          break;
        case RISO:
          if (take[b]) {
            next[b] = ON;
            causes.back_ret[3]++;
            any = true;
          } else {
            next[b] = RETAINED;
          }
          break;
        case RETAINED: {
          if (!p.ret_en || !owned[b] || req[b] || take[b]) {
            next[b] = EXITING;
            any = true;
            if (!p.ret_en)
              causes.exit_policy++;
            else if (!owned[b])
              causes.exit_owner++;
            else if (req[b])
              causes.exit_req++;
            else
              causes.exit_wait++;
          }
          break;
        }
        case EXITING:
          if (ack2[b]) next[b] = ON;
          break;
      }
    }

    if (woken > 1) causes.wake_multi++;

    // registers
    for (int b = 0; b < NB; b++) {
      if (st[b] != ON || !empty[b])
        empty_run[b] = 0;
      else if (empty_run[b] < 65535)
        empty_run[b]++;
      if (st[b] != ON || access[b])
        idle_run[b] = 0;
      else if (idle_run[b] < 65535)
        idle_run[b]++;
      if (st[b] != WAKE_WAIT || ack2[b])
        settle[b] = 0;
      else if (settle[b] < 15)
        settle[b]++;
      if (st[b] != WAKING)
        wake_cnt[b] = 0;
      else if (wake_cnt[b] < 3)
        wake_cnt[b]++;
      read_req[b] = (read_req[b] || in.ra_bank_req[b]) && !o.offer[b];
      const State n = next[b];
      begin[b] = (n == WAKING || n == EXITING) && n != st[b];
      rd_ok[b] = (n == ON || n == GCLOSE1 || n == RCLOSE1) && ack2[b];
      wr_ok[b] = (n == ON || n == GCLOSE1 || n == GCLOSE2 || n == RCLOSE1 || n == RCLOSE2) && ack2[b];
      write_q[b] = in.wr_en[b][0] || in.wr_en[b][1];
      queued_q[b] = in.wb_bank_req[b];
      st[b] = n;
      ack2[b] = ack1[b];
      ack1[b] = in.ack[b];
      if (!o.sw[b]) causes.gated_cycles++;
      if (o.ret[b]) causes.ret_cycles++;
    }
    for (int w = 0; w < WBP[fp]; w++)
      if (in.wb1_valid[w]) queued_q[in.wb1_tag[w] >> EW] = true;
    for (int b = 0; b < NB; b++) {
      int total = 0;
      for (int t = 0; t < NT; t++) total += in.live[b][t];
      roomy_q[b] = regs - total >= 2;
      full_q[b] = regs - total <= 0;
    }
    served_q = short_serve && short_taken > 0;
    short_q = in.short_n;
    headroom_q = p.headroom;
    ret_idle_q = p.ret_idle;
    hold_q = any;
    free_q = free_now;
    floor_gate_q = long_miss ? p.floor_lm_gate : p.floor_gate;
    floor_wake_q = long_miss ? p.floor_lm_wake : p.floor_wake;
  }
};


// CASE KNOBS
struct Knobs {
  long cycles = 20000;
  double p_pick = 0.3;
  double p_take = 0.6;
  double p_release = 0.3;
  double p_result = 0.3;
  double p_read = 0.4;
  double p_late = 0.01;       // activity on a stalled thread's bank
  double p_stall_flip = 0.003;
  double p_policy = 0.0;
  double p_thresholds = 0.0;  // new delay, idle and headroom values
  double p_error = 0.0;       // reads and queued results for gated banks
  double p_reset = 0.0;
  double p_burst = 0.0;       // a run of short offers
  int burst_max = 14;
  double p_close_wait = 0.0;  // a short offer while a bank closes for gating
  double p_close_held = 0.0;  // a held candidate in a bank that closes for gating
  double p_empty_last = 0.0;  // the offer ends in an empty bank, as when the thread's own banks run short
  double p_short = 0.0;       // an offer cut below the group's need although the capacity covers it
  double p_defer = 0.0;       // a result for an idle bank of a stalled thread
  double p_zero = 0.02;       // results for the zero register
  int ack_min = 0, ack_max = 6;
  int target_live = 50;       // percent of a file
  bool cap_late = false;      // group capacity of the cycle before, as from a registered sum
  long idle_cycles = 0;       // cycles without traffic, from cycle 1000
  bool hold_groups = false;   // a group short of registers stays in RN1 until it is covered
  double p_floors = 0.0;      // new legal floor pairs
  double p_slow_close = 0.0;  // a shortfall aimed at a bank in its gating handshake
  double p_ret_aim = 0.0;     // a short full group aimed at a bank closing for retention, or due for it
  bool chain = false;         // episodes of retained banks with few free registers and one short group
  Policy policy;
};

static bool pick_case(const std::string& name, Knobs& k) {
  k.policy.gate_delay = 8;
  k.policy.ret_idle = 12;
  k.policy.headroom = 16;
  if (name == "random") {
    k.p_policy = 0.002;
    k.p_thresholds = 0.002;
    k.p_burst = 0.01;
    k.p_short = 0.01;
  } else if (name == "gate") {
    // little traffic, so banks gate and wake often, over a run long enough
    // that every seed meets the cover floors below
    k.cycles = 40000;
    k.p_pick = 0.08;
    k.p_release = 0.5;
    k.p_result = 0.2;
    k.p_read = 0.1;
    k.p_burst = 0.02;
    k.target_live = 15;
    k.policy.headroom = 12;
    k.policy.gate_delay = 2;
    k.cap_late = true;
    k.p_empty_last = 0.5;
    k.p_short = 0.01;
  } else if (name == "wake") {
    // fast and slow switches in turn, banks gated and woken on demand
    k.p_pick = 0.05;
    k.p_release = 0.6;
    k.p_burst = 0.03;
    k.target_live = 10;
    k.policy.headroom = 0;
    k.policy.gate_delay = 0;
    k.p_short = 0.06;
    k.cycles = 80000;
  } else if (name == "retain") {
    k.p_stall_flip = 0.01;
    k.p_late = 0.03;
    k.p_defer = 0.2;
    k.p_read = 0.3;
    k.target_live = 40;
    k.policy.ret_idle = 6;
  } else if (name == "abandon") {
    // short offers and policy changes while banks close for gating
    k.p_burst = 0.04;
    k.burst_max = 3;
    k.p_pick = 0.1;
    k.target_live = 10;
    k.policy.gate_delay = 0;
    k.policy.headroom = 0;
    k.p_error = 0.02;
    k.p_policy = 0.005;
    k.p_stall_flip = 0;
    k.p_close_wait = 0.5;
    k.p_close_held = 0.1;
    k.policy.floor_gate = 3;
    k.policy.floor_wake = 1;
  } else if (name == "policy") {
    k.p_policy = 0.01;
    k.p_thresholds = 0.01;
    k.p_stall_flip = 0.01;
    k.policy.ret_idle = 4;
  } else if (name == "errors") {
    k.p_error = 0.02;
    k.target_live = 20;
    k.policy.gate_delay = 1;
    k.policy.headroom = 0;
  } else if (name == "idle") {
    // the empty and idle runs saturate while both policies are off
    k.cycles = 80000;
    k.idle_cycles = 66000;
    k.p_burst = 0.01;
    k.target_live = 20;
    k.policy.gate_en = false;
    k.policy.ret_en = false;
    k.policy.gate_delay = 65535;
    k.policy.ret_idle = 65535;
    // low enough that both gating and retention fit under the capacity
    k.policy.floor_lm_gate = 2;
    k.policy.floor_lm_wake = 0;
  } else if (name == "floors") {
    // floor pairs rewritten and stalls switching the pair in force, groups
    // held in RN1 until their banks come back
    k.p_floors = 0.01;
    k.p_stall_flip = 0.01;
    k.hold_groups = true;
    k.p_burst = 0.02;
    k.target_live = 25;
    k.policy.gate_delay = 2;
    k.policy.ret_idle = 6;
  } else if (name == "shortfall") {
    // the lowest legal floors, so that full groups meet offers far short of
    // their need and one decision brings back several banks
    k.cycles = 30000;
    k.hold_groups = true;
    k.p_pick = 0.05;
    k.p_burst = 0.05;
    k.burst_max = 3;
    k.p_release = 0.6;
    k.target_live = 12;
    k.p_short = 0.05;
    k.p_stall_flip = 0.004;
    k.policy.ret_idle = 4;
    k.policy.gate_delay = 0;
    k.policy.headroom = 0;
    k.policy.floor_gate = 2;
    k.policy.floor_wake = 0;
    k.policy.floor_lm_gate = 2;
    k.policy.floor_lm_wake = 0;
  } else if (name == "takeback") {
    // slow switches stretch the gating handshake, and full groups come while
    // banks are in every step of it
    k.cycles = 30000;
    k.hold_groups = true;
    k.p_pick = 0.05;
    k.p_release = 0.6;
    k.target_live = 10;
    k.p_slow_close = 0.3;
    k.ack_min = 1;
    k.ack_max = 8;
    k.policy.gate_delay = 0;
    k.policy.headroom = 0;
    k.policy.floor_gate = 2;
    k.policy.floor_wake = 0;
    k.policy.floor_lm_gate = 2;
    k.policy.floor_lm_wake = 0;
  } else if (name == "retclose") {
    // short full groups while banks close for retention, with gating off so
    // that the closing and retained banks alone can cover the shortfall
    k.cycles = 30000;
    k.hold_groups = true;
    k.p_pick = 0.1;
    k.p_burst = 0.02;
    k.burst_max = 3;
    k.p_release = 0.6;
    k.target_live = 15;
    k.p_stall_flip = 0.01;
    k.p_late = 0.01;
    k.p_ret_aim = 0.8;
    k.policy.gate_delay = 2;
    k.policy.ret_idle = 4;
    k.policy.headroom = 0;
    k.policy.floor_gate = 2;
    k.policy.floor_wake = 0;
    k.policy.floor_lm_gate = 2;
    k.policy.floor_lm_wake = 0;
  } else if (name == "retchain") {
    // retained banks with fewer than two free registers, a powered bank that
    // gives two candidates, and a group short by more than it gives
    k.chain = true;
    k.hold_groups = true;
    k.p_pick = 0;
    k.p_release = 0;
    k.p_late = 0;
    k.p_stall_flip = 0;
    k.policy.gate_delay = 2;
    k.policy.ret_idle = 4;
    k.policy.headroom = 0;
    k.policy.floor_gate = 2;
    k.policy.floor_wake = 0;
    k.policy.floor_lm_gate = 2;
    k.policy.floor_lm_wake = 0;
  } else if (name == "retcap") {
    // a stalled thread holds much of the spare capacity, so the gating floor
    // in force turns retention entries away
    k.p_stall_flip = 0.01;
    k.p_late = 0.01;
    k.p_floors = 0.005;
    k.target_live = 45;
    k.hold_groups = true;
    k.policy.ret_idle = 4;
    k.policy.floor_lm_gate = 2 * NB - 2;
    k.policy.floor_lm_wake = 2 * NB - 4;
  } else if (name == "reset") {
    k.p_reset = 0.004;
    k.p_policy = 0.002;
    k.p_burst = 0.01;
    k.p_stall_flip = 0.01;
    k.policy.ret_idle = 6;
  } else {
    return false;
  }
  return true;
}

// ENVIRONMENT OF ONE FILE
// Plays the allocator, the writeback buffer, the read arbiter and the power
// switches, and keeps to their protocols.
struct Alloc {
  int bank, thread, n;
  long due;  // cycle in which the registers are live
};

struct FileEnv {
  int fp;
  int live[16][2];
  int awaiting[16];
  int queued[16];
  int fake_queued[16];  // protocol errors: results queued for an empty bank
  int fake_new[16];     // the same, entered this cycle and drained from the next
  bool held[16];        // banks of the candidates taken this cycle, held in the second rename stage next
  bool held_out[16];    // the same a cycle later, on rename's output register
  std::vector<Alloc> allocs;
  bool wb1_valid[MAX_WBP];
  int wb1_tag[MAX_WBP];
  bool rd_next[16][2];
  bool req_next[16];
  bool ack[16];
  bool ack_target[16];  // enable level that the pending change follows
  bool ack_finish[16];  // pending change from before a reset
  long ack_due[16];
  bool prev_sw[16];
  long sw_rise[16];
  int rise_delay[16];
  long ret_fall[16];
  long last_access[16];
  bool prev_iso[16];
  bool prev_ret[16];
  int prev_state[16];
  long entry_start[16];  // first cycle of a retention entry still closing, or -1
  int aim_at[16];        // closing step in which a short group is aimed at the bank, or -1
  int burst_left;
  int cap_q;
  int gate_cap_q;
  int spare_q[16];
  int wait_need;   // a group held in RN1 for registers, 0 if none
  int force_need;  // a group of this need to be shown next, 0 if none
  int force_thread;
  int target[16][2];  // registers each bank holds for each thread in a chain episode
  int wait_thread;
  long wait_since;

  void reset() {
    for (int b = 0; b < NB; b++) {
      for (int t = 0; t < 2; t++) {
        live[b][t] = 0;
        target[b][t] = 0;
        rd_next[b][t] = false;
      }
      awaiting[b] = 0;
      queued[b] = 0;
      fake_queued[b] = 0;
      fake_new[b] = 0;
      held[b] = false;
      held_out[b] = false;
      req_next[b] = false;
      sw_rise[b] = -1;
      ret_fall[b] = -1;
      last_access[b] = 0;
      // reset drops every enable, and the switches follow it with their own delay
      prev_sw[b] = false;
      prev_iso[b] = true;
      prev_ret[b] = false;
      prev_state[b] = C_GATED;
      entry_start[b] = -1;
      aim_at[b] = -1;
    }
    cap_q = 0;
    gate_cap_q = 0;
    for (int b = 0; b < NB; b++) spare_q[b] = 0;
    wait_need = 0;
    wait_thread = 0;
    force_need = 0;
    force_thread = 0;
    wait_since = -1;
    allocs.clear();
    for (int w = 0; w < MAX_WBP; w++) wb1_valid[w] = false;
    burst_left = 0;
  }

  int total(int b) const {
    int n = 0;
    for (int t = 0; t < NT; t++) n += live[b][t];
    return n;
  }
  int pending(int b) const {
    int n = 0;
    for (const Alloc& a : allocs)
      if (a.bank == b) n += a.n;
    return n;
  }
  int pending(int b, int t) const {
    int n = 0;
    for (const Alloc& a : allocs)
      if (a.bank == b && a.thread == t) n += a.n;
    return n;
  }
};

struct Stats {
  long wakes = 0, wakes_fast = 0, wakes_slow = 0, exits = 0;
  long resets = 0, after_reset_access = 0;
  long results_to_closing = 0, results_to_retained = 0, reads_replayed = 0;
  long allocs_waking = 0, zero_results = 0;
  long stale_acks = 0, clk_en = 0, ack_pulses = 0, back_off_cycles = 0;
  long entry_abandons[4] = {};  // by the entry cycle (X+1 to X+4) that saw the bank last closing
};

// HARNESS
struct Bench {
  Valp_pwrmgr* dut;
  Knobs knobs;
  std::mt19937_64 rng;
  long cycle = 0;
  int errors = 0;
  FileModel model[2];
  FileEnv env[2];
  Policy pol;
  bool stall[2] = {false, false};
  bool stall_q[2] = {false, false};
  int short_q[2] = {0, 0};  // shortfall of the cycle before, registered as in the allocator
  Stats stats;
  Knobs busy_knobs;
  long gates_at_open = 0, rets_at_open = 0;
  long last_reset = 0;
  long trace_from = getenv("PWRMGR_TRACE") ? atol(getenv("PWRMGR_TRACE")) : -1;
  long waits_checked = 0, wait_max = 0, waits_over = 0;

  // A group held for registers is covered within four cycles of its first
  // short offer, apart from the power-up after a reset.
  void check_wait(int c, long wait) {
    if (cycle - wait < last_reset + 40) return;
    waits_checked++;
    wait_max = std::max(wait_max, wait);
    waits_over += wait > 4;
    if (wait > 4)
      fail(std::string(c ? "fp" : "int") + " group waited " + std::to_string(wait) + " cycles for its banks");
  }
  long saturated_gates = 0, saturated_rets = 0;

  Bench(Valp_pwrmgr* d, const Knobs& k, uint64_t seed) : dut(d), knobs(k), rng(seed) {
    pol = k.policy;
    for (int c = 0; c < 2; c++) {
      model[c].fp = c;
      env[c].fp = c;
      model[c].reset();
      env[c].reset();
      for (int b = 0; b < NB; b++) {
        env[c].ack[b] = true;
        env[c].ack_due[b] = -1;
        env[c].ack_finish[b] = false;
      }
    }
  }

  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }
  int below(int n) { return n <= 0 ? 0 : int(rng() % uint64_t(n)); }

  void fail(const std::string& msg) {
    if (errors < 20) std::printf("  cycle %ld: %s\n", cycle, msg.c_str());
    errors++;
  }

  // DUT OUTPUTS
  FileOut read_out(int c) {
    FileOut o;
#define READ_FILE(F)                                           \
  for (int b = 0; b < NB; b++) {                               \
    o.sw[b] = bit_get(dut->pw_##F##_switch_en, b);             \
    o.iso[b] = bit_get(dut->pw_##F##_iso, b);                  \
    o.ret[b] = bit_get(dut->pw_##F##_ret, b);                  \
    o.on[b] = bit_get(dut->pm_##F##_bank_on, b);               \
    o.offer[b] = bit_get(dut->pm_##F##_bank_offer, b);         \
    o.waking[b] = bit_get(dut->pm_##F##_bank_waking, b);       \
    o.rd_ok[b] = bit_get(dut->pm_##F##_bank_rd_ok, b);         \
    o.wr_ok[b] = bit_get(dut->pm_##F##_bank_wr_ok, b);         \
    o.closing[b] = bit_get(dut->pm_##F##_bank_closing, b);     \
    o.state[b] = int(field_get(dut->pm_##F##_bank_state, b * 3, 3)); \
  }                                                            \
  o.ev_gated = int(dut->pm_ev_gated_##F);                      \
  o.ev_ret = int(dut->pm_ev_ret_##F);
    if (c == 0) {
      READ_FILE(int)
    } else {
      READ_FILE(fp)
    }
#undef READ_FILE
    return o;
  }

  void compare(int c, const FileOut& d, const FileOut& m) {
    const char* f = c ? "fp" : "int";
    for (int b = 0; b < NB; b++) {
      char buf[400];
      if (d.sw[b] != m.sw[b] || d.iso[b] != m.iso[b] || d.ret[b] != m.ret[b] || d.on[b] != m.on[b] ||
          d.offer[b] != m.offer[b] || d.waking[b] != m.waking[b] || d.rd_ok[b] != m.rd_ok[b] ||
          d.wr_ok[b] != m.wr_ok[b] || d.closing[b] != m.closing[b] || d.state[b] != m.state[b]) {
        std::snprintf(buf, sizeof buf,
                      "%s bank %d: design sw %d iso %d ret %d on %d offer %d waking %d rd %d wr %d closing %d "
                      "state %d, model %d %d %d %d %d %d %d %d %d %d",
                      f, b, d.sw[b], d.iso[b], d.ret[b], d.on[b], d.offer[b], d.waking[b], d.rd_ok[b], d.wr_ok[b],
                      d.closing[b], d.state[b], m.sw[b], m.iso[b], m.ret[b], m.on[b], m.offer[b], m.waking[b],
                      m.rd_ok[b], m.wr_ok[b], m.closing[b], m.state[b]);
        fail(buf);
      }
    }
    if (d.ev_gated != m.ev_gated || d.ev_ret != m.ev_ret)
      fail(std::string(f) + " event counts differ: gated " + std::to_string(d.ev_gated) + "/" +
           std::to_string(m.ev_gated) + " retained " + std::to_string(d.ev_ret) + "/" + std::to_string(m.ev_ret));
  }

  // PORT SEQUENCE CHECKS
  // Measured at the ports alone, apart from the model: wake and exit lengths.
  void port_checks(int c, const FileOut& o) {
    FileEnv& e = env[c];
    for (int b = 0; b < NB; b++) {
      if (o.sw[b] && !e.prev_sw[b]) {
        e.sw_rise[b] = cycle;
        stats.wakes++;
      }
      if (!o.ret[b] && e.prev_ret[b]) {
        e.ret_fall[b] = cycle;
        stats.exits++;
      }
      if (!o.iso[b] && e.prev_iso[b]) {
        if (e.sw_rise[b] >= 0) {
          const int w = int(cycle - e.sw_rise[b]);
          const int d = e.rise_delay[b];
          const int want = std::max(4, d + 3);
          if (d <= 1)
            stats.wakes_fast++;
          else
            stats.wakes_slow++;
          if (w != want)
            fail(std::string(c ? "fp" : "int") + " bank " + std::to_string(b) + " woke in " + std::to_string(w) +
                 " cycles with the acknowledge " + std::to_string(d) + " cycles late, expected " +
                 std::to_string(want));
        } else if (e.ret_fall[b] >= 0) {
          if (cycle - e.ret_fall[b] != 1)
            fail(std::string(c ? "fp" : "int") + " bank " + std::to_string(b) + " on " +
                 std::to_string(cycle - e.ret_fall[b]) + " cycles after ret fell");
        }
        e.sw_rise[b] = -1;
        e.ret_fall[b] = -1;
      }
      // A bank taken back after its switch went off is offered as waking
      // before the switch is on again, and takes no write until it is on
      if (!o.sw[b] && !o.waking[b] && e.total(b) + e.pending(b) > 0)
        fail(std::string(c ? "fp" : "int") + " bank " + std::to_string(b) + " switched off with live registers");
      if (!o.sw[b] && o.waking[b]) {
        if (o.wr_ok[b] || o.rd_ok[b] || o.on[b] || o.offer[b])
          fail(std::string(c ? "fp" : "int") + " bank " + std::to_string(b) + " usable while taken back and off");
        stats.back_off_cycles++;
      }
      // Retention entry at the ports: code 4 with ret low from X+1 to X+4,
      // ret from X+5. An entry that returns to on never raises ret, and the
      // bank is on and offered from its first cycle back.
      const bool entry_closing = o.state[b] == C_RETAINED && !o.ret[b];
      if (entry_closing && e.prev_state[b] != C_RETAINED) e.entry_start[b] = cycle;
      if (entry_closing && e.entry_start[b] >= 0 && cycle - e.entry_start[b] > 3)
        fail(std::string(c ? "fp" : "int") + " bank " + std::to_string(b) + " closing for retention for " +
             std::to_string(cycle - e.entry_start[b] + 1) + " cycles");
      if (!entry_closing && e.entry_start[b] >= 0) {
        if (o.state[b] == C_ON) {
          stats.entry_abandons[std::min(3L, cycle - 1 - e.entry_start[b])]++;
          if (!o.offer[b] || !o.on[b] || o.iso[b] || o.ret[b] || !o.sw[b])
            fail(std::string(c ? "fp" : "int") + " bank " + std::to_string(b) +
                 " abandoned its retention entry but is not on and offered");
        } else if (o.state[b] != C_RETAINED || !o.ret[b]) {
          fail(std::string(c ? "fp" : "int") + " bank " + std::to_string(b) + " left its retention entry to state " +
               std::to_string(o.state[b]));
        }
        e.entry_start[b] = -1;
      }
      e.prev_state[b] = o.state[b];
      e.prev_sw[b] = o.sw[b];
      e.prev_iso[b] = o.iso[b];
      e.prev_ret[b] = o.ret[b];
    }
  }

  // SWITCH MODEL
  // The acknowledge follows the enable after 0 to ack_max cycles, 0 meaning
  // in the same cycle.
  void drive_ack(int c, const FileOut& o, FileIn& in) {
    FileEnv& e = env[c];
    for (int b = 0; b < NB; b++) {
      // A change still pending when the enable turns back is dropped, except
      // one from before a reset, which the switch carries out first.
      if (e.ack_due[b] >= 0 && o.sw[b] != e.ack_target[b] && !e.ack_finish[b]) e.ack_due[b] = -1;
      if (o.sw[b] != e.ack[b] && e.ack_due[b] < 0) {
        e.ack_target[b] = o.sw[b];
        const int d = knobs.ack_min + below(knobs.ack_max - knobs.ack_min + 1);
        e.ack_due[b] = cycle + d;
        if (o.sw[b]) e.rise_delay[b] = int(cycle - std::max(e.sw_rise[b], 0L)) + d;
      }
      if (e.ack_due[b] >= 0 && e.ack_due[b] <= cycle) {
        if (e.ack_finish[b] && e.ack[b] != e.ack_target[b]) stats.ack_pulses += e.ack_target[b];
        e.ack[b] = e.ack_finish[b] ? e.ack_target[b] : o.sw[b];
        e.ack_due[b] = -1;
        e.ack_finish[b] = false;
      }
      in.ack[b] = e.ack[b];
    }
  }

  // TRAFFIC OF ONE FILE
  void generate(int c, const FileOut& o, FileIn& in, bool first_after_reset) {
    FileEnv& e = env[c];
    const int regs = BANK_REGS[c];
    const int wbp = WBP[c];

    // registers that become live this cycle
    for (auto it = e.allocs.begin(); it != e.allocs.end();) {
      if (it->due <= cycle) {
        e.live[it->bank][it->thread] += it->n;
        e.awaiting[it->bank] += it->n;
        it = e.allocs.erase(it);
      } else {
        ++it;
      }
    }

    // releases
    for (int k = 0; k < 3; k++) {
      if (!chance(knobs.p_release)) continue;
      int live_all = 0;
      for (int b = 0; b < NB; b++) live_all += e.total(b);
      if (live_all * 100 < knobs.target_live * NB * regs / 2 && chance(0.7)) continue;
      const int b = below(NB), t = below(NT);
      if (e.live[b][t] == 0) continue;
      if (stall[t] && !chance(knobs.p_late * 10)) continue;
      e.live[b][t]--;
      if (e.awaiting[b] > e.total(b)) e.awaiting[b] = e.total(b);
    }
    if (knobs.chain && phase == P_FILL) {
      for (int b = 0; b < NB; b++) {
        for (int t = 0; t < NT; t++) {
          const int n = std::min(3, e.live[b][t] - e.target[b][t]);
          if (n > 0) e.live[b][t] -= n;
        }
        if (e.awaiting[b] > e.total(b)) e.awaiting[b] = e.total(b);
      }
    }
    for (int b = 0; b < NB; b++) {
      for (int t = 0; t < NT; t++) in.live[b][t] = e.live[b][t];
      in.awaiting[b] = e.awaiting[b];
      in.offer_bank[b] = e.held[b];
      in.held_bank[b] = e.held[b] || e.held_out[b];
      e.held_out[b] = e.held[b];
      e.held[b] = false;
    }

    // rename's output register: the allocations that become live next cycle
    for (const Alloc& a : e.allocs)
      if (a.due == cycle + 1) in.rn_alloc_bank[a.bank] += a.n;

    // pick: banks in the allocator's preference order
    // A full group rarely waits while capacity is kept, so a closing bank
    // also meets a cleared GATE_EN now and then.
    for (int b = 0; b < NB; b++) {
      if (o.closing[b] && o.state[b] == C_GATING && chance(knobs.p_close_held)) in.held_bank[b] = true;
      if (o.state[b] == C_GATING && chance(knobs.p_slow_close)) e.burst_left = 1;
      if (!o.closing[b] || o.state[b] != C_GATING || !chance(knobs.p_close_wait)) continue;
      if (chance(0.3))
        pol.gate_en = false;
      else
        e.burst_left = 1;
    }
    // The shortfall of this cycle is served in the next, so it is aimed at
    // the closing step before the one to be hit: each entry picks one step in
    // its first closing cycle. A bank decided for retention in this cycle is
    // hit in RCLOSE1, so banks due for retention are aimed at now and then.
    // The shortfall asks for the banks ranked up to the aimed one.
    int aim_short = 0;
    for (int b = 0; b < NB && knobs.p_ret_aim > 0; b++) {
      const State st = model[c].st[b];
      if (st == RCLOSE1) e.aim_at[b] = chance(knobs.p_ret_aim) ? int(RCLOSE1) + below(3) : -1;
      const bool due = st == ON && model[c].idle_run[b] + 1 >= pol.ret_idle && chance(knobs.p_ret_aim * 0.1);
      if (!due && (!ret_closing_state(st) || int(st) != e.aim_at[b])) continue;
      int ahead = 0;
      for (int r = 0; r < NB; r++) {
        const State q = model[c].st[r];
        const bool roomy_r = ret_kind(q) && model[c].roomy_q[r];
        const bool roomy_b = !due && model[c].roomy_q[b];
        if (gating_state(q) || q == GATED || (roomy_r && (!roomy_b || r < b))) ahead++;
      }
      aim_short = std::max(aim_short, 2 * ahead + 1 + below(2));
    }
    if (aim_short > RW) aim_short = 0;
    const bool aim = aim_short > 0;
    if (aim) e.burst_left = std::max(e.burst_left, 1);
    const bool burst = e.burst_left > 0;
    if (burst) e.burst_left--;
    if (knobs.p_burst > 0 && chance(knobs.p_burst)) e.burst_left = 1 + below(knobs.burst_max);
    int offered[16] = {};
    if (knobs.chain && phase == P_FILL) chain_fill(c, o, in, offered);
    const bool held_group = e.wait_need > 0 && knobs.hold_groups;
    const bool forced = e.force_need > 0;
    if (chance(knobs.p_pick) || burst || first_after_reset || held_group || forced) {
      int t = below(NT);
      if (stall[t] && NT > 1) t = 1 - t;
      int need = burst ? RW : 1 + below(RW);
      int live_all = 0;
      for (int b = 0; b < NB; b++) live_all += e.total(b) + e.pending(b);
      if (live_all * 100 > knobs.target_live * NB * regs) need = burst ? need : 0;
      if (held_group) {
        t = e.wait_thread;
        need = e.wait_need;
      }
      if (forced) {
        t = e.force_thread;
        need = e.force_need;
        e.force_need = 0;
      }
      std::vector<int> order;
      if (need > 0 && chance(knobs.p_empty_last)) {
        // one register from the lowest empty bank, taken last in the group
        int own = -1;
        for (int b = 0; b < NB && own < 0; b++)
          if (o.offer[b] && e.total(b) + e.pending(b) > 0) own = b;
        for (int b = 0; b < NB; b++) {
          if (!o.offer[b] || e.total(b) + e.pending(b) > 0) continue;
          if (own >= 0) order.push_back(own);
          order.push_back(b);
          need = own >= 0 ? 3 : 1;
          break;
        }
      }
      const bool in_order = order.empty();
      for (int step = 0; step < 4 && in_order; step++) {
        for (int b = 0; b < NB; b++) {
          const bool mine = e.live[b][t] > 0;
          const bool other = NT > 1 && e.live[b][1 - t] > 0;
          bool take = false;
          if (step == 0) take = o.offer[b] && mine;
          if (step == 1) take = o.offer[b] && !mine && !other;
          if (step == 2) take = o.waking[b];
          if (step == 3) take = o.offer[b] && other && !mine;
          if (take) order.push_back(b);
        }
      }
      int cands = 0;
      std::vector<std::pair<int, int>> offer;  // bank, candidates
      for (int b : order) {
        if (cands >= RW) break;
        const int free_regs = regs - e.total(b) - e.pending(b);
        const int n = std::min(2, std::min(free_regs, RW - cands));
        if (n <= 0) continue;
        offer.push_back({b, n});
        cands += n;
        offered[b] = n;
        in.offer_bank[b] = true;
      }
      if (aim && !held_group)
        cands = std::min(cands, need - aim_short);
      else if (need > 1 && !held_group && chance(knobs.p_short))
        cands = std::min(cands, below(need));
      if (trace_from >= 0 && cycle >= trace_from && cycle < trace_from + 60) {
        std::printf("T %ld c%d t%d need %d cands %d spare_q %d free:", cycle, c, t, need, cands, e.gate_cap_q);
        for (int b = 0; b < NB; b++)
          std::printf(" %d/%s%s%d", regs - e.total(b) - e.pending(b), o.offer[b] ? "O" : o.waking[b] ? "W" : "-",
                      e.live[b][0] ? "a" : "", o.state[b]);
        std::printf(" model short_q %d served %d hold %d fl %d/%d\n", model[c].short_q, model[c].served_q,
                    model[c].hold_q, model[c].floor_gate_q, model[c].floor_wake_q);
      }
      if (need > 0) {
        in.short_n = std::max(0, need - cands);
        if (in.short_n > 0) {
          if (e.wait_need == 0) {
            // the bound holds while the banks that can be brought back
            // cover the shortfall
            int back = 0;
            for (int b = 0; b < NB; b++) {
              const State st = model[c].st[b];
              if (gating_state(st) || st == GATED || ret_kind(st))
                back += std::min(2, std::max(0, regs - e.total(b) - e.pending(b)));
            }
            e.wait_since = back >= in.short_n ? cycle : -1;
          }
          e.wait_need = need;
          e.wait_thread = t;
        } else {
          if (e.wait_need > 0 && knobs.hold_groups && e.wait_since >= 0) check_wait(c, cycle - e.wait_since);
          e.wait_need = 0;
        }
        if (in.short_n == 0 && (chance(knobs.p_take) || held_group)) {
          int left = need;
          for (auto& p : offer) {
            if (left == 0) break;
            const int n = std::min(left, p.second);
            left -= n;
            e.held[p.first] = true;
            e.allocs.push_back({p.first, t, n, cycle + 3});
            if (o.waking[p.first]) stats.allocs_waking++;
          }
        }
      }
    }

    // group and spare capacity, over offered and waking banks: free registers
    // capped at two, and what is left after the candidates of this offer and
    // one more offer of two per bank
    int cap = 0;
    int gate_cap = 0;
    int spare[16] = {};
    for (int b = 0; b < NB; b++) {
      if (!o.offer[b] && !o.waking[b]) continue;
      const int free_regs = regs - e.total(b) - e.pending(b);
      cap += std::min(2, std::max(0, free_regs));
      spare[b] = std::min(2, std::max(0, free_regs - offered[b] - 2));
      gate_cap += spare[b];
    }
    in.group_cap = knobs.cap_late ? e.cap_q : cap;
    in.gate_cap = knobs.cap_late ? e.gate_cap_q : gate_cap;
    for (int b = 0; b < NB; b++) in.spare[b] = knobs.cap_late ? e.spare_q[b] : spare[b];
    e.cap_q = cap;
    e.gate_cap_q = gate_cap;
    for (int b = 0; b < NB; b++) e.spare_q[b] = spare[b];

    // writeback stage of the results accepted in the cycle before
    int ports_used[16] = {};
    // a queue entry always passes the writeback stage first, so an injected one is shown a cycle before it drains
    for (int b = 0; b < NB; b++) in.wb_bank_req[b] = e.queued[b] + e.fake_queued[b] + e.fake_new[b] > 0;
    for (int w = 0; w < wbp; w++) {
      in.wb1_valid[w] = e.wb1_valid[w];
      in.wb1_tag[w] = e.wb1_tag[w];
      if (!e.wb1_valid[w]) continue;
      const int b = e.wb1_tag[w] >> EW;
      if (o.wr_ok[b] && ports_used[b] < WRP) {
        in.wr_en[b][ports_used[b]++] = true;
      } else {
        e.queued[b]++;
      }
    }
    for (int b = 0; b < NB; b++) {
      while (o.wr_ok[b] && ports_used[b] < WRP && (e.queued[b] > 0 || e.fake_queued[b] > 0)) {
        in.wr_en[b][ports_used[b]++] = true;
        if (e.queued[b] > 0)
          e.queued[b]--;
        else
          e.fake_queued[b]--;
      }
      e.fake_queued[b] += e.fake_new[b];
      e.fake_new[b] = 0;
    }

    // results accepted on the bus
    int inflight[16] = {};
    for (int w = 0; w < wbp; w++) {
      e.wb1_valid[w] = false;
      if (chance(knobs.p_zero)) {
        in.acc_valid[w] = true;
        in.acc_tag[w] = ZERO_TAG;
        stats.zero_results++;
        continue;
      }
      if (!chance(knobs.p_result) && !first_after_reset) continue;
      const int b = below(NB);
      if (e.awaiting[b] - inflight[b] <= 0) continue;
      bool stalled_owner = false;
      for (int t = 0; t < NT; t++)
        if (stall[t] && e.live[b][t]) stalled_owner = true;
      const bool idle = o.offer[b] && cycle - e.last_access[b] > pol.ret_idle;
      if (stalled_owner && !chance(idle ? knobs.p_defer : knobs.p_late)) continue;
      inflight[b]++;
      in.acc_valid[w] = true;
      in.acc_tag[w] = (b << EW) | below(regs);
      e.wb1_valid[w] = true;
      e.wb1_tag[w] = in.acc_tag[w];
      if (o.closing[b]) stats.results_to_closing++;
      if (o.ret[b]) stats.results_to_retained++;
    }
    for (int b = 0; b < NB; b++) e.awaiting[b] -= inflight[b];

    // reads: R1 of the requests presented in the cycle before
    for (int b = 0; b < NB; b++) {
      for (int p = 0; p < WRP; p++)
        if (in.wr_en[b][p]) e.last_access[b] = cycle + 1;
      for (int p = 0; p < RDP; p++) {
        if (e.rd_next[b][p]) e.last_access[b] = cycle;
        in.rd_en[b][p] = e.rd_next[b][p];
        e.rd_next[b][p] = false;
      }
      in.ra_bank_req[b] = e.req_next[b];
      e.req_next[b] = false;
    }
    for (int k = 0; k < 4; k++) {
      if (!chance(knobs.p_read) && !first_after_reset) continue;
      const int b = below(NB);
      if (e.total(b) == 0) continue;
      bool stalled_owner = false;
      for (int t = 0; t < NT; t++)
        if (stall[t] && e.live[b][t]) stalled_owner = true;
      if (stalled_owner && !chance(knobs.p_late)) continue;
      if (o.rd_ok[b]) {
        for (int p = 0; p < RDP; p++) {
          if (!e.rd_next[b][p]) {
            e.rd_next[b][p] = true;
            break;
          }
        }
      } else {
        e.req_next[b] = true;
        stats.reads_replayed++;
      }
    }

    // protocol errors: reads and queued results for banks that hold nothing
    if (knobs.p_error > 0 && chance(knobs.p_error)) {
      const int b = below(NB);
      if (!o.on[b] && e.total(b) == 0) {
        if (chance(0.5))
          e.req_next[b] = true;
        else
          e.fake_new[b]++;
      }
    }
  }

  // DRIVE THE PORTS
  void apply(const FileIn* in) {
#define APPLY_FILE(F, c)                                                                        \
  for (int b = 0; b < NB; b++) {                                                               \
    for (int t = 0; t < NT; t++) field_put(dut->al_##F##_bank_live, (b * NT + t) * OW, OW, in[c].live[b][t]); \
    field_put(dut->al_##F##_bank_awaiting, b * OW, OW, in[c].awaiting[b]);                      \
    bit_put(dut->al_##F##_offer_bank, b, in[c].offer_bank[b]);                                  \
    bit_put(dut->al_##F##_held_bank, b, in[c].held_bank[b]);                                    \
    bit_put(dut->wb_##F##_bank_req, b, in[c].wb_bank_req[b]);                                   \
    bit_put(dut->ra_##F##_bank_req, b, in[c].ra_bank_req[b]);                                   \
    bit_put(dut->pw_##F##_switch_ack, b, in[c].ack[b]);                                        \
    for (int p = 0; p < WRP; p++) bit_put(dut->wb_##F##_wr_en, b * WRP + p, in[c].wr_en[b][p]); \
    for (int p = 0; p < RDP; p++) bit_put(dut->ra_##F##_rd_en, b * RDP + p, in[c].rd_en[b][p]); \
  }                                                                                            \
  dut->al_##F##_short = in[c].short_n;                                                         \
  dut->al_##F##_group_cap = in[c].group_cap;                                                   \
  dut->al_##F##_gate_cap = in[c].gate_cap;                                                     \
  {                                                                                            \
    int slot = 0;                                                                              \
    dut->rn_##F##_alloc_valid = 0;                                                             \
    for (int b = 0; b < NB; b++) {                                                             \
      field_put(dut->al_##F##_bank_spare, b * 2, 2, in[c].spare[b]);                            \
      for (int k = 0; k < in[c].rn_alloc_bank[b] && slot < RW; k++, slot++) {                  \
        bit_put(dut->rn_##F##_alloc_valid, slot, 1);                                           \
        field_put(dut->rn_##F##_alloc_tag, slot * TW, TW, (b << EW) | below(BANK_REGS[c]));     \
      }                                                                                        \
    }                                                                                          \
    for (; slot < RW; slot++) field_put(dut->rn_##F##_alloc_tag, slot * TW, TW, below(1 << TW)); \
  }                                                                                            \
  {                                                                                            \
    uint64_t noise_state = (uint64_t)cycle * 4 + c;                                            \
    const uint64_t noise = redir_mix(noise_state);                                             \
    bool any_result = false;                                                                   \
    for (int w = 0; w < WBP[c]; w++) any_result = any_result || in[c].acc_valid[w];            \
    const bool ready = any_result || (noise % 4 != 0);                                         \
    dut->wb_##F##_ready = ready;                                                               \
    for (int w = 0; w < WBP[c]; w++)                                                           \
      bit_put(dut->wb_##F##_valid, w, ready ? in[c].acc_valid[w] : ((noise >> (8 + w)) & 1));  \
  }                                                                                            \
  for (int w = 0; w < WBP[c]; w++) {                                                           \
    field_put(dut->wb_##F##_tag, w * TW, TW, in[c].acc_tag[w]);                                \
    bit_put(dut->wb_##F##_wb1_valid, w, in[c].wb1_valid[w]);                                   \
    field_put(dut->wb_##F##_wb1_tag, w * TW, TW, in[c].wb1_tag[w]);                            \
  }
    APPLY_FILE(int, 0)
    APPLY_FILE(fp, 1)
#undef APPLY_FILE
    dut->cs_gate_en = pol.gate_en;
    dut->cs_ret_en = pol.ret_en;
    dut->cs_gate_headroom = pol.headroom;
    dut->cs_gate_delay = pol.gate_delay;
    dut->cs_ret_idle = pol.ret_idle;
    dut->cs_int_floor = (pol.floor_wake << CFG_FLOOR_W) | pol.floor_gate;
    dut->cs_fp_floor = (pol.floor_wake << CFG_FLOOR_W) | pol.floor_gate;
    dut->cs_int_floor_lm = (pol.floor_lm_wake << CFG_FLOOR_W) | pol.floor_lm_gate;
    dut->cs_fp_floor_lm = (pol.floor_lm_wake << CFG_FLOOR_W) | pol.floor_lm_gate;
    for (int t = 0; t < NT; t++) bit_put(dut->lm_stall, t, stall[t]);
  }

  // random values on every input, as seen in reset
  void garbage() {
    FileIn in[2];
    for (int c = 0; c < 2; c++) {
      for (int b = 0; b < NB; b++) {
        for (int t = 0; t < NT; t++) in[c].live[b][t] = below(1 << OW);
        in[c].awaiting[b] = below(1 << OW);
        in[c].offer_bank[b] = chance(0.5);
        in[c].held_bank[b] = chance(0.5);
        in[c].wb_bank_req[b] = chance(0.5);
        in[c].ra_bank_req[b] = chance(0.5);
        in[c].ack[b] = chance(0.5);
        for (int p = 0; p < 2; p++) {
          in[c].wr_en[b][p] = chance(0.5);
          in[c].rd_en[b][p] = chance(0.5);
        }
      }
      in[c].short_n = below(RW + 1);
      in[c].group_cap = below(1 << CAPW);
      in[c].gate_cap = below(1 << CAPW);
      for (int b = 0; b < NB; b++) {
        in[c].spare[b] = below(3);
        in[c].rn_alloc_bank[b] = below(3);
      }
      for (int w = 0; w < WBP[c]; w++) {
        in[c].acc_valid[w] = chance(0.5);
        in[c].acc_tag[w] = below(1 << TW);
        in[c].wb1_valid[w] = chance(0.5);
        in[c].wb1_tag[w] = below(1 << TW);
      }
    }
    apply(in);
    for (int t = 0; t < NT; t++) bit_put(dut->lm_stall, t, chance(0.5));
    dut->cs_gate_en = chance(0.5);
    dut->cs_ret_en = chance(0.5);
    dut->cs_int_floor = below(1 << 10);
    dut->cs_fp_floor = below(1 << 10);
    dut->cs_int_floor_lm = below(1 << 10);
    dut->cs_fp_floor_lm = below(1 << 10);
  }

  void tick() {
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
    cycle++;
  }

  void do_reset(int cycles) {
    // a falling edge, as the flops reset asynchronously
    dut->rst_n = 1;
    dut->eval();
    dut->rst_n = 0;
    garbage();
    dut->eval();
    for (int i = 0; i < cycles; i++) {
      FileOut o[2] = {read_out(0), read_out(1)};
      for (int c = 0; c < 2; c++)
        for (int b = 0; b < NB; b++)
          if (o[c].sw[b] || !o[c].iso[b] || o[c].ret[b] || o[c].state[b] != C_GATED || o[c].offer[b] ||
              o[c].waking[b] || o[c].rd_ok[b] || o[c].wr_ok[b])
            fail("bank not switched off in reset");
      garbage();
      tick();
    }
    for (int c = 0; c < 2; c++) {
      model[c].reset();
      env[c].reset();
      for (int b = 0; b < NB; b++) {
        stats.stale_acks += env[c].ack[b];
        env[c].ack_finish[b] = env[c].ack_due[b] >= 0;
      }
    }
    stall_q[0] = stall_q[1] = false;
    short_q[0] = short_q[1] = 0;
    last_reset = cycle;
    dut->rst_n = 1;
  }

  void change_policy() {
    if (knobs.p_policy > 0 && chance(knobs.p_policy)) {
      if (chance(0.5))
        pol.gate_en = !pol.gate_en;
      else
        pol.ret_en = !pol.ret_en;
    }
    if (knobs.p_policy > 0 && (!pol.gate_en || !pol.ret_en) && chance(0.02)) pol.gate_en = pol.ret_en = true;
    if (knobs.p_floors > 0 && chance(knobs.p_floors)) {
      // a legal pair keeps the gating floor two above the wake floor
      const int wake = below(2 * NB - 1);
      const int gate = std::min(31, wake + 2 + below(4));
      if (chance(0.5)) {
        pol.floor_gate = gate;
        pol.floor_wake = wake;
      } else {
        pol.floor_lm_gate = gate;
        pol.floor_lm_wake = wake;
      }
    }
    if (knobs.p_thresholds > 0 && chance(knobs.p_thresholds)) {
      pol.gate_delay = below(20);
      pol.ret_idle = below(30);
      pol.headroom = below(2 * BANK_REGS[0]);
    }
  }

  // RETAINED CHAIN EPISODES
  // Every bank is brought on with gating off, and each file is filled to a
  // plan: two or more short banks hold thread 0 with 0 or 1 free registers,
  // one powered bank is empty or holds the running thread with 4 to 6 free,
  // and the rest are empty or hold thread 0 with 2 free, so that only the
  // powered and empty banks add to the spare capacity. Thread 0 then stalls with
  // gating on, so the short and roomy banks are retained while the powered
  // bank stays on for the gating floor, and the empty banks gate. Last, one
  // group of the running thread comes short by more than the banks ranked
  // ahead of the short ones give, where the retained banks can cover it.
  enum Phase { P_OPEN, P_FILL, P_SETTLE, P_STRIKE, P_CLOSE };
  enum Kind { K_EMPTY, K_SHORT, K_ROOMY, K_POWERED };
  Phase phase = P_OPEN;
  long phase_since = 0;
  int kind[2][16] = {};
  long episodes = 0, strikes = 0, strikes_aimed = 0, settle_timeouts = 0;
  long shared_checked = 0, shared_missed = 0;
  long full_checked = 0, full_missed = 0;
  long settled_since = 0;

  void set_phase(Phase p) {
    phase = p;
    phase_since = cycle;
  }

  void chain_plan(int c) {
    FileEnv& e = env[c];
    const int regs = BANK_REGS[c];
    const int powered = below(NB);
    int n_short = chance(0.7) ? NB - 1 - below(std::min(3, NB - 2)) : 2 + below(NB - 2);
    std::vector<int> rest;
    for (int b = 0; b < NB; b++)
      if (b != powered) rest.push_back(b);
    std::shuffle(rest.begin(), rest.end(), rng);
    for (int b = 0; b < NB; b++)
      for (int t = 0; t < NT; t++) e.target[b][t] = 0;
    // Retention candidates are taken in bank order, each one's share off
    // before the next, so a powered bank of the stalled thread is refused and
    // keeps the banks above it out. In the small build, where the running
    // thread is the stalled one, it holds registers only as the last bank.
    kind[c][powered] = K_POWERED;
    if ((NT > 1 || powered == NB - 1) && chance(0.7)) e.target[powered][NT - 1] = regs - 4 - below(3);
    for (int b : rest) {
      if (n_short > 0) {
        kind[c][b] = K_SHORT;
        e.target[b][0] = regs - below(2);
        n_short--;
      } else if (chance(0.5)) {
        kind[c][b] = K_ROOMY;
        e.target[b][0] = regs - 2;
      } else {
        kind[c][b] = K_EMPTY;
      }
    }
  }

  // One group a cycle of a thread that still has registers to place, at most
  // two per bank, taken whole
  void chain_fill(int c, const FileOut& o, FileIn& in, int* offered) {
    FileEnv& e = env[c];
    const int regs = BANK_REGS[c];
    int t = -1;
    for (int k = 0; k < NT && t < 0; k++) {
      const int u = int((cycle + k) % NT);
      for (int b = 0; b < NB; b++)
        if (o.offer[b] && e.target[b][u] > e.live[b][u] + e.pending(b, u)) t = u;
    }
    if (t < 0) return;
    int cands = 0;
    for (int b = 0; b < NB && cands < RW; b++) {
      if (!o.offer[b]) continue;
      const int want = e.target[b][t] - e.live[b][t] - e.pending(b, t);
      const int n = std::min(std::min(2, want), std::min(regs - e.total(b) - e.pending(b), RW - cands));
      if (n <= 0) continue;
      in.offer_bank[b] = true;
      offered[b] = n;
      e.held[b] = true;
      e.allocs.push_back({b, t, n, cycle + 3});
      cands += n;
    }
  }

  bool filled(int c) const {
    const FileEnv& e = env[c];
    if (!e.allocs.empty()) return false;
    for (int b = 0; b < NB; b++)
      for (int t = 0; t < NT; t++)
        if (e.live[b][t] != e.target[b][t]) return false;
    return true;
  }

  // The powered bank and the empty ones may gate in either order, as long as
  // one stays on for the gating floor
  bool settled(int c) const {
    int on = 0;
    for (int b = 0; b < NB; b++) {
      const State st = model[c].st[b];
      const bool held = kind[c][b] == K_SHORT || kind[c][b] == K_ROOMY;
      if (held && st != RETAINED) return false;
      if (!held && st != ON && st != GATED) return false;
      on += st == ON;
    }
    return on > 0;
  }

  // The group's shortfall must pass twice the banks ranked ahead of the short
  // ones to reach them, and stay within what the banks brought back give
  void chain_strike(int c, const FileOut& o) {
    FileEnv& e = env[c];
    const int regs = BANK_REGS[c];
    int ahead = 0, short_free = 0, givers = 0;
    for (int b = 0; b < NB; b++) {
      const State st = model[c].st[b];
      const int free_regs = std::max(0, regs - e.total(b) - e.pending(b));
      if (o.offer[b]) givers += std::min(2, free_regs);
      if (gating_state(st) || st == GATED || (ret_kind(st) && model[c].roomy_q[b])) ahead++;
      if (ret_kind(st) && !model[c].roomy_q[b]) short_free += std::min(2, free_regs);
    }
    givers = std::min(givers, RW);
    const int top = std::min(RW - givers, 2 * ahead + short_free);
    const int low = 2 * ahead + 1;
    int s;
    if (low <= top) {
      s = low + below(top - low + 1);
      strikes_aimed++;
    } else if (top > 0) {
      s = 1 + below(top);
    } else {
      return;
    }
    e.force_need = givers + s;
    e.force_thread = NT - 1;
    strikes++;
  }

  void chain_episode(const FileOut* o) {
    if (!knobs.chain || cycle < 20) return;
    const long age = cycle - phase_since;
    switch (phase) {
      case P_OPEN: {
        stall[0] = false;
        pol.gate_en = false;
        bool on = true;
        for (int c = 0; c < 2; c++)
          for (int b = 0; b < NB; b++) on = on && o[c].state[b] == C_ON && env[c].wait_need == 0;
        if (on) {
          for (int c = 0; c < 2; c++) chain_plan(c);
          episodes++;
          set_phase(P_FILL);
        } else if (age > 200) {
          fail("banks not all on 200 cycles after gating was disabled");
          set_phase(P_OPEN);
        }
        break;
      }
      case P_FILL:
        if (filled(0) && filled(1)) {
          stall[0] = true;
          pol.gate_en = true;
          set_phase(P_SETTLE);
        } else if (age > 400) {
          fail("chain fill not done in 400 cycles");
          set_phase(P_CLOSE);
        }
        break;
      case P_SETTLE:
        if (!settled(0) || !settled(1)) settled_since = cycle;
        if (cycle - settled_since >= 8) {
          for (int c = 0; c < 2; c++) chain_strike(c, o[c]);
          set_phase(P_STRIKE);
        } else if (age > 400) {
          settle_timeouts++;
          set_phase(P_CLOSE);
        }
        break;
      case P_STRIKE: {
        const bool done = env[0].wait_need == 0 && env[1].wait_need == 0 && env[0].force_need == 0 &&
                          env[1].force_need == 0;
        if (done && age > 2) {
          set_phase(P_CLOSE);
        } else if (age > 60) {
          fail("short group not covered in 60 cycles");
          set_phase(P_CLOSE);
        }
        break;
      }
      case P_CLOSE:
        stall[0] = false;
        if (age > 4) set_phase(P_OPEN);
        break;
    }
  }

  // Every bank of the shared rank that a shortfall brings back leaves in the
  // same decision: a retained one is exiting and a closing one is on.
  void shared_check(int c, const FileOut& o) {
    for (int b = 0; b < NB; b++) {
      const int want = model[c].shared_code[b];
      if (want < 0) continue;
      shared_checked++;
      shared_missed += o.state[b] != want;
      if (o.state[b] != want)
        fail(std::string(c ? "fp" : "int") + " bank " + std::to_string(b) + " of the shared rank in state " +
             std::to_string(o.state[b]) + " after a shortfall wake, expected " + std::to_string(want));
    }
  }

  // A full retained or closing bank is never brought back by a shortfall
  void full_check(int c, const FileOut& o) {
    for (int b = 0; b < NB; b++) {
      const int want = model[c].full_code[b];
      if (want < 0) continue;
      full_checked++;
      full_missed += o.state[b] != want;
      if (o.state[b] != want)
        fail(std::string(c ? "fp" : "int") + " full retained or closing bank " + std::to_string(b) + " in state " +
             std::to_string(o.state[b]) + " after a shortfall wake, expected " + std::to_string(want));
    }
  }

  // LONG IDLE WINDOW
  // The case starts with both policies off and their thresholds at 65,535, so
  // every bank is on. Traffic then stops, thread 0 stalls, and the registers
  // of the odd banks and of thread 1 are released, so the empty and idle runs
  // pass 65,535 cycles with empty banks and banks owned by thread 0. Gating is turned on, and retention 100
  // cycles later, because retained banks leave the capacity that gating must
  // keep. In these 200 cycles only saturated runs meet the thresholds. Random
  // traffic then resumes with the thresholds of the other cases.
  long gates_now() const { return model[0].causes.gate + model[1].causes.gate; }
  long rets_now() const { return model[0].causes.ret + model[1].causes.ret; }

  void idle_window() {
    if (knobs.idle_cycles == 0) return;
    const long start = 1000;
    const long open = start + knobs.idle_cycles;
    const long resume = open + 200;
    if (cycle == start) {
      busy_knobs = knobs;
      knobs.p_pick = knobs.p_release = knobs.p_result = knobs.p_read = 0;
      knobs.p_burst = knobs.p_policy = knobs.p_thresholds = knobs.p_stall_flip = 0;
      stall[0] = true;
      if (NT > 1) stall[1] = false;
    } else if (cycle == start + 10) {
      for (int c = 0; c < 2; c++) {
        for (int b = 0; b < NB; b++) {
          for (int t = 0; t < NT; t++)
            if (b % 2 == 1 || t == 1) env[c].live[b][t] = 0;
          env[c].awaiting[b] = std::min(env[c].awaiting[b], env[c].total(b));
        }
      }
    } else if (cycle == open) {
      pol.gate_en = true;
      gates_at_open = gates_now();
      rets_at_open = rets_now();
    } else if (cycle == open + 100) {
      pol.ret_en = true;
    } else if (cycle == resume) {
      saturated_gates = gates_now() - gates_at_open;
      saturated_rets = rets_now() - rets_at_open;
      knobs = busy_knobs;
      knobs.p_policy = knobs.p_thresholds = 0.002;
      pol.gate_delay = 8;
      pol.ret_idle = 12;
    }
  }

  int run() {
    dut->clk = 0;
    do_reset(3);
    bool first_after_reset = true;
    while (cycle < knobs.cycles && !Verilated::gotFinish()) {
      if (knobs.p_reset > 0 && chance(knobs.p_reset)) {
        do_reset(1 + below(3));
        stats.resets++;
        first_after_reset = true;
        continue;
      }

      // outputs of the flops, against the model
      FileOut o[2];
      for (int c = 0; c < 2; c++) {
        o[c] = read_out(c);
        compare(c, o[c], model[c].out());
        shared_check(c, o[c]);
        full_check(c, o[c]);
        port_checks(c, o[c]);
      }
      const int wakes = model[0].begins() + model[1].begins();
      if (int(dut->pm_ev_wake) != wakes)
        fail("wake events " + std::to_string(int(dut->pm_ev_wake)) + ", model " + std::to_string(wakes));

      // inputs of this cycle
      idle_window();
      chain_episode(o);
      change_policy();
      for (int t = 0; t < NT; t++)
        if (chance(knobs.p_stall_flip)) stall[t] = !stall[t];
      FileIn in[2];
      for (int c = 0; c < 2; c++) {
        drive_ack(c, o[c], in[c]);
        generate(c, o[c], in[c], first_after_reset);
      }
      if (first_after_reset) stats.after_reset_access++;
      first_after_reset = false;

      // The allocator registers its shortfall, so the port shows the one of the cycle before
      FileIn drive[2] = {in[0], in[1]};
      for (int c = 0; c < 2; c++) {
        drive[c].short_n = short_q[c];
        short_q[c] = in[c].short_n;
      }
      apply(drive);
      dut->eval();

      // clock enables: the register file writes a bank from its write register a cycle after the write
      // ports, and the bank is clocked in exactly that cycle; it must be on then
      for (int c = 0; c < 2; c++) {
        const uint64_t en = c ? uint64_t(dut->pm_fp_bank_clk_en) : uint64_t(dut->pm_int_bank_clk_en);
        const FileOut mo = model[c].out();
        for (int b = 0; b < NB; b++) {
          const bool written = model[c].write_q[b];
          const bool want = written && mo.on[b];
          if (bit_get(en, b) != want)
            fail(std::string(c ? "fp" : "int") + " bank " + std::to_string(b) + " clock enable " +
                 std::to_string(bit_get(en, b)) + ", model " + std::to_string(want));
          if (written && !mo.on[b]) fail(std::string(c ? "fp" : "int") + " bank " + std::to_string(b) + " written while not on");
          stats.clk_en += want;
        }
      }

      for (int c = 0; c < 2; c++) model[c].step(in[c], pol, stall_q);
      for (int t = 0; t < NT; t++) stall_q[t] = stall[t];
      tick();
    }
    if (Verilated::gotFinish() && cycle < knobs.cycles) {
      std::printf("  simulation stopped at cycle %ld (assertion)\n", cycle);
      errors++;
    }
    return errors;
  }

  void require(const char* what, long have, long want) {
    if (have < want) {
      std::printf("  too few %s: %ld, want %ld\n", what, have, want);
      errors++;
    }
  }

  void coverage(const std::string& name) {
    Causes s;
    for (int c = 0; c < 2; c++) {
      const Causes& m = model[c].causes;
      s.gate += m.gate;
      s.abandon += m.abandon;
      s.gate_held += m.gate_held;
      s.gate_short += m.gate_short;
      s.abandon_held += m.abandon_held;
      s.ret += m.ret;
      s.ret_deferred += m.ret_deferred;
      s.wake_policy += m.wake_policy;
      s.wake_req += m.wake_req;
      s.wake_room += m.wake_room;
      s.wake_wait += m.wake_wait;
      s.wake_cap += m.wake_cap;
      s.wake_multi += m.wake_multi;
      s.wake_wait_hold += m.wake_wait_hold;
      s.wake_stale += m.wake_stale;
      s.exit_policy += m.exit_policy;
      s.exit_owner += m.exit_owner;
      s.exit_req += m.exit_req;
      s.exit_wait += m.exit_wait;
      s.gated_cycles += m.gated_cycles;
      s.ret_cycles += m.ret_cycles;
      s.back_close += m.back_close;
      s.back_iso += m.back_iso;
      s.back_off_high += m.back_off_high;
      s.back_off_low += m.back_off_low;
      s.back_room += m.back_room;
      s.short_multi += m.short_multi;
      s.short_exit_mixed += m.short_exit_mixed;
      s.ret_refused += m.ret_refused;
      s.ret_multi += m.ret_multi;
      s.gate_lm += m.gate_lm;
      s.wake_lm += m.wake_lm;
      s.free_live_out += m.free_live_out;
      s.shared_multi += m.shared_multi;
      s.ret_chain += m.ret_chain;
      s.full_short += m.full_short;
    }
    std::printf("  taken back: closing %ld isolated %ld switched off with the acknowledge high %ld low %ld, "
                "ahead of demand %ld; shortfall wakes of several banks %ld, with retention exits %ld\n",
                s.back_close, s.back_iso, s.back_off_high, s.back_off_low, s.back_room, s.short_multi,
                s.short_exit_mixed);
    std::printf("  retention refused by the capacity %ld, cycles with several entries %ld; gates under the long-miss "
                "pair %ld, wakes %ld; cycles with allocations on rename's output %ld; held groups %ld, longest wait %ld\n",
                s.ret_refused, s.ret_multi, s.gate_lm, s.wake_lm, s.free_live_out, waits_checked, wait_max);
    std::printf("  gates %ld abandoned %ld retentions %ld deferred %ld gated-cycles %ld retained-cycles %ld\n", s.gate,
                s.abandon, s.ret, s.ret_deferred, s.gated_cycles, s.ret_cycles);
    std::printf("  gating held off by a held candidate %ld, by the capacity after one more offer %ld; "
                "abandoned on a held candidate %ld\n",
                s.gate_held, s.gate_short, s.abandon_held);
    std::printf("  wakes: policy %ld request %ld wait %ld headroom %ld; exits: policy %ld owner %ld request %ld wait %ld\n",
                s.wake_policy, s.wake_req, s.wake_wait, s.wake_room, s.exit_policy, s.exit_owner, s.exit_req,
                s.exit_wait);
    std::printf("  port wakes %ld (fast %ld slow %ld) exits %ld resets %ld; results to closing %ld to retained %ld; "
                "replayed reads %ld; allocations in waking banks %ld\n",
                stats.wakes, stats.wakes_fast, stats.wakes_slow, stats.exits, stats.resets, stats.results_to_closing,
                stats.results_to_retained, stats.reads_replayed, stats.allocs_waking);
    std::printf("  capacity wakes %ld, cycles with several wakes %ld, shortfall wakes in a settling cycle %ld, "
                "wakes behind a stale acknowledge %ld; stale acknowledges at reset %ld; rises finished after reset %ld; "
                "clocked bank-cycles %ld\n",
                s.wake_cap, s.wake_multi, s.wake_wait_hold, s.wake_stale, stats.stale_acks, stats.ack_pulses,
                stats.clk_en);
    require("gating entries", s.gate, 20);
    require("clocked bank-cycles", stats.clk_en, 100);
    require("fast wakes", stats.wakes_fast, 5);
    require("slow wakes", stats.wakes_slow, 5);
    if (name == "random") {
      require("retention entries", s.ret, 10);
      require("wakes on a waiting group", s.wake_wait, 5);
      require("exits on a lost owner", s.exit_owner, 5);
      require("policy wakes", s.wake_policy, 1);
    }
    if (name == "gate") {
      require("gating held off by a held candidate", s.gate_held, 10);
      require("gating held off by the capacity", s.gate_short, 10);
      require("wakes on a waiting group", s.wake_wait, 10);
      require("headroom wakes", s.wake_room, 10);
      require("allocations in waking banks", stats.allocs_waking, 20);
    }
    if (name == "wake") {
      require("wakes on a waiting group", s.wake_wait, 10);
      require("capacity wakes, gated or taken back", s.wake_cap + s.back_room, 50);
      require("cycles with several wakes", s.wake_multi, 5);
      require("shortfall wakes in a settling cycle", s.wake_wait_hold, 2);
    }
    if (name == "retain") {
      require("retention entries", s.ret, 50);
      require("deferred retention entries", s.ret_deferred, 10);
      require("exits on a lost owner", s.exit_owner, 20);
      require("exits on a request", s.exit_req, 10);
      require("results for retained banks", stats.results_to_retained, 5);
      if (NT > 1) require("exits on a waiting group", s.exit_wait, 1);
    }
    if (name == "abandon") {
      require("abandoned gating", s.abandon, 10);
      require("gating abandoned on a held candidate", s.abandon_held, 3);
      require("cycles with several wakes", s.wake_multi, 20);
      require("policy wakes", s.wake_policy, 3);
    }
    if (name == "policy") {
      require("policy wakes", s.wake_policy, 10);
      require("policy exits", s.exit_policy, 5);
    }
    if (name == "errors") require("wakes on a request", s.wake_req, 20);
    if (name == "idle") {
      std::printf("  entries on saturated runs: gating %ld retention %ld\n", saturated_gates, saturated_rets);
      require("gating entries on a saturated empty run", saturated_gates, 1);
      require("retention entries on a saturated idle run", saturated_rets, 1);
    }
    require("cycles with allocations on rename's output register", s.free_live_out, 100);
    if (name == "floors") {
      require("gates under the long-miss pair", s.gate_lm, 3);
      require("wakes under the long-miss pair", s.wake_lm, 5);
      require("held groups", waits_checked, 50);
    }
    if (name == "shortfall") {
      require("shortfall wakes of several banks", s.short_multi, 20);
      require("wakes on a waiting group", s.wake_wait, 50);
      require("held groups", waits_checked, 100);
      if (NT > 1) require("retention exits on a shortfall", s.exit_wait, 1);
    }
    if (name == "takeback") {
      require("banks taken back while closing", s.back_close, 5);
      require("banks taken back while isolated", s.back_iso, 5);
      require("banks taken back with the switch off and the acknowledge high", s.back_off_high, 5);
      require("banks taken back with the switch off and the acknowledge low", s.back_off_low, 3);
      require("held groups", waits_checked, 100);
    }
    if (name == "retclose") {
      const char* step[4] = {"RCLOSE1", "RCLOSE2", "RCLOSE3", "RISO"};
      for (int c = 0; c < 2; c++) {
        std::printf("  %s retention entries taken back by a shortfall:", c ? "fp" : "int");
        for (int k = 0; k < 4; k++) std::printf(" %s %ld", step[k], model[c].causes.back_ret[k]);
        std::printf("\n");
        for (int k = 0; k < 4; k++) {
          const std::string what = std::string(c ? "fp" : "int") + " entries taken back in " + step[k];
          require(what.c_str(), model[c].causes.back_ret[k], 2);
        }
      }
      std::printf("  abandoned entries at the ports, last closing in X+1..X+4: %ld %ld %ld %ld\n",
                  stats.entry_abandons[0], stats.entry_abandons[1], stats.entry_abandons[2], stats.entry_abandons[3]);
      for (int k = 0; k < 4; k++) require("abandoned entries at each closing cycle", stats.entry_abandons[k], 2);
      require("held groups", waits_checked, 5);
    }
    if (name == "retclose" || name == "retchain") {
      std::printf("  shortfall wakes of several banks of the shared rank %ld, banks checked %ld, not brought back %ld; "
                  "groups over the wait limit %ld\n",
                  s.shared_multi, shared_checked, shared_missed, waits_over);
      std::printf("  retained chains reached: int %ld fp %ld\n", model[0].causes.ret_chain, model[1].causes.ret_chain);
      std::printf("  shortfall wakes past the shared rank with a full bank: int %ld fp %ld, full banks checked %ld, "
                  "brought back %ld\n",
                  model[0].causes.full_short, model[1].causes.full_short, full_checked, full_missed);
    }
    if (name == "retchain") {
      std::printf("  episodes %ld, short groups %ld (aimed at the shared rank %ld), settle time-outs %ld\n", episodes,
                  strikes, strikes_aimed, settle_timeouts);
      require("int retained chains reached", model[0].causes.ret_chain, 1);
      require("fp retained chains reached", model[1].causes.ret_chain, 1);
      require("short groups aimed at the shared rank", strikes_aimed, 50);
      require("int shortfall wakes past the shared rank with a full bank", model[0].causes.full_short, 1);
      require("fp shortfall wakes past the shared rank with a full bank", model[1].causes.full_short, 1);
      require("full banks checked through a shortfall wake", full_checked, 1);
      require("held groups", waits_checked, 50);
    }
    if (name == "retcap") {
      require("retention entries", s.ret, 20);
      require("retention entries refused by the capacity", s.ret_refused, 10);
    }
    if (name == "reset") {
      require("resets", stats.resets, 20);
      require("accesses right after reset", stats.after_reset_access, 20);
      require("stale acknowledges at reset", stats.stale_acks, 20);
      require("acknowledge rises finished after a reset", stats.ack_pulses, 3);
    }
  }
};

int main(int argc, char** argv) {
  std::string name = "random";
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--case") && i + 1 < argc) name = argv[++i];
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = std::strtoull(argv[++i], nullptr, 0);
  }
  Knobs knobs;
  if (!pick_case(name, knobs)) {
    std::printf("unknown case %s\n", name.c_str());
    return 2;
  }

  VerilatedContext* ctx = new VerilatedContext;
  ctx->randReset(2);
  ctx->randSeed(int(seed));
  const char* vargs[] = {"tb", "+verilator+error+limit+1"};
  ctx->commandArgs(2, vargs);
  Valp_pwrmgr* dut = new Valp_pwrmgr{ctx};
  Bench bench(dut, knobs, seed * 6151 + 17);
  bench.run();
  bench.coverage(name);
  const int errors = bench.errors;
  dut->final();
  std::printf("%s seed %llu: %ld cycles, %d mismatches\n", name.c_str(), (unsigned long long)seed, bench.cycle,
              errors);
  delete dut;
  delete ctx;
  return errors == 0 ? 0 : 1;
}
