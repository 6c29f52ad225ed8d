#include "alp_floor.h"

#include <algorithm>
#include <cstdio>

#include "../../include/alp_regs.h"
#include "alp_regmap.h"

namespace {
const char* const kRegNames[4] = {"FLOOR_INT", "FLOOR_FP", "FLOOR_INT_LM", "FLOOR_FP_LM"};
const char* const kPhaseNames[6] = {"closing", "isolated", "off_ack_high", "ack_low_1", "ack_low_2", "ack_low_3"};
uint32_t floor_addr(int reg) { return kFloorInt + 4u * static_cast<uint32_t>(reg); }
uint32_t lanes_of(uint32_t strb) {
  uint32_t lanes = 0;
  for (int i = 0; i < 4; i++)
    if (strb >> i & 1) lanes |= 0xFFu << (8 * i);
  return lanes;
}
}  // namespace

AlpFloors::AlpFloors(AlpEnv& env, const AlpCfg& cfg, const FloorKnobs& k, const Options& o, uint64_t seed)
    : env_(env), cfg_(cfg), k_(k), rng_(seed * 6151 + 29) {
  for (const char* n : {"need-floor-writes", "need-floor-refused", "need-floor-gating", "need-floor-waking",
                        "need-pair-switches", "need-shortfall-wakes", "need-gating-phases", "need-spare-held",
                        "need-short-cycles"})
    need_[n] = static_cast<long>(o.num(n, 0));
  for (int r = 0; r < 4; r++) value_[r] = floor_reset(cfg_, r);
  for (int c = 0; c < 2; c++) {
    ack_low_run_[c].assign(cfg_.num_banks, 0);
    en_fell_[c].assign(cfg_.num_banks, -1000);
    isolated_due_[c].assign(cfg_.num_banks, 0);
    short_due_[c].assign(cfg_.num_banks, 0);
  }
}

// REGISTER ACCESSES
// Every write is queued with the queue empty, so its outcome follows from the model as it stands.
void AlpFloors::queue_write(int reg, uint32_t data, uint32_t strb, bool in_traffic) {
  const uint32_t lanes = lanes_of(strb);
  const uint32_t merged = ((value_[reg] & ~lanes) | (data & lanes)) & kFloorMask;
  AlpEnv::ApbOp op;
  op.write = true;
  op.addr = floor_addr(reg);
  op.data = data;
  op.strb = strb;
  op.expect_error = !floor_legal(merged);
  // accesses queued before the run go out after its first reset
  const long resets = std::max(1L, env_.stats().resets);
  op.done = [this, reg, merged, in_traffic, resets](uint32_t, bool err) {
    if (env_.stats().resets != resets) return;
    if (!err) {
      value_[reg] = merged;
      if (in_traffic) {
        hit("floor_writes");
        if (floor_gate(merged) == floor_wake(merged) + static_cast<int>(kFloorMinGap)) hit("floor_gap_two");
        if (floor_gate(merged) == 2 && floor_wake(merged) == 0) hit("floor_lowest");
      }
    } else if (in_traffic) {
      hit("floor_refused");
    }
  };
  env_.apb(op);
}

void AlpFloors::queue_read(int reg) {
  AlpEnv::ApbOp op;
  op.addr = floor_addr(reg) | static_cast<uint32_t>(rnd(0, 3) == 0 ? rnd(1, 3) : 0);
  const long resets = std::max(1L, env_.stats().resets);
  op.done = [this, reg, resets](uint32_t data, bool) {
    if (env_.stats().resets != resets) return;
    if (data != value_[reg]) {
      char buf[120];
      std::snprintf(buf, sizeof buf, "%s reads 0x%08x, expected 0x%08x", kRegNames[reg], data, value_[reg]);
      env_.fail(buf);
    }
    hit("floor_reads");
  };
  env_.apb(op);
}

