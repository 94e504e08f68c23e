// Top-level harness against the reference model
#include <unistd.h>

#include <cinttypes>
#include <cstdio>
#include <array>
#include <cstdlib>
#include <deque>
#include <exception>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "chj_core_model.h"
#include "chj_directed_cov.h"
#include "chj_directed_stim.h"
#include "chj_func_cov.h"
#include "chj_model.h"
#include "chj_pce_watch.h"
#include "chj_ports.h"
#include "chj_random_stim.h"
#include "chj_reg_map.h"

#ifndef CHJ_MODEL_ONLY
#include "chj_dut.h"
#endif

// Check the software header against the reference model wherever the model has its own constant,
// so that a header that drifts from the model fails the build
static_assert(CHJ_BPU_ID_VALUE == chj::kBpuId, "ID value");
static_assert(CHJ_BPU_ID_DESIGN_VALUE == chj::kBpuIdDesign, "ID design code");
static_assert(CHJ_BPU_ID_MAJOR_VALUE == chj::kBpuIdMajor, "ID major release");
static_assert(CHJ_BPU_ID_MINOR_VALUE == chj::kBpuIdMinor, "ID minor release");
static_assert((chj::PutField(chj::kBpuIdDesign, CHJ_BPU_ID_DESIGN_MASK, CHJ_BPU_ID_DESIGN_SHIFT) |
               chj::PutField(chj::kBpuIdMajor, CHJ_BPU_ID_MAJOR_MASK, CHJ_BPU_ID_MAJOR_SHIFT) |
               chj::PutField(chj::kBpuIdMinor, CHJ_BPU_ID_MINOR_MASK, CHJ_BPU_ID_MINOR_SHIFT)) == chj::kBpuId,
              "ID fields");

static_assert(CHJ_BPU_ID_OFFSET == chj::kAddrId, "ID offset");
static_assert(CHJ_BPU_CTRL_OFFSET == chj::kAddrCtrl, "CTRL offset");
static_assert(CHJ_BPU_STATUS_OFFSET == chj::kAddrStatus, "STATUS offset");
static_assert(CHJ_BPU_FLUSH_OFFSET == chj::kAddrFlush, "FLUSH offset");
static_assert(CHJ_BPU_ERR_OFFSET == chj::kAddrErr, "ERR offset");
static_assert(CHJ_BPU_CNT_CTRL_OFFSET == chj::kAddrCounterCtrl, "CNT_CTRL offset");
static_assert(CHJ_BPU_CNT_T0_OFFSET == chj::kAddrCountersT0, "thread 0 counter offset");
static_assert(CHJ_BPU_CNT_T1_OFFSET == chj::kAddrCountersT1, "thread 1 counter offset");
static_assert(CHJ_BPU_CNT_T1_OFFSET + 4 * CHJ_BPU_CNT_WINDOW == chj::kAddrCountersEnd, "end of the counter windows");
static_assert(CHJ_BPU_CNT_WINDOW == chj::kCounters, "counter window");
static_assert(CHJ_BPU_CNT_COUNT == chj::kCntEvents, "counter count");

static_assert(CHJ_BPU_MODE_SINGLE == chj::kModeSingle, "single mode");
static_assert(CHJ_BPU_MODE_SHARED == chj::kModeShared, "shared mode");
static_assert(CHJ_BPU_MODE_PART == chj::kModePart, "partitioned mode");

static_assert(CHJ_BPU_FLUSH_NONE == chj::kFlushNone, "flush kind none");
static_assert(CHJ_BPU_FLUSH_ALL == chj::kFlushAll, "flush kind all");
static_assert(CHJ_BPU_FLUSH_THREAD == chj::kFlushThread, "flush kind thread");
static_assert(CHJ_BPU_FLUSH_THREAD_PRIV == chj::kFlushThreadPriv, "flush kind thread and privilege");
static_assert(CHJ_BPU_FLUSH_THREAD_ASID == chj::kFlushThreadAsid, "flush kind thread and ASID");

static_assert(CHJ_BPU_ERR_REDIRECT_RANGE_MASK == 1u << chj::kErrRedirectRange, "ERR redirect_range");
static_assert(CHJ_BPU_ERR_RETIRE_RANGE_MASK == 1u << chj::kErrRetireRange, "ERR retire_range");
static_assert(CHJ_BPU_ERR_RETIRE_ORDER_MASK == 1u << chj::kErrRetireOrder, "ERR retire_order");
static_assert(CHJ_BPU_ERR_UPDATE_DROP_MASK == 1u << chj::kErrUpdateDrop, "ERR update_drop");
static_assert(CHJ_BPU_ERR_PCL_TAG_MASK == 1u << chj::kErrPclTag, "ERR pcl_tag");
static_assert(CHJ_BPU_ERR_REDIRECT_RANGE_SHIFT == chj::kErrRedirectRange && CHJ_BPU_ERR_RETIRE_RANGE_SHIFT == chj::kErrRetireRange &&
                  CHJ_BPU_ERR_RETIRE_ORDER_SHIFT == chj::kErrRetireOrder && CHJ_BPU_ERR_UPDATE_DROP_SHIFT == chj::kErrUpdateDrop &&
                  CHJ_BPU_ERR_PCL_TAG_SHIFT == chj::kErrPclTag,
              "ERR shifts");

