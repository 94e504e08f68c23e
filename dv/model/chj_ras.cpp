// Chojnice-BPU model return stacks
#include "chj_units.h"

namespace chj {

void ReturnStack::Reset() {
  threads_.fill(Thread{});
  next_ = threads_;
  walk_clear_ = false;
}

RasPred ReturnStack::Predict(const Thread& thread, const Context& ctx) {
  RasPred pred;
  const uint8_t depth = thread.ptr.depth;
  if (thread.ptr.top_valid) {
    const QueueEntry& entry = thread.queue[thread.ptr.top % kRasDepth];
    pred.valid = entry.valid && entry.ctx == ctx;
    pred.pc = entry.addr;
    return pred;
  }

  // Fall back to the committed stack while the depth lies within its valid part
  if (((thread.cdepth - depth) & 63) < thread.cvalid) {
    const StackEntry& entry = thread.stack[(depth - 1) & (kRasDepth - 1)];
    pred.valid = entry.valid && entry.ctx == ctx;
    pred.pc = entry.addr;
  }
  return pred;
}

void ReturnStack::Push(Thread& thread, uint64_t addr, const Context& ctx) {
  QueueEntry& entry = thread.queue[thread.ptr.alloc % kRasDepth];
  entry.valid = true;
  entry.addr = addr & kPcMask;
  entry.ctx = ctx;
  entry.link_valid = thread.ptr.top_valid;
  entry.link = thread.ptr.top;
  thread.ptr.top = thread.ptr.alloc;
  thread.ptr.top_valid = true;
  thread.ptr.alloc = static_cast<uint8_t>((thread.ptr.alloc + 1) & 63);
  thread.ptr.depth = static_cast<uint8_t>((thread.ptr.depth + 1) & 63);
}

void ReturnStack::Pop(Thread& thread) {
  if (thread.ptr.top_valid) {
    const QueueEntry& entry = thread.queue[thread.ptr.top % kRasDepth];
    thread.ptr.top = entry.link;
    thread.ptr.top_valid = entry.link_valid && thread.Live(entry.link);
  }
  thread.ptr.depth = static_cast<uint8_t>((thread.ptr.depth - 1) & 63);
}

void ReturnStack::Restore(Thread& thread, const RasCkpt& ckpt, bool push) {
  // Test the restored top against the allocation pointer after the cycle's own push
  thread.ptr = ckpt;
  thread.ptr.alloc = static_cast<uint8_t>((ckpt.alloc + (push ? 1 : 0)) & 63);
  thread.ptr.top_valid = ckpt.top_valid && thread.Live(ckpt.top);
  thread.ptr.alloc = ckpt.alloc;
}

void ReturnStack::Evaluate(CycleWires& wires, const Ftq& ftq, const PredPipe& pipe) {
  next_ = threads_;

  // Remove a walked selection first, so that every write of this cycle lands after it
  for (int t = 0; t < kThreads; ++t) {
    const FlopClear& clear = wires.flop_clear[t];
    if (!clear.valid) continue;
    for (QueueEntry& entry : next_[t].queue) {
      if (SelMatch(clear.sel, entry.valid, entry.ctx)) entry.valid = false;
    }
    for (StackEntry& entry : next_[t].stack) {
      if (SelMatch(clear.sel, entry.valid, entry.ctx)) entry.valid = false;
    }
  }

  // Apply the records accepted in the previous cycle first. A record that trains nothing
  // writes its entry invalid.
  for (int lane = 0; lane < kRetireLanes; ++lane) {
    const TrainRecord& record = ftq.train_out()[lane];
    if (!record.valid) continue;
    Thread& thread = next_[record.rec.tid & 1];
    if (IsCall(record.rec.type)) {
      StackEntry& entry = thread.stack[thread.cdepth % kRasDepth];
      entry.valid = wires.rec_trains[lane];
      entry.addr = ReturnAddress(PcWindow(record.meta.start_pc), record.rec.slot, record.rec.rvc);
      entry.ctx = record.meta.ctx;
      thread.cdepth = static_cast<uint8_t>((thread.cdepth + 1) & 63);
      if (thread.cvalid < kRasDepth) ++thread.cvalid;
    } else if (record.rec.type == kBrRet) {
      thread.cdepth = static_cast<uint8_t>((thread.cdepth - 1) & 63);
      if (thread.cvalid > 0) --thread.cvalid;
    }

    // The bottom follows the block's own push, not the retired call instruction
    if (record.ras_push) thread.bottom = static_cast<uint8_t>((thread.bottom + 1) & 63);
  }

  // Repair from the checkpoint read in the previous cycle, then apply k's push or pop
  for (int t = 0; t < kThreads; ++t) {
    const Repair& repair = ftq.repair(t);
    if (!repair.valid || !repair.restore) continue;
    Thread& thread = next_[t];
    Restore(thread, repair.ckpt.ras, repair.apply && IsCall(repair.type));
    if (!repair.apply) continue;
    if (IsCall(repair.type)) {
      Push(thread, ReturnAddress(repair.ckpt.window, repair.slot, repair.rvc), pipe.thread(t).ctx);
    } else if (repair.type == kBrRet) {
      Pop(thread);
    }
  }

  // Push or pop for the block written into the FTQ
  const RasUpdate& update = wires.ras_s2;
  if (update.valid) {
    Thread& thread = next_[update.tid & 1];
    if (IsCall(update.pred.end_type)) {
      Push(thread, ReturnAddress(update.window, update.pred.end_slot, update.pred.end_rvc),
           update.ctx);
    } else if (update.pred.end_type == kBrRet) {
      Pop(thread);
    }
  }

  // Drop a top that is no longer live
  for (Thread& thread : next_) {
    if (thread.ptr.top_valid && !thread.Live(thread.ptr.top)) thread.ptr.top_valid = false;
  }
}

void ReturnStack::Commit() {
  if (walk_clear_) {
    for (Thread& thread : next_) {
      for (QueueEntry& entry : thread.queue) entry.valid = false;
      for (StackEntry& entry : thread.stack) entry.valid = false;
      thread.cvalid = 0;
    }
  }
  walk_clear_ = false;
  threads_ = next_;
}

}  // namespace chj
