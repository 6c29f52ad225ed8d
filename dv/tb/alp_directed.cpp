#include "alp_directed.h"

#include <algorithm>
#include <cstdio>

#include "alp_regmap.h"

// cycles from the start of traffic, so that the output credit is granted in full
static const long kSettle = 24;
// groups of thread 1 beside the waiting group, and the two of them that carry a branch
static const int kOtherGroups = 30;
static const int kBranchGroups[2] = {5, 17};
// longest wait of thread 0's group after its checkpoints are resolved, a bound of the test
static const long kWaitBound = 16;
// passed-over case: cycles of traffic per round, spacing of thread 0's groups of two branches, cycles its
// checkpoints are held after they are shown
static const long kStreamCycles = 160;
static const long kBranchyEvery = 10;
static const long kHoldShown = 12;
// RN1 cycles with its checkpoints open to it that a group may spend before it leaves, a bound of the test
static const long kCoverBound = 4;
// contested checkpoints case: cycles the group left without checkpoints waits before a branch of thread 0 resolves
static const long kTurnHold = 12;
// resolved checkpoint case: cycles after R at which the rest of the checkpoints go back
static const long kResolveDrain = 10;
// contest traffic: cycles of traffic, credits outstanding below which one is returned, share of cycles that resolve
// one live checkpoint, and lost cycles printed in full
static const long kContestCycles = 4000;
static const long kContestCredit = 15;
static const double kContestResolve = 0.45;
static const long kLostPrinted = 5;
// move-limit: the root register, the first of the registers moved from it, the first of the registers written to
// cycle the free registers, groups of such writes per phase, a reader group after every few of them, and the longest
// wait of a phase
static const int kRootReg = 9;
static const int kRootMoves = 10;
static const int kChurnRegs = 16;
static const int kChurnGroups = 24;
static const int kReadEvery = 4;
static const long kPhaseBound = 400;

AlpDirected::AlpDirected(AlpEnv& env, const AlpCfg& cfg, const Options& o)
    : env_(env), cfg_(cfg), name_(o.str("directed", "")) {
  delay_ = static_cast<int>(o.num("stray-delay", 1));
  rounds_ = static_cast<int>(o.num("passed-rounds", rounds_));
  turn_delay_ = static_cast<int>(o.num("turn-delay", turn_delay_));
  min_contests_ = static_cast<long>(o.num("min-contests", min_contests_));
  chain_ = o.num("move-chain", 0) != 0;
  limit_slots_ = static_cast<int>(o.num("limit-slots", cfg.rn_width));
}

bool AlpDirected::check(std::string& err) const {
  if (name_ != "stray-free" && name_ != "stray-held" && name_ != "ckpt-wait" && name_ != "ckpt-passed" &&
      name_ != "ckpt-turn-credit" && name_ != "ckpt-turn-resolve" && name_ != "ckpt-contest" &&
      name_ != "move-limit") {
    err = "unknown directed case " + name_;
    return false;
  }
  if (name_ == "ckpt-passed" && (cfg_.ckpt_reserve < 1 || cfg_.num_ckpts > 16 || rounds_ < 1)) {
    err = "directed case ckpt-passed needs a checkpoint reserve, at most 16 checkpoints and one round";
    return false;
  }
  if (name_ == "ckpt-turn-credit" && (cfg_.num_ckpts != 16 || cfg_.ckpt_reserve != 2 || cfg_.ckpt_per_group != 2 ||
                                      turn_delay_ < 0 || turn_delay_ > 15)) {
    err = "directed case ckpt-turn-credit needs 16 checkpoints with a reserve of 2, and --turn-delay 0 to 15";
    return false;
  }
  if (name_ == "ckpt-turn-resolve" && (cfg_.num_ckpts != 16 || cfg_.ckpt_reserve != 2 || cfg_.ckpt_per_group != 2 ||
                                       turn_delay_ < 0 || turn_delay_ > 15)) {
    err = "directed case ckpt-turn-resolve needs 16 checkpoints with a reserve of 2, and --turn-delay 0 to 15";
    return false;
  }
  if (name_ == "ckpt-contest" && (cfg_.ckpt_reserve < 1 || cfg_.num_ckpts > 16 || cfg_.credit_max < kContestCredit)) {
    err = "directed case ckpt-contest needs a checkpoint reserve, at most 16 checkpoints and room for " +
          std::to_string(kContestCredit) + " output credits";
    return false;
  }
  if ((name_ == "stray-free" || name_ == "stray-held") && (delay_ < 0 || delay_ > 2)) {
    err = "--stray-delay must be 0, 1 or 2";
    return false;
  }
  if (name_ == "move-limit" && (cfg_.count_max < 2 || cfg_.count_max > 7 || cfg_.rn_width > 8)) {
    err = "directed case move-limit needs a count limit of 2 to 7 and at most 8 slots";
    return false;
  }
  if (name_ == "move-limit" && (limit_slots_ < 2 || limit_slots_ > cfg_.rn_width)) {
    err = "--limit-slots must be 2 to " + std::to_string(cfg_.rn_width);
    return false;
  }
  if (name_ != "stray-free" && name_ != "move-limit" && (cfg_.num_threads < 2 || env_.k_.threads < 2)) {
    err = "directed case " + name_ + " needs two threads";
    return false;
  }
  return true;
}

void AlpDirected::hook() {
  env_.on_decode = [this](AlpEnv& e) { cycle(e); };
}

void AlpDirected::bad(const std::string& what) {
  failures_++;
  env_.fail(name_ + ": " + what);
}

// GROUPS
UopP AlpDirected::make_uop(int tid, const UopDesc& d) {
  AlpEnv::Thread& th = env_.threads_[tid];
  auto u = std::make_shared<Uop>();
  u->d = d;
  u->seq = ++env_.seq_;
  u->tid = tid;
  for (int k = 0; k < 3; k++) {
    const Lreg& r = d.src[k];
    u->src_value[k] = (r.valid && (r.fp || r.num)) ? th.lval[r.index()] : 0;
  }
  if (d.dst.valid) th.lval[d.dst.index()] = d.value;
  return u;
}

UopDesc AlpDirected::branch_desc() const {
  UopDesc d;
  d.branch = true;
  d.src[0].valid = true;
  d.src[0].num = 1;
  d.src[1].valid = true;
  d.src[1].num = 2;
  return d;
}

UopDesc AlpDirected::write_desc(int dst, int src0, int src1, uint64_t value) const {
  UopDesc d;
  d.dst.valid = true;
  d.dst.num = dst;
  if (src0 >= 0) {
    d.src[0].valid = true;
    d.src[0].num = src0;
  }
  if (src1 >= 0) {
    d.src[1].valid = true;
    d.src[1].num = src1;
  }
  d.value = value;
  return d;
}

UopDesc AlpDirected::move_desc(int tid, int dst, int src) const {
  UopDesc d;
  d.move = true;
  d.dst.valid = true;
  d.dst.num = dst;
  d.src[0].valid = true;
  d.src[0].num = src;
  d.value = env_.threads_[tid].lval[src];
  return d;
}

// Presents a group in a cycle with the thread's ready high, so it is accepted unless a redirect acts
bool AlpDirected::present(int tid, const std::vector<UopP>& slots) {
  AlpEnv& e = env_;
  if (!e.rdy_[tid]) return false;
  AlpEnv::Thread& th = e.threads_[tid];
  th.pending = slots;
  th.pending.resize(cfg_.rn_width);
  th.has_pending = true;
  e.present_group(tid);
  Shown s;
  s.tid = tid;
  s.accept = e.cycle_;
  expect_.push_back(s);
  return true;
}

void AlpDirected::read_ckpt_free(long expected) {
  AlpEnv::ApbOp r;
  r.addr = kCkptFree;
  r.done = [this, expected](uint32_t data, bool) {
    if (static_cast<long>(data) != expected)
      bad("CKPT_FREE reads " + std::to_string(data) + ", expected " + std::to_string(expected));
  };
  env_.apb(r);
}

// RENAME OUTPUT
void AlpDirected::watch_output(AlpEnv& e) {
  const long now = e.cycle_;
  if (e.top_->rn_out_valid) {
    const int tid = e.top_->rn_out_tid;
    auto it = std::find_if(expect_.begin(), expect_.end(), [tid](const Shown& s) { return s.tid == tid; });
    if (it == expect_.end()) {
      bad("group of thread " + std::to_string(tid) + " shown in cycle " + std::to_string(now) +
          " with none of the case waiting");
    } else {
      shown_++;
      if (name_ == "ckpt-wait" && tid == 0 && it->accept == accept_) {
        wait_shown_ = now;
        if (step_ < 5)
          bad("thread 0's waiting group shown in cycle " + std::to_string(now) +
              " before any of its checkpoints was resolved");
      }
      if (it->expect >= 0 && now != it->expect) {
        if (name_ == "ckpt-wait") other_late_++;
        bad("group of thread " + std::to_string(tid) + " accepted in cycle " + std::to_string(it->accept) +
            " shown in cycle " + std::to_string(now) + ", expected " + std::to_string(it->expect));
      }
      expect_.erase(it);
    }
  }
  for (auto& s : expect_)
    if (s.expect >= 0 && s.expect == now - 1) {
      bad("group of thread " + std::to_string(s.tid) + " accepted in cycle " + std::to_string(s.accept) +
          " not shown in cycle " + std::to_string(s.expect));
      if (name_ == "ckpt-wait") other_late_++;
      s.expect = -1;  // reported once
    }
}

