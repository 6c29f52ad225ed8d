#include "alp_apb.h"
#include "alp_regmap.h"

#include <cstdio>

void AlpRegs::read_expect(uint32_t addr, uint32_t value, const char* name) {
  AlpEnv::ApbOp op;
  op.addr = addr;
  AlpEnv* env = &env_;
  const std::string reg = name;
  op.done = [env, value, reg](uint32_t data, bool) {
    if (data != value) {
      char buf[160];
      std::snprintf(buf, sizeof buf, "%s reads 0x%08x, expected 0x%08x", reg.c_str(), data, value);
      env->fail(buf);
    }
  };
  env_.apb(op);
}

void AlpRegs::queue_identity() {
  const int int_regs = cfg_.num_banks * cfg_.bank_regs[0];
  const int fp_regs = cfg_.num_banks * cfg_.bank_regs[1];
  const uint32_t config = cfg_.num_threads | (cfg_.rn_width << 4) | (cfg_.num_banks << 8) | (int_regs << 12) |
                          (static_cast<uint32_t>(fp_regs) << 22);
  read_expect(kId, kIdValue, "ID");
  read_expect(kConfig, config, "CONFIG");
}

bool AlpRegs::setup(const Options& o) {
  queue_identity();

  // unmapped read and a write to a read-only register
  AlpEnv::ApbOp bad;
  bad.addr = kUnmapped;
  bad.expect_error = true;
  AlpEnv* env = &env_;
  bad.done = [env](uint32_t data, bool) {
    if (data != 0) env->fail("unmapped read returns nonzero data");
  };
  env_.apb(bad);
  AlpEnv::ApbOp ro;
  ro.write = true;
  ro.addr = kId;
  ro.data = 0;
  ro.expect_error = true;
  env_.apb(ro);
  read_expect(kId, kIdValue, "ID after a refused write");

  // policy enables
  uint32_t ctrl = kCtrlReset;
  if (o.num("move-en", 1) == 0) ctrl &= ~1u;
  if (o.num("zero-en", 1) == 0) ctrl &= ~2u;
  if (o.num("cache-int", 1) == 0) ctrl &= ~4u;
  if (o.num("cache-fp", 1) == 0) ctrl &= ~8u;
  if (o.num("gate-en", 1) == 0) ctrl &= ~0x10u;
  if (o.num("ret-en", 1) == 0) ctrl &= ~0x20u;
  if (ctrl != kCtrlReset) {
    AlpEnv::ApbOp w;
    w.write = true;
    w.addr = kCtrl;
    w.data = ctrl;
    // the power checks follow the enables from the cycle after the access phase
    if ((ctrl & 0x30u) != 0x30u)
      w.done = [env, ctrl](uint32_t, bool) { env->power().policy(env->cycle() + 1, ctrl & 0x10u, ctrl & 0x20u); };
    env_.apb(w);
  }
  read_expect(kCtrl, ctrl, "CTRL");
  env_.ctrl_value = ctrl;

  // power thresholds
  const struct {
    const char* option;
    uint32_t addr;
    const char* name;
  } thresholds[3] = {{"gate-headroom", kGateHeadroom, "GATE_HEADROOM"},
                     {"gate-delay", kGateDelay, "GATE_DELAY"},
                     {"ret-idle", kRetIdle, "RET_IDLE"}};
  for (const auto& th : thresholds) {
    if (!o.has(th.option)) continue;
    AlpEnv::ApbOp w;
    w.write = true;
    w.addr = th.addr;
    w.data = static_cast<uint32_t>(o.num(th.option, 0));
    env_.apb(w);
    read_expect(th.addr, w.data, th.name);
  }
  // capacity floors; a pair less than two apart is refused and keeps the reset value
  const PowerKnobs& pk = env_.power().knobs();
  static const char* floor_names[kFloorRegs] = {"FLOOR_INT", "FLOOR_FP", "FLOOR_INT_LM", "FLOOR_FP_LM"};
  for (int i = 0; i < kFloorRegs; i++) {
    if (pk.floor_set[i] < 0) continue;
    AlpEnv::ApbOp w;
    w.write = true;
    w.addr = kFloorInt + 4 * i;
    w.data = static_cast<uint32_t>(pk.floor_set[i]);
    w.expect_error = env_.power().floor_refused(w.addr, w.data, w.strb);
    env_.apb(w);
    read_expect(w.addr, w.expect_error ? floor_reset(cfg_.rn_width, i >= 2) : w.data, floor_names[i]);
  }
  if (o.has("expect-errors")) {
    AlpEnv::ApbOp w;
    w.write = true;
    w.addr = kErrEnable;
    w.data = kErrAll;
    env_.apb(w);
  }
  if (o.num("measure-read", 0) != 0) {
    AlpEnv::ApbOp w;
    w.write = true;
    w.addr = kCntCtrl;
    w.data = 2;  // clear
    env_.apb(w);
    // --count-from N clears the counters again N cycles into the traffic, and the traffic then runs for
    // --count-cycles more. Requests stop while the counts settle and until the clear is written, so the
    // harness tallies restart with the counters.
    count_from_ = static_cast<long>(o.num("count-from", -1));
    count_cycles_ = static_cast<long>(o.num("count-cycles", 3000));
    if (count_from_ >= 0) {
      auto before_sample = env_.on_sample;
      env_.on_sample = [this, before_sample](AlpEnv& e) {
        if (before_sample) before_sample(e);
        if (!e.measuring()) return;
        if (traffic_start_ < 0) traffic_start_ = e.cycle();
        if (clearing_ || cleared_at_ >= 0 || e.cycle() - traffic_start_ < count_from_) return;
        clearing_ = true;
        e.issue_hold = true;
        for (int n = 0; n < 3; n++) {
          AlpEnv::ApbOp settle;
          settle.addr = kCntCtrl;
          e.apb(settle);
        }
        AlpEnv::ApbOp clear;
        clear.write = true;
        clear.addr = kCntCtrl;
        clear.data = 2;
        e.apb(clear);
        AlpEnv::ApbOp release;
        release.addr = kCntCtrl;
        AlpEnv* env = &e;
        // nothing was issued since the clear, so the figures start here with the same requests
        release.done = [this, env](uint32_t, bool) {
          env->restart_window();
          env->issue_hold = false;
          cleared_at_ = env->cycle();
          env->traffic_end = cleared_at_ + count_cycles_;
          std::printf("INFO cycle %ld: counters cleared %ld cycles into the traffic, traffic ends at %ld\n",
                      cleared_at_, cleared_at_ - traffic_start_, env->traffic_end);
        };
        e.apb(release);
      };
    }
    env_.on_traffic_end = [this](AlpEnv& e) {
      // Requests stop while three reads pass and FREEZE is written, so that the
      // counts of the last requests are added before the counters stop.
      e.issue_hold = true;
      for (int n = 0; n < 3; n++) {
        AlpEnv::ApbOp settle;
        settle.addr = kCntCtrl;
        e.apb(settle);
      }
      AlpEnv::ApbOp f;
      f.write = true;
      f.addr = kCntCtrl;
      f.data = 1;  // freeze
      AlpEnv* env = &e;
      f.done = [env](uint32_t, bool) { env->issue_hold = false; };
      e.apb(f);
      for (int n = 0; n < kCounters; n++) {
        AlpEnv::ApbOp r;
        r.addr = counter(n);
        r.done = [this, n](uint32_t data, bool) { counters_[n] = data; };
        e.apb(r);
      }
      AlpEnv::ApbOp last;
      last.addr = kCntCtrl;
      last.done = [this](uint32_t, bool) { counters_read_ = true; };
      e.apb(last);
    };
  }
  if (o.num("apb-after-reset", 0) != 0) {
    // identity read whose setup phase is the first cycle after reset
    env_.on_reset = [this](AlpEnv&) { queue_identity(); };
  }
  return true;
}

