#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <utility>

#include "alp_env.h"

void collide_options(const Options& o, CollideKnobs& k) {
  k.resolve_mispredicted = o.num("resolve-mispredicted", k.resolve_mispredicted);
  k.resolve_twice = o.num("resolve-twice", k.resolve_twice);
  k.commit_on_result = o.num("commit-on-result", k.commit_on_result);
  k.check_ports = o.num("check-ports", 0) != 0;
  k.check_retained_reads = o.num("check-retained-reads", 0) != 0;
  k.ret_read_aim = o.num("ret-read-aim", 0) != 0;
  k.ret_read_delay = static_cast<long>(o.num("ret-read-delay", k.ret_read_delay));
  k.cache_int = o.num("cache-int", 1) != 0;
  k.steer_last_ckpt = o.num("steer-last-ckpt", 0) != 0;
  k.steer_free = static_cast<long>(o.num("steer-free", k.steer_free));
  k.steer_wait = static_cast<long>(o.num("steer-wait", k.steer_wait));
}

bool collide_report(const Options& o, const CollideStats& s, const std::function<void(const std::string&)>& fail) {
  std::printf("COVER release_elim %ld multi_release %ld multi_release_free %ld rn2_kill_moves %ld\n", s.release_elim,
              s.multi_release, s.multi_release_free, s.rn2_kill_moves);
  std::printf("COVER ckpt_reuse_earliest %ld ckpt_other_thread %ld last_credit_pairs %ld last_ckpt_pairs %ld "
              "resolve_mispredicted %ld resolve_twice %ld\n",
              s.ckpt_reuse_earliest, s.ckpt_other_thread, s.last_credit_pairs, s.last_ckpt_pairs,
              s.resolve_mispredicted, s.resolve_twice);
  std::printf("COVER exception_commits %ld both_redirects %ld multi_commit_lreg %ld multi_commit_walked %ld "
              "wb_over_ports %ld redirect_fills %ld redirect_fills_survivor %ld\n",
              s.exception_commits, s.both_redirects, s.multi_commit_lreg, s.multi_commit_walked, s.wb_over_ports,
              s.redirect_fills, s.redirect_fills_survivor);
  std::printf("COVER fill_frees %ld toggle_fills %ld takeover_redirects %ld takeover_redirects_own %ld\n",
              s.fill_frees, s.toggle_fills, s.takeover_redirects, s.takeover_redirects_own);
  std::printf("COVER free_in_wb %ld free_in_wb_reallocs %ld free_in_wb_rereads %ld\n", s.free_in_wb,
              s.free_in_wb_reallocs, s.free_in_wb_rereads);
  std::printf("COVER port_checks %ld shared_tag_reads %ld retry_priority %ld retained_reads %ld\n", s.port_checks,
              s.shared_tag_reads, s.retry_priority, s.retained_reads);
  if (o.num("ret-read-aim", 0) != 0) std::printf("COVER ret_read_aims %ld\n", s.ret_read_aims);
  if (o.num("steer-last-ckpt", 0) != 0)
    std::printf("COVER steer_phases %ld steer_pairs %ld steer_timeouts %ld\n", s.steer_phases, s.steer_pairs,
                s.steer_timeouts);
  bool ok = true;
  // --need-X N asks for at least N, 1 when given without a number
  auto need = [&](const char* opt, long value, const char* what) {
    const long want = static_cast<long>(o.num(opt, 0));
    if (want > 0 && value < want) {
      fail(std::string("cover point not hit: ") + what + " (" + std::to_string(value) + " of " +
           std::to_string(want) + ")");
      ok = false;
    }
  };
  need("need-release-elim", s.release_elim, "release and elimination of one tag in one cycle");
  need("need-multi-release", s.multi_release, "releases of one tag on two or more slots of one cycle");
  need("need-multi-release-free", s.multi_release_free, "such releases taking the count to zero");
  need("need-rn2-kill-moves", s.rn2_kill_moves, "mispredict killing a group with a move in the second rename stage");
  need("need-ckpt-earliest", s.ckpt_reuse_earliest, "checkpoint shown again four cycles after its free");
  need("need-ckpt-other", s.ckpt_other_thread, "checkpoint of a mispredict taken by the other thread");
  need("need-last-credit", s.last_credit_pairs, "two groups back to back with one credit between them");
  need("need-last-ckpt", s.last_ckpt_pairs, "two groups back to back with checkpoints for the first only");
  need("need-resolve-mispredicted", s.resolve_mispredicted, "resolution and mispredict of one checkpoint");
  need("need-resolve-twice", s.resolve_twice, "two resolutions of one checkpoint in one cycle");
  need("need-exception-commits", s.exception_commits, "exception or flush with commits of its thread");
  need("need-both-redirects", s.both_redirects, "redirects of both threads in one cycle");
  need("need-multi-commit-walk", s.multi_commit_walked, "commit map entry of two commits copied by a walk");
  need("need-wb-over-ports", s.wb_over_ports, "three or more results accepted for one bank in one cycle");
  need("need-redirect-fills", s.redirect_fills, "redirect of a thread that owns held FP fill entries");
  need("need-redirect-fills-survivor", s.redirect_fills_survivor, "... with the owner surviving the redirect");
  need("need-free-in-wb", s.free_in_wb, "register released to zero in the cycle its result is accepted");
  need("need-free-in-wb", s.free_in_wb_reallocs, "such a register allocated again");
  need("need-free-in-wb", s.free_in_wb_rereads, "such a register read after its new allocation");
  need("need-toggle-fills", s.toggle_fills, "FP cache disabled while a slot holds fill entries");
  need("need-takeover-redirect", s.takeover_redirects, "take-over of a slot as the old owner's thread is redirected");
  need("need-port-checks", s.port_checks, "slots covered by the read ports of their banks");
  need("need-shared-tag", s.shared_tag_reads, "such slots in a bank with more reads than ports");
  need("need-retained-reads", s.retained_reads, "integer reads of values held in a retained bank");
  need("need-retry-priority", s.retry_priority, "retried slots covered while their bank had more than two tags");
  return ok;
}

