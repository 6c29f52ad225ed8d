#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Valp_csr.h"
#include "Valp_csr___024root.h"
#include "alp_regs.h"
#include "csr_model.h"
#include "verilated.h"
#include "unit_tb.h"

using csr::Inputs;
using csr::Model;

// APB MASTER
struct Transfer {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  unsigned strobe = 0xF;
  unsigned prot = 0;
  int idle_before = 0;  // idle cycles ahead of the setup phase
  // results
  bool done = false;
  uint32_t rdata = 0;
  bool err = false;
};

class Master {
 public:
  void push(const Transfer& t) { queue_.push_back(t); }
  bool busy() const { return !queue_.empty() || phase_ != kIdle; }

  // Drives the APB signals of this cycle
  void drive(Inputs& in) {
    in.psel = false;
    in.penable = false;
    if (phase_ == kIdle && !queue_.empty()) {
      if (queue_.front().idle_before > 0) {
        queue_.front().idle_before--;
      } else {
        current_ = queue_.front();
        queue_.pop_front();
        phase_ = kSetup;
      }
    }
    if (phase_ != kIdle) {
      in.psel = true;
      in.penable = phase_ == kAccess;
      in.pwrite = current_.write;
      in.paddr = current_.addr;
      in.pwdata = current_.write ? current_.data : 0;
      in.pstrb = current_.write ? current_.strobe : 0;
      prot_ = current_.prot;
    }
  }
  unsigned prot() const { return prot_; }

  // Samples the slave at the end of the cycle; returns a finished transfer
  bool sample(bool pready, uint32_t prdata, bool pslverr, Transfer& out) {
    if (phase_ == kSetup) {
      phase_ = kAccess;
      return false;
    }
    if (phase_ == kAccess && pready) {
      current_.done = true;
      current_.rdata = prdata;
      current_.err = pslverr;
      out = current_;
      phase_ = kIdle;
      return true;
    }
    return false;
  }

  // Reset of the master together with the block
  void reset() {
    queue_.clear();
    phase_ = kIdle;
  }

 private:
  enum Phase { kIdle, kSetup, kAccess };
  std::deque<Transfer> queue_;
  Transfer current_;
  Phase phase_ = kIdle;
  unsigned prot_ = 0;
};

