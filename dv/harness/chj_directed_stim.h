// Directed top-level scenarios
#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "chj_stimulus.h"

namespace chj {

class BpuModel;

// Names of the scripted scenarios, each one test of the harness
std::vector<std::string> DirectedTestNames();
bool IsDirectedTest(const std::string& test);

class DirectedStimulus : public Stimulus {
 public:
  // The model is read only, for the cover checks of the epoch and bimodal scenarios
  DirectedStimulus(const std::string& test, uint64_t seed, const BpuModel& model);
  ~DirectedStimulus() override;

  void drive(uint64_t cycle, const PortsOut& prev, PortsIn& in) override;
  void observe(uint64_t cycle, const PortsIn& in, const PortsOut& out) override;
  bool done() const override;
  std::string summary() const override;
  bool random_init() const override;

  class Scenario;

 private:
  std::unique_ptr<Scenario> scenario_;
};

}  // namespace chj