void AlpEnv::collide_reset() {
  collide_shown_.clear();
  for (int id = 0; id < 16; id++) {
    collide_live_[id] = false;
    collide_freed_at_[id] = -1000;
    collide_freed_by_[id] = -1;
    collide_owner_[id] = 0;
  }
  for (int t = 0; t < 2; t++)
    for (int i = 0; i < 64; i++) collide_walk_mark_[t][i] = false;
  collide_must_.clear();
  collide_must_replay_.clear();
  for (int b = 0; b < 8; b++) {
    collide_ret_since_[b] = -1;
    collide_ret_aimed_[b] = false;
    collide_ret_hold_[b] = nullptr;
  }
  collide_commit_ok_.clear();
  for (int c = 0; c < 2; c++) collide_wb_free_[c].assign(cfg_->tag_space(), 0);
  for (int slot = 0; slot < 8; slot++) collide_fill_tid_[slot] = -1;
  collide_breaches_ = stats_.fp3_breaches;
  collide_takeovers_.clear();
  steer_phase_ = 0;
  steer_start_ = cycle_;
  steer_sent_ = 0;
}

// COMMIT IN THE CYCLE OF THE RESULT
// The reorder buffer may commit a micro-op whose result is accepted in the same cycle, so a younger writer of
// the same register committed with it releases the register while its result enters the writeback stage.
void AlpEnv::collide_pick_commits() {
  collide_commit_ok_.clear();
  if (k_.collide.commit_on_result <= 0) return;
  for (const auto& p : accepted_results_)
    if (!p->squashed && !p->d.branch && chance(k_.collide.commit_on_result)) collide_commit_ok_.push_back(p);
}

bool AlpEnv::collide_commit_now(const UopP& u) const {
  return std::find(collide_commit_ok_.begin(), collide_commit_ok_.end(), u) != collide_commit_ok_.end();
}