// BENCH
class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    ctx_.reset(new VerilatedContext);
    dut_.reset(new Valp_csr{ctx_.get()});
    // start with reset high, so that the first cycle of reset is a falling edge
    dut_->clk = 0;
    dut_->rst_n = 1;
    dut_->eval();
    ctx_->timeInc(1);
  }

  uint32_t rand32() { return rng_(); }
  int rand_below(int n) { return int(rng_() % uint32_t(n)); }

  // Status inputs that the test may change
  Inputs base;
  bool random_events = false;
  bool max_events = false;
  int error_rate = 0;  // percent of cycles with an error pulse

  void fail(const char* what) {
    if (errors_ < 20) std::printf("cycle %lu: %s\n", (unsigned long)cycle_, what);
    errors_++;
  }
  unsigned long errors() const { return errors_; }
  unsigned long checks() const { return checks_; }
  Model& model() { return model_; }
  Master& master() { return master_; }
  std::vector<Transfer>& done() { return done_; }

  // One clock cycle with the inputs of this cycle
  void cycle(bool rst_n = true, Inputs* forced = nullptr) {
    Inputs in = base;
    in.rst_n = rst_n;
    if (random_events || max_events) {
      for (int n = 0; n < csr::kEvents; n++) {
        uint32_t top = (1u << CFG_EV_W) - 1;
        in.events[n] = max_events ? top : rand32() % (top + 1);
      }
    }
    if (error_rate && rand_below(100) < error_rate) {
      in.err_set = rand32() & csr::kErrMask;
      in.fill_ports = 1u + rand_below(3);
    }
    if (rst_n) {
      master_.drive(in);
    } else {
      // the master is in reset too and may leave anything on the bus
      in.psel = rand32() & 1;
      in.penable = rand32() & 1;
      in.pwrite = rand32() & 1;
      in.paddr = rand32() & 0xFFF;
      in.pwdata = rand32();
      in.pstrb = rand32() & 0xF;
    }
    if (forced) {
      forced->rst_n = in.rst_n;
      forced->psel = in.psel;
      forced->penable = in.penable;
      forced->pwrite = in.pwrite;
      forced->paddr = in.paddr;
      forced->pwdata = in.pwdata;
      forced->pstrb = in.pstrb;
      in = *forced;
    }
    apply(in);
    dut_->eval();
    check(in);

    Transfer t;
    if (rst_n && master_.sample(dut_->PREADY, dut_->PRDATA, dut_->PSLVERR, t)) done_.push_back(t);
    model_.edge(in);
    if (!rst_n) master_.reset();

    ctx_->timeInc(5);
    dut_->clk = 1;
    dut_->eval();
    ctx_->timeInc(5);
    dut_->clk = 0;
    dut_->eval();
    cycle_++;
  }

  // Loads every counter in the block and in the model
  void load_counters(const uint32_t* values) {
    for (int n = 0; n < csr::kEvents; n++) {
      dut_->rootp->alp_csr__DOT__cs_count_q[n] = values[n];
      model_.count[n] = values[n];
    }
    dut_->eval();
  }

  void reset(int cycles = 3) {
    for (int i = 0; i < cycles; i++) cycle(false);
  }

  void run_until_idle(int limit = 100000) {
    while (master_.busy() && limit-- > 0) cycle();
    if (limit <= 0) fail("master did not finish");
  }

  Transfer read(uint32_t addr) {
    Transfer t;
    t.addr = addr;
    master_.push(t);
    size_t before = done_.size();
    run_until_idle();
    return done_.size() > before ? done_.back() : Transfer();
  }

  Transfer write(uint32_t addr, uint32_t data, unsigned strobe = 0xF) {
    Transfer t;
    t.write = true;
    t.addr = addr;
    t.data = data;
    t.strobe = strobe;
    master_.push(t);
    size_t before = done_.size();
    run_until_idle();
    return done_.size() > before ? done_.back() : Transfer();
  }

  // Expects a read to give a value computed outside the model
  void expect_read(uint32_t addr, uint32_t value, const char* name) {
    Transfer t = read(addr);
    checks_++;
    if (!t.done || t.err || t.rdata != value) {
      char msg[160];
      std::snprintf(msg, sizeof msg, "%s read 0x%08x err %d, expected 0x%08x", name, t.rdata, t.err, value);
      fail(msg);
    }
  }

 private:
  void apply(const Inputs& in) {
    dut_->rst_n = in.rst_n;
    dut_->PSEL = in.psel;
    dut_->PENABLE = in.penable;
    dut_->PWRITE = in.pwrite;
    dut_->PADDR = in.paddr;
    dut_->PWDATA = in.pwdata;
    dut_->PSTRB = in.pstrb;
    dut_->PPROT = master_.prot();  // ignored by the block
    dut_->pm_int_bank_state = in.bank_int;
    dut_->pm_fp_bank_state = in.bank_fp;
    dut_->ck_free_count = in.ckpt_free;
    // FILL_SLOT arrives on a port per cache, the other errors on cs_err_set
    bool fill = (in.err_set >> CFG_ERR_FILL_SLOT) & 1u;
    dut_->cs_err_set = in.err_set & ((1u << CFG_ERR_FILL_SLOT) - 1u);
    dut_->rc_int_err_fill = fill && (in.fill_ports & 1u);
    dut_->rc_fp_err_fill = fill && (in.fill_ports & 2u);
    field_clear(dut_->cs_ev_count);
    for (int n = 0; n < csr::kEvents; n++) field_put(dut_->cs_ev_count, n * CFG_EV_W, CFG_EV_W, in.events[n]);
  }

  // Every output against the model, every cycle
  void check(const Inputs& in) {
    char msg[200];
    checks_++;
    bool ready = in.rst_n && model_.ready;
    if (dut_->PREADY != ready) {
      std::snprintf(msg, sizeof msg, "PREADY %d expected %d", dut_->PREADY, ready);
      fail(msg);
    }
    if (dut_->PRDATA != model_.prdata(in)) {
      std::snprintf(msg, sizeof msg, "PRDATA 0x%08x expected 0x%08x (addr 0x%03x)", dut_->PRDATA, model_.prdata(in),
                    in.paddr);
      fail(msg);
    }
    if (dut_->PSLVERR != model_.pslverr(in)) {
      std::snprintf(msg, sizeof msg, "PSLVERR %d expected %d (addr 0x%03x)", dut_->PSLVERR, model_.pslverr(in),
                    in.paddr);
      fail(msg);
    }
    bool in_reset = !in.rst_n;
    uint32_t ctrl = in_reset ? csr::kCtrlReset : model_.ctrl;
    uint32_t got_ctrl = dut_->cs_move_en | (dut_->cs_zero_en << 1) | (dut_->cs_rc_int_en << 2) |
                        (dut_->cs_rc_fp_en << 3) | (dut_->cs_gate_en << 4) | (dut_->cs_ret_en << 5);
    if (got_ctrl != ctrl) {
      std::snprintf(msg, sizeof msg, "enables 0x%02x expected 0x%02x", got_ctrl, ctrl);
      fail(msg);
    }
    uint32_t headroom = in_reset ? csr::kHeadroomReset : model_.headroom;
    uint32_t delay = in_reset ? csr::kGateDelayReset : model_.gate_delay;
    uint32_t idle = in_reset ? csr::kRetIdleReset : model_.ret_idle;
    if (dut_->cs_gate_headroom != headroom || dut_->cs_gate_delay != delay || dut_->cs_ret_idle != idle) {
      std::snprintf(msg, sizeof msg, "thresholds %u/%u/%u expected %u/%u/%u", dut_->cs_gate_headroom,
                    dut_->cs_gate_delay, dut_->cs_ret_idle, headroom, delay, idle);
      fail(msg);
    }
    const uint32_t floor_out[csr::kFloors] = {dut_->cs_int_floor, dut_->cs_fp_floor, dut_->cs_int_floor_lm,
                                              dut_->cs_fp_floor_lm};
    for (int f = 0; f < csr::kFloors; f++) {
      uint32_t value = in_reset ? csr::kFloorResets[f] : model_.floor[f];
      uint32_t expect = (csr::floor_wake(value) << CFG_FLOOR_W) | csr::floor_gate(value);
      if (floor_out[f] != expect) {
        std::snprintf(msg, sizeof msg, "floor output %d 0x%03x expected 0x%03x", f, floor_out[f], expect);
        fail(msg);
      }
    }
    bool irq = in_reset ? false : model_.irq;
    if (dut_->irq != irq) {
      std::snprintf(msg, sizeof msg, "irq %d expected %d", dut_->irq, irq);
      fail(msg);
    }
  }

  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Valp_csr> dut_;
  Model model_;
  Master master_;
  std::vector<Transfer> done_;
  unsigned long cycle_ = 0;
  unsigned long errors_ = 0;
  unsigned long checks_ = 0;
};

