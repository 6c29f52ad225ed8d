#include "alp_power.h"

#include <algorithm>
#include <cstdio>

static int popcount(uint64_t v) { return __builtin_popcountll(v); }

AlpPower::AlpPower(Valp_top* top, const AlpCfg* cfg, const AlpModel* model, const PowerKnobs& knobs, uint64_t seed,
                   FailFn fail)
    : top_(top), cfg_(cfg), model_(model), k_(knobs), rng_(seed), fail_(fail) {
  const int n = cfg->num_banks;
  for (int c = 0; c < 2; c++) {
    ack_[c].assign(n, 0);
    ack_due_[c].assign(n, -1);
    ack_delay_[c].assign(n, 0);
    prev_en_[c].assign(n, 0);
    en_rise_[c].assign(n, -1);
    en_fall_[c].assign(n, -1);
    ret_rise_[c].assign(n, -1);
    ret_fall_[c].assign(n, -1);
    iso_rise_[c].assign(n, -1);
    owner_low_[c].assign(n, -1);
    results_now_[c].assign(n, 0);
    last_result_[c].assign(n, -1000);
    last_read_[c].assign(n, -1000);
    short_at_rise_[c].assign(n, 0);
    last_burst_[c].assign(n, -1000);
    trans_[c].assign(n, NONE);
    trans_start_[c].assign(n, -1);
    ack_low_seen_[c].assign(n, -1000);
    ack_low_from_[c].assign(n, -1000);
  }
  for (int i = 0; i < kFloorRegs; i++) floor_reg_[i] = floor_reset(cfg->rn_width, i >= 2);
}

// SWITCH MODEL
void AlpPower::drive_ack(long cycle) {
  if (k_.ack_transport > 0) {
    drive_transport(cycle);
    return;
  }
  for (int c = 0; c < 2; c++) {
    const uint64_t en = c ? get_field(top_->pw_fp_switch_en, 0, cfg_->num_banks)
                          : get_field(top_->pw_int_switch_en, 0, cfg_->num_banks);
    for (int b = 0; b < cfg_->num_banks; b++) {
      const int e = (en >> b) & 1;
      if (e != prev_en_[c][b]) {
        prev_en_[c][b] = e;
        if (e == ack_[c][b]) {
          // the switch had not followed the last change yet
          ack_due_[c][b] = -1;
          ack_delay_[c][b] = 0;
        } else if (e) {
          ack_delay_[c][b] = rnd(k_.ack_rise_min, k_.ack_rise_max);
          ack_due_[c][b] = cycle + ack_delay_[c][b];
        } else {
          ack_due_[c][b] = cycle + rnd(k_.ack_fall_min, k_.ack_fall_max);
        }
      }
      if (ack_due_[c][b] >= 0 && ack_due_[c][b] <= cycle) {
        ack_[c][b] = e;
        ack_due_[c][b] = -1;
      }
      if (c)
        put_field(top_->pw_fp_switch_ack, b, 1, ack_[c][b]);
      else
        put_field(top_->pw_int_switch_ack, b, 1, ack_[c][b]);
    }
  }
}

// A slow switch completes every change it was given: the acknowledge is the enable delayed by a fixed time,
// so an enable that falls and rises again inside that time turns the supply off and on.
void AlpPower::drive_transport(long cycle) {
  const int d = k_.ack_transport;
  for (int c = 0; c < 2; c++) {
    const uint64_t en = c ? get_field(top_->pw_fp_switch_en, 0, cfg_->num_banks)
                          : get_field(top_->pw_int_switch_en, 0, cfg_->num_banks);
    auto& line = en_line_[c];
    while (static_cast<int>(line.size()) < d) line.push_back(0);
    line.push_back(en);
    const uint64_t out = line.front();
    line.pop_front();
    for (int b = 0; b < cfg_->num_banks; b++) {
      const int e = (en >> b) & 1;
      if (e != prev_en_[c][b]) {
        prev_en_[c][b] = e;
        if (e) ack_delay_[c][b] = d;
      }
      ack_[c][b] = (out >> b) & 1;
      if (c)
        put_field(top_->pw_fp_switch_ack, b, 1, ack_[c][b]);
      else
        put_field(top_->pw_int_switch_ack, b, 1, ack_[c][b]);
    }
  }
  (void)cycle;
}

// PORT HISTORY
const AlpPower::Ports* AlpPower::at(long cycle) const {
  for (auto it = hist_.rbegin(); it != hist_.rend(); ++it)
    if (it->cycle == cycle) return &*it;
  return nullptr;
}

bool AlpPower::any_gated() const {
  for (int c = 0; c < 2; c++)
    if (~cur_.en[c] & ((1ULL << cfg_->num_banks) - 1)) return true;
  return false;
}

bool AlpPower::any_waking() const {
  for (int c = 0; c < 2; c++)
    for (int b = 0; b < cfg_->num_banks; b++)
      if (trans_[c][b] == WAKE) return true;
  return false;
}

bool AlpPower::any_off_ack_high() const {
  for (int c = 0; c < 2; c++)
    if (~cur_.en[c] & cur_.ack[c] & ((1ULL << cfg_->num_banks) - 1)) return true;
  return false;
}

bool AlpPower::any_on_ack_low() const {
  for (int c = 0; c < 2; c++)
    if (cur_.en[c] & ~cur_.ack[c] & ((1ULL << cfg_->num_banks) - 1)) return true;
  return false;
}

bool AlpPower::any_retained() const { return (cur_.ret[0] | cur_.ret[1]) != 0; }

// live registers of a bank; owners gets a bit per owner thread
int AlpPower::live(int cls, int bank, int* owners) const {
  int n = 0;
  if (owners) *owners = 0;
  for (int e = 0; e < cfg_->bank_regs[cls]; e++) {
    const AlpModel::Reg& r = model_->reg(cls, (bank << cfg_->entry_w) | e);
    if (r.count <= 0) continue;
    n++;
    if (owners) *owners |= 1 << r.owner;
  }
  return n;
}

void AlpPower::reset_asserted(long cycle) {
  (void)cycle;
  wait_run_ = 0;
  other_run_ = 0;
  gate_en_ = ret_en_ = true;
  policy_cycle_ = -1000;
  // counters clear in reset and count from the first cycle after it
  if (k_.check_counters) {
    counting_ = true;
    for (long& v : count_) v = 0;
  }
  burst_start_[0] = burst_start_[1] = -1000;
  // reset brings the floor registers back to their reset values
  floor_pending_.clear();
  for (int i = 0; i < kFloorRegs; i++) floor_reg_[i] = floor_reset(cfg_->rn_width, i >= 2);
  short_pending_.clear();
  for (int c = 0; c < 2; c++)
    for (int b = 0; b < cfg_->num_banks; b++) {
      en_rise_[c][b] = en_fall_[c][b] = ret_rise_[c][b] = ret_fall_[c][b] = iso_rise_[c][b] = -1;
      owner_low_[c][b] = -1;
      trans_[c][b] = NONE;
    }
}

