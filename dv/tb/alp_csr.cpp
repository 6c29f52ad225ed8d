#include "alp_csr.h"
#include "alp_regmap.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

namespace {
int popcount(uint64_t v) { return __builtin_popcountll(v); }
const char* kNames[] = {"unmapped",      "ID",        "CONFIG",    "CTRL",         "GATE_HEADROOM",
                        "GATE_DELAY",    "RET_IDLE",  "ERR_STATUS", "ERR_ENABLE",  "BANK_STATE_INT",
                        "BANK_STATE_FP", "CKPT_FREE", "CNT_CTRL",  "FLOOR_INT",    "FLOOR_FP",
                        "FLOOR_INT_LM",  "FLOOR_FP_LM", "COUNTER"};
uint32_t lanes_of(uint32_t strb) {
  uint32_t lanes = 0;
  for (int i = 0; i < 4; i++)
    if (strb >> i & 1) lanes |= 0xFFu << (8 * i);
  return lanes;
}
}  // namespace

AlpCsr::AlpCsr(AlpEnv& env, const AlpCfg& cfg, const Options& o, uint64_t seed)
    : env_(env), cfg_(cfg), rng_(seed * 104729 + 17) {
  cycles_ = static_cast<long>(o.num("cycles", 5000));
  strays_max_ = static_cast<int>(o.num("csr-strays", 8));
  need_ = o.num("need-csr", 0) != 0;
  const std::string list = o.str("reset-at", "");
  for (size_t p = 0; p < list.size();) {
    size_t q = list.find(',', p);
    if (q == std::string::npos) q = list.size();
    resets_at_.push_back(std::atol(list.substr(p, q - p).c_str()));
    p = q + 1;
  }
  cur_ = prev_ = reset_state();
  for (int r = 0; r < 4; r++) floor_queued_[r] = cur_.floor[r];
}

// REGISTER MAP
AlpCsr::State AlpCsr::reset_state() const {
  State s;
  for (int n = 0; n < kCounters; n++) s.exact[n] = true;
  for (int r = 0; r < 4; r++) s.floor[r] = floor_reset(cfg_, r);
  return s;
}

AlpCsr::Kind AlpCsr::kind(uint32_t addr, int* n) const {
  const uint32_t a = addr & 0xFFCu;
  if (a >= 0x100 && a < 0x100 + 4u * kCounters) {
    if (n) *n = static_cast<int>((a - 0x100) / 4);
    return COUNTER;
  }
  switch (a) {
    case kId: return ID;
    case kConfig: return CONFIG;
    case kCtrl: return CTRL;
    case kGateHeadroom: return HEADROOM;
    case kGateDelay: return DELAY;
    case kRetIdle: return IDLE;
    case kErrStatus: return STATUS;
    case kErrEnable: return ENABLE;
    case kBankStateInt: return BANK_INT;
    case kBankStateFp: return BANK_FP;
    case kCkptFree: return CKPT_FREE;
    case kCntCtrl: return CNT_CTRL;
    case kFloorInt: return FLOOR_INT;
    case kFloorFp: return FLOOR_FP;
    case kFloorIntLm: return FLOOR_INT_LM;
    case kFloorFpLm: return FLOOR_FP_LM;
    default: return UNMAPPED;
  }
}

bool AlpCsr::read_only(Kind k) const {
  return k == ID || k == CONFIG || k == BANK_INT || k == BANK_FP || k == CKPT_FREE || k == COUNTER;
}

bool AlpCsr::floor_refused(Kind k, uint32_t old, uint32_t data, uint32_t strb) const {
  if (!is_floor(k)) return false;
  const uint32_t lanes = lanes_of(strb);
  return !floor_legal(((old & ~lanes) | (data & lanes)) & kFloorMask);
}

void AlpCsr::fail(const std::string& what) { env_.fail("CSR " + what); }

// HOOKS
// Every bank counts as gated until its power-up wake, so the counter writes meet a count due.
void AlpCsr::queue_after_reset() {
  queue_write(counter(14) | low_bits(), static_cast<uint32_t>(rng_()), strobes());
  queue_write(counter(15), 0, 0);
  queue_sweep();
}

void AlpCsr::setup() {
  // reset values, and the policy bits off and on again while no group is renamed; gating and retention stay on as
  // the power checks expect
  queue_after_reset();
  queue_write(kCtrl, 0xFFFFFFC0u | kGateEn | kRetEn, 0xF);
  queue_read(kCtrl);
  queue_write(kCtrl, 0xFFFFFFFF, 0xF);
  queue_read(kCtrl);
}

