// Chojnice-BPU model retire training
#include "chj_units.h"

namespace chj {

void Train::Reset() {
  threads_.fill(ThreadState{});
  next_ = threads_;
  alloc_pointer_.fill(0);
  alloc_pointer_next_.fill(0);
  thread_clear_.fill(false);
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

void Train::FilterPush(ThreadState& thread, uint64_t pc, const Context& ctx, uint16_t set,
                       uint8_t way) {
  if (thread.filter_count == kAllocFilterDepth) {
    for (int i = 1; i < kAllocFilterDepth; ++i) thread.filter[i - 1] = thread.filter[i];
    --thread.filter_count;
  }
  thread.filter[thread.filter_count].pc = pc;
  thread.filter[thread.filter_count].ctx = ctx;
  thread.filter[thread.filter_count].set = set;
  thread.filter[thread.filter_count].way = way;
  ++thread.filter_count;
}

// Search both threads' filters as the earlier records of this cycle leave them
bool Train::FilterNames(uint16_t set, int way) const {
  for (const ThreadState& thread : next_) {
    for (int i = 0; i < thread.filter_count; ++i) {
      if (thread.filter[i].set == set && thread.filter[i].way == way) return true;
    }
  }
  return false;
}

namespace {

// Provider update, use-alternate step and allocation request of one retired conditional
void TrainTage(Train::Accumulator& acc, TageTagged& tage, const Meta& meta, int slot, bool outcome) {
  const TageSlotMeta& recorded = meta.tage.slot[slot];
  if (recorded.provider_valid) {
    const int table = recorded.provider % kTageTables;
    uint8_t ctr = recorded.provider_ctr;
    uint8_t u = recorded.provider_u;
    const bool provider_dir = ((ctr >> 2) & 1) != 0;
    if (outcome && ctr < 7) ++ctr;
    if (!outcome && ctr > 0) --ctr;
    if (provider_dir != recorded.alt_dir) {
      if (provider_dir == outcome && u < 3) ++u;
      if (provider_dir != outcome && u > 0) --u;
    }
    if (ctr != recorded.provider_ctr || u != recorded.provider_u) {
      TageEntry& entry = acc.tage.data[slot][table];
      acc.tage.we[slot][table] = true;
      entry.valid = true;
      entry.tag = meta.tage.tag[table];
      entry.ctx = meta.ctx;
      entry.ctr = ctr;
      entry.u = u;
    }
    const bool weak = (recorded.provider_ctr == 3 || recorded.provider_ctr == 4) &&
                      recorded.provider_u == 0;
    if (weak && provider_dir != recorded.alt_dir) tage.StepUseAlt(meta.ctx, recorded.alt_dir == outcome);
  }
  if (meta.cond_dir[slot] != outcome &&
      (!recorded.provider_valid || recorded.provider != kTageTables - 1)) {
    TageAlloc& alloc = acc.tage_alloc[slot];
    alloc.valid = true;
    alloc.first = recorded.provider_valid ? static_cast<uint8_t>(recorded.provider + 1) : 0;
    alloc.outcome = outcome;
  }
}

// Provider update and allocation request of a retired indirect jump
void TrainIttage(Train::Accumulator& acc, const TrainRecord& record) {
  const Meta& meta = record.meta;
  const IttageMeta& recorded = meta.ittage;
  // Grade ITTAGE on its own prediction: a block that used a pre-computation counts as correct only
  // when ITTAGE agreed with the used target and the block was not redirected at the jump
  const bool redirected_here = record.redirected && record.redirect_slot == record.rec.slot;
  const bool mispredicted = meta.pce.used ? (!meta.pce.ittage_agree || redirected_here) : redirected_here;
  acc.ittage.target = record.rec.target & kPcMask;
  if (recorded.provider_valid) {
    const int table = recorded.provider % kIttageTables;
    uint8_t conf = recorded.provider_conf;
    bool u = recorded.provider_u;
    if (!mispredicted) {
      if (conf < 3) ++conf;
      u = true;
    } else if (conf == 0) {
      acc.ittage.target_we[table] = true;
      u = false;
    } else {
      --conf;
      u = false;
    }
    if (conf != recorded.provider_conf || u != recorded.provider_u) {
      IttageCtrl& ctrl = acc.ittage.ctrl[table];
      acc.ittage.ctrl_we[table] = true;
      ctrl.valid = true;
      ctrl.tag = meta.ittage.tag[table];
      ctrl.ctx = meta.ctx;
      ctrl.conf = conf;
      ctrl.u = u;
    }
  }
  if (mispredicted && (!recorded.provider_valid || recorded.provider != kIttageTables - 1)) {
    acc.ittage_alloc.valid = true;
    acc.ittage_alloc.first =
        recorded.provider_valid ? static_cast<uint8_t>(recorded.provider + 1) : 0;
    acc.ittage_alloc.target = record.rec.target & kPcMask;
  }
}

// Indirect-miss cause of a mispredicted jalr or indirect call
Counter IndMissEvent(const TrainRecord& record) {
  const PceMeta& pce = record.meta.pce;
  if (record.rec.type == kBrJalr) return kCntIndMissJump;
  if (pce.miss_cause == kMissNone || pce.end_slot != record.rec.slot) return kCntIndMissUnpredicted;
  switch (pce.miss_cause) {
    case kMissWrong:
      return kCntIndMissWrong;
    case kMissLowConf:
      return kCntIndMissLowConf;
    case kMissWaitLimit:
      return kCntIndMissWaitLimit;
    case kMissNoEntry:
      return kCntIndMissNoEntry;
    case kMissNoResult:
      return kCntIndMissNoResult;
    default:
      return kCntIndMissFsn;
  }
}

}  // namespace

void Train::Accumulate(CycleWires& wires, uint8_t tid, const TrainRecord& record,
                       TageTagged& tage) {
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
    acc.tage.idx = meta.tage.idx;
    acc.ittage.idx = meta.ittage.idx;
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
        TrainTage(acc, tage, meta, i, rec.taken);
      }
    }

