#include "alp_retclose.h"

#include <algorithm>
#include <cstdio>

#include "alp_regmap.h"

AlpRetClose::AlpRetClose(AlpEnv& env, const AlpCfg& cfg, const Options& o, uint64_t seed)
    : env_(env), cfg_(cfg), rng_(seed * 4099 + 17) {
  chain_aim_ = o.num("ret-chain-aim", 0) != 0;
  aim_on_ = o.num("ret-close-aim", 0) != 0 || chain_aim_;
  limit_ = env_.power().knobs().wake_stall_limit;
  trace_ = o.num("ret-close-trace", 0) != 0;
  window_ = static_cast<int>(o.num("ret-close-window", window_));
}

bool AlpRetClose::wanted(const Options& o) {
  return o.num("ret-close-aim", 0) != 0 || o.num("ret-chain-aim", 0) != 0 || o.num("ret-close-check", 0) != 0;
}

void AlpRetClose::hook() {
  auto before_cycle = env_.on_cycle;
  env_.on_cycle = [this, before_cycle](AlpEnv& e) {
    if (before_cycle) before_cycle(e);
    if (aim_on_) aim(e);
  };
  auto before_sample = env_.on_sample;
  env_.on_sample = [this, before_sample](AlpEnv& e) {
    if (before_sample) before_sample(e);
    sample(e);
  };
}

// MONITOR
const AlpRetClose::Cycle* AlpRetClose::history(long cycle) const {
  if (hist_.empty() || cycle < hist_.front().cycle || cycle > hist_.back().cycle) return nullptr;
  const Cycle& c = hist_[static_cast<size_t>(cycle - hist_.front().cycle)];
  return c.cycle == cycle ? &c : nullptr;
}

bool AlpRetClose::closing(int cls, int bank, long cycle, const Entry** which) const {
  for (const Entry& n : entries_)
    if (n.cls == cls && n.bank == bank && cycle > n.decided && cycle <= n.decided + 4) {
      if (which) *which = &n;
      return true;
    }
  return false;
}

bool AlpRetClose::add_entry(int cls, int bank, long decided, const char* how) {
  for (Entry& n : entries_)
    if (n.cls == cls && n.bank == bank && n.decided == decided) return false;
  Entry n;
  n.cls = cls;
  n.bank = bank;
  n.decided = decided;
  entries_.push_back(n);
  hit(cls ? "entries_fp" : "entries_int");
  hit(std::string("entry_from_") + how);
  if (trace_)
    std::printf("RETCLOSE %ld entry of %s bank %d decided in %ld (%s)\n", env_.cycle_, cls ? "FP" : "integer", bank,
                decided, how);
  return true;
}

// A retention entry decided in X raises iso in X+4 and ret in X+5 with the switch enable high. An entry that a
// shortfall wake abandons in X+4 lowers iso again with no ret, and one abandoned earlier never raises it. A gating
// bank taken back with its switch enable high looks the same, but it was empty when its gating was decided.
void AlpRetClose::track_entries(AlpEnv& e) {
  const AlpPower& pw = e.power();
  const long now = e.cycle_;
  for (int c = 0; c < 2; c++) {
    const uint64_t iso = pw.iso(c);
    const uint64_t ret = pw.ret(c);
    const uint64_t en = pw.en(c);
    iso_rise_[c].resize(cfg_.num_banks, -1);
    for (int b = 0; b < cfg_.num_banks; b++) {
      if ((iso >> b & 1) && !(iso_before_[c] >> b & 1) && (en >> b & 1)) iso_rise_[c][b] = now;
      if (!(en >> b & 1)) iso_rise_[c][b] = -1;
      if ((ret >> b & 1) && (en >> b & 1) && !(ret_before_[c] >> b & 1)) {
        const long decided = now - 5;
        if (!(iso_before_[c] >> b & 1) || (iso_before2_[c] >> b & 1)) hit("entry_other_timing");
        add_entry(c, b, decided, "ret");
        for (Entry& n : entries_)
          if (n.cls == c && n.bank == b && n.decided == decided) n.retained = true;
        iso_rise_[c][b] = -1;
      }
      if (!(iso >> b & 1) && (iso_before_[c] >> b & 1) && (en >> b & 1) && iso_rise_[c][b] >= 0) {
        const long decided = iso_rise_[c][b] - 4;
        const Cycle* h = history(decided - 1);
        int free_regs = 0;
        if (h)
          for (int r = 0; r < cfg_.bank_regs[c]; r++) free_regs += h->free_tags[c][(b << cfg_.entry_w) | r];
        if (h && free_regs < cfg_.bank_regs[c]) {
          add_entry(c, b, decided, "iso_without_ret");
          hit("abandoned_after_iso");
        }
        iso_rise_[c][b] = -1;
      }
    }
    iso_before2_[c] = iso_before_[c];
    iso_before_[c] = iso;
    ret_before_[c] = ret;
  }
  for (const Entry& n : entries_)
    if (n.decided == now - 6 && !n.retained) hit("entry_not_retained");
  while (!entries_.empty() && entries_.front().decided < now - 600) entries_.erase(entries_.begin());
}