// masks, strobes and refused writes, at the start of traffic
void AlpCsr::queue_masks() {
  queue_read(kUnmapped + 4 * rnd(0, 47));
  queue_write(kUnmapped + 4 * rnd(0, 47), static_cast<uint32_t>(rng_()), 0xF);
  queue_read(counter(kCounters));
  queue_write(0xFFC, 0xFFFFFFFF, 0xF);
  const uint32_t ro[6] = {kId, kConfig, kBankStateInt, kBankStateFp, kCkptFree, counter(0)};
  for (uint32_t a : ro) {
    queue_write(a, 0xFFFFFFFF, 0xF);
    queue_write(a | 2, 0, 0x0);
    queue_read(a);
  }
  const uint32_t rw[5] = {kGateHeadroom, kGateDelay, kRetIdle, kErrEnable, kCntCtrl};
  for (uint32_t a : rw) {
    queue_write(a, 0xFFFFFFFF, 0xF);
    queue_read(a);
    queue_write(a | 1, 0, 0x0);
    queue_read(a);
    queue_write(a, 0x00000000, 0x1);
    queue_read(a | 3);
    queue_write(a, 0xA5A5A5A5, 0x2);
    queue_read(a);
    queue_write(a, 0, 0xF);
    queue_read(a);
  }
  queue_write(kErrStatus, 0xFFFFFFFF, 0xF);
  queue_read(kErrStatus);
  queue_write(kGateHeadroom, 16, 0xF);
  queue_write(kGateDelay, 64, 0xF);
  queue_write(kRetIdle, 256, 0xF);
  queue_floor_masks();
}

// Each floor register: its reset value, every bit written, no strobes, a pair exactly two apart with bits outside
// the fields, pairs one apart and equal, one byte lane that breaks the gap and one that keeps it, then the reset
// value again
void AlpCsr::queue_floor_masks() {
  const uint32_t addr[4] = {kFloorInt, kFloorFp, kFloorIntLm, kFloorFpLm};
  for (int r = 0; r < 4; r++) {
    const uint32_t a = addr[r];
    const uint32_t reset = floor_reset(cfg_, r);
    queue_read(a);
    queue_write(a, 0xFFFFFFFF, 0xF);
    queue_read(a);
    queue_write(a | 2, 0, 0x0);
    queue_read(a);
    queue_write(a, 0xE0E0E0E0u | floor_value(7, 5), 0xF);
    queue_read(a | 1);
    queue_write(a, floor_value(6, 5), 0xF);
    queue_read(a);
    queue_write(a, floor_value(5, 5), 0xF);
    queue_read(a);
    queue_write(a, floor_value(0, 6), 0x2);
    queue_read(a);
    queue_write(a, floor_value(9, 0), 0x1);
    queue_read(a);
    queue_write(a, floor_value(2, 0), 0x3);
    queue_read(a);
    queue_write(a, floor_value(31, 29), 0xF);
    queue_read(a);
    queue_write(a, floor_value(31, 30), 0xF);
    queue_read(a);
    queue_write(a, reset, 0xF);
    queue_read(a);
  }
}

// a floor rewritten while the power manager uses it: legal, refused, or one byte lane
void AlpCsr::queue_floor_burst() {
  const Kind floors[4] = {FLOOR_INT, FLOOR_FP, FLOOR_INT_LM, FLOOR_FP_LM};
  const Kind k = floors[rnd(0, 3)];
  // the long-miss pair stays low mostly, so that its stalls still see banks retained
  const bool low = k >= FLOOR_INT_LM && chance(0.8);
  const int wake = low ? rnd(0, 2) : chance(0.8) ? rnd(0, cfg_.rn_width + 2) : rnd(0, 31);
  const int gate = low ? rnd(wake + 2, 4) : chance(0.25) ? rnd(0, 31) : std::min(31, wake + 2 + rnd(0, 4));
  uint32_t data = floor_value(gate, wake) | (static_cast<uint32_t>(rng_()) & ~kFloorMask);
  if (chance(0.1)) data = floor_reset(cfg_, k - FLOOR_INT);
  queue_write(any_addr(k), data, chance(0.7) ? 0xF : strobes());
  queue_read(any_addr(k));
}

void AlpCsr::hook() {
  auto before_sample = env_.on_sample;
  env_.on_sample = [this, before_sample](AlpEnv& e) {
    if (before_sample) before_sample(e);
    sample(e);
  };
  env_.on_stray_ckpt = [this](AlpEnv& e) {
    stray_at_ = e.cycle();
    stray_seen_ = true;
  };
  auto before_cycle = env_.on_cycle;
  env_.on_cycle = [this, before_cycle](AlpEnv& e) {
    if (before_cycle) before_cycle(e);
    cycle(e);
  };
  auto before_reset = env_.on_reset;
  env_.on_reset = [this, before_reset](AlpEnv& e) {
    if (before_reset) before_reset(e);
    if (e.stats().resets > 1) queue_after_reset();
  };
  auto before_end = env_.on_traffic_end;
  env_.on_traffic_end = [this, before_end](AlpEnv& e) {
    if (before_end) before_end(e);
    traffic_end(e);
  };
}