// Only the oldest group of the thread can be in the second rename stage, from two cycles after its acceptance, so
// the count is of groups that may be there.
void AlpEnv::collide_note_kill(int t) {
  const Thread& th = threads_[t];
  if (th.accepted.empty() || th.accepted.front().accept_cycle > cycle_ - 2) return;
  for (const auto& p : th.accepted.front().slots) {
    if (!p || !p->d.move || !p->d.dst.valid || !p->d.src[0].valid || p->d.src[0].fp != p->d.dst.fp) continue;
    if (!p->d.src[0].fp && p->d.src[0].num == 0) continue;
    if (model_.spec_map(t, p->d.src[0].index()) == cfg_->zero_tag) continue;
    collide_.rn2_kill_moves++;
    return;
  }
}

// RESOLUTIONS MEETING A MISPREDICT OR EACH OTHER
void AlpEnv::collide_resolutions() {
  const CollideKnobs& k = k_.collide;
  auto put = [&](int id) {
    const int i = static_cast<int>(resolves_now_.size());
    put_field(top_->br_valid, i, 1, 1);
    put_field(top_->br_ckpt, i * cfg_->ckpt_w, cfg_->ckpt_w, id);
    resolves_now_.push_back(id);
  };
  for (int t = 0; t < k_.threads; t++) {
    if (!redirect_[t] || redirect_kind_[t] != 0 || !chance(k.resolve_mispredicted)) continue;
    if (static_cast<int>(resolves_now_.size()) >= cfg_->br_resolve) break;
    const int id = redirect_ckpt_[t];
    if (std::find(resolves_now_.begin(), resolves_now_.end(), id) != resolves_now_.end()) continue;
    put(id);
    collide_.resolve_mispredicted++;
  }
  if (resolves_now_.size() == 1 && cfg_->br_resolve >= 2 && chance(k.resolve_twice)) {
    put(resolves_now_[0]);
    collide_.resolve_twice++;
  }
}