// ADDRESSES
static const uint32_t kRwRegs[] = {csr::kCtrl, csr::kGateHeadroom, csr::kGateDelay, csr::kRetIdle,
                                   csr::kErrEnable};
static const uint32_t kRoRegs[] = {csr::kId, csr::kConfig, csr::kBankStateInt, csr::kBankStateFp, csr::kCkptFree};

static uint32_t counter_addr(int n) { return csr::kCounter0 + 4u * n; }

static uint32_t random_mapped(Bench& b) {
  int pick = b.rand_below(24);
  if (pick < 5) return kRwRegs[pick];
  if (pick < 10) return kRoRegs[pick - 5];
  if (pick < 12) return pick == 10 ? csr::kErrStatus : csr::kCntCtrl;
  if (pick < 16) return csr::kFloorOffsets[pick - 12];
  return counter_addr(b.rand_below(csr::kEvents));
}

static uint32_t random_unmapped(Bench& b) {
  for (;;) {
    uint32_t addr = b.rand32() & 0xFFC;
    bool mapped = addr <= csr::kLastMapped || (addr >= csr::kCounter0 && addr < counter_addr(csr::kEvents));
    if (!mapped) return addr;
  }
}

// A transfer checked against the model in every cycle; fill the queue
static void random_transfer(Bench& b, bool allow_clear) {
  Transfer t;
  t.idle_before = b.rand_below(3);
  t.write = b.rand_below(2);
  t.addr = b.rand_below(10) ? random_mapped(b) : random_unmapped(b);
  t.addr |= b.rand32() & 3;  // low address bits are ignored
  t.data = b.rand32();
  t.strobe = b.rand32() & 0xF;
  t.prot = b.rand32() & 7;
  if ((t.addr & ~3u) == csr::kCntCtrl && !allow_clear) t.data &= ~2u;
  b.master().push(t);
}

// CASES
static void case_reset_values(Bench& b) {
  b.reset();
  b.expect_read(csr::kId, 0x414C5001u, "ID");
  b.expect_read(csr::kConfig, csr::config_value(), "CONFIG");
  b.expect_read(csr::kCtrl, 0x3F, "CTRL");
  b.expect_read(csr::kGateHeadroom, 16, "GATE_HEADROOM");
  b.expect_read(csr::kGateDelay, 64, "GATE_DELAY");
  b.expect_read(csr::kRetIdle, 256, "RET_IDLE");
  b.expect_read(csr::kErrStatus, 0, "ERR_STATUS");
  b.expect_read(csr::kErrEnable, 0, "ERR_ENABLE");
  b.expect_read(csr::kCkptFree, b.base.ckpt_free, "CKPT_FREE");
  b.expect_read(csr::kCntCtrl, 0, "CNT_CTRL");
  for (int n = 0; n < csr::kEvents; n++) b.expect_read(counter_addr(n), 0, "counter");

  // normal pair: the rename width plus two for gating, the width for waking
  const uint32_t normal = (uint32_t(CFG_RN_WIDTH) << 8) | uint32_t(CFG_RN_WIDTH + 2);
  b.expect_read(csr::kFloorInt, normal, "FLOOR_INT");
  b.expect_read(csr::kFloorFp, normal, "FLOOR_FP");
  b.expect_read(csr::kFloorIntLm, csr::kFloorLmReset, "FLOOR_INT_LM");
  b.expect_read(csr::kFloorFpLm, csr::kFloorLmReset, "FLOOR_FP_LM");
  if (csr::kFloorReset != normal) b.fail("register header's normal floor reset differs from the rename width pair");
  if (!csr::floor_legal(csr::kFloorLmReset)) b.fail("register header's long-miss floor reset is not a legal pair");
}