// MONITOR
// Runs after the inputs of the cycle are driven and the outputs settle, before the clock edge.
void AlpCsr::sample(AlpEnv& e) {
  const Valp_top& t = e.pins();
  const long c = e.cycle();
  if (e.stats().resets != resets_seen_) {
    resets_seen_ = e.stats().resets;
    cur_ = prev_ = reset_state();
    prev_valid_ = false;
    since_reset_ = 0;
    irq_next_ = false;
    setup_before_ = false;
    for (int cls = 0; cls < 2; cls++) en_before_[cls] = ret_before_[cls] = iso_before_[cls] = iso_before2_[cls] = 0;
    std::fill(due_, due_ + kCounters, 0u);
    set_ckpt_next_ = false;
    w1c_before_ = set_before_ = false;
    accepted_since_reset_ = accepted_setup_ = false;
    edge_clear_ = false;
    edge_frozen_ = false;
    stray_at_ = -10;
    if (resets_seen_ > 1) hit("reset_under_traffic");
    if (resets_seen_ > 1 && psel_before_) hit("reset_in_transfer");
  }
  since_reset_++;

  // PREADY and irq, every cycle
  const bool ready_want = since_reset_ >= 2;
  if ((t.PREADY != 0) != ready_want)
    fail(std::string("PREADY ") + (t.PREADY ? "high" : "low") + " in cycle " + std::to_string(since_reset_) +
         " after reset");
  if ((t.irq != 0) != irq_next_)
    fail(std::string("irq ") + (t.irq ? "high" : "low") + ", expected " + (irq_next_ ? "high" : "low"));
  if (t.irq) hit("irq_high_cycles");
  const bool access = t.PSEL && t.PENABLE;
  const bool read_access = access && !t.PWRITE;
  if (!read_access && t.PRDATA != 0) fail("PRDATA nonzero outside the access phase of a read");

  // TRANSFER
  bool write = false;
  Kind wk = UNMAPPED;
  uint32_t lanes = 0;
  if (access && t.PREADY) {
    if (!setup_before_ || setup_addr_ != t.PADDR || setup_write_ != static_cast<bool>(t.PWRITE))
      fail("access phase without its setup phase in the cycle before");
    if (last_access_ == c - 2) hit("back_to_back");
    if (c - last_access_ > 2) hit("idle_gap");
    if (c - last_access_ > 10) hit("idle_gap_long");
    if (setup_since_ == 1) hit("setup_in_first_cycle_after_reset");
    last_access_ = c;
    int n = 0;
    const Kind k = kind(t.PADDR, &n);
    const bool refused = t.PWRITE && floor_refused(k, is_floor(k) ? cur_.floor[k - FLOOR_INT] : 0, t.PWDATA, t.PSTRB);
    const bool err_want = k == UNMAPPED || (t.PWRITE && read_only(k)) || refused;
    if ((t.PSLVERR != 0) != err_want) {
      char buf[120];
      std::snprintf(buf, sizeof buf, "%s of %s at 0x%03x %s PSLVERR", t.PWRITE ? "write" : "read", kNames[k],
                    static_cast<unsigned>(t.PADDR), err_want ? "without" : "with");
      fail(buf);
    }
    if (t.PADDR & 3) hit("misaligned");
    if (k == UNMAPPED) hit(t.PWRITE ? "unmapped_write" : "unmapped_read");
    if (refused) {
      hit("floor_refused");
      if (t.PSTRB != 0xF) hit("floor_refused_by_lane");
      if ((t.PWDATA & kFloorMask) == kFloorMask && t.PSTRB == 0xF) hit("floor_refused_all_ones");
    }
    if (t.PWRITE) {
      if (read_only(k)) hit(t.PSTRB ? "read_only_write" : "read_only_write_no_strobes");
      if (k == COUNTER && modeled(n) && due_[n] != 0 && !cur_.freeze) hit("counter_write_with_count_due");
      if (!err_want) {
        write = true;
        wk = k;
        for (int i = 0; i < 4; i++)
          if (t.PSTRB >> i & 1) lanes |= 0xFFu << (8 * i);
        hit(std::string("write_") + kNames[k]);
        if (t.PSTRB == 0) hit("write_no_strobes");
        else if (t.PSTRB != 0xF) hit("write_some_strobes");
      }
    } else {
      check_read(t.PADDR, t.PRDATA, c - 1);
    }
  }

  // NEXT STATE
  State next = cur_;
  uint32_t w1c = 0;
  bool clear = false;
  if (write) {
    auto merge = [&](uint32_t old, uint32_t mask) { return ((old & ~lanes) | (t.PWDATA & lanes)) & mask; };
    switch (wk) {
      case CTRL: next.ctrl = merge(cur_.ctrl, 0x3F); break;
      case HEADROOM: next.headroom = merge(cur_.headroom, headroom_mask()); break;
      case DELAY: next.delay = merge(cur_.delay, 0xFFFF); break;
      case IDLE: next.idle = merge(cur_.idle, 0xFFFF); break;
      case STATUS: w1c = t.PWDATA & lanes & kErrAll; break;
      case ENABLE: next.enable = merge(cur_.enable, kErrAll); break;
      case CNT_CTRL:
        next.freeze = merge(cur_.freeze ? 1 : 0, 1) != 0;
        clear = (lanes & 2) && (t.PWDATA & 2);
        break;
      case FLOOR_INT:
      case FLOOR_FP:
      case FLOOR_INT_LM:
      case FLOOR_FP_LM: {
        const int r = wk - FLOOR_INT;
        next.floor[r] = merge(cur_.floor[r], kFloorMask);
        next.floor_written[r] = true;
        if (floor_gate(next.floor[r]) == floor_wake(next.floor[r]) + static_cast<int>(kFloorMinGap))
          hit("floor_gap_two");
        if (floor_gate(next.floor[r]) == 2 && floor_wake(next.floor[r]) == 0) hit("floor_lowest");
        if (t.PWDATA & ~kFloorMask & lanes) hit("floor_write_outside_fields");
        break;
      }
      default: break;
    }
    if (wk == ENABLE && (cur_.status & (next.enable ^ cur_.enable))) hit("enable_write_with_status_set");
  }

  // error status: the edge of a cycle after a free-checkpoint request sets CKPT
  const uint32_t set = set_ckpt_next_ ? kErrCkpt : 0;
  next.status = (cur_.status & ~w1c) | set;
  if (set) hit("error_set");
  if (set && (w1c & kErrCkpt)) hit("w1c_with_error_in_one_cycle");
  if (set && w1c_before_) hit("w1c_one_cycle_before_error");
  if (set_before_ && (w1c & kErrCkpt)) hit("w1c_one_cycle_after_error");
  if (w1c & cur_.status) hit("w1c_clear");
  if (write && wk == STATUS && (t.PWDATA & kErrCkpt) && !(lanes & kErrCkpt) && (cur_.status & kErrCkpt))
    hit("w1c_strobe_low");
  w1c_before_ = (w1c & kErrCkpt) != 0;
  set_before_ = set != 0;
  set_ckpt_next_ = stray_at_ == c;

  // counters: the port counts of the cycle before are added at this edge
  const uint64_t mask = (1ULL << cfg_.num_banks) - 1;
  uint64_t en[2];
  uint64_t ret[2];
  uint64_t iso[2];
  uint64_t taken_back[2];
  for (int cls = 0; cls < 2; cls++) {
    en[cls] = e.power().en(cls) & mask;
    ret[cls] = e.power().ret(cls) & mask;
    iso[cls] = e.power().iso(cls) & mask;
    // iso rose in the cycle before and the enable stays high without ret: a gating taken back in its isolated
    // cycle, whose wake begins in this cycle
    taken_back[cls] = iso[cls] & iso_before_[cls] & ~iso_before2_[cls] & en[cls] & en_before_[cls] & ~ret[cls];
  }
  uint32_t now[kCounters] = {};
  now[14] = popcount(~en[0] & mask);
  now[15] = popcount(~en[1] & mask);
  now[16] = popcount(ret[0]);
  now[17] = popcount(ret[1]);
  now[18] = popcount((en[0] & ~en_before_[0]) | (ret_before_[0] & ~ret[0]) | taken_back[0]) +
            popcount((en[1] & ~en_before_[1]) | (ret_before_[1] & ~ret[1]) | taken_back[1]);
  if (taken_back[0] | taken_back[1]) hit("wake_count_taken_back");
  bool due_any = false;
  for (int n = 0; n < kCounters; n++) due_any |= modeled(n) && due_[n] != 0;
  for (int n = 0; n < kCounters; n++) {
    if (clear) {
      next.count[n] = 0;
      next.exact[n] = true;
    } else if (!cur_.freeze) {
      if (modeled(n))
        next.count[n] = cur_.count[n] + due_[n];
      else
        next.exact[n] = false;
    }
  }
  if (clear) hit(due_any ? "clear_with_count_due" : "clear");
  if (!clear && next.freeze && !cur_.freeze) hit(due_any ? "freeze_with_count_due" : "freeze");
  if (!next.freeze && cur_.freeze) hit("unfreeze");
  if (cur_.freeze && due_any) hit("frozen_with_count_due");
  edge_clear_ = clear;
  edge_frozen_ = cur_.freeze;
  std::copy(now, now + kCounters, due_);
  for (int cls = 0; cls < 2; cls++) {
    en_before_[cls] = en[cls];
    ret_before_[cls] = ret[cls];
    iso_before2_[cls] = iso_before_[cls];
    iso_before_[cls] = iso[cls];
  }

  // irq is the registered AND of status and enable
  irq_next_ = (cur_.status & cur_.enable) != 0;
  if (irq_next_ && !(prev_.status & prev_.enable)) hit("irq_rise");
  if (!irq_next_ && (prev_.status & prev_.enable)) hit("irq_fall");

  accepted_setup_ = accepted_since_reset_;
  for (int tid = 0; tid < cfg_.num_threads; tid++)
    if (t.rn_in_valid && get_field(t.rn_in_tid, 0, 1) == static_cast<uint64_t>(tid) &&
        get_field(t.rn_in_ready, tid, 1))
      accepted_since_reset_ = true;
  psel_before_ = t.PSEL;
  setup_before_ = t.PSEL && !t.PENABLE;
  setup_addr_ = t.PADDR;
  setup_write_ = t.PWRITE;
  setup_since_ = since_reset_;
  prev_ = cur_;
  cur_ = next;
  prev_valid_ = true;
}

