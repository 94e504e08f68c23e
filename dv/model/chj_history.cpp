// Chojnice-BPU model global and path histories
#include <stdexcept>
#include <string>

#include "chj_units.h"

namespace chj {

namespace {

constexpr int kFoldIdxBits = 10;
constexpr int kFoldTagBits = 11;
constexpr int kFoldTag2Bits = 9;

uint16_t FoldStep(uint16_t fold, int width, int length, bool oldest, bool bit) {
  const uint32_t mask = (1u << width) - 1;
  uint32_t value = fold ^ (oldest ? 1u << ((length - 1) % width) : 0u);
  value = ((value << 1) | (value >> (width - 1))) & mask;
  return static_cast<uint16_t>(value ^ (bit ? 1u : 0u));
}

}  // namespace

void History::Reset() {
  threads_.fill(Thread{});
  next_ = threads_;
}

void History::PushBit(Thread& thread, bool bit) {
  // Fold the new bit in and the oldest bit of each window out
  for (int j = 0; j < kTageTables; ++j) {
    const int length = 8 << j;
    const bool oldest = thread.Bit(length - 1);
    TageFold& fold = thread.state.fold[j];
    fold.idx = FoldStep(fold.idx, kFoldIdxBits, length, oldest, bit);
    fold.tag = FoldStep(fold.tag, kFoldTagBits, length, oldest, bit);
    fold.tag2 = FoldStep(fold.tag2, kFoldTag2Bits, length, oldest, bit);
  }
  thread.buffer[thread.state.ptr] = bit;
  thread.state.ptr = static_cast<uint16_t>((thread.state.ptr + 1) & (kGhrLength - 1));
}

void History::ApplyPrediction(Thread& thread, const BlockPred& pred) {
  for (int i = 0; i < pred.hist_cnt && i < kBranchSlots; ++i) {
    PushBit(thread, ((pred.hist_dir >> i) & 1) != 0);
  }
  if (pred.taken) {
    thread.state.phr = (thread.state.phr << 2) | ((pred.end_slot ^ pred.next_pc) & 3u);
  }
}

void History::ApplyRepair(Thread& thread, const Repair& repair) {
  if (repair.clear) {
    thread = Thread{};
    return;
  }
  if (repair.restore) thread.state = repair.ckpt.hist;
  if (!repair.apply) return;

  // Take the block's conditionals before the redirect slot, then the redirect's own bit
  const Ckpt& ckpt = repair.ckpt;
  for (int i = 0; i < ckpt.cond_cnt && i < kBranchSlots; ++i) {
    if (ckpt.cond_slot[i] < repair.slot) PushBit(thread, ckpt.cond_dir[i]);
  }
  if (repair.type == kBrCond) PushBit(thread, repair.taken);
  if (repair.taken) {
    thread.state.phr = (thread.state.phr << 2) | ((repair.slot ^ repair.new_pc) & 3u);
  }
}

TageFold History::FoldFromBuffer(const Thread& thread, int table) {
  TageFold fold;
  const int length = 8 << table;
  for (int i = 0; i < length; ++i) {
    if (!thread.Bit(i)) continue;
    fold.idx = static_cast<uint16_t>(fold.idx ^ (1u << (i % kFoldIdxBits)));
    fold.tag = static_cast<uint16_t>(fold.tag ^ (1u << (i % kFoldTagBits)));
    fold.tag2 = static_cast<uint16_t>(fold.tag2 ^ (1u << (i % kFoldTag2Bits)));
  }
  return fold;
}

void History::Evaluate(CycleWires& wires, const Ftq& ftq) {
  next_ = threads_;
  std::array<int, kThreads> writers{};

  // Repair from the checkpoint read in the previous cycle
  for (int t = 0; t < kThreads; ++t) {
    const Repair& repair = ftq.repair(t);
    if (!repair.valid) continue;
    ++writers[t];
    ApplyRepair(next_[t], repair);
  }

  // Reload an overriding block's checkpoint with its s2 prediction
  if (wires.hist_override.valid) {
    Thread& thread = next_[wires.hist_override.tid & 1];
    ++writers[wires.hist_override.tid & 1];
    thread.state = wires.hist_override.ckpt;
    ApplyPrediction(thread, wires.hist_override.pred);
  }

  // Update with the s0 prediction
  if (wires.hist_s0.valid) {
    ++writers[wires.hist_s0.tid & 1];
    ApplyPrediction(next_[wires.hist_s0.tid & 1], wires.hist_s0.pred);
  }

  for (int t = 0; t < kThreads; ++t) {
    if (writers[t] > 1) {
      throw std::runtime_error("model invariant: " + std::to_string(writers[t]) +
                               " history writers of thread " + std::to_string(t) + " in cycle " +
                               std::to_string(wires.cycle));
    }
  }
}

}  // namespace chj
