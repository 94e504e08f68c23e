// Correspondence scoreboard model
#pragma once

#include <cstdint>
#include <string>

namespace corrref {

constexpr int kThreads = 2;
constexpr int kPotEntries = 32;
constexpr int kPotInstances = 8;
constexpr int kPbtEntries = 32;
constexpr int kChains = 8;
constexpr int kLanes = 2;
constexpr int kPcW = 38;
constexpr uint64_t kPcMask = (uint64_t(1) << kPcW) - 1;

enum RedirKind : int { kMispredict = 0, kReplay = 1, kStart = 2 };

// Indirect-miss cause encoding of the s2 response
enum Cause : int {
  kCauseNone = 0,
  kCauseWrong = 1,
  kCauseLowConf = 2,
  kCauseWaitLimit = 3,
  kCauseNoEntry = 4,
  kCauseNoResult = 5,
  kCauseFsn = 6
};

inline uint32_t dep_hash(uint64_t pc) {
  return uint32_t((pc & 0x3FF) ^ ((pc >> 10) & 0x3FF) ^ ((pc >> 20) & 0x3FF) ^ ((pc >> 30) & 0xFF)) & 0x3FF;
}
inline uint64_t window_of(uint64_t pc) { return (pc & kPcMask) >> 4; }
inline int slot_of(uint64_t pc) { return int(pc & 15); }
inline int ctx_tid(int ctx) { return (ctx >> 5) & 1; }
inline int ctx_priv(int ctx) { return (ctx >> 3) & 3; }
inline int ctx_cid(int ctx) { return ctx & 7; }
inline int pbt_tag(uint32_t hash) { return int((hash >> 4) & 63); }
inline int pbt_index(uint32_t hash, int tid, int mode) {
  return mode == 2 ? ((tid & 1) << 4) | int(hash & 15) : int(hash & 31);
}

// (f - head) mod 2^16 below (tail - head) mod 2^16
inline bool in_flight(uint16_t f, uint16_t head, uint16_t tail) {
  return uint16_t(f - head) < uint16_t(tail - head);
}

struct Result {
  bool valid = false;
  uint64_t target = 0;
  uint64_t opc = 0;
  uint16_t ofsn = 0;
  uint64_t serial = 0;  // testbench identity of the O instance, never seen by the design
};

struct PbtEntry {
  bool valid = false;
  int tag = 0;
  int ctx = 0;
  int conf = 0;
  Result simple;
  Result lookahead;
};

struct Instance {
  bool valid = false;
  uint16_t fsn = 0;
  uint64_t serial = 0;
};

struct PotEntry {
  bool valid = false;
  uint64_t opc = 0;
  int ctx = 0;
  Instance inst[kPotInstances];
};

struct Redirect {
  bool valid = false;
  int tid = 0;
  int kind = kMispredict;
  bool src_execute = false;
  uint16_t fsn = 0;
  int slot = 0;
  int br_type = 0;
  bool rvc = false;
  bool taken = false;
  uint64_t new_pc = 0;
  bool ctx_change = false;
  int ctx = 0;
};

// Selection of a selective walk's flop clear (kind 2 thread, 3 thread and privilege, 4 thread and
// context ID)
struct FlopClear {
  bool valid = false;
  int kind = 2;
  int tid = 0;
  int priv = 0;
  int cid = 0;
};

inline bool sel_match(const FlopClear& sel, bool valid, int ctx) {
  if (!valid || ctx_tid(ctx) != sel.tid) return false;
  if (sel.kind == 3) return ctx_priv(ctx) == sel.priv;
  if (sel.kind == 4) return ctx_cid(ctx) == sel.cid;
  return true;
}

struct Ctrl {
  int mode_req = 0;
  bool pce_en = true;
  bool lookahead_en = true;
  int threshold = 2;
  int wait_limit = 4;
};

struct S1Req {
  bool valid = false;
  int tid = 0;
  int ctx = 0;
  uint64_t start_pc = 0;
  int jalr_slot = 0;
};

struct Push {
  bool valid = false;
  int tid = 0;
  int ctx = 0;
  uint16_t fsn = 0;
  uint64_t start_pc = 0;
  int end_slot = 15;
  uint64_t serial = 0;
};

struct Complete {
  bool valid = false;
  uint32_t jalr_hash = 0;
  int ctx = 0;
  bool lookahead = false;
  Result result;
};

struct ChainInfo {
  bool valid = false;
  int tid = 0;
  int ctx = 0;
  uint64_t opc = 0;
  uint16_t ofsn = 0;
  bool lookahead = false;
};

struct ConfUpd {
  bool valid = false;
  int idx = 0;
  int tag = 0;
  int ctx = 0;
  bool correct = false;
};

struct Resp {
  bool usable = false;
  bool used = false;
  bool lookahead = false;
  int pbt_idx = 0;
  uint64_t target = 0;
  int cause = kCauseNone;
  int end_slot = 0;
  bool wait_req = false;
  uint8_t mask = 0;
  // Testbench details of the decision
  bool hit = false;
  bool confident = false;
  bool simple_usable = false;
  bool lookahead_usable = false;
  bool own_push = false;
  uint64_t result_serial = 0;
  uint64_t list_serial = 0;
  uint16_t result_ofsn = 0;
  uint64_t simple_head_serial = 0;  // L[0] of the simple result's list
  uint64_t lookahead_second_serial = 0;  // L[1] of the lookahead result's list
};

struct Stats {
  uint64_t mispredict_results = 0, mispredict_instances = 0, replay_results = 0, start_results = 0;
  uint64_t start_instances = 0, scrub_results = 0, scrub_instances = 0, pot_evictions = 0;
  uint64_t pbt_resets = 0, conf_saturate = 0, reset_beats_conf = 0, alloc_beats_push = 0;
  uint64_t conf_updates = 0, completions = 0, pushes = 0, walk_clears = 0;
  uint64_t flop_clears = 0, cleared_pbt = 0, cleared_pot = 0, kept_pbt = 0, kept_pot = 0;
  uint64_t clear_beaten_by_write = 0;
  uint64_t limit_marks = 0, empty_waits = 0, wait_chain_gone = 0, empty_at_limit = 0;
};

class CorrModel {
 public:
  PbtEntry pbt[kPbtEntries];
  PotEntry pot[kPotEntries];
  int pointer = 0;
  int thread_pointer[kThreads] = {0, 0};
  bool waiting[kThreads] = {false, false};
  uint8_t mask[kThreads] = {0, 0};
  uint64_t wait_end[kThreads] = {0, 0};
  bool nowait[kThreads] = {false, false};
  bool limit_mark[kThreads] = {false, false};
  Stats stats;