// A read returns the register as it stood in its setup phase, the state of the cycle before.
void AlpCsr::check_read(uint32_t addr, uint32_t data, long setup) {
  int n = 0;
  const Kind k = kind(addr, &n);
  const State& s = prev_;
  hit(std::string("read_") + kNames[k]);
  if (!prev_valid_) {
    fail("read completed with its setup phase before reset ended");
    return;
  }
  bool check = true;
  uint32_t want = 0;
  switch (k) {
    case UNMAPPED: want = 0; break;
    case ID: want = kIdValue; break;
    case CONFIG: want = config_value(); break;
    case CTRL: want = s.ctrl; break;
    case HEADROOM: want = s.headroom; break;
    case DELAY: want = s.delay; break;
    case IDLE: want = s.idle; break;
    case STATUS:
      want = s.status;
      if (cur_.status != s.status) hit("status_read_while_changing");
      break;
    case ENABLE: want = s.enable; break;
    case CNT_CTRL: want = s.freeze ? 1 : 0; break;
    case FLOOR_INT:
    case FLOOR_FP:
    case FLOOR_INT_LM:
    case FLOOR_FP_LM:
      want = s.floor[k - FLOOR_INT];
      if (!s.floor_written[k - FLOOR_INT]) hit("floor_reset_read");
      break;
    case BANK_INT:
    case BANK_FP:
      check = false;
      env_.power().check_state(setup, k == BANK_FP, data);
      break;
    case CKPT_FREE:
      if (!accepted_setup_) {
        want = static_cast<uint32_t>(cfg_.num_ckpts);
        hit("ckpt_free_idle");
      } else {
        check = false;
        if ((data & ~ckpt_mask()) || data > static_cast<uint32_t>(cfg_.num_ckpts))
          fail("CKPT_FREE reads " + std::to_string(data) + ", above " + std::to_string(cfg_.num_ckpts) +
               " or with reserved bits set");
      }
      break;
    case COUNTER:
      if (s.exact[n]) {
        want = s.count[n];
        if (modeled(n) && cur_.count[n] != s.count[n]) hit("counter_read_while_changing");
        if (modeled(n) && s.count[n] != 0) hit("counter_nonzero_" + std::to_string(n));
        if (s.freeze) hit("counter_read_frozen");
      } else {
        check = false;
        if (data < s.count[n])
          fail("COUNTER " + std::to_string(n) + " reads " + std::to_string(data) + ", below the " +
               std::to_string(s.count[n]) + " read before");
        // the read fixes the value as far as the edges after it leave it alone
        prev_.count[n] = data;
        prev_.exact[n] = true;
        if (!edge_clear_) {
          if (edge_frozen_) {
            cur_.count[n] = data;
            cur_.exact[n] = true;
          } else if (!cur_.exact[n]) {
            cur_.count[n] = std::max(cur_.count[n], data);
          }
        }
      }
      break;
  }
  if (check && data != want) {
    char buf[200];
    std::snprintf(buf, sizeof buf, "%s%s at 0x%03x reads 0x%08x, expected 0x%08x", kNames[k],
                  k == COUNTER ? (" " + std::to_string(n)).c_str() : "", addr, data, want);
    fail(buf);
  }
}

