// Harness register map
#pragma once

#include <cstdint>

#include "chj_bpu_regs.h"

namespace chj {

// Offsets from the software header
constexpr uint16_t kRegId = CHJ_BPU_ID_OFFSET;
constexpr uint16_t kRegCtrl = CHJ_BPU_CTRL_OFFSET;
constexpr uint16_t kRegStatus = CHJ_BPU_STATUS_OFFSET;
constexpr uint16_t kRegFlush = CHJ_BPU_FLUSH_OFFSET;
constexpr uint16_t kRegErr = CHJ_BPU_ERR_OFFSET;
constexpr uint16_t kRegCntCtrl = CHJ_BPU_CNT_CTRL_OFFSET;
constexpr uint16_t kRegCntT0 = CHJ_BPU_CNT_T0_OFFSET;
constexpr uint16_t kRegCntT1 = CHJ_BPU_CNT_T1_OFFSET;
constexpr int kRegCntWindow = CHJ_BPU_CNT_WINDOW;
constexpr int kRegCntCount = CHJ_BPU_CNT_COUNT;

// ERR flags of the core's own inputs: redirect_range, retire_range, retire_order
constexpr uint32_t kErrInputs =
    CHJ_BPU_ERR_REDIRECT_RANGE_MASK | CHJ_BPU_ERR_RETIRE_RANGE_MASK | CHJ_BPU_ERR_RETIRE_ORDER_MASK;

// Counter index of thread tid to its offset
constexpr uint16_t CounterOffset(int tid, int index) {
  return static_cast<uint16_t>(CHJ_BPU_CNT_OFFSET(static_cast<unsigned>(tid & 1), static_cast<unsigned>(index)));
}

// Field of a register value, and a value placed in a field
constexpr uint32_t GetField(uint32_t value, uint32_t mask, uint32_t shift) { return (value & mask) >> shift; }
constexpr uint32_t PutField(uint32_t field, uint32_t mask, uint32_t shift) { return (field << shift) & mask; }

// A register value with one field replaced
constexpr uint32_t ReplaceField(uint32_t value, uint32_t field, uint32_t mask, uint32_t shift) {
  return (value & ~mask) | PutField(field, mask, shift);
}

}  // namespace chj