  void reset() {
    for (auto& e : pbt) e = PbtEntry();
    for (auto& e : pot) e = PotEntry();
    pointer = 0;
    for (int t = 0; t < kThreads; t++) {
      thread_pointer[t] = 0;
      waiting[t] = false;
      mask[t] = 0;
      wait_end[t] = 0;
      nowait[t] = false;
      limit_mark[t] = false;
    }
  }

  int find_pot(uint64_t opc, int ctx) const {
    for (int i = 0; i < kPotEntries; i++) {
      if (pot[i].valid && pot[i].opc == opc && pot[i].ctx == ctx) return i;
    }
    return -1;
  }

  // Instance list of a result for the block in s2, with the block's own push applied
  bool list_of(const Result& r, const S1Req& req, uint16_t b, uint64_t b_serial, int ctx, Instance* list,
               bool* own) const {
    *own = false;
    if (!r.valid) return false;
    int p = find_pot(r.opc, ctx);
    if (p < 0) return false;
    int s = slot_of(req.start_pc);
    int os = slot_of(r.opc);
    if (window_of(r.opc) == window_of(req.start_pc) && os >= s && os <= req.jalr_slot) {
      *own = true;
      list[0].valid = true;
      list[0].fsn = b;
      list[0].serial = b_serial;
      for (int i = 1; i < kPotInstances; i++) list[i] = pot[p].inst[i - 1];
    } else {
      for (int i = 0; i < kPotInstances; i++) list[i] = pot[p].inst[i];
    }
    return true;
  }