static_assert(CHJ_BPU_CNT_BLOCKS == chj::kCntBlocks, "counter blocks");
static_assert(CHJ_BPU_CNT_L0_HITS == chj::kCntL0Hits, "counter l0_hits");
static_assert(CHJ_BPU_CNT_OVERRIDES == chj::kCntOverrides, "counter overrides");
static_assert(CHJ_BPU_CNT_REDIR_PREDECODE == chj::kCntRedirPredecode, "counter redir_predecode");
static_assert(CHJ_BPU_CNT_REDIR_EXECUTE == chj::kCntRedirExecute, "counter redir_execute");
static_assert(CHJ_BPU_CNT_REDIR_REPLAY == chj::kCntRedirReplay, "counter redir_replay");
static_assert(CHJ_BPU_CNT_REDIR_START == chj::kCntRedirStart, "counter redir_start");
static_assert(CHJ_BPU_CNT_RETIRED_COND == chj::kCntRetiredCond, "counter retired_cond");
static_assert(CHJ_BPU_CNT_RETIRED_IND == chj::kCntRetiredInd, "counter retired_ind");
static_assert(CHJ_BPU_CNT_RETIRED_RET == chj::kCntRetiredRet, "counter retired_ret");
static_assert(CHJ_BPU_CNT_COND_MISPREDICT == chj::kCntCondMispredict, "counter cond_mispredict");
static_assert(CHJ_BPU_CNT_IND_MISPREDICT == chj::kCntIndMispredict, "counter ind_mispredict");
static_assert(CHJ_BPU_CNT_RET_MISPREDICT == chj::kCntRetMispredict, "counter ret_mispredict");
static_assert(CHJ_BPU_CNT_CHAIN_LAUNCHED == chj::kCntChainLaunched, "counter chain_launched");
static_assert(CHJ_BPU_CNT_CHAIN_COMPLETED == chj::kCntChainCompleted, "counter chain_completed");
static_assert(CHJ_BPU_CNT_CHAIN_ABORTED == chj::kCntChainAborted, "counter chain_aborted");
static_assert(CHJ_BPU_CNT_CHAIN_NO_TRANS == chj::kCntChainNoTrans, "counter chain_no_trans");
static_assert(CHJ_BPU_CNT_PCE_USABLE == chj::kCntPceUsable, "counter pce_usable");
static_assert(CHJ_BPU_CNT_PCE_USED == chj::kCntPceUsed, "counter pce_used");
static_assert(CHJ_BPU_CNT_PCE_CORRECT == chj::kCntPceCorrect, "counter pce_correct");
static_assert(CHJ_BPU_CNT_SNOOPS_DROPPED == chj::kCntSnoopsDropped, "counter snoops_dropped");
static_assert(CHJ_BPU_CNT_UPDATES_DROPPED == chj::kCntUpdatesDropped, "counter updates_dropped");
static_assert(CHJ_BPU_CNT_FTQ_FULL == chj::kCntFtqFull, "counter ftq_full");
static_assert(CHJ_BPU_CNT_WRITE_STOLEN == chj::kCntWriteStolen, "counter write_stolen");
static_assert(CHJ_BPU_CNT_INPUTS_DROPPED == chj::kCntInputsDropped, "counter inputs_dropped");
static_assert(CHJ_BPU_CNT_ERRORS == chj::kCntErrors, "counter errors");
static_assert(CHJ_BPU_CNT_PCL_RSP_DROPPED == chj::kCntPclRspDropped, "counter pcl_rsp_dropped");
static_assert(CHJ_BPU_CNT_PRED_SLOTS == chj::kCntPredSlots, "counter pred_slots");
static_assert(CHJ_BPU_CNT_PCE_WAIT == chj::kCntPceWait, "counter pce_wait");
static_assert(CHJ_BPU_CNT_LEARN_DROPPED == chj::kCntLearnDropped, "counter learn_dropped");
static_assert(CHJ_BPU_CNT_LAUNCH_DROPPED == chj::kCntLaunchDropped, "counter launch_dropped");
static_assert(CHJ_BPU_CNT_LEARN_FILTERED == chj::kCntLearnFiltered, "counter learn_filtered");
static_assert(CHJ_BPU_CNT_IND_MISS_JUMP == chj::kCntIndMissJump, "counter ind_miss_jump");
static_assert(CHJ_BPU_CNT_IND_MISS_UNPREDICTED == chj::kCntIndMissUnpredicted, "counter ind_miss_unpredicted");
static_assert(CHJ_BPU_CNT_IND_MISS_NO_ENTRY == chj::kCntIndMissNoEntry, "counter ind_miss_no_entry");
static_assert(CHJ_BPU_CNT_IND_MISS_NO_RESULT == chj::kCntIndMissNoResult, "counter ind_miss_no_result");
static_assert(CHJ_BPU_CNT_IND_MISS_FSN == chj::kCntIndMissFsn, "counter ind_miss_fsn");
static_assert(CHJ_BPU_CNT_IND_MISS_WAIT_LIMIT == chj::kCntIndMissWaitLimit, "counter ind_miss_wait_limit");
static_assert(CHJ_BPU_CNT_IND_MISS_LOW_CONF == chj::kCntIndMissLowConf, "counter ind_miss_low_conf");
static_assert(CHJ_BPU_CNT_IND_MISS_WRONG == chj::kCntIndMissWrong, "counter ind_miss_wrong");

namespace {

using chj::FetchOut;
using chj::GetField;
using chj::kRegCtrl;
using chj::kRegStatus;
using chj::PortsIn;
using chj::PortsOut;
using chj::RedirectIn;
using chj::RetireIn;

constexpr uint64_t kProgressEvery = 10000;
constexpr size_t kHistory = 8;
constexpr uint64_t kFirstBlockCycle = 2050;
constexpr uint16_t kShareMax = 64;

uint16_t Dist(uint16_t from, uint16_t to) { return static_cast<uint16_t>(to - from); }

std::string Hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof(text), "0x%" PRIx64, value);
  return text;
}

std::string FormatFetch(const FetchOut& f) {
  std::ostringstream s;
  s << "t" << int(f.tid) << " fsn " << f.fsn << " pc " << Hex(f.pc) << " len " << int(f.len)
    << " end " << int(f.end_slot) << " type " << int(f.end_type) << " taken " << f.taken << " next "
    << Hex(f.next_pc);
  return s.str();
}

std::string FormatRedirect(const char* name, const RedirectIn& r, bool execute) {
  std::ostringstream s;
  static const char* kKinds[] = {"mis", "rep", "start", "k3"};
  s << " " << name << "[" << (execute ? kKinds[r.kind & 3U] : "mis") << " t" << int(r.tid) << " "
    << r.fsn << ":" << int(r.slot) << " ty" << int(r.type) << (r.rvc ? " c" : "")
    << (r.taken ? " tk" : "") << " " << Hex(r.pc);
  if (execute) s << " p" << int(r.priv) << " a" << Hex(r.asid);
  s << "]";
  return s.str();
}