// REGISTER TRAFFIC
void AlpCsr::queue_read(uint32_t addr) {
  AlpEnv::ApbOp op;
  op.addr = addr & 0xFFF;
  op.expect_error = kind(op.addr, nullptr) == UNMAPPED;
  env_.apb(op);
}

void AlpCsr::queue_write(uint32_t addr, uint32_t data, uint32_t strb) {
  AlpEnv::ApbOp op;
  op.write = true;
  op.addr = addr & 0xFFF;
  op.data = data;
  op.strb = strb & 0xF;
  const Kind k = kind(op.addr, nullptr);
  bool refused = false;
  if (is_floor(k)) {
    const int r = k - FLOOR_INT;
    if (env_.apb_idle()) floor_queued_[r] = cur_.floor[r];
    refused = floor_refused(k, floor_queued_[r], data, op.strb);
    if (!refused) floor_queued_[r] = ((floor_queued_[r] & ~lanes_of(op.strb)) | (data & lanes_of(op.strb))) & kFloorMask;
  }
  op.expect_error = k == UNMAPPED || read_only(k) || refused;
  env_.apb(op);
}

void AlpCsr::queue_sweep() {
  for (uint32_t a = 0; a <= kFloorFpLm; a += 4) queue_read(a);
  for (int n = 0; n < kCounters; n++) queue_read(counter(n));
}

