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

AlpDirected::AlpDirected(AlpEnv& env, const AlpCfg& cfg, const Options& o)
    : env_(env), cfg_(cfg), name_(o.str("directed", "")) {
  delay_ = static_cast<int>(o.num("stray-delay", 1));
}

bool AlpDirected::check(std::string& err) const {
  if (name_ != "stray-free" && name_ != "stray-held" && name_ != "ckpt-wait") {
    err = "unknown directed case " + name_;
    return false;
  }
  if (name_ != "ckpt-wait" && (delay_ < 0 || delay_ > 2)) {
    err = "--stray-delay must be 0, 1 or 2";
    return false;
  }
  if (name_ != "stray-free" && (cfg_.num_threads < 2 || env_.k_.threads < 2)) {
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
    return;
  }
  if (start_ < 0) start_ = e.traffic_start_ + kSettle;
  watch_output(e);
  if (done_ || e.cycle_ < start_) return;
  if (name_ == "ckpt-wait")
    wait_case(e);
  else
    stray_case(e);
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
  std::printf("COVER directed %s groups_shown %ld failures %d other_groups %d other_ready_low %ld other_late %ld\n",
              name_.c_str(), shown_, failures_, other_groups_, other_ready_low_, other_late_);
  if (!done_) {
    bad("the case did not finish");
    return false;
  }
  return failures_ == 0;
}
