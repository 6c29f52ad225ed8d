// Unit testbench of alp_alloc with a reference model of counts and picks
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>
#include <algorithm>

#include "Valp_alloc.h"
#include "verilated.h"
#include "unit_tb.h"
#include "alloc_cfg.h"

#ifndef IS_FP
#error "IS_FP must be defined"
#endif

// BUILD CONSTANTS
static const int NB = CFG_NUM_BANKS;
static const int NT = CFG_NUM_THREADS;
static const int RW = CFG_RN_WIDTH;
static const int TW = CFG_TAG_W;
static const int EW = CFG_ENTRY_W;
static const int RL = CFG_RL_SLOTS;
static const int TS = CFG_TAG_SPACE;
static const int CW = CFG_COUNT_W;
static const int OW = CFG_OCC_W;
static const int NEED_W = CFG_RN_CNT_W;
static const int BANK_REGS = IS_FP ? CFG_FP_BANK_REGS : CFG_INT_BANK_REGS;
static const int WBP = IS_FP ? CFG_FP_WB_PORTS : CFG_INT_WB_PORTS;
static const int ZERO_TAG = TS - 1;
static const int COUNT_MAX = (1 << CW) - 1;
static const int REGS = NB * BANK_REGS;

static int bank_of(int tag) { return tag >> EW; }
static int entry_of(int tag) { return tag & ((1 << EW) - 1); }
static bool is_reg(int tag) { return tag != ZERO_TAG && entry_of(tag) < BANK_REGS; }
static int tag_of(int bank, int entry) { return (bank << EW) | entry; }

// CYCLE INPUTS
struct Inputs {
  bool pick_valid = false;
  int tid = 0;
  int need = 0;
  bool take = false;
  int alloc_tid = 0;
  bool alloc_v[RW] = {};
  int alloc_tag[RW] = {};
  bool share_v[RW] = {};
  int share_tag[RW] = {};
  bool rl_v[RL] = {};
  bool rl_commit[RL] = {};
  bool rl_fp[RL] = {};
  int rl_tag[RL] = {};
  int rl_prev[RL] = {};
  bool wb_v[WBP] = {};
  int wb_tag[WBP] = {};
  bool on[NB] = {};
  bool waking[NB] = {};
  bool redir[NT] = {};
};

// REFERENCE MODEL
// Written from the allocator contract: counts move by the net of a cycle's
// events one cycle late, and readers see stored plus pending. Rename's
// events come from its output register, a cycle after the group's RN2
// cycle, and a taken offer is held until then.
struct Model {
  int cnt[TS];
  int pend_inc[TS];
  int pend_dec[TS];
  int owner[TS];
  bool written[TS];
  std::vector<int> held;  // taken in the cycle before, group in RN2
  std::vector<int> out;   // group on the output register, events on the inputs
  std::vector<int> last;  // group whose events are pending
  int held_tid = 0;
  int out_tid = 0;
  bool out_from_kill = false;  // out is empty because its group was killed
  std::vector<int> killed;     // candidates of a group killed in the cycle before
  std::vector<int> freed_q;    // counts that reached zero in the cycle before
  int occ_live[NB][NT];  // registered a cycle before
  int short_q = 0;       // shortfall of the pick, registered a cycle before
  int cap_q = 0;         // group capacity, registered a cycle before
  int gate_q = 0;        // capacity after one more full offer, registered
  int spare_q[NB] = {};  // the same per bank
  bool gate_offer_cut_q = false;  // the RN1 group's share of the offer lowered it
  bool gate_kill_q = false;       // a kill in RN2 raised it
  bool gate_unused_q = false;     // candidates left unused by the pending group raised it
  bool offer_bank_q[NB] = {};  // banks of the offer in the cycle before
  bool cap_waking_q = false;  // a waking bank added to it
  bool kill_cap_q = false;    // a kill in RN2 raised it
  bool cap_offer_cut_q = false;  // the RN1 group's share of the offer lowered it
  bool err_under = false;
  bool err_wfree = false;

  void reset() {
    for (int t = 0; t < TS; t++) {
      cnt[t] = 0;
      pend_inc[t] = 0;
      pend_dec[t] = 0;
      written[t] = false;
    }
    held.clear();
    out.clear();
    last.clear();
    killed.clear();
    freed_q.clear();
    held_tid = 0;
    out_tid = 0;
    out_from_kill = false;
    for (int b = 0; b < NB; b++)
      for (int h = 0; h < NT; h++) occ_live[b][h] = 0;
    short_q = 0;
    cap_q = 0;
    gate_q = 0;
    for (int b = 0; b < NB; b++) spare_q[b] = 0;
    gate_offer_cut_q = false;
    gate_kill_q = false;
    gate_unused_q = false;
    for (int b = 0; b < NB; b++) offer_bank_q[b] = false;
    cap_waking_q = false;
    kill_cap_q = false;
    err_under = false;
    err_wfree = false;
  }

  int raw(int t) const { return cnt[t] + pend_inc[t] - pend_dec[t]; }
  int eff(int t) const {
    if (!is_reg(t)) return 0;
    int sum = raw(t);
    return sum < 0 ? 0 : (sum > COUNT_MAX ? COUNT_MAX : sum);
  }
  bool live(int t) const { return is_reg(t) && (cnt[t] != 0 || pend_inc[t] > 0); }
  // A taken offer is held in RN2 and on the output register. Candidates
  // that the group on the output register left unused are offered again
  // from the next cycle, while its events are pending. A group killed in RN2
  // allocates nothing, and its candidates are offered again from the cycle
  // after the kill.
  static bool has(const std::vector<int>& v, int t) { return std::find(v.begin(), v.end(), t) != v.end(); }
  bool killed_now(const Inputs& in) const { return !held.empty() && in.redir[held_tid]; }
  bool is_held(int t, bool now_killed) const {
    return (!now_killed && has(held, t)) || has(out, t);
  }
  std::vector<bool> held_banks() const {
    std::vector<bool> banks(NB, false);
    for (int t : held) banks[bank_of(t)] = true;
    for (int t : out) banks[bank_of(t)] = true;
    return banks;
  }
  bool offerable(int t, bool now_killed = false) const {
    return is_reg(t) && !live(t) && !is_held(t, now_killed);
  }
  int bank_free(int b, bool now_killed = false) const {
    int n = 0;
    for (int e = 0; e < BANK_REGS; e++)
      if (offerable(tag_of(b, e), now_killed)) n++;
    return n;
  }