// PORT CHECKS
void AlpPower::sample(long cycle, bool in_reset, uint64_t lm_stall) {
  cycle_ = cycle;
  const int nb = cfg_->num_banks;
  Ports p;
  p.cycle = cycle;
  p.reset = in_reset;
  p.en[0] = get_field(top_->pw_int_switch_en, 0, nb);
  p.en[1] = get_field(top_->pw_fp_switch_en, 0, nb);
  p.iso[0] = get_field(top_->pw_int_iso, 0, nb);
  p.iso[1] = get_field(top_->pw_fp_iso, 0, nb);
  p.ret[0] = get_field(top_->pw_int_ret, 0, nb);
  p.ret[1] = get_field(top_->pw_fp_ret, 0, nb);
  for (int c = 0; c < 2; c++)
    for (int b = 0; b < nb; b++) p.ack[c] |= static_cast<uint64_t>(ack_[c][b]) << b;
  p.lm = lm_stall;
  while (!floor_pending_.empty() && floor_pending_.front().effective <= cycle) {
    floor_reg_[floor_pending_.front().index] = floor_pending_.front().value;
    floor_pending_.pop_front();
  }
  for (int i = 0; i < kFloorRegs; i++) p.floor[i] = floor_reg_[i];
  const Ports* last = at(cycle - 1);
  if (last && (last->lm != 0) != pair_lm_) {
    pair_lm_ = last->lm != 0;
    s_.floor_pair_switches++;
  }
  for (int c = 0; c < 2; c++)
    for (int b = 0; b < nb && b < 8; b++) {
      const bool on = !in_reset && (p.en[c] >> b & 1) && !(p.iso[c] >> b & 1) && !(p.ret[c] >> b & 1);
      p.on_since[c][b] = !on ? -1 : last && last->on_since[c][b] >= 0 ? last->on_since[c][b] : cycle;
    }
  cur_ = p;
  hist_.push_back(p);
  while (hist_.size() > 64) hist_.pop_front();

  // A wake whose switch_en rose in C is judged in C+2, when a gate or retention decision in its base cycle C-2
  // shows as an iso rise. Reset forces iso high, so a wake followed by reset within those cycles is not judged.
  std::vector<WakeCheck> due;
  std::vector<WakeCheck> later;
  for (const WakeCheck& w : wake_pending_) (in_reset || w.cycle <= cycle - 2 ? due : later).push_back(w);
  wake_pending_.swap(later);
  // shortfall decisions are judged eight cycles later still, once gating banks taken back show
  std::vector<ShortCheck> short_later;
  for (const ShortCheck& w : short_pending_) {
    if (in_reset) continue;
    if (w.cycle <= cycle - 10)
      check_shortfall(w.cycle, w.cls);
    else
      short_later.push_back(w);
  }
  short_pending_.swap(short_later);
  for (const WakeCheck& w : due) {
    if (in_reset)
      s_.wake_checks_reset += w.bank >= 0;
    else if (w.bank >= 0)
      check_wake(w.cycle, w.cls, w.bank, w.first_base);
    else
      check_wake_count(w.cycle, w.cls, w.started);
  }

  const Ports* prev = at(cycle - 1);
  const uint64_t mask = (1ULL << nb) - 1;
  if (!in_reset && prev && prev->reset) reset_end_ = cycle;
  for (int c = 0; c < 2; c++)
    for (int b = 0; b < nb; b++) {
      if (!(p.ack[c] >> b & 1)) {
        if (ack_low_seen_[c][b] != cycle - 1) ack_low_from_[c][b] = cycle;
        ack_low_seen_[c][b] = cycle;
      }
      // an enable rising out of reset counts as a rise too
      if (!in_reset && prev && (p.en[c] >> b & 1) && !(prev->en[c] >> b & 1)) {
        check_enable_rise(cycle, c, b);
        if (cycle - reset_end_ < 64) s_.enable_rises_after_reset++;
      }
    }
  // Reset drops every enable, so each bank is isolated with its switch off in reset and in the first cycle after
  // it, and powers up through a wake that waits for its acknowledge to read low.
  if (in_reset || (prev && prev->reset)) {
    for (int c = 0; c < 2; c++)
      if ((p.en[c] & mask) || (p.iso[c] & mask) != mask || p.ret[c]) {
        char buf[160];
        std::snprintf(buf, sizeof buf, "%s banks not off and isolated %s: switch_en %lx iso %lx ret %lx",
                      c ? "FP" : "integer", in_reset ? "in reset" : "in the first cycle after reset",
                      static_cast<unsigned long>(p.en[c]), static_cast<unsigned long>(p.iso[c]),
                      static_cast<unsigned long>(p.ret[c]));
        fail(buf);
      }
    if (in_reset) return;
  }

  takeback_now_[0] = takeback_now_[1] = 0;
  for (int c = 0; c < 2; c++) {
    for (int b = 0; b < nb; b++) {
      // edges of this cycle
      const bool en = p.en[c] >> b & 1, iso = p.iso[c] >> b & 1, ret = p.ret[c] >> b & 1;
      if (prev && !prev->reset) {
        const bool pen = prev->en[c] >> b & 1, piso = prev->iso[c] >> b & 1, pret = prev->ret[c] >> b & 1;
        if (en && !pen) {
          en_rise_[c][b] = cycle;
          s_.wakes++;
          // powered banks short of one group when the wake starts
          int free_on = 0;
          for (int o = 0; o < nb; o++) {
            if (!((p.en[c] & ~p.iso[c] & ~p.ret[c]) >> o & 1)) continue;
            for (int e = 0; e < cfg_->bank_regs[c]; e++) free_on += model_->reg(c, (o << cfg_->entry_w) | e).count == 0;
          }
          short_at_rise_[c][b] = free_on < cfg_->rn_width;
          trans_[c][b] = WAKE;
          trans_start_[c][b] = cycle;
          if (counting_) count_[4]++;
          // a bank not yet gated for the manager was taken back in its gating handshake
          const bool takeback = !gated_sure(cycle - 1, c, b);
          if (takeback && cycle - reset_end_ >= 32 + k_.ack_rise_max) {
            s_.takebacks++;
            if (en_fall_[c][b] > iso_rise_[c][b]) s_.takebacks_after_off++;
          }
          takeback_now_[c] |= static_cast<uint64_t>(takeback) << b;
          if (k_.check_wakes) start_wake(cycle, c, b, takeback);
        }
        if (!en && pen) {
          if (trans_[c][b] != NONE) fail("bank " + std::to_string(b) + (c ? " FP" : " integer") + " switched off before its wake or exit completed");
          en_fall_[c][b] = cycle;
          s_.gate_entries++;
          if (k_.check_wakes && cycle - reset_end_ >= 32 + k_.ack_rise_max && cycle - policy_cycle_ >= k_.settle + 8)
            check_gate(cycle, c, b);
        }
        if (iso && !piso) iso_rise_[c][b] = cycle;
        if (ret && !pret) {
          if (!piso) fail("bank " + std::to_string(b) + (c ? " FP" : " integer") + " ret rose without iso high in the cycle before");
          if (trans_[c][b] != NONE) fail("bank " + std::to_string(b) + (c ? " FP" : " integer") + " retained before its wake or exit completed");
          ret_rise_[c][b] = cycle;
          s_.ret_entries++;
          if (k_.check_wakes && cycle - reset_end_ >= 32 + k_.ack_rise_max && cycle - policy_cycle_ >= k_.settle + 8)
            check_retention(cycle, c, b);
          owner_low_[c][b] = -1;
          if (last_result_[c][b] >= cycle - 6) s_.entry_results++;
          if (last_burst_[c][b] >= cycle - 6) s_.burst_results++;
          if (last_read_[c][b] >= cycle - 6) s_.entry_reads++;
          // one stalled owner
          int owners = 0;
          live(c, b, &owners);
          if (popcount(owners) > 1) fail("bank " + std::to_string(b) + (c ? " FP" : " integer") +
                                         " retained with live registers of two threads");
          for (int t = 0; t < 2; t++) {
            if (!(owners >> t & 1)) continue;
            bool stalled = false;
            for (long x = cycle - 8; x <= cycle && !stalled; x++) {
              const Ports* q = at(x);
              stalled = q && (q->lm >> t & 1);
            }
            if (!stalled)
              fail("bank " + std::to_string(b) + (c ? " FP" : " integer") + " retained for thread " +
                   std::to_string(t) + " with no long-miss stall in the last 8 cycles");
          }
        }
        if (!ret && pret) {
          ret_fall_[c][b] = cycle;
          trans_[c][b] = EXIT;
          trans_start_[c][b] = cycle;
          if (counting_) count_[4]++;
        }
        if (!iso && piso) {
          // on again: a wake or a retention exit ends
          if (pret)
            fail("bank " + std::to_string(b) + (c ? " FP" : " integer") + " iso fell in the cycle ret fell");
          for (int x = 1; x <= k_.ack_sync + 1; x++) {
            const Ports* q = at(cycle - x);
            if (!q || !(q->ack[c] >> b & 1) || !(q->en[c] >> b & 1)) {
              fail("bank " + std::to_string(b) + (c ? " FP" : " integer") +
                   " iso fell without the acknowledge high through the synchronizer (" + std::to_string(x) +
                   " cycles before)");
              break;
            }
          }
          if (trans_[c][b] == NONE && !pret) {
            // A retention entry taken back at its isolation step raises iso for that one cycle only, with no
            // retained cycle and no wake. A gating bank taken back with switch_en still high wakes from four cycles
            // before iso falls, so its iso stays high longer.
            const long decided = iso_rise_[c][b] - 4;
            if (cycle - iso_rise_[c][b] == 1) {
              check_abandon(c, b, decided);
            } else {
              s_.takebacks++;
              if (counting_) count_[4]++;
            }
          }
          if (trans_[c][b] == WAKE) {
            const int w = static_cast<int>(cycle - trans_start_[c][b]);
            const int d = ack_delay_[c][b];
            const int want = std::max(k_.wake_cycles, d + 3);
            if (d <= 1) {
              s_.wakes_fast++;
              s_.wake_max_fast = std::max(s_.wake_max_fast, w);
            } else {
              s_.wake_max_slow = std::max(s_.wake_max_slow, w);
            }
            if (w != want)
              fail("bank " + std::to_string(b) + (c ? " FP" : " integer") + " woke in " + std::to_string(w) +
                   " cycles with the acknowledge " + std::to_string(d) + " cycles after the enable, expected " +
                   std::to_string(want));
          } else if (trans_[c][b] == EXIT) {
            const int x = static_cast<int>(cycle - trans_start_[c][b]);
            s_.exits++;
            s_.exit_max = std::max(s_.exit_max, x);
            if (x != k_.exit_bound)
              fail("bank " + std::to_string(b) + (c ? " FP" : " integer") + " on " + std::to_string(x) +
                   " cycles after ret fell, expected " + std::to_string(k_.exit_bound));
          }
          trans_[c][b] = NONE;
        }
        if (en && !pen && !piso) fail("bank " + std::to_string(b) + (c ? " FP" : " integer") + " powered up while not isolated");
        if (!en && pen && !piso)
          fail("bank " + std::to_string(b) + (c ? " FP" : " integer") +
               " switched off without iso high in the cycle before");
      }

      // levels
      if (!en && !iso) fail("bank " + std::to_string(b) + (c ? " FP" : " integer") + " switched off and not isolated");
      if (ret && !(iso && en))
        fail("bank " + std::to_string(b) + (c ? " FP" : " integer") + " ret high without iso and switch_en");
      int owners = 0;
      const int n = live(c, b, &owners);
      if (!en && n > 0 && takeback_off(cycle, c, b))
        s_.live_while_off++;
      else if (!en && n > 0)
        fail("bank " + std::to_string(b) + (c ? " FP" : " integer") + " switched off while it holds " +
             std::to_string(n) + " live registers");
      // A retained bank that loses its stalled owner exits: ret falls two cycles after the stall input falls,
      // or three after the model frees the last register, since the design frees it a cycle after the release.
      if (ret) {
        const bool owned = popcount(static_cast<uint64_t>(owners)) == 1;
        const bool owner_stalled = owned && (p.lm & static_cast<uint64_t>(owners));
        if (owner_stalled) {
          owner_low_[c][b] = -1;
        } else {
          if (owner_low_[c][b] < 0) owner_low_[c][b] = cycle;
          if (cycle - owner_low_[c][b] >= 3)
            fail("bank " + std::to_string(b) + (c ? " FP" : " integer") + " still retained " +
                 std::to_string(cycle - owner_low_[c][b]) + " cycles after it lost its stalled owner");
        }
      } else {
        owner_low_[c][b] = -1;
      }
      if (!iso && !(p.ack[c] >> b & 1)) {
        s_.on_ack_low++;
        if (k_.ack_transport > 0)
          fail("bank " + std::to_string(b) + (c ? " FP" : " integer") +
               " not isolated while its switch acknowledge is low");
      }
      if (results_now_[c][b] >= std::min(4, cfg_->wb_ports[c])) last_burst_[c][b] = cycle;
      if (results_now_[c][b] && iso && en && !ret && last_burst_[c][b] == cycle) s_.burst_results++;
      results_now_[c][b] = 0;
    }

    // policy
    if (cycle >= policy_cycle_ + k_.settle + k_.ack_rise_max) {
      if (!gate_en_ && (p.en[c] & mask) != mask)
        fail(std::string(c ? "FP" : "integer") + " bank gated " + std::to_string(cycle - policy_cycle_) +
             " cycles after GATE_EN was cleared");
      if (!ret_en_ && p.ret[c])
        fail(std::string(c ? "FP" : "integer") + " bank retained " + std::to_string(cycle - policy_cycle_) +
             " cycles after RET_EN was cleared");
      if (!gate_en_ && !ret_en_ && p.iso[c])
        fail(std::string(c ? "FP" : "integer") + " bank not on " + std::to_string(cycle - policy_cycle_) +
             " cycles after GATE_EN and RET_EN were cleared");
    }
  }

  for (int c = 0; c < 2; c++)
    for (int b = 0; b < nb; b++) {
      hist_.back().waking[c] |= static_cast<uint64_t>(trans_[c][b] == WAKE) << b;
      hist_.back().exiting[c] |= static_cast<uint64_t>(trans_[c][b] == EXIT) << b;
    }

  if (k_.check_wakes && prev && !prev->reset)
    for (int c = 0; c < 2; c++) {
      const int started = popcount(p.en[c] & ~prev->en[c] & ~takeback_now_[c] & mask);
      const bool settled = cycle - reset_end_ >= 32 + k_.ack_rise_max && cycle - policy_cycle_ >= k_.settle + 8;
      if (started > 0 && settled) wake_pending_.push_back({cycle, c, -1, started, cycle - 2});
      if (settled) short_pending_.push_back({cycle, c});
    }

  // WINDOW FIGURES
  if (in_window_) {
    s_.window_cycles++;
    for (int c = 0; c < 2; c++) {
      s_.bank_cycles[c] += nb;
      s_.gated_cycles[c] += popcount(~p.en[c] & mask);
      s_.ret_cycles[c] += popcount(p.ret[c] & mask);
    }
    int occ = 0;
    for (int b = 0; b < nb; b++) occ += live(0, b, nullptr);
    s_.occupancy_sum += occ;
    s_.occupancy_max = std::max(s_.occupancy_max, occ);
  }
  if (counting_) {
    count_[0] += popcount(~p.en[0] & mask);
    count_[1] += popcount(~p.en[1] & mask);
    count_[2] += popcount(p.ret[0] & mask);
    count_[3] += popcount(p.ret[1] & mask);
  }
}

