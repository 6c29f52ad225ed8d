// Register offsets and fields of the control block, as the register map gives them
#ifndef ALP_REGMAP_H
#define ALP_REGMAP_H

#include <cstdint>

// OFFSETS
const uint32_t kId = 0x000;
const uint32_t kConfig = 0x004;
const uint32_t kCtrl = 0x008;
const uint32_t kGateHeadroom = 0x00C;
const uint32_t kGateDelay = 0x010;
const uint32_t kRetIdle = 0x014;
const uint32_t kErrStatus = 0x018;
const uint32_t kErrEnable = 0x01C;
const uint32_t kBankStateInt = 0x020;
const uint32_t kBankStateFp = 0x024;
const uint32_t kCkptFree = 0x028;
const uint32_t kCntCtrl = 0x02C;
const uint32_t kFloorInt = 0x030;
const uint32_t kFloorFp = 0x034;
const uint32_t kFloorIntLm = 0x038;
const uint32_t kFloorFpLm = 0x03C;
const uint32_t kUnmapped = 0x040;
inline uint32_t counter(int n) { return 0x100 + 4 * n; }

// VALUES AND FIELDS
const uint32_t kIdValue = 0x414C5001;
const uint32_t kCtrlReset = 0x3F;
const uint32_t kCacheFp = 0x08;
const uint32_t kGateEn = 0x10;
const uint32_t kRetEn = 0x20;
const uint32_t kErrAll = 0x3FF;
const uint32_t kErrCkpt = 0x040;
const int kCounters = 19;
const int kFirstPowerCounter = 14;
const uint32_t kFloorMask = 0x1F1F;

// CAPACITY FLOORS
// Four registers from kFloorInt on, indexed by file (bit 0, FP) and pair (bit 1, long miss)
const int kFloorRegs = 4;
const uint32_t kFloorGateMask = 0x0000001F;
const int kFloorWakeShift = 8;
const uint32_t kFloorWakeMask = 0x00001F00;
const int kFloorMinGap = 2;
const int kFloorLmGateReset = 4;
const int kFloorLmWakeReset = 2;
inline int floor_gate(uint32_t value) { return static_cast<int>(value & kFloorGateMask); }
inline int floor_wake(uint32_t value) { return static_cast<int>((value & kFloorWakeMask) >> kFloorWakeShift); }
inline uint32_t floor_value(int gate, int wake) {
  return (static_cast<uint32_t>(gate) & kFloorGateMask) |
         ((static_cast<uint32_t>(wake) << kFloorWakeShift) & kFloorWakeMask);
}
// The normal pair resets to the rename width plus two and the rename width
inline uint32_t floor_reset(int rn_width, bool long_miss) {
  return long_miss ? floor_value(kFloorLmGateReset, kFloorLmWakeReset) : floor_value(rn_width + 2, rn_width);
}
// index of a floor register, or -1; address bits 1:0 are ignored
inline int floor_index(uint32_t addr) {
  const uint32_t word = addr & 0xFFC;
  return word >= kFloorInt && word <= kFloorFpLm ? static_cast<int>((word - kFloorInt) >> 2) : -1;
}
// a write takes the lanes of its strobes and is refused when the gating floor is less than two above the wake floor
inline bool floor_write(uint32_t old_value, uint32_t data, uint32_t strb, uint32_t* new_value) {
  uint32_t merged = old_value;
  for (int lane = 0; lane < 4; lane++)
    if (strb >> lane & 1) merged = (merged & ~(0xFFu << (8 * lane))) | (data & (0xFFu << (8 * lane)));
  merged &= kFloorGateMask | kFloorWakeMask;
  if (floor_gate(merged) < floor_wake(merged) + kFloorMinGap) return false;
  *new_value = merged;
  return true;
}

#endif