// Bank states, for the closing cycles of a gating, which show at the ports only through the register
void AlpFloors::queue_state_reads() {
  for (int c = 0; c < 2; c++) {
    AlpEnv::ApbOp op;
    op.addr = c ? kBankStateFp : kBankStateInt;
    op.done = [this, c](uint32_t data, bool) {
      const long setup = env_.cycle() - 1;
      env_.power().check_state(setup, c, data);
      const Cycle* h = history(setup);
      if (!h) return;
      for (int b = 0; b < cfg_.num_banks; b++) {
        const uint32_t code = data >> (3 * b) & 7;
        if (code != 1 || (h->iso[c] >> b & 1)) continue;
        hit("state_closing");
        if (h->short_group[c]) hit(std::string("short_in_gating_") + kPhaseNames[CLOSING]);
      }
    };
    env_.apb(op);
  }
}

void AlpFloors::setup() {
  if (cfg_.large ? ALP_FLOOR_RESET_LARGE != floor_reset(cfg_, 0) : ALP_FLOOR_RESET_SMALL != floor_reset(cfg_, 0))
    env_.fail("the register header's reset value of the normal floor pair breaks the register map's rule");
  for (int r = 0; r < 4; r++) queue_read(r);
  for (int r = 0; r < 4; r++) {
    if (k_.preset[r][0] < 0) continue;
    queue_write(r, floor_value(k_.preset[r][0], k_.preset[r][1]), 0xF, false);
    queue_read(r);
  }
}

// A random floor write: the lowest legal pair, one that breaks the gap (whole or by one byte lane), or a legal one
// around the rename width, with junk in the bits outside the fields
void AlpFloors::rewrite(int reg) {
  const uint32_t old = value_[reg];
  const uint32_t junk = static_cast<uint32_t>(rng_()) & ~kFloorMask;
  const double u = std::uniform_real_distribution<double>(0, 1)(rng_);
  uint32_t data = 0;
  uint32_t strb = 0xF;
  if (u < k_.lowest) {
    data = floor_value(2, 0);
  } else if (u < k_.lowest + k_.refused) {
    const int kind = rnd(0, 2);
    if (kind == 1 && floor_gate(old) >= 1) {
      // the wake byte alone, to at least the gate less one
      strb = 0x2;
      data = floor_value(0, rnd(floor_gate(old) - 1, 31));
    } else if (kind == 2) {
      // the gate byte alone, to at most the wake plus one
      strb = 0x1;
      data = floor_value(rnd(0, std::min(31, floor_wake(old) + 1)), 0);
    } else {
      const int wake = rnd(0, 29);
      data = floor_value(rnd(0, wake + 1), wake);
    }
  } else {
    const int wake = chance(0.1) ? rnd(0, 29) : rnd(0, cfg_.rn_width + 2);
    const int gate = std::min(31, wake + 2 + (chance(0.3) ? 0 : rnd(0, 6)));
    data = chance(0.1) ? floor_reset(cfg_, reg) : floor_value(gate, wake);
    if (chance(0.15)) {
      // one byte lane, legal or not by the other field's value
      strb = chance(0.5) ? 0x1 : 0x2;
    } else if (chance(0.05)) {
      strb = 0;
    }
  }
  queue_write(reg, data | junk, strb, true);
  queue_read(reg);
}

// TRAFFIC
void AlpFloors::cycle(AlpEnv& e) {
  if (!e.measuring_ || !e.traffic_) return;
  if (traffic_start_ < 0) {
    traffic_start_ = e.cycle();
    next_write_ = traffic_start_ + rnd(20, 60);
  }
  if (!e.apb_idle()) return;
  const long rel = e.cycle() - traffic_start_;
  if (k_.state_reads > 0 && rel % k_.state_reads == 0) {
    queue_state_reads();
    return;
  }
  if (k_.rewrite <= 0) return;
  if (aim_reg_ >= 0) {
    // a write aimed at a bank of its file gating or waking, or a plain one after a while
    const int cls = aim_reg_ & 1;
    if (gating_now_[cls] || waking_now_[cls] || e.cycle() - aim_since_ > 300) {
      rewrite(aim_reg_);
      aim_reg_ = -1;
      next_write_ = e.cycle() + rnd(static_cast<int>(k_.rewrite / 2), static_cast<int>(3 * k_.rewrite / 2));
    }
    return;
  }
  if (e.cycle() < next_write_) return;
  const int reg = rnd(0, 3);
  if (chance(k_.aim)) {
    aim_reg_ = reg;
    aim_since_ = e.cycle();
    return;
  }
  rewrite(reg);
  next_write_ = e.cycle() + rnd(static_cast<int>(k_.rewrite / 2), static_cast<int>(3 * k_.rewrite / 2));
}