std::string FormatInputs(uint64_t cycle, const PortsIn& in) {
  std::ostringstream s;
  s << "  c" << cycle << " rst_n " << in.rst_n << " rdy " << in.fetch_ready << " stall "
    << in.icache_stall[0] << in.icache_stall[1];
  if (in.pd_redirect.valid) s << FormatRedirect("pd", in.pd_redirect, false);
  if (in.ex_redirect.valid) s << FormatRedirect("ex", in.ex_redirect, true);
  for (int lane = 0; lane < chj::kRetireLanes; ++lane) {
    const RetireIn& r = in.retire[lane];
    if (!r.valid) continue;
    s << " ret" << lane << "[t" << int(r.tid) << " " << r.fsn << ":" << int(r.slot) << " ty"
      << int(r.type) << (r.taken ? " tk" : "") << (r.block_end ? " end" : "") << "]";
  }
  if (in.psel) {
    s << " apb[" << (in.penable ? "access " : "setup ") << (in.pwrite ? "wr " : "rd ")
      << Hex(in.paddr);
    if (in.pwrite) s << " " << Hex(in.pwdata) << " strb " << Hex(in.pstrb);
    s << "]";
  }
  return s.str();
}

// Invariants seen from the ports alone: FSN order, replay contents, request stability
class PortChecker {
 public:
  // Returns an empty string, or a description of the broken rule. The mode of the cycle is not
  // a port, so it is taken from the reference model; it decides which cycles belong to a thread.
  std::string Check(const PortsIn& in, const PortsOut& out, uint8_t mode) {
    if (!in.rst_n) {
      *this = PortChecker();
      return {};
    }
    const bool part = mode == chj::kModePart;
    if (part != part_) {
      // A mode change drains the output stages, so nothing is held across it
      presented_ = false;
      for (Held& held : held_) held = Held();
      part_ = part;
    }
    const int owner = static_cast<int>(since_reset_ & 1);
    std::string error = part ? CheckPartitioned(out, owner) : CheckStable(out);
    if (part && error.empty()) {
      Held& held = held_[owner];
      held = Held();
      held.valid = out.fetch.valid && !in.fetch_ready;
      held.req = out.fetch;
    }
    if (error.empty()) ObserveApb(in, out);
    if (error.empty()) error = CheckTransfer(in, out);

    // Apply the retire records and redirects presented in the cycle before, which act in this one
    PortsIn acting = in;
    acting.pd_redirect = registered_.pd_redirect;
    acting.ex_redirect = registered_.ex_redirect;
    acting.retire = registered_.retire;
    registered_.pd_redirect = in.pd_redirect;
    registered_.ex_redirect = in.ex_redirect;
    registered_.retire = in.retire;
    if (error.empty()) error = ApplyRetire(acting);
    bool squashed = false;
    for (int tid = 0; tid < chj::kThreads && error.empty(); ++tid) {
      error = ApplyRedirects(tid, acting, out, squashed, owner);
    }
    presented_ = !part && out.fetch.valid && !in.fetch_ready;
    presented_fetch_ = out.fetch;
    presented_squashed_ = squashed;
    ++since_reset_;
    return error;
  }

  uint64_t resends() const { return resends_; }
  uint64_t blocks_checked() const { return new_blocks_; }
  uint64_t retired() const { return retired_; }

 private:
  struct Seen {
    FetchOut req;
    uint8_t start_slot = 0;
    uint8_t end_len = 2;

    // A block chosen for the fetch port before its truncation keeps its old end
    bool stale_ok = false;
    FetchOut stale;
  };

  struct ThreadCheck {
    uint16_t head = 0;
    uint16_t next = 0;
    std::deque<Seen> blocks;  // transferred blocks from the head on
    int last_slot = -1;
    bool replay_pending = false;
    uint16_t replay_fsn = 0;
    uint8_t replay_slot = 0;
    bool expect_pc_valid = false;
    uint64_t expect_pc = 0;

    // A replay ahead of the issue point leaves the block already chosen on its way
    bool skip_valid = false;
    uint16_t skip_fsn = 0;
  };

  enum class Flight { kYes, kNo, kUnknown };

  // Partitioned mode: a thread's request held in its own output stage between its own cycles
  struct Held {
    bool valid = false;
    bool squashed = false;       // by a redirect in the thread's own cycle
    bool squashed_late = false;  // by a redirect in the other thread's cycle
    FetchOut req;
  };

  std::string CheckPartitioned(const PortsOut& out, int owner) {
    const FetchOut& o = out.fetch;
    if (o.valid && (o.tid & 1) != owner) {
      return "fetch request {" + FormatFetch(o) + "} shown in a cycle of thread " + std::to_string(owner) +
             " in partitioned mode";
    }
    const Held& held = held_[owner];
    if (!held.valid) return {};
    const FetchOut& p = held.req;
    if (held.squashed_late) {
      if (o.valid) {
        return "fetch request {" + FormatFetch(p) + "} was squashed in the other thread's cycle, but {" +
               FormatFetch(o) + "} follows it in the thread's next own cycle";
      }
      return {};
    }
    if (held.squashed) return {};
    if (!o.valid || o.fsn != p.fsn || o.pc != p.pc || o.len != p.len || o.taken != p.taken ||
        o.end_slot != p.end_slot || o.end_type != p.end_type || o.next_pc != p.next_pc) {
      return "fetch request {" + FormatFetch(p) + "} changed before its transfer to {" +
             (o.valid ? FormatFetch(o) : std::string("not valid")) + "} in the thread's next own cycle";
    }
    return {};
  }

  Flight InFlight(int tid, uint16_t fsn) const {
    const ThreadCheck& t = threads_[tid];
    const uint16_t d = Dist(t.head, fsn);
    if (d < t.blocks.size()) return Flight::kYes;
    if (since_reset_ < kFirstBlockCycle) return Flight::kNo;
    if (tid == 1 && mode_certain_ && mode_ == 0) return Flight::kNo;
    if (d >= kShareMax) return Flight::kNo;
    return Flight::kUnknown;
  }

  std::string CheckStable(const PortsOut& out) {
    if (!presented_) return {};
    const FetchOut& p = presented_fetch_;
    if (presented_squashed_) {
      if (out.fetch.valid && out.fetch.tid == p.tid) {
        return "fetch request {" + FormatFetch(p) + "} was squashed by a redirect but {" +
               FormatFetch(out.fetch) + "} of the same thread follows it";
      }
      return {};
    }
    const FetchOut& o = out.fetch;
    if (!o.valid || o.tid != p.tid || o.fsn != p.fsn || o.pc != p.pc || o.len != p.len ||
        o.taken != p.taken || o.end_slot != p.end_slot || o.end_type != p.end_type ||
        o.next_pc != p.next_pc) {
      return "fetch request {" + FormatFetch(p) + "} changed before its transfer to {" +
             (o.valid ? FormatFetch(o) : std::string("not valid")) + "}";
    }
    return {};
  }