  // The capacity figures count a register free when it is not live and not
  // held, as the offer does. A candidate is held from its group's RN2 cycle
  // until the group's events reach the allocator on the output register.
  bool counted_free(int t, bool now_killed) const { return is_reg(t) && !live(t) && !is_held(t, now_killed); }
  int cap_bank_free(int b, bool now_killed, bool keep_last = false) const {
    int n = 0;
    for (int e = 0; e < BANK_REGS; e++) {
      int t = tag_of(b, e);
      if (counted_free(t, now_killed) && !(keep_last && has(last, t))) n++;
    }
    return n;
  }

  // Free registers of powered and waking banks less what the RN1 group
  // takes of this offer (its first need candidates), at most two per bank.
  // The candidates of a group killed in RN2 count as free in the kill cycle.
  int capacity(const Inputs& in, bool now_killed, const std::vector<int>& cands) const {
    int cap = 0;
    size_t taken = std::min<size_t>(cands.size(), in.pick_valid ? in.need : 0);
    for (int b = 0; b < NB; b++) {
      if (!(in.on[b] || in.waking[b])) continue;
      int left = cap_bank_free(b, now_killed);
      for (size_t k = 0; k < taken; k++)
        if (bank_of(cands[k]) == b) left--;
      cap += std::min(left, 2);
    }
    return cap;
  }

  // What each bank keeps after the RN1 group's share of this offer and one
  // more full offer of two from every bank, between zero and two
  std::vector<int> spare(const Inputs& in, bool now_killed, const std::vector<int>& cands,
                         bool keep_last = false) const {
    std::vector<int> per_bank(NB, 0);
    size_t taken = std::min<size_t>(cands.size(), in.pick_valid ? in.need : 0);
    for (int b = 0; b < NB; b++) {
      if (!(in.on[b] || in.waking[b])) continue;
      int left = cap_bank_free(b, now_killed, keep_last);
      for (size_t k = 0; k < taken; k++)
        if (bank_of(cands[k]) == b) left--;
      per_bank[b] = std::min(std::max(left - 2, 0), 2);
    }
    return per_bank;
  }
  static int total(const std::vector<int>& v) {
    int n = 0;
    for (int x : v) n += x;
    return n;
  }

  // Banks of the expected offer, one entry per candidate
  // Coverage of the reserve order, set by offer_banks
  mutable bool own_reserve_before_empty = false;
  mutable bool full_at_reserve = false;

  std::vector<int> offer_banks(const Inputs& in) const {
    struct Rank {
      int cat, occ, bank;
    };
    std::vector<Rank> ranks;
    for (int b = 0; b < NB; b++) {
      int cat;
      if (in.on[b]) {
        bool self = occ_live[b][in.tid] > 0;
        bool other = false;
        for (int h = 0; h < NT; h++)
          if (h != in.tid && occ_live[b][h] > 0) other = true;
        cat = self ? 0 : (other ? 3 : 1);
      } else if (in.waking[b]) {
        cat = 2;
      } else {
        continue;
      }
      int occ = 0;
      for (int h = 0; h < NT; h++) occ += occ_live[b][h];
      ranks.push_back({cat, occ, b});
    }
    std::sort(ranks.begin(), ranks.end(), [](const Rank& x, const Rank& y) {
      if (x.cat != y.cat) return x.cat < y.cat;
      if (x.occ != y.occ) return x.occ > y.occ;
      return x.bank < y.bank;
    });
    // Within each step, registers beyond the last two free of every bank
    // first, then those last two, each pass most occupied bank first
    std::vector<int> seq;
    own_reserve_before_empty = false;
    full_at_reserve = false;
    if (!in.pick_valid) return seq;
    bool empty_open = false;
    bool all_two = true;
    bool some_drained = false;
    for (const Rank& r : ranks) {
      int free = bank_free(r.bank);
      if (r.cat == 1 && free > 0) empty_open = true;
      if (free < 2) all_two = false;
      if (r.cat == 0 && free <= 3) some_drained = true;
    }
    for (int cat = 0; cat < 4; cat++) {
      for (int pass = 0; pass < 2; pass++) {
        for (const Rank& r : ranks) {
          if (r.cat != cat) continue;
          int free = bank_free(r.bank);
          int beyond = std::min(std::max(free - 2, 0), 2);
          int n = pass == 0 ? beyond : std::min(free, 2) - beyond;
          for (int i = 0; i < n && (int)seq.size() < RW; i++) {
            seq.push_back(r.bank);
            if (cat == 0 && pass == 1 && empty_open) own_reserve_before_empty = true;
          }
        }
      }
    }
    full_at_reserve = all_two && some_drained && (int)seq.size() == RW;
    return seq;
  }