void AlpFloors::hook() {
  auto before_cycle = env_.on_cycle;
  env_.on_cycle = [this, before_cycle](AlpEnv& e) {
    if (before_cycle) before_cycle(e);
    cycle(e);
  };
  auto before_sample = env_.on_sample;
  env_.on_sample = [this, before_sample](AlpEnv& e) {
    if (before_sample) before_sample(e);
    sample(e);
  };
}

// MONITOR
// A group short of registers: rename takes no group, a thread has a group at the input with its ready low and
// nothing of its own holding it, and the group in the first rename stage (the youngest accepted and not yet shown)
// has credit and checkpoints, and free registers of the class in the model's file, less the destinations of the
// groups ahead of it. The offer is not looked at, so a group that waits while a bank closes counts too.
void AlpFloors::short_groups(bool* out) const {
  const AlpEnv& e = env_;
  out[0] = out[1] = false;
  const int p = e.presented_tid_;
  if (p >= 0 && e.rdy_[p] && !e.redirect_[p]) return;
  bool waiting = false;
  for (int t = 0; t < e.k_.threads; t++) {
    if (!e.group_waits_[t] || e.rdy_[t]) continue;
    if (e.threads_[t].walk_until >= e.cycle_ || e.cycle_ - e.last_redirect_[t] < 4 || e.redirect_[t]) continue;
    waiting = true;
  }
  if (!waiting) return;

  const AlpEnv::Thread::Group* group = nullptr;
  int owner = -1;
  int groups = 0;
  for (int t = 0; t < 2; t++)
    for (auto& g : e.threads_[t].accepted) {
      if (g.accept_cycle >= e.cycle_) continue;
      groups++;
      if (!group || g.accept_cycle > group->accept_cycle) {
        group = &g;
        owner = t;
      }
    }
  if (!group) return;
  int want[2] = {0, 0};
  int branches = 0;
  for (auto& u : group->slots) {
    if (!u) continue;
    if (u->d.dst.valid && !(u->d.zero && e.model_.zero_en)) want[u->d.dst.fp]++;
    branches += u->d.branch;
  }
  int ahead_dst[2] = {0, 0};
  int ahead_branches[2] = {0, 0};
  for (int t = 0; t < 2; t++)
    for (auto& g : e.threads_[t].accepted) {
      if (&g == group || g.accept_cycle >= e.cycle_) continue;
      for (auto& u : g.slots) {
        if (!u) continue;
        ahead_branches[t] += u->d.branch;
        if (u->d.dst.valid && !(u->d.zero && e.model_.zero_en)) ahead_dst[u->d.dst.fp]++;
      }
    }
  if (e.credit_granted_ - e.groups_since_reset_ - groups < 0) return;
  const int held = e.model_.live_ckpts(0) + e.model_.live_ckpts(1) + ahead_branches[0] + ahead_branches[1];
  int keep = 0;
  if (e.k_.threads == 2) {
    const int other = 1 - owner;
    keep = std::max(0, cfg_.ckpt_reserve - e.model_.live_ckpts(other) - ahead_branches[other]);
  }
  if (cfg_.num_ckpts - held - keep < branches) return;
  for (int c = 0; c < 2; c++) {
    if (!want[c]) continue;
    int total = 0;
    for (int b = 0; b < cfg_.num_banks; b++)
      for (int n = 0; n < cfg_.bank_regs[c]; n++) {
        const AlpModel::Reg& r = e.model_.reg(c, (b << cfg_.entry_w) | n);
        total += r.count == 0 && r.freed <= e.cycle_ - 3;
      }
    out[c] = total - ahead_dst[c] >= want[c];
  }
}