  // Follow the mode from CTRL writes and STATUS reads
  void ObserveApb(const PortsIn& in, const PortsOut& out) {
    if (!(in.psel && in.penable && out.pready) || out.pslverr) return;
    if (in.pwrite && in.paddr == kRegCtrl) {
      const uint8_t request = (in.pstrb & 1U) ? static_cast<uint8_t>(GetField(in.pwdata, CHJ_BPU_CTRL_MODE_REQ_MASK, CHJ_BPU_CTRL_MODE_REQ_SHIFT))
                                             : ctrl_req_;
      if (request != ctrl_req_ || (mode_certain_ && request != mode_)) mode_certain_ = false;
      ctrl_req_ = request;
    }
    if (!in.pwrite && in.paddr == kRegStatus) {
      const bool pending =
          GetField(out.prdata, CHJ_BPU_STATUS_MODE_PENDING_MASK, CHJ_BPU_STATUS_MODE_PENDING_SHIFT) != 0;
      if (!pending) {
        mode_certain_ = true;
        mode_ = GetField(out.prdata, CHJ_BPU_STATUS_MODE_MASK, CHJ_BPU_STATUS_MODE_SHIFT);
      }
    }
  }

  std::string CheckTransfer(const PortsIn& in, const PortsOut& out) {
    if (!(out.fetch.valid && in.fetch_ready)) return {};
    const FetchOut& f = out.fetch;
    const int tid = f.tid & 1;
    ThreadCheck& t = threads_[tid];
    const int slot = f.pc & 15U;
    const int end_len = static_cast<int>(f.len) - (static_cast<int>(f.end_slot) - slot);
    if (f.end_slot < slot || end_len < 1 || end_len > 2 || (f.end_type == chj::kBrNone && end_len != 2)) {
      return "fetch request {" + FormatFetch(f) + "} has a length that fits no end";
    }
    const bool skipped = t.skip_valid && f.fsn == t.skip_fsn;
    t.skip_valid = false;
    if (skipped) {
      const Seen& stored = t.blocks[Dist(t.head, f.fsn)];
      if (f.end_slot != stored.req.end_slot || f.next_pc != stored.req.next_pc) {
        return "block {" + FormatFetch(f) + "} sent before a replay point differs from {" +
               FormatFetch(stored.req) + "}";
      }
      ++resends_;
      return {};
    }
    if (f.fsn != t.next) {
      return "thread " + std::to_string(tid) + " transferred FSN " + std::to_string(f.fsn) +
             " where FSN " + std::to_string(t.next) + " was due";
    }
    const uint16_t index = Dist(t.head, f.fsn);
    if (index < t.blocks.size()) {
      // A block sent again after a replay
      Seen& stored = t.blocks[index];
      FetchOut expected = stored.req;
      if (t.replay_pending && f.fsn == t.replay_fsn) {
        expected.pc = (expected.pc & ~15ULL) | t.replay_slot;
        expected.len = static_cast<uint8_t>(expected.end_slot - t.replay_slot + stored.end_len);
        t.replay_pending = false;
      }
      auto same = [&f](const FetchOut& e) {
        return f.pc == e.pc && f.len == e.len && f.taken == e.taken && f.end_slot == e.end_slot &&
               f.end_type == e.end_type && f.next_pc == e.next_pc;
      };
      const bool stale = stored.stale_ok && same(stored.stale);
      stored.stale_ok = false;
      if (!same(expected) && !stale) {
        return "replayed block {" + FormatFetch(f) + "} differs from the stored block {" +
               FormatFetch(expected) + "}";
      }
      ++resends_;
    } else {
      if (t.expect_pc_valid && f.pc != t.expect_pc) {
        return "block {" + FormatFetch(f) + "} does not start at " + Hex(t.expect_pc) +
               ", where the previous block or redirect of its thread leads";
      }
      Seen seen;
      seen.req = f;
      seen.start_slot = static_cast<uint8_t>(slot);
      seen.end_len = static_cast<uint8_t>(end_len);
      t.blocks.push_back(seen);
      t.expect_pc_valid = true;
      t.expect_pc = f.next_pc;
      ++new_blocks_;
    }
    ++t.next;
    return {};
  }

  std::string ApplyRetire(const PortsIn& in) {
    for (int lane = 0; lane < chj::kRetireLanes; ++lane) {
      const RetireIn& r = in.retire[lane];
      if (!r.valid) continue;
      const int tid = r.tid & 1;
      ThreadCheck& t = threads_[tid];
      if (r.fsn != t.head) continue;
      const Flight flight = InFlight(tid, r.fsn);
      if (flight == Flight::kUnknown) {
        return "retire record of thread " + std::to_string(tid) + " at FSN " + std::to_string(r.fsn) +
               " names a block that may be in flight but was never transferred; the checker cannot decide it";
      }
      if (flight == Flight::kNo) continue;
      if (t.last_slot >= 0 && r.slot <= t.last_slot) continue;
      t.last_slot = r.slot;
      if (!r.block_end) continue;
      if (t.replay_pending && t.replay_fsn == t.head) t.replay_pending = false;
      t.blocks.pop_front();
      ++t.head;
      t.last_slot = -1;
      ++retired_;
      if (Dist(t.head, t.next) > kShareMax) {
        return "thread " + std::to_string(tid) + " retired block " + std::to_string(r.fsn) +
               " before it was sent again after a replay";
      }
    }
    return {};
  }

