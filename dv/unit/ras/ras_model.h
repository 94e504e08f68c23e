// Return-stack scoreboard model
#pragma once

#include <cstdint>

#include "tb_types.h"

namespace rasref {

using namespace tbtypes;

constexpr int kDepth = 32;
constexpr uint32_t kQmask = 63;

struct QueueEntry {
  bool valid = false;
  uint64_t ra = 0;
  int ctx = 0;
  bool link_valid = false;
  uint32_t link_top = 0;
  uint32_t depth = 0;
};

struct StackEntry {
  bool valid = false;
  uint64_t ra = 0;
  int ctx = 0;
};

struct Prediction {
  bool valid = false;
  uint64_t pc = 0;
  bool from_queue = false;
  bool read = false;
};

// Retired control transfer as the committed stack sees it
struct RetireRec {
  bool valid = false;
  int tid = 0;
  int br_type = BR_NONE;
  int slot = 0;
  bool rvc = false;
  uint64_t start_pc = 0;
  int ctx = 0;
  // Block-end record of a block whose end type in the FTQ is a call or an indirect call
  bool ras_push = false;
  bool block_end = false;
};

inline uint64_t return_address(uint64_t window, int slot, bool rvc) {
  return ((window << 4) + uint64_t(slot) + (rvc ? 1 : 2)) & kPcMask;
}

struct ThreadRas {
  QueueEntry q[kDepth];
  StackEntry c[kDepth];
  RasCkpt s;
  uint32_t bottom = 0;
  uint32_t cdepth = 0;
  uint32_t cvalid = 0;

  void reset() { *this = ThreadRas(); }

  uint32_t live_count() const { return (s.alloc - bottom) & kQmask; }
  bool live(uint32_t x) const { return ((x - bottom) & kQmask) < live_count(); }

  Prediction predict(int ctx) const {
    Prediction p;
    uint32_t d = s.depth;
    if (s.top_valid) {
      const QueueEntry& e = q[s.top % kDepth];
      p.read = true;
      p.from_queue = true;
      p.valid = e.valid && e.ctx == ctx;
      p.pc = e.ra;
    } else if (((cdepth - d) & kQmask) < cvalid) {
      const StackEntry& e = c[(d - 1) % kDepth];
      p.read = true;
      p.valid = e.valid && e.ctx == ctx;
      p.pc = e.ra;
    }
    return p;
  }

  void push(uint64_t ra, int ctx) {
    QueueEntry& e = q[s.alloc % kDepth];
    e.valid = true;
    e.ra = ra;
    e.ctx = ctx;
    e.link_valid = s.top_valid;
    e.link_top = s.top;
    e.depth = s.depth;
    s.top = s.alloc;
    s.top_valid = true;
    s.alloc = (s.alloc + 1) & kQmask;
    s.depth = (s.depth + 1) & kQmask;
  }

  void pop() {
    if (s.top_valid) {
      const QueueEntry& e = q[s.top % kDepth];
      s.top_valid = e.link_valid;
      s.top = e.link_top;
    }
    s.depth = (s.depth - 1) & kQmask;
  }

  // Committed stack update of one retired record. The bottom follows the pushes of retired blocks,
  // the committed stack the retired call instructions.
  void retire(const RetireRec& r) {
    if (r.ras_push) bottom = (bottom + 1) & kQmask;
    if (is_call(r.br_type)) {
      StackEntry& e = c[cdepth % kDepth];
      e.valid = true;
      e.ra = return_address(r.start_pc >> 4, r.slot, r.rvc);
      e.ctx = r.ctx;
      cdepth = (cdepth + 1) & kQmask;
      if (cvalid < uint32_t(kDepth)) cvalid++;
    } else if (r.br_type == BR_RET) {
      cdepth = (cdepth - 1) & kQmask;
      if (cvalid > 0) cvalid--;
    }
  }

  void end_of_cycle() {
    if (s.top_valid && !live(s.top)) s.top_valid = false;
  }

  void walk_first_cycle() {
    for (auto& e : q) e.valid = false;
    for (auto& e : c) e.valid = false;
    cvalid = 0;
  }
};

// One cycle of one thread: records, then the s2 block or the repair, then the live test
struct CycleIn {
  RetireRec rec[2];
  bool s2_valid = false;
  int s2_ctx = 0;
  uint64_t s2_window = 0;
  BlockPred s2_pred;
  Repair repair;
  int thread_ctx = 0;
  bool walk_first = false;
};

inline void step(ThreadRas& t, int tid, const CycleIn& in) {
  for (int l = 0; l < 2; l++) {
    if (in.rec[l].valid && in.rec[l].tid == tid) t.retire(in.rec[l]);
  }
  if (in.repair.valid) {
    // A restored top is live-tested before k's push or pop
    if (in.repair.restore) {
      t.s = in.repair.ckpt.ras;
      t.end_of_cycle();
    }
    if (in.repair.apply) {
      if (is_call(in.repair.br_type)) {
        t.push(return_address(in.repair.ckpt.window, in.repair.slot, in.repair.rvc), in.thread_ctx);
      } else if (in.repair.br_type == BR_RET) {
        t.pop();
      }
    }
  } else if (in.s2_valid) {
    const BlockPred& p = in.s2_pred;
    if (is_call(p.end_type) && p.taken) {
      t.push(return_address(in.s2_window, p.end_slot, p.end_rvc), in.s2_ctx);
    } else if (p.end_type == BR_RET) {
      t.pop();
    }
  }
  if (in.walk_first) t.walk_first_cycle();
  t.end_of_cycle();
}

}  // namespace rasref
