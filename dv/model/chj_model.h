// Chojnice-BPU reference model
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <vector>

#include "chj_model_types.h"
#include "chj_ports.h"
#include "chj_repair_check.h"
#include "chj_units.h"

namespace chj {

class BpuModel {
 public:
  using EventCallback = std::function<void(const Event&)>;

  BpuModel();

  // Return the outputs of this cycle and advance to the next one
  PortsOut step(const PortsIn& in);

  // Cycle index since reset, 0 in the first cycle with rst_n high
  uint64_t cycle() const { return cycle_; }

  // Thread state
  uint16_t head(int tid) const { return ftq_.thread(tid).head; }
  uint16_t issue(int tid) const { return ftq_.thread(tid).issue; }
  uint16_t tail(int tid) const { return ftq_.thread(tid).tail; }
  bool started(int tid) const { return pipe_.thread(tid).started; }
  uint64_t pc(int tid) const { return pipe_.thread(tid).pc; }
  Context context(int tid) const { return pipe_.thread(tid).ctx; }
  bool recovering(int tid) const { return pipe_.thread(tid).recovering; }

  // Mode, walk and registers
  uint8_t mode() const { return iso_.state().mode; }
  bool quiesce() const { return iso_.state().quiesce; }
  bool mode_pending() const { return iso_.state().pending; }
  bool walk_busy() const { return iso_.state().walk_active; }
  bool init_done() const { return iso_.state().init_done; }
  bool flush_busy() const { return iso_.flush_busy(); }
  bool thread_walk(int tid) const { return iso_.thread_walk(tid); }
  uint8_t epoch(int tid) const { return iso_.epoch(tid); }
  uint32_t counter(int tid, int index) const { return apb_.state().counters[tid][index]; }
  uint8_t error_flags() const { return apb_.state().err; }

  // Queues and tables
  bool ftq_empty() const { return ftq_.Empty(); }
  bool train_idle() const;
  int update_queue_size(int tid) const { return train_.queue_size(tid); }
  int credits(int tid) const { return arb_.credits(tid); }
  // Request on the fetch port in the current cycle
  const FetchOut& presented() const {
    return ftq_.Port(iso_.state().mode, static_cast<uint8_t>(cycle_ & 1));
  }
  const Ftq::Entry& ftq_entry(int tid, uint16_t fsn) const {
    return ftq_.entry(Ftq::Index(tid, fsn, mode()));
  }
  const L0Btb::Entry& l0_entry(int index) const { return l0_.entry(index); }
  const BtbEntry& btb_entry(int set, int way) const { return btb_.entry(set, way); }
  const BimRow& bim_row(int idx) const { return bim_.row(idx); }
  const History::Thread& hist(int tid) const { return history_.thread(tid); }
  const ReturnStack::Thread& ras(int tid) const { return ras_.thread(tid); }
  const TageEntry& tage_entry(int table, int slot, int row) const {
    return tage_.entry(table, slot, row);
  }
  uint8_t use_alt(const Context& ctx) const { return tage_.use_alt(ctx); }
  const IttageCtrl& ittage_ctrl(int table, int row) const { return ittage_.ctrl(table, row); }
  uint64_t ittage_target(int table, int row) const { return ittage_.target(table, row); }

  // Units, read-only, for deeper checks
  const PredPipe& pipe() const { return pipe_; }
  const Ftq& ftq() const { return ftq_; }
  const Train& train() const { return train_; }
  const TageTagged& tage() const { return tage_; }
  const RepairCheck& repair_check() const { return check_; }
  const Ittage& ittage() const { return ittage_; }
  const SmtArb& arbiter() const { return arb_; }
  const IsoCtrl& iso() const { return iso_; }
  const ApbRegs& registers() const { return apb_; }
  const DependencePredictor& dependence() const { return dependence_; }
  const PrecomputeEngine& pce() const { return pce_; }
  const Correspondence& correspondence() const { return correspondence_; }

  // Events of the last step, and a callback for each as it is logged
  const std::vector<Event>& events() const { return events_; }
  void set_event_callback(EventCallback callback) { callback_ = std::move(callback); }

 private:
  // Redirect, retire and snoop inputs held for one cycle at the port
  struct InputRegs {
    RedirectIn pd_redirect;
    RedirectIn ex_redirect;
    std::array<RetireIn, kRetireLanes> retire{};
    std::array<SnoopIn, kSnoopLanes> snoop{};
  };

  void Reset();
  void Commit();

  uint64_t cycle_ = 0;
  InputRegs input_regs_;
  std::vector<Event> events_;
  EventCallback callback_;

  IsoCtrl iso_;
  SmtArb arb_;
  PredPipe pipe_;
  L0Btb l0_;
  Btb btb_;
  Bimodal bim_;
  TageTagged tage_;
  Ittage ittage_;
  History history_;
  ReturnStack ras_;
  DependencePredictor dependence_;
  PrecomputeEngine pce_;
  Correspondence correspondence_;
  Ftq ftq_;
  Train train_;
  ApbRegs apb_;
  RepairCheck check_;
};

}  // namespace chj