uint32_t AlpCsr::low_bits() { return chance(0.25) ? static_cast<uint32_t>(rnd(1, 3)) : 0; }

uint32_t AlpCsr::strobes() {
  if (chance(0.6)) return 0xF;
  return static_cast<uint32_t>(rnd(0, 15));
}

uint32_t AlpCsr::any_addr(Kind k, int n) {
  static const uint32_t base[] = {0,          kId,         kConfig,   kCtrl,      kGateHeadroom, kGateDelay,
                                  kRetIdle,   kErrStatus,  kErrEnable, kBankStateInt, kBankStateFp, kCkptFree,
                                  kCntCtrl,   kFloorInt,   kFloorFp,  kFloorIntLm, kFloorFpLm,   0x100};
  uint32_t a = 0;
  if (k == UNMAPPED)
    a = chance(0.5) ? kUnmapped + 4 * rnd(0, 47) : 0x100 + 4 * rnd(kCounters, 959);
  else if (k == COUNTER)
    a = counter(n);
  else
    a = base[k];
  return (a & 0xFFC) | low_bits();
}

void AlpCsr::queue_burst() {
  const int pick = rnd(0, 13);
  const Kind thresholds[3] = {HEADROOM, DELAY, IDLE};
  switch (pick) {
    case 0:
    case 1: {
      // reads of any register, back to back
      const int reads = rnd(1, 4);
      for (int i = 0; i < reads; i++) {
        const int k = rnd(ID, COUNTER);
        queue_read(any_addr(static_cast<Kind>(k), rnd(0, kCounters - 1)));
      }
      break;
    }
    case 2: {
      // threshold written while the power manager uses it
      const Kind k = thresholds[rnd(0, 2)];
      const uint32_t data = chance(0.2) ? static_cast<uint32_t>(rng_()) : static_cast<uint32_t>(rnd(0, 300));
      queue_write(any_addr(k), data, strobes());
      if (chance(0.7)) queue_read(any_addr(k));
      break;
    }
    case 3:
      queue_write(any_addr(ENABLE), static_cast<uint32_t>(rng_()) | (chance(0.6) ? kErrCkpt : 0), strobes());
      if (chance(0.7)) queue_read(any_addr(ENABLE));
      break;
    case 4: {
      // CTRL keeps the enables the model and the streams assume; gating and retention may flip
      uint32_t data = (static_cast<uint32_t>(rng_()) & ~0x3Fu) | (cur_.ctrl & 0xF);
      if (chance(0.85)) data |= kGateEn;
      if (chance(0.85)) data |= kRetEn;
      const uint32_t strb = strobes();
      AlpEnv::ApbOp op;
      op.write = true;
      op.addr = any_addr(CTRL);
      op.data = data;
      op.strb = strb;
      op.done = [this, data, strb](uint32_t, bool) {
        const uint32_t now = cur_.ctrl;
        const uint32_t next = (strb & 1) ? (data & 0x3F) : now;
        if ((next ^ now) & (kGateEn | kRetEn)) {
          // the units see the new enables from the next cycle
          env_.power().policy(env_.cycle() + 1, next & kGateEn, next & kRetEn);
          hit("policy_change");
        }
      };
      env_.apb(op);
      if (chance(0.7)) queue_read(any_addr(CTRL));
      break;
    }
    case 5: {
      // refused write to a read-only register
      const Kind ro[6] = {ID, CONFIG, BANK_INT, BANK_FP, CKPT_FREE, COUNTER};
      const Kind k = ro[rnd(0, 5)];
      const uint32_t a = any_addr(k, chance(0.5) ? rnd(14, kCounters - 1) : rnd(0, kCounters - 1));
      queue_write(a, static_cast<uint32_t>(rng_()), chance(0.3) ? 0 : strobes());
      queue_read(a);
      break;
    }
    case 6:
      if (chance(0.5))
        queue_read(any_addr(UNMAPPED));
      else
        queue_write(any_addr(UNMAPPED), static_cast<uint32_t>(rng_()), strobes());
      break;
    case 7: {
      // clear, with or without freeze, then counters back to back
      const uint32_t data = (static_cast<uint32_t>(rng_()) & ~3u) | 2u | (chance(0.4) ? 1u : 0u);
      queue_write(any_addr(CNT_CTRL), data, chance(0.9) ? 0xF : strobes());
      const int reads = rnd(1, 4);
      for (int i = 0; i < reads; i++) queue_read(any_addr(COUNTER, rnd(0, kCounters - 1)));
      queue_read(any_addr(CNT_CTRL));
      break;
    }
    case 8: {
      // freeze, the same counters twice, then maybe run again
      queue_write(any_addr(CNT_CTRL), (static_cast<uint32_t>(rng_()) & ~3u) | 1u, 0xF);
      int n[3];
      for (int& x : n) x = rnd(0, kCounters - 1);
      for (int pass = 0; pass < 2; pass++)
        for (int x : n) queue_read(any_addr(COUNTER, x));
      if (chance(0.6)) queue_write(any_addr(CNT_CTRL), static_cast<uint32_t>(rng_()) & ~3u, 0xF);
      break;
    }
    case 9:
      // ones to status bits that are clear; CKPT stays as the end of the test expects it
      queue_write(any_addr(STATUS), static_cast<uint32_t>(rng_()) & ~kErrCkpt, strobes());
      queue_read(any_addr(STATUS));
      // a clear of CKPT with its byte lane off
      queue_write(any_addr(STATUS), kErrCkpt | (static_cast<uint32_t>(rng_()) & kErrAll), strobes() & 0xE);
      queue_read(any_addr(STATUS));
      break;
    case 10: {
      // registers that change under traffic
      const Kind k[4] = {STATUS, BANK_INT, BANK_FP, CKPT_FREE};
      const int reads = rnd(1, 4);
      for (int i = 0; i < reads; i++) queue_read(any_addr(k[rnd(0, 3)]));
      break;
    }
    case 11: {
      const Kind rw[5] = {HEADROOM, DELAY, IDLE, ENABLE, CNT_CTRL};
      const Kind k = rw[rnd(0, 4)];
      queue_write(any_addr(k), static_cast<uint32_t>(rng_()), 0);
      queue_read(any_addr(k));
      break;
    }
    case 12: {
      // a reset restarts a queued write against the reset value, so no floor write goes out just before one
      bool reset_near = false;
      for (long at : resets_at_) reset_near |= at > env_.cycle() && at <= env_.cycle() + 300;
      if (!reset_near) queue_floor_burst();
      break;
    }
    default:
      queue_sweep();
      break;
  }
}

