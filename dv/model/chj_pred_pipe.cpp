// Chojnice-BPU model prediction pipeline
#include "chj_units.h"

namespace chj {

void PredPipe::Reset() {
  threads_.fill(ThreadState{});
  threads_next_ = threads_;
  s1_ = Stage{};
  s2_ = Stage{};
  s1_next_ = Stage{};
  s2_next_ = Stage{};
}

int PredPipe::Inflight(int tid) const {
  int count = 0;
  if (s1_.valid && s1_.tid == tid) ++count;
  if (s2_.valid && s2_.tid == tid) ++count;
  return count;
}

BlockPred PredPipe::FinalPrediction(const Stage& stage, uint8_t epoch, const RasPred& ras_pred,
                                    Meta* meta, Ckpt* ckpt) {
  const uint64_t pc = stage.pc;
  BlockPred pred = FallThrough(pc);

  // Record the metadata for training
  meta->epoch = epoch;
  meta->ctx = stage.ctx;
  meta->start_pc = pc;
  meta->btb = stage.btb.ways;
  meta->bim_idx = stage.bim_idx;
  meta->bim_row = stage.bim_row;
  meta->cond_valid = {};
  meta->cond_slot = {};
  meta->cond_dir = {};
  meta->tage = stage.tage.meta;
  meta->ittage = stage.ittage.meta;
  int conditionals = 0;
  for (const BtbHit& hit : stage.btb.hits) {
    if (!hit.valid || hit.type != kBrCond || conditionals == kBranchSlots) continue;
    meta->cond_valid[conditionals] = true;
    meta->cond_slot[conditionals] = hit.slot;
    meta->cond_dir[conditionals] = stage.tage.dir[conditionals];
    ++conditionals;
  }

  // Record the checkpoint before the block, conditionals filled in after the walk
  *ckpt = Ckpt{};
  ckpt->window = PcWindow(pc);
  ckpt->hist = stage.hist;
  const auto finish = [&](const BlockPred& result) {
    ckpt->cond_cnt = result.hist_cnt;
    for (int i = 0; i < result.hist_cnt && i < kBranchSlots; ++i) {
      ckpt->cond_slot[i] = meta->cond_slot[i];
      ckpt->cond_dir[i] = meta->cond_dir[i];
    }
    return result;
  };

  // Walk the sorted hits to the block end
  int seen = 0;
  for (const BtbHit& hit : stage.btb.hits) {
    if (!hit.valid) break;
    if (IsUnconditional(hit.type)) {
      pred.end_slot = hit.slot;
      pred.end_rvc = hit.rvc;
      pred.end_type = hit.type;
      pred.taken = true;
      pred.next_pc = hit.target & kPcMask;
      if (hit.type == kBrRet && ras_pred.valid) pred.next_pc = ras_pred.pc & kPcMask;
      if (IsIndirectJump(hit.type) && stage.ittage.meta.provider_valid) {
        pred.next_pc = stage.ittage.target & kPcMask;
      }
      return finish(pred);
    }
    if (hit.type != kBrCond) continue;
    const bool taken = stage.tage.dir[seen];
    pred.hist_dir = static_cast<uint8_t>(pred.hist_dir | (taken ? (1u << seen) : 0u));
    pred.hist_cnt = static_cast<uint8_t>(seen + 1);
    if (taken || seen == 1) {
      pred.end_slot = hit.slot;
      pred.end_rvc = hit.rvc;
      pred.end_type = hit.type;
      pred.taken = taken;
      pred.next_pc = taken ? (hit.target & kPcMask)
                           : ReturnAddress(PcWindow(pc), hit.slot, hit.rvc);
      return finish(pred);
    }
    ++seen;
  }
  return finish(pred);
}

void PredPipe::Evaluate(CycleWires& wires, L0Btb& l0, const Btb& btb, const Bimodal& bim,
                        const TageTagged& tage, const Ittage& ittage, const History& history,
                        const ReturnStack& ras, const Ftq& ftq, const IsoCtrl& iso) {
  threads_next_ = threads_;
  s1_next_ = Stage{};
  s2_next_ = Stage{};
  std::array<uint64_t, kThreads> override_pc{};

  // Squash an s2 block that waits for a chain, as an override without a write
  const PceS2Check& pce_s2 = wires.pce->s2;
  const bool s2_waits = s2_.valid && !wires.Squashes(s2_.tid) && pce_s2.wait && !s2_.nowait;
  if (s2_waits) {
    wires.pce->wait_squash = true;
    wires.pce->wait_tid = s2_.tid;
    wires.overridden[s2_.tid] = true;
    override_pc[s2_.tid] = s2_.pc;
    wires.hist_override.valid = true;
    wires.hist_override.tid = s2_.tid;
    wires.hist_override.ckpt = s2_.hist;
    wires.hist_override.pred = BlockPred{};
  }

  // Resolve the s2 block and write it into the FTQ
  if (s2_.valid && !wires.Squashes(s2_.tid) && !s2_waits) {
    const uint8_t tid = s2_.tid;
    FtqWrite& write = wires.ftq_write;
    write.valid = true;
    write.tid = tid;
    write.fsn = ftq.thread(tid).tail;
    write.start_pc = s2_.pc;
    const RasPred ras_pred = ReturnStack::Predict(ras.thread(tid), s2_.ctx);
    write.pred = FinalPrediction(s2_, iso.epoch(tid), ras_pred, &write.meta, &write.ckpt);
    if (pce_s2.applies) {
      write.meta.pce = pce_s2.meta;
      if (pce_s2.meta.used) write.pred.next_pc = pce_s2.meta.target & kPcMask;
      // Record whether ITTAGE's own provider gave the used target, for its training
      write.meta.pce.ittage_agree = pce_s2.meta.used && s2_.ittage.meta.provider_valid &&
                                    (s2_.ittage.target & kPcMask) == (pce_s2.meta.target & kPcMask);
    }
    write.ckpt.ras = ras.thread(tid).ptr;
    wires.ras_s2.valid = true;
    wires.ras_s2.tid = tid;
    wires.ras_s2.ctx = s2_.ctx;
    wires.ras_s2.window = PcWindow(s2_.pc);
    wires.ras_s2.pred = write.pred;
    wires.Count(tid, kCntBlocks);
    if (s2_.l0_hit) wires.Count(tid, kCntL0Hits);

    Event event;
    event.kind = EventKind::kBlockPredicted;
    event.tid = tid;
    event.fsn = write.fsn;
    event.pc = s2_.pc;
    event.pred = write.pred;
    event.s0_pred = s2_.s0_pred;
    event.l0_hit = s2_.l0_hit;
    wires.Log(event);

    // Override when s2 disagrees with s0 in any field
    if (write.pred != s2_.s0_pred) {
      wires.overridden[tid] = true;
      override_pc[tid] = write.pred.next_pc;
      wires.hist_override.valid = true;
      wires.hist_override.tid = tid;
      wires.hist_override.ckpt = s2_.hist;
      wires.hist_override.pred = write.pred;
      wires.Count(tid, kCntOverrides);
      L0Write l0_write;
      l0_write.valid = true;
      l0_write.tid = tid;
      l0_write.mode = wires.mode;
      l0_write.hit = s2_.l0_hit;
      l0_write.idx = s2_.l0_idx;
      l0_write.pc = s2_.pc;
      l0_write.ctx = s2_.ctx;
      l0_write.pred = write.pred;
      l0.Write(l0_write);
      event.kind = EventKind::kOverride;
      wires.Log(event);
    }
  }

  // Move s1 to s2 after the BTB compare and sort
  if (s1_.valid && !wires.Squashes(s1_.tid) && !wires.overridden[s1_.tid]) {
    s2_next_ = s1_;
    s2_next_.btb = Btb::Respond(s1_.btb_row, s1_.pc, s1_.ctx);
    s2_next_.tage = TageTagged::Respond(s1_.tage_read, s1_.ctx, s1_.bim_row, tage.use_alt(s1_.ctx));
    s2_next_.ittage = Ittage::Respond(s1_.ittage_read, s1_.ctx);
  }

  // Look up the granted thread in s0 and read the SRAM tables
  if (wires.grant.pred_valid) {
    const uint8_t tid = wires.grant.pred_tid;
    const ThreadState& thread = threads_[tid];
    const L0Btb::Lookup lookup = l0.Find(thread.pc, thread.ctx, tid, wires.mode);
    const BlockPred pred = lookup.hit ? lookup.pred : FallThrough(thread.pc);
    if (!wires.Squashes(tid) && !wires.overridden[tid]) {
      Stage& stage = s1_next_;
      stage.valid = true;
      stage.tid = tid;
      stage.ctx = thread.ctx;
      stage.pc = thread.pc;
      stage.s0_pred = pred;
      stage.l0_hit = lookup.hit;
      stage.l0_idx = lookup.idx;
      stage.btb_row = btb.ReadSet(BtbSet(thread.pc, tid, wires.mode));
      stage.bim_idx = BimIndex(thread.pc, thread.ctx, wires.mode);
      stage.bim_row = bim.Read(stage.bim_idx);
      stage.hist = history.thread(tid).state;
      stage.tage_read = tage.Lookup(thread.pc, tid, wires.mode, stage.hist);
      stage.ittage_read = ittage.Lookup(thread.pc, tid, wires.mode, stage.hist.phr);
      stage.nowait = wires.pce->nowait[tid];
      stage.limit_mark = wires.pce->limit_mark[tid];
      threads_next_[tid].pc = pred.next_pc;
      wires.hist_s0.valid = true;
      wires.hist_s0.tid = tid;
      wires.hist_s0.pred = pred;
    }
  }

  // Apply overrides, then redirects, to the thread registers
  for (int t = 0; t < kThreads; ++t) {
    ThreadState& next = threads_next_[t];
    next.recovering = false;
    if (wires.overridden[t]) next.pc = override_pc[t];
    const Redirect& redirect = wires.redirect[t];
    if (!redirect.valid) continue;
    if (redirect.kind != kRedirReplay) {
      next.pc = redirect.new_pc;
      next.recovering = true;
    }
    if (redirect.kind == kRedirStart) next.started = true;
    if (redirect.source == kSourceExecute) next.ctx = redirect.ctx;
  }
}

void PredPipe::Commit() {
  threads_ = threads_next_;
  s1_ = s1_next_;
  s2_ = s2_next_;
}

}  // namespace chj