  // End of cycle
  void clock(const Inputs& in, const std::vector<int>& cands) {
    int short_now = in.pick_valid ? std::max(in.need - (int)offer_banks(in).size(), 0) : 0;
    bool kill = killed_now(in);
    int cap = capacity(in, kill, cands);
    std::vector<int> spares = spare(in, kill, cands);
    int gate = total(spares);
    kill_cap_q = kill && cap != capacity(in, false, cands);
    gate_kill_q = kill && gate != total(spare(in, false, cands));
    gate_offer_cut_q = gate != total(spare(in, kill, std::vector<int>()));
    gate_unused_q = gate != total(spare(in, kill, cands, true));
    cap_offer_cut_q = cap != capacity(in, kill, std::vector<int>());
    std::vector<int> freed;
    for (int t = 0; t < TS; t++)
      if (is_reg(t) && cnt[t] != 0 && eff(t) == 0) freed.push_back(t);
    bool cap_waking = false;
    for (int b = 0; b < NB; b++)
      if (!in.on[b] && in.waking[b] && bank_free(b) > 0) cap_waking = true;
    bool under = false;
    for (int t = 0; t < TS; t++)
      if (raw(t) < 0) under = true;
    bool wfree = false;
    for (int p = 0; p < WBP; p++)
      if (in.wb_v[p] && in.wb_tag[p] != ZERO_TAG && eff(in.wb_tag[p]) == 0) wfree = true;

    int live_now[NB][NT];
    for (int b = 0; b < NB; b++)
      for (int h = 0; h < NT; h++) live_now[b][h] = 0;
    for (int t = 0; t < TS; t++)
      if (live(t)) live_now[bank_of(t)][owner[t]]++;

    int next[TS];
    bool stored_zero[TS];
    for (int t = 0; t < TS; t++) next[t] = eff(t);
    for (int t = 0; t < TS; t++) {
      stored_zero[t] = cnt[t] == 0;
      cnt[t] = next[t];
      pend_inc[t] = 0;
      pend_dec[t] = 0;
    }
    for (int s = 0; s < RW; s++) {
      if (in.alloc_v[s]) pend_inc[in.alloc_tag[s]]++;
      if (in.share_v[s]) pend_inc[in.share_tag[s]]++;
    }
    for (int s = 0; s < RL; s++) {
      int drop = in.rl_commit[s] ? in.rl_prev[s] : in.rl_tag[s];
      if (in.rl_v[s] && in.rl_fp[s] == (IS_FP != 0) && drop != ZERO_TAG) pend_dec[drop]++;
    }
    // A register whose stored count is zero drops its written bit
    for (int t = 0; t < TS; t++)
      if (stored_zero[t]) written[t] = false;
    for (int p = 0; p < WBP; p++)
      if (in.wb_v[p] && is_reg(in.wb_tag[p])) written[in.wb_tag[p]] = true;
    for (int s = 0; s < RW; s++) {
      if (in.alloc_v[s]) {
        owner[in.alloc_tag[s]] = in.alloc_tid;
        written[in.alloc_tag[s]] = false;
      }
    }
    // RN2 uses at most the first need candidates, and only those are held
    last = out;
    out = kill ? std::vector<int>() : held;
    out_tid = held_tid;
    out_from_kill = kill && !held.empty();
    killed = kill ? held : std::vector<int>();
    freed_q = freed;
    held.clear();
    if (in.pick_valid && in.take) {
      held.assign(cands.begin(), cands.begin() + std::min<size_t>(cands.size(), in.need));
      held_tid = in.tid;
    }
    for (int b = 0; b < NB; b++)
      for (int h = 0; h < NT; h++) occ_live[b][h] = live_now[b][h];
    short_q = short_now;
    cap_q = cap;
    gate_q = gate;
    for (int b = 0; b < NB; b++) spare_q[b] = spares[b];
    for (int b = 0; b < NB; b++) offer_bank_q[b] = false;
    for (int t : cands) offer_bank_q[bank_of(t)] = true;
    cap_waking_q = cap_waking;
    err_under = under;
    err_wfree = wfree;
  }
};

// CASE SETTINGS
struct Knobs {
  int cycles = 3000;
  double p_pick = 0.85;
  double p_take = 0.85;
  double p_kill = 0.1;
  double p_kill_redir = 0.5;  // a dropped RN2 group is a redirect of its thread
  double p_redir = 0.02;      // redirect of a thread with no held group
  double p_share = 0.3;
  double p_rel = 0.5;
  double p_wb = 0.4;
  double p_bank = 0.0;  // per bank per cycle
  double p_reset = 0.0;
  double p_underflow = 0.0;
  double p_wfree = 0.0;
  double p_other_class = 0.15;
  double target_live = 0.5;
  bool full_need = false;
  bool hot = false;
  bool saturate = false;
  bool fill = false;
  bool one_thread = false;
  bool short_need = false;  // needs from one to the width, few banks on
  double p_wb_new = 0.0;    // result for a register allocated in this or the cycle before
};

static bool pick_case(const std::string& name, Knobs& k) {
  if (name == "random") {
    k.p_bank = 0.01;
  } else if (name == "fullrate") {
    k.p_pick = 1.0;
    k.p_take = 1.0;
    k.p_kill = 0.0;
    k.p_share = 0.05;
    k.p_rel = 1.0;
    k.p_wb = 1.0;
    k.full_need = true;
    k.target_live = 0.6;
  } else if (name == "collide") {
    k.hot = true;
    k.p_rel = 0.8;
    k.p_share = 0.8;
  } else if (name == "saturate") {
    k.saturate = true;
    k.p_share = 1.0;
  } else if (name == "underflow") {
    k.p_underflow = 0.05;
  } else if (name == "wfree") {
    k.p_wfree = 0.05;
  } else if (name == "held") {
    k.p_pick = 1.0;
    k.p_take = 1.0;
    k.p_kill = 0.3;
    k.p_share = 0.1;
    k.full_need = true;
    k.target_live = 0.75;
  } else if (name == "banks") {
    k.p_bank = 0.15;
    k.target_live = 0.4;
  } else if (name == "reset") {
    k.p_reset = 0.01;
    k.p_bank = 0.02;
  } else if (name == "reserve") {
    k.fill = true;
    k.one_thread = true;
    k.p_take = 1.0;
    k.p_kill = 0.0;
    k.p_share = 0.05;
    k.full_need = true;
    k.cycles = 4000;
  } else if (name == "capacity") {
    k.fill = true;
    k.p_bank = 0.1;
    k.p_take = 1.0;
    k.cycles = 2000;
  } else if (name == "kill") {
    k.fill = true;
    k.p_pick = 1.0;
    k.p_take = 1.0;
    k.p_kill = 0.3;
    k.p_kill_redir = 0.8;
    k.p_bank = 0.02;
    k.full_need = true;
    k.cycles = 3000;
  } else if (name == "short") {
    k.fill = true;
    k.short_need = true;
    k.p_bank = 0.08;
    k.p_take = 1.0;
    k.cycles = 2000;
  } else if (name == "spare") {
    k.fill = true;
    k.p_pick = 0.95;
    k.p_take = 0.9;
    k.p_kill = 0.25;
    k.p_kill_redir = 0.5;
    k.p_bank = 0.05;
    k.cycles = 3000;
  } else if (name == "written") {
    k.p_pick = 1.0;
    k.p_take = 1.0;
    k.p_kill = 0.2;
    k.p_kill_redir = 0.5;
    k.p_rel = 0.8;
    k.p_wb = 0.6;
    k.p_wb_new = 0.3;
    k.target_live = 0.5;
    k.cycles = 3000;
  } else if (name == "fill") {
    k.fill = true;
    k.p_take = 1.0;
    k.full_need = true;
    k.cycles = 2000;
  } else {
    return false;
  }
  return true;
}

