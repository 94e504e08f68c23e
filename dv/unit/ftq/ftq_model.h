// FTQ scoreboard model

#pragma once

#include <cstdint>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

namespace ftq {

constexpr int kThreads = 2;
constexpr int kLanes = 2;
constexpr int kMetaBits = 402;
constexpr int kCkptBits = 318;
constexpr int kMetaWords = (kMetaBits + 31) / 32;
constexpr int kCkptWords = (kCkptBits + 31) / 32;
constexpr uint64_t kPcMask = (uint64_t(1) << 38) - 1;
constexpr int kEvents = 28;

enum BrType : uint32_t { BR_NONE = 0, BR_COND, BR_JAL, BR_JALR, BR_CALL, BR_RET, BR_ICALL };
enum Mode : int { MODE_SINGLE = 0, MODE_SHARED = 1 };
enum Kind : uint32_t { KIND_MISPREDICT = 0, KIND_REPLAY = 1, KIND_START = 2 };
enum Src : uint32_t { SRC_PREDECODE = 0, SRC_EXECUTE = 1 };

// Event fields, counter index from the LSB
enum Event : int {
  EV_BLOCKS = 0,
  EV_REDIR_PREDECODE = 3,
  EV_REDIR_EXECUTE = 4,
  EV_REDIR_REPLAY = 5,
  EV_REDIR_START = 6,
  EV_INPUTS_DROPPED = 24,
  EV_ERRORS = 25
};

// Error flags
enum Err : uint32_t { ERR_REDIRECT_RANGE = 1, ERR_RETIRE_RANGE = 2, ERR_RETIRE_ORDER = 4 };

using Words = std::vector<uint32_t>;

inline uint16_t age(uint16_t fsn, uint16_t head) { return uint16_t(fsn - head); }

inline bool is_call(uint32_t type) { return type == BR_CALL || type == BR_ICALL; }

inline int share(int mode, int tid) {
  if (mode == MODE_SINGLE) return tid == 0 ? 64 : 0;
  return 32;
}

struct BlockPred {
  uint32_t end_slot = 15;
  uint32_t end_rvc = 0;
  uint32_t end_type = BR_NONE;
  uint32_t taken = 0;
  uint64_t next_pc = 0;
  uint32_t hist_cnt = 0;
  uint32_t hist_dir = 0;
};

struct WriteIn {
  bool valid = false;
  int tid = 0;
  uint64_t start_pc = 0;
  BlockPred pred;
  Words ckpt = Words(kCkptWords, 0);
  Words meta = Words(kMetaWords, 0);
};

struct RedirectIn {
  bool valid = false;
  int tid = 0;
  uint32_t kind = KIND_MISPREDICT;
  uint16_t fsn = 0;
  uint32_t slot = 0;
  uint32_t type = BR_NONE;
  uint32_t rvc = 0;
  uint32_t taken = 0;
  uint64_t pc = 0;
  uint32_t priv = 0;
  uint32_t asid = 0;
};

struct RetireIn {
  bool valid = false;
  int tid = 0;
  uint16_t fsn = 0;
  uint32_t slot = 0;
  uint32_t type = BR_NONE;
  uint32_t rvc = 0;
  uint32_t taken = 0;
  uint64_t target = 0;
  bool block_end = false;
};

struct Inputs {
  bool rst_n = true;
  int mode = MODE_SINGLE;
  WriteIn wr;
  RedirectIn pd;
  RedirectIn ex;
  uint32_t ex_cid = 0;
  bool ex_ctx_change = false;
  RetireIn ret[kLanes];
  bool stall[kThreads] = {false, false};
  bool grant_valid = false;
  int grant_tid = 0;
  bool fetch_ready = false;
};

struct FetchReq {
  int tid = 0;
  uint16_t fsn = 0;
  uint64_t pc = 0;
  uint32_t len = 0;
  uint32_t taken = 0;
  uint32_t end_slot = 0;
  uint32_t end_type = 0;
  uint64_t next_pc = 0;
  bool operator==(const FetchReq& o) const {
    return tid == o.tid && fsn == o.fsn && pc == o.pc && len == o.len && taken == o.taken &&
           end_slot == o.end_slot && end_type == o.end_type && next_pc == o.next_pc;
  }
  bool operator!=(const FetchReq& o) const { return !(*this == o); }
  std::string str() const {
    char buf[160];
    snprintf(buf, sizeof buf, "{tid %d fsn %u pc 0x%llx len %u taken %u end_slot %u end_type %u next_pc 0x%llx}",
             tid, fsn, (unsigned long long)pc, len, taken, end_slot, end_type,
             (unsigned long long)next_pc);
    return buf;
  }
};

struct RedirectOut {
  bool valid = false;
  int tid = 0;
  uint32_t kind = 0;
  uint32_t src = 0;
  uint16_t fsn = 0;
  uint32_t slot = 0;
  uint32_t type = 0;
  uint32_t rvc = 0;
  uint32_t taken = 0;
  uint64_t pc = 0;
  bool ctx_change = false;
  uint32_t ctx = 0;
};

struct TrainRec {
  bool valid = false;
  RetireIn rec;
  Words meta;
  uint32_t start_slot = 0;
  bool redirected = false;
  uint32_t redirect_slot = 0;
  // Same-cycle truncation of the block gives a second accepted value
  bool alt_valid = false;
  bool alt_redirected = false;
  uint32_t alt_redirect_slot = 0;
  bool ras_push = false;
};

// Repair of one thread in the cycle after its mispredict or start redirect
struct Repair {
  bool valid = false;
  bool restore = false;
  bool apply = false;
  bool clear = false;
  Words ckpt = Words(kCkptWords, 0);
  uint32_t slot = 0;
  uint32_t type = 0;
  uint32_t rvc = 0;
  uint32_t taken = 0;
  uint64_t pc = 0;
};

struct Expected {
  bool reset = false;
  uint16_t tail[kThreads] = {0, 0};
  uint32_t occupancy[kThreads] = {0, 0};
  bool empty = true;
  bool cache_ready[kThreads] = {false, false};
  bool slot_free = false;
  bool fetch_valid = false;
  FetchReq req;
  RedirectOut pd;
  RedirectOut ex;
  TrainRec tr[kLanes];
  Repair rep[kThreads];
  uint32_t err_must = 0;
  int ev_lo[kThreads][kEvents] = {};
  int ev_hi[kThreads][kEvents] = {};
};

struct Block {
  uint64_t id = 0;
  uint64_t start_pc = 0;
  BlockPred pred;
  Words meta;
  Words ckpt;
  uint32_t start_slot = 0;
  uint32_t end_slot = 15;
  uint32_t end_rvc = 0;
  uint32_t end_type = 0;
  uint32_t taken = 0;
  uint64_t next_pc = 0;
  bool redirected = false;
  uint32_t redirect_slot = 0;
  // A replay reached this block before it was first chosen
  bool replay_ahead = false;
  // Predicted before a history clear of its thread
  bool hist_mark = false;
};

struct ThreadState {
  uint16_t head = 0;
  uint16_t issue = 0;
  uint16_t tail = 0;
  bool last_valid = false;
  uint32_t last_slot = 0;
  bool replay_pending = false;
  uint16_t replay_fsn = 0;
  uint32_t replay_slot = 0;
  // The pending position lies past the end of its block: the block is not sent again
  bool replay_skip = false;
  std::map<uint16_t, Block> blocks;
  // History clears presented so far
  uint64_t clears = 0;
};

struct Stage {
  bool valid = false;
  FetchReq req;
};

// Outcome of one redirect input
enum RedirectStatus : int {
  RS_NONE = 0,
  RS_ACCEPTED,
  RS_RANGE,
  RS_DROPPED,
  RS_LOST
};

struct Plan {
  bool ret_accepted[kLanes] = {false, false};
  uint16_t head_after[kThreads] = {0, 0};
  bool last_valid_after[kThreads] = {false, false};
  uint32_t last_slot_after[kThreads] = {0, 0};
  int pd_status = RS_NONE;
  int ex_status = RS_NONE;
  // Winning redirect per thread: -1 none, else the source
  int winner[kThreads] = {-1, -1};
  uint32_t err_must = 0;
  int ev_lo[kThreads][kEvents] = {};
  int ev_hi[kThreads][kEvents] = {};
  // Drops of each thread before the 2-bit saturation
  int raw_errors[kThreads] = {0, 0};
  int raw_inputs_dropped = 0;