// END OF CYCLE, AFTER THE TRANSFERS REACHED THE MODEL
void AlpEnv::collide_cycle_end() {
  collide_ports();
  collide_retained_reads();

  // releases and eliminations of one tag
  std::map<std::pair<int, int>, int> released;
  std::map<std::pair<int, int>, int> eliminated;
  for (const auto& u : commits_now_)
    if (u->d.dst.valid && cfg_->tag_in_range(u->d.dst.fp, u->prev_tag)) released[{u->d.dst.fp, u->prev_tag}]++;
  for (const auto& u : squashes_now_)
    if (cfg_->tag_in_range(u->d.dst.fp, u->dst_tag)) released[{u->d.dst.fp, u->dst_tag}]++;
  for (const auto& p : collide_shown_)
    if (p && p->d.dst.valid && p->elim && cfg_->tag_in_range(p->d.dst.fp, p->dst_tag))
      eliminated[{p->d.dst.fp, p->dst_tag}]++;
  for (const auto& r : released) {
    if (eliminated.count(r.first)) collide_.release_elim++;
    if (r.first.first == 1 && model_.count_of(1, r.first.second) == 0) {
      bool held = false;
      for (int slot = 0; slot < cfg_->rd_slots[1] && slot < 8; slot++)
        held |= fp3_owner_[slot] && std::find(fp3_maybe_[slot].begin(), fp3_maybe_[slot].end(), r.first.second) !=
                                        fp3_maybe_[slot].end();
      if (held) collide_.fill_frees++;
    }
    if (model_.count_of(r.first.first, r.first.second) == 0)
      for (const auto& p : accepted_results_)
        if (p->d.dst.fp == r.first.first && p->dst_tag == r.first.second) {
          collide_.free_in_wb++;
          collide_wb_free_[r.first.first][r.first.second] = 1;
        }
    if (r.second >= 2) {
      collide_.multi_release++;
      if (model_.count_of(r.first.first, r.first.second) == 0) collide_.multi_release_free++;
    }
  }

  // registers freed with their result in the writeback stage, allocated again
  for (const auto& p : collide_shown_) {
    if (!p || !p->d.dst.valid || p->elim || !cfg_->tag_in_range(p->d.dst.fp, p->dst_tag)) continue;
    char& mark = collide_wb_free_[p->d.dst.fp][p->dst_tag];
    if (mark == 1) {
      mark = 2;
      collide_.free_in_wb_reallocs++;
    }
  }

  // checkpoints taken by the group shown this cycle: offered from two cycles after their free, so shown from four
  for (const auto& p : collide_shown_) {
    if (!p) continue;
    if (!p->ckpt_valid || p->ckpt_id < 0 || p->ckpt_id >= cfg_->num_ckpts || p->ckpt_id >= 16) continue;
    const int id = p->ckpt_id;
    const long age = cycle_ - collide_freed_at_[id];
    if (age < 4)
      fail("checkpoint " + std::to_string(id) + " shown for thread " + std::to_string(p->tid) + " " +
           std::to_string(age) + " cycles after the cycle that freed it, four at the earliest");
    if (age == 4) collide_.ckpt_reuse_earliest++;
    if (collide_freed_by_[id] >= 0 && collide_freed_by_[id] != p->tid && age <= 5) collide_.ckpt_other_thread++;
    collide_owner_[id] = p->tid;
  }
  for (int id = 0; id < cfg_->num_ckpts && id < 16; id++) {
    const bool live = model_.ckpt_live(id);
    bool given_now = false;
    for (const auto& p : collide_shown_) given_now |= p && p->ckpt_valid && p->ckpt_id == id;
    if ((collide_live_[id] || given_now) && !live) {
      const int owner = collide_owner_[id];
      collide_freed_at_[id] = cycle_;
      collide_freed_by_[id] = redirect_[owner] && redirect_kind_[owner] == 0 ? owner : -1;
    }
    collide_live_[id] = live;
  }

  // two groups back to back in rename with the last credit or the last checkpoints between them
  std::vector<const Thread::Group*> inside;
  for (int t = 0; t < k_.threads; t++)
    for (const auto& g : threads_[t].accepted) inside.push_back(&g);
  if (inside.size() == 2) {
    const Thread::Group* older = inside[0];
    const Thread::Group* younger = inside[1];
    if (older->accept_cycle > younger->accept_cycle) std::swap(older, younger);
    if (younger->accept_cycle == cycle_ && older->accept_cycle == cycle_ - 1) {
      if (credit_granted_ - groups_since_reset_ == 1) collide_.last_credit_pairs++;
      auto branches = [](const Thread::Group* g) {
        int n = 0;
        for (const auto& p : g->slots) n += p && p->d.branch && !p->no_ckpt;
        return n;
      };
      auto tid_of = [](const Thread::Group* g) {
        for (const auto& p : g->slots)
          if (p) return p->tid;
        return 0;
      };
      // free checkpoints that can be offered to the older group, less the reserve owed to the other thread
      int offered = 0;
      for (int id = 0; id < cfg_->num_ckpts && id < 16; id++)
        offered += !model_.ckpt_live(id) && collide_freed_at_[id] <= cycle_ - 2;
      auto owed = [&](int t) {
        if (k_.threads < 2) return 0;
        return std::max(0, cfg_->ckpt_reserve - model_.live_ckpts(1 - t));
      };
      const int b1 = branches(older);
      const int b2 = branches(younger);
      const int first = offered - owed(tid_of(older));
      const int second = offered - b1 - owed(tid_of(younger));
      if (b1 > 0 && b2 > 0 && b1 <= first && b2 > second) collide_.last_ckpt_pairs++;
    }
  }

  // redirects meeting commits, each other and held FP fills
  // the flush of every thread that ends a leak check phase is not counted
  if (k_.threads == 2 && measuring_ && redirect_[0] && redirect_[1]) collide_.both_redirects++;
  std::map<std::pair<int, int>, int> commits;
  for (const auto& u : commits_now_)
    if (u->d.dst.valid) commits[{u->tid, u->d.dst.index()}]++;
  for (const auto& c : commits) {
    bool& mark = collide_walk_mark_[c.first.first][c.first.second];
    mark = c.second >= 2;
    if (mark) collide_.multi_commit_lreg++;
  }
  for (int t = 0; t < k_.threads; t++) {
    if (!redirect_[t]) continue;
    if (redirect_kind_[t] != 0) {
      bool own = false;
      for (const auto& u : commits_now_) own |= u->tid == t && u->d.dst.valid;
      if (own) collide_.exception_commits++;
      for (int i = 0; i < 64; i++) {
        if (!collide_walk_mark_[t][i]) continue;
        collide_.multi_commit_walked++;
        collide_walk_mark_[t][i] = false;
      }
    }
    for (int s = 0; s < cfg_->rd_slots[1] && s < 8; s++) {
      const UopP& o = fp3_owner_[s];
      if (!o || o->tid != t) continue;
      collide_.redirect_fills++;
      if (!o->squashed) collide_.redirect_fills_survivor++;
    }
  }

  // A sure breach presented in cycle b takes the slot over at the end of b+1, so a redirect of the old owner's
  // thread in b+1 meets it. The breach itself is not counted sure after a redirect of that thread in b.
  for (const auto& t : collide_takeovers_)
    if (redirect_[t.first]) {
      collide_.takeover_redirects++;
      if (redirect_[t.second]) collide_.takeover_redirects_own++;
    }
  collide_takeovers_.clear();
  if (stats_.fp3_breaches != collide_breaches_) {
    for (int slot = 0; slot < cfg_->rd_slots[1] && slot < 8; slot++) {
      const UopP& o = fp3_owner_[slot];
      if (o && o->attempts == 0 && o->issue_cycle == cycle_ && collide_fill_tid_[slot] >= 0)
        collide_takeovers_.push_back({collide_fill_tid_[slot], o->tid});
    }
    collide_breaches_ = stats_.fp3_breaches;
  }
  for (int slot = 0; slot < cfg_->rd_slots[1] && slot < 8; slot++)
    collide_fill_tid_[slot] = fp3_owner_[slot] ? fp3_owner_[slot]->tid : -1;

  // FP cache disabled with fill entries held
  if (collide_cache_fp_ && !k_.cache_fp) {
    bool held = false;
    for (int slot = 0; slot < cfg_->rd_slots[1] && slot < 8; slot++) held |= static_cast<bool>(fp3_owner_[slot]);
    if (held) collide_.toggle_fills++;
  }
  collide_cache_fp_ = k_.cache_fp;

  // results beyond the two write ports of one bank
  std::map<std::pair<int, int>, int> per_bank;
  for (const auto& p : accepted_results_)
    if (cfg_->tag_in_range(p->d.dst.fp, p->dst_tag)) per_bank[{p->d.dst.fp, cfg_->bank_of(p->dst_tag)}]++;
  for (const auto& b : per_bank)
    if (b.second >= 3) {
      collide_.wb_over_ports++;
      break;
    }

  steer_note_accept();
  collide_shown_.clear();
}