// HARNESS EVENTS
void AlpPower::on_alloc(long cycle, int cls, int tag) {
  if (!cfg_->tag_in_range(cls, tag)) return;
  const int b = cfg_->bank_of(tag);
  const uint64_t en = cls ? get_field(top_->pw_fp_switch_en, b, 1) : get_field(top_->pw_int_switch_en, b, 1);
  const uint64_t ret = cls ? get_field(top_->pw_fp_ret, b, 1) : get_field(top_->pw_int_ret, b, 1);
  if (!en && !ret && takeback_off(cycle, cls, b))
    s_.alloc_takeback++;
  else if (!en || ret)
    fail(std::string("new ") + (cls ? "FP" : "integer") + " tag " + std::to_string(tag) + " in bank " +
         std::to_string(b) + (en ? " that is retained" : " that is switched off"));
  if (en_rise_[cls][b] >= 0 && cycle - en_rise_[cls][b] <= 12 && short_at_rise_[cls][b]) s_.forced_allocs++;
  if (!ack_[cls][b]) s_.alloc_ack_low++;
}

void AlpPower::on_result(long cycle, int cls, int tag) {
  if (!cfg_->tag_in_range(cls, tag)) return;
  const int b = cfg_->bank_of(tag);
  results_now_[cls][b]++;
  last_result_[cls][b] = cycle;
  const uint64_t iso = cls ? get_field(top_->pw_fp_iso, b, 1) : get_field(top_->pw_int_iso, b, 1);
  const uint64_t ret = cls ? get_field(top_->pw_fp_ret, b, 1) : get_field(top_->pw_int_ret, b, 1);
  if (ret)
    s_.ret_results++;
  else if (iso)
    s_.wake_results++;
}

void AlpPower::on_read(long cycle, int cls, int tag) {
  if (!cfg_->tag_in_range(cls, tag)) return;
  last_read_[cls][cfg_->bank_of(tag)] = cycle;
}

// A run of blamed cycles longer than the limit fails the test once
void AlpPower::on_wait(long cycle, bool waiting, bool blamed, bool counted) {
  if (blamed && !counted) s_.wake_stall_window++;
  if (blamed && counted) {
    wait_run_++;
    s_.wake_stall_cycles++;
    s_.wake_stall_max = std::max(s_.wake_stall_max, wait_run_);
    if (k_.wake_stall_limit > 0 && wait_run_ == k_.wake_stall_limit + 1)
      fail("wake stall of more than " + std::to_string(k_.wake_stall_limit) + " cycles, from cycle " +
           std::to_string(cycle - wait_run_ + 1));
  } else {
    wait_run_ = 0;
  }
  if (waiting && !blamed) {
    other_run_++;
    s_.other_stall_max = std::max(s_.other_stall_max, other_run_);
  } else {
    other_run_ = 0;
  }
}

bool AlpPower::isolated_since(int cls, int bank, long since) const {
  const uint64_t iso = cls ? get_field(top_->pw_fp_iso, bank, 1) : get_field(top_->pw_int_iso, bank, 1);
  if (!iso || since < cycle_ - 60) return false;
  for (long x = since; x <= cycle_; x++) {
    const Ports* q = at(x);
    if (!q || !(q->iso[cls] >> bank & 1)) return false;
  }
  return true;
}

bool AlpPower::offered(int cls, int bank) const {
  const bool en = cur_.en[cls] >> bank & 1, iso = cur_.iso[cls] >> bank & 1, ret = cur_.ret[cls] >> bank & 1;
  return en && !ret && (!iso || trans_[cls][bank] != NONE);
}

void AlpPower::policy(long cycle, bool gate_en, bool ret_en) {
  if (!gate_en && gate_en_ && any_gated()) s_.toggles_gated++;
  if (!ret_en && ret_en_ && any_retained()) s_.toggles_retained++;
  gate_en_ = gate_en;
  ret_en_ = ret_en;
  policy_cycle_ = cycle;
}

// counts of the cycles from the CLEAR access phase to the one before the FREEZE access phase
void AlpPower::counters_start(long cycle) {
  (void)cycle;
  counting_ = true;
  for (long& v : count_) v = 0;
}