  bool squashes_pipe(const Inputs& in, int tid) const {
    if (winner[tid] < 0) return false;
    const RedirectIn& r = winner[tid] == SRC_PREDECODE ? in.pd : in.ex;
    return r.kind != KIND_REPLAY;
  }
  // Mispredict or replay of the thread accepted in the cycle
  bool moves_issue(const Inputs& in, int tid) const {
    if (winner[tid] < 0) return false;
    const RedirectIn& r = winner[tid] == SRC_PREDECODE ? in.pd : in.ex;
    return r.kind != KIND_START;
  }
};

struct Covers {
  uint64_t writes = 0;
  uint64_t transfers = 0;
  uint64_t retired_blocks = 0;
  uint64_t squashed_blocks = 0;
  uint64_t records = 0;
  uint64_t redirects[3][2] = {};
  uint64_t redirect_range = 0;
  uint64_t retire_range = 0;
  uint64_t retire_order = 0;
  uint64_t inputs_dropped = 0;
  uint64_t lost_redirects = 0;
  uint64_t withdrawn = 0;
  uint64_t cancelled = 0;
  uint64_t two_block_ends = 0;
  uint64_t two_threads_redirect = 0;
  uint64_t full_cycles[kThreads] = {0, 0};
  uint64_t replay_slot_sent = 0;
  uint64_t truncated_sent = 0;
  uint64_t head_mispredict = 0;
  uint64_t presented_mispredict = 0;
  uint64_t ambiguous_train = 0;
  uint64_t start_with_block_end = 0;
  uint64_t wraps[kThreads] = {0, 0};
  uint64_t replay_ahead = 0;
  uint64_t replay_ahead_chosen = 0;
  uint64_t replay_ahead_sent = 0;
  uint64_t replay_cancel_same = 0;
  uint64_t replay_cancel_younger = 0;
  uint64_t replay_kept = 0;
  uint64_t replay_kept_same = 0;
  uint64_t replay_younger_kept = 0;
  uint64_t replay_older_replaced = 0;
  uint64_t replay_choice_cancelled = 0;
  uint64_t replay_cancel_no_resend = 0;
  uint64_t replay_cancel_chosen = 0;
  uint64_t skip_set = 0;
  uint64_t skip_stepped = 0;
  uint64_t skip_replaced = 0;
  uint64_t choice_truncated = 0;
  uint64_t choice_after_truncation = 0;
  uint64_t start_bad_pd = 0;
  uint64_t retire_unsent = 0;
  uint64_t retire_unsent_redirect = 0;
  uint64_t chosen_retired = 0;
  uint64_t errors_saturated = 0;
  uint64_t dropped_saturated = 0;
  uint64_t repair_mispredict = 0;
  // Starts that restore the head left by 0, 1 or 2 block-end records of their thread
  uint64_t start_restore[3] = {0, 0, 0};
  uint64_t start_no_restore = 0;
  uint64_t start_freed_all = 0;
  // Starts whose restored block lies past a multiple of 32 from the head at the start of the cycle
  uint64_t start_restore_wrap = 0;
  uint64_t two_thread_repairs = 0;
  uint64_t ras_push_records = 0;
  uint64_t retired_call_to_noncall = 0;
  uint64_t retired_noncall_to_call = 0;
  // History clears by a start, an execute context change and a marked block, and marked blocks
  // redirected in the cycle that presents their clear
  uint64_t clear_start = 0;
  uint64_t clear_ctx_change = 0;
  uint64_t clear_marked = 0;
  uint64_t clear_marked_same_cycle = 0;
  uint64_t restore_unmarked_after_clear = 0;
};

class Model {
 public:
  ThreadState th[kThreads];
  Stage stage;
  TrainRec tr_cur[kLanes];
  Repair rep_cur[kThreads];
  Covers cov;
  uint64_t next_id = 1;
  std::string fault;
  // Issue passed a block in the last cycle without sending it
  bool passed[kThreads] = {false, false};
  uint16_t passed_fsn[kThreads] = {0, 0};