void AlpDirected::cycle(AlpEnv& e) {
  if (!e.decode_on_) {
    // drain: every held branch resolves
    e.hold_resolve_[0] = e.hold_resolve_[1] = false;
    e.hold_credit_ = false;
    return;
  }
  if (start_ < 0) start_ = e.traffic_start_ + kSettle;
  if (name_ == "ckpt-turn-resolve") resolve_watch(e);
  if (watched())
    passed_watch(e);
  else
    watch_output(e);
  if (name_ == "ckpt-turn-credit") turn_watch(e);
  if (done_ || e.cycle_ < start_) return;
  if (name_ == "ckpt-wait")
    wait_case(e);
  else if (name_ == "ckpt-turn-credit")
    turn_case(e);
  else if (name_ == "ckpt-passed")
    passed_case(e);
  else if (name_ == "ckpt-turn-resolve")
    resolve_case(e);
  else if (name_ == "ckpt-contest")
    contest_case(e);
  else if (name_ == "move-limit")
    limit_case(e);
  else
    stray_case(e);
}

// cases whose groups are followed through open_ and judged for lost rename cycles
bool AlpDirected::watched() const {
  return name_ == "ckpt-passed" || name_ == "ckpt-turn-resolve" || name_ == "ckpt-contest";
}

// MISPREDICT OF A CHECKPOINT NOT LIVE FOR THE THREAD
void AlpDirected::stray_case(AlpEnv& e) {
  const long now = e.cycle_;
  const int W = cfg_.rn_width;

  // irq follows the checkpoint error bit, which the stray mispredict alone sets
  if (irq_at_ < 0 || now < irq_at_) {
    if (e.irq()) bad("irq high in cycle " + std::to_string(now) + " before any error was due");
  } else if (!e.irq()) {
    bad("irq low in cycle " + std::to_string(now) + ", due from cycle " + std::to_string(irq_at_) +
        " for the mispredict of cycle " + std::to_string(stray_at_));
  }
  if (accept_ >= 0 && now > accept_ && now <= accept_ + 6 && !e.rdy_[0])
    bad("rn_in_ready[0] low in cycle " + std::to_string(now) + " after a mispredict that does not act");

  switch (step_) {
    case 0:
      if (name_ == "stray-held") {
        // thread 1 takes a checkpoint and keeps it
        e.hold_resolve_[1] = true;
        if (e.rdy_[1] && present(1, {make_uop(1, branch_desc())})) step_ = 1;
      } else {
        stray_id_ = 0;
        at_ = now;
        step_ = 2;
      }
      break;
    case 1:
      for (int id = 0; id < cfg_.num_ckpts; id++)
        if (e.model_.ckpt_owner(id) == 1) {
          stray_id_ = id;
          at_ = now + 6;
          step_ = 2;
        }
      if (step_ == 1 && now > start_ + 40) bad("thread 1's branch took no checkpoint");
      break;
    case 2:
      if (now < at_) break;
      if (e.model_.redirect_acts(0, 0, stray_id_)) {
        bad("checkpoint " + std::to_string(stray_id_) + " is live for thread 0 in the model");
        done_ = true;
        break;
      }
      if (!e.rdy_[0]) {
        bad("rn_in_ready[0] low in cycle " + std::to_string(now) + " with nothing in flight");
        break;
      }
      present(0, {make_uop(0, write_desc(4, -1, -1, 0x4444000000000004ULL))});
      accept_ = now;
      expect_.back().expect = now + 3;
      std::printf("CASE %s: cycle %ld thread 0 group, slot 0 writes x4, accepted; mispredict of thread 0 naming "
                  "checkpoint %d (%s) in cycle %ld\n",
                  name_.c_str(), now, stray_id_, name_ == "stray-held" ? "held by thread 1" : "free",
                  now + delay_);
      std::printf("CASE %s: expected the group at cycle %ld, irq from cycle %ld, CKPT_FREE %d, later reads of x4 "
                  "on the group's tag\n",
                  name_.c_str(), now + 3, now + delay_ + 3, cfg_.num_ckpts - (name_ == "stray-held" ? 1 : 0));
      step_ = 3;
      [[fallthrough]];
    case 3:
      if (now == accept_ + delay_) {
        if (!e.drive_stray_mispredict(0, stray_id_)) {
          bad("the mispredict of cycle " + std::to_string(now) + " could not be driven");
          done_ = true;
          break;
        }
        stray_at_ = now;
        irq_at_ = now + 3;
        step_ = 4;
      }
      break;
    case 4:
      // readers of x4, a second write of x4 whose previous tag is the group's, and a reader of that write
      if (now < accept_ + 4) break;
      if (!e.rdy_[0]) {
        bad("rn_in_ready[0] low in cycle " + std::to_string(now) + " for the readers of x4");
        break;
      }
      {
        std::vector<UopP> g(W);
        g[0] = make_uop(0, write_desc(5, 4, -1, 0x5555000000000005ULL));
        g[1] = make_uop(0, write_desc(6, 4, 5, 0x6666000000000006ULL));
        if (W > 2) g[2] = make_uop(0, write_desc(4, 4, 6, 0x4444000000000044ULL));
        if (W > 3) g[3] = make_uop(0, write_desc(7, 4, -1, 0x7777000000000007ULL));
        present(0, g);
        expect_.back().expect = now + 3;
        step_ = 5;
      }
      break;
    case 5:
      if (now < accept_ + 8 || !e.rdy_[0]) break;
      read_ckpt_free(cfg_.num_ckpts - (name_ == "stray-held" ? 1 : 0));
      {
        std::vector<UopP> g(W);
        g[0] = make_uop(0, write_desc(8, 4, 5, 0x8888000000000008ULL));
        g[1] = make_uop(0, write_desc(9, 6, 7, 0x9999000000000009ULL));
        present(0, g);
        expect_.back().expect = now + 3;
        at_ = now;
        step_ = 6;
      }
      break;
    case 6:
      if (expect_.empty()) {
        e.hold_resolve_[1] = false;
        std::printf("CASE %s: seen every group at its cycle, irq from cycle %ld\n", name_.c_str(), irq_at_);
        done_ = true;
      } else if (now > at_ + 40) {
        bad(std::to_string(expect_.size()) + " groups of the case never shown");
        e.hold_resolve_[1] = false;
        done_ = true;
      }
      break;
  }
}

// GROUP WAITING FOR CHECKPOINTS BESIDE A FULL-WIDTH THREAD
void AlpDirected::wait_case(AlpEnv& e) {
  const long now = e.cycle_;
  const int W = cfg_.rn_width;
  const int limit = cfg_.num_ckpts - cfg_.ckpt_reserve;  // checkpoints thread 0 may hold while thread 1 holds none
  e.hold_resolve_[0] = step_ < 5;

  switch (step_) {
    case 0:
      // groups of two branches until thread 0 holds its share
      if (fill_groups_ * 2 < limit) {
        if (!e.rdy_[0]) break;
        std::vector<UopP> g(W);
        g[0] = make_uop(0, branch_desc());
        g[1] = make_uop(0, branch_desc());
        if (present(0, g)) fill_groups_++;
        at_ = now;
      } else if (e.model_.live_ckpts(0) == limit && expect_.empty()) {
        step_ = 1;
      } else if (now > at_ + 40) {
        bad("thread 0 holds " + std::to_string(e.model_.live_ckpts(0)) + " checkpoints, expected " +
            std::to_string(limit));
        done_ = true;
      }
      break;
    case 1: {
      if (!e.rdy_[0]) break;
      std::vector<UopP> g(W);
      g[0] = make_uop(0, write_desc(4, -1, -1, 0x4444000000000004ULL));
      g[1] = make_uop(0, branch_desc());
      present(0, g);
      accept_ = now;
      wait_accepted_ = true;
      at_ = now + 2;
      std::printf("CASE %s: thread 0 holds %d checkpoints, none resolved; its group with one branch accepted in "
                  "cycle %ld; thread 1 presents full groups from cycle %ld\n",
                  name_.c_str(), e.model_.live_ckpts(0), now, at_);
      std::printf("CASE %s: expected rn_in_ready[1] high in every cycle of its %d groups, each shown three cycles "
                  "after its acceptance, and thread 0's group shown once its checkpoints are resolved\n",
                  name_.c_str(), kOtherGroups);
      step_ = 2;
      break;
    }
    case 2: {
      if (now < at_) break;
      if (!e.rdy_[1]) {
        other_ready_low_++;
        bad("rn_in_ready[1] low in cycle " + std::to_string(now) + " while thread 0's group waits for checkpoints");
        break;
      }
      const bool branch = other_groups_ == kBranchGroups[0] || other_groups_ == kBranchGroups[1];
      AlpEnv::Thread& th = e.threads_[1];
      const int saved = e.k_.group_max;
      const int want = branch ? W - 1 : W;
      e.k_.group_max = want;
      const bool formed = e.form_group(1);
      e.k_.group_max = saved;
      int slots = 0;
      for (auto& p : th.pending) slots += static_cast<bool>(p);
      if (!formed || slots != want) {
        bad("thread 1's stream gave a group of " + std::to_string(slots) + " micro-ops");
        done_ = true;
        break;
      }
      std::vector<UopP> g = th.pending;
      if (branch) g[W - 1] = make_uop(1, branch_desc());
      present(1, g);
      expect_.back().expect = now + 3;
      if (++other_groups_ == kOtherGroups) {
        at_ = now;
        step_ = 3;
      }
      break;
    }
    case 3:
      if (expect_.size() <= 1 || now > at_ + 40) step_ = 5;
      break;
    case 5:
      // resolutions of thread 0 go out from here, two a cycle
      for (int id : e.resolves_now_)
        if (e.model_.ckpt_owner(id) == 0 && resolve_at_ < 0) resolve_at_ = now;
      if (wait_shown_ >= 0) {
        std::printf("CASE %s: seen rn_in_ready[1] low in %ld cycles, %ld of %d groups of thread 1 not at three "
                    "cycles; first resolution in cycle %ld, thread 0's group shown in cycle %ld\n",
                    name_.c_str(), other_ready_low_, other_late_, kOtherGroups, resolve_at_, wait_shown_);
        if (resolve_at_ < 0 || wait_shown_ < resolve_at_ + 3)
          bad("thread 0's group shown in cycle " + std::to_string(wait_shown_) +
              ", earlier than three cycles after the first resolution (" + std::to_string(resolve_at_) + ")");
        else if (wait_shown_ > resolve_at_ + 3 + kWaitBound)
          bad("thread 0's group shown in cycle " + std::to_string(wait_shown_) + ", more than " +
              std::to_string(kWaitBound) + " cycles after it could take a checkpoint");
        done_ = true;
      } else if (resolve_at_ >= 0 && now > resolve_at_ + 3 + kWaitBound) {
        bad("thread 0's group not shown by cycle " + std::to_string(now) + ", first resolution in cycle " +
            std::to_string(resolve_at_));
        done_ = true;
      }
      break;
  }
}