void AlpPower::counters_stop(long cycle) {
  (void)cycle;
  counting_ = false;
  for (int i = 0; i < 5; i++) s_.port_counts[i] = count_[i];
}

void AlpPower::counters_resume(long cycle) {
  (void)cycle;
  counting_ = true;
}

void AlpPower::counters_read(const uint32_t* values) {
  for (int i = 0; i < 5; i++) s_.counters[i] = values[i];
  s_.counters_read = true;
  static const char* names[5] = {"gated integer bank-cycles", "gated FP bank-cycles", "retained integer bank-cycles",
                                 "retained FP bank-cycles", "bank wakes"};
  for (int i = 0; i < 5; i++)
    if (static_cast<long>(values[i]) != s_.port_counts[i])
      fail(std::string("counter of ") + names[i] + " reads " + std::to_string(values[i]) + ", ports give " +
           std::to_string(s_.port_counts[i]));
}

// FOUR-PHASE SWITCH HANDSHAKE
// The enable may rise only once the acknowledge has read low through the synchronizer and the output flop.
void AlpPower::check_enable_rise(long cycle, int cls, int bank) {
  const Ports* prev = at(cycle - 1);
  const int x = k_.ack_sync + 1;
  const Ports* q = at(cycle - x);
  if (q && (q->ack[cls] >> bank & 1))
    fail("bank " + std::to_string(bank) + (cls ? " FP" : " integer") + " switch_en rose with the acknowledge high " +
         std::to_string(x) + " cycles before");
}

// SHORTFALL, SPARE CAPACITY AND GATING
// Held candidates are not on the ports. In a base cycle v they are the candidates of the group in the second
// rename stage (shown in v+1) and of the group shown in v, whose events reach the allocator in v+1. The new tags
// of the group shown in v+1 are held candidates of known banks. A destination of either group that took no new tag
// (an eliminated move or a zero idiom) and the destinations of a group that a redirect in v may have killed in the
// second rename stage are candidates of unknown bank, if they were taken at all. The low figures count each of them
// as held and taking one from the spare capacity, the high figures count none. The new tags of the group shown in v
// are live in v, so they are not taken off again.
AlpPower::Held& AlpPower::held_at(long cycle) {
  for (Held& h : held_)
    if (h.cycle == cycle) return h;
  held_.emplace_back();
  Held& h = held_.back();
  h.cycle = cycle;
  for (int c = 0; c < 2; c++) h.new_tags[c].assign(cfg_->num_banks, 0);
  while (held_.size() > 32) held_.pop_front();
  return held_.back();
}

const AlpPower::Held* AlpPower::held_find(long cycle) const {
  for (const Held& h : held_)
    if (h.cycle == cycle) return &h;
  return nullptr;
}

void AlpPower::note_shown(long cycle) { held_at(cycle).shown = true; }

void AlpPower::note_new_tag(long cycle, int cls, int tag) { held_at(cycle).new_tags[cls][cfg_->bank_of(tag)]++; }

void AlpPower::note_no_tag(long cycle, int cls) { held_at(cycle).no_tag[cls]++; }

void AlpPower::note_kill(long cycle, int groups, const int* rn2_dst, const int* need) {
  Held& h = held_at(cycle);
  h.killed_groups += groups;
  for (int c = 0; c < 2; c++) {
    h.killed_rn2[c] += rn2_dst[c];
    h.killed_need[c] = std::max(h.killed_need[c], need[c]);
  }
}

// CAPACITY FLOORS
bool AlpPower::floor_refused(uint32_t addr, uint32_t data, uint32_t strb) const {
  const int index = floor_index(addr);
  if (index < 0) return false;
  uint32_t old_value = floor_reg_[index];
  for (const FloorWrite& w : floor_pending_)
    if (w.index == index) old_value = w.value;
  uint32_t value = 0;
  return !floor_write(old_value, data, strb, &value);
}

bool AlpPower::apb_write(long cycle, uint32_t addr, uint32_t data, uint32_t strb, bool pslverr) {
  const int index = floor_index(addr);
  if (index < 0) return true;
  const bool refused = floor_refused(addr, data, strb);
  static const char* names[kFloorRegs] = {"FLOOR_INT", "FLOOR_FP", "FLOOR_INT_LM", "FLOOR_FP_LM"};
  if (refused != pslverr) {
    char buf[200];
    std::snprintf(buf, sizeof buf, "%s write of 0x%08x (strobes %x) %s PSLVERR, the register map %s it", names[index],
                  data, strb, pslverr ? "answered with" : "answered without", refused ? "refuses" : "takes");
    fail(buf);
  }
  if (refused) {
    s_.floor_refused++;
    return false;
  }
  uint32_t old_value = floor_reg_[index];
  for (const FloorWrite& w : floor_pending_)
    if (w.index == index) old_value = w.value;
  uint32_t value = 0;
  floor_write(old_value, data, strb, &value);
  // the units see a control write from the cycle after its access phase
  floor_pending_.push_back({cycle + 1, index, value});
  s_.floor_writes++;
  return true;
}

// A decision in X takes the pair from the stall input of X-2 and the floor registers as the units saw them in X-1
// (a write's access phase in A counts from the decisions of A+2).
AlpPower::FloorRange AlpPower::floors(long decision, int cls) const {
  FloorRange r;
  const Ports* regs = at(decision - 1);
  const Ports* stall = at(decision - 2);
  if (!regs || !stall) return r;
  r.long_miss = stall->lm != 0;
  const uint32_t v = regs->floor[cls + (r.long_miss ? 2 : 0)];
  r.gate_lo = r.gate_hi = floor_gate(v);
  r.wake_lo = r.wake_hi = floor_wake(v);
  r.known = true;
  return r;
}

// The lowest spare capacity that an offer can leave: each counted bank gives clamp(f - o - 2, 0, 2) for an offer of
// o registers, at least known and at most two or f, with at most budget registers offered beyond the known ones.
static int spare_min(const std::vector<int>& f, const std::vector<int>& known, const std::vector<char>& counted,
                     int budget) {
  auto spare = [](int free_regs, int offer) { return std::min(std::max(free_regs - offer - 2, 0), 2); };
  budget = std::max(budget, 0);
  std::vector<int> best(budget + 1, 0);  // largest drop for each number of extra registers
  int base = 0;
  for (size_t b = 0; b < f.size(); b++) {
    if (!counted[b]) continue;
    const int k0 = std::min(known[b], std::min(2, f[b]));
    base += spare(f[b], k0);
    const int room = std::max(0, std::min(2, f[b]) - k0);
    std::vector<int> next = best;
    for (int used = 0; used <= budget; used++)
      for (int extra = 1; extra <= room && used + extra <= budget; extra++)
        next[used + extra] = std::max(next[used + extra], best[used] + spare(f[b], k0) - spare(f[b], k0 + extra));
    best.swap(next);
  }
  return base - *std::max_element(best.begin(), best.end());
}

// A bank is gated for the manager once the acknowledge has read low through the synchronizer
bool AlpPower::gated_sure(long cycle, int cls, int bank) const {
  for (long x = cycle - 4; x <= cycle; x++) {
    const Ports* q = at(x);
    if (!q || (q->en[cls] >> bank & 1)) return false;
    if (x <= cycle - 2 && (q->ack[cls] >> bank & 1)) return false;
  }
  return true;
}

// A bank closing or closed for gating in the base cycle and not yet gated, whose switch_en rises or whose iso falls
// in the twelve cycles after, with no retention in between: a wake may have taken it back in the base cycle.
bool AlpPower::maybe_taken_back(long base, int cls, int bank) const {
  const Ports* q = at(base);
  if (!q || !(q->iso[cls] >> bank & 1) || (q->ret[cls] >> bank & 1)) return false;
  if ((q->waking[cls] | q->exiting[cls]) >> bank & 1) return false;
  if (gated_sure(base, cls, bank)) return false;
  for (long x = base + 1; x <= std::min(cycle_, base + 12); x++) {
    const Ports* r = at(x);
    const Ports* before = at(x - 1);
    if (!r || !before || (r->ret[cls] >> bank & 1)) return false;
    if ((r->en[cls] & ~before->en[cls]) >> bank & 1) return true;
    if ((before->iso[cls] & ~r->iso[cls]) >> bank & 1) return true;
  }
  return false;
}

// A bank taken back while its switch_en is low may hold live registers and take allocations until switch_en
// rises, in the cycle after the synchronized acknowledge first reads low (three cycles after it falls)
bool AlpPower::takeback_off(long cycle, int cls, int bank) const {
  const bool ack_low = ack_low_seen_[cls][bank] == cycle_;
  if (!ack_low) return true;
  return cycle < ack_low_from_[cls][bank] + k_.ack_sync + 1;
}

bool AlpPower::iso_rose_in(int cls, int bank, long from, long to) const {
  for (long x = from; x <= to; x++) {
    const Ports* r = at(x);
    const Ports* before = at(x - 1);
    if (r && before && ((r->iso[cls] & ~before->iso[cls]) >> bank & 1)) return true;
  }
  return false;
}