bool AlpRegs::finish(const Options& o) {
  (void)o;
  env_.set_traffic(false);
  if (!env_.apb_flush(2000)) return false;

  // error status holds exactly the injected errors
  const uint32_t expected = env_.expected_errors;
  uint32_t status = 0;
  AlpEnv::ApbOp r;
  r.addr = kErrStatus;
  r.done = [&status](uint32_t data, bool) { status = data; };
  env_.apb(r);
  read_expect(kCkptFree, cfg_.num_ckpts, "CKPT_FREE after the drain");
  if (!env_.apb_flush()) return false;
  if (status != expected) {
    char buf[128];
    std::snprintf(buf, sizeof buf, "ERR_STATUS 0x%03x, expected 0x%03x", status, expected);
    env_.fail(buf);
    return false;
  }
  std::printf("INFO ERR_STATUS 0x%03x as expected\n", status);
  if (expected != 0) {
    if (!env_.irq()) env_.fail("irq low with an enabled error bit set");
    AlpEnv::ApbOp w;
    w.write = true;
    w.addr = kErrStatus;
    w.data = status;
    env_.apb(w);
    read_expect(kErrStatus, 0, "ERR_STATUS after clearing");
    if (!env_.apb_flush()) return false;
    env_.step();
    if (env_.irq()) env_.fail("irq high after the error status was cleared");
  }
  return !env_.failed();
}

