#ifndef CSR_MODEL_H
#define CSR_MODEL_H

#include <cstdint>

#include "alp_regs.h"
#include "csr_cfg.h"

// Reference model of the APB4 registers, written from doc/registers.rst
namespace csr {

const int kEvents = CFG_NUM_EVENTS;
const int kErrs = CFG_NUM_ERRS;
const uint32_t kErrMask = (1u << kErrs) - 1;
const int kErrFillSlot = 9;            // FILL_SLOT of ERR_STATUS and ERR_ENABLE
const uint32_t kErrFields = 0x3FF;     // ERR_STATUS bits 9:0
const uint32_t kHeadroomMask = (1u << (CFG_TAG_W + 1)) - 1;

// REGISTER TABLE
enum Offset : uint32_t {
  kId = 0x000,
  kConfig = 0x004,
  kCtrl = 0x008,
  kGateHeadroom = 0x00C,
  kGateDelay = 0x010,
  kRetIdle = 0x014,
  kErrStatus = 0x018,
  kErrEnable = 0x01C,
  kBankStateInt = 0x020,
  kBankStateFp = 0x024,
  kCkptFree = 0x028,
  kCntCtrl = 0x02C,
  kFloorInt = 0x030,
  kFloorFp = 0x034,
  kFloorIntLm = 0x038,
  kFloorFpLm = 0x03C,
  kCounter0 = 0x100,
};

// CAPACITY FLOORS
// GATE in bits 4:0 and WAKE in bits 12:8. A write is refused when the new
// GATE is below the new WAKE plus two. Reset values come from the register
// header, which names them per build, and the RTL takes its own from the
// build constants, so a reset read compares the two.
const int kFloors = 4;
const uint32_t kFloorOffsets[kFloors] = {kFloorInt, kFloorFp, kFloorIntLm, kFloorFpLm};
const uint32_t kFloorGateMask = 0x0000001Fu;
const uint32_t kFloorWakeMask = 0x00001F00u;
const uint32_t kFloorFields = kFloorGateMask | kFloorWakeMask;
const uint32_t kFloorMinGap = 2;
const uint32_t kLastMapped = kFloorFpLm;  // last offset below the counters
#if defined(CSR_BUILD_LARGE)
const uint32_t kFloorReset = ALP_FLOOR_RESET_LARGE;
const uint32_t kFloorLmReset = ALP_FLOOR_LM_RESET_LARGE;
#elif defined(CSR_BUILD_SMALL)
const uint32_t kFloorReset = ALP_FLOOR_RESET_SMALL;
const uint32_t kFloorLmReset = ALP_FLOOR_LM_RESET_SMALL;
#else
#error "csr_cfg.h names no build"
#endif
const uint32_t kFloorResets[kFloors] = {kFloorReset, kFloorReset, kFloorLmReset, kFloorLmReset};

inline uint32_t floor_gate(uint32_t value) { return value & kFloorGateMask; }
inline uint32_t floor_wake(uint32_t value) { return (value & kFloorWakeMask) >> 8; }
inline bool floor_legal(uint32_t value) { return floor_gate(value) >= floor_wake(value) + kFloorMinGap; }
inline int floor_number(uint32_t word) {
  for (int f = 0; f < kFloors; f++)
    if (kFloorOffsets[f] == word) return f;
  return -1;
}

const uint32_t kIdValue = 0x414C5001u;
const uint32_t kCtrlReset = 0x3F;
const uint32_t kHeadroomReset = 16;
const uint32_t kGateDelayReset = 64;
const uint32_t kRetIdleReset = 256;

inline uint32_t config_value() {
  return uint32_t(CFG_NUM_THREADS) | (uint32_t(CFG_RN_WIDTH) << 4) | (uint32_t(CFG_NUM_BANKS) << 8) |
         (uint32_t(CFG_INT_REGS) << 12) | (uint32_t(CFG_FP_REGS) << 22);
}

inline uint32_t strobe_mask(unsigned strobe) {
  uint32_t mask = 0;
  for (int lane = 0; lane < 4; lane++)
    if ((strobe >> lane) & 1) mask |= 0xFFu << (8 * lane);
  return mask;
}

// Inputs of one cycle, as the block sees them
struct Inputs {
  bool rst_n = true;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  unsigned pstrb = 0;
  uint32_t bank_int = 0;
  uint32_t bank_fp = 0;
  uint32_t ckpt_free = 0;
  uint32_t events[kEvents] = {};
  uint32_t err_set = 0;
  unsigned fill_ports = 3;  // caches that raise a FILL_SLOT set: bit 0 integer, bit 1 FP
};

struct Decode {
  bool mapped = false;
  bool writable = false;
  uint32_t value = 0;
};

class Model {
 public:
  Model() { reset(); }

  void reset() {
    ready = false;
    ctrl = kCtrlReset;
    headroom = kHeadroomReset;
    gate_delay = kGateDelayReset;
    ret_idle = kRetIdleReset;
    status = 0;
    enable = 0;
    freeze = false;
    irq = false;
    for (int f = 0; f < kFloors; f++) floor[f] = kFloorResets[f];
    for (int n = 0; n < kEvents; n++) {
      staged[n] = 0;
      count[n] = 0;
    }
    setup_valid = false;
    expect_rdata = 0;
    expect_err = false;
  }