// Handshake cycles at the ports, for a gating decided in X with the acknowledge one cycle behind the enable: the
// first isolated cycle X+4 (judged a cycle later, because a retention entry shows the same ports until ret rises),
// X+5 with the enable low and the acknowledge high, and X+6 to X+8 with the acknowledge low but not yet seen
// through the synchronizer
void AlpFloors::bank_phases(int c, bool short_group) {
  const AlpPower& pw = env_.power();
  const long now = env_.cycle();
  const bool traffic = env_.measuring_ && since_reset_ > 30;
  gating_now_[c] = waking_now_[c] = false;
  for (int b = 0; b < cfg_.num_banks; b++) {
    const bool en = pw.en(c) >> b & 1;
    const bool iso = pw.iso(c) >> b & 1;
    const bool ret = pw.ret(c) >> b & 1;
    const bool ack = pw.ack(c, b);
    const bool en_was = en_before_[c] >> b & 1;
    const bool iso_was = iso_before_[c] >> b & 1;
    if (!en && en_was) en_fell_[c][b] = now;
    ack_low_run_[c][b] = !en && !ack ? ack_low_run_[c][b] + 1 : 0;
    const bool falling = now - en_fell_[c][b] < 12;

    if (isolated_due_[c][b]) {
      // the cycle before was the first isolated one of a gating unless ret rose now
      if (!ret && traffic) {
        hit("gating_isolated");
        if (short_due_[c][b]) hit(std::string("short_in_gating_") + kPhaseNames[ISOLATED]);
      }
      isolated_due_[c][b] = 0;
    }
    const bool isolated = en && iso && !ret && !pw.offered(c, b);
    if (isolated && !iso_was) {
      isolated_due_[c][b] = 1;
      short_due_[c][b] = short_group;
      // With commits held, the offer drains again only once decode resumes, so the first short group moves
      // through the later cycles of the handshake as the hold grows.
      if (k_.phase_aim && c == 0 && traffic && env_.hold_now_ && !short_group)
        env_.phase_pause_until_ = now + rnd(0, 4);
    }
    int phase = -1;
    if (!en && ack && falling) phase = OFF_ACK_HIGH;
    if (!en && !ack && falling && ack_low_run_[c][b] >= 1 && ack_low_run_[c][b] <= 3)
      phase = ACK_LOW_1 + ack_low_run_[c][b] - 1;
    if (traffic && phase >= 0) {
      hit(std::string("gating_") + kPhaseNames[phase]);
      if (short_group) hit(std::string("short_in_gating_") + kPhaseNames[phase]);
    }
    if (isolated || phase >= 0) gating_now_[c] = true;
    if (en && iso && !ret && pw.offered(c, b)) waking_now_[c] = true;
  }
}

// Banks of a file brought back in one cycle, by an enable rising from gated or ret falling, just after a group was
// short of registers of the class. At the lowest floors with no headroom no wake is ahead of demand, so the count
// gives the shortfall that one decision covered at two registers a bank.
void AlpFloors::bursts(int c) {
  const AlpPower& pw = env_.power();
  const long now = env_.cycle();
  if (!env_.measuring_ || since_reset_ < 30) return;
  int started = 0;
  int down_before = 0;
  for (int b = 0; b < cfg_.num_banks; b++) {
    const bool en = pw.en(c) >> b & 1;
    const bool ret = pw.ret(c) >> b & 1;
    const bool en_was = en_before_[c] >> b & 1;
    const bool ret_was = ret_before_[c] >> b & 1;
    if ((en && !en_was) || (!ret && ret_was)) started++;
    if (!en_was || ret_was) down_before++;
  }
  if (started == 0) return;
  const Cycle* one = history(now - 1);
  const Cycle* two = history(now - 2);
  const bool short_group = (one && one->short_group[c]) || (two && two->short_group[c]);
  if (!short_group) return;
  const int half = cfg_.rn_width / 2;
  hit("shortfall_wakes");
  if (started == half - 1) hit("shortfall_wake_banks_width_less_two");
  if (started >= half) hit("shortfall_wake_banks_width");
  if (started >= 2 && started == down_before) hit("shortfall_wake_every_bank");
  if (started > cover_["shortfall_wake_banks_max"]) cover_["shortfall_wake_banks_max"] = started;
}