bool AlpDirected::report() {
  if (name_ == "ckpt-passed") {
    std::printf("COVER directed %s rounds %d groups_shown %ld meetings %ld meetings_with_ready_follower %ld "
                "turn_waits %ld held_back %ld lost_other %ld longest_wait %ld most_covered %ld failures %d\n",
                name_.c_str(), round_, case_shown_, meetings_, meetings_follower_, turn_waits_, held_back_,
                lost_other_, longest_wait_, most_covered_, failures_);
    if (done_ && meetings_ + turn_waits_ + contests_ == 0)
      bad("no contest for the last checkpoints reached: no passed-over group met the other thread's last "
          "reservation, and in no RN1 cycle did the takeable checkpoints cover either group alone but not both");
    if (held_back_ > 1)
      bad(std::to_string(held_back_) + " output cycles lost in all, each with a thread's ready group held back by a "
          "group of the other thread short of checkpoints");
    if (lost_other_ > 1) bad(std::to_string(lost_other_) + " output cycles lost in all with a group ready");
  }
  if (watched()) {
    std::printf("COVER directed %s rn1_cycles %ld both_waiting %ld contests %ld covered %ld lost %ld lost_both %ld "
                "lost_fresh %ld turn_waits %ld turn_waits_no_credit %ld turn_checks %ld turn_wrong %ld\n",
                name_.c_str(), rn1_cycles_, both_waiting_, contests_, covered_, lost_, lost_both_, lost_fresh_,
                turn_waits_, turn_waits_no_credit_, turn_checks_, turn_wrong_);
    if (turn_wrong_ > 0)
      bad(std::to_string(turn_wrong_) + " of " + std::to_string(turn_checks_) + " contests right after a "
          "reservation went to the thread that had just reserved");
    if (lost_ > 0)
      bad(std::to_string(lost_) + " RN1 cycles in which the takeable checkpoints, credit and registers cover a waiting "
          "group and no group entered RN2 (" + std::to_string(lost_both_) + " with a group of each thread waiting, " +
          std::to_string(lost_fresh_) + " with a checkpoint freed for groups in that cycle)");
    if (turn_waits_ - turn_waits_no_credit_ > 0)
      bad(std::to_string(turn_waits_ - turn_waits_no_credit_) + " RN1 cycles in which both threads' groups were "
          "covered by their own offers and contended, credit allowed, and no group entered RN2");
  }
  if (name_ == "ckpt-contest") {
    std::printf("COVER directed %s groups %ld %ld resolutions %ld\n", name_.c_str(), contest_groups_[0],
                contest_groups_[1], contest_resolves_);
    if (contests_ < min_contests_)
      bad("only " + std::to_string(contests_) + " RN1 cycles in which the takeable checkpoints cover either group "
          "alone but not both, at least " + std::to_string(min_contests_) + " wanted");
  }
  if (name_ == "move-limit") {
    std::printf("COVER directed %s chain %d limit_slots %zu limit_eliminated %d churn_groups %d reader_groups %d\n",
                name_.c_str(), chain_ ? 1 : 0, limit_.size(), limit_eliminated_, churn_groups_, reader_groups_);
    if (!limit_judged_) bad("the group led by the failing move was never judged");
  }
  if (!watched()) {
    std::printf("COVER directed %s groups_shown %ld failures %d other_groups %d other_ready_low %ld other_late %ld\n",
                name_.c_str(), shown_, failures_, other_groups_, other_ready_low_, other_late_);
  }
  if (!done_) {
    bad("the case did not finish");
    return false;
  }
  return failures_ == 0;
}

// PASSED-OVER GROUP AND THE OTHER THREAD'S LAST RESERVATION
// Checkpoint accounting from the ports: an id reserved by a group leaving RN1 in cycle Y is taken from Y+1, and an id
// resolved in cycle C can be taken again from C+2.
int AlpDirected::held_at(long cycle, int tid) const {
  int n = 0;
  for (int id = 0; id < cfg_.num_ckpts; id++)
    for (auto s = spans_[id].rbegin(); s != spans_[id].rend(); ++s) {
      if (s->taken >= cycle) continue;
      if (s->freed >= 0 && s->freed + 2 <= cycle) break;  // older spans of the id were freed before this one
      if (tid < 0 || s->tid == tid) n++;
    }
  return n;
}

// checkpoints the thread could take in RN1 in the cycle, keeping the other thread's reserve
int AlpDirected::takeable_at(long cycle, int tid) const {
  const int free = cfg_.num_ckpts - held_at(cycle, -1);
  const int owed = std::max(0, cfg_.ckpt_reserve - held_at(cycle, 1 - tid));
  return std::max(0, free - owed);
}

// checkpoints a group of the thread could take in RN1 in the cycle, keeping the other thread's reserve
int AlpDirected::offer_at(long cycle, int tid) const {
  const int free = cfg_.num_ckpts - held_at(cycle, -1);
  const int owed = std::max(0, cfg_.ckpt_reserve - held_at(cycle, 1 - tid));
  return std::max(0, std::min(cfg_.ckpt_per_group, free - owed));
}

// output credits held at the start of the RN1 cycle, -1 when not recorded
long AlpDirected::credit_at(long cycle) const {
  auto g = granted_.find(cycle);
  auto s = shown_upto_.find(cycle + 1);
  if (g == granted_.end() || s == shown_upto_.end()) return -1;
  return g->second - s->second;
}

bool AlpDirected::present_case(int tid, const std::vector<UopP>& slots) {
  if (!present(tid, slots)) return false;
  expect_.clear();
  CaseGroup g;
  g.tid = tid;
  g.accept = env_.cycle_;
  for (std::size_t s = 0; s < slots.size(); s++) {
    if (!slots[s]) continue;
    g.slots |= 1u << s;
    if (slots[s]->d.dst.valid) g.dests++;
    if (slots[s]->d.branch) {
      g.branches |= 1u << s;
      g.need++;
    }
  }
  open_[tid].push_back(g);
  return true;
}

// a branch-free group: one write and readers of earlier writes, its size stepping through the width
std::vector<UopP> AlpDirected::follower(int tid) {
  const int W = cfg_.rn_width;
  const int f = followers_++;
  const int n = 1 + f % W;
  std::vector<UopP> g(W);
  const uint64_t value = 0xC0DE000000000000ULL | (static_cast<uint64_t>(tid) << 40) |
                         (static_cast<uint64_t>(round_) << 24) | static_cast<uint64_t>(f);
  g[0] = make_uop(tid, write_desc(8 + f % 8, 8 + (f + 1) % 8, 3, value));
  for (int s = 1; s < n; s++) {
    UopDesc d;
    d.src[0].valid = true;
    d.src[0].num = 8 + (f + s) % 8;
    d.src[1].valid = true;
    d.src[1].num = 3;
    g[s] = make_uop(tid, d);
  }
  return g;
}

// resolves the branch holding the checkpoint, up to the resolutions of one cycle
bool AlpDirected::resolve_now(AlpEnv& e, int id) {
  if (static_cast<int>(e.resolves_now_.size()) >= cfg_.br_resolve) return false;
  if (std::find(e.resolves_now_.begin(), e.resolves_now_.end(), id) != e.resolves_now_.end()) return false;
  for (int t = 0; t < 2; t++)
    for (auto& p : e.threads_[t].rob) {
      Uop& u = *p;
      if (!u.d.branch || !u.ckpt_valid || u.ckpt_id != id || u.resolved || u.squashed || u.out_cycle < 0) continue;
      u.resolved = true;
      const int i = static_cast<int>(e.resolves_now_.size());
      e.resolves_now_.push_back(id);
      put_field(e.top_->br_valid, i, 1, 1);
      put_field(e.top_->br_ckpt, i * cfg_.ckpt_w, cfg_.ckpt_w, id);
      for (auto& s : spans_[id])
        if (s.freed < 0) s.freed = e.cycle_;
      return true;
    }
  return false;
}

