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
const uint32_t kFloorGateMask = 0x001F;
const uint32_t kFloorWakeShift = 8;
const uint32_t kFloorMask = 0x1F1F;
const uint32_t kFloorMinGap = 2;

#endif
