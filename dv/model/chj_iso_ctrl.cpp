// Chojnice-BPU model isolation and mode control
#include "chj_units.h"

namespace chj {

void IsoCtrl::Reset() {
  state_ = State{};
  next_ = state_;
}

void IsoCtrl::Begin(CycleWires& wires, const Ftq& ftq, const PredPipe& pipe, const Train& train) {
  next_ = state_;
  wires.mode = state_.mode;
  wires.walk_active = state_.walk_active;
  for (int t = 0; t < kThreads; ++t) {
    wires.pred_enable[t] = !state_.quiesce && !state_.walk_active;
  }

  // Start the walk once the quiesced block has drained
  bool records_pending = false;
  for (const TrainRecord& record : ftq.train_out()) records_pending = records_pending || record.valid;
  const bool pcl_idle = wires.pce == nullptr || wires.pce->pcl_idle;
  wires.walk_start = state_.pending && !state_.walk_active && ftq.Empty() && pipe.Empty() &&
                     train.Idle() && !records_pending && pcl_idle;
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

uint8_t IsoCtrl::LookupCid(int tid, uint16_t asid) const {
  for (int i = 0; i < kCidsPerThread; ++i) {
    if (state_.cid_valid[tid][i] && state_.cid_asid[tid][i] == asid) return static_cast<uint8_t>(i);
  }
  for (int i = 0; i < kCidsPerThread; ++i) {
    if (!state_.cid_valid[tid][i]) return static_cast<uint8_t>(i);
  }
  return state_.victim[tid];
}

void IsoCtrl::AcceptAsid(int tid, uint16_t asid) {
  for (int i = 0; i < kCidsPerThread; ++i) {
    if (state_.cid_valid[tid][i] && state_.cid_asid[tid][i] == asid) return;
  }
  for (int i = 0; i < kCidsPerThread; ++i) {
    if (!state_.cid_valid[tid][i]) {
      next_.cid_valid[tid][i] = true;
      next_.cid_asid[tid][i] = asid;
      return;
    }
  }

  // Reassign the victim without a flush, because selective walks are not built
  const uint8_t victim = state_.victim[tid];
  next_.cid_asid[tid][victim] = asid;
  next_.victim[tid] = static_cast<uint8_t>((victim + 1) % kCidsPerThread);
}

void IsoCtrl::RequestMode(uint8_t mode) {
  next_.target_mode = mode;
  next_.pending = true;
  next_.quiesce = true;
}

void IsoCtrl::EvaluateWalk(CycleWires& wires, Btb& btb, Bimodal& bim, L0Btb& l0, Train& train,
                           TageTagged& tage, Ittage& ittage, ReturnStack& ras) {
  if (wires.walk_start) {
    l0.Clear();
    train.ClearAll();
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

  // Finish the walk and switch the mode
  next_.walk_active = false;
  next_.init_done = true;
  if (state_.walk_for_mode) {
    next_.walk_for_mode = false;
    next_.mode = state_.target_mode;
    next_.pending = false;
    next_.quiesce = false;
  }
  Event event;
  event.kind = EventKind::kWalkDone;
  event.mode = next_.mode;
  wires.Log(event);
}

}  // namespace chj