  std::string ApplyRedirects(int tid, const PortsIn& in, const PortsOut& out, bool& squashed, int owner) {
    ThreadCheck& t = threads_[tid];
    struct Candidate {
      bool valid = false;
      bool in_range = false;
      bool execute = false;
      RedirectIn r;
    } pd, ex;
    if (in.pd_redirect.valid && (in.pd_redirect.tid & 1) == tid) {
      pd.valid = true;
      pd.r = in.pd_redirect;
      pd.r.kind = chj::kRedirMispredict;
    }
    if (in.ex_redirect.valid && (in.ex_redirect.tid & 1) == tid) {
      ex.valid = true;
      ex.execute = true;
      ex.r = in.ex_redirect;
    }
    const bool dropped_thread = tid == 1 && mode_certain_ && mode_ == 0;
    for (Candidate* c : {&pd, &ex}) {
      if (!c->valid || dropped_thread) continue;
      if (c->r.kind == chj::kRedirStart) {
        c->in_range = true;
        continue;
      }
      if (c->r.kind > chj::kRedirStart) continue;
      const Flight flight = InFlight(tid, c->r.fsn);
      if (flight == Flight::kUnknown) {
        return "redirect of thread " + std::to_string(tid) + " at FSN " + std::to_string(c->r.fsn) +
               " names a block that may be in flight but was never transferred; the checker cannot decide it";
      }
      if (flight == Flight::kNo) continue;
      const Seen& b = t.blocks[Dist(t.head, c->r.fsn)];
      c->in_range = c->r.slot >= b.start_slot && c->r.slot <= b.req.end_slot;
    }

    // Choose the winner: a start, else the older (FSN, slot), ties to execute
    const Candidate* win = nullptr;
    if (ex.in_range && ex.r.kind == chj::kRedirStart) {
      win = &ex;
    } else if (pd.in_range && ex.in_range) {
      const uint32_t pd_age = (static_cast<uint32_t>(Dist(t.head, pd.r.fsn)) << 4) | pd.r.slot;
      const uint32_t ex_age = (static_cast<uint32_t>(Dist(t.head, ex.r.fsn)) << 4) | ex.r.slot;
      win = pd_age < ex_age ? &pd : &ex;
    } else if (pd.in_range) {
      win = &pd;
    } else if (ex.in_range) {
      win = &ex;
    }
    if (win == nullptr) return {};
    const RedirectIn& r = win->r;
    bool presented_here = out.fetch.valid && !in.fetch_ready && (out.fetch.tid & 1) == tid;
    uint16_t presented_d = Dist(t.head, out.fetch.fsn);
    Held& held = held_[tid];
    if (part_) {
      presented_here = held.valid && !held.squashed && !held.squashed_late;
      presented_d = Dist(t.head, held.req.fsn);
    }
    // Mark the held request of the thread squashed, and by which cycle
    auto squash = [&]() {
      squashed = true;
      if (!part_) return;
      if (tid == owner) {
        held.squashed = true;
      } else {
        held.squashed_late = true;
      }
    };

    if (r.kind == chj::kRedirStart) {
      t.blocks.clear();
      t.next = t.head;
      t.last_slot = -1;
      t.replay_pending = false;
      t.expect_pc_valid = mode_certain_ || tid == 0;
      t.expect_pc = r.pc;
      if (presented_here) squash();
      return {};
    }
    const uint16_t d = Dist(t.head, r.fsn);
    if (r.kind == chj::kRedirMispredict) {
      Seen& b = t.blocks[d];
      bool presented_f = out.fetch.valid && (out.fetch.tid & 1) == tid && out.fetch.fsn == r.fsn;
      if (part_ && !presented_f && held.valid && held.req.fsn == r.fsn) presented_f = true;
      const FetchOut& shown = (part_ && !(out.fetch.valid && (out.fetch.tid & 1) == tid)) ? held.req : out.fetch;
      if (Dist(t.head, t.next) <= d || presented_f) {
        b.stale_ok = true;
        b.stale = presented_f ? shown : b.req;
        if (!presented_f && t.replay_pending && t.replay_fsn == r.fsn) {
          b.stale.pc = (b.stale.pc & ~15ULL) | t.replay_slot;
          b.stale.len = static_cast<uint8_t>(b.stale.end_slot - t.replay_slot + b.end_len);
        }
      }
      b.req.end_slot = r.slot;
      b.req.end_type = r.type;
      b.req.taken = r.taken;
      b.req.next_pc = r.pc;
      b.end_len = r.type == chj::kBrNone ? 2 : (r.rvc ? 1 : 2);
      b.req.len = static_cast<uint8_t>(r.slot - b.start_slot + b.end_len);
      t.blocks.erase(t.blocks.begin() + d + 1, t.blocks.end());
      if (Dist(t.head, t.next) > d + 1) t.next = static_cast<uint16_t>(r.fsn + 1);
      if (t.replay_pending && Dist(t.head, t.replay_fsn) > d) t.replay_pending = false;
      t.expect_pc_valid = true;
      t.expect_pc = r.pc;
      if (presented_here && presented_d > d) squash();
      return {};
    }
    for (size_t i = d; i < t.blocks.size(); ++i) t.blocks[i].stale_ok = false;
    if (Dist(t.head, t.next) < d) {
      t.skip_valid = true;
      t.skip_fsn = t.next;
    }
    t.next = r.fsn;
    t.replay_pending = true;
    t.replay_fsn = r.fsn;
    t.replay_slot = r.slot;
    if (presented_here && presented_d >= d) squash();
    return {};
  }

  ThreadCheck threads_[chj::kThreads];
  Held held_[chj::kThreads];
  PortsIn registered_;
  bool part_ = false;
  uint64_t since_reset_ = 0;
  bool presented_ = false;
  bool presented_squashed_ = false;
  FetchOut presented_fetch_;
  bool mode_certain_ = true;
  uint8_t mode_ = 0;
  uint8_t ctrl_req_ = 0;
  uint64_t resends_ = 0;
  uint64_t new_blocks_ = 0;
  uint64_t retired_ = 0;
};

// Every window of 32 cycles in which a thread wants a slot in every cycle charges it at least
// 15 cycles. A cycle charged to the thread counts as wanted, because the second cycle of its own
// two-cycle slot serves it without a request. The wants and charges are the reference model's,
// so this checks the arbitration rule of the specification, and the design follows it through
// the port comparison.
class CreditFloorChecker {
 public:
  std::string Check(const PortsIn& in, const chj::BpuModel& model, uint64_t cycle) {
    if (!in.rst_n) {
      *this = CreditFloorChecker();
      return {};
    }
    const chj::SmtArb& arb = model.arbiter();
    for (int t = 0; t < chj::kThreads; ++t) {
      charges_[t] = (charges_[t] << 1) | (arb.charged(t) ? 1u : 0u);
      run_[t] = arb.wanted(t) || arb.charged(t) ? run_[t] + 1 : 0;
      request_run_[t] = arb.requested(t) || arb.charged(t) ? request_run_[t] + 1 : 0;
      const int charged = __builtin_popcount(charges_[t]);

      // Note the lowest charge of windows with a request in every cycle, held cycles included
      if (request_run_[t] >= kWindow && charged < lowest_requested_[t]) lowest_requested_[t] = charged;
      if (run_[t] < kWindow) continue;
      ++windows_[t];
      if (charged == chj::kCreditMin) ++at_floor_[t];
      if (charged < lowest_[t]) lowest_[t] = charged;
      if (charged < chj::kCreditMin) {
        return "thread " + std::to_string(t) + " wanted a slot in every cycle of the window ending in cycle " +
               std::to_string(cycle) + " and was charged in " + std::to_string(charged) + " of 32";
      }
    }
    return {};
  }