bool AlpPower::ret_rose_in(int cls, int bank, long from, long to) const {
  for (long x = from; x <= to; x++) {
    const Ports* r = at(x);
    const Ports* before = at(x - 1);
    if (r && before && ((r->ret[cls] & ~before->ret[cls]) >> bank & 1)) return true;
  }
  return false;
}

// A retention entry decided in Y-3 to Y-1 and abandoned by Y never raises iso. The ports show only that the bank
// was on, so it may have been closing in Y when retention was enabled, a thread's stall input was high in the cycle
// before such a decision, the bank held live registers, and no thread that was not stalled owns it now.
bool AlpPower::may_be_closing_ret(long decision, int cls, int bank) const {
  if (!ret_en_ || bank >= 8) return false;
  const Ports* y = at(decision);
  if (!y || !(y->en[cls] >> bank & 1) || (y->iso[cls] >> bank & 1) || (y->ret[cls] >> bank & 1)) return false;
  if (iso_rose_in(cls, bank, decision + 1, decision + 3)) return false;
  uint64_t stalled = 0;
  for (long x = decision - 4; x <= decision - 2; x++) {
    const Ports* q = at(x);
    if (!q) return true;
    stalled |= q->lm;
  }
  if (!stalled) return false;
  const FreeView* v = view_at(decision - 1);
  if (v && static_cast<int>(v->free_regs[cls].size()) > bank && v->free_regs[cls][bank] == cfg_->bank_regs[cls])
    return false;
  int owners = 0;
  live(cls, bank, &owners);
  return (static_cast<uint64_t>(owners) & ~stalled) == 0;
}

// A retained or closing bank may leave in Y for a cause of its own: a read or a result for it in the twelve cycles
// before (left to the replay checks), its stalled owner gone (stall input low or registers released from Y-3 on), or
// the retention policy off or written within the settle time.
bool AlpPower::own_exit(long decision, int cls, int bank) const {
  if (last_read_[cls][bank] >= decision - 12 || last_result_[cls][bank] >= decision - 12) return true;
  if (!ret_en_ || decision - policy_cycle_ < k_.settle + 8) return true;
  if (owner_low_[cls][bank] >= 0) return true;
  int owners = 0;
  live(cls, bank, &owners);
  if (popcount(static_cast<uint64_t>(owners)) != 1) return true;
  for (long x = decision - 3; x <= decision + 1; x++) {
    const Ports* q = at(x);
    if (!q || !(q->lm & static_cast<uint64_t>(owners))) return true;
  }
  return false;
}

// A retention entry decided in X that never reached ret was abandoned. The rules allow that for a shortfall wake,
// when a group waited in the first rename stage in a base cycle of a decision in X+1 to X+4, and for a held
// candidate of the bank, whose tag shows on the output from X+2 on.
void AlpPower::check_abandon(int cls, int bank, long decided) {
  s_.ret_abandons++;
  for (long base = decided; base <= decided + 3; base++)
    if (group_waited(base)) return;
  for (long x = decided + 1; x <= decided + 6; x++) {
    const Held* h = held_find(x);
    if (h && static_cast<int>(h->new_tags[cls].size()) > bank && h->new_tags[cls][bank] > 0) return;
  }
  fail("bank " + std::to_string(bank) + (cls ? " FP" : " integer") + " abandoned its retention entry of cycle " +
       std::to_string(decided) + " with no group waiting in the first rename stage and no new tag in it");
}

int AlpPower::offered_at(long cycle, int cls, int bank) const {
  const Ports* q = at(cycle);
  if (!q) return -1;
  const bool en = q->en[cls] >> bank & 1, iso = q->iso[cls] >> bank & 1, ret = q->ret[cls] >> bank & 1;
  const bool moving = (q->waking[cls] | q->exiting[cls]) >> bank & 1;
  return en && !ret && (!iso || moving) ? 1 : 0;
}

// Groups in the first rename stage of the base cycle: accepted before it, less the one shown in the cycle after
int AlpPower::rn1_count(long base) const {
  const FreeView* view = view_at(base);
  if (!view) return -1;
  const Held* next = held_find(base + 1);
  return view->rn1_groups - (next && next->shown ? 1 : 0);
}

// Banks on or waking in the base cycle. A bank whose iso rises in the three cycles after was decided for gating or
// retention by then and is closing, not offered. A bank leaving retention is offered too, so only the high figures
// count it, and so is a gating bank that a wake may have taken back. A gating entry that is abandoned never raises
// iso, so the low figures also leave out every bank whose gating the rule allowed in one of the three cycles before
// the base. The spare capacity takes out the offer of the base cycle, which the ports do not show: the new tags of
// the group shown two cycles later came from it, and the low figures add the worst placement of the rest of a full
// offer (the rename width, at most two per bank).
AlpPower::Figures AlpPower::figures(long base, int cls, bool low, int exclude) const {
  Figures f;
  const FreeView* view = view_at(base);
  const Ports* q = at(base);
  const Ports* d = at(base + 1);
  if (!view || !q || !d || static_cast<int>(view->free_regs[cls].size()) != cfg_->num_banks) return f;
  const Held* now = held_find(base);
  const Held* next = held_find(base + 1);
  const Held* after = held_find(base + 2);
  const int nb = cfg_->num_banks;
  std::vector<int> unheld(nb, 0), released(nb, 0), known(nb, 0);
  std::vector<char> counted(nb, 0), unseen(nb, 0);
  for (int o = 0; o < nb; o++) {
    if (!(d->en[cls] >> o & 1)) f.gated++;
    const bool on = (q->en[cls] >> o & 1) && !(q->iso[cls] >> o & 1) && !(q->ret[cls] >> o & 1);
    const bool moving = (q->waking[cls] | q->exiting[cls]) >> o & 1;
    bool closing = false;
    for (long x = base + 1; x <= base + 3; x++) {
      const Ports* r = at(x);
      const Ports* before = at(x - 1);
      if (!r || !before) return f;
      if ((r->iso[cls] >> o & 1) && !(before->iso[cls] >> o & 1)) closing = true;
    }
    const bool takeback = maybe_taken_back(base, cls, o);
    f.takeback_banks += takeback;
    const int free_regs = view->free_regs[cls][o];
    if (((!on || closing) && !moving) && free_regs > 0 && o != exclude) f.available++;
    const bool is_counted = (on && !closing) || (q->waking[cls] >> o & 1) ||
                            (!low && ((q->exiting[cls] >> o & 1) || takeback));
    if (!is_counted || o == exclude) continue;
    const int held = next ? next->new_tags[cls][o] : 0;
    unheld[o] = std::max(free_regs - held, 0);
    released[o] = std::max(free_regs + view->just_freed[cls][o] - held, 0);
    known[o] = after ? after->new_tags[cls][o] : 0;
    counted[o] = 1;
    f.free_unseen += free_regs;
    if (low && on && !moving && may_be_closing(base, cls, o)) {
      f.unseen_banks++;
      unseen[o] = 1;
      continue;
    }
    f.free_regs += free_regs;
    f.free_released += free_regs + view->just_freed[cls][o];
    f.capacity += std::min(unheld[o], 2);
  }
  int taken = 0;
  for (int o = 0; o < nb; o++) taken += counted[o] ? std::min(known[o], 2) : 0;
  const int budget = low ? cfg_->rn_width - taken : 0;
  std::vector<char> seen(counted);
  for (int o = 0; o < nb; o++) seen[o] = counted[o] && !unseen[o];
  f.spare = spare_min(unheld, known, seen, budget);
  f.spare_released = spare_min(released, known, seen, budget);
  f.spare_unseen = spare_min(unheld, known, counted, budget);
  if (low) {
    int unknown = 0;
    if (now) unknown += now->no_tag[cls];
    if (next) unknown += next->no_tag[cls];
    if (now && !(next && next->shown)) unknown += now->killed_rn2[cls];
    f.spare -= unknown;
    f.spare_released -= unknown;
    f.spare_unseen -= unknown;
    f.capacity -= unknown;
  }
  f.known = true;
  return f;
}

const FreeView* AlpPower::view_at(long cycle) const {
  for (const FreeView& v : views_)
    if (v.cycle == cycle) return &v;
  return nullptr;
}