// COVERAGE OF THE CASE
struct Stats {
  long allocs = 0, shares = 0, releases = 0, frees = 0, takes = 0, back_to_back = 0;
  long multi_release = 0, release_share = 0, alloc_release = 0, counts_at_max = 0;
  long underflows = 0, wfrees = 0, wakes = 0, waking_offers = 0, banks_off = 0;
  long resets = 0, picks_after_reset = 0, cap_short = 0, cap_waking = 0, cap_full = 0;
  long own_reserve = 0, full_at_reserve = 0, kills = 0, kill_cap = 0;
  long out_unused = 0, killed_reoffered = 0, free_then_offer = 0, out_bank_only = 0, unused_reoffered = 0;
  long cap_offer_cut = 0, gate_short = 0, gate_full = 0;
  long short_all = 0, short_part = 0, short_many = 0;
  long spare_seen[3] = {}, spare_waking = 0, gate_offer_cut = 0, gate_kill = 0, gate_unused = 0;
  long wb_with_alloc = 0, wb_after_alloc = 0, wb_two_after = 0, realloc_written = 0, squash_written = 0;
  long dead_redirects = 0, dead_on_held = 0;
};

// HARNESS
enum BankState { BANK_OFF, BANK_WAKING, BANK_ON };

struct Bench {
  Valp_alloc* dut;
  Model model;
  Knobs knobs;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  int errors = 0;
  BankState bank[NB];
  Stats stats;
  bool took_last = false;
  int hot_tags[3] = {-1, -1, -1};
  int sat_tag = -1;
  bool had_result[TS] = {};  // a result reached this incarnation of the register
  long alloc_cycle[TS] = {};  // cycle of the last allocation on the inputs

  Bench(Valp_alloc* d, const Knobs& k, uint64_t seed) : dut(d), knobs(k), rng(seed) {
    for (int b = 0; b < NB; b++) bank[b] = BANK_ON;
  }