  std::string Summary() const {
    std::ostringstream s;
    for (int t = 0; t < chj::kThreads; ++t) {
      s << (t == 0 ? "" : ", ") << "thread " << t << " " << windows_[t] << " full windows, " << at_floor_[t]
        << " at 15";
      if (windows_[t] > 0) s << ", lowest " << lowest_[t];
      if (lowest_requested_[t] <= 32) s << ", lowest with a request in every cycle " << lowest_requested_[t];
    }
    return s.str();
  }
  uint64_t at_floor(int tid) const { return at_floor_[tid]; }

 private:
  static constexpr uint64_t kWindow = 32;
  std::array<uint32_t, chj::kThreads> charges_{};
  std::array<uint64_t, chj::kThreads> run_{};
  std::array<uint64_t, chj::kThreads> windows_{};
  std::array<uint64_t, chj::kThreads> at_floor_{};
  std::array<int, chj::kThreads> lowest_{{32, 32}};
  std::array<uint64_t, chj::kThreads> request_run_{};
  std::array<int, chj::kThreads> lowest_requested_{{33, 33}};
};

// Both slot choices read the stall hints of the previous cycle, so a request that is first
// presented in cycle d was chosen in d - 1 for a thread whose hint was low in d - 2. In
// partitioned mode a thread's request is compared with its own previous cycle, d - 2.
class StallHintChecker {
 public:
  std::string Check(const PortsIn& in, const PortsOut& out, uint8_t mode, uint64_t cycle) {
    if (!in.rst_n) {
      *this = StallHintChecker();
      return {};
    }
    const bool part = mode == chj::kModePart;
    std::string error;
    const FetchOut& f = out.fetch;
    if (f.valid) {
      const int tid = f.tid & 1;
      const Shown& before = part ? own_[tid] : any_;
      const bool fresh = !before.valid || before.transferred || !Same(before.req, f);
      if (fresh) {
        ++choices_;
        if (stall_[1][tid]) {
          ++blocked_;
          error = "request {" + FormatFetch(f) + "} first presented in cycle " + std::to_string(cycle) +
                  " was chosen while thread " + std::to_string(tid) + "'s stall hint of the cycle before was high";
        }
      }
    }

    // Remember what was shown and the hints of the last two cycles
    Shown now;
    now.valid = f.valid;
    now.transferred = f.valid && in.fetch_ready;
    now.req = f;
    if (part) {
      if (part_ != part) any_ = Shown();
      own_[cycle & 1] = now;
    } else {
      own_ = {};
      any_ = now;
    }
    part_ = part;
    stall_[1] = stall_[0];
    stall_[0] = in.icache_stall;
    return error;
  }

  uint64_t choices() const { return choices_; }

 private:
  struct Shown {
    bool valid = false;
    bool transferred = false;
    FetchOut req;
  };

  static bool Same(const FetchOut& a, const FetchOut& b) {
    return a.tid == b.tid && a.fsn == b.fsn && a.pc == b.pc && a.len == b.len && a.taken == b.taken &&
           a.end_slot == b.end_slot && a.end_type == b.end_type && a.next_pc == b.next_pc;
  }

  Shown any_;
  std::array<Shown, chj::kThreads> own_{};
  bool part_ = false;
  std::array<std::array<bool, chj::kThreads>, 2> stall_{};
  uint64_t choices_ = 0;
  uint64_t blocked_ = 0;
};

// Thread 0's fetch and pre-computation transfers with their cycles
class StreamRecorder {
 public:
  void Observe(uint64_t cycle, const PortsIn& in, const PortsOut& out) {
    if (out.fetch.valid && in.fetch_ready && out.fetch.tid == 0) {
      const FetchOut& f = out.fetch;
      std::ostringstream s;
      s << "F " << Hex(f.fsn) << " " << Hex(f.pc) << " " << int(f.len) << " " << int(f.taken) << " "
        << int(f.end_slot) << " " << int(f.end_type) << " " << Hex(f.next_pc);
      lines_.push_back({cycle, s.str()});
    }
    if (out.pcl_req.valid && in.pcl_req_ready && out.pcl_req.tid == 0) {
      const chj::PclReqOut& p = out.pcl_req;
      std::ostringstream s;
      s << "P " << int(p.tag) << " " << int(p.priv) << " " << Hex(p.asid) << " " << Hex(p.addr);
      lines_.push_back({cycle, s.str()});
    }
  }

  // Lines from origin to end, cycles counted from origin. Returns an error text or nothing.
  std::string Write(const std::string& path, int64_t origin, int64_t end) const {
    if (origin < 0) return "stream: the run never showed partitioned mode, so the stream has no start";
    if (end < origin) return "stream: thread 0 never finished its work, so the stream has no end";
    FILE* file = std::fopen(path.c_str(), "w");
    if (file == nullptr) return "stream: cannot write " + path;
    uint64_t fetches = 0;
    uint64_t loads = 0;
    std::fprintf(file, "# thread 0 stream, cycles from the first cycle seen in partitioned mode\n");
    for (const auto& [cycle, text] : lines_) {
      if (static_cast<int64_t>(cycle) < origin || static_cast<int64_t>(cycle) > end) continue;
      std::fprintf(file, "%" PRIu64 " %s\n", cycle - static_cast<uint64_t>(origin), text.c_str());
      ++(text[0] == 'F' ? fetches : loads);
    }
    std::fprintf(file, "%" PRId64 " E\n", end - origin);
    std::fclose(file);
    std::printf("harness: stream of thread 0, %" PRIu64 " fetch and %" PRIu64
                " pre-computation requests from cycle %" PRId64 " to %" PRId64 ", in %s\n",
                fetches, loads, origin, end, path.c_str());
    return {};
  }

 private:
  std::vector<std::pair<uint64_t, std::string>> lines_;
};