// Gating decided in X in base-3 to base-1 leaves the bank closing, and out of both figures, in the base cycle. The
// ports show it only if the entry goes on to raise iso. Every rule of a gate decision that the harness can see is
// checked: the policy, the bank on and without a live register for GATE_DELAY cycles, no held candidate of known
// bank in it, and the high figures of X-1 at their floors without it.
bool AlpPower::may_be_closing(long base, int cls, int bank) const {
  if (!gate_en_ || base - policy_cycle_ < k_.settle + 8 || bank >= 8) return false;
  const long delay = k_.gate_delay >= 0 ? k_.gate_delay : 64;
  for (long x = base - 3; x <= base - 1; x++) {
    const Ports* q = at(x);
    const FreeView* v = view_at(x);
    if (!q || !v || static_cast<int>(v->empty_since[cls].size()) != cfg_->num_banks) continue;
    if (q->on_since[cls][bank] < 0 || q->on_since[cls][bank] > x - delay) continue;
    if (v->empty_since[cls][bank] < 0 || v->empty_since[cls][bank] > x - delay) continue;
    const Held* rn2 = held_find(x + 1);
    if (rn2 && rn2->new_tags[cls][bank]) continue;
    const Figures before = figures(x - 1, cls, false, bank);
    const FloorRange fl = floors(x, cls);
    if (!before.known || !fl.known) continue;
    if (before.free_regs >= headroom() && before.spare >= fl.gate_lo) return true;
  }
  return false;
}

// A gate, retention, wake or exit decision of the file in the base cycle, as far as the ports show it. A
// switch_en rise of a bank that was not surely gated may be the late rise of a bank taken back in an earlier
// decision, once its acknowledge reads low, so it is not taken as a decision of the base cycle.
bool AlpPower::decided_in(long base, int cls) const {
  const Ports* wake = at(base + 1);
  const Ports* wake_before = at(base);
  const Ports* entry = at(base + 4);
  const Ports* entry_before = at(base + 3);
  if (wake && wake_before) {
    const uint64_t rise = wake->en[cls] & ~wake_before->en[cls];
    for (int b = 0; b < cfg_->num_banks; b++)
      if ((rise >> b & 1) && gated_sure(base, cls, b)) return true;
    if (~wake->ret[cls] & wake_before->ret[cls]) return true;
  }
  return entry && entry_before && (entry->iso[cls] & ~entry_before->iso[cls]);
}

// A group accepted before the base cycle and neither shown in the two cycles after it nor killed later than the
// base cycle stayed in the first rename stage. Whether it waited for registers or for credit or checkpoints is not
// on the ports, so any such group counts.
bool AlpPower::group_waited(long base) const {
  const FreeView* view = nullptr;
  for (const FreeView& v : views_)
    if (v.cycle == base) view = &v;
  if (!view) return true;
  int groups = view->rn1_groups;
  const Held* now = held_find(base);
  if (now) groups += now->killed_groups;
  int moved = 0;
  for (long x = base + 1; x <= base + 2; x++) {
    const Held* h = held_find(x);
    moved += h && h->shown;
  }
  return groups > moved;
}

// Banks of one file whose wake starts in C, decided in C-1 on the figures of C-2, gating banks taken back left
// out: at most the k gated banks that bring the free registers to GATE_HEADROOM and the spare capacity to the wake
// floor in force, counted low, and for a waiting group at least one and at most the banks that cover the largest
// shortfall it can have at two registers each. A group killed in the base cycle was still in the first rename stage
// then, so its need counts too.
void AlpPower::check_wake_count(long cycle, int cls, int started) {
  const long base = cycle - 2;
  const Figures f = figures(base, cls, true);
  const FloorRange fl = floors(base + 1, cls);
  if (!f.known || !fl.known) {
    fail("no free register view for the wakes of cycle " + std::to_string(cycle));
    return;
  }
  int k = 0;
  while (k < f.gated && (f.free_regs + k * cfg_->bank_regs[cls] < headroom() || f.spare + 2 * k < fl.wake_hi)) k++;
  int allowed = decided_in(base, cls) ? 0 : k;
  if (group_waited(base)) {
    const FreeView* view = view_at(base);
    const Held* killed = held_find(base);
    const int need = std::max(view ? view->need_max[cls] : cfg_->rn_width, killed ? killed->killed_need[cls] : 0);
    const int cover = (std::max(need - std::max(f.capacity, 0), 0) + 1) / 2;
    allowed = std::max(k, std::max(cover, 1));
  }
  if (started > allowed)
    fail(std::to_string(started) + (cls ? " FP" : " integer") + " banks started waking in cycle " +
         std::to_string(cycle) + " where the figures of cycle " + std::to_string(base) + " (free registers " +
         std::to_string(f.free_regs) + ", spare capacity " + std::to_string(f.spare) + ", wake floor " +
         std::to_string(fl.wake_hi) + ") allow " + std::to_string(allowed));
}

void AlpPower::note_free(const FreeView& view) {
  const FreeView* last = views_.empty() ? nullptr : &views_.back();
  FreeView v = view;
  for (int c = 0; c < 2; c++) {
    v.empty_since[c].assign(cfg_->num_banks, -1);
    for (int b = 0; b < cfg_->num_banks; b++) {
      if (v.free_regs[c][b] != cfg_->bank_regs[c]) continue;
      const bool run = last && last->cycle == v.cycle - 1 && static_cast<int>(last->empty_since[c].size()) > b &&
                       last->empty_since[c][b] >= 0;
      v.empty_since[c][b] = run ? last->empty_since[c][b] : v.cycle;
    }
  }
  views_.push_back(v);
  while (views_.size() > 24) views_.pop_front();
}

// Reads and results for the bank in the twelve cycles before its wake are left to the replay checks. A gating bank
// taken back may have been decided in any cycle from its gating decision on, so its check looks for a cause in every
// base cycle from then.
void AlpPower::start_wake(long cycle, int cls, int bank, bool takeback) {
  if (cycle - burst_start_[cls] > k_.wake_cycles + k_.ack_rise_max) {
    burst_start_[cls] = cycle;
    burst_banks_[cls] = 0;
    s_.wake_bursts++;
  }
  burst_banks_[cls]++;
  s_.wake_burst_max = std::max(s_.wake_burst_max, burst_banks_[cls]);
  if (cycle - reset_end_ < 32 + k_.ack_rise_max || cycle - policy_cycle_ < k_.settle + 8) return;
  if (last_read_[cls][bank] >= cycle - 12 || last_result_[cls][bank] >= cycle - 12) return;
  long first_base = cycle - 2;
  if (takeback) first_base = std::max(cycle - 14, std::min(cycle - 2, iso_rise_[cls][bank] - 5));
  wake_pending_.push_back({cycle, cls, bank, 1, first_base});
}

// A wake decided in Y = C-1 answers a shortfall in Y-1 with no decision of the file in Y-1, or a group that waited
// in the first rename stage in Y-1.
void AlpPower::check_wake(long cycle, int cls, int bank, long first_base) {
  s_.wake_checks++;
  Figures f;
  FloorRange fl;
  bool shortfall = false;
  bool decided = false;
  long base = first_base;
  for (; base <= cycle - 2; base++) {
    f = figures(base, cls, true);
    fl = floors(base + 1, cls);
    if (!f.known || !fl.known) {
      fail("no free register view for the wake of bank " + std::to_string(bank) + (cls ? " FP" : " integer"));
      return;
    }
    s_.lm_decisions += fl.long_miss && base == cycle - 2;
    shortfall = f.free_regs < headroom() || f.spare < fl.wake_hi;
    decided = decided_in(base, cls);
    if (shortfall && !decided) {
      s_.wake_checks_freed += f.free_released >= headroom() && f.spare_released >= fl.wake_hi;
      s_.wake_checks_unseen += f.free_unseen >= headroom() && f.spare_unseen >= fl.wake_hi;
      return;
    }
    if (group_waited(base)) {
      s_.wake_checks_waiting++;
      return;
    }
  }
  base = cycle - 2;
  // what the block may have counted that the rule does not: candidates of the group shown in the cycle before the
  // base that took no new tag
  const Held* before = held_find(base - 1);
  const int unused = before ? before->no_tag[cls] : 0;
  fail("bank " + std::to_string(bank) + (cls ? " FP" : " integer") + " started waking with no shortfall: in cycle " +
       std::to_string(base) + " the free registers were " + std::to_string(f.free_regs) + " and the spare capacity " +
       std::to_string(f.spare) + " against the wake floor " + std::to_string(fl.wake_hi) +
       (shortfall ? ", with a decision of the file in that cycle" : "") +
       ", and no group waited in the first rename stage (destinations of the file without a new tag in the group " +
       "shown in cycle " + std::to_string(base - 1) + ": " + std::to_string(unused) +
       (first_base < base ? "; a gating bank taken back, base cycles from " + std::to_string(first_base) : "") + ")");
}

// A bank whose switch_en falls in E was decided for gating in X = E-5 on the figures of X-1, which less one bank
// size and two must still reach GATE_HEADROOM and the gating floor in force. The high figures are used.
void AlpPower::check_gate(long cycle, int cls, int bank) {
  const long base = cycle - 6;
  const Figures f = figures(base, cls, false, bank);
  const FloorRange fl = floors(base + 1, cls);
  s_.gate_checks++;
  if (!f.known || !fl.known) {
    fail("no free register view for the gating of bank " + std::to_string(bank) + (cls ? " FP" : " integer"));
    return;
  }
  s_.lm_decisions += fl.long_miss;
  if (f.free_regs < headroom() || f.spare < fl.gate_lo)
    fail("bank " + std::to_string(bank) + (cls ? " FP" : " integer") + " gated in cycle " + std::to_string(cycle - 5) +
         " on the figures of cycle " + std::to_string(base) + ": free registers " + std::to_string(f.free_regs) +
         " and spare capacity " + std::to_string(f.spare) + " of the other banks are less than GATE_HEADROOM and the gating floor " +
         std::to_string(fl.gate_lo) + (fl.long_miss ? " (long-miss pair possible)" : "") +
         " (registers of the counted banks released in cycle " + std::to_string(base - 1) +
         ", still live in " + std::to_string(base) + ": " + std::to_string(f.free_released - f.free_regs) + ")");
}

