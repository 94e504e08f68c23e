// Chojnice-BPU model correspondence unit
#include "chj_units.h"

namespace chj {

namespace {

using InstanceList = std::array<PotInstance, kPotInstances>;

// Drop the instances that a predicate selects, moving the younger ones up
template <typename Predicate>
void DropInstances(PotEntry& entry, Predicate drops) {
  InstanceList kept{};
  int count = 0;
  for (const PotInstance& instance : entry.inst) {
    if (instance.valid && !drops(instance.fsn)) kept[count++] = instance;
  }
  entry.inst = kept;
}

}  // namespace

void Correspondence::Reset() {
  pot_.fill(PotEntry{});
  pot_next_ = pot_;
  pointer_ = 0;
  pointer_next_ = 0;
  thread_pointer_.fill(0);
  thread_pointer_next_.fill(0);
  pot_clear_.fill(false);
  pot_alloc_.fill(false);
  pbt_clear_.fill(false);
  pbt_reset_.fill(false);
  pbt_.fill(PbtEntry{});
  pbt_next_ = pbt_;
  waiting_.fill(false);
  wait_mask_.fill(0);
  wait_end_.fill(0);
  nowait_.fill(false);
  limit_mark_.fill(false);
  limit_mark_next_ = limit_mark_;
  waiting_next_ = waiting_;
  wait_mask_next_ = wait_mask_;
  wait_end_next_ = wait_end_;
  nowait_next_ = nowait_;
}

int Correspondence::FindPot(uint64_t opc, const Context& ctx) const {
  for (int i = 0; i < kPotEntries; ++i) {
    if (pot_[i].valid && pot_[i].opc == opc && pot_[i].ctx == ctx) return i;
  }
  return -1;
}

void Correspondence::Begin(CycleWires& wires, const PredPipe& pipe, const Ftq& ftq,
                           const PrecomputeEngine& pce, const PceCtrl& ctrl) const {
  PceWires& out = *wires.pce;
  out.waiting = waiting_;
  out.nowait = nowait_;
  out.limit_mark = limit_mark_;
  out.s2 = PceS2Check{};

  // Find the jalr that ends the s2 block
  const PredPipe::Stage& stage = pipe.s2();
  if (!stage.valid) return;
  Meta meta;
  Ckpt ckpt;
  const BlockPred pred = PredPipe::FinalPrediction(stage, 0, RasPred{}, &meta, &ckpt);
  if (!IsIndirectJump(pred.end_type)) return;
  out.s2.applies = true;

  // Look up the PBT entry of the jalr
  const uint8_t tid = stage.tid & 1;
  const Context& ctx = stage.ctx;
  const uint16_t fsn = ftq.thread(tid).tail;
  const uint8_t start_slot = PcSlot(stage.pc);
  const uint8_t end_slot = pred.end_slot;
  const uint16_t hash = DepHash(WindowPc(PcWindow(stage.pc), end_slot));
  const int index = PbtIndex(hash, tid, wires.mode);
  const PbtEntry& entry = pbt_[index];
  const bool hit = entry.valid && entry.tag == PbtTag(hash) && entry.ctx == ctx;
  PceMeta& result = out.s2.meta;
  result.end_slot = end_slot;
  if (!hit) {
    result.miss_cause = stage.limit_mark ? kMissWaitLimit : kMissNoEntry;
    return;
  }

  // Build the instance list of a result, with this block's own push for O before the jalr
  const auto list = [&](const PbtResult& result, InstanceList* instances) {
    if (!result.valid) return false;
    const int pot = FindPot(result.opc, ctx);
    if (pot < 0) return false;
    const uint8_t slot = PcSlot(result.opc);
    if (PcWindow(result.opc) == PcWindow(stage.pc) && slot >= start_slot && slot <= end_slot) {
      (*instances)[0].valid = true;
      (*instances)[0].fsn = fsn;
      for (int i = 1; i < kPotInstances; ++i) (*instances)[i] = pot_[pot].inst[i - 1];
    } else {
      *instances = pot_[pot].inst;
    }
    return true;
  };
  InstanceList simple_list{};
  InstanceList lookahead_list{};
  const bool simple_known = list(entry.simple, &simple_list);
  const bool lookahead_known = list(entry.lookahead, &lookahead_list);
  const bool simple_usable = simple_known && simple_list[0].valid &&
                             simple_list[0].fsn == entry.simple.ofsn;
  const bool lookahead_usable = ctrl.lookahead_en && lookahead_known && lookahead_list[1].valid &&
                                lookahead_list[1].fsn == entry.lookahead.ofsn;
  const bool confident = entry.conf >= ctrl.conf_threshold;

  // Pick the result, the simple one first
  if (simple_usable || lookahead_usable) {
    result.usable = true;
    result.used = ctrl.pce_en && confident;
    result.lookahead = !simple_usable;
    result.pbt_idx = static_cast<uint8_t>(index);
    result.target = simple_usable ? entry.simple.target : entry.lookahead.target;
  }

  // Record the cause that a misprediction of this jalr would be counted under
  if (result.used) {
    result.miss_cause = kMissWrong;
  } else if (result.usable) {
    result.miss_cause = kMissLowConf;
  } else if (stage.limit_mark) {
    result.miss_cause = kMissWaitLimit;
  } else if (!entry.simple.valid && (!entry.lookahead.valid || !ctrl.lookahead_en)) {
    result.miss_cause = kMissNoResult;
  } else {
    result.miss_cause = kMissFsn;
  }

  // Wait for a chain of the latest instances when nothing is used
  if (result.used || !ctrl.pce_en || ctrl.wait_limit == 0 || !confident) return;
  for (int i = 0; i < kChains; ++i) {
    const PrecomputeEngine::Chain& chain = pce.chain(i);
    if (!chain.Valid() || chain.aborted || chain.tid != tid || chain.ctx != ctx) continue;
    const bool simple_match = !chain.lookahead && simple_known && simple_list[0].valid &&
                              chain.opc == entry.simple.opc && chain.ofsn == simple_list[0].fsn;
    const bool lookahead_match = chain.lookahead && ctrl.lookahead_en && lookahead_known &&
                                 lookahead_list[1].valid && chain.opc == entry.lookahead.opc &&
                                 chain.ofsn == lookahead_list[1].fsn;
    if (simple_match || lookahead_match) {
      out.s2.wait_mask = static_cast<uint8_t>(out.s2.wait_mask | (1u << i));
    }
  }
  out.s2.wait = out.s2.wait_mask != 0;
}

void Correspondence::Evaluate(CycleWires& wires, const Ftq& ftq, const PceCtrl& ctrl,
                              bool walk_clear) {
  pot_next_ = pot_;
  pbt_next_ = pbt_;
  pointer_next_ = pointer_;
  thread_pointer_next_ = thread_pointer_;
  pot_alloc_.fill(false);
  pbt_reset_.fill(false);
  pot_clear_.fill(false);
  pbt_clear_.fill(false);
  waiting_next_ = waiting_;
  wait_mask_next_ = wait_mask_;
  wait_end_next_ = wait_end_;
  nowait_next_ = nowait_;
  limit_mark_next_ = limit_mark_;
  const PceWires& pce = *wires.pce;
  const FtqWrite& write = wires.ftq_write;

  // Count the blocks written with a usable or used result
  if (write.valid && write.meta.pce.usable) wires.Count(write.tid, kCntPceUsable);
  if (write.valid && write.meta.pce.used) wires.Count(write.tid, kCntPceUsed);

  // Update the PBT confidence from the training stage, lane 0 first
  for (int lane = 0; lane < kRetireLanes; ++lane) {
    const TrainRecord& record = ftq.train_out()[lane];
    if (!record.valid || !pce.trains[lane] || !IsIndirectJump(record.rec.type)) continue;
    const Meta& meta = record.meta;
    const uint8_t tid = record.rec.tid & 1;
    const bool correct = (record.rec.target & kPcMask) == meta.pce.target;
    if (meta.pce.used && correct) wires.Count(tid, kCntPceCorrect);
    if (!meta.pce.usable) continue;
    const uint16_t hash = DepHash(WindowPc(PcWindow(meta.start_pc), record.rec.slot));
    const int index = PbtIndex(hash, tid, wires.mode);
    if (index != meta.pce.pbt_idx) continue;
    const PbtEntry& start = pbt_[index];
    if (!start.valid || start.tag != PbtTag(hash) || start.ctx != meta.ctx) continue;
    PbtEntry& entry = pbt_next_[index];
    if (correct && entry.conf < kConfMax) ++entry.conf;
    if (!correct && entry.conf > 0) --entry.conf;
  }

  // Invalidate the results and instances that a redirect squashes
  for (int t = 0; t < kThreads; ++t) {
    const Redirect& redirect = wires.redirect[t];
    if (!redirect.valid) continue;
    const uint16_t head = ftq.thread(t).head;
    const uint16_t tail = ftq.thread(t).tail;
    for (PbtEntry& entry : pbt_next_) {
      if (!entry.valid || entry.ctx.tid != t) continue;
      for (PbtResult* result : {&entry.simple, &entry.lookahead}) {
        if (result->valid &&
            RedirectDrops(redirect, result->ofsn, PcSlot(result->opc), head, tail, false)) {
          result->valid = false;
        }
      }
    }
    if (redirect.kind == kRedirReplay) continue;
    for (PotEntry& entry : pot_next_) {
      if (!entry.valid || entry.ctx.tid != t) continue;
      const uint8_t slot = PcSlot(entry.opc);
      DropInstances(entry, [&](uint16_t fsn) {
        return RedirectDrops(redirect, fsn, slot, head, tail, false);
      });
    }
  }

  // Scrub the next quarter of the FSN range of every thread whose tail ends a quarter
  for (int t = 0; t < kThreads; ++t) {
    const int quarter = ScrubQuarter(ftq.thread(t).tail);
    if (quarter < 0) continue;
    const auto scrubbed = [quarter](uint16_t fsn) { return ((fsn >> 14) & 3) == quarter; };
    for (PbtEntry& entry : pbt_next_) {
      if (!entry.valid || entry.ctx.tid != t) continue;
      if (entry.simple.valid && scrubbed(entry.simple.ofsn)) entry.simple.valid = false;
      if (entry.lookahead.valid && scrubbed(entry.lookahead.ofsn)) entry.lookahead.valid = false;
    }
    for (PotEntry& entry : pot_next_) {
      if (entry.valid && entry.ctx.tid == t) DropInstances(entry, scrubbed);
    }
  }

  // Push the written block into every POT entry whose O lies in it
  if (write.valid) {
    const uint8_t start_slot = PcSlot(write.start_pc);
    for (int i = 0; i < kPotEntries; ++i) {
      const PotEntry& start = pot_[i];
      if (!start.valid || start.ctx != write.meta.ctx) continue;
      const uint8_t slot = PcSlot(start.opc);
      if (PcWindow(start.opc) != PcWindow(write.start_pc) || slot < start_slot ||
          slot > write.pred.end_slot) {
        continue;
      }
      PotEntry& entry = pot_next_[i];
      for (int k = kPotInstances - 1; k > 0; --k) entry.inst[k] = entry.inst[k - 1];
      entry.inst[0].valid = true;
      entry.inst[0].fsn = write.fsn;
    }
  }

  // Write the completed result, then allocate its POT entry
  const PceComplete& complete = pce.complete;
  if (complete.valid) {
    const int index = PbtIndex(complete.jalr_hash, complete.ctx.tid, wires.mode);
    const uint8_t tag = PbtTag(complete.jalr_hash);
    const PbtEntry& start = pbt_[index];
    PbtEntry& entry = pbt_next_[index];
    if (!start.valid || start.tag != tag || start.ctx != complete.ctx) {
      pbt_reset_[index] = true;
      entry = PbtEntry{};
      entry.valid = true;
      entry.tag = tag;
      entry.ctx = complete.ctx;
    }
    (complete.lookahead ? entry.lookahead : entry.simple) = complete.result;

    if (FindPot(complete.result.opc, complete.ctx) < 0) {
      // Allocate in the thread's half in partitioned mode
      const bool part = wires.mode == kModePart;
      const uint8_t tid = complete.ctx.tid & 1;
      const int base = part ? tid * (kPotEntries / 2) : 0;
      const int size = part ? kPotEntries / 2 : kPotEntries;
      int victim = -1;
      for (int i = base; i < base + size && victim < 0; ++i) {
        if (!pot_[i].valid) victim = i;
      }
      if (victim < 0 && part) {
        victim = base + thread_pointer_[tid];
        thread_pointer_next_[tid] = static_cast<uint8_t>((thread_pointer_[tid] + 1) % size);
      } else if (victim < 0) {
        victim = pointer_;
        pointer_next_ = static_cast<uint8_t>((pointer_ + 1) % kPotEntries);
      }
      pot_alloc_[victim] = true;
      PotEntry& allocated = pot_next_[victim];
      allocated = PotEntry{};
      allocated.valid = true;
      allocated.opc = complete.result.opc;
      allocated.ctx = complete.ctx;
    }
  }

  // End a wait, clear the no-wait and wait-limit marks, set the wait-limit mark of a wait that
  // ends at its limit alone, then start a wait
  for (int t = 0; t < kThreads; ++t) {
    const Redirect& redirect = wires.redirect[t];
    const bool sets_pc = redirect.valid && redirect.kind != kRedirReplay;
    const bool empty = wait_mask_[t] == 0;
    const bool chain_done = (pce.chain_end & wait_mask_[t]) != 0;
    const bool at_limit = wires.cycle == wait_end_[t];
    const bool granted = wires.grant.pred_valid && wires.grant.pred_tid == t;
    if (granted || sets_pc) {
      nowait_next_[t] = false;
      limit_mark_next_[t] = false;
    }
    if (waiting_[t] && (empty || chain_done || at_limit || sets_pc)) {
      waiting_next_[t] = false;
      if (at_limit && !empty && !chain_done && !sets_pc) limit_mark_next_[t] = true;
    }
  }
  if (pce.wait_squash) {
    const uint8_t tid = pce.wait_tid & 1;
    waiting_next_[tid] = true;

    // Leave out the chains that end in the squash cycle. An empty mask ends the wait after c+1.
    wait_mask_next_[tid] = static_cast<uint8_t>(pce.s2.wait_mask & ~pce.chain_end);
    wait_end_next_[tid] = wires.cycle + ctrl.wait_limit;
    nowait_next_[tid] = true;
    wires.Count(tid, kCntPceWait);
  }

  // Clear the tables and pointers in the first cycle of a clean walk
  if (walk_clear) {
    pot_next_.fill(PotEntry{});
    pbt_next_.fill(PbtEntry{});
    pointer_next_ = 0;
    thread_pointer_next_.fill(0);
  }

  // Find the entries that a selective walk removes, on the state at the start of the cycle
  for (const FlopClear& clear : wires.flop_clear) {
    if (!clear.valid) continue;
    for (int i = 0; i < kPotEntries; ++i) {
      if (SelMatch(clear.sel, pot_[i].valid, pot_[i].ctx)) pot_clear_[i] = true;
    }
    for (int i = 0; i < kPbtEntries; ++i) {
      if (SelMatch(clear.sel, pbt_[i].valid, pbt_[i].ctx)) pbt_clear_[i] = true;
    }
  }
}

void Correspondence::Commit() {
  pot_ = pot_next_;
  pointer_ = pointer_next_;
  thread_pointer_ = thread_pointer_next_;
  pbt_ = pbt_next_;

  // Keep a removed entry out unless this cycle allocated or reset it anew
  for (int i = 0; i < kPotEntries; ++i) {
    if (pot_clear_[i] && !pot_alloc_[i]) pot_[i].valid = false;
  }
  for (int i = 0; i < kPbtEntries; ++i) {
    if (pbt_clear_[i] && !pbt_reset_[i]) pbt_[i].valid = false;
  }
  pot_clear_.fill(false);
  pbt_clear_.fill(false);
  waiting_ = waiting_next_;
  limit_mark_ = limit_mark_next_;
  wait_mask_ = wait_mask_next_;
  wait_end_ = wait_end_next_;
  nowait_ = nowait_next_;
}

}  // namespace chj