void AlpCsr::cycle(AlpEnv& e) {
  if (!e.measuring()) return;
  if (traffic_start_ < 0) {
    traffic_start_ = e.cycle();
    next_stray_ = traffic_start_ + 400;
    queue_masks();
  }
  if (!e.apb_idle()) return;
  // a transfer under way when a mid-traffic reset comes
  for (long at : resets_at_)
    if (at > e.cycle() && at <= e.cycle() + 4) {
      queue_read(any_addr(CTRL));
      queue_read(any_addr(COUNTER, 14));
      return;
    }
  if (gap_ > 0 && !(stray_phase_ && stray_seen_)) {
    gap_--;
    return;
  }

  // free-checkpoint request met by a stream of clears of its status bit
  if (stray_phase_) {
    if (stray_seen_) {
      // in the cycle after the request, with the last clear done: a read across the edge that sets the bit, or a
      // clear in the cycle after it, which the last request must not get so that the bit stays for the end
      if (e.cycle() == stray_at_ + 1) {
        const bool read = cover_["status_read_while_changing"] <= cover_["w1c_one_cycle_after_error"];
        if (read)
          queue_read(any_addr(STATUS));
        else if (strays_ < strays_max_)
          queue_write(any_addr(STATUS), kErrCkpt, 0xF);
      }
      stray_phase_ = false;
      gap_ = rnd(0, 20);
      return;
    }
    if (chance(0.85))
      queue_write(any_addr(STATUS), (static_cast<uint32_t>(rng_()) & kErrAll) | kErrCkpt,
                  chance(0.85) ? 0xF : strobes());
    else
      queue_read(any_addr(STATUS));
    // an idle cycle now and then moves the request against the phases of the stream
    gap_ = chance(0.3) ? 1 : 0;
    return;
  }
  if (strays_ < strays_max_ && e.cycle() >= next_stray_ && e.cycle() < traffic_start_ + cycles_ - 800) {
    stray_phase_ = true;
    stray_seen_ = false;
    strays_++;
    next_stray_ = e.cycle() + cycles_ / (strays_max_ + 2);
    // the request comes after the enable write, at a random phase of the clears
    e.arm_stray_resolve(e.cycle() + rnd(2, 9));
    if (chance(0.5)) queue_write(any_addr(ENABLE), kErrAll, 0xF);
    return;
  }

  queue_burst();
  const int g = rnd(0, 9);
  gap_ = g < 4 ? 0 : g < 8 ? rnd(1, 3) : rnd(8, 40);
}