  // Register read as the table gives it
  Decode decode(uint32_t addr, const Inputs& in) const {
    Decode d;
    uint32_t word = addr & ~3u & 0xFFFu;
    d.mapped = true;
    d.writable = false;
    switch (word) {
      case kId: d.value = kIdValue; break;
      case kConfig: d.value = config_value(); break;
      case kCtrl: d.value = ctrl; d.writable = true; break;
      case kGateHeadroom: d.value = headroom; d.writable = true; break;
      case kGateDelay: d.value = gate_delay; d.writable = true; break;
      case kRetIdle: d.value = ret_idle; d.writable = true; break;
      case kErrStatus: d.value = status; d.writable = true; break;
      case kErrEnable: d.value = enable; d.writable = true; break;
      case kBankStateInt: d.value = in.bank_int; break;
      case kBankStateFp: d.value = in.bank_fp; break;
      case kCkptFree: d.value = in.ckpt_free; break;
      case kCntCtrl: d.value = freeze ? 1u : 0u; d.writable = true; break;
      case kFloorInt:
      case kFloorFp:
      case kFloorIntLm:
      case kFloorFpLm: d.value = floor[floor_number(word)]; d.writable = true; break;
      default:
        if (word >= kCounter0 && word < kCounter0 + 4u * kEvents) {
          d.value = count[(word - kCounter0) / 4];
        } else {
          d.mapped = false;
          d.value = 0;
        }
    }
    return d;
  }

  bool access(const Inputs& in) const { return in.rst_n && in.psel && in.penable && ready; }

  // Outputs of the current cycle
  uint32_t prdata(const Inputs& in) const {
    return (access(in) && !in.pwrite && setup_valid) ? expect_rdata : 0;
  }
  bool pslverr(const Inputs& in) const { return access(in) && setup_valid && expect_err; }

  // Clock edge at the end of the cycle
  void edge(const Inputs& in) {
    if (!in.rst_n) {
      reset();
      return;
    }

    // setup phase decode
    bool setup = in.psel && !in.penable;
    Decode d = decode(in.paddr, in);
    uint32_t setup_mask = strobe_mask(in.pstrb);
    int setup_floor = floor_number(in.paddr & ~3u & 0xFFFu);
    bool refused = setup_floor >= 0 &&
                   !floor_legal(((floor[setup_floor] & ~setup_mask) | (in.pwdata & setup_mask)) & kFloorFields);

    // access phase write
    bool clear = false;
    uint32_t next_ctrl = ctrl, next_headroom = headroom, next_delay = gate_delay;
    uint32_t next_idle = ret_idle, next_enable = enable, w1c = 0;
    bool next_freeze = freeze;
    uint32_t next_floor[kFloors];
    for (int f = 0; f < kFloors; f++) next_floor[f] = floor[f];
    if (access(in) && in.pwrite && setup_valid && !expect_err) {
      uint32_t mask = strobe_mask(in.pstrb);
      uint32_t word = in.paddr & ~3u & 0xFFFu;
      auto merge = [&](uint32_t old, uint32_t field) { return ((old & ~mask) | (in.pwdata & mask)) & field; };
      switch (word) {
        case kCtrl: next_ctrl = merge(ctrl, 0x3F); break;
        case kGateHeadroom: next_headroom = merge(headroom, kHeadroomMask); break;
        case kGateDelay: next_delay = merge(gate_delay, 0xFFFF); break;
        case kRetIdle: next_idle = merge(ret_idle, 0xFFFF); break;
        case kErrEnable: next_enable = merge(enable, kErrMask); break;
        case kErrStatus: w1c = in.pwdata & mask & kErrMask; break;
        case kCntCtrl:
          if (in.pstrb & 1) {
            next_freeze = in.pwdata & 1;
            clear = (in.pwdata >> 1) & 1;
          }
          break;
        case kFloorInt:
        case kFloorFp:
        case kFloorIntLm:
        case kFloorFpLm: {
          int f = floor_number(word);
          next_floor[f] = merge(floor[f], kFloorFields);
          break;
        }
        default: break;
      }
    }

    // status, irq, counters use the values before the edge
    bool next_irq = (status & enable) != 0;
    uint32_t next_status = (status & ~w1c) | (in.err_set & kErrMask);
    for (int n = 0; n < kEvents; n++) {
      if (clear)
        count[n] = 0;
      else if (!freeze)
        count[n] += staged[n];
      staged[n] = in.events[n];
    }

    ctrl = next_ctrl;
    headroom = next_headroom;
    gate_delay = next_delay;
    ret_idle = next_idle;
    enable = next_enable;
    freeze = next_freeze;
    for (int f = 0; f < kFloors; f++) floor[f] = next_floor[f];
    status = next_status;
    irq = next_irq;
    ready = true;

    setup_valid = setup;
    expect_rdata = (setup && !in.pwrite && d.mapped) ? d.value : 0;
    expect_err = setup && (!d.mapped || (in.pwrite && (!d.writable || refused)));
  }

  bool ready;
  uint32_t ctrl, headroom, gate_delay, ret_idle, status, enable;
  bool freeze, irq;
  uint32_t floor[kFloors];  // register values, GATE and WAKE in place
  uint32_t staged[kEvents];
  uint32_t count[kEvents];
  bool setup_valid;
  uint32_t expect_rdata;
  bool expect_err;
};

}  // namespace csr

#endif
