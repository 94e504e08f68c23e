// Chojnice-BPU reference model cycle order
#include "chj_model.h"

namespace chj {

BpuModel::BpuModel() { Reset(); }

bool BpuModel::train_idle() const {
  bool records_pending = false;
  for (const TrainRecord& record : ftq_.train_out()) records_pending = records_pending || record.valid;
  return train_.Idle() && !records_pending;
}

void BpuModel::Reset() {
  cycle_ = 0;
  input_regs_ = InputRegs{};
  iso_.Reset();
  arb_.Reset();
  pipe_.Reset();
  l0_.Reset();
  btb_.Reset();
  bim_.Reset();
  tage_.Reset();
  ittage_.Reset();
  history_.Reset();
  ras_.Reset();
  dependence_.Reset();
  pce_.Reset();
  correspondence_.Reset();
  ftq_.Reset();
  train_.Reset();
  apb_.Reset();
  check_.Reset();
}

void BpuModel::Commit() {
  iso_.Commit();
  arb_.Commit();
  pipe_.Commit();
  l0_.Commit();
  btb_.Commit();
  bim_.Commit();
  tage_.Commit();
  ittage_.Commit();
  history_.Commit();
  ras_.Commit();
  dependence_.Commit();
  pce_.Commit();
  correspondence_.Commit();
  ftq_.Commit();
  train_.Commit();
  apb_.Commit();
}

PortsOut BpuModel::step(const PortsIn& port) {
  PortsOut out;
  events_.clear();

  // Hold everything in reset, which also discards the inputs presented meanwhile
  if (!port.rst_n) {
    Reset();
    return out;
  }

  // Act on the redirect, retire and snoop inputs of the previous cycle
  PortsIn in = port;
  in.pd_redirect = input_regs_.pd_redirect;
  in.ex_redirect = input_regs_.ex_redirect;
  in.retire = input_regs_.retire;
  in.snoop = input_regs_.snoop;
  input_regs_.pd_redirect = port.pd_redirect;
  input_regs_.ex_redirect = port.ex_redirect;
  input_regs_.retire = port.retire;
  input_regs_.snoop = port.snoop;

  // Drive the registered fetch stage of the cycle, the pre-computation request and the APB
  // response
  const uint8_t cycle_tid = static_cast<uint8_t>(cycle_ & 1);
  out.fetch = ftq_.Port(iso_.state().mode, cycle_tid);
  out.pcl_req = pce_.Presented(iso_.state().mode, cycle_tid);
  apb_.Access(out);

  CycleWires wires;
  wires.cycle = cycle_;
  wires.log = &events_;
  PceWires pce_wires;
  wires.pce = &pce_wires;
  pce_wires.pcl_idle = pce_.Idle() && dependence_.Idle();
  const ApbRegs::State& regs = apb_.state();
  const PceCtrl pce_ctrl{regs.pce_en, regs.lookahead_en, regs.conf_threshold, regs.wait_limit};

  // Read the mode and walk state, and check the drain of a mode change
  iso_.Begin(wires, ftq_, pipe_, train_);

  // Find the training-stage records that train, for the committed return stack
  for (int lane = 0; lane < kRetireLanes; ++lane) {
    const TrainRecord& record = ftq_.train_out()[lane];
    const uint8_t tid = record.rec.tid & 1;
    wires.rec_trains[lane] = record.valid && !wires.walk_active && !wires.hold[tid] &&
                             record.meta.epoch == iso_.epoch(tid);
  }

  // Remove a walked selection from the L0 at the end of the walk's cycle w
  for (int t = 0; t < kThreads; ++t) {
    if (!wires.flop_clear[t].valid) continue;
    l0_.ClearMatching(wires.flop_clear[t].sel);
    tage_.ResetUseAlt(wires.flop_clear[t].sel);
  }

  // Apply retire, then the redirects of the same cycle
  ftq_.EvaluateRetire(in, wires);
  ftq_.EvaluateRedirects(in, wires, iso_, pipe_);

  // Check the s2 block against the PBT and POT, then grant the prediction slot
  correspondence_.Begin(wires, pipe_, ftq_, pce_, pce_ctrl);
  arb_.EvaluatePredSlot(in, wires, pipe_, ftq_, train_, ras_);

  // Run s2, s1 and s0, then update the histories and return stacks
  pipe_.Evaluate(wires, l0_, btb_, bim_, tage_, ittage_, history_, ras_, ftq_, iso_);
  history_.Evaluate(wires, ftq_);
  ras_.Evaluate(wires, ftq_, pipe_);

  // Train from the records of the previous cycle and take a write slot
  train_.Evaluate(wires, ftq_, iso_, btb_, bim_, tage_, ittage_);

  // Snoop learning and pre-computation
  dependence_.Evaluate(in, wires, ftq_, pce_.ReadRequest(wires.mode, cycle_tid) >= 0);
  pce_.Evaluate(in, wires, dependence_, ftq_, iso_, pce_ctrl);
  correspondence_.Evaluate(wires, ftq_, pce_ctrl, wires.walk_clear);

  // Issue to the cache and move the FTQ pointers
  ftq_.EvaluateIssue(in, wires, arb_);

  // Walk one row, then the registers and counters
  iso_.EvaluateWalk(wires, btb_, bim_, l0_, train_, tage_, ittage_, ras_);
  apb_.Evaluate(in, wires, iso_);

  // Follow the in-flight blocks, commit, then check any repair against its replay
  check_.Observe(wires, ftq_, history_, pipe_);
  Commit();
  check_.Verify(cycle_, history_, ras_);
  ++cycle_;
  if (callback_) {
    for (const Event& event : events_) callback_(event);
  }
  return out;
}

}  // namespace chj