  void reset() {
    for (auto& t : th) t = ThreadState();
    stage = Stage();
    for (auto& r : tr_cur) r = TrainRec();
    for (auto& r : rep_cur) r = Repair();
  }

  // Issue may choose a block of the thread: one is waiting and it is not a skipped block
  bool cache_ready(int t) const {
    const ThreadState& s = th[t];
    return s.issue != s.tail && !(s.replay_pending && s.replay_skip && s.replay_fsn == s.issue);
  }

  bool inflight(int t, uint16_t fsn, uint16_t head) const {
    return age(fsn, head) < age(th[t].tail, head);
  }
  uint32_t occupancy(int t) const { return age(th[t].tail, th[t].head); }
  bool empty() const { return th[0].head == th[0].tail && th[1].head == th[1].tail; }

  // Presented block of thread t that is no longer in flight after the cycle's retires
  bool stage_freed(int t, uint16_t head) const {
    return stage.valid && stage.req.tid == t && !inflight(t, stage.req.fsn, head);
  }

  // Retire and redirect decisions of one cycle, without changing state
  Plan plan(const Inputs& in) const {
    Plan p;
    for (int t = 0; t < kThreads; t++) {
      p.head_after[t] = th[t].head;
      p.last_valid_after[t] = th[t].last_valid;
      p.last_slot_after[t] = th[t].last_slot;
    }
    if (!in.rst_n) return p;

    // Retire lanes in order
    for (int lane = 0; lane < kLanes; lane++) {
      const RetireIn& r = in.ret[lane];
      if (!r.valid) continue;
      if (r.tid == 1 && in.mode == MODE_SINGLE) {
        add_event(p, 1, EV_INPUTS_DROPPED);
        continue;
      }
      int t = r.tid;
      if (!inflight(t, r.fsn, p.head_after[t])) {
        p.err_must |= ERR_RETIRE_RANGE;
        add_event(p, t, EV_ERRORS);
        continue;
      }
      if (r.fsn != p.head_after[t] || (p.last_valid_after[t] && r.slot <= p.last_slot_after[t])) {
        p.err_must |= ERR_RETIRE_ORDER;
        add_event(p, t, EV_ERRORS);
        continue;
      }
      p.ret_accepted[lane] = true;
      if (r.block_end) {
        p.head_after[t]++;
        p.last_valid_after[t] = false;
      } else {
        p.last_valid_after[t] = true;
        p.last_slot_after[t] = r.slot;
      }
    }

    // Range check of each redirect alone, on the state after the retires
    auto in_range = [&](const RedirectIn& r) {
      if (r.kind == KIND_START) return true;
      if (!inflight(r.tid, r.fsn, p.head_after[r.tid])) return false;
      const Block& b = th[r.tid].blocks.at(r.fsn);
      return b.start_slot <= r.slot && r.slot <= b.end_slot;
    };
    auto first_status = [&](const RedirectIn& r) {
      if (!r.valid) return int(RS_NONE);
      if (r.tid == 1 && in.mode == MODE_SINGLE) return int(RS_DROPPED);
      return in_range(r) ? int(RS_ACCEPTED) : int(RS_RANGE);
    };
    p.pd_status = first_status(in.pd);
    p.ex_status = first_status(in.ex);

    // Resolve two in-range redirects of one thread; an out-of-range one keeps its error
    if (p.pd_status == RS_ACCEPTED && p.ex_status == RS_ACCEPTED && in.pd.tid == in.ex.tid) {
      int t = in.pd.tid;
      if (in.ex.kind == KIND_START) {
        p.pd_status = RS_LOST;
      } else {
        uint32_t pd_pos = (uint32_t(age(in.pd.fsn, p.head_after[t])) << 4) | in.pd.slot;
        uint32_t ex_pos = (uint32_t(age(in.ex.fsn, p.head_after[t])) << 4) | in.ex.slot;
        if (pd_pos < ex_pos) {
          p.ex_status = RS_LOST;
        } else {
          p.pd_status = RS_LOST;
        }
      }
    }

    // Errors and events of the redirects
    auto account = [&](const RedirectIn& r, int status, int src) {
      switch (status) {
        case RS_DROPPED:
          add_event(p, 1, EV_INPUTS_DROPPED);
          break;
        case RS_RANGE:
          p.err_must |= ERR_REDIRECT_RANGE;
          add_event(p, r.tid, EV_ERRORS);
          break;
        case RS_ACCEPTED:
          p.winner[r.tid] = src;
          if (r.kind == KIND_START) {
            add_event(p, r.tid, EV_REDIR_START);
          } else if (r.kind == KIND_REPLAY) {
            add_event(p, r.tid, EV_REDIR_REPLAY);
          } else if (src == SRC_PREDECODE) {
            add_event(p, r.tid, EV_REDIR_PREDECODE);
          } else {
            add_event(p, r.tid, EV_REDIR_EXECUTE);
          }
          break;
        default:
          break;
      }
    };
    account(in.pd, p.pd_status, SRC_PREDECODE);
    account(in.ex, p.ex_status, SRC_EXECUTE);

    // Four drops in one cycle add 3, the largest 2-bit increment
    p.raw_inputs_dropped = p.ev_hi[1][EV_INPUTS_DROPPED];
    for (int t = 0; t < kThreads; t++) {
      p.raw_errors[t] = p.ev_hi[t][EV_ERRORS];
      for (int ev : {int(EV_ERRORS), int(EV_INPUTS_DROPPED)}) {
        p.ev_lo[t][ev] = p.ev_lo[t][ev] > 3 ? 3 : p.ev_lo[t][ev];
        p.ev_hi[t][ev] = p.ev_hi[t][ev] > 3 ? 3 : p.ev_hi[t][ev];
      }
    }
    return p;
  }