// Compare every output with the model, fetch payload only while valid
std::string Compare(const PortsIn& /*in*/, const PortsOut& expected, const PortsOut& seen) {
  std::ostringstream s;
  auto field = [&s](const char* name, uint64_t e, uint64_t v) {
    if (e != v && s.tellp() == 0) s << name << " expected " << Hex(e) << " seen " << Hex(v);
  };
  const bool fetch_differs = expected.fetch.valid || seen.fetch.valid;
  field("o_fetch_valid", expected.fetch.valid, seen.fetch.valid);
  if (expected.fetch.valid && seen.fetch.valid) {
    field("o_fetch_tid", expected.fetch.tid, seen.fetch.tid);
    field("o_fetch_fsn", expected.fetch.fsn, seen.fetch.fsn);
    field("o_fetch_pc", expected.fetch.pc, seen.fetch.pc);
    field("o_fetch_len", expected.fetch.len, seen.fetch.len);
    field("o_fetch_taken", expected.fetch.taken, seen.fetch.taken);
    field("o_fetch_end_slot", expected.fetch.end_slot, seen.fetch.end_slot);
    field("o_fetch_end_type", expected.fetch.end_type, seen.fetch.end_type);
    field("o_fetch_next_pc", expected.fetch.next_pc, seen.fetch.next_pc);
  }
  field("o_pcl_req_valid", expected.pcl_req.valid, seen.pcl_req.valid);
  if (expected.pcl_req.valid && seen.pcl_req.valid) {
    field("o_pcl_req_tag", expected.pcl_req.tag, seen.pcl_req.tag);
    field("o_pcl_req_tid", expected.pcl_req.tid, seen.pcl_req.tid);
    field("o_pcl_req_priv", expected.pcl_req.priv, seen.pcl_req.priv);
    field("o_pcl_req_asid", expected.pcl_req.asid, seen.pcl_req.asid);
    field("o_pcl_req_addr", expected.pcl_req.addr, seen.pcl_req.addr);
  }
  // The APB outputs come from flops and are 0 outside the completing cycle, so every cycle counts
  field("o_pready", expected.pready, seen.pready);
  field("o_pslverr", expected.pslverr, seen.pslverr);
  field("o_prdata", expected.prdata, seen.prdata);
  if (s.tellp() != 0 && fetch_differs) {
    s << " (fetch expected " << (expected.fetch.valid ? "{" + FormatFetch(expected.fetch) + "}" : "none")
      << ", seen " << (seen.fetch.valid ? "{" + FormatFetch(seen.fetch) + "}" : "none") << ")";
  }
  if (s.tellp() != 0 && (expected.pcl_req.valid || seen.pcl_req.valid)) {
    auto request = [](const chj::PclReqOut& r) {
      if (!r.valid) return std::string("none");
      return "{tag " + std::to_string(r.tag) + " t" + std::to_string(r.tid) + " priv " + std::to_string(r.priv) +
             " asid " + std::to_string(r.asid) + " addr " + Hex(r.addr << 3) + "}";
    };
    s << " (pre-computation request expected " << request(expected.pcl_req) << ", seen " << request(seen.pcl_req)
      << ")";
  }
  return s.str();
}

struct Options {
  std::string test;
  uint64_t seed = 1;
  uint64_t cycles = 0;
  std::string trace;
  bool model_only = false;
  std::string stream;
  std::string cover;
  std::vector<std::string> plusargs;
};

void Usage() {
  std::fprintf(stderr,
               "usage: chj_harness --test NAME --seed N --cycles N [--trace FILE] [--stream FILE] "
               "[--cover NAME=MIN,...] [--model-only] [+verilator+...]\ntests:");
  for (const std::string& name : chj::TestNames()) std::fprintf(stderr, " %s", name.c_str());
  for (const std::string& name : chj::DirectedTestNames()) std::fprintf(stderr, " %s", name.c_str());
  for (const std::string& name : chj::CoverageTestNames()) std::fprintf(stderr, " %s", name.c_str());
  std::fprintf(stderr, "\n");
}

bool ParseOptions(int argc, char** argv, Options& options) {
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    auto value = [&](std::string& out) {
      if (i + 1 >= argc) return false;
      out = argv[++i];
      return true;
    };
    std::string text;
    if (arg == "--test") {
      if (!value(options.test)) return false;
    } else if (arg == "--seed") {
      if (!value(text)) return false;
      options.seed = std::strtoull(text.c_str(), nullptr, 0);
    } else if (arg == "--cycles") {
      if (!value(text)) return false;
      options.cycles = std::strtoull(text.c_str(), nullptr, 0);
    } else if (arg == "--trace") {
      if (!value(options.trace)) return false;
    } else if (arg == "--stream") {
      if (!value(options.stream)) return false;
    } else if (arg == "--cover") {
      if (!value(options.cover)) return false;
    } else if (chj::is_core_option(arg)) {
      if (!value(text)) return false;
    } else if (arg == "--model-only") {
      options.model_only = true;
    } else if (!arg.empty() && arg[0] == '+') {
      options.plusargs.push_back(arg);
    } else {
      return false;
    }
  }
  return !options.test.empty() && options.cycles > 0;
}

#ifndef CHJ_MODEL_ONLY
// Waveforms go next to the harness executable, in the build folder
std::string TracePath(const std::string& name) {
  std::string base = name.substr(name.find_last_of('/') == std::string::npos ? 0 : name.find_last_of('/') + 1);
  char exe[4096];
  const ssize_t length = readlink("/proc/self/exe", exe, sizeof(exe) - 1);
  if (length <= 0) return base;
  exe[length] = '\0';
  std::string dir(exe);
  return dir.substr(0, dir.find_last_of('/') + 1) + base;
}
#endif

}  // namespace

