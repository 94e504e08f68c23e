// Package structs of the history and return-stack testbenches
#pragma once

#include <cstdint>
#include <cstdio>
#include <string>

#include "tb_bits.h"

namespace tbtypes {

using tbbits::Bits;
using tbbits::Reader;
using tbbits::Writer;

constexpr int kThreads = 2;
constexpr int kPcW = 38;
constexpr int kWindowW = 34;
constexpr int kSlotW = 4;
constexpr int kCtxW = 6;
constexpr int kTables = 6;
constexpr int kGhrLen = 512;
constexpr int kGhrPtrW = 9;
constexpr int kPhrW = 64;
constexpr int kIdxW = 10;
constexpr int kTagW = 11;
constexpr int kTag2W = 9;
constexpr int kQptrW = 6;

constexpr uint64_t kPcMask = (uint64_t(1) << kPcW) - 1;
constexpr uint64_t kWindowMask = (uint64_t(1) << kWindowW) - 1;

enum BrType : int { BR_NONE = 0, BR_COND, BR_JAL, BR_JALR, BR_CALL, BR_RET, BR_ICALL };

inline const char* br_name(int t) {
  static const char* names[] = {"none", "cond", "jal", "jalr", "call", "ret", "icall", "7"};
  return names[t & 7];
}

inline bool is_call(int t) { return t == BR_CALL || t == BR_ICALL; }

// Widths of the package structs
constexpr int kBlockPredW = 4 + 1 + 3 + 1 + kPcW + 2 + 2;
constexpr int kFoldW = kIdxW + kTagW + kTag2W;
constexpr int kHistCkptW = kGhrPtrW + kPhrW + kTables * kFoldW;
constexpr int kRasCkptW = 1 + 3 * kQptrW;
constexpr int kCkptW = kWindowW + 2 + 2 * kSlotW + 2 + kHistCkptW + kRasCkptW;
constexpr int kRepairW = 4 + kCkptW + kSlotW + 3 + 1 + 1 + kPcW;

struct BlockPred {
  int end_slot = 15;
  bool end_rvc = false;
  int end_type = BR_NONE;
  bool taken = false;
  uint64_t next_pc = 0;
  int hist_cnt = 0;
  int hist_dir = 0;

