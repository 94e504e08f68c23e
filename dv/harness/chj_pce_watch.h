// Pre-computation cover points of a top-level run
#pragma once

#include <cstdint>
#include <map>
#include <string>

#include "chj_ports.h"

namespace chj {

class BpuModel;

// Follows the reference model around each step and counts the pre-computation cases that a test
// asks for with --cover NAME=MIN. It also checks that a wait left with an empty mask in its
// squash cycle ends at the end of the next cycle.
class PceWatch {
 public:
  // Parse NAME=MIN pairs separated by commas, throwing on an unknown name
  void Require(const std::string& text);

  void Before(const BpuModel& model);
  void After(const BpuModel& model, const PortsIn& in, const PortsOut& out);

  // An error text, or nothing
  std::string failure() const { return failure_; }

  // The counts and, when minimums were given, an error text for every one not reached
  std::string Report(std::string* error) const;

 private:
  std::map<std::string, uint64_t> counts_;
  std::map<std::string, uint64_t> minimum_;
  uint8_t mode_ = 0;
  uint32_t waits_before_[kThreads] = {};
  int64_t empty_wait_end_[kThreads] = {-1, -1};
  uint64_t cycle_ = 0;
  std::string failure_;
};

}  // namespace chj
