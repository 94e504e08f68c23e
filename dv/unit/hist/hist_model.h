// History scoreboard model
#pragma once

#include <cstdint>
#include <cstring>

#include "tb_types.h"

namespace histref {

using namespace tbtypes;

constexpr int kFoldWidth[3] = {kIdxW, kTagW, kTag2W};

inline int table_len(int j) { return 8 << j; }

inline uint32_t rotl1(uint32_t v, int w) {
  uint32_t mask = (1u << w) - 1;
  return ((v << 1) | (v >> (w - 1))) & mask;
}

inline uint32_t& fold_field(Fold& f, int k) { return k == 0 ? f.idx : k == 1 ? f.tag : f.tag2; }
inline uint32_t fold_field(const Fold& f, int k) { return k == 0 ? f.idx : k == 1 ? f.tag : f.tag2; }

// One thread's history: the circular buffer and the registers of its checkpoint
struct ThreadHist {
  uint8_t buf[kGhrLen];
  HistCkpt reg;

  ThreadHist() { reset(); }

  void reset() {
    memset(buf, 0, sizeof buf);
    reg = HistCkpt();
  }

  // History bit i, 0 the newest
  int h(int i) const { return buf[(reg.ptr + kGhrLen - 1 - i) % kGhrLen]; }

  // Shift one bit in, folds by the incremental rule
  void push_bit(int b) {
    for (int j = 0; j < kTables; j++) {
      int len = table_len(j);
      int oldest = h(len - 1);
      for (int k = 0; k < 3; k++) {
        int w = kFoldWidth[k];
        uint32_t& f = fold_field(reg.fold[j], k);
        f = rotl1(f ^ (uint32_t(oldest) << ((len - 1) % w)), w) ^ uint32_t(b);
      }
    }
    buf[reg.ptr] = uint8_t(b);
    reg.ptr = (reg.ptr + 1) % kGhrLen;
  }

  void push_path(int slot, uint64_t next_pc) { reg.phr = (reg.phr << 2) | ((uint64_t(slot) ^ next_pc) & 3); }

  void apply(const BlockPred& p) {
    for (int i = 0; i < p.hist_cnt; i++) push_bit((p.hist_dir >> i) & 1);
    if (p.taken) push_path(p.end_slot, p.next_pc);
  }

  void restore(const HistCkpt& c) { reg = c; }

  // Fold of width w over the last len bits, computed from the buffer alone
  uint32_t scratch(int w, int len) const {
    uint32_t f = 0;
    for (int i = 0; i < len; i++) f ^= uint32_t(h(i)) << (i % w);
    return f;
  }

  Fold scratch_fold(int j) const {
    Fold f;
    f.idx = scratch(kIdxW, table_len(j));
    f.tag = scratch(kTagW, table_len(j));
    f.tag2 = scratch(kTag2W, table_len(j));
    return f;
  }
};

// Repair of one thread, the rules of a mispredict, start or context-change redirect
// A clear returns the whole history to its reset state whatever restore and apply say.
inline int repair(ThreadHist& t, const Repair& r) {
  int bits_applied = 0;
  if (!r.valid) return 0;
  if (r.clear) {
    t.reset();
    return 0;
  }
  if (r.restore) t.restore(r.ckpt.hist);
  if (r.apply) {
    for (int i = 0; i < r.ckpt.cond_cnt && i < 2; i++) {
      if (r.ckpt.cond_slot[i] < r.slot) {
        t.push_bit((r.ckpt.cond_dir >> i) & 1);
        bits_applied++;
      }
    }
    if (r.br_type == BR_COND) t.push_bit(r.taken);
    if (r.taken) t.push_path(r.slot, r.new_pc);
  }
  return bits_applied;
}

}  // namespace histref