  double uni() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }
  int below(int n) { return n <= 0 ? 0 : int(rng() % uint64_t(n)); }
  bool chance(double p) { return uni() < p; }

  void fail(const char* what, int a = 0, int b = 0, int c = 0) {
    errors++;
    if (errors <= 12)
      std::printf("  mismatch at cycle %llu: %s (%d %d %d)\n", (unsigned long long)cycle, what, a, b,
                  c);
  }

  // Drive every input of the cycle
  void apply(const Inputs& in) {
    dut->rn_pick_valid = in.pick_valid;
    dut->rn_pick_tid = in.tid;
    dut->rn_pick_need = in.need;
    dut->rn_pick_take = in.take;
    dut->rn_alloc_tid = in.alloc_tid;
    for (int s = 0; s < RW; s++) {
      bit_put(dut->rn_alloc_valid, s, in.alloc_v[s]);
      field_put(dut->rn_alloc_tag, s * TW, TW, in.alloc_tag[s]);
      bit_put(dut->rn_share_valid, s, in.share_v[s]);
      field_put(dut->rn_share_tag, s * TW, TW, in.share_tag[s]);
    }
    for (int s = 0; s < RL; s++) {
      bit_put(dut->rl_valid, s, in.rl_v[s]);
      bit_put(dut->rl_commit, s, in.rl_commit[s]);
      bit_put(dut->rl_fp, s, in.rl_fp[s]);
      field_put(dut->rl_tag, s * TW, TW, in.rl_tag[s]);
      field_put(dut->rl_prev_tag, s * TW, TW, in.rl_prev[s]);
    }
    // In a quarter of the cycles without an accepted result the buffer is
    // not ready and the valid bits carry noise, which must be ignored.
    uint64_t noise_state = cycle * 2 + 1;
    const uint64_t noise = redir_mix(noise_state);
    bool any_result = false;
    for (int p = 0; p < WBP; p++) any_result = any_result || in.wb_v[p];
    const bool ready = any_result || (noise % 4 != 0);
    dut->wb_ready = ready;
    for (int p = 0; p < WBP; p++) {
      bit_put(dut->wb_valid, p, ready ? in.wb_v[p] : ((noise >> (8 + p)) & 1));
      field_put(dut->wb_acc_tag, p * TW, TW, in.wb_tag[p]);
    }
    for (int b = 0; b < NB; b++) {
      bit_put(dut->pm_bank_on, b, in.on[b]);
      bit_put(dut->pm_bank_waking, b, in.waking[b]);
    }
    const RedirPorts redir = redir_encode(in.redir, NT, CFG_NUM_CKPTS, CFG_CKPT_W, 20, cycle * 2);
    dut->redir_valid = redir.valid;
    dut->redir_kind = redir.kind;
    dut->redir_ckpt = redir.ckpt;
    dut->ck_thread_live = redir.live;
    if (redir.dead) stats.dead_redirects++;
    if (!model.held.empty() && ((redir.dead >> model.held_tid) & 1)) stats.dead_on_held++;
  }

  void step_banks() {
    int on = 0;
    for (int b = 0; b < NB; b++) {
      if (chance(knobs.p_bank)) bank[b] = BankState(below(3));
      if (bank[b] == BANK_ON) on++;
    }
    if (on == 0) bank[below(NB)] = BANK_ON;
  }

  int random_live(const int* proj, int floor) {
    std::vector<int> pool;
    for (int t = 0; t < TS; t++)
      if (is_reg(t) && proj[t] > floor) pool.push_back(t);
    if (pool.empty()) return -1;
    return pool[below(pool.size())];
  }

  int random_counted() {
    std::vector<int> pool;
    for (int t = 0; t < TS; t++)
      if (is_reg(t) && model.eff(t) > 0) pool.push_back(t);
    if (pool.empty()) return -1;
    return pool[below(pool.size())];
  }

  int random_free() {
    std::vector<int> pool;
    for (int t = 0; t < TS; t++)
      if (is_reg(t) && model.eff(t) == 0 && model.pend_inc[t] == 0) pool.push_back(t);
    if (pool.empty()) return -1;
    return pool[below(pool.size())];
  }

  // A register allocated by this cycle's events, or by the pending ones
  int random_new(const Inputs& in, bool same_cycle) {
    std::vector<int> pool;
    for (int s = 0; s < RW; s++)
      if (same_cycle && in.alloc_v[s]) pool.push_back(in.alloc_tag[s]);
    if (!same_cycle)
      for (int t = 0; t < TS; t++)
        if (is_reg(t) && model.cnt[t] == 0 && model.pend_inc[t] > 0) pool.push_back(t);
    if (pool.empty()) return -1;
    return pool[below(pool.size())];
  }

  int random_tag() {
    int b = below(NB);
    return tag_of(b, below(1 << EW));
  }

  // Stimulus of one cycle, legal unless a case injects an error
  void generate(Inputs& in) {
    step_banks();
    for (int b = 0; b < NB; b++) {
      in.on[b] = bank[b] == BANK_ON;
      in.waking[b] = bank[b] == BANK_WAKING;
    }

    in.pick_valid = chance(knobs.p_pick);
    in.tid = knobs.one_thread ? 0 : below(NT);
    in.need = knobs.full_need ? RW : knobs.short_need ? 1 + below(RW) : below(RW + 1);

    // Count at the end of the next cycle, before this cycle's events
    int proj[TS];
    int live = 0;
    for (int t = 0; t < TS; t++) {
      proj[t] = model.eff(t);
      if (model.live(t)) live++;
    }
    double live_frac = double(live) / REGS;

    // A redirect of the RN2 group's thread kills it. Other redirects leave
    // the held groups alone, the one on the output register included.
    for (int t = 0; t < NT; t++)
      in.redir[t] = (model.held.empty() || t != model.held_tid) && chance(knobs.p_redir);
    if (!model.held.empty() && chance(knobs.p_kill * knobs.p_kill_redir)) in.redir[model.held_tid] = true;

    // Allocations of the group on the output register, from its held
    // candidates. Some groups use none of them (every move eliminated).
    in.alloc_tid = model.out_tid;
    bool used[RW] = {};
    bool dropped = !model.out.empty() && chance(knobs.p_kill * (1.0 - knobs.p_kill_redir));
    if (!model.out.empty() && !dropped) {
      int take = chance(0.7) ? (int)model.out.size() : below(model.out.size() + 1);
      std::vector<int> slots;
      for (int s = 0; s < RW; s++) slots.push_back(s);
      std::shuffle(slots.begin(), slots.end(), rng);
      slots.resize(take);
      std::sort(slots.begin(), slots.end());
      for (int i = 0; i < take; i++) {
        in.alloc_v[slots[i]] = true;
        in.alloc_tag[slots[i]] = model.out[i];
        if (had_result[model.out[i]]) stats.realloc_written++;
        had_result[model.out[i]] = false;
        used[slots[i]] = true;
        proj[model.out[i]] += 1;
      }
      if (take < (int)model.out.size()) stats.out_unused++;
    }
    for (int s = 0; s < RW; s++)
      if (!in.alloc_v[s]) in.alloc_tag[s] = random_tag();

    // Releases
    double p_rel = knobs.p_rel;
    if (knobs.fill) {
      p_rel = (cycle % 1000) < 600 ? 0.0 : 1.0;
    } else if (live_frac < knobs.target_live) {
      p_rel *= 0.4;
    }
    for (int s = 0; s < RL; s++) {
      in.rl_tag[s] = random_tag();
      in.rl_prev[s] = random_tag();
      in.rl_commit[s] = chance(0.5);
      in.rl_fp[s] = IS_FP != 0;
      if (!chance(p_rel)) continue;
      in.rl_v[s] = true;
      if (chance(knobs.p_other_class)) {
        in.rl_fp[s] = IS_FP == 0;
        continue;
      }
      int tag;
      if (chance(0.03)) {
        tag = ZERO_TAG;
      } else if (chance(knobs.p_underflow)) {
        tag = random_free();
        if (tag < 0) tag = random_tag();
      } else if (knobs.hot && hot_tags[s % 3] >= 0 && proj[hot_tags[s % 3]] > 0 && chance(0.6)) {
        tag = hot_tags[s % 3];
      } else if (knobs.saturate && sat_tag >= 0 && proj[sat_tag] > 0) {
        // Drain the hot tag only once it has sat at the limit
        if (model.eff(sat_tag) == COUNT_MAX && chance(0.3)) {
          tag = sat_tag;
        } else {
          tag = random_live(proj, 0);
          if (tag == sat_tag) tag = -1;
        }
      } else {
        tag = random_live(proj, 0);
      }
      if (tag < 0) {
        in.rl_v[s] = false;
        continue;
      }
      if (tag != ZERO_TAG) proj[tag] -= 1;
      if (!in.rl_commit[s] && tag != ZERO_TAG && model.written[tag]) stats.squash_written++;
      if (in.rl_commit[s]) {
        in.rl_prev[s] = tag;
      } else {
        in.rl_tag[s] = tag;
      }
    }

    // Shares onto live registers
    if (knobs.saturate && (sat_tag < 0 || proj[sat_tag] <= 0)) sat_tag = random_live(proj, 0);
    if (knobs.hot) {
      for (int h = 0; h < 3; h++)
        if (hot_tags[h] < 0 || proj[hot_tags[h]] <= 0 || chance(0.02)) hot_tags[h] = random_live(proj, 0);
    }
    for (int s = 0; s < RW; s++) {
      in.share_tag[s] = random_tag();
      if (used[s] || !chance(knobs.p_share)) continue;
      int tag;
      if (knobs.saturate && sat_tag >= 0 && chance(0.8)) {
        tag = sat_tag;
      } else if (knobs.hot && hot_tags[s % 3] >= 0 && chance(0.7)) {
        tag = hot_tags[s % 3];
      } else {
        tag = random_live(proj, 0);
      }
      if (tag < 0 || proj[tag] <= 0 || proj[tag] >= COUNT_MAX) continue;
      in.share_v[s] = true;
      in.share_tag[s] = tag;
      proj[tag] += 1;
    }

    // Results on the writeback bus
    for (int p = 0; p < WBP; p++) {
      in.wb_tag[p] = random_tag();
      if (!chance(knobs.p_wb)) continue;
      int tag;
      if (chance(knobs.p_wb_new)) {
        // This cycle's allocations are for free registers, which is an error
        // of the issue side, so those stay rare
        tag = random_new(in, chance(0.15));
      } else if (chance(knobs.p_wfree)) {
        tag = random_free();
      } else if (chance(0.02)) {
        tag = ZERO_TAG;
      } else {
        tag = random_counted();
      }
      if (tag < 0) continue;
      in.wb_v[p] = true;
      in.wb_tag[p] = tag;
    }
  }

  // Compare every output with the model
  std::vector<int> check(const Inputs& in) {
    std::vector<int> cands;
    std::vector<int> seq = model.offer_banks(in);
    int count = 0;
    bool therm = true;
    for (int k = 0; k < RW; k++) {
      bool v = bit_get(dut->al_cand_valid, k);
      if (v) {
        if (k != count) therm = false;
        count++;
      }
    }
    if (!therm) fail("candidates not thermometer");
    if (count != (int)seq.size()) fail("candidate count", count, (int)seq.size());
    for (int k = 0; k < count && k < RW; k++) {
      int tag = (int)field_get(dut->al_cand_tag, k * TW, TW);
      if (!model.offerable(tag)) fail("candidate not free", k, tag, model.eff(tag));
      if (k < (int)seq.size() && bank_of(tag) != seq[k]) fail("candidate bank order", k, bank_of(tag), seq[k]);
      if (std::find(cands.begin(), cands.end(), tag) != cands.end()) fail("candidate twice", k, tag);
      cands.push_back(tag);
    }

    // Banks of the offer in the cycle before
    for (int b = 0; b < NB; b++) {
      bool exp = model.offer_bank_q[b];
      if (bit_get(dut->al_offer_bank, b) != exp) fail("offer bank", b, bit_get(dut->al_offer_bank, b), exp);
    }
    // Shortfall of the pick in the cycle before
    int short_got = (int)dut->al_short;
    if (short_got != model.short_q) fail("shortfall", short_got, model.short_q);

    int cap = (int)dut->al_group_cap;
    if (cap != model.cap_q) fail("group capacity", cap, model.cap_q);
    int gate = (int)dut->al_gate_cap;
    if (gate != model.gate_q) fail("gating capacity", gate, model.gate_q);
    for (int b = 0; b < NB; b++) {
      int got = (int)field_get(dut->al_bank_spare, 2 * b, 2);
      if (got != model.spare_q[b]) fail("bank spare", b, got, model.spare_q[b]);
      stats.spare_seen[model.spare_q[b]]++;
      if (model.spare_q[b] > 0 && !in.on[b] && in.waking[b]) stats.spare_waking++;
    }
    std::vector<bool> held_banks = model.held_banks();
    for (int b = 0; b < NB; b++) {
      if (bit_get(dut->al_held_bank, b) != held_banks[b]) fail("held bank", b, bit_get(dut->al_held_bank, b));
      bool in_held = false;
      for (int t : model.held)
        if (bank_of(t) == b) in_held = true;
      if (held_banks[b] && !in_held && std::find(seq.begin(), seq.end(), b) == seq.end()) {
        stats.out_bank_only++;
        break;
      }
    }
    stats.cap_offer_cut += model.cap_offer_cut_q;
    stats.gate_offer_cut += model.gate_offer_cut_q;
    stats.gate_kill += model.gate_kill_q;
    stats.gate_unused += model.gate_unused_q;
    stats.gate_short += model.gate_q < RW;
    stats.gate_full += model.gate_q >= RW;
    stats.cap_short += model.cap_q < RW;
    stats.cap_full += model.cap_q >= RW;
    stats.cap_waking += model.cap_waking_q;
    stats.kill_cap += model.kill_cap_q;
    stats.kills += model.killed_now(in);
    stats.own_reserve += model.own_reserve_before_empty;
    stats.full_at_reserve += model.full_at_reserve;

    // Free broadcast
    std::vector<int> freed;
    for (int s = 0; s < RL; s++) {
      if (!bit_get(dut->al_free_valid, s)) continue;
      int tag = (int)field_get(dut->al_free_tag, s * TW, TW);
      if (std::find(freed.begin(), freed.end(), tag) != freed.end()) fail("free twice", tag);
      freed.push_back(tag);
    }
    for (int t = 0; t < TS; t++) {
      bool exp = Model::has(model.freed_q, t);
      bool got = std::find(freed.begin(), freed.end(), t) != freed.end();
      if (exp != got) fail("free broadcast", t, got, exp);
    }

    // Stored counts
    for (int t = 0; t < TS; t++) {
      int got = (int)field_get(dut->al_count, t * CW, CW);
      int exp = is_reg(t) ? model.cnt[t] : 0;
      if (got != exp) fail("stored count", t, got, exp);
    }

    // Written bits and occupancy
    for (int t = 0; t < TS; t++)
      if (bit_get(dut->al_written, t) != model.written[t]) fail("written bit", t, bit_get(dut->al_written, t));
    for (int b = 0; b < NB; b++) {
      int await = 0;
      int live[NT] = {};
      for (int e = 0; e < BANK_REGS; e++) {
        int t = tag_of(b, e);
        if (!model.live(t)) continue;
        live[model.owner[t]]++;
        if (!model.written[t]) await++;
      }
      for (int h = 0; h < NT; h++) {
        int got = (int)field_get(dut->al_bank_live, (b * NT + h) * OW, OW);
        if (got != live[h]) fail("bank live", b, got, live[h]);
      }
      int got = (int)field_get(dut->al_bank_awaiting, b * OW, OW);
      if (got != await) fail("bank awaiting", b, got, await);
    }

    // Coverage
    for (int tag : cands) {
      if (!in.on[bank_of(tag)]) stats.waking_offers++;
      if (Model::has(model.freed_q, tag)) stats.free_then_offer++;
      if (Model::has(model.killed, tag)) stats.killed_reoffered++;
      if (Model::has(model.last, tag) && !model.live(tag)) stats.unused_reoffered++;
    }
    for (int b = 0; b < NB; b++)
      if (!in.on[b]) {
        stats.banks_off++;
        break;
      }
    for (int t = 0; t < TS; t++)
      if (is_reg(t) && model.cnt[t] == COUNT_MAX) stats.counts_at_max++;
    stats.frees += freed.size();
    int short_exp = in.pick_valid ? std::max(in.need - (int)seq.size(), 0) : 0;
    stats.wakes += short_exp > 0;
    if (short_exp > 0 && short_exp >= in.need) stats.short_all++;
    if (short_exp > 0 && short_exp < in.need) stats.short_part++;
    if (short_exp > 1) stats.short_many++;
    stats.underflows += dut->al_err_underflow;
    stats.wfrees += dut->al_err_wfree;

    if (bool(dut->al_err_underflow) != model.err_under) fail("underflow error", dut->al_err_underflow);
    if (bool(dut->al_err_wfree) != model.err_wfree) fail("write-to-free error", dut->al_err_wfree);
    return cands;
  }

  void count_events(const Inputs& in, const std::vector<int>& cands) {
    int dec[TS] = {};
    int inc[TS] = {};
    bool any_alloc = false;
    for (int s = 0; s < RW; s++) {
      if (in.alloc_v[s]) {
        stats.allocs++;
        any_alloc = true;
        inc[in.alloc_tag[s]]++;
      }
      if (in.share_v[s]) {
        stats.shares++;
        inc[in.share_tag[s]]++;
      }
    }
    for (int s = 0; s < RL; s++) {
      int drop = in.rl_commit[s] ? in.rl_prev[s] : in.rl_tag[s];
      if (in.rl_v[s] && in.rl_fp[s] == (IS_FP != 0) && drop != ZERO_TAG) {
        stats.releases++;
        dec[drop]++;
      }
    }
    bool release_other = false;
    for (int t = 0; t < TS; t++) {
      if (dec[t] > 1) stats.multi_release++;
      if (dec[t] > 0 && inc[t] > 0) stats.release_share++;
      if (dec[t] > 0 && inc[t] == 0) release_other = true;
    }
    if (any_alloc && release_other) stats.alloc_release++;
    for (int p = 0; p < WBP; p++) {
      if (!in.wb_v[p] || !is_reg(in.wb_tag[p])) continue;
      int t = in.wb_tag[p];
      bool same = false;
      for (int s = 0; s < RW; s++)
        if (in.alloc_v[s] && in.alloc_tag[s] == t) same = true;
      if (same) {
        stats.wb_with_alloc++;
        continue;
      }
      if (alloc_cycle[t] == (long)cycle - 1) stats.wb_after_alloc++;
      if (alloc_cycle[t] == (long)cycle - 2) stats.wb_two_after++;
      had_result[t] = true;
    }
    for (int s = 0; s < RW; s++)
      if (in.alloc_v[s]) alloc_cycle[in.alloc_tag[s]] = (long)cycle;
    bool take = in.pick_valid && in.take && !cands.empty();
    if (take) stats.takes++;
    if (take && took_last) stats.back_to_back++;
    took_last = take;
  }

  // A case that never reached its events has not tested them
  void require(const char* what, long got, long floor) {
    if (got < floor) {
      std::printf("  coverage: %s %ld, below %ld\n", what, got, floor);
      errors++;
    }
  }

  void coverage(const std::string& name) {
    const Stats& c = stats;
    std::printf("  allocs %ld shares %ld releases %ld frees %ld takes %ld back-to-back %ld\n", c.allocs,
                c.shares, c.releases, c.frees, c.takes, c.back_to_back);
    std::printf("  multi-release %ld release+share %ld alloc+release %ld counts-at-max %ld\n",
                c.multi_release, c.release_share, c.alloc_release, c.counts_at_max);
    std::printf("  underflows %ld wfrees %ld wakes %ld waking-offers %ld banks-off %ld resets %ld picks-after-reset %ld\n",
                c.underflows, c.wfrees, c.wakes, c.waking_offers, c.banks_off, c.resets, c.picks_after_reset);
    std::printf("  capacity below the width %ld at the width or more %ld with a waking bank %ld\n", c.cap_short,
                c.cap_full, c.cap_waking);
    std::printf("  own reserve before an empty bank %ld full group at the reserve %ld\n", c.own_reserve,
                c.full_at_reserve);
    std::printf("  held groups killed %ld capacity raised by a kill %ld\n", c.kills, c.kill_cap);
    std::printf("  held candidates left unused %ld offered while the events are pending %ld, killed candidates "
                "offered next cycle %ld\n",
                c.out_unused, c.unused_reoffered, c.killed_reoffered);
    std::printf("  freed tags offered with the free %ld banks held by the output stage only %ld\n",
                c.free_then_offer, c.out_bank_only);
    std::printf("  capacity lowered by the offer %ld gating capacity below the width %ld at the width or more %ld\n",
                c.cap_offer_cut, c.gate_short, c.gate_full);
    std::printf("  shortfall of part of the need %ld of all of it %ld of two or more %ld\n", c.short_part,
                c.short_all, c.short_many);
    std::printf("  bank spare 0 %ld 1 %ld 2 %ld, from a waking bank %ld, spare lowered by the offer %ld raised by a kill %ld "
                "raised by unused candidates %ld\n",
                c.spare_seen[0], c.spare_seen[1], c.spare_seen[2], c.spare_waking, c.gate_offer_cut, c.gate_kill,
                c.gate_unused);
    std::printf("  results with their allocation %ld one cycle after %ld two cycles after %ld, reallocated after a "
                "result %ld, squash releases of written registers %ld\n",
                c.wb_with_alloc, c.wb_after_alloc, c.wb_two_after, c.realloc_written, c.squash_written);
    std::printf("  ignored redirects %ld, of the held group's thread %ld\n", c.dead_redirects, c.dead_on_held);
    long cyc = knobs.cycles;
    require("allocations", c.allocs, cyc * RW / 16);
    require("frees", c.frees, cyc / 4);
    require("takes", c.takes, cyc / 10);
    if (name == "fullrate") {
      require("allocations at full rate", c.allocs, cyc * RW / 2);
      require("releases at full rate", c.releases, cyc * RL / 2);
      require("back-to-back takes", c.back_to_back, cyc / 2);
    }
    if (name == "collide") {
      require("several releases of one tag", c.multi_release, 50);
      require("release and share of one tag", c.release_share, 50);
      require("allocation with other releases", c.alloc_release, 50);
    }
    if (name == "saturate") require("stored counts at the limit", c.counts_at_max, 50);
    if (name == "underflow") require("underflow errors", c.underflows, 5);
    if (name == "wfree") require("write-to-free errors", c.wfrees, 5);
    if (name == "held") {
      require("back-to-back takes", c.back_to_back, cyc / 4);
      require("held candidates left unused", c.out_unused, 50);
      require("unused candidates offered while their events are pending", c.unused_reoffered, 20);
      require("banks held by the output stage only", c.out_bank_only, 20);
    }
    if (name == "fullrate") require("freed tags offered with the free", c.free_then_offer, 50);
    if (name == "banks") {
      require("offers from waking banks", c.waking_offers, 50);
      require("cycles with a bank off", c.banks_off, cyc / 4);
    }
    if (name == "reset") {
      require("resets", c.resets, 3);
      require("picks right after reset", c.picks_after_reset, 3);
    }
    if (name == "reserve") {
      require("own reserve offered before an empty bank", c.own_reserve, 5);
      require("full groups with every bank at two or more", c.full_at_reserve, 20);
    }
    if (name == "capacity") {
      require("cycles with capacity below the width", c.cap_short, 20);
      require("cycles with capacity at the width or more", c.cap_full, 20);
      require("cycles with a waking bank in the capacity", c.cap_waking, 20);
      require("cycles with capacity lowered by the offer", c.cap_offer_cut, 50);
      require("cycles with gating capacity below the width", c.gate_short, 20);
      require("cycles with gating capacity at the width or more", c.gate_full, 20);
    }
    if (name == "kill") {
      require("held groups killed in RN2", c.kills, cyc / 30);
      require("ignored redirects of the held group's thread", c.dead_on_held, 20);
      require("capacity raised by a kill in RN2", c.kill_cap, 20);
      require("killed candidates offered in the next cycle", c.killed_reoffered, 20);
    }
    if (name == "short") {
      require("shortfalls of part of the need", c.short_part, 20);
      require("shortfalls of the whole need", c.short_all, 5);
      require("shortfalls of two or more", c.short_many, 20);
    }
    if (name == "spare") {
      require("banks with a spare of 0", c.spare_seen[0], 20);
      require("banks with a spare of 1", c.spare_seen[1], 20);
      require("banks with a spare of 2", c.spare_seen[2], 20);
      require("waking banks with a spare", c.spare_waking, 20);
      require("cycles with the spare capacity lowered by the offer", c.gate_offer_cut, 50);
      require("cycles with the spare capacity raised by a kill in RN2", c.gate_kill, 10);
      require("cycles with the spare capacity raised by unused candidates", c.gate_unused, 10);
    }
    if (name == "written") {
      require("results in their allocation's cycle", c.wb_with_alloc, 10);
      require("results one cycle after the allocation", c.wb_after_alloc, 50);
      require("results two cycles after the allocation", c.wb_two_after, 20);
      require("reallocations of registers written before their free", c.realloc_written, 50);
      require("squash releases of written registers", c.squash_written, 50);
      require("held groups killed in RN2", c.kills, cyc / 30);
    }
    if (name == "fill") {
      require("shortfalls", c.wakes, 20);
      require("cycles with capacity below the width", c.cap_short, 20);
    }
  }

  void tick() {
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
    cycle++;
  }

  void idle_inputs() {
    Inputs in;
    for (int b = 0; b < NB; b++) {
      in.on[b] = bank[b] == BANK_ON;
      in.waking[b] = bank[b] == BANK_WAKING;
    }
    apply(in);
  }

  int run() {
    for (int t = 0; t < TS; t++) model.owner[t] = 0;
    // Reset from a random start state
    dut->clk = 0;
    dut->rst_n = 0;
    idle_inputs();
    dut->eval();
    for (int i = 0; i < 3; i++) tick();
    dut->rst_n = 1;
    model.reset();
    bool first_after_reset = true;
    int reset_left = 0;

    while (cycle < (uint64_t)knobs.cycles && !Verilated::gotFinish()) {
      if (reset_left == 0 && chance(knobs.p_reset)) reset_left = 1 + below(3);
      if (reset_left > 0) {
        // Reset in the middle of traffic, inputs left as they were
        dut->rst_n = 0;
        dut->eval();
        tick();
        model.reset();
        took_last = false;
        if (reset_left == 1) stats.resets++;
        reset_left--;
        if (reset_left == 0) {
          dut->rst_n = 1;
          first_after_reset = true;
        }
        continue;
      }

      Inputs in;
      generate(in);
      bool after_reset = first_after_reset;
      if (first_after_reset) {
        in.pick_valid = true;
        first_after_reset = false;
      }
      apply(in);
      dut->eval();
      int offered = 0;
      for (int k = 0; k < RW; k++) offered += bit_get(dut->al_cand_valid, k);
      in.take = in.pick_valid && offered >= in.need && chance(knobs.p_take);
      dut->rn_pick_take = in.take;
      dut->eval();
      if (after_reset && offered > 0) stats.picks_after_reset++;

      std::vector<int> cands = check(in);
      count_events(in, cands);
      model.clock(in, cands);
      tick();
    }
    if (Verilated::gotFinish() && cycle < (uint64_t)knobs.cycles) {
      std::printf("  simulation stopped at cycle %llu (assertion)\n", (unsigned long long)cycle);
      errors++;
    }
    return errors;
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
  Valp_alloc* dut = new Valp_alloc{ctx};
  Bench bench(dut, knobs, seed * 7919 + (IS_FP ? 1 : 0));
  int errors = bench.run();
  bench.coverage(name);
  errors = bench.errors;
  dut->final();
  std::printf("%s seed %llu: %llu cycles, %d mismatches\n", name.c_str(), (unsigned long long)seed,
              (unsigned long long)bench.cycle, errors);
  delete dut;
  delete ctx;
  return errors == 0 ? 0 : 1;
}