// A stalled thread holds the file's spare capacity: without the on banks that it owns alone, the spare capacity of
// the other on banks is below the gating floor in force, and with them it reaches it
void AlpFloors::spare_held() {
  const AlpEnv& e = env_;
  if (!e.measuring_ || since_reset_ < 30) return;
  const uint64_t lm = get_field(e.pins().lm_stall, 0, cfg_.num_threads);
  if (!lm) return;
  const AlpPower& pw = env_.power();
  const int floor = floor_gate(value_[2]);
  for (int t = 0; t < cfg_.num_threads; t++) {
    if (!(lm >> t & 1)) continue;
    int held = 0;
    int rest = 0;
    for (int b = 0; b < cfg_.num_banks; b++) {
      if (!pw.offered(0, b)) continue;
      int own = 0;
      int other = 0;
      int free_regs = 0;
      for (int n = 0; n < cfg_.bank_regs[0]; n++) {
        const AlpModel::Reg& r = e.model_.reg(0, (b << cfg_.entry_w) | n);
        if (r.count > 0)
          (r.owner == t ? own : other)++;
        else
          free_regs += r.freed <= e.cycle_ - 3;
      }
      const int spare = std::min(std::max(free_regs - 2, 0), 2);
      if (own > 0 && other == 0)
        held += spare;
      else
        rest += spare;
    }
    if (held > 0 && rest < floor && rest + held >= floor) hit("spare_held_by_stalled_thread");
  }
}

bool AlpFloors::gating_seen(int cls) const { return gating_now_[cls]; }
bool AlpFloors::waking_seen(int cls) const { return waking_now_[cls]; }

const AlpFloors::Cycle* AlpFloors::history(long cycle) const {
  for (auto it = hist_.rbegin(); it != hist_.rend(); ++it)
    if (it->cycle == cycle) return &*it;
  return nullptr;
}

void AlpFloors::sample(AlpEnv& e) {
  const Valp_top& t = e.pins();
  if (e.stats().resets != resets_seen_) {
    resets_seen_ = e.stats().resets;
    for (int r = 0; r < 4; r++) value_[r] = floor_reset(cfg_, r);
    since_reset_ = 0;
    lm_known_ = false;
    aim_reg_ = -1;
    for (int c = 0; c < 2; c++) {
      std::fill(ack_low_run_[c].begin(), ack_low_run_[c].end(), 0);
      std::fill(en_fell_[c].begin(), en_fell_[c].end(), -1000);
      std::fill(isolated_due_[c].begin(), isolated_due_[c].end(), 0);
    }
  }
  since_reset_++;

  Cycle now;
  now.cycle = e.cycle();
  short_groups(now.short_group);
  for (int c = 0; c < 2; c++) {
    now.iso[c] = e.power().iso(c);
    if (now.short_group[c] && e.measuring_) hit(c ? "short_cycles_fp" : "short_cycles_int");
    bank_phases(c, now.short_group[c]);
  }
  hist_.push_back(now);
  while (hist_.size() > 16) hist_.pop_front();
  for (int c = 0; c < 2; c++) bursts(c);
  spare_held();

  // pair switches: the long-miss pair is in force while any thread's stall input is high
  const bool lm = get_field(t.lm_stall, 0, cfg_.num_threads) != 0;
  if (lm_known_ && lm != lm_before_ && e.measuring_) {
    hit(lm ? "pair_to_long_miss" : "pair_to_normal");
    if (gating_now_[0] || gating_now_[1]) hit("pair_switch_gating");
    if (waking_now_[0] || waking_now_[1]) hit("pair_switch_waking");
  }
  lm_before_ = lm;
  lm_known_ = true;

  // an accepted floor write, in its access phase, while a bank of its file gates or wakes
  if (t.PSEL && t.PENABLE && t.PWRITE && t.PREADY && !t.PSLVERR && e.measuring_) {
    const uint32_t a = t.PADDR & 0xFFCu;
    if (a >= kFloorInt && a <= kFloorFpLm) {
      const int cls = static_cast<int>((a - kFloorInt) / 4) & 1;
      if (gating_now_[cls]) hit("floor_write_gating");
      if (waking_now_[cls]) hit("floor_write_waking");
      if ((a - kFloorInt) / 4 >= 2 ? lm : !lm) hit("floor_write_in_force");
    }
  }

  if (k_.trace_from >= 0 && e.cycle() >= k_.trace_from && e.cycle() <= k_.trace_to) {
    std::printf("FLOORS %ld lm %d ready %d short %d %d floors %04x %04x %04x %04x", e.cycle(), lm ? 1 : 0,
                static_cast<int>(get_field(t.rn_in_ready, 0, cfg_.num_threads)), now.short_group[0] ? 1 : 0,
                now.short_group[1] ? 1 : 0, value_[0], value_[1], value_[2], value_[3]);
    for (int c = 0; c < 2; c++) {
      std::printf(" | %s en %02lx iso %02lx ret %02lx ack", c ? "fp" : "int", static_cast<unsigned long>(e.power().en(c)),
                  static_cast<unsigned long>(e.power().iso(c)), static_cast<unsigned long>(e.power().ret(c)));
      for (int b = 0; b < cfg_.num_banks; b++) std::printf("%d", e.power().ack(c, b) ? 1 : 0);
      std::printf(" free");
      for (int b = 0; b < cfg_.num_banks; b++) {
        int n = 0;
        for (int r = 0; r < cfg_.bank_regs[c]; r++) n += e.model_.reg(c, (b << cfg_.entry_w) | r).count == 0;
        std::printf(" %d", n);
      }
    }
    std::printf("\n");
  }
  for (int c = 0; c < 2; c++) {
    en_before_[c] = e.power().en(c);
    ret_before_[c] = e.power().ret(c);
    iso_before_[c] = e.power().iso(c);
  }
}

