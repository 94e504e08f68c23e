// Stimulus source interface of the top-level harness
#pragma once

#include <cstdint>
#include <string>

#include "chj_ports.h"

namespace chj {

class Stimulus {
 public:
  virtual ~Stimulus() = default;

  // Fill the port inputs of cycle `cycle`. `prev` holds the outputs of cycle - 1.
  virtual void drive(uint64_t cycle, const PortsOut& prev, PortsIn& in) = 0;

  // See the inputs and the checked outputs of cycle `cycle` before the clock edge.
  virtual void observe(uint64_t cycle, const PortsIn& in, const PortsOut& out) = 0;

  // True once the source has nothing more to do.
  virtual bool done() const = 0;

  // One-line summary printed at the end of a run.
  virtual std::string summary() const { return {}; }

  // True where the design starts from random initial state rather than the simulator's default.
  virtual bool random_init() const { return false; }

  // Cycles between which the harness records thread 0's stream (--stream), -1 where the source
  // gives none: from the first cycle known to be in partitioned mode to the end of thread 0's work
  virtual int64_t stream_origin() const { return -1; }
  virtual int64_t stream_end() const { return -1; }
};

}  // namespace chj
