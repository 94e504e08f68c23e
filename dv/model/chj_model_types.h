// Chojnice-BPU model types
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "chj_ports.h"

namespace chj {

// Geometry
constexpr int kPcBits = 38;
constexpr uint64_t kPcMask = (uint64_t{1} << kPcBits) - 1;
constexpr int kWindowBits = 34;
constexpr uint64_t kWindowMask = (uint64_t{1} << kWindowBits) - 1;
constexpr int kWindowSlots = 16;
constexpr int kFtqDepth = 64;
constexpr int kFtqShareSmt = 32;
constexpr int kL0Entries = 64;
constexpr int kBtbSets = 1024;
constexpr int kBtbWays = 4;
constexpr int kBimRows = 2048;
constexpr int kBranchSlots = 2;
constexpr int kTageTables = 6;
constexpr int kTageRows = 1024;
constexpr int kGhrLength = 512;
constexpr int kHistoryCheckBits = 256;
constexpr int kIttageTables = 4;
constexpr int kIttageRows = 256;
constexpr int kRasDepth = 32;
constexpr int kRasLiveLimit = 30;
constexpr uint8_t kUseAltReset = 8;
constexpr int kWalkRows = 2048;
constexpr int kUpdateQueueDepth = 4;
constexpr int kAllocFilterDepth = 4;
constexpr int kCreditMin = 15;
constexpr int kUrgentBound = 15;
constexpr int kTwoCycleHoldBound = 16;
constexpr int kCidsPerThread = 8;
constexpr int kCounters = 64;
// ID register: design code "CHJ", release 1.0
constexpr uint32_t kBpuIdDesign = 0x43484Au;
constexpr uint32_t kBpuIdMajor = 1;
constexpr uint32_t kBpuIdMinor = 0;
constexpr uint32_t kBpuId = kBpuIdDesign << 8 | kBpuIdMajor << 4 | kBpuIdMinor;
// APB register offsets
constexpr uint16_t kAddrId = 0x000;
constexpr uint16_t kAddrCtrl = 0x004;
constexpr uint16_t kAddrStatus = 0x008;
constexpr uint16_t kAddrFlush = 0x00C;
constexpr uint16_t kAddrErr = 0x010;
constexpr uint16_t kAddrCounterCtrl = 0x014;
constexpr uint16_t kAddrCountersT0 = 0x200;
constexpr uint16_t kAddrCountersT1 = 0x300;
constexpr uint16_t kAddrCountersEnd = 0x400;
constexpr uint8_t kBimCounterReset = 2;
constexpr uint8_t kPrivUser = 0;

enum RedirSource : uint8_t { kSourcePredecode = 0, kSourceExecute = 1 };

// Counter index of each event, LSB first in events_t
enum Counter : uint8_t {
  kCntBlocks = 0,
  kCntL0Hits = 1,
  kCntOverrides = 2,
  kCntRedirPredecode = 3,
  kCntRedirExecute = 4,
  kCntRedirReplay = 5,
  kCntRedirStart = 6,
  kCntRetiredCond = 7,
  kCntRetiredInd = 8,
  kCntRetiredRet = 9,
  kCntCondMispredict = 10,
  kCntIndMispredict = 11,
  kCntRetMispredict = 12,
  kCntChainLaunched = 13,
  kCntChainCompleted = 14,
  kCntChainAborted = 15,
  kCntChainNoTrans = 16,
  kCntPceUsable = 17,
  kCntPceUsed = 18,
  kCntPceCorrect = 19,
  kCntSnoopsDropped = 20,
  kCntUpdatesDropped = 21,
  kCntFtqFull = 22,
  kCntWriteStolen = 23,
  kCntInputsDropped = 24,
  kCntErrors = 25,
  kCntPclRspDropped = 26,
  kCntPredSlots = 27,
  kCntPceWait = 28,
  kCntLearnDropped = 29,
  kCntLaunchDropped = 30,
  kCntLearnFiltered = 31,
  kCntIndMissJump = 32,
  kCntIndMissUnpredicted = 33,
  kCntIndMissNoEntry = 34,
  kCntIndMissNoResult = 35,
  kCntIndMissFsn = 36,
  kCntIndMissWaitLimit = 37,
  kCntIndMissLowConf = 38,
  kCntIndMissWrong = 39,
  kCntEvents = 40
};

// Indirect-miss cause recorded in s2 for a block that ends in a jalr or indirect call
enum IndMissCause : uint8_t {
  kMissNone = 0,
  kMissWrong,
  kMissLowConf,
  kMissWaitLimit,
  kMissNoEntry,
  kMissNoResult,
  kMissFsn
};

enum ErrorBit : uint8_t {
  kErrRedirectRange = 0,
  kErrRetireRange = 1,
  kErrRetireOrder = 2,
  kErrUpdateDrop = 3,
  kErrPclTag = 4
};

// Address helpers
inline uint64_t PcWindow(uint64_t pc) { return (pc >> 4) & kWindowMask; }
inline uint8_t PcSlot(uint64_t pc) { return static_cast<uint8_t>(pc & 0xF); }
inline uint64_t WindowPc(uint64_t window, unsigned slot) {
  return ((window << 4) | (slot & 0xF)) & kPcMask;
}
inline uint64_t NextWindowPc(uint64_t pc) { return WindowPc(PcWindow(pc) + 1, 0); }

inline bool IsUnconditional(uint8_t type) { return type >= kBrJal && type <= kBrIcall; }
inline bool IsIndirectJump(uint8_t type) { return type == kBrJalr || type == kBrIcall; }
inline bool IsCall(uint8_t type) { return type == kBrCall || type == kBrIcall; }

// Halfword address after a branch at a slot of a window
inline uint64_t ReturnAddress(uint64_t window, unsigned slot, bool rvc) {
  return (window * kWindowSlots + (slot & 0xF) + (rvc ? 1u : 2u)) & kPcMask;
}

// Sequence number age, modulo 2^16 against the thread head
inline uint16_t FsnOffset(uint16_t fsn, uint16_t head) { return static_cast<uint16_t>(fsn - head); }
inline bool FsnInFlight(uint16_t fsn, uint16_t head, uint16_t tail) {
  return FsnOffset(fsn, head) < FsnOffset(tail, head);
}

inline uint8_t ReqLength(uint8_t start_slot, uint8_t end_slot, bool end_rvc, uint8_t end_type) {
  const unsigned end_length = end_type == kBrNone ? 2u : (end_rvc ? 1u : 2u);
  return static_cast<uint8_t>((32u + (end_slot & 0xFu) - (start_slot & 0xFu) + end_length) & 0x1Fu);
}

struct Context {
  uint8_t tid = 0;
  uint8_t priv = 0;
  uint8_t cid = 0;
  uint8_t Packed() const {
    return static_cast<uint8_t>(((tid & 1) << 5) | ((priv & 3) << 3) | (cid & 7));
  }
  bool operator==(const Context& other) const { return Packed() == other.Packed(); }
  bool operator!=(const Context& other) const { return !(*this == other); }
};

// Package hashes
inline uint16_t BtbSet(uint64_t pc, uint8_t tid, uint8_t mode) {
  const uint64_t window = PcWindow(pc);
  if (mode == kModePart) return static_cast<uint16_t>(((tid & 1u) << 9) | (window & 0x1FFu));
  return static_cast<uint16_t>(window & 0x3FFu);
}

// Window bit 9 heads the tag, because the partitioned set gives it up
inline uint32_t BtbTag(uint64_t pc) {
  const uint64_t window = PcWindow(pc);
  const uint32_t fold = static_cast<uint32_t>(((window >> 10) & 0xFFFFu) ^ ((window >> 26) & 0xFFu));
  return static_cast<uint32_t>(((window >> 9) & 1u) << 16) | fold;
}

inline uint16_t BimIndex(uint64_t pc, const Context& ctx, uint8_t mode) {
  const uint32_t hash = static_cast<uint32_t>((pc & 0x3FFu) ^ ((pc >> 10) & 0x3FFu));
  const uint32_t top = mode == kModeSingle ? static_cast<uint32_t>((pc >> 20) & 1u) : (ctx.tid & 1u);
  const uint32_t privileged = (ctx.priv & 3) != kPrivUser ? 1u : 0u;
  return static_cast<uint16_t>((top << 10) | (((hash >> 1) & 0x1FFu) << 1) | privileged);
}

inline uint16_t L0Tag(uint64_t pc) {
  return static_cast<uint16_t>((pc & 0xFFFFu) ^ ((pc >> 16) & 0xFFFFu) ^ ((pc >> 32) & 0x3Fu));
}

// Selection of a selective walk
enum FlushKind : uint8_t {
  kFlushNone = 0,
  kFlushAll = 1,
  kFlushThread = 2,
  kFlushThreadPriv = 3,
  kFlushThreadAsid = 4
};

struct FlushSel {
  uint8_t kind = kFlushThread;
  uint8_t tid = 0;
  uint8_t priv = 0;
  uint8_t cid = 0;
};

// Entry of thread sel.tid, and of its privilege or context ID for kinds 3 and 4
inline bool SelMatch(const FlushSel& sel, bool valid, const Context& ctx) {
  if (!valid || (ctx.tid & 1) != (sel.tid & 1)) return false;
  if (sel.kind == kFlushThreadPriv) return (ctx.priv & 3) == (sel.priv & 3);
  if (sel.kind == kFlushThreadAsid) return (ctx.cid & 7) == (sel.cid & 7);
  return true;
}

// Flop clear of one thread's selective walk, in the walk's cycle w
struct FlopClear {
  bool valid = false;
  FlushSel sel;
};

struct BlockPred {
  uint8_t end_slot = 15;
  bool end_rvc = false;
  uint8_t end_type = kBrNone;
  bool taken = false;
  uint64_t next_pc = 0;
  uint8_t hist_cnt = 0;
  uint8_t hist_dir = 0;
  bool operator==(const BlockPred& other) const {
    return end_slot == other.end_slot && end_rvc == other.end_rvc && end_type == other.end_type &&
           taken == other.taken && next_pc == other.next_pc && hist_cnt == other.hist_cnt &&
           hist_dir == other.hist_dir;
  }
  bool operator!=(const BlockPred& other) const { return !(*this == other); }
};

// Default block of an L0 miss
inline BlockPred FallThrough(uint64_t pc) {
  BlockPred pred;
  pred.next_pc = NextWindowPc(pc);
  return pred;
}

// Folded global history of one TAGE table
struct TageFold {
  uint16_t idx = 0;   // 10 bits
  uint16_t tag = 0;   // 11 bits
  uint16_t tag2 = 0;  // 9 bits
  bool operator==(const TageFold& other) const {
    return idx == other.idx && tag == other.tag && tag2 == other.tag2;
  }
  bool operator!=(const TageFold& other) const { return !(*this == other); }
};

// History checkpoint: pointer, path history and folds, never the buffer
struct HistCkpt {
  uint16_t ptr = 0;  // 9 bits
  uint64_t phr = 0;
  std::array<TageFold, kTageTables> fold{};
  bool operator==(const HistCkpt& other) const {
    return ptr == other.ptr && phr == other.phr && fold == other.fold;
  }
  bool operator!=(const HistCkpt& other) const { return !(*this == other); }
};

// Speculative return-stack pointers, 6 bits each
struct RasCkpt {
  bool top_valid = false;
  uint8_t top = 0;
  uint8_t alloc = 0;
  uint8_t depth = 0;
  bool operator==(const RasCkpt& other) const {
    return top_valid == other.top_valid && top == other.top && alloc == other.alloc &&
           depth == other.depth;
  }
  bool operator!=(const RasCkpt& other) const { return !(*this == other); }
};

// State before a block and the block's own predicted conditionals
struct Ckpt {
  uint64_t window = 0;
  uint8_t cond_cnt = 0;
  std::array<uint8_t, kBranchSlots> cond_slot{};
  std::array<bool, kBranchSlots> cond_dir{};
  HistCkpt hist;
  RasCkpt ras;
};

struct Repair {
  bool valid = false;
  bool clear = false;  // histories to their reset value, return stack by restore and apply
  bool restore = false;
  bool apply = false;
  Ckpt ckpt;
  uint8_t slot = 0;
  uint8_t type = kBrNone;
  bool rvc = false;
  bool taken = false;
  uint64_t new_pc = 0;
};

struct RasPred {
  bool valid = false;
  uint64_t pc = 0;
};

struct TageEntry {
  bool valid = false;
  uint16_t tag = 0;
  Context ctx;
  uint8_t ctr = 0;  // 3 bits
  uint8_t u = 0;    // 2 bits
  bool operator==(const TageEntry& other) const {
    return valid == other.valid && tag == other.tag && ctx == other.ctx && ctr == other.ctr &&
           u == other.u;
  }
  bool operator!=(const TageEntry& other) const { return !(*this == other); }
};

struct TageSlotMeta {
  bool provider_valid = false;
  uint8_t provider = 0;
  uint8_t provider_ctr = 0;
  uint8_t provider_u = 0;
  bool alt_dir = false;
};

struct TageMeta {
  std::array<uint16_t, kTageTables> idx{};
  std::array<uint16_t, kTageTables> tag{};
  std::array<TageSlotMeta, kBranchSlots> slot{};
};

struct IttageCtrl {
  bool valid = false;
  uint16_t tag = 0;  // 10 bits
  Context ctx;
  uint8_t conf = 0;  // 2 bits
  bool u = false;
  bool operator==(const IttageCtrl& other) const {
    return valid == other.valid && tag == other.tag && ctx == other.ctx && conf == other.conf &&
           u == other.u;
  }
  bool operator!=(const IttageCtrl& other) const { return !(*this == other); }
};

struct IttageMeta {
  std::array<uint16_t, kIttageTables> idx{};
  std::array<uint16_t, kIttageTables> tag{};
  bool provider_valid = false;
  uint8_t provider = 0;
  uint8_t provider_conf = 0;
  bool provider_u = false;
};

// Whole-entry writes of the tagged tables, one index per table for both slots
struct TageWrite {
  std::array<std::array<bool, kTageTables>, kBranchSlots> we{};
  std::array<uint16_t, kTageTables> idx{};
  std::array<std::array<TageEntry, kTageTables>, kBranchSlots> data{};
  bool Any() const {
    for (const auto& slot : we) {
      for (bool bit : slot) {
        if (bit) return true;
      }
    }
    return false;
  }
};

struct IttageWrite {
  std::array<bool, kIttageTables> ctrl_we{};
  std::array<bool, kIttageTables> target_we{};
  std::array<uint16_t, kIttageTables> idx{};
  std::array<IttageCtrl, kIttageTables> ctrl{};
  uint64_t target = 0;
  bool Any() const {
    for (int j = 0; j < kIttageTables; ++j) {
      if (ctrl_we[j] || target_we[j]) return true;
    }
    return false;
  }
};

struct BtbEntry {
  bool valid = false;
  uint32_t tag = 0;  // 17 bits
  Context ctx;
  uint8_t slot = 0;
  bool rvc = false;
  uint8_t type = kBrNone;
  uint64_t target = 0;
};

struct BtbWayMeta {
  bool valid = false;
  bool hit = false;
  uint8_t slot = 0;
  bool rvc = false;
  uint8_t type = kBrNone;
};

struct BtbHit {
  bool valid = false;
  uint8_t way = 0;
  uint8_t slot = 0;
  bool rvc = false;
  uint8_t type = kBrNone;
  uint64_t target = 0;
};

struct BtbResponse {
  std::array<BtbHit, kBtbWays> hits{};
  std::array<BtbWayMeta, kBtbWays> ways{};
};

struct BimRow {
  bool valid = false;
  Context ctx;
  std::array<uint8_t, kBranchSlots> ctr{};
  bool operator==(const BimRow& other) const {
    return valid == other.valid && ctx == other.ctx && ctr == other.ctr;
  }
  bool operator!=(const BimRow& other) const { return !(*this == other); }
};

// Pre-computation result recorded with a block
struct PceMeta {
  bool usable = false;
  bool used = false;
  bool lookahead = false;
  uint8_t pbt_idx = 0;
  uint64_t target = 0;
  uint8_t miss_cause = kMissNone;
  uint8_t end_slot = 0;
  bool ittage_agree = false;
};

struct Meta {
  uint8_t epoch = 0;
  Context ctx;
  uint64_t start_pc = 0;
  std::array<BtbWayMeta, kBtbWays> btb{};
  uint16_t bim_idx = 0;
  BimRow bim_row;
  std::array<bool, kBranchSlots> cond_valid{};
  std::array<uint8_t, kBranchSlots> cond_slot{};
  std::array<bool, kBranchSlots> cond_dir{};
  TageMeta tage;
  IttageMeta ittage;
  PceMeta pce;
};

struct TrainRecord {
  bool valid = false;
  RetireIn rec;
  Meta meta;
  uint8_t start_slot = 0;
  bool redirected = false;
  uint8_t redirect_slot = 0;
  bool ras_push = false;
};

struct BtbWrite {
  uint8_t way_mask = 0;
  uint16_t set = 0;
  std::array<BtbEntry, kBtbWays> data{};
};

struct BimWrite {
  bool we = false;
  uint16_t idx = 0;
  BimRow row;
};

// Allocation of one TAGE slot, done in the second cycle of a two-cycle write slot
struct TageAlloc {
  bool valid = false;
  uint8_t first = 0;  // shortest candidate table
  bool outcome = false;
};

struct IttageAlloc {
  bool valid = false;
  uint8_t first = 0;
  uint64_t target = 0;
};

struct UpdateEntry {
  BtbWrite btb;
  BimWrite bim;
  Context ctx;
  TageWrite tage;
  std::array<TageAlloc, kBranchSlots> tage_alloc{};
  std::array<uint16_t, kTageTables> tage_tag{};
  IttageWrite ittage;
  IttageAlloc ittage_alloc;
  std::array<uint16_t, kIttageTables> ittage_tag{};
  bool TwoCycle() const {
    return tage_alloc[0].valid || tage_alloc[1].valid || ittage_alloc.valid;
  }
};

// Redirect as accepted, one per thread and cycle
struct Redirect {
  bool valid = false;
  uint8_t tid = 0;
  uint8_t kind = kRedirMispredict;
  uint8_t source = kSourcePredecode;
  uint16_t fsn = 0;
  uint8_t slot = 0;
  uint8_t type = kBrNone;
  bool rvc = false;
  bool taken = false;
  uint64_t new_pc = 0;
  bool ctx_change = false;
  Context ctx;
};

struct FtqWrite {
  bool valid = false;
  uint8_t tid = 0;
  uint16_t fsn = 0;
  uint64_t start_pc = 0;
  BlockPred pred;
  Meta meta;
  Ckpt ckpt;
};

struct L0Write {
  bool valid = false;
  uint8_t tid = 0;
  uint8_t mode = kModeSingle;
  bool hit = false;
  uint8_t idx = 0;
  uint64_t pc = 0;
  Context ctx;
  BlockPred pred;
};

struct SlotGrant {
  bool pred_valid = false;
  uint8_t pred_tid = 0;
  bool write_valid = false;
  uint8_t write_tid = 0;
  bool write_first = false;
  bool walk_valid = false;
  uint8_t walk_tid = 0;
  bool walk_first = false;
};

// History writers of one cycle, already masked by the pipe
struct HistUpdate {
  bool valid = false;
  uint8_t tid = 0;
  HistCkpt ckpt;  // override only
  BlockPred pred;
};

// s2 block written into the FTQ, as the return stack sees it
struct RasUpdate {
  bool valid = false;
  uint8_t tid = 0;
  Context ctx;
  uint64_t window = 0;
  BlockPred pred;
};

enum class EventKind : uint8_t {
  kBlockPredicted,
  kOverride,
  kRedirectAccepted,
  kRedirectDropped,
  kRetireAccepted,
  kRetireDropped,
  kTrainingDropped,
  kTrainingWrite,
  kUpdateDropped,
  kFetchChosen,
  kFetchAccepted,
  kFetchWithdrawn,
  kWalkStarted,
  kWalkDone,
  kSelectiveWalkRequested,
  kSelectiveWalkRead,
  kSelectiveWalkWrite,
  kSelectiveWalkDone,
  kFlushAccepted,
  kLearnRequest
};

enum class DropReason : uint8_t {
  kNone,
  kRange,
  kOrder,
  kSingleMode,
  kOtherSourceWon,
  kEpoch,
  kWalk,
  kQueueFull,
  kFiltered
};

struct Event {
  EventKind kind = EventKind::kBlockPredicted;
  uint64_t cycle = 0;
  uint8_t tid = 0;
  uint16_t fsn = 0;
  uint8_t slot = 0;
  uint8_t lane = 0;
  uint8_t source = kSourcePredecode;
  uint8_t redirect_kind = kRedirMispredict;
  DropReason reason = DropReason::kNone;
  uint64_t pc = 0;
  BlockPred pred;
  BlockPred s0_pred;
  bool l0_hit = false;
  bool block_end = false;
  bool forwarded = false;  // learning request whose producer is lane 0's load of its P1
  uint16_t btb_set = 0;
  uint8_t way_mask = 0;
  bool bim_we = false;
  uint16_t bim_idx = 0;
  uint8_t mode = kModeSingle;
  FlushSel sel;
};

struct PceWires;

// Signals of one cycle, computed from the state at its start
struct CycleWires {
  uint64_t cycle = 0;
  uint8_t mode = kModeSingle;
  bool walk_active = false;
  bool walk_start = false;
  bool walk_clear = false;  // first cycle of a clean walk
  uint8_t cycle_tid = 0;    // owner of the cycle in partitioned mode
  std::array<bool, kThreads> pred_enable{};
  std::array<bool, kThreads> hold{};           // selective walk pending or running
  std::array<bool, kThreads> queue_clear{};    // cycle a+2 of a selective walk
  std::array<FlopClear, kThreads> flop_clear{};  // cycle a+3
  std::array<bool, kThreads> walk_request{};
  std::array<bool, kRetireLanes> rec_trains{};  // training-stage record trains
  std::array<uint16_t, kThreads> head_after_retire{};
  std::array<Redirect, kThreads> redirect{};
  SlotGrant grant;
  FtqWrite ftq_write;
  HistUpdate hist_s0;
  HistUpdate hist_override;
  RasUpdate ras_s2;
  std::array<bool, kThreads> overridden{};
  std::array<std::array<uint8_t, kCounters>, kThreads> events{};
  uint8_t errors_set = 0;
  std::vector<Event>* log = nullptr;
  PceWires* pce = nullptr;

  void Count(uint8_t tid, Counter counter) { ++events[tid & 1][counter]; }
  void Flag(ErrorBit bit) { errors_set = static_cast<uint8_t>(errors_set | (1u << bit)); }
  bool Squashes(uint8_t tid) const {
    return redirect[tid & 1].valid && redirect[tid & 1].kind != kRedirReplay;
  }
  void Log(Event event) {
    event.cycle = cycle;
    if (log != nullptr) log->push_back(event);
  }
};

}  // namespace chj