bool AlpRegs::read_share(double& share) {
  share = 0;
  if (!counters_read_) {
    why_ = "counters were not read";
    return false;
  }
  // counters 4..11: array reads, then bypass, cache and queue deliveries, integer and FP
  const double array = static_cast<double>(counters_[4]) + counters_[5];
  const double other = static_cast<double>(counters_[6]) + counters_[7] + counters_[8] + counters_[9] +
                       counters_[10] + counters_[11];
  std::printf("COUNTERS requests %u %u array %u %u bypass %u %u cache %u %u queue %u %u replays %u %u\n",
              counters_[2], counters_[3], counters_[4], counters_[5], counters_[6], counters_[7], counters_[8],
              counters_[9], counters_[10], counters_[11], counters_[12], counters_[13]);
  if (array + other == 0) {
    why_ = "no operand deliveries counted";
    return false;
  }
  share = other / (array + other);
  return true;
}

// Share of operand reads served by bypass, cache or queue. The numerator and
// the requests come from the counters. Operands read are the requests less
// ZERO_TAG requests and the operands of replayed slots, which only the issue
// side sees. Every counter that the harness can also count must agree with it.
bool AlpRegs::read_figures(const EnvStats& s, ReadFigures& f) {
  f = ReadFigures();
  if (!counters_read_) {
    why_ = "counters were not read";
    return false;
  }
  if (count_from_ >= 0 && cleared_at_ < 0) {
    why_ = "counters were not cleared in the traffic";
    return false;
  }
  const ReadTally* t = s.reads;
  const struct {
    const char* name;
    long counted;
    long seen;
  } checks[6] = {{"integer operand requests", counters_[2], t[0].requests},
                 {"FP operand requests", counters_[3], t[1].requests},
                 {"integer bypass deliveries", counters_[6], t[0].bypass},
                 {"FP bypass deliveries", counters_[7], t[1].bypass},
                 {"integer replayed slots", counters_[12], t[0].replayed_slots},
                 {"FP replayed slots", counters_[13], t[1].replayed_slots}};
  why_.clear();
  for (const auto& c : checks) {
    std::printf("CROSSCHECK %s counter %ld harness %ld\n", c.name, c.counted, c.seen);
    if (c.counted != c.seen) why_ += std::string(why_.empty() ? "" : ", ") + c.name + " differ";
  }
  std::printf("READS int requests %ld zero %ld replayed %ld read %ld bypass %ld slots %ld replayed_slots %ld "
              "hint_replayed_slots %ld\n",
              t[0].requests, t[0].zero, t[0].replayed, t[0].read, t[0].bypass, t[0].slots, t[0].replayed_slots,
              t[0].hint_replayed_slots);
  std::printf("READS fp requests %ld zero %ld replayed %ld read %ld bypass %ld slots %ld replayed_slots %ld "
              "hint_replayed_slots %ld\n",
              t[1].requests, t[1].zero, t[1].replayed, t[1].read, t[1].bypass, t[1].slots, t[1].replayed_slots,
              t[1].hint_replayed_slots);
  if (!why_.empty()) return false;

  const double near = static_cast<double>(counters_[6]) + counters_[7] + counters_[8] + counters_[9] +
                      counters_[10] + counters_[11];
  f.operands_read = static_cast<double>(counters_[2]) + counters_[3] - t[0].zero - t[1].zero - t[0].replayed -
                    t[1].replayed;
  if (f.operands_read != t[0].read + t[1].read) {
    why_ = "operands read from the counters and the harness differ";
    return false;
  }
  if (f.operands_read <= 0 || s.read_issued_uops == 0) {
    why_ = "no operand read or no micro-op issued in the traffic";
    return false;
  }
  if (near > f.operands_read) {
    why_ = "more bypass, cache and queue deliveries than operands read";
    return false;
  }
  f.share = near / f.operands_read;
  f.conflict_replays = static_cast<double>(counters_[12]) + counters_[13] - t[0].hint_replayed_slots -
                       t[1].hint_replayed_slots;
  f.replays = f.conflict_replays / s.read_issued_uops;
  return true;
}