void AlpDirected::passed_watch(AlpEnv& e) {
  const long now = e.cycle_;
  const int W = cfg_.rn_width;
  granted_[now] = e.credit_granted_;
  shown_upto_[now] = e.groups_since_reset_;
  reserved_by_[now] = -1;
  choice_watch(e);

  if (e.top_->rn_out_valid) {
    const int tid = e.top_->rn_out_tid;
    if (open_[tid].empty()) {
      bad("group of thread " + std::to_string(tid) + " shown in cycle " + std::to_string(now) +
          " with none of the case waiting");
    } else {
      const CaseGroup g = open_[tid].front();
      open_[tid].pop_front();
      case_shown_++;
      uint32_t slots = 0;
      uint32_t branches = 0;
      for (int s = 0; s < W; s++) {
        slots |= static_cast<uint32_t>(get_field(e.top_->rn_out_slot_valid, s, 1)) << s;
        branches |= static_cast<uint32_t>(get_field(e.top_->rn_out_ckpt_valid, s, 1)) << s;
      }
      if (slots != g.slots || branches != g.branches)
        bad("group of thread " + std::to_string(tid) + " shown in cycle " + std::to_string(now) +
            " is not the oldest one waiting, accepted in cycle " + std::to_string(g.accept));
      const long left = now - 2;
      if (g.need > 0) {
        const int offer = offer_at(left, tid);
        if (offer < g.need)
          bad("group of thread " + std::to_string(tid) + " accepted in cycle " + std::to_string(g.accept) +
              " left RN1 in cycle " + std::to_string(left) + " with " + std::to_string(offer) +
              " checkpoints open to it");
        const long wait = g.first_cover < 0 ? 0 : left - g.first_cover;
        longest_wait_ = std::max(longest_wait_, wait);
        round_wait_ = std::max(round_wait_, wait);
        most_covered_ = std::max(most_covered_, g.covered - 1);
        round_covered_ = std::max(round_covered_, g.covered - 1);
        if (g.covered - 1 > kCoverBound && name_ == "ckpt-passed")
          bad("group of thread " + std::to_string(tid) + " accepted in cycle " + std::to_string(g.accept) +
              " left RN1 in cycle " + std::to_string(left) + " after " + std::to_string(g.covered - 1) +
              " other RN1 cycles with its checkpoints open to it, the first " + std::to_string(wait) +
              " cycles before");
      }
      for (int s = 0; s < W; s++)
        if ((branches >> s) & 1) {
          const int id = static_cast<int>(get_field(e.top_->rn_out_ckpt_id, s * cfg_.ckpt_w, cfg_.ckpt_w));
          if (id < cfg_.num_ckpts) spans_[id].push_back({tid, left, -1});
        }
      if (branches) reserved_by_[now] = tid;
    }
  } else if (now - 2 > start_) {
    // nothing left RN1 in x: was a group ready, and was the other thread's group short of checkpoints?
    const long x = now - 2;
    bool ready[2] = {false, false};
    bool short_of[2] = {false, false};
    for (int t = 0; t < 2; t++) {
      if (open_[t].empty() || open_[t].front().accept > x - 1) continue;
      const CaseGroup& h = open_[t].front();
      short_of[t] = h.need > offer_at(x, t);
      ready[t] = !short_of[t] && credit_at(x) >= 1 && e.model_.free_regs(0) >= 2 * W;
    }
    // contested: both oldest groups are covered by their own offers, and one's branches would leave the other short,
    // so the interface lets the thread that reserved last wait one cycle
    bool contested = false;
    for (int u = 0; u < 2; u++) {
      const int t = 1 - u;
      if (open_[u].empty() || open_[t].empty()) continue;
      const CaseGroup& gu = open_[u].front();
      const CaseGroup& gt = open_[t].front();
      if (gu.accept > x - 1 || gt.accept > x - 1 || gu.need == 0 || gt.need == 0) continue;
      if (gu.need <= offer_at(x, u) && gt.need <= offer_at(x, t) && takeable_at(x, t) - gu.need < gt.need)
        contested = true;
    }
    const bool held = (ready[0] && short_of[1]) || (ready[1] && short_of[0]);
    if (contested) {
      // every such cycle is lost while credit and registers allow either group
      turn_waits_++;
      if (!ready[0] && !ready[1]) turn_waits_no_credit_++;
      if ((ready[0] || ready[1]) && turn_waits_ - turn_waits_no_credit_ <= kLostPrinted)
        bad("nothing left RN1 in cycle " + std::to_string(x) + " with both threads' groups covered by their own "
            "offers and contending (thread 0 accepted in cycle " + std::to_string(open_[0].front().accept) +
            ", thread 1 in cycle " + std::to_string(open_[1].front().accept) + ")");
      last_turn_wait_ = x;
    } else if (held) {
      held_back_++;
      const int u = ready[0] && short_of[1] ? 0 : 1;
      if (held_back_ == 1 && name_ == "ckpt-passed")
        bad("thread " + std::to_string(u) + "'s group accepted in cycle " + std::to_string(open_[u].front().accept) +
            " was ready in RN1 cycle " + std::to_string(x) + " and nothing left RN1, while thread " +
            std::to_string(1 - u) + "'s group waited for checkpoints");
    } else if (ready[0] || ready[1]) {
      lost_other_++;
      if (lost_other_ == 1 && name_ == "ckpt-passed")
        bad("nothing left RN1 in cycle " + std::to_string(x) + " with a group covered by its checkpoints and credit");
    }

    // the meeting: the group shown last reserved the checkpoints the other thread's group was covered by
    auto r = reserved_by_.find(now - 1);
    if (r != reserved_by_.end() && r->second >= 0) {
      const int u = r->second;
      const int t = 1 - u;
      if (!open_[t].empty()) {
        const CaseGroup& h = open_[t].front();
        if (h.need > 0 && h.accept <= x - 2 && offer_at(x - 1, t) >= h.need && offer_at(x, t) < h.need) {
          meetings_++;
          if (ready[u]) meetings_follower_++;
          if (cases_printed_ < 3) {
            cases_printed_++;
            std::printf("CASE %s: round %d, thread %d's group of %d branches accepted in cycle %ld, covered by its "
                        "own offer in RN1 cycle %ld; thread %d reserved the last of them in that cycle; in cycle %ld "
                        "%d open to it, nothing left RN1, thread %d's next group %s\n",
                        name_.c_str(), round_, t, h.need, h.accept, x - 1, u, x, offer_at(x, t), u,
                        ready[u] ? "ready and held back" : "not ready");
          }
        }
      }
    }
  }

  // covering offers of each thread's oldest group with branches, for the RN1 cycle just gone
  for (int t = 0; t < 2; t++) {
    if (open_[t].empty()) continue;
    CaseGroup& h = open_[t].front();
    if (h.need == 0 || h.accept > now - 2) continue;
    if (offer_at(now - 1, t) >= h.need) {
      if (h.first_cover < 0) h.first_cover = now - 1;
      h.covered++;
    }
  }
}

void AlpDirected::passed_case(AlpEnv& e) {
  const long now = e.cycle_;
  const int W = cfg_.rn_width;
  e.hold_resolve_[0] = e.hold_resolve_[1] = true;
  // per round: checkpoints thread 0 keeps, free checkpoints below which thread 1's oldest is resolved, and every
  // how many of thread 1's groups carries no branch (0 for none)
  static const int kBase[8] = {1, 2, 1, 2, 1, 2, 1, 2};
  static const int kTarget[8] = {2, 2, 3, 3, 1, 1, 4, 4};
  static const int kPlain[8] = {0, 0, 4, 4, 3, 3, 0, 2};
  const int v = round_ % 8;

  switch (step_) {
    case 0:
      if (round_ == 0 && base_ids_.empty() && at_ < 0) {
        std::printf("CASE %s: each round thread 0 keeps 1 or 2 checkpoints and presents a group of two branches "
                    "every %ld cycles, with a branch-free group behind it; thread 1 presents a group with a branch "
                    "in every cycle it is ready, some rounds with a branch-free group among them; thread 1's oldest "
                    "checkpoint is resolved whenever fewer than 1 to 4 are free in the model, and thread 0's %ld "
                    "cycles after they are shown; %ld cycles per round\n",
                    name_.c_str(), kBranchyEvery, kHoldShown, kStreamCycles);
        std::printf("CASE %s: expected every group shown once and in order, no output cycle lost while a thread's "
                    "group is covered beside a group short of checkpoints, each group with branches out of RN1 "
                    "after at most %ld other RN1 cycles with its checkpoints open to it\n",
                    name_.c_str(), kCoverBound);
      }
      if (!e.rdy_[0]) break;
      {
        std::vector<UopP> g(W);
        for (int b = 0; b < kBase[v]; b++) g[b] = make_uop(0, branch_desc());
        present_case(0, g);
      }
      at_ = now;
      step_ = 1;
      break;
    case 1:
      if (open_[0].empty() && e.model_.live_ckpts(0) == kBase[v]) {
        base_ids_.clear();
        for (int id = 0; id < cfg_.num_ckpts; id++)
          if (e.model_.ckpt_owner(id) == 0) base_ids_.push_back(id);
        stream_end_ = now + kStreamCycles;
        last_branchy_ = now - kBranchyEvery + 3;
        follower_due_ = false;
        other_groups_round_ = 0;
        step_ = 2;
      } else if (now > at_ + 40) {
        bad("round " + std::to_string(round_) + ": thread 0 holds " + std::to_string(e.model_.live_ckpts(0)) +
            " checkpoints, expected " + std::to_string(kBase[v]));
        done_ = true;
      }
      break;
    case 2: {
      // thread 0's checkpoints go back once they have been held a while, thread 1's oldest when few are free
      for (int id = 0; id < cfg_.num_ckpts; id++) {
        if (e.model_.ckpt_owner(id) != 0 || std::count(base_ids_.begin(), base_ids_.end(), id)) continue;
        if (!spans_[id].empty() && spans_[id].back().freed < 0 && spans_[id].back().taken + 2 + kHoldShown <= now)
          resolve_now(e, id);
      }
      const int free = cfg_.num_ckpts - e.model_.live_ckpts(0) - e.model_.live_ckpts(1);
      if (free < kTarget[v]) {
        int oldest = -1;
        for (int id = 0; id < cfg_.num_ckpts; id++) {
          if (e.model_.ckpt_owner(id) != 1 || spans_[id].empty() || spans_[id].back().freed >= 0) continue;
          if (oldest < 0 || spans_[id].back().taken < spans_[oldest].back().taken) oldest = id;
        }
        if (oldest >= 0) resolve_now(e, oldest);
      }

      if (now < stream_end_) {
        if (e.rdy_[0] && (follower_due_ || now >= last_branchy_ + kBranchyEvery)) {
          if (follower_due_) {
            present_case(0, follower(0));
            follower_due_ = false;
          } else {
            std::vector<UopP> g(W);
            g[0] = make_uop(0, write_desc(16 + round_ % 8, 3, -1,
                                          0xB000000000000000ULL | (static_cast<uint64_t>(round_) << 16) |
                                              static_cast<uint64_t>(now & 0xffff)));
            g[1] = make_uop(0, branch_desc());
            g[2] = make_uop(0, branch_desc());
            present_case(0, g);
            last_branchy_ = now;
            follower_due_ = true;
          }
        } else if (e.rdy_[1]) {
          const int n = ++other_groups_round_;
          if (kPlain[v] && n % kPlain[v] == 0) {
            present_case(1, follower(1));
          } else {
            std::vector<UopP> g(W);
            g[0] = make_uop(1, write_desc(16 + n % 8, 3, -1,
                                          0xA000000000000000ULL | (static_cast<uint64_t>(round_) << 16) |
                                              static_cast<uint64_t>(n)));
            g[1] = make_uop(1, branch_desc());
            present_case(1, g);
          }
        }
        break;
      }
      at_ = now;
      step_ = 3;
      break;
    }
    case 3:
      if (open_[0].empty() && open_[1].empty()) {
        step_ = 4;
      } else if (now > at_ + 200) {
        bad("round " + std::to_string(round_) + ": " + std::to_string(open_[0].size() + open_[1].size()) +
            " groups never shown");
        done_ = true;
        break;
      }
      [[fallthrough]];
    case 4: {
      // every checkpoint goes back, two a cycle
      bool live = false;
      for (int id = 0; id < cfg_.num_ckpts; id++)
        if (e.model_.ckpt_owner(id) >= 0) {
          live = true;
          resolve_now(e, id);
        }
      if (step_ == 4 && !live) {
        at_ = now + 3;
        step_ = 5;
      }
      break;
    }
    case 5:
      if (now < at_) break;
      std::printf("CASE %s: round %d (thread 0 keeps %d, resolve below %d free, branch-free thread 1 group every %d): "
                  "%ld meetings, %ld output cycles lost beside a group short of checkpoints, longest wait %ld "
                  "cycles, most covered cycles %ld\n",
                  name_.c_str(), round_, kBase[v], kTarget[v], kPlain[v], meetings_ - round_meetings_,
                  held_back_ - round_held_, round_wait_, round_covered_);
      round_covered_ = 0;
      round_meetings_ = meetings_;
      round_held_ = held_back_;
      round_wait_ = 0;
      if (++round_ == rounds_) {
        std::printf("CASE %s: seen %ld meetings in %d rounds, %ld with the reserving thread's next group covered; "
                    "%ld output cycles lost beside a group short of checkpoints, %ld others; longest wait %ld "
                    "cycles, most covered cycles %ld\n",
                    name_.c_str(), meetings_, rounds_, meetings_follower_, held_back_, lost_other_, longest_wait_,
                    most_covered_);
        done_ = true;
      } else {
        at_ = now;
        step_ = 0;
      }
      break;
  }
}