  // Check of the s2 block against the state at the start of the cycle
  Resp check(const S1Req& req, uint16_t b, uint64_t b_serial, const Ctrl& ctrl, const ChainInfo* chains,
             int mode, bool limit_mark) const {
    Resp out;
    if (!req.valid) return out;
    out.end_slot = req.jalr_slot;
    uint64_t jalr = ((window_of(req.start_pc) << 4) | uint64_t(req.jalr_slot)) & kPcMask;
    uint32_t h = dep_hash(jalr);
    int idx = pbt_index(h, req.tid, mode);
    const PbtEntry& e = pbt[idx];
    if (!e.valid || e.tag != pbt_tag(h) || e.ctx != req.ctx) {
      out.cause = limit_mark ? kCauseWaitLimit : kCauseNoEntry;
      return out;
    }
    out.hit = true;
    Instance ls[kPotInstances], ll[kPotInstances];
    bool own_s = false, own_l = false;
    bool ks = list_of(e.simple, req, b, b_serial, req.ctx, ls, &own_s);
    bool kl = list_of(e.lookahead, req, b, b_serial, req.ctx, ll, &own_l);
    if (ks && ls[0].valid) out.simple_head_serial = ls[0].serial;
    if (kl && ll[1].valid) out.lookahead_second_serial = ll[1].serial;
    out.simple_usable = ks && ls[0].valid && ls[0].fsn == e.simple.ofsn;
    out.lookahead_usable = ctrl.lookahead_en && kl && ll[1].valid && ll[1].fsn == e.lookahead.ofsn;
    out.confident = e.conf >= ctrl.threshold;
    if (out.simple_usable || out.lookahead_usable) {
      out.usable = true;
      out.used = ctrl.pce_en && out.confident;
      out.lookahead = !out.simple_usable;
      out.pbt_idx = idx;
      out.target = out.simple_usable ? e.simple.target : e.lookahead.target;
      out.own_push = out.simple_usable ? own_s : own_l;
      out.result_serial = out.simple_usable ? e.simple.serial : e.lookahead.serial;
      out.list_serial = out.simple_usable ? ls[0].serial : ll[1].serial;
      out.result_ofsn = out.simple_usable ? e.simple.ofsn : e.lookahead.ofsn;
    }

    // Take the first cause that applies
    if (out.used) {
      out.cause = kCauseWrong;
    } else if (out.usable) {
      out.cause = kCauseLowConf;
    } else if (limit_mark) {
      out.cause = kCauseWaitLimit;
    } else if (!e.simple.valid && (!e.lookahead.valid || !ctrl.lookahead_en)) {
      out.cause = kCauseNoResult;
    } else {
      out.cause = kCauseFsn;
    }
    if (out.used || !ctrl.pce_en || ctrl.wait_limit == 0 || !out.confident) return out;
    for (int i = 0; i < kChains; i++) {
      const ChainInfo& c = chains[i];
      if (!c.valid || c.tid != req.tid || c.ctx != req.ctx) continue;
      bool sm = !c.lookahead && ks && ls[0].valid && c.opc == e.simple.opc && c.ofsn == ls[0].fsn;
      bool lm = c.lookahead && ctrl.lookahead_en && kl && ll[1].valid && c.opc == e.lookahead.opc &&
                c.ofsn == ll[1].fsn;
      if (sm || lm) out.mask |= uint8_t(1u << i);
    }
    out.wait_req = out.mask != 0;
    return out;
  }

