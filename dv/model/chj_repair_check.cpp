// Chojnice-BPU model repair invariant check
#include "chj_repair_check.h"

#include <sstream>
#include <stdexcept>

namespace chj {

void RepairCheck::Reset() {
  for (auto& thread : blocks_) thread.clear();
  pending_.fill(Pending{});
  pending_next_.fill(Pending{});
  cleared_.fill(false);
}

void RepairCheck::Fail(uint64_t cycle, int tid, const std::string& what) {
  std::ostringstream s;
  s << "model invariant: thread " << tid << " in cycle " << cycle << ": " << what;
  throw std::runtime_error(s.str());
}

void RepairCheck::ApplyHistory(History::Thread& thread, const Block& block) {
  for (int i = 0; i < block.bit_count; ++i) History::PushBit(thread, block.bits[i]);
  if (block.taken) thread.state.phr = (thread.state.phr << 2) | (block.path & 3u);
}

void RepairCheck::ApplyRas(ReturnStack::Thread& thread, const Block& block) {
  const uint8_t at = thread.ptr.alloc;
  if (block.ras_op == RasOp::kPush) ReturnStack::Push(thread, block.push_addr, block.push_ctx);
  if (block.ras_op == RasOp::kPush && block.push_cleared) thread.queue[at % kRasDepth].valid = false;
  if (block.ras_op == RasOp::kPop) ReturnStack::Pop(thread);
  if (thread.ptr.top_valid && !thread.Live(thread.ptr.top)) thread.ptr.top_valid = false;
}

// A flop clear in cycle w removes the queue entries pushed before w whose context it selects. A
// push written in w itself lands after the clear.
void RepairCheck::ApplyClear(std::deque<Block>& blocks, const FlopClear& clear, uint64_t cycle) {
  if (!clear.valid) return;
  for (Block& block : blocks) {
    if (block.ras_op == RasOp::kPush && block.push_cycle < cycle &&
        SelMatch(clear.sel, true, block.push_ctx)) {
      block.push_cleared = true;
    }
  }
}

void RepairCheck::Observe(const CycleWires& wires, const Ftq& ftq, const History& history,
                          const PredPipe& pipe) {
  pending_next_.fill(Pending{});
  for (int t = 0; t < kThreads; ++t) {
    std::deque<Block>& blocks = blocks_[t];

    // Replay this cycle's flop clear on the recorded blocks and on the replay due this cycle
    ApplyClear(blocks, wires.flop_clear[t], wires.cycle);
    ApplyClear(pending_[t].blocks, wires.flop_clear[t], wires.cycle);

    // Drop the blocks that retired in this cycle
    const uint16_t head = wires.head_after_retire[t];
    const uint16_t tail = ftq.thread(t).tail;
    while (!blocks.empty() && !FsnInFlight(blocks.front().fsn, head, tail)) blocks.pop_front();

    // Decide the clear from the thread's context before the redirect, the map's miss taken from
    // the redirect
    const Redirect& redirect = wires.redirect[t];
    if (!redirect.valid || redirect.kind == kRedirReplay) continue;
    const Context& current = pipe.thread(t).ctx;
    Pending& pending = pending_next_[t];
    pending.valid = true;
    pending.clear = redirect.source == kSourceExecute &&
                    (redirect.kind == kRedirStart || redirect.ctx != current || redirect.ctx_change);

    // A start restores the head block's return stack and applies nothing
    if (redirect.kind == kRedirStart) {
      pending.start = true;
      if (!blocks.empty()) {
        Block restored = blocks.front();
        restored.bit_count = 0;
        restored.taken = false;
        restored.ras_op = RasOp::kNone;
        pending.blocks.push_back(restored);
      }
      blocks.clear();
      continue;
    }

    // Truncate f at k and squash every younger block
    while (!blocks.empty() && blocks.back().fsn != redirect.fsn) blocks.pop_back();
    if (blocks.empty()) {
      Fail(wires.cycle, t, "mispredict at FSN " + std::to_string(redirect.fsn) +
                               " has no record of the block");
    }
    Block& block = blocks.back();
    // A clear due in this cycle marks the blocks for this cycle's redirect too
    pending.clear = pending.clear || block.marked || (pending_[t].valid && pending_[t].clear);
    block.bit_count = 0;
    for (int i = 0; i < block.cond_cnt && i < kBranchSlots; ++i) {
      if (block.cond_slot[i] < redirect.slot) block.bits[block.bit_count++] = block.cond_dir[i];
    }
    if (redirect.type == kBrCond) block.bits[block.bit_count++] = redirect.taken;
    block.taken = redirect.taken;
    block.path = static_cast<uint8_t>((redirect.slot ^ redirect.new_pc) & 3u);
    block.ras_op = IsCall(redirect.type) ? RasOp::kPush
                                         : (redirect.type == kBrRet ? RasOp::kPop : RasOp::kNone);
    block.push_addr = ReturnAddress(block.window, redirect.slot, redirect.rvc);
    block.push_ctx = redirect.ctx;
    // The repair writes the push again in the next cycle
    block.push_cycle = wires.cycle + 1;
    block.push_cleared = false;
    pending.blocks = blocks;
  }

  // Record the block written into the FTQ and check it against the block before it
  const FtqWrite& write = wires.ftq_write;
  if (!write.valid) return;
  const int t = write.tid & 1;
  Block block;
  block.fsn = write.fsn;
  block.window = PcWindow(write.start_pc);
  block.hist = write.ckpt.hist;
  block.ras = write.ckpt.ras;
  block.cond_cnt = write.ckpt.cond_cnt;
  block.cond_slot = write.ckpt.cond_slot;
  block.cond_dir = write.ckpt.cond_dir;
  if (write.ckpt.cond_cnt != write.pred.hist_cnt || write.ckpt.window != block.window) {
    Fail(wires.cycle, t, "checkpoint conditionals or window differ from the prediction");
  }
  for (int i = 0; i < write.pred.hist_cnt && i < kBranchSlots; ++i) {
    const bool bit = ((write.pred.hist_dir >> i) & 1) != 0;
    if (write.ckpt.cond_dir[i] != bit) Fail(wires.cycle, t, "checkpoint direction differs");
    block.bits[block.bit_count++] = bit;
  }
  block.taken = write.pred.taken;
  block.path = static_cast<uint8_t>((write.pred.end_slot ^ write.pred.next_pc) & 3u);
  block.ras_op = IsCall(write.pred.end_type)
                     ? RasOp::kPush
                     : (write.pred.end_type == kBrRet ? RasOp::kPop : RasOp::kNone);
  block.push_addr = ReturnAddress(block.window, write.pred.end_slot, write.pred.end_rvc);
  block.push_ctx = write.meta.ctx;
  block.push_cycle = wires.cycle;

  // After a clear the chain restarts at the first block with the reset history
  std::deque<Block>& blocks = blocks_[t];
  const bool reset_hist = block.hist == HistCkpt{};
  block.fresh = true;
  if (!blocks.empty() && blocks.back().fsn == static_cast<uint16_t>(write.fsn - 1)) {
    const Block& before = blocks.back();
    History::Thread expected = history.thread(t);
    expected.state = before.hist;
    ApplyHistory(expected, before);
    block.fresh = expected.state != block.hist;
    if (block.fresh && !(cleared_[t] && reset_hist)) {
      Fail(wires.cycle, t, "history checkpoint of FSN " + std::to_string(write.fsn) +
                               " is not its predecessor's followed by the predecessor's bits");
    }
    const int pushes = before.ras_op == RasOp::kPush ? 1 : 0;
    const int pops = before.ras_op == RasOp::kPop ? 1 : 0;
    const uint8_t alloc = static_cast<uint8_t>((before.ras.alloc + pushes) & 63);
    const uint8_t depth = static_cast<uint8_t>((before.ras.depth + pushes - pops) & 63);
    const bool top_ok = before.ras_op == RasOp::kPop ||
                        block.ras.top == (pushes ? before.ras.alloc : before.ras.top);
    if (block.ras.alloc != alloc || block.ras.depth != depth || !top_ok) {
      Fail(wires.cycle, t, "return-stack checkpoint of FSN " + std::to_string(write.fsn) +
                               " is not its predecessor's followed by its push or pop");
    }
  }
  if (reset_hist) cleared_[t] = false;
  blocks.push_back(block);
}

void RepairCheck::Verify(uint64_t cycle, const History& history, const ReturnStack& ras) {
  const std::array<Pending, kThreads> due = pending_;
  pending_ = pending_next_;
  for (int t = 0; t < kThreads; ++t) {
    const ReturnStack::Thread& queue = ras.thread(t);
    if (queue.LiveCount() > kRasDepth) {
      Fail(cycle, t, "return queue holds " + std::to_string(queue.LiveCount()) +
                         " live entries (alloc " + std::to_string(queue.ptr.alloc) + ", bottom " +
                         std::to_string(queue.bottom) + ")");
    }
    const Pending& pending = due[t];
    if (!pending.valid) continue;
    ++checks_;
    const History::Thread& actual = history.thread(t);

    // Check every fold against a fold of the buffer from scratch
    for (int j = 0; j < kTageTables; ++j) {
      if (History::FoldFromBuffer(actual, j) != actual.state.fold[j]) {
        Fail(cycle, t, "fold of table " + std::to_string(j + 1) + " differs from the buffer");
      }
    }

    // A clear leaves the whole buffer, the pointer, the path history and the folds at 0
    if (pending.clear) {
      ++clears_;
      cleared_[t] = true;
      for (Block& block : blocks_[t]) block.marked = true;
      if (actual.state != HistCkpt{}) Fail(cycle, t, "history state survives a clear");
      for (int i = 0; i < kGhrLength; ++i) {
        if (actual.buffer[i]) {
          Fail(cycle, t, "global history buffer bit " + std::to_string(i) + " survives a clear");
        }
      }
    }
    if (pending.blocks.empty()) continue;

    // Replay the history from the checkpoint that starts the chain of the surviving blocks
    if (!pending.clear) {
      auto first = pending.blocks.end();
      while (first != pending.blocks.begin() && !(first - 1)->fresh) --first;
      if (first != pending.blocks.begin()) --first;
      History::Thread replay = actual;
      replay.state = first->hist;
      for (auto it = first; it != pending.blocks.end(); ++it) ApplyHistory(replay, *it);
      if (replay.state.ptr != actual.state.ptr) Fail(cycle, t, "history pointer differs from replay");
      if (replay.state.phr != actual.state.phr) Fail(cycle, t, "path history differs from replay");
      if (replay.state.fold != actual.state.fold) Fail(cycle, t, "folds differ from replay");
      for (int i = 0; i < kHistoryCheckBits; ++i) {
        if (replay.Bit(i) != actual.Bit(i)) {
          Fail(cycle, t, "global history bit " + std::to_string(i) + " differs from replay");
        }
      }
    }

    // Replay the return stack the same way and compare pointers and live entries
    const ReturnStack::Thread& stack = ras.thread(t);
    ReturnStack::Thread expected = stack;
    ReturnStack::Restore(expected, pending.blocks.front().ras,
                         pending.blocks.size() == 1 &&
                             pending.blocks.front().ras_op == RasOp::kPush);
    for (const Block& block : pending.blocks) ApplyRas(expected, block);
    const auto describe = [&](const RasCkpt& ptr) {
      std::ostringstream s;
      s << "{top " << int{ptr.top} << (ptr.top_valid ? " valid" : " invalid") << ", alloc "
        << int{ptr.alloc} << ", depth " << int{ptr.depth} << "}";
      return s.str();
    };
    const std::string context = ", replayed " + describe(expected.ptr) + ", actual " +
                                describe(stack.ptr) + ", checkpoint " +
                                describe(pending.blocks.front().ras) + ", bottom " +
                                std::to_string(stack.bottom) + ", blocks " +
                                std::to_string(pending.blocks.size());
    // A top without its flag and a link without a live flag are never read again
    const bool same_ptr = expected.ptr.alloc == stack.ptr.alloc &&
                          expected.ptr.depth == stack.ptr.depth &&
                          expected.ptr.top_valid == stack.ptr.top_valid &&
                          (!stack.ptr.top_valid || expected.ptr.top == stack.ptr.top);
    if (!same_ptr) {
      Fail(cycle, t, "return-stack pointers differ from replay" + context);
    }
    const auto same = [&](const ReturnStack::QueueEntry& a, const ReturnStack::QueueEntry& b) {
      const bool a_link = a.link_valid && stack.Live(a.link);
      const bool b_link = b.link_valid && stack.Live(b.link);
      return a.valid == b.valid && a.addr == b.addr && a.ctx == b.ctx && a_link == b_link &&
             (!a_link || a.link == b.link);
    };
    for (int x = 0; x < 64; ++x) {
      if (!stack.Live(static_cast<uint8_t>(x))) continue;
      if (!same(expected.queue[x % kRasDepth], stack.queue[x % kRasDepth])) {
        Fail(cycle, t,
             "live return-stack entry " + std::to_string(x) + " differs from replay" + context);
      }
    }
  }
}

}  // namespace chj