// A bank whose ret rises in R was decided for retention in X = R-5 on the figures of X-1. The spare capacity of
// the other banks must reach the gating floor in force. The high figures are used.
void AlpPower::check_retention(long cycle, int cls, int bank) {
  const long base = cycle - 6;
  if (iso_rise_[cls][bank] != cycle - 1) return;
  const Figures f = figures(base, cls, false, bank);
  const FloorRange fl = floors(base + 1, cls);
  s_.ret_checks++;
  if (!f.known || !fl.known) {
    fail("no free register view for the retention of bank " + std::to_string(bank) + (cls ? " FP" : " integer"));
    return;
  }
  s_.lm_decisions += fl.long_miss;
  if (f.spare < fl.gate_lo)
    fail("bank " + std::to_string(bank) + (cls ? " FP" : " integer") + " retained in cycle " +
         std::to_string(cycle - 5) + " on the figures of cycle " + std::to_string(base) +
         ": the spare capacity without it is " + std::to_string(f.spare) + ", below the gating floor " +
         std::to_string(fl.gate_lo));
}

// Banks brought back by a decision in Y, as far as the ports show them: switch_en rising or ret falling in Y+1, or
// a bank in its gating handshake in Y whose switch_en rises or whose iso falls in Y+1 to Y+9 (a take-back waits for
// the acknowledge to read low, or lets iso fall in Y+5). Each bank is also classed by its rank group in Y: 1 in its
// gating handshake, 2 gated, 3 retained, 0 on or moving, -1 not sure.
int AlpPower::brought_banks(long decision, int cls, std::vector<char>& brought, std::vector<int>& group) const {
  const int nb = cfg_->num_banks;
  brought.assign(nb, 0);
  group.assign(nb, 0);
  const Ports* y = at(decision);
  const Ports* c = at(decision + 1);
  const Ports* back = at(decision - 2);
  if (!y || !c || !back) return -1;
  int count = 0;
  for (int o = 0; o < nb; o++) {
    bool abandoned = false;
    if (((c->en[cls] & ~y->en[cls]) | (y->ret[cls] & ~c->ret[cls])) >> o & 1) brought[o] = 1;
    const bool moving = (y->waking[cls] | y->exiting[cls]) >> o & 1;
    if (y->ret[cls] >> o & 1) {
      group[o] = 3;
    } else if (moving) {
      group[o] = 0;
    } else if (gated_sure(decision, cls, o)) {
      group[o] = 2;
    } else if (ret_rose_in(cls, o, decision + 1, decision + 4)) {
      // closing for retention, and retained later: ranked with the retained banks
      group[o] = 3;
    } else {
      const bool closing = iso_rose_in(cls, o, decision + 1, decision + 3);
      const bool isolated = y->iso[cls] >> o & 1;
      const bool handshake = isolated && ((y->en[cls] >> o & 1) || (back->ack[cls] >> o & 1));
      group[o] = closing || handshake ? 1 : isolated ? -1 : 0;
      // An entry that raised iso with switch_en high and never reached ret was a gating of an empty bank or a
      // retention entry of a bank with live registers abandoned in its last closing cycle
      if (closing || (isolated && (y->en[cls] >> o & 1))) {
        long decided = -1;
        for (long x = decision - 1; x >= decision - 12 && decided < 0; x--)
          if (iso_rose_in(cls, o, x + 4, x + 4)) decided = x;
        const FreeView* v = decided >= 0 ? view_at(decided - 1) : nullptr;
        if (!v || static_cast<int>(v->free_regs[cls].size()) <= o)
          group[o] = -1;
        else if (v->free_regs[cls][o] < cfg_->bank_regs[cls])
          group[o] = decided >= decision - 4 ? 3 : -1;
        // taken back by this decision only once iso is high, since an entry taken back earlier never raises it
        abandoned = group[o] == 3 && isolated;
      }
    }
    if (group[o] == 1 || group[o] == -1 || abandoned)
      for (long x = decision + 1; x <= std::min(cycle_, decision + 9) && !brought[o]; x++) {
        const Ports* r = at(x);
        const Ports* before = at(x - 1);
        if (!r || !before) break;
        if (((r->en[cls] & ~before->en[cls]) | (before->iso[cls] & ~r->iso[cls])) >> o & 1) brought[o] = 1;
      }
    count += brought[o];
  }
  return count;
}

// A group that waits in the first rename stage in v = C-2 for registers alone, whose need is above the highest group
// capacity the figures of v allow, is short by at least that much. The decision of C-1 must bring back banks that
// cover it at two registers each, as far as gating, gated and retained banks are left, in rank order: banks in their
// gating handshake, then gated banks, each in bank order, then retained banks with two free registers, then the
// retained banks with one, which share one rank and come back together. A retained bank with no free register in C-2
// takes no rank and must stay. A shortfall served in C-2 is not served again, so a decision that may have brought a
// bank back in C-2 is not judged. A bank closing for retention ranks as retained. A closing bank taken back before
// its iso rises does not show at the ports, so every bank with a free register whose gating or retention entry the
// rules may have allowed in the three cycles before the decision lowers the banks wanted by one, and is left out of
// the order.
void AlpPower::check_shortfall(long cycle, int cls) {
  const long base = cycle - 2;
  const long decision = cycle - 1;
  const FreeView* view = view_at(base);
  const Held* after = held_find(base + 2);
  if (!view || !view->young_only_registers || rn1_count(base) != 1) return;
  if (after && after->shown) return;
  const int need = view->young_need[cls];
  if (need <= 0) return;
  const Figures f = figures(base, cls, false);
  if (!f.known) return;
  const int shortfall = need - std::min(f.capacity, cfg_->rn_width);
  if (shortfall <= 0) return;

  std::vector<char> brought, earlier;
  std::vector<int> group, group_before;
  if (brought_banks(decision - 1, cls, earlier, group_before) != 0) return;
  const int count = brought_banks(decision, cls, brought, group);
  if (count < 0) return;
  s_.short_checks++;
  const int nb = cfg_->num_banks;
  int left = 0;
  int unseen = 0;
  for (int o = 0; o < nb; o++) {
    // a bank with no free register can be neither gating nor gated, and takes no rank when retained
    const bool ranked = view->free_regs[cls][o] > 0;
    left += group[o] != 0 && ranked;
    const Ports* q = at(decision);
    const bool on = q && (q->en[cls] >> o & 1) && !(q->iso[cls] >> o & 1) && !(q->ret[cls] >> o & 1);
    unseen += group[o] == 0 && on && ranked &&
              (may_be_closing(decision, cls, o) || may_be_closing_ret(decision, cls, o));
  }
  const int wanted = std::min((shortfall + 1) / 2, left) - unseen;
  s_.short_banks_max = std::max(s_.short_banks_max, static_cast<long>(count));
  char buf[360];
  if (count < wanted) {
    std::snprintf(buf, sizeof buf,
                  "%s group in the first rename stage in cycle %ld short by at least %d registers (need %d, group "
                  "capacity at most %d): the decision of cycle %ld brought back %d banks where %d were wanted",
                  cls ? "FP" : "integer", base, shortfall, need, f.capacity, decision, count, wanted);
    fail(buf);
    return;
  }

  // The retained and closing banks with one free register share one rank, so a decision that brings one of them
  // back brings back all. A bank read or written in the twelve cycles before may have left retention for a replay
  // instead, so it does not count as brought by the shortfall.
  int chain = 0;
  int chain_brought = 0;
  int chain_replay = 0;
  std::string chain_list;
  for (int o = 0; o < nb; o++) {
    if (group[o] != 3 || view->free_regs[cls][o] != 1) continue;
    const bool replay = own_exit(decision, cls, o);
    chain++;
    chain_brought += brought[o] && !replay;
    chain_replay += brought[o] && replay;
    chain_list += " " + std::to_string(o) + (brought[o] ? "*" : "");
  }
  if (chain_brought > 0) {
    s_.chain_checks++;
    if (chain > 1) s_.chain_checks_multi++;
    if (chain_brought + chain_replay < chain) {
      std::snprintf(buf, sizeof buf,
                    "%s shortfall decision of cycle %ld brought back part of the retained and closing banks with "
                    "one free register in cycle %ld (banks:%s; * brought back)",
                    cls ? "FP" : "integer", decision, base, chain_list.c_str());
      fail(buf);
      return;
    }
  }

  // A full retained or closing bank gives nothing, so no shortfall brings it back. It may still leave for a cause of
  // its own: a read or a result for it in the twelve cycles before, its stalled owner gone, or the policy.
  int full = 0;
  int full_own = 0;
  for (int o = 0; o < nb; o++) {
    if (group[o] != 3 || view->free_regs[cls][o] != 0) continue;
    if (own_exit(decision, cls, o)) {
      full_own++;
      continue;
    }
    full++;
    if (brought[o]) {
      std::string list;
      for (int q = 0; q < nb; q++)
        if (group[q] == 3) list += " " + std::to_string(q) + "/" + std::to_string(view->free_regs[cls][q]) +
                                   (brought[q] ? "*" : "");
      std::snprintf(buf, sizeof buf,
                    "%s shortfall decision of cycle %ld brought back bank %d, retained or closing with no free "
                    "register in cycle %ld (retained or closing banks/free registers:%s; * brought back)",
                    cls ? "FP" : "integer", decision, o, base, list.c_str());
      fail(buf);
      return;
    }
  }
  if (full > 0) {
    s_.full_checks++;
    // every bank that can be ranked came back, so the decision reached the last rank
    bool all = true;
    for (int o = 0; o < nb; o++)
      if (group[o] > 0 && view->free_regs[cls][o] > 0 && !brought[o]) all = false;
    s_.full_checks_reached += all && count > 0;
  }
  s_.full_own_exits += full_own;

  // rank order, when every bank's group is sure
  std::vector<int> order;
  for (int g = 1; g <= 2; g++)
    for (int o = 0; o < nb; o++)
      if (group[o] == g) order.push_back(o);
  for (int pass = 0; pass < 2; pass++)
    for (int o = 0; o < nb; o++)
      if (group[o] == 3 && view->free_regs[cls][o] > 0 && (view->free_regs[cls][o] >= 2) == (pass == 0))
        order.push_back(o);
  for (int o = 0; o < nb; o++)
    if (group[o] < 0) return;
  s_.order_checks++;
  bool gap = false;
  for (int o : order) {
    if (!brought[o]) {
      gap = true;
    } else if (gap) {
      std::string list;
      for (int q : order) list += " " + std::to_string(q) + (brought[q] ? "*" : "");
      std::snprintf(buf, sizeof buf,
                    "%s shortfall decision of cycle %ld brought back bank %d out of rank order (ranks:%s; * brought "
                    "back)",
                    cls ? "FP" : "integer", decision, o, list.c_str());
      fail(buf);
      return;
    }
  }
}

