// Chojnice-BPU model retire training
#include "chj_units.h"

namespace chj {

void Train::Reset() {
  threads_.fill(ThreadState{});
  next_ = threads_;
  alloc_pointer_ = 0;
  alloc_pointer_next_ = 0;
  clear_all_pending_ = false;
}

bool Train::Idle() const {
  for (const ThreadState& thread : threads_) {
    if (thread.queue_count != 0 || thread.acc.active) return false;
  }
  return true;
}

bool Train::FilterHolds(const ThreadState& thread, uint64_t pc, const Context& ctx) {
  for (int i = 0; i < thread.filter_count; ++i) {
    if (thread.filter[i].pc == pc && thread.filter[i].ctx == ctx) return true;
  }
  return false;
}

void Train::FilterPush(ThreadState& thread, uint64_t pc, const Context& ctx) {
  if (thread.filter_count == kAllocFilterDepth) {
    for (int i = 1; i < kAllocFilterDepth; ++i) thread.filter[i - 1] = thread.filter[i];
    --thread.filter_count;
  }
  thread.filter[thread.filter_count].pc = pc;
  thread.filter[thread.filter_count].ctx = ctx;
  ++thread.filter_count;
}

void Train::Accumulate(CycleWires& wires, uint8_t tid, const TrainRecord& record) {
  ThreadState& thread = next_[tid];
  Accumulator& acc = thread.acc;
  const Meta& meta = record.meta;
  const RetireIn& rec = record.rec;
  const uint8_t slot = rec.slot;

  // Open the accumulator on the first record of a block
  if (!acc.active) {
    acc = Accumulator{};
    acc.active = true;
    acc.bim_idx = meta.bim_idx;
    if (meta.bim_row.valid && meta.bim_row.ctx == meta.ctx) {
      acc.bim_row = meta.bim_row;
    } else {
      acc.bim_row.valid = true;
      acc.bim_row.ctx = meta.ctx;
      acc.bim_row.ctr = {kBimCounterReset, kBimCounterReset};
    }
    acc.set = BtbSet(meta.start_pc, tid, wires.mode);
  }

  if (rec.type != kBrNone) {
    acc.retired_slots = static_cast<uint16_t>(acc.retired_slots | (1u << slot));

    // Count the bimodal outcome of a conditional seen at prediction
    if (rec.type == kBrCond) {
      for (int i = 0; i < kBranchSlots; ++i) {
        if (!meta.cond_valid[i] || meta.cond_slot[i] != slot) continue;
        uint8_t& counter = acc.bim_row.ctr[i];
        acc.bim_trained = true;
        if (rec.taken && counter < 3) ++counter;
        if (!rec.taken && counter > 0) --counter;
      }
    }

    BtbEntry fresh;
    fresh.valid = true;
    fresh.tag = BtbTag(meta.start_pc);
    fresh.ctx = meta.ctx;
    fresh.slot = slot;
    fresh.rvc = rec.rvc;
    fresh.type = rec.type;
    fresh.target = rec.target;

    int hit_way = -1;
    for (int w = 0; w < kBtbWays; ++w) {
      if (meta.btb[w].hit && meta.btb[w].slot == slot) {
        hit_way = w;
        break;
      }
    }

    if (hit_way >= 0) {
      // Correct type, size or target of a hit
      const BtbWayMeta& way = meta.btb[hit_way];
      const bool redirected_here = record.redirected && record.redirect_slot == slot;
      if (way.type != rec.type || way.rvc != rec.rvc || (rec.taken && redirected_here)) {
        acc.way_mask = static_cast<uint8_t>(acc.way_mask | (1u << hit_way));
        acc.data[hit_way] = fresh;
      }
    } else if (rec.taken) {
      // Allocate a missing taken branch unless the filter holds it
      const uint64_t pc = WindowPc(PcWindow(meta.start_pc), slot);
      if (!FilterHolds(thread, pc, meta.ctx)) {
        int victim = -1;
        for (int w = 0; w < kBtbWays; ++w) {
          if (!meta.btb[w].valid && ((acc.way_mask >> w) & 1) == 0) {
            victim = w;
            break;
          }
        }
        if (victim < 0) {
          victim = alloc_pointer_next_;
          alloc_pointer_next_ = static_cast<uint8_t>((alloc_pointer_next_ + 1) % kBtbWays);
        }
        acc.way_mask = static_cast<uint8_t>(acc.way_mask | (1u << victim));
        acc.data[victim] = fresh;
        FilterPush(thread, pc, meta.ctx);
      }
    }
  }

  if (!rec.block_end) return;

  // Invalidate hits inside the block that did not retire
  for (int w = 0; w < kBtbWays; ++w) {
    const BtbWayMeta& way = meta.btb[w];
    if (!way.hit || way.slot < record.start_slot || way.slot > slot) continue;
    if ((acc.retired_slots >> way.slot) & 1) continue;
    if ((acc.way_mask >> w) & 1) continue;
    acc.way_mask = static_cast<uint8_t>(acc.way_mask | (1u << w));
    acc.data[w] = BtbEntry{};
  }

  // Close the block into one update entry
  UpdateEntry update;
  update.btb.way_mask = acc.way_mask;
  update.btb.set = acc.set;
  update.btb.data = acc.data;
  update.bim.we = acc.bim_trained && acc.bim_row != meta.bim_row;
  update.bim.idx = acc.bim_idx;
  update.bim.row = acc.bim_row;
  acc = Accumulator{};
  if (update.btb.way_mask == 0 && !update.bim.we) return;

  Event event;
  event.tid = tid;
  event.fsn = rec.fsn;
  event.btb_set = update.btb.set;
  event.way_mask = update.btb.way_mask;
  event.bim_we = update.bim.we;
  event.bim_idx = update.bim.idx;
  if (thread.queue_count == kUpdateQueueDepth) {
    wires.Count(tid, kCntUpdatesDropped);
    wires.Flag(kErrUpdateDrop);
    event.kind = EventKind::kUpdateDropped;
    event.reason = DropReason::kQueueFull;
    wires.Log(event);
    return;
  }
  thread.queue[thread.queue_count++] = update;
}

void Train::Evaluate(CycleWires& wires, const Ftq& ftq, const IsoCtrl& iso, Btb& btb,
                     Bimodal& bim) {
  next_ = threads_;
  alloc_pointer_next_ = alloc_pointer_;

  // Process the records read in the previous cycle, lane 0 first
  for (int lane = 0; lane < kRetireLanes; ++lane) {
    const TrainRecord& record = ftq.train_out()[lane];
    if (!record.valid) continue;
    const uint8_t tid = record.rec.tid & 1;
    Event event;
    event.kind = EventKind::kTrainingDropped;
    event.tid = tid;
    event.fsn = record.rec.fsn;
    event.slot = record.rec.slot;
    event.lane = static_cast<uint8_t>(lane);
    if (wires.walk_active) {
      event.reason = DropReason::kWalk;
      wires.Log(event);
      continue;
    }
    if (record.meta.epoch != iso.epoch(tid)) {
      event.reason = DropReason::kEpoch;
      wires.Log(event);
      continue;
    }

    // Count retired branches and mispredictions
    const uint8_t type = record.rec.type;
    const bool mispredicted = record.redirected && record.redirect_slot == record.rec.slot;
    if (type == kBrCond) {
      wires.Count(tid, kCntRetiredCond);
      if (mispredicted) wires.Count(tid, kCntCondMispredict);
    } else if (IsIndirectJump(type)) {
      wires.Count(tid, kCntRetiredInd);
      if (mispredicted) wires.Count(tid, kCntIndMispredict);
    } else if (type == kBrRet) {
      wires.Count(tid, kCntRetiredRet);
      if (mispredicted) wires.Count(tid, kCntRetMispredict);
    }

    Accumulate(wires, tid, record);
  }

  // Drop the accumulator of a thread restarted in the previous cycle
  for (int t = 0; t < kThreads; ++t) {
    if (threads_[t].clear_pending) next_[t].acc = Accumulator{};
    next_[t].clear_pending = wires.redirect[t].valid && wires.redirect[t].kind == kRedirStart;
  }

  // Write the head update in a write slot
  if (wires.grant.write_valid) {
    const uint8_t tid = wires.grant.write_tid & 1;
    ThreadState& thread = next_[tid];
    const UpdateEntry update = thread.queue[0];
    if (update.btb.way_mask != 0) btb.Write(update.btb);
    if (update.bim.we) bim.Write(update.bim);
    for (int i = 1; i < thread.queue_count; ++i) thread.queue[i - 1] = thread.queue[i];
    --thread.queue_count;
    wires.Count(tid, kCntWriteStolen);

    Event event;
    event.kind = EventKind::kTrainingWrite;
    event.tid = tid;
    event.btb_set = update.btb.set;
    event.way_mask = update.btb.way_mask;
    event.bim_we = update.bim.we;
    event.bim_idx = update.bim.idx;
    wires.Log(event);
  }
}

void Train::Commit() {
  threads_ = next_;
  alloc_pointer_ = alloc_pointer_next_;
  if (clear_all_pending_) {
    for (ThreadState& thread : threads_) {
      thread.acc = Accumulator{};
      thread.queue_count = 0;
      thread.filter_count = 0;
    }
  }
  clear_all_pending_ = false;
}

}  // namespace chj