// CONTESTED CHECKPOINTS AND THE FIRST CREDIT AFTER NONE
// Thread 0 holds 11 checkpoints and thread 1, which reserved last, holds 2. The 3 free ones cover either thread's group
// of two branches but not both. Both groups wait in RN1 for credit. A credit returned in R can be taken from R+1, and a
// group that enters RN2 in X is shown in X+2, so the first of them is shown in R+3 whichever thread holds the turn.
void AlpDirected::turn_watch(AlpEnv& e) {
  const long now = e.cycle_;
  if (step_ < 6 || !e.top_->rn_out_valid) return;
  const int tid = e.top_->rn_out_tid;
  if (pair_accept_[tid] < 0 || pair_shown_[tid] >= 0) return;
  pair_shown_[tid] = now;
  int held = 0;
  for (int s = 0; s < cfg_.rn_width; s++) held += static_cast<int>(get_field(e.top_->rn_out_ckpt_valid, s, 1));
  if (held != cfg_.ckpt_per_group)
    bad("contested group of thread " + std::to_string(tid) + " shown in cycle " + std::to_string(now) + " with " +
        std::to_string(held) + " checkpoints, expected " + std::to_string(cfg_.ckpt_per_group));
  if (first_tid_ < 0) {
    first_tid_ = tid;
    if (now != credit_from_ + 3)
      bad("first contested group (thread " + std::to_string(tid) + ", accepted in cycle " +
          std::to_string(pair_accept_[tid]) + ") shown in cycle " + std::to_string(now) + ", expected " +
          std::to_string(credit_from_ + 3) + " for the credit returned from cycle " + std::to_string(credit_from_));
    if (e.model_.live_ckpts(0) + e.model_.live_ckpts(1) != cfg_.num_ckpts - 1)
      bad("after the first contested group the model holds " +
          std::to_string(e.model_.live_ckpts(0) + e.model_.live_ckpts(1)) + " checkpoints live, expected " +
          std::to_string(cfg_.num_ckpts - 1));
  } else if (turn_resolve_at_ < 0) {
    bad("second contested group (thread " + std::to_string(tid) + ") shown in cycle " + std::to_string(now) +
        " with one checkpoint free");
  } else if (now != turn_resolve_at_ + 4) {
    bad("second contested group (thread " + std::to_string(tid) + ") shown in cycle " + std::to_string(now) +
        ", expected " + std::to_string(turn_resolve_at_ + 4) + " for the resolution of cycle " +
        std::to_string(turn_resolve_at_));
  }
}

void AlpDirected::turn_case(AlpEnv& e) {
  const long now = e.cycle_;
  const int W = cfg_.rn_width;
  const int fill = cfg_.num_ckpts - cfg_.ckpt_reserve - 3;  // thread 0's checkpoints, 3 left free
  e.hold_resolve_[0] = e.hold_resolve_[1] = true;
  auto branches = [this, W](int tid, int n) {
    std::vector<UopP> g(W);
    for (int b = 0; b < n; b++) g[b] = make_uop(tid, branch_desc());
    return g;
  };

  switch (step_) {
    case 0:
      // thread 0 fills its checkpoints, and no credit goes back from here
      e.hold_credit_ = true;
      if (!e.rdy_[0]) break;
      {
        const int left = fill - 2 * setup_groups_;
        present(0, branches(0, std::min(left, 2)));
        setup_groups_++;
        at_ = now;
        if (left <= 2) step_ = 1;
      }
      break;
    case 1:
      // thread 1 reserves last, so thread 0 holds the turn
      if (expect_.empty() && e.model_.live_ckpts(0) == fill) {
        if (!e.rdy_[1]) break;
        present(1, branches(1, 2));
        at_ = now;
        step_ = 2;
      } else if (now > at_ + 40) {
        bad("thread 0 holds " + std::to_string(e.model_.live_ckpts(0)) + " checkpoints, expected " +
            std::to_string(fill));
        done_ = true;
      }
      break;
    case 2:
      if (expect_.empty() && e.model_.live_ckpts(1) == 2) {
        read_ckpt_free(3);
        base_ids_.clear();
        for (int id = 0; id < cfg_.num_ckpts; id++)
          if (e.model_.ckpt_owner(id) == 0) base_ids_.push_back(id);
        at_ = now;
        step_ = 3;
      } else if (now > at_ + 40) {
        bad("thread 1 holds " + std::to_string(e.model_.live_ckpts(1)) + " checkpoints, expected 2");
        done_ = true;
      }
      break;
    case 3: {
      // branch-free groups of thread 0 take the credits still held
      const long unclaimed = e.credit_granted_ - e.groups_since_reset_ - static_cast<long>(expect_.size());
      at_ = now;
      if (unclaimed <= 0)
        step_ = 4;
      else if (e.rdy_[0])
        present(0, follower(0));
      break;
    }
    case 4:
      if (!expect_.empty() || e.credit_granted_ != e.groups_since_reset_) {
        if (now > at_ + 40) {
          bad("credit or groups left in the block by cycle " + std::to_string(now));
          done_ = true;
        }
        break;
      }
      if (!e.rdy_[0]) break;
      present(0, branches(0, 2));
      pair_accept_[0] = now;
      step_ = 5;
      break;
    case 5:
      if (!e.rdy_[1]) {
        bad("rn_in_ready[1] low in cycle " + std::to_string(now) + ", the cycle after thread 0's contested group");
        done_ = true;
        break;
      }
      present(1, branches(1, 2));
      pair_accept_[1] = now;
      credit_from_ = now + 1 + turn_delay_;  // d cycles after both groups first wait in RN1
      std::printf("CASE %s: thread 0 holds %d checkpoints and thread 1, which reserved last, holds 2; no credit held; "
                  "groups of two branches accepted from thread 0 in cycle %ld and thread 1 in cycle %ld; a credit "
                  "returned in cycle %ld (d = %d) and every cycle after\n",
                  name_.c_str(), fill, pair_accept_[0], pair_accept_[1], credit_from_, turn_delay_);
      std::printf("CASE %s: expected one group shown in cycle %ld with two checkpoints, the other shown four cycles "
                  "after a branch of thread 0 resolves, %ld cycles later\n",
                  name_.c_str(), credit_from_ + 3, kTurnHold);
      step_ = 6;
      break;
    case 6:
      if (first_tid_ < 0) {
        if (now > credit_from_ + 40) {
          bad("no contested group shown by cycle " + std::to_string(now));
          done_ = true;
        }
        break;
      }
      if (turn_resolve_at_ < 0) {
        if (now >= pair_shown_[first_tid_] + kTurnHold && resolve_now(e, base_ids_.front())) turn_resolve_at_ = now;
        break;
      }
      if (pair_shown_[1 - first_tid_] >= 0) {
        std::printf("CASE %s: seen thread %d's group in cycle %ld (credit from cycle %ld), thread %d's group in cycle "
                    "%ld after checkpoint %d resolved in cycle %ld\n",
                    name_.c_str(), first_tid_, pair_shown_[first_tid_], credit_from_, 1 - first_tid_,
                    pair_shown_[1 - first_tid_], base_ids_.front(), turn_resolve_at_);
        e.hold_resolve_[0] = e.hold_resolve_[1] = false;
        done_ = true;
      } else if (now > turn_resolve_at_ + 40) {
        bad("second contested group not shown by cycle " + std::to_string(now) + ", resolution in cycle " +
            std::to_string(turn_resolve_at_));
        done_ = true;
      }
      break;
  }

  // credit from R on
  if (step_ == 6 && now == credit_from_) {
    e.hold_credit_ = false;
    granted_at_credit_ = e.credit_granted_;
  }
  if (step_ == 6 && now > credit_from_ && now <= credit_from_ + 4 &&
      e.credit_granted_ != granted_at_credit_ + now - credit_from_)
    bad("testbench: no credit returned in cycle " + std::to_string(now - 1));
  if (done_) e.hold_credit_ = false;
}