  static bool drops(const Redirect& r, uint16_t fsn, int slot, uint16_t head, uint16_t tail) {
    if (!in_flight(fsn, head, tail)) return false;
    if (r.kind == kStart) return true;
    uint16_t a = uint16_t(fsn - head);
    uint16_t f = uint16_t(r.fsn - head);
    if (r.kind == kMispredict) return a > f || (a == f && slot > r.slot);
    return a > f || (a == f && slot >= r.slot);
  }

  struct Inputs {
    int mode = 1;
    Ctrl ctrl;
    Redirect redirect[2];  // predecode, execute
    uint16_t head[kThreads] = {0, 0};
    uint16_t tail[kThreads] = {0, 0};
    bool walk_first = false;
    FlopClear flop_clear[kThreads];
    Push push;
    bool s2_wait = false;
    int s2_tid = 0;
    Resp s2_resp;
    bool grant = false;
    int grant_tid = 0;
    Complete complete;
    uint8_t chain_end = 0;
    ConfUpd conf[kLanes];
    uint64_t cycle = 0;
  };

  // End-of-cycle update
  void step(const Inputs& in) {
    PbtEntry pbt_next[kPbtEntries];
    PotEntry pot_next[kPotEntries];
    for (int i = 0; i < kPbtEntries; i++) pbt_next[i] = pbt[i];
    for (int i = 0; i < kPotEntries; i++) pot_next[i] = pot[i];
    int pointer_next = pointer;
    int thread_pointer_next[kThreads] = {thread_pointer[0], thread_pointer[1]};
    bool pbt_clear[kPbtEntries] = {}, pot_clear[kPotEntries] = {};
    bool pbt_reset[kPbtEntries] = {}, pot_alloc[kPotEntries] = {};

    // Entries that a selective walk's flop clear removes, on the state at the start of the cycle
    for (const FlopClear& f : in.flop_clear) {
      if (!f.valid) continue;
      stats.flop_clears++;
      for (int i = 0; i < kPbtEntries; i++) {
        bool m = sel_match(f, pbt[i].valid, pbt[i].ctx);
        pbt_clear[i] |= m;
        // Entries of the thread outside the selection stay
        if (!m && pbt[i].valid && ctx_tid(pbt[i].ctx) == f.tid) stats.kept_pbt++;
      }
      for (int i = 0; i < kPotEntries; i++) {
        bool m = sel_match(f, pot[i].valid, pot[i].ctx);
        pot_clear[i] |= m;
        if (!m && pot[i].valid && ctx_tid(pot[i].ctx) == f.tid) stats.kept_pot++;
      }
    }

    // Confidence, lane 0 first, tag and context as at the start of the cycle
    for (int l = 0; l < kLanes; l++) {
      const ConfUpd& u = in.conf[l];
      if (!u.valid) continue;
      const PbtEntry& s = pbt[u.idx];
      if (!s.valid || s.tag != u.tag || s.ctx != u.ctx) continue;
      PbtEntry& e = pbt_next[u.idx];
      stats.conf_updates++;
      if (u.correct) {
        if (e.conf < 3) e.conf++; else stats.conf_saturate++;
      } else {
        if (e.conf > 0) e.conf--; else stats.conf_saturate++;
      }
    }

    // Squashes by redirects
    for (const Redirect& r : in.redirect) {
      if (!r.valid) continue;
      int t = r.tid;
      for (auto& e : pbt_next) {
        if (!e.valid || ctx_tid(e.ctx) != t) continue;
        for (Result* res : {&e.simple, &e.lookahead}) {
          if (res->valid && drops(r, res->ofsn, slot_of(res->opc), in.head[t], in.tail[t])) {
            res->valid = false;
            if (r.kind == kMispredict) stats.mispredict_results++;
            if (r.kind == kReplay) stats.replay_results++;
            if (r.kind == kStart) stats.start_results++;
          }
        }
      }
      if (r.kind == kReplay) continue;
      for (auto& e : pot_next) {
        if (!e.valid || ctx_tid(e.ctx) != t) continue;
        Instance kept[kPotInstances];
        int n = 0;
        for (const Instance& i : e.inst) {
          if (!i.valid) continue;
          if (drops(r, i.fsn, slot_of(e.opc), in.head[t], in.tail[t])) {
            if (r.kind == kStart) stats.start_instances++; else stats.mispredict_instances++;
            continue;
          }
          kept[n++] = i;
        }
        for (int i = 0; i < kPotInstances; i++) e.inst[i] = i < n ? kept[i] : Instance();
      }
    }

    // Scrub of the next quarter while a tail sits on the last FSN of a quarter
    for (int t = 0; t < kThreads; t++) {
      if ((in.tail[t] & 0x3FFF) != 0x3FFF) continue;
      int q = (uint16_t(in.tail[t] + 1) >> 14) & 3;
      for (auto& e : pbt_next) {
        if (!e.valid || ctx_tid(e.ctx) != t) continue;
        for (Result* res : {&e.simple, &e.lookahead}) {
          if (res->valid && ((res->ofsn >> 14) & 3) == q) {
            res->valid = false;
            stats.scrub_results++;
          }
        }
      }
      for (auto& e : pot_next) {
        if (!e.valid || ctx_tid(e.ctx) != t) continue;
        Instance kept[kPotInstances];
        int n = 0;
        for (const Instance& i : e.inst) {
          if (!i.valid) continue;
          if (((i.fsn >> 14) & 3) == q) {
            stats.scrub_instances++;
            continue;
          }
          kept[n++] = i;
        }
        for (int i = 0; i < kPotInstances; i++) e.inst[i] = i < n ? kept[i] : Instance();
      }
    }

    // POT push of the written block
    if (in.push.valid) {
      stats.pushes++;
      int s = slot_of(in.push.start_pc);
      for (int i = 0; i < kPotEntries; i++) {
        const PotEntry& st = pot[i];
        if (!st.valid || st.ctx != in.push.ctx) continue;
        int os = slot_of(st.opc);
        if (window_of(st.opc) != window_of(in.push.start_pc) || os < s || os > in.push.end_slot) continue;
        PotEntry& e = pot_next[i];
        for (int k = kPotInstances - 1; k > 0; k--) e.inst[k] = e.inst[k - 1];
        e.inst[0].valid = true;
        e.inst[0].fsn = in.push.fsn;
        e.inst[0].serial = in.push.serial;
      }
    }

    // Completion after the squashes, then its POT entry
    const Complete& c = in.complete;
    if (c.valid) {
      stats.completions++;
      int tid = ctx_tid(c.ctx);
      int idx = pbt_index(c.jalr_hash, tid, in.mode);
      int tag = pbt_tag(c.jalr_hash);
      const PbtEntry& st = pbt[idx];
      PbtEntry& e = pbt_next[idx];
      if (!st.valid || st.tag != tag || st.ctx != c.ctx) {
        bool conf_too = false;
        for (const ConfUpd& u : in.conf) conf_too |= u.valid && u.idx == idx && st.valid && st.tag == u.tag && st.ctx == u.ctx;
        if (conf_too) stats.reset_beats_conf++;
        if (st.valid) stats.pbt_resets++;
        pbt_reset[idx] = true;
        e = PbtEntry();
        e.valid = true;
        e.tag = tag;
        e.ctx = c.ctx;
      }
      (c.lookahead ? e.lookahead : e.simple) = c.result;
      if (find_pot(c.result.opc, c.ctx) < 0) {
        // Partitioned mode allocates in the thread's half with the thread's pointer
        bool part = in.mode == 2;
        int base = part ? tid * (kPotEntries / 2) : 0;
        int size = part ? kPotEntries / 2 : kPotEntries;
        int victim = -1;
        for (int i = base; i < base + size && victim < 0; i++) {
          if (!pot[i].valid) victim = i;
        }
        if (victim < 0 && part) {
          victim = base + thread_pointer[tid];
          thread_pointer_next[tid] = (thread_pointer[tid] + 1) % size;
          stats.pot_evictions++;
        } else if (victim < 0) {
          victim = pointer;
          pointer_next = (pointer + 1) % kPotEntries;
          stats.pot_evictions++;
        }
        pot_alloc[victim] = true;
        if (in.push.valid && pot[victim].valid && pot[victim].ctx == in.push.ctx) stats.alloc_beats_push++;
        PotEntry& a = pot_next[victim];
        a = PotEntry();
        a.valid = true;
        a.opc = c.result.opc;
        a.ctx = c.ctx;
      }
    }

    // Wait end and the marks, then a new wait
    for (int t = 0; t < kThreads; t++) {
      bool sets_pc = false;
      for (const Redirect& r : in.redirect) sets_pc |= r.valid && r.tid == t && r.kind != kReplay;
      bool empty = mask[t] == 0;
      bool by_chain = (in.chain_end & mask[t]) != 0;
      bool at_limit = in.cycle == wait_end[t];
      waiting_next_[t] = waiting[t] && !(empty || by_chain || at_limit || sets_pc);
      bool grant_t = in.grant && in.grant_tid == t;
      nowait_next_[t] = nowait[t] && !(grant_t || sets_pc);
      limit_next_[t] = limit_mark[t] && !(grant_t || sets_pc);
      if (waiting[t] && at_limit && !empty && !by_chain && !sets_pc) {
        limit_next_[t] = true;
        stats.limit_marks++;
      }
      if (waiting[t] && empty) stats.empty_waits++;
      if (waiting[t] && empty && at_limit) stats.empty_at_limit++;
      mask_next_[t] = mask[t];
      end_next_[t] = wait_end[t];
    }
    if (in.s2_wait) {
      int t = in.s2_tid;
      waiting_next_[t] = true;
      // Chains that finish in the squash cycle can no longer end the wait
      mask_next_[t] = in.s2_resp.mask & uint8_t(~in.chain_end);
      if (mask_next_[t] != in.s2_resp.mask) stats.wait_chain_gone++;
      end_next_[t] = in.cycle + uint64_t(in.ctrl.wait_limit);
      nowait_next_[t] = true;
    }

    // Clean walk
    if (in.walk_first) {
      stats.walk_clears++;
      for (auto& e : pbt_next) e = PbtEntry();
      for (auto& e : pot_next) e = PotEntry();
      pointer_next = 0;
      for (int& p : thread_pointer_next) p = 0;
    }

    // The flop clear applies first, so an allocation or a PBT reset of this cycle stays
    for (int i = 0; i < kPbtEntries; i++) {
      pbt[i] = pbt_next[i];
      if (!pbt_clear[i]) continue;
      if (pbt_reset[i]) {
        stats.clear_beaten_by_write++;
        continue;
      }
      pbt[i].valid = false;
      stats.cleared_pbt++;
    }
    for (int i = 0; i < kPotEntries; i++) {
      pot[i] = pot_next[i];
      if (!pot_clear[i]) continue;
      if (pot_alloc[i]) {
        stats.clear_beaten_by_write++;
        continue;
      }
      pot[i].valid = false;
      stats.cleared_pot++;
    }
    pointer = pointer_next;
    for (int t = 0; t < kThreads; t++) thread_pointer[t] = thread_pointer_next[t];
    for (int t = 0; t < kThreads; t++) {
      waiting[t] = waiting_next_[t];
      nowait[t] = nowait_next_[t];
      limit_mark[t] = limit_next_[t];
      mask[t] = mask_next_[t];
      wait_end[t] = end_next_[t];
    }
  }

  int live_results() const {
    int n = 0;
    for (const auto& e : pbt) n += e.valid ? int(e.simple.valid) + int(e.lookahead.valid) : 0;
    return n;
  }

 private:
  bool waiting_next_[kThreads] = {false, false};
  bool nowait_next_[kThreads] = {false, false};
  bool limit_next_[kThreads] = {false, false};
  uint8_t mask_next_[kThreads] = {0, 0};
  uint64_t end_next_[kThreads] = {0, 0};
};

}  // namespace corrref