// A bank state read whose setup phase falls in a closing cycle X+1 to X+3 reads retained (code 4) while the ports
// still show the bank on. The decision was in the three cycles before the setup phase, and not before the cycle
// after the aim raised the stall input, which the manager registers.
void AlpRetClose::read_state(AlpEnv& e) {
  AlpEnv::ApbOp r;
  r.addr = kBankStateInt;
  r.done = [this](uint32_t data, bool) {
    const long setup = env_.cycle_ - 1;
    env_.power().check_state(setup, 0, data);
    hit("state_reads");
    for (int b = 0; b < cfg_.num_banks; b++) {
      if ((data >> (3 * b) & 7) != 4 || env_.power().offered_at(setup, 0, b) != 1) continue;
      long first = setup - 3;
      if (lm_rise_ >= 0) first = std::max(first, lm_rise_ + 1);
      const long last = setup - 1;
      hit(first == last ? "closing_read" : "closing_read_inexact");
      add_entry(0, b, last, "state_read");
    }
  };
  e.apb(r);
}

void AlpRetClose::track_groups(AlpEnv& e) {
  const long now = e.cycle_;
  for (Group& g : groups_) {
    if (g.shown >= 0 || g.killed) continue;
    bool present = false;
    for (auto& a : e.threads_[g.tid].accepted) present |= a.accept_cycle == g.accept;
    if (present) continue;
    for (auto& p : g.slots)
      if (p && p->d.dst.valid && p->dst_tag < 0) g.killed = true;
    if (g.killed) {
      g.shown = now;
      continue;
    }
    g.shown = now;
    for (auto& p : g.slots)
      if (p && p->d.dst.valid && !p->elim && cfg_.tag_in_range(p->d.dst.fp, p->dst_tag))
        g.tags.push_back({p->d.dst.fp, p->dst_tag});
  }
  for (int t = 0; t < 2; t++)
    for (auto& a : e.threads_[t].accepted) {
      if (a.accept_cycle != now) continue;
      Group g;
      g.tid = t;
      g.accept = now;
      g.slots = a.slots;
      for (auto& p : a.slots)
        if (p && p->d.dst.valid && !(p->d.zero && e.model_.zero_en)) g.want[p->d.dst.fp]++;
      groups_.push_back(g);
    }
}

