// Functional coverage of the top-level harness
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <string>

#include "chj_model_types.h"
#include "chj_ports.h"
#include "chj_precompute.h"

namespace chj {

class BpuModel;

// Bins counted from the ports and the reference model's events and state, printed as
// "fcov: BIN COUNT" lines at the end of a test
class FuncCoverage {
 public:
  FuncCoverage();

  // Call after the model has stepped through the cycle; mode is the mode the cycle ran in
  void Observe(const PortsIn& in, const PortsOut& out, const BpuModel& model, uint8_t mode);
  void CountFloor(int tid, uint64_t windows_at_15);
  void Print() const;

 private:
  void Bin(const std::string& name, uint64_t count = 1) { bins_[name] += count; }
  void NameControlBins();
  void NameSquashBins();
  void NamePathBins();
  void ObserveControl(const PortsIn& in, const PortsOut& out, const BpuModel& model, uint8_t mode);
  void ObserveSquash(const BpuModel& model, uint8_t mode);
  void ObservePaths(const PortsIn& in, const BpuModel& model, uint8_t mode);
  void ObserveWrap(const BpuModel& model, uint8_t mode);
  void ObserveEngine(const BpuModel& model, uint8_t mode);
  void ObserveLearning(const BpuModel& model, uint8_t mode);
  void ObserveTraining(uint8_t mode);
  void ObserveEnds(const BpuModel& model, uint8_t mode);
  void ObserveAllocation(const BpuModel& model, uint8_t mode);
  void ObserveHold(const BpuModel& model, uint8_t mode);
  void KeepPathState(const PortsIn& in, const BpuModel& model);
  const char* PslverrCause(const PortsIn& in, uint8_t mode) const;

  std::map<std::string, uint64_t> bins_;

  // State of the cycle before
  bool was_reset_ = true;
  std::array<bool, kThreads> walk_{};
  bool quiesce_ = false;
  bool quiesce_before_ = false;
  bool walk_busy_ = false;
  bool traffic_at_quiesce_ = false;
  std::array<std::array<uint32_t, 32>, kThreads> counters_{};
  std::array<int, kThreads> redirect_kind_{{-1, -1}};
  std::array<int, kThreads> redirect_kind_before_{{-1, -1}};
  std::array<bool, kThreads> waiting_{};
  std::array<uint64_t, kThreads> wait_cycles_{};
  std::array<uint16_t, kThreads> tail_{};
  std::array<uint8_t, kThreads> cdepth_{};
  std::array<uint8_t, kThreads> cvalid_{};
  uint16_t outstanding_ = 0;
  // Redirects presented in the cycle before, which act in this one
  RedirectIn pd_presented_;
  RedirectIn ex_presented_;

  // Control state at the start of the cycle, for the redirect, queue, arbiter, training and
  // register bins
  struct ThreadStart {
    uint16_t head = 0;
    uint16_t issue = 0;
    uint16_t tail = 0;
    bool stall = false;
    int credits = 0;
    bool walk = false;
    int queue_count = 0;
    UpdateEntry queue_head;
  };
  std::array<ThreadStart, kThreads> start_{};
  std::array<FetchOut, kThreads> stage_start_{};
  bool second_due_ = false;
  bool clean_walk_ = false;
  bool init_done_ = false;
  uint8_t mode_req_ = 0;
  bool apb_first_ = false;
  const char* apb_cause_ = nullptr;

  // Overrides and waits in s2 against what meets them in the history unit: the s2 block, the
  // repairs and the shares at the start of the cycle, and the squash of the cycle before, whose
  // next-cycle bins are counted one cycle late
  struct SquashStart {
    bool s2_valid = false;
    int s2_tid = 0;
    bool quiesce = false;
    std::array<bool, kThreads> repair{};
    std::array<bool, kThreads> share_full{};
    std::array<uint32_t, kThreads> pred_slots{};
  };
  struct SquashSeen {
    const char* kind = nullptr;  // "override" or "wait", nullptr for none
    int tid = 0;
  };
  SquashStart squash_start_;
  SquashSeen squash_before_;
  std::array<bool, 2> first_after_change_{};
  const char* last_change_ = nullptr;

  // State at the start of the cycle for the bins of the FSN age rule, the engine's grants, the
  // learning requests, the training records, the BTB ends, the allocations and the hold
  struct PathStart {
    bool valid = false;
    std::array<uint16_t, kThreads> head{};
    std::array<uint16_t, kThreads> tail{};
    std::array<Context, kThreads> ctx{};
    std::array<SnoopIn, kSnoopLanes> p0{};
    std::array<SnoopRec, kSnoopLanes> p1{};
    std::array<SnoopRec, kSnoopLanes> p2{};
    std::array<PrecomputeEngine::Chain, kChains> chains{};
    std::array<PbtEntry, kPbtEntries> pbt{};
    std::array<PotEntry, kPotEntries> pot{};
    DependencePredictor::PendingRequests pending;
    std::array<TrainRecord, kRetireLanes> train{};
    std::array<uint8_t, kRetireLanes> use_alt{};
    std::array<bool, kL0Entries> l0_valid{};
    std::array<bool, kThreads> stall{};
    std::array<bool, kThreads> stall_before{};
    std::array<bool, kThreads> held{};
    std::array<bool, kThreads> second{};
    std::array<bool, kThreads> second_first{};
  };
  PathStart path_;
};

}  // namespace chj
