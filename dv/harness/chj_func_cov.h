// Functional coverage of the top-level harness
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <string>

#include "chj_ports.h"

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
};

}  // namespace chj