// The wait of a group in the first rename stage, judged as the wake stall rule of the test plan does, except that the
// banks of a retention entry are not offered from the cycle after the decision. Only runs that hold such a cycle are
// judged here; the others are left to the wake stall check of every test.
void AlpRetClose::judge(const Group& g) {
  if (g.killed || (!g.want[0] && !g.want[1])) return;
  long run = 0;
  long run_start = -1;
  bool run_closing = false;
  bool run_one = true;
  bool run_chain = false;
  const Entry* run_entry = nullptr;
  long best = 0;
  long best_start = -1;
  bool best_one = true;
  const Entry* best_entry = nullptr;
  long worst_one = 0;
  long worst_one_start = -1;
  const Entry* worst_one_entry = nullptr;
  long first_short_after_entry = -1;
  bool closing_short = false;
  long chain_wait = 0;
  long chain_wait_one = 0;
  long chain_start = -1;
  int chain_banks_max = 0;
  int chain_cls = 0;
  bool chain_full = false;
  auto close_run = [&]() {
    if (run_closing && run > best) {
      best = run;
      best_start = run_start;
      best_entry = run_entry;
      best_one = run_one;
    }
    if (run_closing && run_one && run > worst_one) {
      worst_one = run;
      worst_one_start = run_start;
      worst_one_entry = run_entry;
    }
    if (run_chain && run > chain_wait) {
      chain_wait = run;
      chain_start = run_start;
    }
    if (run_chain && run_one) chain_wait_one = std::max(chain_wait_one, run);
    run = 0;
    run_start = -1;
    run_closing = false;
    run_one = true;
    run_chain = false;
    run_entry = nullptr;
  };
  for (long tau = g.accept + 1; tau <= g.shown - 3; tau++) {
    const Cycle* h = history(tau);
    bool blamed = false;
    bool held = false;
    bool via_closing = false;
    bool one_decision = true;
    int chain = 0;
    bool full_now = false;
    const Entry* entry = nullptr;
    bool known = h && h->cover;
    if (known) {
      for (int c = 0; c < 2 && known; c++) {
        if (!g.want[c]) continue;
        std::vector<int> taken(cfg_.num_banks, 0);
        for (const Group& a : groups_) {
          if (a.accept >= g.accept || a.accept >= tau) continue;
          if (a.shown >= 0 && a.shown <= tau) continue;
          if (a.killed) {
            known = false;
            break;
          }
          for (auto& t : a.tags)
            if (t.first == c && h->free_tags[c][t.second]) taken[cfg_.bank_of(t.second)]++;
        }
        if (!known) break;
        int total = 0;
        int capacity = 0;
        int two_or_more = 0;
        int reach = 0;
        int one = 0;
        int full = 0;
        bool usable = false;
        const Entry* which = nullptr;
        for (int b = 0; b < cfg_.num_banks; b++) {
          int n = -taken[b];
          for (int r = 0; r < cfg_.bank_regs[c]; r++) n += h->free_tags[c][(b << cfg_.entry_w) | r];
          n = std::max(n, 0);
          total += n;
          const Entry* w = nullptr;
          const bool in_entry = closing(c, b, tau, &w);
          if (h->offered[c][b] && !in_entry) {
            capacity += std::min(n, 2);
            continue;
          }
          one += n == 1;
          full += n == 0;
          if (n > 0) {
            usable = true;
            two_or_more += n >= 2;
            reach += std::min(n, 2);
            // a bank that the ports still show as offered is held back only by its entry
            if (in_entry && (!which || h->offered[c][b])) which = w;
          }
        }
        if (total < g.want[c]) {
          known = false;
          break;
        }
        const bool short_now = capacity < g.want[c];
        if (short_now && usable) {
          blamed = true;
          // Banks not offered rank gating, gated, then retained or closing with two free registers, and those with
          // one come back together after them, so one decision brings back every bank that the shortfall reaches.
          // A full bank takes no rank and adds nothing.
          if (capacity + reach < g.want[c]) one_decision = false;
          if (two_or_more < (g.want[c] - capacity + 1) / 2 && one >= 1 && one > chain) {
            chain = one;
            chain_cls = c;
            full_now = full > 0;
          }
          if (which) {
            via_closing = true;
            entry = which;
          }
        }
        if (short_now && !usable) held = true;
      }
    }
    if (!known || !blamed || held) {
      close_run();
      continue;
    }
    if (run == 0) {
      run_start = tau;
      run_one = one_decision;
    }
    run++;
    if (chain) {
      run_chain = true;
      chain_banks_max = std::max(chain_banks_max, chain);
      chain_full = chain_full || full_now;
    }
    if (via_closing) {
      closing_short = true;
      if (!run_entry) run_entry = entry;
      run_closing = true;
      if (first_short_after_entry < 0 && run_start == tau) first_short_after_entry = tau - entry->decided;
    }
  }
  close_run();

  // A shortfall that reaches the retained and closing banks with one free register brings them all back in one
  // decision, whether they are closing or retained
  if (chain_banks_max > 0) {
    const char* kind = chain_cls ? "FP" : "integer";
    hit("short_on_chain");
    hit("short_on_chain_banks_" + std::to_string(chain_banks_max));
    hit(closing_short ? "short_on_chain_closing" : "short_on_chain_retained");
    if (chain_full) hit("short_on_chain_with_full");
    chain_longest_ = std::max(chain_longest_, chain_wait);
    std::printf("RETCLOSE group of thread %d accepted in %ld: shortfall reached %d %s banks with one free register, "
                "retained or closing%s, wait of %ld cycles from %ld\n",
                g.tid, g.accept, chain_banks_max, kind, chain_full ? ", with a full one" : "", chain_wait,
                chain_start);
    if (limit_ > 0 && chain_wait > limit_)
      env_.fail("wake stall of " + std::to_string(chain_wait) + " cycles from cycle " + std::to_string(chain_start) +
                " on " + kind + " retained or closing banks with one free register");
    else if (chain_wait_one > bound_)
      env_.fail("wait of " + std::to_string(chain_wait_one) + " cycles from cycle " + std::to_string(chain_start) +
                " on " + kind + " retained or closing banks with one free register, where one shortfall decision " +
                "covers it within " + std::to_string(bound_) + " stall cycles");
  }
  if (!closing_short) return;

  const char* name = best_entry && best_entry->cls ? "FP" : "integer";
  hit("short_on_closing_bank");
  if (best_entry && best_start == best_entry->decided + 1) hit("short_on_closing_bank_first_in_x1");
  if (first_short_after_entry > 0) hit("short_first_at_x" + std::to_string(first_short_after_entry));
  longest_ = std::max(longest_, best);
  std::printf("RETCLOSE group of thread %d accepted in %ld shown in %ld: short of %s registers from %ld with bank %d "
              "closing for retention (decided in %ld%s), wait of %ld cycles%s\n",
              g.tid, g.accept, g.shown, name, best_start, best_entry ? best_entry->bank : -1,
              best_entry ? best_entry->decided : -1L, best_entry && !best_entry->retained ? ", not retained" : "",
              best, best_one ? "" : " (shortfall beyond one decision)");
  if (best_entry && !best_entry->retained) hit("short_on_closing_bank_taken_back");
  if (limit_ > 0 && best > limit_) {
    env_.fail("wake stall of " + std::to_string(best) + " cycles from cycle " + std::to_string(best_start) + " on " +
              name + " bank " + std::to_string(best_entry ? best_entry->bank : -1) +
              " closing for retention (decided in " + std::to_string(best_entry ? best_entry->decided : -1L) + ")");
  } else if (worst_one > bound_) {
    // a shortfall wake takes the closing bank back and offers it from the cycle after the decision
    env_.fail("wait of " + std::to_string(worst_one) + " cycles from cycle " + std::to_string(worst_one_start) +
              " on " + name + " bank " + std::to_string(worst_one_entry ? worst_one_entry->bank : -1) +
              " closing for retention (decided in " +
              std::to_string(worst_one_entry ? worst_one_entry->decided : -1L) + "), where one shortfall decision " +
              "covers it within " + std::to_string(bound_) + " stall cycles");
  }
}