static void case_read_write(Bench& b) {
  b.reset();
  for (int i = 0; i < 300; i++) {
    uint32_t addr = kRwRegs[b.rand_below(5)];
    uint32_t data = b.rand32();
    b.write(addr, data, 0xF);
    uint32_t field = addr == csr::kCtrl ? 0x3F
                     : addr == csr::kGateHeadroom ? csr::kHeadroomMask
                     : addr == csr::kErrEnable ? csr::kErrMask
                     : 0xFFFF;
    b.expect_read(addr, data & field, "write then read");
  }
}

static void case_strobes(Bench& b) {
  b.reset();
  for (unsigned strobe = 0; strobe < 16; strobe++) {
    for (uint32_t addr : kRwRegs) {
      uint32_t field = addr == csr::kCtrl ? 0x3F
                       : addr == csr::kGateHeadroom ? csr::kHeadroomMask
                       : addr == csr::kErrEnable ? csr::kErrMask
                       : 0xFFFF;
      b.write(addr, 0, 0xF);
      b.write(addr, 0xFFFFFFFFu, strobe);
      b.expect_read(addr, csr::strobe_mask(strobe) & field, "strobed write");
    }
  }
}

static void case_read_only(Bench& b) {
  b.reset();
  for (uint32_t addr : kRoRegs) {
    Transfer t = b.write(addr, b.rand32(), 0xF);
    if (!t.err) b.fail("write to a read-only register without PSLVERR");
  }
  for (int n = 0; n < csr::kEvents; n++) {
    Transfer t = b.write(counter_addr(n), 0xFFFFFFFFu, b.rand32() & 0xF);
    if (!t.err) b.fail("write to a counter without PSLVERR");
  }
  b.expect_read(csr::kId, 0x414C5001u, "ID after writes");
  b.expect_read(csr::kConfig, csr::config_value(), "CONFIG after writes");
  for (int n = 0; n < csr::kEvents; n++) b.expect_read(counter_addr(n), 0, "counter after writes");
}

static void case_unmapped(Bench& b) {
  b.reset();
  for (int i = 0; i < 200; i++) {
    uint32_t addr = random_unmapped(b) | (b.rand32() & 3);
    Transfer t = b.rand_below(2) ? b.write(addr, b.rand32(), b.rand32() & 0xF) : b.read(addr);
    if (!t.err) b.fail("unmapped access without PSLVERR");
    if (t.rdata != 0) b.fail("unmapped access returned data");
  }
  b.expect_read(csr::kCtrl, 0x3F, "CTRL after unmapped writes");
  b.expect_read(csr::kGateHeadroom, 16, "GATE_HEADROOM after unmapped writes");
  b.expect_read(csr::kErrEnable, 0, "ERR_ENABLE after unmapped writes");
}

static void case_status(Bench& b) {
  b.reset();
  b.base.bank_int = 0;
  b.base.bank_fp = 0;
  for (int i = 0; i < 50; i++) {
    uint32_t states_int = 0, states_fp = 0;
    for (int bank = 0; bank < CFG_NUM_BANKS; bank++) {
      states_int |= uint32_t(b.rand_below(6)) << (3 * bank);
      states_fp |= uint32_t(b.rand_below(6)) << (3 * bank);
    }
    b.base.bank_int = states_int;
    b.base.bank_fp = states_fp;
    b.base.ckpt_free = b.rand_below(CFG_NUM_CKPTS + 1);
    b.expect_read(csr::kBankStateInt, states_int, "BANK_STATE_INT");
    b.expect_read(csr::kBankStateFp, states_fp, "BANK_STATE_FP");
    b.expect_read(csr::kCkptFree, b.base.ckpt_free, "CKPT_FREE");
  }
}