// LOST RENAME CYCLES
// Judges RN1 cycle x = now - 2 before the group shown now is taken off open_, so each thread's oldest open group is
// the one that was in RN1 in x. The RN2 entry is not on the ports: a group that enters RN2 in x is shown in x+2,
// because the second rename stage and the output register take a cycle each and never stall. A group accepted in c is
// in RN1 from c+1 once every older group of its thread has left.
void AlpDirected::choice_watch(AlpEnv& e) {
  const long now = e.cycle_;
  const long x = now - 2;
  if (x <= start_) return;
  const int W = cfg_.rn_width;
  const bool entered = e.top_->rn_out_valid;
  const long credit = credit_at(x);
  if (credit < 0) {
    bad("testbench: no credit record for RN1 cycle " + std::to_string(x));
    return;
  }

  bool waiting[2] = {false, false};
  bool alone[2] = {false, false};   // covered by the thread's own takeable checkpoints
  bool allowed[2] = {false, false};  // ... and by credit and registers
  int need[2] = {0, 0};
  for (int t = 0; t < 2; t++) {
    if (open_[t].empty() || open_[t].front().accept > x - 1) continue;
    const CaseGroup& g = open_[t].front();
    waiting[t] = true;
    need[t] = g.need;
    alone[t] = g.need <= offer_at(x, t);
    const bool regs = g.dests == 0 || (e.model_.free_regs(0) >= 2 * W && e.model_.free_regs(1) >= 2 * W);
    allowed[t] = alone[t] && credit >= 1 && regs;
  }
  if (!waiting[0] && !waiting[1]) return;
  rn1_cycles_++;

  // contest: either group fits alone, within its thread's limit, but not both
  const int limit = cfg_.num_ckpts - cfg_.ckpt_reserve;
  const int free = cfg_.num_ckpts - held_at(x, -1);
  const int held[2] = {held_at(x, 0), held_at(x, 1)};
  if (waiting[0] && waiting[1]) {
    both_waiting_++;
    const bool fit = need[0] + need[1] <= free && held[0] + need[0] <= limit && held[1] + need[1] <= limit;
    if (alone[0] && alone[1] && !fit) contests_++;
  }
  // the turn: a reservation in x-1 by thread u hands it to the other thread for x, whatever else happened in x-1
  auto r = reserved_by_.find(now - 1);
  const int reserver = r == reserved_by_.end() ? -1 : r->second;
  if (waiting[0] && waiting[1] && allowed[0] && allowed[1] && reserver >= 0 && entered) {
    const bool fit = need[0] + need[1] <= free && held[0] + need[0] <= limit && held[1] + need[1] <= limit;
    if (!fit) {
      turn_checks_++;
      const int tid = e.top_->rn_out_tid;
      if (tid == reserver) {
        turn_wrong_++;
        if (turn_wrong_ <= kLostPrinted)
          bad("RN1 cycle " + std::to_string(x) + ": thread " + std::to_string(tid) + "'s group entered RN2 in a "
              "contest, but thread " + std::to_string(tid) + " reserved checkpoints in cycle " +
              std::to_string(x - 1) + ", so thread " + std::to_string(1 - tid) + " holds the turn");
      }
    }
  }

  if (!allowed[0] && !allowed[1]) return;
  covered_++;
  if (entered) return;

  lost_++;
  if (waiting[0] && waiting[1]) lost_both_++;
  int fresh = 0;
  for (int id = 0; id < cfg_.num_ckpts; id++)
    for (const Span& s : spans_[id])
      if (s.freed == x - 2) fresh++;
  if (fresh) lost_fresh_++;
  if (lost_ <= kLostPrinted) {
    std::string state;
    for (int t = 0; t < 2; t++) {
      state += " thread " + std::to_string(t) + ":";
      if (!waiting[t]) {
        state += " no group,";
      } else {
        state += " group accepted in cycle " + std::to_string(open_[t].front().accept) + " needs " +
                 std::to_string(need[t]) + ", offered " + std::to_string(offer_at(x, t)) + ",";
      }
      state += " holds " + std::to_string(held[t]) + ";";
    }
    std::printf("LOST %s: RN1 cycle %ld, nothing entered RN2 (nothing shown in cycle %ld):%s free %d, credit %ld, "
                "checkpoints freed for groups from this cycle %d\n",
                name_.c_str(), x, now, state.c_str(), free, credit, fresh);
    if (lost_ == 1)
      bad("RN1 cycle " + std::to_string(x) + " lost: a waiting group was covered by the takeable checkpoints, credit "
          "and registers, and no group entered RN2");
  }
}

// a group of the given size without destinations, its branches on random slots
std::vector<UopP> AlpDirected::plain(int tid, int slots, int branches) {
  const int W = cfg_.rn_width;
  std::vector<int> order(slots);
  for (int s = 0; s < slots; s++) order[s] = s;
  std::shuffle(order.begin(), order.end(), env_.rng_);
  std::vector<UopP> g(W);
  for (int s = 0; s < slots; s++) {
    if (std::find(order.begin(), order.begin() + branches, s) != order.begin() + branches) {
      g[s] = make_uop(tid, branch_desc());
    } else {
      UopDesc d;
      d.src[0].valid = true;
      d.src[0].num = 3;
      g[s] = make_uop(tid, d);
    }
  }
  return g;
}

// resolves live checkpoints of groups already shown, up to the resolutions of one cycle; true while any is live
bool AlpDirected::resolve_all(AlpEnv& e) {
  bool live = false;
  for (int id = 0; id < cfg_.num_ckpts; id++)
    if (!spans_[id].empty() && spans_[id].back().freed < 0) {
      live = true;
      resolve_now(e, id);
    }
  return live;
}

// CHECKPOINT FREED BEHIND A CONTEST
// Thread 1 holds 3 checkpoints (the last one K) and thread 0, which reserved last, holds 11, so 2 are free and thread 1
// holds the turn. With no credit held, thread 0's group of two branches is accepted in A and thread 1's in A+1, with
// thread 1's group of one branch accepted in A+2 behind it. In R = A+3+d a credit is returned, and every cycle after,
// and K is resolved, so it can be taken from R+2. Either group of two can enter RN2 in R+1. When it is thread 1's, K
// covers thread 1's group of one branch in R+2 and not thread 0's group, so that group enters RN2 in R+2 and is shown
// in R+4.
void AlpDirected::resolve_watch(AlpEnv& e) {
  const long now = e.cycle_;
  if (resolve_r_ < 0 || !e.top_->rn_out_valid) return;
  const int tid = e.top_->rn_out_tid;
  if (open_[tid].empty()) return;
  const long accept = open_[tid].front().accept;
  if (shown_first_ < 0 && accept == pair_accept_[tid]) {
    shown_first_ = now;
    first_thread_ = tid;
  }
  if (tid == 1 && accept == accept_one_) shown_one_ = now;
}