// LAST CHECKPOINTS STEERED
// A steered phase of thread 0 holds its resolutions and lets decode take branches until one or two checkpoints
// are left. With every group shown and a branch next in the stream, two groups go out back to back, the first
// with branches for those checkpoints at most and the second with branches of its own.

// Free checkpoints as the cover counts them, less the branches of groups still in rename
int AlpEnv::steer_room(int tid, long freed_before) const {
  int n = 0;
  for (int id = 0; id < cfg_->num_ckpts && id < 16; id++)
    n += !model_.ckpt_live(id) && collide_freed_at_[id] < freed_before;
  if (k_.threads == 2) n -= std::max(0, cfg_->ckpt_reserve - model_.live_ckpts(1 - tid));
  for (int t = 0; t < k_.threads; t++)
    for (const auto& g : threads_[t].accepted)
      for (const auto& p : g.slots) n -= p && p->d.branch && !p->no_ckpt;
  return n;
}

int AlpEnv::steer_branch_cap(int tid) const {
  if (steer_phase_ == 2) return steer_sent_ == 0 ? std::min(steer_leave_, cfg_->ckpt_per_group) : cfg_->ckpt_per_group;
  const int spare = steer_room(tid, cycle_ + 1) - steer_leave_;
  return std::max(0, std::min(spare, cfg_->ckpt_per_group));
}

