// Chojnice-BPU model repair invariant check
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>

#include "chj_units.h"

namespace chj {

// Keeps what each in-flight block contributed to its thread's history and return stack, and
// after every repair compares the repaired state with a replay of the surviving path
class RepairCheck {
 public:
  enum class RasOp : uint8_t { kNone, kPush, kPop };
  struct Block {
    uint16_t fsn = 0;
    uint64_t window = 0;
    // The history checkpoint starts a new chain, after a start or a clear
    bool fresh = false;
    // In flight at a clear, so a mispredict at the block clears again
    bool marked = false;
    HistCkpt hist;
    RasCkpt ras;
    uint8_t cond_cnt = 0;
    std::array<uint8_t, kBranchSlots> cond_slot{};
    std::array<bool, kBranchSlots> cond_dir{};
    // Contribution as predicted, or as truncated by a mispredict
    uint8_t bit_count = 0;
    std::array<bool, kBranchSlots + 1> bits{};
    bool taken = false;
    uint8_t path = 0;
    RasOp ras_op = RasOp::kNone;
    uint64_t push_addr = 0;
    Context push_ctx;
    // Cycle whose write placed the push, and whether a later flop clear removed it
    uint64_t push_cycle = 0;
    bool push_cleared = false;
  };

  void Reset();

  // Follow the blocks of this cycle, before the units commit
  void Observe(const CycleWires& wires, const Ftq& ftq, const History& history,
               const PredPipe& pipe);

  // Compare the committed state with the replay scheduled for this cycle
  void Verify(uint64_t cycle, const History& history, const ReturnStack& ras);

  size_t blocks(int tid) const { return blocks_[tid & 1].size(); }
  uint64_t checks() const { return checks_; }
  uint64_t clears() const { return clears_; }

 private:
  struct Pending {
    bool valid = false;
    bool start = false;
    bool clear = false;
    std::deque<Block> blocks;
  };

  static void Fail(uint64_t cycle, int tid, const std::string& what);
  static void ApplyHistory(History::Thread& thread, const Block& block);
  static void ApplyRas(ReturnStack::Thread& thread, const Block& block);
  static void ApplyClear(std::deque<Block>& blocks, const FlopClear& clear, uint64_t cycle);

  std::array<std::deque<Block>, kThreads> blocks_{};
  std::array<Pending, kThreads> pending_{};
  std::array<Pending, kThreads> pending_next_{};
  // A clear was applied and no block with the reset history has been written since
  std::array<bool, kThreads> cleared_{};
  uint64_t checks_ = 0;
  uint64_t clears_ = 0;
};

}  // namespace chj
