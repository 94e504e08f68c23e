// Chojnice-BPU model isolation and mode control
#include "chj_units.h"

namespace chj {

namespace {

// Row of an array with the given depth for selective step j, or -1 when the step misses it
int WalkRow(uint16_t step, int rows, bool thread_top, uint8_t tid) {
  if (thread_top) {
    if (step >= rows / 2) return -1;
    return (step & (rows / 2 - 1)) | ((tid & 1) * (rows / 2));
  }
  return step < rows ? step : -1;
}

}  // namespace

void IsoCtrl::Reset() {
  state_ = State{};
  next_ = state_;
  requested_.fill(false);
}

bool IsoCtrl::flush_busy() const {
  if (state_.flush_all) return true;
  for (const Walker& walker : state_.walker) {
    if (walker.active && walker.command) return true;
  }
  return false;
}

void IsoCtrl::Begin(CycleWires& wires, const Ftq& ftq, const PredPipe& pipe, const Train& train) {
  next_ = state_;
  requested_.fill(false);
  wires.mode = state_.mode;
  wires.walk_active = state_.walk_active;
  wires.walk_clear = state_.walk_active && state_.walk_row == 0;
  wires.cycle_tid = static_cast<uint8_t>(wires.cycle & 1);

  // Drive the selective walk phases of each thread
  bool selective = false;
  for (int t = 0; t < kThreads; ++t) {
    const Walker& walker = state_.walker[t];
    wires.hold[t] = walker.active;
    wires.queue_clear[t] = walker.active && walker.age == 2;
    wires.flop_clear[t].valid = walker.active && walker.age == 3;
    wires.flop_clear[t].sel = walker.sel;
    wires.walk_request[t] = walker.active && walker.age >= 3 && !walker.in_flight.valid &&
                            walker.step < WalkSteps(state_.mode);
    wires.pred_enable[t] = !state_.quiesce && !state_.walk_active && !walker.active;
    selective = selective || walker.active;
    if (walker.active && walker.age < 3) next_.walker[t].age = static_cast<uint8_t>(walker.age + 1);

    // Take the new epoch at the end of a+2, once per walk however often it restarts
    if (wires.queue_clear[t] && !walker.epoch_stepped) {
      next_.epoch[t] = static_cast<uint8_t>(state_.epoch[t] + 1);
      next_.walker[t].epoch_stepped = true;
    }
  }

  // Start the clean walk once the quiesced block has drained
  bool records_pending = false;
  for (const TrainRecord& record : ftq.train_out()) records_pending = records_pending || record.valid;
  const bool pcl_idle = wires.pce == nullptr || wires.pce->pcl_idle;
  wires.walk_start = state_.quiesce && !state_.walk_active && ftq.Empty() && ftq.StagesEmpty() &&
                     pipe.Empty() && train.Idle() && !records_pending && pcl_idle && !selective;
  if (wires.walk_start) {
    next_.walk_active = true;
    next_.walk_for_mode = true;
    next_.walk_row = 0;
    for (uint8_t& epoch : next_.epoch) epoch = static_cast<uint8_t>(epoch + 1);
    Event event;
    event.kind = EventKind::kWalkStarted;
    event.mode = state_.target_mode;
    wires.Log(event);
  }
}

int IsoCtrl::MappedCid(int tid, uint16_t asid) const {
  for (int i = 0; i < kCidsPerThread; ++i) {
    if (state_.cid_valid[tid][i] && state_.cid_asid[tid][i] == asid) return i;
  }
  return -1;
}

uint8_t IsoCtrl::LookupCid(int tid, uint16_t asid) const {
  const int mapped = MappedCid(tid, asid);
  if (mapped >= 0) return static_cast<uint8_t>(mapped);
  for (int i = 0; i < kCidsPerThread; ++i) {
    if (!state_.cid_valid[tid][i]) return static_cast<uint8_t>(i);
  }
  return state_.victim[tid];
}

void IsoCtrl::AcceptAsid(CycleWires& wires, int tid, uint16_t asid) {
  if (MappedCid(tid, asid) >= 0) return;
  for (int i = 0; i < kCidsPerThread; ++i) {
    if (!state_.cid_valid[tid][i]) {
      next_.cid_valid[tid][i] = true;
      next_.cid_asid[tid][i] = asid;
      return;
    }
  }

  // Reuse the victim and walk its old entries. In the drain cycle and during the clean walk the
  // thread has nothing in flight and the clean walk clears every table, so no walk is needed.
  const uint8_t victim = state_.victim[tid];
  next_.cid_valid[tid][victim] = true;
  next_.cid_asid[tid][victim] = asid;
  next_.victim[tid] = static_cast<uint8_t>((victim + 1) % kCidsPerThread);
  if (wires.walk_start || state_.walk_active) return;
  FlushSel sel;
  sel.kind = kFlushThreadAsid;
  sel.tid = static_cast<uint8_t>(tid);
  sel.cid = victim;
  RequestWalk(wires, tid, sel, false);
}

void IsoCtrl::RequestMode(uint8_t mode) {
  next_.target_mode = mode;
  next_.pending = true;
  next_.quiesce = true;
}

IsoCtrl::FlushOutcome IsoCtrl::JudgeFlush(uint32_t value) const {
  const uint8_t kind = value & 7u;
  const uint8_t tid = (value >> 3) & 1u;
  const uint8_t priv = (value >> 4) & 3u;
  const uint16_t asid = static_cast<uint16_t>(value >> 16);
  if (kind == kFlushNone || kind > kFlushThreadAsid) return FlushOutcome::kRefused;
  if (state_.quiesce) return FlushOutcome::kRefused;
  if (kind == kFlushAll) return FlushOutcome::kClean;
  if (!state_.init_done) return FlushOutcome::kRefused;
  if (state_.mode == kModeSingle && tid == 1) return FlushOutcome::kRefused;
  if (state_.walker[tid].active) return FlushOutcome::kRefused;
  if (kind == kFlushThreadPriv && priv == 2) return FlushOutcome::kRefused;
  if (kind == kFlushThreadAsid && MappedCid(tid, asid) < 0) return FlushOutcome::kNothing;
  return FlushOutcome::kWalk;
}

void IsoCtrl::ApplyFlush(CycleWires& wires, uint32_t value) {
  const FlushOutcome outcome = JudgeFlush(value);
  if (outcome == FlushOutcome::kRefused) return;
  Event event;
  event.kind = EventKind::kFlushAccepted;
  event.tid = (value >> 3) & 1u;
  event.sel.kind = value & 7u;
  wires.Log(event);
  if (outcome == FlushOutcome::kClean) {
    next_.target_mode = state_.mode;
    next_.flush_all = true;
    next_.quiesce = true;
    return;
  }
  if (outcome == FlushOutcome::kNothing) return;

  // Request the walk of the ASID's context ID, leaving the map entry in place
  FlushSel sel;
  sel.kind = value & 7u;
  sel.tid = (value >> 3) & 1u;
  sel.priv = (value >> 4) & 3u;
  if (sel.kind == kFlushThreadAsid) {
    sel.cid = static_cast<uint8_t>(MappedCid(sel.tid, static_cast<uint16_t>(value >> 16)));
  }
  RequestWalk(wires, sel.tid, sel, true);
}

void IsoCtrl::RequestWalk(CycleWires& wires, int tid, const FlushSel& sel, bool command) {
  Walker& walker = next_.walker[tid];
  const bool restart = state_.walker[tid].active || requested_[tid];
  walker.active = true;
  walker.age = 1;
  walker.step = 0;
  walker.sel = sel;
  walker.command = command || (restart && walker.command);

  // Widen a restarted walk, or two requests of one cycle, to the whole thread
  if (restart) {
    walker.sel.kind = kFlushThread;
    walker.sel.priv = 0;
    walker.sel.cid = 0;
  }
  walker.in_flight.counts = false;
  requested_[tid] = true;

  Event event;
  event.kind = EventKind::kSelectiveWalkRequested;
  event.tid = static_cast<uint8_t>(tid);
  event.sel = walker.sel;
  event.mode = state_.mode;
  wires.Log(event);
}

void IsoCtrl::WriteStep(const Step& step, Btb& btb, Bimodal& bim, TageTagged& tage,
                        Ittage& ittage) {
  const bool part = step.mode == kModePart;
  const bool shared = step.mode == kModeShared;
  const uint8_t tid = step.sel.tid & 1;

  // Zero every BTB way whose entry matches
  const int btb_row = WalkRow(step.index, kBtbSets, part, tid);
  if (btb_row >= 0) {
    BtbWrite write;
    write.set = static_cast<uint16_t>(btb_row);
    const Btb::Row& row = btb.ReadSet(write.set);
    for (int w = 0; w < kBtbWays; ++w) {
      if (SelMatch(step.sel, row[w].valid, row[w].ctx)) write.way_mask |= 1u << w;
    }
    if (write.way_mask != 0) btb.Write(write);
  }

  // Zero the bimodal row, whose top index bit is the thread outside single-thread mode
  const int bim_row = WalkRow(step.index, kBimRows, part || shared, tid);
  if (bim_row >= 0) {
    const BimRow& row = bim.Read(static_cast<uint16_t>(bim_row));
    if (SelMatch(step.sel, row.valid, row.ctx)) {
      BimWrite write;
      write.we = true;
      write.idx = static_cast<uint16_t>(bim_row);
      bim.Write(write);
    }
  }

  // Zero each TAGE table and slot entry that matches
  const int tage_row = WalkRow(step.index, kTageRows, part, tid);
  if (tage_row >= 0) {
    TageWrite write;
    for (int j = 0; j < kTageTables; ++j) {
      write.idx[j] = static_cast<uint16_t>(tage_row);
      for (int i = 0; i < kBranchSlots; ++i) {
        const TageEntry& entry = tage.entry(j, i, tage_row);
        write.we[i][j] = SelMatch(step.sel, entry.valid, entry.ctx);
      }
    }
    if (write.Any()) tage.Write(write);
  }

  // Zero the ITTAGE control entries, leaving the targets alone
  const int ittage_row = WalkRow(step.index, kIttageRows, part, tid);
  if (ittage_row >= 0) {
    IttageWrite write;
    for (int j = 0; j < kIttageTables; ++j) {
      write.idx[j] = static_cast<uint16_t>(ittage_row);
      const IttageCtrl& ctrl = ittage.ctrl(j, ittage_row);
      write.ctrl_we[j] = SelMatch(step.sel, ctrl.valid, ctrl.ctx);
    }
    if (write.Any()) ittage.Write(write);
  }
}

void IsoCtrl::EvaluateWalk(CycleWires& wires, Btb& btb, Bimodal& bim, L0Btb& l0, Train& train,
                           TageTagged& tage, Ittage& ittage, ReturnStack& ras) {
  if (wires.walk_start) {
    l0.Clear();
    train.ClearAll();
  }

  // Read or write one step of a selective walk in its granted cycle
  if (wires.grant.walk_valid) {
    const uint8_t tid = wires.grant.walk_tid & 1;
    const Walker& walker = state_.walker[tid];
    if (wires.grant.walk_first) {
      Step& step = next_.walker[tid].in_flight;
      step.valid = true;
      step.counts = !requested_[tid];
      step.index = walker.step;
      step.mode = state_.mode;
      step.sel = walker.sel;
      if (!requested_[tid]) next_.walker[tid].step = static_cast<uint16_t>(walker.step + 1);
      Event event;
      event.kind = EventKind::kSelectiveWalkRead;
      event.tid = tid;
      event.fsn = step.index;
      event.sel = step.sel;
      wires.Log(event);
    } else {
      const Step& step = walker.in_flight;
      WriteStep(step, btb, bim, tage, ittage);
      Event event;
      event.kind = EventKind::kSelectiveWalkWrite;
      event.tid = tid;
      event.fsn = step.index;
      event.sel = step.sel;
      wires.Log(event);
      next_.walker[tid].in_flight = Step{};
      if (step.counts && !requested_[tid] && step.index + 1 == WalkSteps(step.mode)) {
        next_.walker[tid] = Walker{};
        event.kind = EventKind::kSelectiveWalkDone;
        event.mode = state_.mode;
        wires.Log(event);
      }
    }
  }

  if (!state_.walk_active) return;

  // Clear one row of every SRAM table
  const uint16_t row = state_.walk_row;
  if (row < kBtbSets) {
    BtbWrite clear;
    clear.way_mask = (1u << kBtbWays) - 1;
    clear.set = row;
    btb.Write(clear);
  }
  BimWrite clear_row;
  clear_row.we = true;
  clear_row.idx = row;
  bim.Write(clear_row);
  tage.WalkRow(row);
  ittage.WalkRow(row);

  // Clear the return stacks and use-alternate counters in the first walk cycle
  if (row == 0) {
    tage.ResetUseAlt();
    ras.WalkClear();
  }

  if (row + 1 < kWalkRows) {
    next_.walk_row = static_cast<uint16_t>(row + 1);
    return;
  }

  // Finish the walk, switch the mode and end a FLUSH kind 1
  next_.walk_active = false;
  next_.init_done = true;
  if (state_.walk_for_mode) {
    next_.walk_for_mode = false;
    next_.mode = state_.target_mode;
    next_.pending = false;
    next_.flush_all = false;
    next_.quiesce = false;
  }
  Event event;
  event.kind = EventKind::kWalkDone;
  event.mode = next_.mode;
  wires.Log(event);
}

}  // namespace chj