// A phase that begins with too few free checkpoints lets resolutions through until the checkpoints left are back
int AlpEnv::steer_resolve_cap(int tid) const {
  if (steer_phase_ == 2) return 0;
  return std::max(0, steer_leave_ - steer_room(tid, cycle_ + 1));
}

void AlpEnv::steer_cycle() {
  const CollideKnobs& k = k_.collide;
  if (!k.steer_last_ckpt) return;
  if (!measuring_) {
    steer_phase_ = 0;
    return;
  }
  const Thread& th = threads_[0];
  if (steer_phase_ != 0 && cycle_ - steer_start_ > k.steer_wait) {
    std::printf("INFO cycle %ld: steered phase of thread 0 given up after %ld cycles\n", cycle_, k.steer_wait);
    collide_.steer_timeouts++;
    steer_phase_ = 0;
    steer_start_ = cycle_;
    return;
  }
  if (steer_phase_ == 0) {
    if (cycle_ - steer_start_ < k.steer_free || th.wrong || th.walk_until > cycle_) return;
    steer_phase_ = 1;
    steer_start_ = cycle_;
    steer_leave_ = 1 + static_cast<int>(collide_.steer_phases % 2);
    collide_.steer_phases++;
    return;
  }
  if (steer_phase_ == 1) {
    if (cycle_ - steer_start_ < 4 || th.has_pending) return;
    for (int t = 0; t < k_.threads; t++)
      if (!threads_[t].accepted.empty()) return;
    if (steer_room(0, cycle_ - 1) != steer_leave_) return;
    UopDesc head;
    if (th.wrong || !th.stream || !th.stream->at(th.pos, head) || !head.branch) return;
    steer_phase_ = 2;
    steer_sent_ = 0;
  }
}

// The pair goes out as soon as thread 0 is ready, and the other thread waits
bool AlpEnv::steer_decode() {
  if (!k_.collide.steer_last_ckpt || steer_phase_ != 2) return false;
  Thread& th = threads_[0];
  if (!rdy_[0]) return true;
  if (!th.has_pending && !form_group(0)) return true;
  present_group(0);
  return true;
}

void AlpEnv::steer_note_accept() {
  if (!k_.collide.steer_last_ckpt || steer_phase_ != 2) return;
  const Thread& th = threads_[0];
  if (presented_tid_ != 0 || redirect_[0] || th.accepted.empty() || th.accepted.back().accept_cycle != cycle_) return;
  if (++steer_sent_ == 1) {
    steer_first_at_ = cycle_;
    return;
  }
  if (steer_first_at_ == cycle_ - 1) collide_.steer_pairs++;
  steer_phase_ = 0;
  steer_start_ = cycle_;
}