void AlpCsr::traffic_end(AlpEnv& e) {
  (void)e;
  stray_phase_ = false;
  // the end of the test expects every error bit enabled and the counters running
  queue_write(kErrEnable, kErrAll, 0xF);
  queue_write(kCntCtrl, 0, 0xF);
  queue_sweep();
}

bool AlpCsr::report() {
  static const char* wanted[] = {"back_to_back",
                                 "idle_gap",
                                 "idle_gap_long",
                                 "misaligned",
                                 "unmapped_read",
                                 "unmapped_write",
                                 "read_only_write",
                                 "read_only_write_no_strobes",
                                 "write_no_strobes",
                                 "write_some_strobes",
                                 "write_CTRL",
                                 "write_GATE_HEADROOM",
                                 "write_GATE_DELAY",
                                 "write_RET_IDLE",
                                 "write_ERR_STATUS",
                                 "write_ERR_ENABLE",
                                 "write_CNT_CTRL",
                                 "read_ID",
                                 "read_CONFIG",
                                 "read_CTRL",
                                 "read_GATE_HEADROOM",
                                 "read_GATE_DELAY",
                                 "read_RET_IDLE",
                                 "read_ERR_STATUS",
                                 "read_ERR_ENABLE",
                                 "read_BANK_STATE_INT",
                                 "read_BANK_STATE_FP",
                                 "read_CKPT_FREE",
                                 "read_CNT_CTRL",
                                 "read_COUNTER",
                                 "read_unmapped",
                                 "ckpt_free_idle",
                                 "error_set",
                                 "w1c_clear",
                                 "w1c_with_error_in_one_cycle",
                                 "w1c_one_cycle_before_error",
                                 "w1c_one_cycle_after_error",
                                 "w1c_strobe_low",
                                 "status_read_while_changing",
                                 "enable_write_with_status_set",
                                 "irq_rise",
                                 "irq_fall",
                                 "irq_high_cycles",
                                 "clear_with_count_due",
                                 "freeze_with_count_due",
                                 "frozen_with_count_due",
                                 "unfreeze",
                                 "counter_read_while_changing",
                                 "counter_read_frozen",
                                 "counter_write_with_count_due",
                                 "policy_change",
                                 "setup_in_first_cycle_after_reset",
                                 "reset_under_traffic",
                                 "reset_in_transfer",
                                 "counter_nonzero_14",
                                 "counter_nonzero_15",
                                 "counter_nonzero_16",
                                 "counter_nonzero_17",
                                 "counter_nonzero_18",
                                 "write_FLOOR_INT",
                                 "write_FLOOR_FP",
                                 "write_FLOOR_INT_LM",
                                 "write_FLOOR_FP_LM",
                                 "read_FLOOR_INT",
                                 "read_FLOOR_FP",
                                 "read_FLOOR_INT_LM",
                                 "read_FLOOR_FP_LM",
                                 "floor_reset_read",
                                 "floor_refused",
                                 "floor_refused_by_lane",
                                 "floor_refused_all_ones",
                                 "floor_gap_two",
                                 "floor_lowest",
                                 "floor_write_outside_fields"};
  std::printf("COVER csr");
  for (const auto& kv : cover_) std::printf(" %s %ld", kv.first.c_str(), kv.second);
  std::printf(" strays %d\n", strays_);
  if (!need_) return true;
  bool ok = true;
  for (const char* w : wanted)
    if (cover_.count(w) == 0 || cover_.at(w) == 0) {
      env_.fail(std::string("cover point not hit: CSR ") + w);
      ok = false;
    }
  return ok;
}
