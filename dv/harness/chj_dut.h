// Verilated top-level wrapper
#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "chj_ports.h"

class Vchj_bpu_top;
class VerilatedContext;
class VerilatedFstC;

namespace chj {

class Dut {
 public:
  // Plusargs such as +verilator+seed+N are taken from args before the model is built.
  // An empty trace path records no waveform.
  Dut(const std::vector<std::string>& args, const std::string& trace_path);
  ~Dut();

  Dut(const Dut&) = delete;
  Dut& operator=(const Dut&) = delete;

  // Drive every input with the clock low and settle the combinational outputs
  void Apply(const PortsIn& in);

  // Sample every output of the current cycle
  PortsOut Read() const;

  // Rising edge, then the falling edge that opens the next cycle
  void Tick();

  void Finish();

 private:
  void Dump();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vchj_bpu_top> top_;
  std::unique_ptr<VerilatedFstC> trace_;
  uint64_t time_ = 0;
  bool finished_ = false;
};

}  // namespace chj