// Error bits: sticky, W1C, set and clear of one bit in one cycle, interrupt
static void case_errors(Bench& b) {
  b.reset();
  for (int bit = 0; bit < csr::kErrs; bit++) {
    Inputs pulse = b.base;
    pulse.err_set = 1u << bit;
    b.cycle(true, &pulse);
    b.cycle();
    b.expect_read(csr::kErrStatus, 1u << bit, "status after one pulse");
    b.write(csr::kErrStatus, 1u << bit, 0xF);
    b.expect_read(csr::kErrStatus, 0, "status after clear");
  }

  // set and clear of one bit in the access cycle of the write
  b.base.err_set = 0;
  Inputs pulse = b.base;
  pulse.err_set = csr::kErrMask;
  b.cycle(true, &pulse);
  Transfer t;
  t.write = true;
  t.addr = csr::kErrStatus;
  t.data = csr::kErrMask;
  t.strobe = 0xF;
  b.master().push(t);
  b.cycle();                 // setup
  b.cycle(true, &pulse);     // access with a new set of every bit
  b.expect_read(csr::kErrStatus, csr::kErrMask, "set wins over clear");

  // interrupt follows enabled bits
  b.write(csr::kErrEnable, 1u << 6, 0xF);
  b.write(csr::kErrStatus, csr::kErrMask, 0xF);
  b.expect_read(csr::kErrStatus, 0, "cleared");
  Inputs one = b.base;
  one.err_set = 1u << 6;
  b.cycle(true, &one);
  b.cycle();
  b.cycle();
  b.write(csr::kErrStatus, 1u << 6, 0xF);
  for (int i = 0; i < 3; i++) b.cycle();
  b.error_rate = 30;
  for (int i = 0; i < 200; i++) random_transfer(b, false);
  b.run_until_idle();
}

// FILL_SLOT: set by the slot rule input of the build, sticky, cleared by a
// write of one in byte lane 1, and reported by the interrupt once enabled
static void case_fill_slot(Bench& b) {
  b.reset();
  const uint32_t bit = 1u << csr::kErrFillSlot;
  b.expect_read(csr::kErrStatus, 0, "ERR_STATUS after reset");
  if (bit != ALP_ERR_FILL_SLOT || (ALP_ERR_MASK & bit) == 0 || ALP_ERR_MASK != csr::kErrFields)
    b.fail("register header and ERR_STATUS fields disagree on FILL_SLOT");
  if (csr::kErrMask != csr::kErrFields) b.fail("build has a different number of error bits");

  Inputs pulse = b.base;
  pulse.err_set = 1u << CFG_ERR_FILL_SLOT;
  b.cycle(true, &pulse);
  b.cycle();
  b.expect_read(csr::kErrStatus, bit, "FILL_SLOT after one pulse");
  for (int i = 0; i < 20; i++) b.cycle();
  b.expect_read(csr::kErrStatus, bit, "FILL_SLOT sticky");
  b.write(csr::kErrStatus, csr::kErrFields & ~bit, 0xF);
  b.expect_read(csr::kErrStatus, bit, "clear of the other bits");
  b.write(csr::kErrStatus, bit, 0x1);
  b.expect_read(csr::kErrStatus, bit, "byte lane 0 leaves it set");

  // the interrupt follows once the bit is enabled
  b.write(csr::kErrEnable, bit, 0x2);
  b.expect_read(csr::kErrEnable, bit, "FILL_SLOT enable");
  for (int i = 0; i < 3; i++) b.cycle();
  b.write(csr::kErrStatus, bit, 0x2);
  b.expect_read(csr::kErrStatus, 0, "cleared by byte lane 1");
  for (int i = 0; i < 3; i++) b.cycle();

  // pulses back to back, and a pulse in the access cycle of its clear
  b.cycle(true, &pulse);
  b.cycle(true, &pulse);
  b.cycle();
  b.expect_read(csr::kErrStatus, bit, "after two pulses");
  Transfer t;
  t.write = true;
  t.addr = csr::kErrStatus;
  t.data = bit;
  t.strobe = 0xF;
  b.master().push(t);
  b.cycle();
  b.cycle(true, &pulse);
  b.expect_read(csr::kErrStatus, bit, "set wins over the clear");

  // each cache alone sets the bit
  for (unsigned ports = 1; ports <= 2; ports++) {
    b.write(csr::kErrStatus, bit, 0x2);
    b.expect_read(csr::kErrStatus, 0, "cleared before a one-cache pulse");
    Inputs one = pulse;
    one.fill_ports = ports;
    b.cycle(true, &one);
    b.cycle();
    b.expect_read(csr::kErrStatus, bit, ports == 1 ? "set by the integer cache" : "set by the FP cache");
  }

  // every field of ERR_ENABLE is writable, nothing above it
  b.write(csr::kErrEnable, 0xFFFFFFFFu, 0xF);
  b.expect_read(csr::kErrEnable, csr::kErrFields, "ERR_ENABLE fields");
  b.write(csr::kErrEnable, 0, 0xF);
  b.write(csr::kErrStatus, csr::kErrFields, 0xF);
  b.expect_read(csr::kErrStatus, 0, "cleared");
  b.run_until_idle();
}