void AlpRetClose::sample(AlpEnv& e) {
  if (e.stats().resets != resets_seen_) {
    resets_seen_ = e.stats().resets;
    hist_.clear();
    groups_.clear();
    entries_.clear();
    for (int c = 0; c < 2; c++) {
      iso_before_[c] = iso_before2_[c] = ret_before_[c] = 0;
      iso_rise_[c].assign(cfg_.num_banks, -1);
    }
    lm_rise_ = -1;
    state_ = AIM_IDLE;
    env_.lm_stall_mask = aim_on_ ? ~lm_bit() : ~0ULL;
  }
  Cycle now;
  now.cycle = e.cycle_;
  int groups = 0;
  for (int t = 0; t < 2; t++)
    for (auto& a : e.threads_[t].accepted) groups += a.accept_cycle < e.cycle_;
  now.cover = e.credit_granted_ - e.groups_since_reset_ - groups >= 0;
  for (int c = 0; c < 2; c++) {
    now.free_tags[c].assign(static_cast<size_t>(cfg_.num_banks) << cfg_.entry_w, 0);
    now.offered[c].assign(cfg_.num_banks, 0);
    for (int b = 0; b < cfg_.num_banks; b++) {
      for (int r = 0; r < cfg_.bank_regs[c]; r++) {
        const int tag = (b << cfg_.entry_w) | r;
        const AlpModel::Reg& reg = e.model_.reg(c, tag);
        now.free_tags[c][tag] = reg.count == 0 && reg.freed <= e.cycle_ - 3;
      }
      now.offered[c][b] = e.power().offered(c, b);
    }
  }
  hist_.push_back(std::move(now));
  while (hist_.size() > 400) hist_.pop_front();

  track_entries(e);
  track_groups(e);

  // a group is judged once it and every group ahead of it have left rename, and every entry whose closing cycles
  // fall in its wait shows at the ports
  for (Group& g : groups_) {
    if (g.judged) continue;
    if (g.shown < 0 || e.cycle_ < g.shown + 2) break;
    judge(g);
    g.judged = true;
  }
  while (!groups_.empty() && groups_.front().judged && groups_.front().shown < e.cycle_ - 300) groups_.pop_front();
}