// READ PORTS
// A slot is replayed only when an operand finds no port in its bank, names a bank that is not powered, or has an
// unmatched bus hint. Reads of one tag share a port and retried slots go first, so a slot whose banks see two tags
// at most, or a retried slot whose banks see two retried tags at most, is granted. Only an empty bank starts
// gating, so a bank with a live register in the model for five cycles in a row is not closing for it, and a
// closing bank that abandons its gating shows nothing at the ports. Retention entries cannot be ruled out in the
// same way, so the check runs only without long-miss stalls.
void AlpEnv::collide_ports() {
  for (const auto& r : issued_) {
    if (r.cycle != cycle_ - 1) continue;
    // reads served after a free with the result in the writeback stage and a new allocation
    for (const auto& sr : r.slots) {
      if (sr.replayed) continue;
      for (const auto& op : sr.ops) {
        if (op.hint != 0 || !cfg_->tag_in_range(sr.cls, op.tag)) continue;
        char& mark = collide_wb_free_[sr.cls][op.tag];
        if (mark == 2) {
          mark = 0;
          collide_.free_in_wb_rereads++;
        }
      }
    }
    for (int i : collide_must_) {
      const SlotRec& sr = r.slots[i];
      if (!sr.replayed) continue;
      std::string tags;
      for (const auto& op : sr.ops) tags += " " + std::to_string(op.tag);
      fail(std::string(sr.cls ? "FP" : "integer") + " slot " + std::to_string(sr.slot) + " of seq " +
           std::to_string(sr.u->seq) + (sr.u->attempts > 1 ? " (retry)" : "") + " issued in cycle " +
           std::to_string(r.cycle) + " with tags" + tags +
           " replayed, although the read ports of its banks cover every tag requested from them");
    }
  }
  collide_must_.clear();

  // banks with a live register
  for (int c = 0; c < 2; c++)
    for (int b = 0; b < cfg_->num_banks && b < 8; b++) {
      bool live = false;
      for (int e = 0; e < cfg_->bank_regs[c] && !live; e++) live = model_.count_of(c, (b << cfg_->entry_w) | e) > 0;
      collide_live_run_[c][b] = live ? collide_live_run_[c][b] + 1 : 0;
    }

  if (!k_.collide.check_ports) return;
  if (k_.power.lm_thread >= 0 || k_.lm_stall_toggle) {
    fail("--check-ports needs a test without long-miss stalls");
    k_.collide.check_ports = false;
    return;
  }
  if (issued_.empty() || issued_.back().cycle != cycle_) return;
  const IssueRec& rec = issued_.back();
  for (int c = 0; c < 2; c++) {
    std::map<int, std::set<int>> tags;
    std::map<int, std::set<int>> retried;
    std::map<int, int> reads;
    for (const auto& sr : rec.slots) {
      if (sr.cls != c) continue;
      for (const auto& op : sr.ops) {
        if (op.tag == cfg_->zero_tag || op.hint != 0) continue;
        const int b = cfg_->bank_of(op.tag);
        tags[b].insert(op.tag);
        reads[b]++;
        if (sr.u->attempts > 0) retried[b].insert(op.tag);
      }
    }
    for (std::size_t i = 0; i < rec.slots.size(); i++) {
      const SlotRec& sr = rec.slots[i];
      if (sr.cls != c) continue;
      bool any = false;
      bool open = true;
      bool two = true;
      bool retry_two = sr.u->attempts > 0;
      bool shared = false;
      for (const auto& op : sr.ops) {
        if (op.tag == cfg_->zero_tag || op.hint == 2) continue;
        if (op.hint == 1) {
          open = false;
          break;
        }
        const int b = cfg_->bank_of(op.tag);
        if (bank_closed(c, b) || b >= 8 || collide_live_run_[c][b] < 5) {
          open = false;
          break;
        }
        any = true;
        two &= tags[b].size() <= 2;
        retry_two &= retried[b].size() <= 2;
        shared |= reads[b] > 2;
      }
      if (!any || !open || !(two || retry_two)) continue;
      collide_must_.push_back(static_cast<int>(i));
      collide_.port_checks++;
      if (!two)
        collide_.retry_priority++;
      else if (shared)
        collide_.shared_tag_reads++;
    }
  }
}