void AlpDirected::resolve_case(AlpEnv& e) {
  const long now = e.cycle_;
  const int fill = cfg_.num_ckpts - cfg_.ckpt_reserve - 3;  // thread 0's checkpoints, 2 left free
  e.hold_resolve_[0] = e.hold_resolve_[1] = true;

  switch (step_) {
    case 0:
      // thread 1 takes 3 checkpoints, and no credit goes back from here
      e.hold_credit_ = true;
      if (!e.rdy_[1]) break;
      present_case(1, plain(1, 2, 2));
      step_ = 1;
      break;
    case 1:
      if (!e.rdy_[1]) break;
      present_case(1, plain(1, 1, 1));
      at_ = now;
      step_ = 2;
      break;
    case 2:
      // thread 0 reserves last, so thread 1 holds the turn
      if (!open_[1].empty()) {
        if (now > at_ + 40) {
          bad("thread 1's first groups not shown by cycle " + std::to_string(now));
          done_ = true;
        }
        break;
      }
      if (!e.rdy_[0]) break;
      present_case(0, plain(0, setup_groups_ < 5 ? 2 : 1, setup_groups_ < 5 ? 2 : 1));
      at_ = now;
      if (++setup_groups_ == 6) step_ = 3;
      break;
    case 3:
      if (open_[0].empty() && e.model_.live_ckpts(0) == fill && e.model_.live_ckpts(1) == 3) {
        long last = -1;
        for (int id = 0; id < cfg_.num_ckpts; id++)
          if (!spans_[id].empty() && spans_[id].back().tid == 1 && spans_[id].back().taken > last) {
            last = spans_[id].back().taken;
            resolve_ckpt_ = id;
          }
        read_ckpt_free(2);
        at_ = now;
        step_ = 4;
      } else if (now > at_ + 40) {
        bad("thread 0 holds " + std::to_string(e.model_.live_ckpts(0)) + " checkpoints and thread 1 " +
            std::to_string(e.model_.live_ckpts(1)) + ", expected " + std::to_string(fill) + " and 3");
        done_ = true;
      }
      break;
    case 4: {
      // groups of thread 0 without branches take the credits still held
      const long unclaimed = e.credit_granted_ - e.groups_since_reset_ -
                             static_cast<long>(open_[0].size() + open_[1].size());
      at_ = now;
      if (unclaimed <= 0)
        step_ = 5;
      else if (e.rdy_[0])
        present_case(0, plain(0, cfg_.rn_width, 0));
      break;
    }
    case 5:
      if (!open_[0].empty() || !open_[1].empty() || e.credit_granted_ != e.groups_since_reset_) {
        if (now > at_ + 40) {
          bad("credit or groups left in the block by cycle " + std::to_string(now));
          done_ = true;
        }
        break;
      }
      if (!e.rdy_[0]) break;
      present_case(0, plain(0, 2, 2));
      pair_accept_[0] = now;
      step_ = 6;
      break;
    case 6:
      if (!e.rdy_[1]) {
        bad("rn_in_ready[1] low in cycle " + std::to_string(now) +
            ", the cycle after thread 0's group of two branches");
        done_ = true;
        break;
      }
      present_case(1, plain(1, 2, 2));
      pair_accept_[1] = now;
      step_ = 7;
      break;
    case 7:
      if (!e.rdy_[1]) {
        bad("rn_in_ready[1] low in cycle " + std::to_string(now) + ", with one group of thread 1 in the block");
        done_ = true;
        break;
      }
      present_case(1, plain(1, 1, 1));
      accept_one_ = now;
      resolve_r_ = now + 1 + turn_delay_;  // d cycles after the last group of the case is accepted
      std::printf("CASE %s: thread 1 holds 3 checkpoints (the last %d) and thread 0, which reserved last, holds %d; no "
                  "credit held; groups of two branches accepted from thread 0 in cycle %ld and thread 1 in cycle %ld, "
                  "thread 1's group of one branch in cycle %ld; in cycle %ld (d = %d) checkpoint %d resolved and a "
                  "credit returned, and a credit in every cycle after\n",
                  name_.c_str(), resolve_ckpt_, fill, pair_accept_[0], pair_accept_[1], accept_one_, resolve_r_,
                  turn_delay_, resolve_ckpt_);
      std::printf("CASE %s: expected a group of two branches shown in cycle %ld; if it is thread 1's, thread 1's group "
                  "of one branch shown in cycle %ld; no RN1 cycle lost while a waiting group is covered\n",
                  name_.c_str(), resolve_r_ + 3, resolve_r_ + 4);
      step_ = 8;
      [[fallthrough]];
    case 8:
      if (now < resolve_r_) break;
      e.hold_credit_ = false;
      granted_at_credit_ = e.credit_granted_;
      if (!resolve_now(e, resolve_ckpt_)) {
        bad("testbench: checkpoint " + std::to_string(resolve_ckpt_) + " could not be resolved in cycle " +
            std::to_string(now));
        done_ = true;
        break;
      }
      step_ = 9;
      break;
    case 9:
      if (now < resolve_r_ + kResolveDrain) break;
      if (shown_first_ != resolve_r_ + 3)
        bad("no group entered RN2 in cycle " + std::to_string(resolve_r_ + 1) + " (R+1): the first group of two "
            "branches was shown in cycle " + std::to_string(shown_first_) + ", expected " +
            std::to_string(resolve_r_ + 3) + ", with 2 checkpoints offered and credit from cycle " +
            std::to_string(resolve_r_));
      if (first_thread_ == 1 && shown_one_ != resolve_r_ + 4)
        bad("thread 1's group of one branch shown in cycle " + std::to_string(shown_one_) + ", expected " +
            std::to_string(resolve_r_ + 4) + ": in cycle " + std::to_string(resolve_r_ + 2) + " checkpoint " +
            std::to_string(resolve_ckpt_) + ", resolved in cycle " + std::to_string(resolve_r_) +
            ", covers it and not thread 0's group of two");
      std::printf("CASE %s: offered in R+1 to thread 0 %d, thread 1 %d; in R+2 to thread 0 %d, thread 1 %d\n",
                  name_.c_str(), offer_at(resolve_r_ + 1, 0), offer_at(resolve_r_ + 1, 1),
                  offer_at(resolve_r_ + 2, 0), offer_at(resolve_r_ + 2, 1));
      std::printf("CASE %s: seen thread %d's group of two branches shown in cycle %ld (R+%ld), thread 1's group of one "
                  "branch %s%ld%s\n",
                  name_.c_str(), first_thread_, shown_first_, shown_first_ - resolve_r_,
                  shown_one_ < 0 ? "not shown by cycle " : "shown in cycle ", shown_one_ < 0 ? now : shown_one_,
                  shown_one_ < 0 ? "" : (" (R+" + std::to_string(shown_one_ - resolve_r_) + ")").c_str());
      at_ = now;
      step_ = 10;
      [[fallthrough]];
    case 10:
      // the rest goes back, two a cycle
      if (!resolve_all(e) && open_[0].empty() && open_[1].empty()) {
        e.hold_resolve_[0] = e.hold_resolve_[1] = false;
        done_ = true;
      } else if (now > at_ + 100) {
        bad("groups of the case not shown by cycle " + std::to_string(now));
        done_ = true;
      }
      break;
  }

  // credit from R on
  if (step_ >= 9 && now > resolve_r_ && now <= resolve_r_ + 4 &&
      e.credit_granted_ != granted_at_credit_ + now - resolve_r_)
    bad("testbench: no credit returned in cycle " + std::to_string(now - 1));
  if (done_) e.hold_credit_ = false;
}

// CONTEST TRAFFIC
// Both threads present groups of 1 to 8 slots with up to two branches and no destinations whenever they are ready,
// taking turns when both are. A credit goes back whenever fewer than 15 are outstanding, and one live checkpoint is
// resolved in 45% of the cycles, so the checkpoints run short while credit and registers do not.
void AlpDirected::contest_case(AlpEnv& e) {
  const long now = e.cycle_;
  const int W = cfg_.rn_width;
  e.hold_resolve_[0] = e.hold_resolve_[1] = true;
  // this rule replaces the harness's own returns, which are dropped so that none is left for the drain
  e.hold_credit_ = true;
  e.credit_returns_.clear();
  if (e.credit_to_grant_ == 0 && e.credit_granted_ - e.groups_since_reset_ < kContestCredit) e.credit_to_grant_ = 1;

  if (step_ == 0) {
    std::printf("CASE %s: %ld cycles of groups of 1 to %d slots with up to %d branches and no destinations from both "
                "threads whenever ready, in turn when both are; a credit returned whenever fewer than %ld are "
                "outstanding; one live checkpoint resolved in %.0f%% of the cycles\n",
                name_.c_str(), kContestCycles, W, cfg_.ckpt_per_group, kContestCredit, 100 * kContestResolve);
    std::printf("CASE %s: expected a group entering RN2 in every RN1 cycle in which the checkpoints groups may take "
                "(freed in C, takeable from C+2, within NUM_CKPTS - CKPT_RESERVE per thread), credit and registers "
                "cover a waiting group; at least %ld cycles in which they cover either group alone but not both\n",
                name_.c_str(), min_contests_);
    contest_end_ = now + kContestCycles;
    step_ = 1;
  }

  // one live checkpoint of a shown group
  if (step_ == 1 && e.chance(kContestResolve)) {
    std::vector<int> live;
    for (int id = 0; id < cfg_.num_ckpts; id++)
      if (!spans_[id].empty() && spans_[id].back().freed < 0) live.push_back(id);
    std::shuffle(live.begin(), live.end(), e.rng_);
    for (int id : live)
      if (resolve_now(e, id)) {
        contest_resolves_++;
        break;
      }
  }

  if (step_ == 1) {
    if (now < contest_end_) {
      int tid = -1;
      if (e.rdy_[0] && e.rdy_[1]) {
        tid = contest_next_;
        contest_next_ = 1 - contest_next_;
      } else if (e.rdy_[0] || e.rdy_[1]) {
        tid = e.rdy_[0] ? 0 : 1;
      }
      if (tid >= 0) {
        const int slots = e.rnd(1, W);
        present_case(tid, plain(tid, slots, e.rnd(0, std::min(slots, cfg_.ckpt_per_group))));
        contest_groups_[tid]++;
      }
      return;
    }
    at_ = now;
    step_ = 2;
  }

  // the rest goes back, two a cycle
  if (!resolve_all(e) && open_[0].empty() && open_[1].empty()) {
    std::printf("CASE %s: seen %ld and %ld groups, %ld resolutions, %ld RN1 cycles with a group of each thread, %ld "
                "contests, %ld covered cycles, %ld lost (%ld with both waiting, %ld with a checkpoint freed for groups "
                "in that cycle)\n",
                name_.c_str(), contest_groups_[0], contest_groups_[1], contest_resolves_, both_waiting_, contests_,
                covered_, lost_, lost_both_, lost_fresh_);
    e.hold_resolve_[0] = e.hold_resolve_[1] = false;
    e.hold_credit_ = false;
    done_ = true;
  } else if (now > at_ + 200) {
    bad("groups of the case not shown by cycle " + std::to_string(now));
    e.hold_credit_ = false;
    done_ = true;
  }
}

// MOVE COUNT LIMIT BEHIND A FAILED MOVE
// The root register is brought to the count limit. The next group (full unless --limit-slots says otherwise) leads
// with a move from the root, which must be a copy, and moves the copy on in its other slots, as a fan or with
// --move-chain 1 as a chain. The copy reaches the limit inside the group, so the moves past that are copies again.
// Commits are held until the group is shown. The registers are then read between writes that cycle the free
// registers, overwritten and read again.
void AlpDirected::limit_queue(int tid, const std::vector<UopDesc>& descs) {
  const int W = cfg_.rn_width;
  std::vector<UopP> g;
  for (const UopDesc& desc : descs) {
    UopDesc d = desc;
    if (d.move) d.value = env_.threads_[tid].lval[d.src[0].index()];
    g.push_back(make_uop(tid, d));
    if (static_cast<int>(g.size()) == W) {
      queued_.push_back(g);
      g.clear();
    }
  }
  if (!g.empty()) queued_.push_back(g);
}