int RunHarness(int argc, char** argv) {
  Options options;
  if (!ParseOptions(argc, argv, options)) {
    Usage();
    return 2;
  }
  chj::StimKnobs knobs;
  const bool directed = chj::IsDirectedTest(options.test);
  std::unique_ptr<chj::Stimulus> closure = directed ? nullptr : chj::MakeCoverageStimulus(options.test, options.seed);
  if (!directed && !closure && !chj::KnobsForTest(options.test, knobs) && !chj::CoverageKnobs(options.test, knobs)) {
    std::fprintf(stderr, "harness: unknown test %s\n", options.test.c_str());
    Usage();
    return 2;
  }
  const std::string tag = options.test + " seed " + std::to_string(options.seed);

  // Build the stimulus, the model and the design
  chj::BpuModel model;
  chj::RandomStimulus random_stimulus(knobs, options.seed);
  std::unique_ptr<chj::Stimulus> core =
      directed  ? std::make_unique<chj::DirectedStimulus>(options.test, options.seed, model)
      : closure ? std::move(closure)
                : chj::make_core_stimulus(argc, argv, options.seed);
  chj::Stimulus& stimulus = core ? *core : random_stimulus;
  std::vector<std::string> plusargs = options.plusargs;
  if (knobs.random_init || stimulus.random_init()) {
    plusargs.push_back("+verilator+rand+reset+2");
    plusargs.push_back("+verilator+seed+" + std::to_string(options.seed % 0x7FFFFFFF + 1));
  }
#ifdef CHJ_MODEL_ONLY
  if (!options.model_only) {
    std::fprintf(stderr, "harness: built without the design, run with --model-only\n");
    return 2;
  }
#else
  std::unique_ptr<chj::Dut> dut;
  if (!options.model_only) {
    std::string trace;
    if (!options.trace.empty()) {
      trace = TracePath(options.trace);
      std::printf("harness: waveform %s\n", trace.c_str());
    }
    dut.reset(new chj::Dut(plusargs, trace));
  }
#endif
  std::printf("harness: %s, %s, watchdog %" PRIu64 " cycles\n", tag.c_str(),
              options.model_only ? "model only" : "design against model", options.cycles);

  PortChecker checker;
  StallHintChecker stall_checker;
  CreditFloorChecker floor_checker;
  chj::FuncCoverage coverage;
  StreamRecorder stream;
  chj::PceWatch watch;
  watch.Require(options.cover.empty() ? knobs.cover : options.cover);
  struct Past {
    uint64_t cycle;
    PortsIn in;
    PortsOut seen;
    bool seen_valid;
  };
  std::deque<Past> history;
  PortsOut previous;
  std::string failure;
  uint64_t cycle = 0;
  uint64_t transfers = 0;
  for (;; ++cycle) {
    if (stimulus.done()) break;
    if (cycle >= options.cycles) {
      failure = "watchdog: the test's work was not finished after " + std::to_string(cycle) +
                " cycles (" + stimulus.summary() + ")";
      break;
    }

    // Drive, evaluate the design, step the model
    PortsIn in;
    stimulus.drive(cycle, previous, in);
    history.push_back({cycle, in, PortsOut(), false});
    if (history.size() > kHistory) history.pop_front();
    const uint64_t model_cycle = model.cycle();
    const uint8_t mode = model.mode();
    watch.Before(model);
    const PortsOut expected = model.step(in);
    watch.After(model, in, expected);
    PortsOut seen = expected;
#ifndef CHJ_MODEL_ONLY
    if (dut) {
      dut->Apply(in);
      seen = dut->Read();
    }
#endif

    // Compare, then check the port invariants
    std::string error;
    if (!options.model_only) {
      error = Compare(in, expected, seen);
      if (!error.empty()) error = "mismatch: " + error;
    }
    if (error.empty()) {
      error = checker.Check(in, seen, mode);
      if (!error.empty()) error = "invariant: " + error;
    }
    if (error.empty()) {
      error = stall_checker.Check(in, seen, mode, model_cycle);
      if (!error.empty()) error = "stall hint: " + error;
    }
    if (error.empty()) {
      error = floor_checker.Check(in, model, model_cycle);
      if (!error.empty()) error = "credit floor: " + error;
    }
    if (error.empty() && !watch.failure().empty()) error = "model: " + watch.failure();
    if (!error.empty()) {
      std::ostringstream s;
      s << "cycle " << cycle << " (cycle " << model_cycle << " after reset): " << error;
      failure = s.str();
      break;
    }
    coverage.Observe(in, seen, model, mode);
    history.back().seen = seen;
    history.back().seen_valid = true;
    if (seen.fetch.valid && in.fetch_ready) ++transfers;
    if (!options.stream.empty() && in.rst_n) stream.Observe(cycle, in, seen);
    stimulus.observe(cycle, in, seen);
#ifndef CHJ_MODEL_ONLY
    if (dut) dut->Tick();
#endif
    previous = seen;
    if ((cycle + 1) % kProgressEvery == 0) {
      std::printf("harness: cycle %" PRIu64 ", %" PRIu64 " transfers, %s\n", cycle + 1, transfers,
                  stimulus.summary().c_str());
      std::fflush(stdout);
    }
  }
#ifndef CHJ_MODEL_ONLY
  if (dut) dut->Finish();
#endif

  // Report the pre-computation cover points, failing on a minimum not reached
  std::string cover_error;
  std::printf("harness: %s\n", watch.Report(&cover_error).c_str());
  if (failure.empty() && !cover_error.empty()) failure = "cover: " + cover_error;

  // Write thread 0's stream; a run that cannot say where it starts or ends fails
  if (failure.empty() && !options.stream.empty()) {
    failure = stream.Write(options.stream, stimulus.stream_origin(), stimulus.stream_end());
  }

  // Print the functional coverage bins of the run
  for (int t = 0; t < chj::kThreads; ++t) coverage.CountFloor(t, floor_checker.at_floor(t));
  coverage.Print();

  if (!failure.empty()) {
    std::printf("harness: %s\n", failure.c_str());
    std::printf("harness: last %zu cycles of inputs:\n", history.size());
    for (const Past& past : history) {
      std::string line = FormatInputs(past.cycle, past.in);
      if (past.seen_valid && past.seen.fetch.valid) line += " => fetch {" + FormatFetch(past.seen.fetch) + "}";
      std::printf("%s\n", line.c_str());
    }
    std::printf("FAIL %s after %" PRIu64 " cycles: %s\n", tag.c_str(), cycle, failure.c_str());
    return 1;
  }
  std::printf("harness: credit windows: %s\n", floor_checker.Summary().c_str());
  std::printf("PASS %s, %" PRIu64 " cycles, %" PRIu64 " transfers, %" PRIu64 " blocks sent again, %s\n",
              tag.c_str(), cycle, transfers, checker.resends(), stimulus.summary().c_str());
  return 0;
}

int main(int argc, char** argv) {
  try {
    return RunHarness(argc, argv);
  } catch (const std::exception& error) {
    std::printf("FAIL %s\n", error.what());
    return 1;
  }
}