// Floor registers: masks, refused pairs, pairs exactly two apart, lanes
static const char* const kFloorNames[csr::kFloors] = {"FLOOR_INT", "FLOOR_FP", "FLOOR_INT_LM", "FLOOR_FP_LM"};

static void expect_floors(Bench& b, const uint32_t* values, const char* what) {
  char name[80];
  for (int f = 0; f < csr::kFloors; f++) {
    std::snprintf(name, sizeof name, "%s %s", kFloorNames[f], what);
    b.expect_read(csr::kFloorOffsets[f], values[f], name);
  }
}

static void expect_write(Bench& b, uint32_t addr, uint32_t data, unsigned strobe, bool refused, const char* what) {
  Transfer t = b.write(addr, data, strobe);
  if (!t.done || t.err != refused) {
    char msg[160];
    std::snprintf(msg, sizeof msg, "%s: write 0x%08x strobe 0x%x to 0x%03x %s PSLVERR", what, data, strobe, addr,
                  refused ? "without" : "with");
    b.fail(msg);
  }
}

static void case_floors(Bench& b) {
  b.reset();
  if (ALP_FLOOR_GATE_MASK != csr::kFloorGateMask || ALP_FLOOR_WAKE_MASK != csr::kFloorWakeMask ||
      ALP_FLOOR_GATE_SHIFT != 0 || ALP_FLOOR_WAKE_SHIFT != 8 || ALP_FLOOR_MIN_GAP != csr::kFloorMinGap)
    b.fail("register header and FLOOR fields disagree");
  if (ALP_FLOOR_INT_OFFSET != csr::kFloorInt || ALP_FLOOR_FP_OFFSET != csr::kFloorFp ||
      ALP_FLOOR_INT_LM_OFFSET != csr::kFloorIntLm || ALP_FLOOR_FP_LM_OFFSET != csr::kFloorFpLm)
    b.fail("register header and FLOOR offsets disagree");

  uint32_t value[csr::kFloors];
  for (int f = 0; f < csr::kFloors; f++) value[f] = csr::kFloorResets[f];
  expect_floors(b, value, "after reset");

  for (int f = 0; f < csr::kFloors; f++) {
    const uint32_t addr = csr::kFloorOffsets[f];

    // masks: GATE 31 and WAKE 29 with every other bit set
    expect_write(b, addr, 0xFFFFFDFFu, 0xF, false, "fields with every other bit set");
    value[f] = (29u << 8) | 31u;
    expect_floors(b, value, "after the mask write");

    // pairs less than two apart are refused and change nothing
    for (int i = 0; i < 12; i++) {
      uint32_t wake = 2 + b.rand_below(30);
      uint32_t gate = i < 4 ? wake - 1 : i < 8 ? wake : b.rand_below(wake - 1);
      expect_write(b, addr, (b.rand32() & ~csr::kFloorFields) | (wake << 8) | gate, 0xF, true, "refused pair");
      expect_floors(b, value, "after a refused write");
    }
    expect_write(b, addr, (1u << 8) | 2u, 0xF, true, "one apart at the bottom");
    expect_write(b, addr, 0, 0xF, true, "zero pair");
    expect_write(b, addr, 0xFFFFFFFFu, 0xF, true, "all ones");
    expect_floors(b, value, "after the refused edge pairs");

    // pairs exactly two apart are taken
    for (uint32_t wake : {0u, 29u, uint32_t(b.rand_below(30)), uint32_t(b.rand_below(30))}) {
      expect_write(b, addr, (wake << 8) | (wake + 2), 0xF, false, "pair two apart");
      value[f] = (wake << 8) | (wake + 2);
      expect_floors(b, value, "after a pair two apart");
    }

    // a lane alone is checked against the other field's old value
    expect_write(b, addr, (10u << 8) | 14u, 0xF, false, "start of the lane checks");
    value[f] = (10u << 8) | 14u;
    expect_write(b, addr, 11u, 0x1, true, "GATE lane one below the old WAKE plus two");
    expect_write(b, addr, (13u << 8) | 31u, 0x2, true, "WAKE lane one above the old GATE less two");
    expect_floors(b, value, "after refused lane writes");
    expect_write(b, addr, 12u | (31u << 8), 0x1, false, "GATE lane exactly two above");
    value[f] = (10u << 8) | 12u;
    expect_write(b, addr, (4u << 8) | 1u, 0x2, false, "WAKE lane lowered");
    value[f] = (4u << 8) | 12u;
    expect_write(b, addr, 0xFFFFFFFFu, 0xC, false, "upper lanes only");
    expect_write(b, addr, 0, 0x0, false, "no lane");
    expect_floors(b, value, "after lane writes");
  }

  // a refused write directly ahead of a read and of a legal write
  const uint32_t old = (4u << 8) | 12u;
  for (int f = 0; f < csr::kFloors; f++) {
    Transfer t;
    t.write = true;
    t.addr = csr::kFloorOffsets[f];
    t.data = (8u << 8) | 9u;
    b.master().push(t);
    t.write = false;
    b.master().push(t);
    t.write = true;
    t.data = (8u << 8) | 10u;
    b.master().push(t);
    t.write = false;
    b.master().push(t);
    size_t first = b.done().size();
    b.run_until_idle();
    value[f] = (8u << 8) | 10u;
    if (b.done().size() != first + 4 || !b.done()[first].err || b.done()[first + 1].err ||
        b.done()[first + 1].rdata != old || b.done()[first + 2].err || b.done()[first + 3].rdata != value[f])
      b.fail("back-to-back floor transfers");
  }
  expect_floors(b, value, "after back-to-back transfers");

  // 0x040 is the first unmapped offset after the floors
  for (uint32_t addr : {0x040u, 0x0FCu}) {
    Transfer t = b.read(addr);
    if (!t.err || t.rdata != 0) b.fail("read of an unmapped offset after the floors");
    expect_write(b, addr, (2u << 8) | 4u, 0xF, true, "write of an unmapped offset after the floors");
  }
  expect_floors(b, value, "after unmapped writes");

  // reset restores the reset pairs
  b.reset();
  for (int f = 0; f < csr::kFloors; f++) value[f] = csr::kFloorResets[f];
  expect_floors(b, value, "after a second reset");
}