  bool operator==(const BlockPred& o) const {
    return end_slot == o.end_slot && end_rvc == o.end_rvc && end_type == o.end_type && taken == o.taken &&
           next_pc == o.next_pc && hist_cnt == o.hist_cnt && hist_dir == o.hist_dir;
  }
  bool operator!=(const BlockPred& o) const { return !(*this == o); }
};

struct Fold {
  uint32_t idx = 0;
  uint32_t tag = 0;
  uint32_t tag2 = 0;
  bool operator==(const Fold& o) const { return idx == o.idx && tag == o.tag && tag2 == o.tag2; }
};

struct HistCkpt {
  uint32_t ptr = 0;
  uint64_t phr = 0;
  Fold fold[kTables];
  bool operator==(const HistCkpt& o) const {
    if (ptr != o.ptr || phr != o.phr) return false;
    for (int j = 0; j < kTables; j++) {
      if (!(fold[j] == o.fold[j])) return false;
    }
    return true;
  }
  bool operator!=(const HistCkpt& o) const { return !(*this == o); }
  std::string str() const {
    char buf[512];
    int n = snprintf(buf, sizeof buf, "ptr %u phr %016llx folds", ptr, (unsigned long long)phr);
    for (int j = 0; j < kTables; j++) {
      n += snprintf(buf + n, sizeof buf - n, " %03x/%03x/%03x", fold[j].idx, fold[j].tag, fold[j].tag2);
    }
    return buf;
  }
};

struct RasCkpt {
  bool top_valid = false;
  uint32_t top = 0;
  uint32_t alloc = 0;
  uint32_t depth = 0;
  bool operator==(const RasCkpt& o) const {
    return top_valid == o.top_valid && top == o.top && alloc == o.alloc && depth == o.depth;
  }
  bool operator!=(const RasCkpt& o) const { return !(*this == o); }
  std::string str() const {
    char buf[96];
    snprintf(buf, sizeof buf, "top_valid %d top %u alloc %u depth %u", top_valid, top, alloc, depth);
    return buf;
  }
};

struct Ckpt {
  uint64_t window = 0;
  int cond_cnt = 0;
  int cond_slot[2] = {0, 0};
  int cond_dir = 0;
  HistCkpt hist;
  RasCkpt ras;
};

struct Repair {
  bool valid = false;
  bool restore = false;
  bool apply = false;
  bool clear = false;
  Ckpt ckpt;
  int slot = 0;
  int br_type = BR_NONE;
  bool rvc = false;
  bool taken = false;
  uint64_t new_pc = 0;
};

// Pack and unpack, fields in declaration order
inline void put(Writer& w, const BlockPred& p) {
  w.put(4, p.end_slot);
  w.put(1, p.end_rvc);
  w.put(3, p.end_type);
  w.put(1, p.taken);
  w.put(kPcW, p.next_pc);
  w.put(2, p.hist_cnt);
  w.put(2, p.hist_dir);
}

inline void put(Writer& w, const HistCkpt& h) {
  w.put(kGhrPtrW, h.ptr);
  w.put(kPhrW, h.phr);
  for (int j = kTables - 1; j >= 0; j--) {
    w.put(kIdxW, h.fold[j].idx);
    w.put(kTagW, h.fold[j].tag);
    w.put(kTag2W, h.fold[j].tag2);
  }
}

inline HistCkpt take_hist(Reader& r) {
  HistCkpt h;
  h.ptr = uint32_t(r.take(kGhrPtrW));
  h.phr = r.take(kPhrW);
  for (int j = kTables - 1; j >= 0; j--) {
    h.fold[j].idx = uint32_t(r.take(kIdxW));
    h.fold[j].tag = uint32_t(r.take(kTagW));
    h.fold[j].tag2 = uint32_t(r.take(kTag2W));
  }
  return h;
}

inline void put(Writer& w, const RasCkpt& c) {
  w.put(1, c.top_valid);
  w.put(kQptrW, c.top);
  w.put(kQptrW, c.alloc);
  w.put(kQptrW, c.depth);
}

inline RasCkpt take_ras(Reader& r) {
  RasCkpt c;
  c.top_valid = r.take(1);
  c.top = uint32_t(r.take(kQptrW));
  c.alloc = uint32_t(r.take(kQptrW));
  c.depth = uint32_t(r.take(kQptrW));
  return c;
}

inline void put(Writer& w, const Ckpt& c) {
  w.put(kWindowW, c.window);
  w.put(2, c.cond_cnt);
  w.put(kSlotW, c.cond_slot[1]);
  w.put(kSlotW, c.cond_slot[0]);
  w.put(2, c.cond_dir);
  put(w, c.hist);
  put(w, c.ras);
}

inline Bits pack(const BlockPred& p) {
  Bits b(kBlockPredW);
  Writer w(b, kBlockPredW);
  put(w, p);
  return b;
}

inline Bits pack(const HistCkpt& h) {
  Bits b(kHistCkptW);
  Writer w(b, kHistCkptW);
  put(w, h);
  return b;
}

inline Bits pack(const Repair& r) {
  Bits b(kRepairW);
  Writer w(b, kRepairW);
  w.put(1, r.valid);
  w.put(1, r.restore);
  w.put(1, r.apply);
  w.put(1, r.clear);
  put(w, r.ckpt);
  w.put(kSlotW, r.slot);
  w.put(3, r.br_type);
  w.put(1, r.rvc);
  w.put(1, r.taken);
  w.put(kPcW, r.new_pc);
  return b;
}

inline HistCkpt unpack_hist(const Bits& b) {
  Reader r(b, kHistCkptW);
  return take_hist(r);
}

inline RasCkpt unpack_ras(const Bits& b) {
  Reader r(b, kRasCkptW);
  return take_ras(r);
}

}  // namespace tbtypes