    // Train ITTAGE on every block-end jalr or indirect call
    if (IsIndirectJump(rec.type) && rec.block_end) {
      TrainIttage(acc, record);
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
        // Skip ways that an allocation still in flight has taken in this set
        int victim = -1;
        for (int w = 0; w < kBtbWays; ++w) {
          if (!meta.btb[w].valid && ((acc.way_mask >> w) & 1) == 0 && !FilterNames(acc.set, w)) {
            victim = w;
            break;
          }
        }
        if (victim < 0) {
          uint8_t& pointer = alloc_pointer_next_[wires.mode == kModePart ? tid : kThreads];
          victim = pointer;
          pointer = static_cast<uint8_t>((pointer + 1) % kBtbWays);
        }
        acc.way_mask = static_cast<uint8_t>(acc.way_mask | (1u << victim));
        acc.data[victim] = fresh;
        FilterPush(thread, pc, meta.ctx, acc.set, static_cast<uint8_t>(victim));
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
  update.ctx = meta.ctx;
  update.tage = acc.tage;
  update.tage_alloc = acc.tage_alloc;
  update.tage_tag = meta.tage.tag;
  update.ittage = acc.ittage;
  update.ittage_alloc = acc.ittage_alloc;
  update.ittage_tag = meta.ittage.tag;
  acc = Accumulator{};
  if (update.btb.way_mask == 0 && !update.bim.we && !update.tage.Any() && !update.ittage.Any() &&
      !update.TwoCycle()) {
    return;
  }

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

void Train::WriteHead(CycleWires& wires, uint8_t tid, Btb& btb, Bimodal& bim, TageTagged& tage,
                      Ittage& ittage) {
  ThreadState& thread = next_[tid];
  const UpdateEntry update = thread.queue[0];
  wires.Count(tid, kCntWriteStolen);

  // Read the allocation candidates in the first cycle of a two-cycle slot
  if (wires.grant.write_first) {
    AllocRead& read = thread.alloc_read;
    for (int i = 0; i < kBranchSlots; ++i) {
      if (!update.tage_alloc[i].valid) continue;
      for (int j = update.tage_alloc[i].first; j < kTageTables; ++j) {
        read.tage[i][j] = tage.entry(j, i, update.tage.idx[j]);
      }
    }
    if (update.ittage_alloc.valid) {
      for (int j = update.ittage_alloc.first; j < kIttageTables; ++j) {
        read.ittage[j] = ittage.ctrl(j, update.ittage.idx[j]);
      }
    }
    return;
  }

  // Allocate the shortest candidate with u = 0, or age every candidate
  TageWrite tage_write = update.tage;
  IttageWrite ittage_write = update.ittage;
  const AllocRead& read = threads_[tid].alloc_read;
  for (int i = 0; i < kBranchSlots; ++i) {
    const TageAlloc& alloc = update.tage_alloc[i];
    if (!alloc.valid) continue;
    int chosen = -1;
    for (int j = alloc.first; j < kTageTables && chosen < 0; ++j) {
      if (read.tage[i][j].u == 0) chosen = j;
    }
    if (chosen >= 0) {
      TageEntry& entry = tage_write.data[i][chosen];
      tage_write.we[i][chosen] = true;
      entry.valid = true;
      entry.tag = update.tage_tag[chosen];
      entry.ctx = update.ctx;
      entry.ctr = alloc.outcome ? 4 : 3;
      entry.u = 0;
      continue;
    }
    for (int j = alloc.first; j < kTageTables; ++j) {
      tage_write.we[i][j] = true;
      tage_write.data[i][j] = read.tage[i][j];
      tage_write.data[i][j].u = static_cast<uint8_t>(read.tage[i][j].u - 1);
    }
  }
  if (update.ittage_alloc.valid) {
    int chosen = -1;
    for (int j = update.ittage_alloc.first; j < kIttageTables && chosen < 0; ++j) {
      if (!read.ittage[j].u) chosen = j;
    }
    if (chosen >= 0) {
      IttageCtrl& ctrl = ittage_write.ctrl[chosen];
      ittage_write.ctrl_we[chosen] = true;
      ittage_write.target_we[chosen] = true;
      ctrl.valid = true;
      ctrl.tag = update.ittage_tag[chosen];
      ctrl.ctx = update.ctx;
      ctrl.conf = 0;
      ctrl.u = false;
      ittage_write.target = update.ittage_alloc.target;
    } else {
      for (int j = update.ittage_alloc.first; j < kIttageTables; ++j) {
        ittage_write.ctrl_we[j] = true;
        ittage_write.ctrl[j] = read.ittage[j];
        ittage_write.ctrl[j].u = false;
      }
    }
  }

  // Write every table of the entry and pop it
  if (update.btb.way_mask != 0) btb.Write(update.btb);
  if (update.bim.we) bim.Write(update.bim);
  if (tage_write.Any()) tage.Write(tage_write);
  if (ittage_write.Any()) ittage.Write(ittage_write);
  for (int i = 1; i < thread.queue_count; ++i) thread.queue[i - 1] = thread.queue[i];
  --thread.queue_count;

  Event event;
  event.kind = EventKind::kTrainingWrite;
  event.tid = tid;
  event.btb_set = update.btb.set;
  event.way_mask = update.btb.way_mask;
  event.bim_we = update.bim.we;
  event.bim_idx = update.bim.idx;
  wires.Log(event);
}

void Train::Evaluate(CycleWires& wires, const Ftq& ftq, const IsoCtrl& iso, Btb& btb,
                     Bimodal& bim, TageTagged& tage, Ittage& ittage) {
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
    if (wires.walk_active || wires.hold[tid]) {
      event.reason = DropReason::kWalk;
      wires.Log(event);
      continue;
    }
    if (record.meta.epoch != iso.epoch(tid)) {
      event.reason = DropReason::kEpoch;
      wires.Log(event);
      continue;
    }
    if (wires.pce != nullptr) wires.pce->trains[lane] = true;

    // Count retired branches and mispredictions
    const uint8_t type = record.rec.type;
    const bool mispredicted = record.redirected && record.redirect_slot == record.rec.slot;
    if (type == kBrCond) {
      wires.Count(tid, kCntRetiredCond);
      if (mispredicted) wires.Count(tid, kCntCondMispredict);
    } else if (IsIndirectJump(type)) {
      wires.Count(tid, kCntRetiredInd);
      if (mispredicted) {
        wires.Count(tid, kCntIndMispredict);
        wires.Count(tid, IndMissEvent(record));
      }
    } else if (type == kBrRet) {
      wires.Count(tid, kCntRetiredRet);
      if (mispredicted) wires.Count(tid, kCntRetMispredict);
    }

    Accumulate(wires, tid, record, tage);
  }

  // Drop the accumulator of a thread restarted in the previous cycle
  for (int t = 0; t < kThreads; ++t) {
    if (threads_[t].clear_pending) next_[t].acc = Accumulator{};
    next_[t].clear_pending = wires.redirect[t].valid && wires.redirect[t].kind == kRedirStart;
  }

  // Write the head update in a write slot
  if (wires.grant.write_valid) WriteHead(wires, wires.grant.write_tid & 1, btb, bim, tage, ittage);

  // Clear a walked thread's queue, accumulator and filter at the end of a+2
  for (int t = 0; t < kThreads; ++t) thread_clear_[t] = wires.queue_clear[t];
}

void Train::Commit() {
  threads_ = next_;
  alloc_pointer_ = alloc_pointer_next_;
  for (int t = 0; t < kThreads; ++t) {
    if (!clear_all_pending_ && !thread_clear_[t]) continue;
    ThreadState& thread = threads_[t];
    thread.acc = Accumulator{};
    thread.queue_count = 0;
    thread.filter_count = 0;
  }
  if (clear_all_pending_) alloc_pointer_.fill(0);
  thread_clear_.fill(false);
  clear_all_pending_ = false;
}

}  // namespace chj