// AIM
uint64_t AlpRetClose::lm_bit() const {
  const int t = env_.k_.power.lm_thread;
  return t >= 0 ? 1ULL << t : 0;
}

bool AlpRetClose::rename_empty(const AlpEnv& e) const {
  for (int t = 0; t < 2; t++)
    if (!e.threads_[t].accepted.empty()) return false;
  return true;
}

int AlpRetClose::bank_free(const AlpEnv& e, int cls, int bank) const {
  int n = 0;
  for (int r = 0; r < cfg_.bank_regs[cls]; r++) {
    const AlpModel::Reg& reg = e.model_.reg(cls, (bank << cfg_.entry_w) | r);
    n += reg.count == 0 && reg.freed <= e.cycle_ - 3;
  }
  return n;
}

// While the renaming thread's commits are held its integer offer only shrinks. Groups go in one at a time with rename
// empty in between, so the harness knows each bank's free registers as the allocator does. The stall input stays low
// until the banks that would enter retention hold free registers and the other banks cannot cover a full group; it
// is then raised with rename empty and decode held, and a full group follows in the cycle of the decision.
void AlpRetClose::aim(AlpEnv& e) {
  const int lm = e.k_.power.lm_thread;
  if (lm < 0) return;
  const int run_tid = e.k_.threads == 2 ? 1 - lm : lm;
  const long now = e.cycle_;
  const bool drain =
      e.measuring_ && e.traffic_ && e.stall_on_ && (e.hold_now_ || run_tid == lm) && e.since_reset_ > 100;
  const int width = cfg_.rn_width;
  auto pause = [&]() { e.phase_pause_until_ = now + 1; };
  e.lm_stall_mask = state_ == AIM_FIRED ? ~0ULL : ~lm_bit();
  if (state_ != AIM_FIRED && group_cut_) {
    e.k_.group_max = group_max_;
    group_cut_ = false;
  }

  // Outside the drains the renaming thread is kept to a small window, so that each drain starts with free banks.
  // The window ends with the measured traffic, because the leak check after it renames with commits off.
  if (!drain && e.measuring_ && e.inflight(run_tid) >= window_) pause();

  switch (state_) {
    case AIM_IDLE:
      if (drain) {
        state_ = AIM_STEP;
        pause();
      }
      return;
    case AIM_DONE:
      if (!drain) state_ = AIM_IDLE;
      return;
    case AIM_FIRED: {
      const long rel = now - fire_at_;
      // a state read with its setup phase in X+1
      if (rel == 2) {
        if (e.apb_idle())
          read_state(e);
        else
          hit("state_read_busy");
      }
      if (rel == 8) {
        bool at = false;
        bool other = false;
        for (const Entry& n : entries_) {
          if (n.cls != 0 || n.decided < fire_at_ - 2) continue;
          if (n.decided == fire_at_ + 1) at = true;
          else other = true;
        }
        hit(at ? "aim_entry_in_fire_cycle_plus_one" : other ? "aim_entry_other_cycle" : "aim_no_entry");
      }
      if (rel != fire_delay_ && rel < 40) pause();
      if (rel >= 40) {
        state_ = AIM_DONE;
        e.lm_stall_mask = ~lm_bit();
      }
      return;
    }
    case AIM_STEP:
      break;
  }

  if (!drain) {
    state_ = AIM_IDLE;
    return;
  }
  pause();
  if (!rename_empty(e)) {
    accepted_seen_ = now;
    return;
  }
  if (now - accepted_seen_ < 3) return;

  // the integer file as the allocator sees it with rename empty
  const AlpPower& pw = e.power();
  const int nb = cfg_.num_banks;
  const uint64_t on = pw.en(0) & ~pw.iso(0) & ~pw.ret(0);
  std::vector<int> free_regs(nb, 0);
  std::vector<int> owners(nb, 0);
  int total = 0;
  for (int b = 0; b < nb; b++) {
    free_regs[b] = bank_free(e, 0, b);
    total += free_regs[b];
    for (int r = 0; r < cfg_.bank_regs[0]; r++) {
      const AlpModel::Reg& reg = e.model_.reg(0, (b << cfg_.entry_w) | r);
      if (reg.count > 0) owners[b] |= 1 << reg.owner;
    }
  }
  const long idle = e.k_.power.ret_idle >= 0 ? e.k_.power.ret_idle : 256;
  const int floor = std::max(floor_gate(pw.floor_register(0)), floor_gate(pw.floor_register(2)));
  int spare = 0;
  for (int b = 0; b < nb; b++)
    if (on >> b & 1) spare += std::min(std::max(free_regs[b] - 2, 0), 2);

  // banks that would enter retention, in bank order, each keeping the floor with the others. The share of a bank
  // that the floor refuses is taken off too, as for every bank that meets the other rules.
  uint64_t enter = 0;
  bool enter_free = false;
  for (int b = 0; b < nb; b++) {
    if (!(on >> b & 1) || owners[b] != 1 << lm) continue;
    if (now - pw.last_access(0, b) <= idle + 6) continue;
    const int share = std::min(std::max(free_regs[b] - 2, 0), 2);
    spare -= share;
    if (spare < floor) continue;
    enter |= 1ULL << b;
    enter_free |= free_regs[b] > 0;
  }
  int cap_after = 0;
  int cap_safe = 0;
  for (int b = 0; b < nb; b++) {
    if (!(on >> b & 1)) continue;
    if (!(enter >> b & 1)) cap_after += std::min(free_regs[b], 2);
    // the running thread's group must not take a register of a bank that the stalled thread owns alone
    if (run_tid == lm || owners[b] != 1 << lm) cap_safe += std::min(free_regs[b], 2);
  }
  // For a chain, two or more banks enter and each holds fewer than two free registers. The group that follows is cut
  // to what the banks left on and the entering banks hold together, so the one decision that brings back those with
  // one covers it.
  bool chain_fits = true;
  int chain_group = width;
  if (chain_aim_) {
    int entering = 0;
    int enter_regs = 0;
    for (int b = 0; b < nb; b++) {
      if (!(enter >> b & 1)) continue;
      entering++;
      enter_regs += free_regs[b];
      chain_fits = chain_fits && free_regs[b] < 2;
    }
    chain_fits = chain_fits && entering >= 2;
    chain_group = std::min(width, cap_after + enter_regs);
  }
  if (trace_) {
    std::string regs;
    for (int b = 0; b < nb; b++)
      regs += " " + std::to_string(free_regs[b]) + ((enter >> b & 1) ? "e" : (on >> b & 1) ? "" : "x");
    std::printf("RETCLOSE %ld step: free registers%s, capacity after %d\n", now, regs.c_str(), cap_after);
  }
  if (enter_free && chain_fits && cap_after < width && total >= width) {
    if (chain_aim_) {
      if (!group_cut_) group_max_ = e.k_.group_max;
      e.k_.group_max = chain_group;
      group_cut_ = true;
    }
    fire_at_ = now;
    lm_rise_ = now;
    fire_delay_ = rng_() % 4 == 0 ? 2 : 1;
    // A chain aim lets every other group in only once the banks are retained, so that the shortfall wake shows at
    // the ports as ret falling on every bank it brings back
    if (chain_aim_ && chain_fires_++ % 2 == 1) fire_delay_ = 8;
    state_ = AIM_FIRED;
    e.lm_stall_mask = ~0ULL;
    hit("aim_fires");
    if (trace_) {
      std::string regs;
      for (int b = 0; b < nb; b++)
        regs += " " + std::to_string(free_regs[b]) + "/" + std::to_string(now - pw.last_access(0, b));
      std::printf("RETCLOSE %ld fire: banks %02lx expected to enter, capacity after %d, group in %ld, free "
                  "registers%s\n",
                  now, static_cast<unsigned long>(enter), cap_after, now + fire_delay_, regs.c_str());
    }
    return;
  }
  if (cap_safe >= width) {
    // One group in, then rename empties again. For a chain, groups of two fill one bank at a time, so the last
    // bank stays empty and out of the retention rules, and one group in three takes a single register so that a bank
    // can end with one free.
    e.phase_pause_until_ = -1;
    if (chain_aim_) {
      if (!group_cut_) group_max_ = e.k_.group_max;
      e.k_.group_max = rng_() % 3 == 0 ? 1 : 2;
      group_cut_ = true;
    }
    return;
  }
  hit("aim_overshoot");
  state_ = AIM_DONE;
}