// RETAINED BANKS
// A result accepted up to the cycle after a retention decision is written into the bank, and the entry waits
// for queued results, so a value accepted four cycles or more before ret rose sits in the retained array. With
// the integer cache disabled an unhinted read of it needs a port there, and the slot must be replayed.
void AlpEnv::collide_retained_reads() {
  for (const auto& r : issued_) {
    if (r.cycle != cycle_ - 1) continue;
    for (int i : collide_must_replay_) {
      const SlotRec& sr = r.slots[i];
      if (sr.replayed) continue;
      std::string tags;
      for (const auto& op : sr.ops) tags += " " + std::to_string(op.tag);
      fail("integer slot " + std::to_string(sr.slot) + " of seq " + std::to_string(sr.u->seq) + " issued in cycle " +
           std::to_string(r.cycle) + " with tags" + tags + " not replayed, although it reads a retained bank");
    }
  }
  collide_must_replay_.clear();

  if (k_.collide.check_retained_reads && k_.collide.cache_int) {
    fail("--check-retained-reads needs the integer cache disabled (--cache-int 0)");
    k_.collide.check_retained_reads = false;
  }
  const uint64_t ret = get_field(top_->pw_int_ret, 0, cfg_->num_banks);
  if (k_.collide.check_retained_reads && !issued_.empty() && issued_.back().cycle == cycle_) {
    const IssueRec& rec = issued_.back();
    for (std::size_t i = 0; i < rec.slots.size(); i++) {
      const SlotRec& sr = rec.slots[i];
      if (sr.cls != 0) continue;
      bool held = false;
      for (const auto& op : sr.ops) {
        if (op.tag == cfg_->zero_tag || op.hint != 0 || !cfg_->tag_in_range(0, op.tag)) continue;
        const int b = cfg_->bank_of(op.tag);
        if (b >= 8 || !((ret >> b) & 1) || collide_ret_since_[b] < 0) continue;
        held |= op.producer_wb >= 0 && op.producer_wb <= collide_ret_since_[b] - 4;
      }
      if (!held) continue;
      collide_must_replay_.push_back(static_cast<int>(i));
      collide_.retained_reads++;
    }
  }
  for (int b = 0; b < cfg_->num_banks && b < 8; b++) {
    if (!((ret >> b) & 1)) {
      collide_ret_since_[b] = -1;
      collide_ret_aimed_[b] = false;
    } else if (collide_ret_since_[b] < 0) {
      collide_ret_since_[b] = cycle_;
    }
  }
}

// AIMED READS OF RETAINED BANKS
// Held values of a retained bank are read only by micro-ops of the stalled thread that were renamed before the
// entry and have not yet won their issue chance, and on many seeds none is left by then. The aim therefore keeps
// back one micro-op per bank that won its chance with every source written and an integer source in a bank that
// is not retained. It issues once that bank has been retained for ret_read_delay cycles, and the rest go when the
// stall ends. A micro-op that lost its chance is also issued when it reads such a value.
int AlpEnv::collide_held_bank(const Uop& u, bool aim) const {
  for (int k = 0; k < 3; k++) {
    const Lreg& r = u.d.src[k];
    const int tag = u.src_tag[k];
    if (!r.valid || r.fp || tag == cfg_->zero_tag || !cfg_->tag_in_range(0, tag)) continue;
    const int b = cfg_->bank_of(tag);
    const long written = model_.reg(0, tag).written;
    if (b >= 8 || written < 0) continue;
    if (!aim) {
      if (collide_ret_since_[b] < 0 && !collide_ret_hold_[b]) return b;
      continue;
    }
    if (collide_ret_since_[b] < 0 || collide_ret_aimed_[b]) continue;
    if (cycle_ - collide_ret_since_[b] < k_.collide.ret_read_delay) continue;
    if (written <= collide_ret_since_[b] - 4) return b;
  }
  return -1;
}

// -2 keeps the micro-op back, -1 leaves it to its issue chance, and a bank number issues it as the aimed read of
// that bank
int AlpEnv::collide_ret_aim(const UopP& p, bool drawn) {
  if (!k_.collide.ret_read_aim) return -1;
  for (int b = 0; b < 8; b++) {
    if (collide_ret_hold_[b] != p) continue;
    const int aim = collide_held_bank(*p, true);
    return aim == b ? b : -2;
  }
  if (!drawn) return collide_held_bank(*p, true);
  for (int k = 0; k < 3; k++) {
    const Lreg& r = p->d.src[k];
    if (r.valid && p->src_tag[k] != cfg_->zero_tag && model_.reg(r.fp, p->src_tag[k]).written < 0) return -1;
  }
  const int b = collide_held_bank(*p, false);
  if (b < 0) return -1;
  collide_ret_hold_[b] = p;
  return -2;
}

// Held micro-ops go back to their issue chance when the stall ends, and are dropped once squashed
void AlpEnv::collide_ret_release() {
  for (int b = 0; b < 8; b++) {
    const UopP& p = collide_ret_hold_[b];
    if (p && (!stall_on_ || p->squashed || !p->needs_issue || p->issue_cycle >= 0)) collide_ret_hold_[b] = nullptr;
  }
}