  // Request presented for block fsn of thread t, from the current flops
  FetchReq make_req(int t, uint16_t fsn, const Block& b, uint32_t start_slot) const {
    FetchReq r;
    r.tid = t;
    r.fsn = fsn;
    r.pc = (b.start_pc & ~uint64_t(15)) | start_slot;
    uint32_t end_len = b.end_type == BR_NONE ? 2 : (b.end_rvc ? 1 : 2);
    r.len = (b.end_slot - start_slot + end_len) & 31;
    r.taken = b.taken;
    r.end_slot = b.end_slot;
    r.end_type = b.end_type;
    r.next_pc = b.next_pc;
    return r;
  }

  // Expected outputs of the cycle, then the state at its end
  Expected step(const Inputs& in, const Plan& p) {
    Expected e;
    if (!in.rst_n) {
      e.reset = true;
      reset();
      return e;
    }

    // Register outputs
    for (int t = 0; t < kThreads; t++) {
      e.tail[t] = th[t].tail;
      e.occupancy[t] = occupancy(t);
      e.cache_ready[t] = cache_ready(t);
    }
    e.empty = empty();
    e.fetch_valid = stage.valid;
    e.req = stage.req;
    e.slot_free = !stage.valid || in.fetch_ready;
    for (int lane = 0; lane < kLanes; lane++) e.tr[lane] = tr_cur[lane];
    for (int t = 0; t < kThreads; t++) e.rep[t] = rep_cur[t];
    e.err_must = p.err_must;
    for (int t = 0; t < kThreads; t++) {
      for (int ev = 0; ev < kEvents; ev++) {
        e.ev_lo[t][ev] = p.ev_lo[t][ev];
        e.ev_hi[t][ev] = p.ev_hi[t][ev];
        if (ev != EV_ERRORS && ev != EV_INPUTS_DROPPED && p.ev_hi[t][ev] > 3) {
          fault = "model counted more than 3 of an event that cannot saturate";
          return e;
        }
      }
    }
    // The blocks event may be counted by the FTQ or by the pipe
    if (in.wr.valid) e.ev_hi[in.wr.tid][EV_BLOCKS] = 1;

    // Accepted redirect outputs
    auto redirect_out = [&](const RedirectIn& r, int status, int src) {
      RedirectOut o;
      if (status != RS_ACCEPTED) return o;
      o.valid = true;
      o.tid = r.tid;
      o.kind = r.kind;
      o.src = src;
      o.fsn = r.fsn;
      o.slot = r.slot;
      o.type = r.type;
      o.rvc = r.rvc;
      o.taken = r.taken;
      o.pc = r.pc;
      if (src == SRC_EXECUTE) {
        o.ctx_change = in.ex_ctx_change || r.kind == KIND_START;
        o.ctx = (uint32_t(r.tid) << 5) | ((r.priv & 3) << 3) | (in.ex_cid & 7);
      }
      return o;
    };
    e.pd = redirect_out(in.pd, p.pd_status, SRC_PREDECODE);
    e.ex = redirect_out(in.ex, p.ex_status, SRC_EXECUTE);

    // Covers of the cycle
    if (p.winner[0] >= 0 && p.winner[1] >= 0) cov.two_threads_redirect++;
    if (p.pd_status == RS_LOST || p.ex_status == RS_LOST) cov.lost_redirects++;
    if (p.pd_status == RS_RANGE && p.ex_status == RS_ACCEPTED && in.ex.kind == KIND_START &&
        in.pd.tid == in.ex.tid)
      cov.start_bad_pd++;
    if (p.err_must & ERR_REDIRECT_RANGE) cov.redirect_range++;
    if (p.err_must & ERR_RETIRE_RANGE) cov.retire_range++;
    if (p.err_must & ERR_RETIRE_ORDER) cov.retire_order++;
    if (p.ev_hi[1][EV_INPUTS_DROPPED] > 0) cov.inputs_dropped++;
    if (p.raw_errors[0] > 3 || p.raw_errors[1] > 3) cov.errors_saturated++;
    if (p.raw_inputs_dropped > 3) cov.dropped_saturated++;

    // Cases the specification leaves open are kept out of the stimulus
    for (int t = 0; t < kThreads; t++) {
      if (p.winner[t] < 0) continue;
      const RedirectIn& r = p.winner[t] == SRC_PREDECODE ? in.pd : in.ex;
      if (r.kind != KIND_START && stage_freed(t, p.head_after[t])) {
        fault = "testbench redirected a thread whose presented block is already retired";
        return e;
      }
    }

    // Transfer of the presented request
    bool transfer = stage.valid && in.fetch_ready;
    if (transfer) cov.transfers++;

    // Cache-slot choice on state at the start of the cycle
    bool chosen = false;
    int ct = in.grant_tid;
    uint16_t g = 0;
    FetchReq creq;
    bool consume_replay = false;
    for (int t = 0; t < kThreads; t++) passed[t] = false;

    // Pending replay and issue pointer at the start of the cycle
    bool pend_start[kThreads];
    uint16_t pend_fsn[kThreads];
    uint32_t pend_slot[kThreads];
    uint16_t issue_start[kThreads];
    for (int t = 0; t < kThreads; t++) {
      const ThreadState& s = th[t];
      pend_start[t] = s.replay_pending;
      pend_fsn[t] = s.replay_fsn;
      pend_slot[t] = s.replay_skip ? 16 : s.replay_slot;
      issue_start[t] = s.issue;
    }

    if (in.grant_valid) {
      ThreadState& s = th[ct];
      if (!cache_ready(ct) || (stage.valid && !in.fetch_ready)) {
        fault = "testbench granted a cache slot that the rules forbid";
        return e;
      }
      g = s.issue;
      // Whether a redirect squashes a chosen block that a record of the same cycle retires is left open
      if (!inflight(ct, g, p.head_after[ct]) && p.moves_issue(in, ct)) {
        fault = "testbench chose a block retired in the cycle of a redirect of its thread";
        return e;
      }
      const Block& b = s.blocks.at(g);
      uint32_t start_slot = b.start_slot;
      if (s.replay_pending && s.replay_fsn == g) {
        start_slot = s.replay_slot;
        consume_replay = true;
      }
      creq = make_req(ct, g, b, start_slot);
      chosen = true;
    }

    // Choice cancelled by a redirect of its thread
    bool cancelled = false;
    if (chosen && p.winner[ct] >= 0) {
      const RedirectIn& r = p.winner[ct] == SRC_PREDECODE ? in.pd : in.ex;
      uint16_t ga = age(g, p.head_after[ct]);
      uint16_t fa = age(r.fsn, p.head_after[ct]);
      if (r.kind == KIND_START) {
        cancelled = true;
      } else if (r.kind == KIND_MISPREDICT) {
        // A mispredict at (f, k) below a pending replay (f, k') with issue at f: f is not sent again
        cancelled = ga > fa || (ga == fa && pend_start[ct] && pend_fsn[ct] == g && pend_slot[ct] > r.slot);
        if (ga == fa && cancelled) cov.replay_cancel_chosen++;
      } else {
        if (ga == fa && pend_start[ct] && pend_fsn[ct] == g) cov.replay_choice_cancelled++;
        cancelled = ga >= fa;
      }
    }
    if (cancelled) cov.cancelled++;

    // Issue pointer and replay slot of a choice that stands; a retire of the cycle may then pull issue further
    if (chosen && !cancelled) {
      ThreadState& s = th[ct];
      Block& b = s.blocks.at(g);
      s.issue++;
      if (consume_replay) {
        s.replay_pending = false;
        cov.replay_slot_sent++;
        if (b.replay_ahead) cov.replay_ahead_sent++;
      }
      b.replay_ahead = false;
      if (b.redirected) cov.truncated_sent++;
      if (!inflight(ct, g, p.head_after[ct])) cov.chosen_retired++;
    }

    // Retire records, lane 0 first
    int block_ends[kThreads] = {0, 0};
    TrainRec tr_next[kLanes];
    for (int lane = 0; lane < kLanes; lane++) {
      if (!p.ret_accepted[lane]) continue;
      const RetireIn& r = in.ret[lane];
      ThreadState& s = th[r.tid];
      Block& b = s.blocks.at(r.fsn);
      TrainRec& tr = tr_next[lane];
      tr.valid = true;
      tr.rec = r;
      tr.meta = b.meta;
      tr.start_slot = b.start_slot;
      tr.redirected = b.redirected;
      tr.redirect_slot = b.redirect_slot;
      cov.records++;
      if (r.block_end) {
        // Push flag from the end type as stored, after any truncation
        tr.ras_push = is_call(b.end_type);
        if (tr.ras_push) cov.ras_push_records++;
        if (b.redirected && is_call(b.pred.end_type) && !is_call(b.end_type)) cov.retired_call_to_noncall++;
        if (b.redirected && !is_call(b.pred.end_type) && is_call(b.end_type)) cov.retired_noncall_to_call++;
        if (r.fsn != s.head) {
          fault = "model retired a block that is not the head";
          return e;
        }
        s.blocks.erase(r.fsn);
        s.head++;
        s.last_valid = false;
        block_ends[r.tid]++;
        cov.retired_blocks++;
      } else {
        s.last_valid = true;
        s.last_slot = r.slot;
      }
    }
    if (block_ends[0] + block_ends[1] == 2) cov.two_block_ends++;
    for (int t = 0; t < kThreads; t++) {
      ThreadState& s = th[t];
      if (s.head != p.head_after[t]) {
        fault = "model retire replay differs from its plan";
        return e;
      }

      // A retired block is never sent again, so its pending replay goes with it
      if (s.replay_pending && !inflight(t, s.replay_fsn, s.head)) {
        s.replay_pending = false;
        s.replay_skip = false;
      }

      // Issue follows head past blocks retired before they were sent
      if (age(s.issue, s.head) > age(s.tail, s.head)) {
        s.issue = s.head;
        cov.retire_unsent++;
        if (p.winner[t] >= 0) cov.retire_unsent_redirect++;
      }
    }

    // The clear presented in this cycle marks every block of its thread, and the redirects of
    // this cycle already see the marks
    bool marked_now[kThreads] = {false, false};
    for (int t = 0; t < kThreads; t++) {
      if (!rep_cur[t].valid || !rep_cur[t].clear) continue;
      marked_now[t] = true;
      th[t].clears++;
      for (auto& entry : th[t].blocks) entry.second.hist_mark = true;
    }

    // Redirects
    Repair rep_next[kThreads];
    for (int t = 0; t < kThreads; t++) {
      if (p.winner[t] < 0) continue;
      const RedirectIn& r = p.winner[t] == SRC_PREDECODE ? in.pd : in.ex;
      ThreadState& s = th[t];
      cov.redirects[r.kind][p.winner[t]]++;

      // Repair of the next cycle: a mispredict restores f and applies k, a start restores the head
      // left by the retire records of this cycle, a replay repairs nothing
      Repair& rp = rep_next[t];
      if (r.kind == KIND_MISPREDICT) {
        const Block& f_blk = s.blocks.at(r.fsn);
        bool ctx_change = p.winner[t] == SRC_EXECUTE && in.ex_ctx_change;
        rp.valid = true;
        rp.restore = true;
        rp.apply = true;
        rp.clear = ctx_change || f_blk.hist_mark;
        if (ctx_change) {
          cov.clear_ctx_change++;
        } else if (f_blk.hist_mark) {
          cov.clear_marked++;
          if (marked_now[t]) cov.clear_marked_same_cycle++;
        } else if (s.clears > 0) {
          cov.restore_unmarked_after_clear++;
        }
        rp.ckpt = f_blk.ckpt;
        rp.slot = r.slot;
        rp.type = r.type;
        rp.rvc = r.rvc;
        rp.taken = r.taken;
        rp.pc = r.pc;
        cov.repair_mispredict++;
      } else if (r.kind == KIND_START) {
        rp.valid = true;
        rp.clear = true;
        cov.clear_start++;
        rp.restore = s.head != s.tail;
        if (rp.restore) {
          rp.ckpt = s.blocks.at(s.head).ckpt;
          cov.start_restore[block_ends[t]]++;
          if (((s.head ^ uint16_t(s.head - block_ends[t])) & 32) != 0) cov.start_restore_wrap++;
        } else {
          cov.start_no_restore++;
          if (block_ends[t] > 0) cov.start_freed_all++;
        }
      }
      if (r.kind == KIND_START && block_ends[t] > 0) cov.start_with_block_end++;
      bool stands_here = chosen && !cancelled && ct == t;
      bool stage_here = stage.valid && !transfer && stage.req.tid == t;
      if (r.kind == KIND_MISPREDICT) {
        uint16_t f = r.fsn;
        uint16_t fa = age(f, s.head);
        if (f == s.head) cov.head_mispredict++;
        if (stage.valid && stage.req.tid == t && stage.req.fsn == f) cov.presented_mispredict++;
        for (uint16_t x = uint16_t(f + 1); x != s.tail; x++) {
          s.blocks.erase(x);
          cov.squashed_blocks++;
        }
        s.tail = uint16_t(f + 1);
        if (age(s.issue, s.head) > age(s.tail, s.head)) s.issue = s.tail;

        // Pending replay as it stood at the start of the cycle against the mispredict position
        if (pend_start[t] && s.replay_pending) {
          uint16_t ra = age(pend_fsn[t], s.head);
          // Issue as it stood, or head when a retire of the cycle passed it
          uint16_t ia = int16_t(uint16_t(issue_start[t] - s.head)) < 0 ? 0 : age(issue_start[t], s.head);
          if (ra > fa) {
            s.replay_pending = false;
            s.replay_skip = false;
            cov.replay_cancel_younger++;
          } else if (ra == fa && pend_slot[t] > r.slot) {
            if (ia >= fa) {
              // Issue at f: the core holds f up to k', so issue passes f
              s.replay_pending = false;
              s.replay_skip = false;
              s.issue = uint16_t(f + 1);
              passed[t] = true;
              passed_fsn[t] = f;
              cov.replay_cancel_same++;
              cov.replay_cancel_no_resend++;
            } else {
              // Issue before f: f is skipped when issue reaches it
              s.replay_skip = true;
              cov.skip_set++;
            }
          } else {
            cov.replay_kept++;
            if (ra == fa) cov.replay_kept_same++;
          }
        }
        if (stage_here && age(stage.req.fsn, s.head) > fa) {
          stage.valid = false;
          cov.withdrawn++;
        }

        // Truncate block f; a choice of f in this cycle keeps the old end
        Block& b = s.blocks.at(f);
        b.end_slot = r.slot;
        b.end_rvc = r.rvc;
        b.end_type = r.type;
        b.taken = r.taken;
        b.next_pc = r.pc;
        b.redirected = true;
        b.redirect_slot = r.slot;
        if (stands_here && g == f && make_req(t, g, b, creq.pc & 15) != creq) cov.choice_truncated++;
        for (int lane = 0; lane < kLanes; lane++) {
          TrainRec& tr = tr_next[lane];
          if (tr.valid && tr.rec.tid == t && tr.rec.fsn == f &&
              (tr.redirected != b.redirected || tr.redirect_slot != b.redirect_slot)) {
            tr.alt_valid = true;
            tr.alt_redirected = b.redirected;
            tr.alt_redirect_slot = b.redirect_slot;
            cov.ambiguous_train++;
          }
        }
      } else if (r.kind == KIND_REPLAY) {
        uint16_t f = r.fsn;
        uint16_t fa = age(f, s.head);
        uint16_t issue_start = stands_here ? uint16_t(s.issue - 1) : s.issue;
        if (age(issue_start, s.head) < fa) {
          s.blocks.at(f).replay_ahead = true;
          cov.replay_ahead++;
          if (stands_here) cov.replay_ahead_chosen++;
        } else {
          s.blocks.at(f).replay_ahead = false;
        }
        if (age(s.issue, s.head) > fa) s.issue = f;
        if (stage_here && age(stage.req.fsn, s.head) >= fa) {
          stage.valid = false;
          cov.withdrawn++;
        }
        // A replay at or after the pending position leaves it; an older one replaces it
        bool older = !pend_start[t] || fa < age(pend_fsn[t], s.head) ||
                     (fa == age(pend_fsn[t], s.head) && r.slot < pend_slot[t]);
        if (!older && !s.replay_pending) {
          fault = "testbench sent a replay younger than a pending replay that ended in the same cycle";
          return e;
        }
        if (older) {
          if (s.replay_pending && s.replay_skip) cov.skip_replaced++;
          if (s.replay_pending) cov.replay_older_replaced++;
          s.replay_pending = true;
          s.replay_skip = false;
          s.replay_fsn = f;
          s.replay_slot = r.slot;
        } else {
          cov.replay_younger_kept++;
        }
      } else {
        for (uint16_t x = s.head; x != s.tail; x++) {
          s.blocks.erase(x);
          cov.squashed_blocks++;
        }
        s.tail = s.head;
        s.issue = s.head;
        s.last_valid = false;
        s.replay_pending = false;
        s.replay_skip = false;
        if (stage_here) {
          stage.valid = false;
          cov.withdrawn++;
        }
      }
    }

    // A skip that stood at issue through the cycle steps issue past its block
    for (int t = 0; t < kThreads; t++) {
      ThreadState& s = th[t];
      if (pend_start[t] && pend_slot[t] == 16 && pend_fsn[t] == issue_start[t] && s.replay_pending &&
          s.replay_skip && s.replay_fsn == pend_fsn[t] && s.issue == issue_start[t]) {
        passed[t] = true;
        passed_fsn[t] = s.issue;
        s.issue = uint16_t(s.issue + 1);
        s.replay_pending = false;
        s.replay_skip = false;
        cov.skip_stepped++;
      }
    }

    // Output stage
    if (transfer) stage.valid = false;
    if (chosen && !cancelled) {
      stage.valid = true;
      stage.req = creq;
    }

    // s2 write
    if (in.wr.valid) {
      ThreadState& s = th[in.wr.tid];
      if (occupancy(in.wr.tid) >= uint32_t(share(in.mode, in.wr.tid)) || p.squashes_pipe(in, in.wr.tid)) {
        fault = "testbench wrote a block that the rules forbid";
        return e;
      }
      Block b;
      b.id = next_id++;
      b.start_pc = in.wr.start_pc;
      b.pred = in.wr.pred;
      b.meta = in.wr.meta;
      b.ckpt = in.wr.ckpt;
      b.start_slot = uint32_t(in.wr.start_pc & 15);
      b.end_slot = in.wr.pred.end_slot;
      b.end_rvc = in.wr.pred.end_rvc;
      b.end_type = in.wr.pred.end_type;
      b.taken = in.wr.pred.taken;
      b.next_pc = in.wr.pred.next_pc;
      s.blocks[s.tail] = b;
      s.tail++;
      if (s.tail == 0) cov.wraps[in.wr.tid]++;
      cov.writes++;
    }

    for (int t = 0; t < kThreads; t++) {
      if (occupancy(t) == uint32_t(share(in.mode, t)) && share(in.mode, t) > 0) cov.full_cycles[t]++;
    }
    for (int lane = 0; lane < kLanes; lane++) tr_cur[lane] = tr_next[lane];
    if (rep_next[0].valid && rep_next[1].valid) cov.two_thread_repairs++;
    for (int t = 0; t < kThreads; t++) rep_cur[t] = rep_next[t];
    return e;
  }

 private:
  static void add_event(Plan& p, int t, int ev) {
    p.ev_lo[t][ev]++;
    p.ev_hi[t][ev]++;
  }
};

}  // namespace ftq