// readers of every register the case mapped, two a micro-op
void AlpDirected::limit_readers(int tid) {
  std::vector<int> regs;
  for (int r = 1; r <= limit_slots_; r++) regs.push_back(r);
  regs.push_back(kRootReg);
  for (int r = kRootMoves; r < kRootMoves + cfg_.count_max - 1; r++) regs.push_back(r);
  std::vector<UopDesc> descs;
  for (std::size_t i = 0; i < regs.size(); i += 2) {
    UopDesc d;
    d.src[0].valid = true;
    d.src[0].num = regs[i];
    d.src[1].valid = true;
    d.src[1].num = i + 1 < regs.size() ? regs[i + 1] : regs[0];
    descs.push_back(d);
  }
  const std::size_t before = queued_.size();
  limit_queue(tid, descs);
  reader_groups_ += static_cast<int>(queued_.size() - before);
}

// full groups of new writes to x16 up, with the case's readers after every few
void AlpDirected::limit_churn(int tid, int groups) {
  const int W = cfg_.rn_width;
  for (int n = 0; n < groups; n++) {
    std::vector<UopDesc> descs;
    for (int s = 0; s < W; s++) {
      const uint64_t value = 0xC4A2000000000000ULL | (static_cast<uint64_t>(churn_groups_) << 8) |
                             static_cast<uint64_t>(s);
      descs.push_back(write_desc(kChurnRegs + (s + churn_groups_) % 8, 3, 4, value));
    }
    limit_queue(tid, descs);
    churn_groups_++;
    if ((n + 1) % kReadEvery == 0) limit_readers(tid);
  }
}

bool AlpDirected::limit_shown(const std::vector<UopP>& slots) const {
  for (auto& p : slots)
    if (p->out_cycle < 0) return false;
  return !slots.empty();
}

// Expected from the rule alone: a move is eliminated when the count of its source's tag, after the earlier
// eliminations, stays at or below count_max; every other destination is a new register of count one. The seen new
// tags only name the registers.
void AlpDirected::limit_judge() {
  std::map<int, int> count;  // case registers by tag
  std::map<int, int> map;    // logical register to tag
  std::vector<UopP> all = root_;
  all.insert(all.end(), limit_.begin(), limit_.end());
  const std::size_t first_limit = root_.size();
  for (std::size_t i = 0; i < all.size(); i++) {
    const Uop& u = *all[i];
    const bool in_limit = i >= first_limit;
    const int src = u.d.move ? map[u.d.src[0].num] : -1;
    const bool want_elim = u.d.move && count[src] + 1 <= cfg_.count_max;
    std::string expected;
    bool ok = u.elim == want_elim;
    if (want_elim) {
      expected = "eliminated onto tag " + std::to_string(src) + ", count " + std::to_string(count[src] + 1);
      ok = ok && u.dst_tag == src;
      count[src]++;
      map[u.d.dst.num] = src;
    } else {
      expected = "a new register";
      if (u.d.move) expected += " (count of tag " + std::to_string(src) + " is " + std::to_string(count[src]) + ")";
      ok = ok && cfg_.tag_in_range(0, u.dst_tag) && count[u.dst_tag] == 0;
      count[u.dst_tag] = 1;
      map[u.d.dst.num] = u.dst_tag;
    }
    std::string stim = u.d.move ? "mv x" + std::to_string(u.d.dst.num) + ",x" + std::to_string(u.d.src[0].num)
                                : "add x" + std::to_string(u.d.dst.num) + ",x3,x4";
    std::string seen = "elim " + std::to_string(u.elim ? 1 : 0) + " tag " + std::to_string(u.dst_tag);
    std::printf("CASE %s: %s group slot %zu %s shown in cycle %ld: expected %s, seen %s%s\n", name_.c_str(),
                in_limit ? "limit" : "root", in_limit ? i - first_limit : i, stim.c_str(), u.out_cycle,
                expected.c_str(), seen.c_str(), ok ? "" : " MISMATCH");
    if (in_limit && u.elim) limit_eliminated_++;
    if (!ok)
      bad(std::string(in_limit ? "limit" : "root") + " group " + stim + " shown in cycle " +
          std::to_string(u.out_cycle) + ": expected " + expected + ", seen " + seen);
  }
  limit_judged_ = true;
}

void AlpDirected::limit_case(AlpEnv& e) {
  const long now = e.cycle_;
  const int tid = 0;

  if (!queued_.empty() && e.rdy_[tid] && present(tid, queued_.front())) queued_.pop_front();
  if (!limit_judged_ && limit_shown(limit_) && limit_shown(root_)) limit_judge();
  if (step_ > 0 && now > at_ + kPhaseBound) {
    bad("phase " + std::to_string(step_) + " not finished " + std::to_string(kPhaseBound) + " cycles after it began, " +
        std::to_string(queued_.size()) + " groups not presented, " + std::to_string(expect_.size()) + " not shown, " +
        std::to_string(e.threads_[tid].rob.size()) + " not committed");
    if (!e.threads_[tid].rob.empty()) {
      const Uop& u = *e.threads_[tid].rob.front();
      std::printf("INFO %s: oldest not committed seq %lu shown in cycle %ld, executed %d, attempts %d, done %ld\n",
                  name_.c_str(), static_cast<unsigned long>(u.seq), u.out_cycle, u.executed ? 1 : 0, u.attempts,
                  u.done_cycle);
      for (int k = 0; k < 3; k++)
        if (u.d.src[k].valid)
          std::printf("INFO %s: source %d %s tag %d written %ld count %d\n", name_.c_str(), k,
                      lreg_name(u.d.src[k]).c_str(), u.src_tag[k], e.model_.reg(u.d.src[k].fp, u.src_tag[k]).written,
                      e.model_.count_of(u.d.src[k].fp, u.src_tag[k]));
    }
    e.commit_on_ = true;
    done_ = true;
    return;
  }
  const bool idle = queued_.empty() && expect_.empty();

  switch (step_) {
    case 0: {
      if (!e.model_.move_en) {
        bad("move elimination is off");
        done_ = true;
        break;
      }
      e.commit_on_ = false;
      std::vector<UopDesc> root;
      root.push_back(write_desc(kRootReg, 3, 4, 0x9A00000000000009ULL));
      for (int r = kRootMoves; r < kRootMoves + cfg_.count_max - 1; r++) root.push_back(move_desc(tid, r, kRootReg));
      limit_queue(tid, root);
      for (auto& g : queued_)
        for (auto& p : g) root_.push_back(p);

      std::vector<UopDesc> limit;
      limit.push_back(move_desc(tid, 1, kRootReg));
      for (int s = 1; s < limit_slots_; s++) limit.push_back(move_desc(tid, s + 1, chain_ ? s : 1));
      limit_queue(tid, limit);
      limit_ = queued_.back();
      limit_readers(tid);

      std::printf("CASE %s: cycle %ld thread 0, commits held: add x%d,x3,x4 then mv x%d..x%d,x%d in %zu group(s), "
                  "then one group of %d slots: mv x1,x%d and %s\n",
                  name_.c_str(), now, kRootReg, kRootMoves, kRootMoves + cfg_.count_max - 2, kRootReg,
                  queued_.size() - 1 - static_cast<std::size_t>(reader_groups_), limit_slots_, kRootReg,
                  chain_ ? "a chain mv x2,x1 .. mv xW,xW-1" : "a fan mv x2,x1 .. mv xW,x1");
      std::printf("CASE %s: expected by the count limit %d: the root's moves eliminated, slot 0 of the group a new "
                  "register, slots 1 to %d eliminated onto it, %s; every read of the case's registers gives the "
                  "values of the reference model\n",
                  name_.c_str(), cfg_.count_max, std::min(limit_slots_ - 1, cfg_.count_max - 1),
                  limit_slots_ > cfg_.count_max ? "the slots past them new registers" : "no slot past the limit");
      at_ = now;
      step_ = 1;
      break;
    }
    case 1:
      if (!idle || !limit_judged_) break;
      // release from here: commits of the case, then writes that cycle the free registers
      e.commit_on_ = true;
      limit_churn(tid, kChurnGroups);
      at_ = now;
      step_ = 2;
      break;
    case 2: {
      if (!idle) break;
      std::vector<UopDesc> over;
      for (int r = 1; r <= limit_slots_ / 2; r++) over.push_back(write_desc(r, r, kRootReg, 0x0B00000000000000ULL | r));
      for (int r = kRootMoves; r < kRootMoves + (cfg_.count_max - 1) / 2; r++)
        over.push_back(write_desc(r, r, 1, 0x0B00000000000000ULL | r));
      limit_queue(tid, over);
      limit_readers(tid);
      limit_churn(tid, kChurnGroups);
      at_ = now;
      step_ = 3;
      break;
    }
    case 3: {
      if (!idle) break;
      std::vector<UopDesc> over;
      for (int r = limit_slots_ / 2 + 1; r <= limit_slots_; r++)
        over.push_back(write_desc(r, r, kRootReg, 0x0C00000000000000ULL | r));
      for (int r = kRootMoves + (cfg_.count_max - 1) / 2; r < kRootMoves + cfg_.count_max - 1; r++)
        over.push_back(write_desc(r, r, kRootReg, 0x0C00000000000000ULL | r));
      over.push_back(write_desc(kRootReg, kRootReg, 1, 0x0C00000000000000ULL | kRootReg));
      limit_queue(tid, over);
      limit_readers(tid);
      limit_churn(tid, kChurnGroups);
      at_ = now;
      step_ = 4;
      break;
    }
    case 4:
      if (!idle || !e.threads_[tid].rob.empty()) break;
      std::printf("CASE %s: seen %d of %zu slots of the group eliminated; %d groups of writes and %d reader groups "
                  "after it, every group shown and committed by cycle %ld\n",
                  name_.c_str(), limit_eliminated_, limit_.size(), churn_groups_, reader_groups_, now);
      done_ = true;
      break;
  }
}
