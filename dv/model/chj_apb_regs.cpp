// Chojnice-BPU model APB registers
#include "chj_units.h"

namespace chj {

namespace {

uint32_t ByteMask(uint8_t strobe) {
  uint32_t mask = 0;
  for (int i = 0; i < 4; ++i) {
    if ((strobe >> i) & 1) mask |= 0xFFu << (8 * i);
  }
  return mask;
}

}  // namespace

uint32_t ApbRegs::CtrlValue() const {
  return (state_.mode_req & 3u) | (state_.pce_en ? 1u << 2 : 0u) |
         (state_.lookahead_en ? 1u << 3 : 0u) | ((state_.conf_threshold & 3u) << 4) |
         ((state_.wait_limit & 0xFu) << 8);
}

uint32_t ApbRegs::StatusValue(const IsoCtrl& iso) {
  const IsoCtrl::State& state = iso.state();
  return (state.mode & 3u) | (state.quiesce ? 1u << 2 : 0u) | (state.walk_active ? 1u << 3 : 0u) |
         (state.init_done ? 1u << 4 : 0u) | (state.pending ? 1u << 5 : 0u) |
         (iso.flush_busy() ? 1u << 6 : 0u) | (iso.thread_walk(0) ? 1u << 8 : 0u) |
         (iso.thread_walk(1) ? 1u << 9 : 0u);
}

void ApbRegs::Access(PortsOut& out) const {
  out.pready = state_.response;
  out.prdata = state_.response ? state_.response_data : 0u;
  out.pslverr = state_.response && state_.response_error;
}

void ApbRegs::Respond(const PortsIn& in, const IsoCtrl& iso, uint32_t* data, bool* error) const {
  const uint16_t addr = in.paddr & 0xFFF;
  *data = 0;
  *error = false;
  if (in.pwrite) {
    State written;
    *error = Decode(in, iso, &written) == WriteAction::kError;
    return;
  }

  // Read the addressed register
  if ((addr & 3) != 0) {
    *error = true;
  } else if (addr == kAddrId) {
    *data = kBpuId;
  } else if (addr == kAddrCtrl) {
    *data = CtrlValue();
  } else if (addr == kAddrStatus) {
    *data = StatusValue(iso);
  } else if (addr == kAddrFlush) {
    *data = 0;
  } else if (addr == kAddrErr) {
    *data = state_.err;
  } else if (addr == kAddrCounterCtrl) {
    *data = state_.freeze ? 1u : 0u;
  } else if (addr >= kAddrCountersT0 && addr < kAddrCountersEnd) {
    const int tid = addr >= kAddrCountersT1 ? 1 : 0;
    const int index = (addr - (tid ? kAddrCountersT1 : kAddrCountersT0)) / 4;
    *data = index < kCntEvents ? state_.counters[tid][index] : 0u;
  } else {
    *error = true;
  }
  if (*error) *data = 0;
}

ApbRegs::WriteAction ApbRegs::Decode(const PortsIn& in, const IsoCtrl& iso, State* written) const {
  const uint16_t addr = in.paddr & 0xFFF;
  const uint32_t mask = ByteMask(in.pstrb);
  *written = state_;
  if (addr == kAddrCtrl) {
    // Merge the strobed bytes, then check the mode request
    const uint32_t value = (CtrlValue() & ~mask) | (in.pwdata & mask);
    const uint8_t mode_req = value & 3u;
    if (mode_req == 3) return WriteAction::kError;
    if (iso.state().quiesce && mode_req != state_.mode_req) return WriteAction::kError;
    written->mode_req = mode_req;
    written->pce_en = ((value >> 2) & 1u) != 0;
    written->lookahead_en = ((value >> 3) & 1u) != 0;
    written->conf_threshold = (value >> 4) & 3u;
    written->wait_limit = (value >> 8) & 0xFu;
    return WriteAction::kCtrl;
  }
  if (addr == kAddrFlush) {
    const uint32_t value = in.pwdata & mask;
    return iso.JudgeFlush(value) == IsoCtrl::FlushOutcome::kRefused ? WriteAction::kError
                                                                     : WriteAction::kFlush;
  }
  if (addr == kAddrErr) return WriteAction::kErr;
  if (addr == kAddrCounterCtrl) return WriteAction::kCounterCtrl;
  return WriteAction::kError;
}

void ApbRegs::Evaluate(const PortsIn& in, CycleWires& wires, IsoCtrl& iso) {
  next_ = state_;
  uint8_t err_clear = 0;
  bool counters_clear = false;

  // Decide the access in its first cycle and register the response for the next one
  const bool first = in.psel && in.penable && !state_.first_before;
  next_.first_before = first;
  next_.response = first;
  next_.response_data = 0;
  next_.response_error = false;
  if (first) Respond(in, iso, &next_.response_data, &next_.response_error);

  // Apply the write of a first access cycle
  if (first && in.pwrite) {
    State written;
    const bool byte0 = (in.pstrb & 1) != 0;
    switch (Decode(in, iso, &written)) {
      case WriteAction::kCtrl:
        next_.mode_req = written.mode_req;
        next_.pce_en = written.pce_en;
        next_.lookahead_en = written.lookahead_en;
        next_.conf_threshold = written.conf_threshold;
        next_.wait_limit = written.wait_limit;
        if (!iso.state().quiesce && written.mode_req != iso.state().mode) {
          iso.RequestMode(written.mode_req);
        }
        break;
      case WriteAction::kFlush:
        iso.ApplyFlush(wires, in.pwdata & ByteMask(in.pstrb));
        break;
      case WriteAction::kErr:
        if (byte0) err_clear = in.pwdata & 0x1Fu;
        break;
      case WriteAction::kCounterCtrl:
        if (byte0) {
          next_.freeze = (in.pwdata & 1u) != 0;
          counters_clear = (in.pwdata & 2u) != 0;
        }
        break;
      case WriteAction::kError:
        break;
    }
  }

  // Set the sticky errors after the clear so that a new pulse wins
  next_.err = static_cast<uint8_t>((state_.err & ~err_clear) | wires.errors_set);

  // Count the events of this cycle. Four errors or drops of one thread in one cycle
  // saturate the 2-bit increment at 3.
  if (counters_clear) {
    for (auto& thread : next_.counters) thread.fill(0);
  } else if (!state_.freeze) {
    for (int t = 0; t < kThreads; ++t) {
      for (int i = 0; i < kCntEvents; ++i) {
        next_.counters[t][i] += wires.events[t][i] > 3 ? 3u : wires.events[t][i];
      }
    }
  }
}

}  // namespace chj