// Every strobe pattern on every floor, from a random legal pair
static void case_floor_strobes(Bench& b) {
  b.reset();
  for (int f = 0; f < csr::kFloors; f++) {
    const uint32_t addr = csr::kFloorOffsets[f];
    for (unsigned strobe = 0; strobe < 16; strobe++) {
      for (int i = 0; i < 4; i++) {
        uint32_t wake = b.rand_below(30);
        uint32_t gate = wake + 2 + b.rand_below(30 - wake);
        uint32_t old = (wake << 8) | gate;
        expect_write(b, addr, old, 0xF, false, "legal start pair");
        uint32_t data = b.rand32();
        uint32_t mask = csr::strobe_mask(strobe);
        uint32_t merged = ((old & ~mask) | (data & mask)) & csr::kFloorFields;
        bool legal = csr::floor_gate(merged) >= csr::floor_wake(merged) + 2;
        expect_write(b, addr, data, strobe, !legal, "strobed floor write");
        b.expect_read(addr, legal ? merged : old, "strobed floor write");
      }
    }
  }
}

static void case_counters(Bench& b) {
  b.reset();
  b.random_events = true;
  for (int i = 0; i < 400; i++) {
    Transfer t;
    t.addr = counter_addr(b.rand_below(csr::kEvents));
    t.idle_before = b.rand_below(8);
    b.master().push(t);
  }
  b.run_until_idle();
}

// Freeze holds every counter; the freeze write's own cycle still counts
static void case_freeze(Bench& b) {
  b.reset();
  b.random_events = true;
  for (int i = 0; i < 20; i++) b.cycle();
  b.write(csr::kCntCtrl, 1, 0xF);
  b.random_events = false;
  b.cycle();
  b.cycle();
  uint32_t held[csr::kEvents];
  for (int n = 0; n < csr::kEvents; n++) held[n] = b.model().count[n];
  b.random_events = true;
  for (int i = 0; i < 50; i++) b.cycle();
  for (int n = 0; n < csr::kEvents; n++) b.expect_read(counter_addr(n), held[n], "frozen counter");
  b.expect_read(csr::kCntCtrl, 1, "freeze bit");
  b.write(csr::kCntCtrl, 0, 0xF);
  for (int i = 0; i < 30; i++) b.cycle();
  for (int n = 0; n < csr::kEvents; n++) {
    Transfer t;
    t.addr = counter_addr(n);
    b.master().push(t);
  }
  b.run_until_idle();
}

// Clear wins over the count added in the same cycle
static void case_clear(Bench& b) {
  b.reset();
  b.max_events = true;
  for (int i = 0; i < 40; i++) b.cycle();
  b.write(csr::kCntCtrl, 2, 0xF);
  b.max_events = false;
  b.cycle();
  for (int n = 0; n < csr::kEvents; n++)
    b.expect_read(counter_addr(n), uint32_t((1u << CFG_EV_W) - 1), "one staged count after clear");
  b.write(csr::kCntCtrl, 2, 0xF);
  for (int n = 0; n < csr::kEvents; n++) b.expect_read(counter_addr(n), 0, "counter after clear");
  b.expect_read(csr::kCntCtrl, 0, "clear reads as zero");
  b.max_events = true;
  b.write(csr::kCntCtrl, 3, 0xF);  // freeze and clear together
  for (int i = 0; i < 10; i++) b.cycle();
  for (int n = 0; n < csr::kEvents; n++) b.expect_read(counter_addr(n), 0, "frozen after clear");
  b.write(csr::kCntCtrl, 2, 0xE);  // clear without lane 0 has no effect
  b.expect_read(csr::kCntCtrl, 1, "freeze kept without lane 0");
}