// COVERS
bool AlpRetClose::report() {
  std::printf("COVER ret_closing");
  for (const auto& kv : cover_) std::printf(" %s %ld", kv.first.c_str(), kv.second);
  std::printf(" longest_wait %ld longest_chain_wait %ld\n", longest_, chain_longest_);
  bool ok = true;
  auto count = [&](const std::string& key) { return cover_.count(key) ? cover_.at(key) : 0L; };
  // An aimed run that never reaches its case must not pass. The aim asks for the cover itself, not a --need-
  // option, because the coverage target wants each such option hit by a passing test and this case fails today.
  if (!aim_on_) return ok;
  if (count("short_on_closing_bank") == 0) {
    env_.fail("cover point not hit: group short of registers while a bank of the class closes for retention");
    ok = false;
  }
  if (count("short_on_closing_bank_first_in_x1") == 0) {
    env_.fail("cover point not hit: group first short in the cycle after a retention decision");
    ok = false;
  }
  if (chain_aim_ && count("short_on_chain_closing") == 0) {
    env_.fail("cover point not hit: shortfall reaching a closing bank with one free register");
    ok = false;
  }
  if (chain_aim_ && count("short_on_chain_retained") == 0) {
    env_.fail("cover point not hit: shortfall reaching a retained bank with one free register");
    ok = false;
  }
  if (chain_aim_ && count("short_on_chain_with_full") == 0) {
    env_.fail("cover point not hit: shortfall reaching banks with one free register beside a full retained or "
              "closing bank");
    ok = false;
  }
  return ok;
}