// BANK STATE REGISTERS
static bool state_fits(uint32_t code, bool en, bool iso, bool ret) {
  switch (code) {
    case 0: return en && !iso && !ret;   // on
    case 1: return !ret;                 // gating, closing included
    case 2: return !en && iso && !ret;   // gated
    case 3: return iso && !ret;          // waking, switch_en low only when taken back (checked apart)
    case 4: return en;                   // retained, closing included
    case 5: return en && iso && !ret;    // exiting
    default: return false;
  }
}

void AlpPower::check_state(long setup_cycle, int cls, uint32_t value) {
  s_.state_reads++;
  const int nb = cfg_->num_banks;
  if (nb * 3 < 32 && (value >> (nb * 3)))
    fail(std::string("BANK_STATE_") + (cls ? "FP" : "INT") + " has bits set above the last bank");
  for (int b = 0; b < nb; b++) {
    const uint32_t code = value >> (3 * b) & 7;
    // the code and the ports change in the same cycle
    const Ports* q = at(setup_cycle);
    if (!q) {
      fail("no port sample for the setup cycle of a BANK_STATE read");
      return;
    }
    // a bank taken back with switch_en low reads waking until switch_en rises, three cycles after its
    // acknowledge falls
    bool fits = state_fits(code, q->en[cls] >> b & 1, q->iso[cls] >> b & 1, q->ret[cls] >> b & 1);
    if (fits && code == 3 && !(q->en[cls] >> b & 1)) {
      long low_from = -1;
      for (long x = setup_cycle; x >= setup_cycle - 8; x--) {
        const Ports* r = at(x);
        if (!r || (r->ack[cls] >> b & 1)) break;
        low_from = x;
      }
      fits = low_from < 0 || setup_cycle < low_from + k_.ack_sync + 1;
    }
    if (!fits) {
      char buf[200];
      std::snprintf(buf, sizeof buf,
                    "BANK_STATE_%s bank %d reads %u in setup cycle %ld, ports switch_en %d iso %d ret %d",
                    cls ? "FP" : "INT", b, code, setup_cycle, q ? static_cast<int>(q->en[cls] >> b & 1) : -1,
                    q ? static_cast<int>(q->iso[cls] >> b & 1) : -1, q ? static_cast<int>(q->ret[cls] >> b & 1) : -1);
      fail(buf);
    }
  }
}

// FIGURES
void AlpPower::report(const std::string& build) const {
  const double occ = s_.window_cycles ? static_cast<double>(s_.occupancy_sum) / s_.window_cycles : 0;
  const int int_regs = cfg_->num_banks * cfg_->bank_regs[0];
  std::printf("POWER window %ld cycles, integer gated %ld retained %ld of %ld bank-cycles, FP gated %ld retained %ld "
              "of %ld\n",
              s_.window_cycles, s_.gated_cycles[0], s_.ret_cycles[0], s_.bank_cycles[0], s_.gated_cycles[1],
              s_.ret_cycles[1], s_.bank_cycles[1]);
  std::printf("POWER occupancy mean %.1f max %d of %d integer registers\n", occ, s_.occupancy_max, int_regs);
  std::printf("POWER wakes %ld (%ld fast, longest fast %d, longest slow %d) exits %ld (longest %d) gate entries %ld "
              "retention entries %ld (abandoned after iso %ld)\n",
              s_.wakes, s_.wakes_fast, s_.wake_max_fast, s_.wake_max_slow, s_.exits, s_.exit_max, s_.gate_entries,
              s_.ret_entries, s_.ret_abandons);
  std::printf("POWER wake stall longest %d cycles (%ld in all, %ld in reset windows), other rename wait longest %d, "
              "limit %s\n",
              s_.wake_stall_max, s_.wake_stall_cycles, s_.wake_stall_window, s_.other_stall_max,
              k_.wake_stall_limit > 0 ? std::to_string(k_.wake_stall_limit).c_str() : "not checked");
  std::printf("COVER forced_alloc %ld alloc_ack_low %ld wake_results %ld ret_results %ld entry_results %ld "
              "burst_results %ld entry_reads %ld on_ack_low %ld toggles_gated %ld toggles_retained %ld resets_gated %ld "
              "resets_waking %ld resets_retained %ld state_reads %ld\n",
              s_.forced_allocs, s_.alloc_ack_low, s_.wake_results, s_.ret_results, s_.entry_results, s_.burst_results,
              s_.entry_reads, s_.on_ack_low, s_.toggles_gated, s_.toggles_retained, s_.resets_gated, s_.resets_waking,
              s_.resets_retained, s_.state_reads);
  std::printf("COVER wake_checks %ld wake_checks_reset %ld wake_checks_waiting %ld wake_checks_freed %ld "
              "wake_checks_unseen %ld gate_checks %ld wake_bursts %ld wake_burst_max %d enable_rises_after_reset %ld "
              "resets_ack_high %ld resets_ack_low %ld\n",
              s_.wake_checks, s_.wake_checks_reset, s_.wake_checks_waiting, s_.wake_checks_freed, s_.wake_checks_unseen,
              s_.gate_checks, s_.wake_bursts, s_.wake_burst_max, s_.enable_rises_after_reset, s_.resets_ack_high,
              s_.resets_ack_low);
  std::printf("COVER ret_checks %ld short_checks %ld short_banks_max %ld order_checks %ld chain_checks %ld "
              "chain_checks_multi %ld full_checks %ld full_checks_reached %ld full_own_exits %ld takebacks %ld "
              "takebacks_after_off %ld lm_decisions %ld floor_writes %ld floor_refused %ld floor_pair_switches %ld\n",
              s_.ret_checks, s_.short_checks, s_.short_banks_max, s_.order_checks, s_.chain_checks,
              s_.chain_checks_multi, s_.full_checks, s_.full_checks_reached, s_.full_own_exits, s_.takebacks,
              s_.takebacks_after_off, s_.lm_decisions, s_.floor_writes, s_.floor_refused, s_.floor_pair_switches);
  if (s_.counters_read)
    std::printf("COUNTERS gated %u %u retained %u %u wakes %u, ports %ld %ld %ld %ld %ld\n", s_.counters[0],
                s_.counters[1], s_.counters[2], s_.counters[3], s_.counters[4], s_.port_counts[0], s_.port_counts[1],
                s_.port_counts[2], s_.port_counts[3], s_.port_counts[4]);
  (void)build;
}