// COVERS
bool AlpFloors::report() {
  std::printf("COVER floors");
  for (const auto& kv : cover_) std::printf(" %s %ld", kv.first.c_str(), kv.second);
  std::printf("\n");
  bool ok = true;
  auto need = [&](const char* opt, long value, const std::string& what) {
    const long want = need_[opt];
    if (want > 0 && value < want) {
      env_.fail("cover point not hit: " + what + " (" + std::to_string(value) + " of " + std::to_string(want) + ")");
      ok = false;
    }
  };
  auto count = [&](const std::string& key) { return cover_.count(key) ? cover_.at(key) : 0L; };
  need("need-floor-writes", count("floor_writes"), "floor writes accepted in traffic");
  need("need-floor-refused", count("floor_refused"), "floor writes refused in traffic");
  need("need-floor-gating", count("floor_write_gating"), "floor write while a bank of its file gates");
  need("need-floor-waking", count("floor_write_waking"), "floor write while a bank of its file wakes");
  need("need-pair-switches", count("pair_to_long_miss"), "switch to the long-miss floor pair");
  need("need-pair-switches", count("pair_to_normal"), "switch back to the normal floor pair");
  if (need_["need-shortfall-wakes"] > 0) {
    need("need-shortfall-wakes", count("shortfall_wake_banks_width_less_two"),
         "shortfall of the rename width less two covered in one decision");
    need("need-shortfall-wakes", count("shortfall_wake_banks_width"),
         "shortfall of the whole rename width covered in one decision");
    need("need-shortfall-wakes", count("shortfall_wake_every_bank"),
         "shortfall that brings back every gated and retained bank of the file in one decision");
  }
  if (need_["need-gating-phases"] > 0)
    for (int p = 0; p < PHASES; p++)
      need("need-gating-phases", count(std::string("short_in_gating_") + kPhaseNames[p]),
           std::string("group short of registers in the gating handshake, ") + kPhaseNames[p]);
  need("need-spare-held", count("spare_held_by_stalled_thread"), "stalled thread holding the spare capacity");
  need("need-short-cycles", count("short_cycles_int") + count("short_cycles_fp"), "groups short of registers");
  return ok;
}