// Counters loaded close to 2^32 through the simulator, then run past it.
// Reaching the top from zero takes over 10^8 cycles, too long for a test.
static void case_wrap(Bench& b) {
  b.reset();
  b.cycle();
  b.cycle();
  uint32_t start[csr::kEvents];
  for (int n = 0; n < csr::kEvents; n++) start[n] = 0xFFFFFFFFu - 7u * uint32_t(n);
  b.load_counters(start);
  b.max_events = true;
  const int cycles = 20;
  for (int i = 0; i < cycles; i++) b.cycle();
  b.max_events = false;
  b.cycle();  // add the last staged count
  const uint32_t per_cycle = (1u << CFG_EV_W) - 1;
  for (int n = 0; n < csr::kEvents; n++)
    b.expect_read(counter_addr(n), uint32_t(start[n] + cycles * per_cycle), "wrapped counter");
}

// Reset in the middle of traffic, then an access in the first cycle after it
static void case_reset_traffic(Bench& b) {
  b.reset();
  b.random_events = true;
  b.error_rate = 20;
  for (int round = 0; round < 30; round++) {
    for (int i = 0; i < 20; i++) random_transfer(b, true);
    int run = 5 + b.rand_below(60);
    for (int i = 0; i < run; i++) b.cycle();
    b.reset(1 + b.rand_below(3));

    // setup in the first cycle after reset
    Transfer t;
    t.write = b.rand_below(2);
    t.addr = b.rand_below(2) ? csr::kCtrl : csr::kId;
    t.data = b.rand32();
    b.master().push(t);
    b.run_until_idle();
    Transfer first = b.done().back();
    if (!first.done) b.fail("first access after reset did not finish");
  }
  b.random_events = false;
  b.error_rate = 0;
  b.reset();
  b.expect_read(csr::kCtrl, 0x3F, "CTRL after reset");
  b.expect_read(csr::kErrStatus, 0, "ERR_STATUS after reset");
  for (int n = 0; n < csr::kEvents; n++) b.expect_read(counter_addr(n), 0, "counter after reset");
}

static void case_back_to_back(Bench& b) {
  b.reset();
  b.random_events = true;
  for (int i = 0; i < 500; i++) {
    Transfer t;
    t.write = b.rand_below(2);
    t.addr = random_mapped(b);
    t.data = b.rand32() & ~2u;
    t.strobe = b.rand32() & 0xF;
    t.idle_before = 0;
    b.master().push(t);
  }
  b.run_until_idle();
}

static void case_random(Bench& b) {
  b.reset();
  b.random_events = true;
  b.error_rate = 10;
  for (int i = 0; i < 3000; i++) random_transfer(b, b.rand_below(20) == 0);
  b.run_until_idle();
}

int main(int argc, char** argv) {
  std::string name = "random";
  uint32_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--case") && i + 1 < argc) name = argv[++i];
    else if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = std::strtoul(argv[++i], nullptr, 0);
  }
  Verilated::commandArgs(argc, argv);
  Bench b(seed);
  b.base.ckpt_free = CFG_NUM_CKPTS;

  if (name == "reset_values") case_reset_values(b);
  else if (name == "read_write") case_read_write(b);
  else if (name == "strobes") case_strobes(b);
  else if (name == "read_only") case_read_only(b);
  else if (name == "unmapped") case_unmapped(b);
  else if (name == "status") case_status(b);
  else if (name == "errors") case_errors(b);
  else if (name == "fill_slot") case_fill_slot(b);
  else if (name == "floors") case_floors(b);
  else if (name == "floor_strobes") case_floor_strobes(b);
  else if (name == "counters") case_counters(b);
  else if (name == "freeze") case_freeze(b);
  else if (name == "clear") case_clear(b);
  else if (name == "wrap") case_wrap(b);
  else if (name == "reset_traffic") case_reset_traffic(b);
  else if (name == "back_to_back") case_back_to_back(b);
  else if (name == "random") case_random(b);
  else {
    std::printf("unknown case %s\n", name.c_str());
    return 2;
  }

  std::printf("case %s seed %u: %lu checks, %lu transfers, %lu errors\n", name.c_str(), seed, b.checks(),
              (unsigned long)b.done().size(), b.errors());
  if (b.checks() == 0 || b.done().empty()) {
    std::printf("nothing was checked\n");
    return 1;
  }
  return b.errors() ? 1 : 0;
}
