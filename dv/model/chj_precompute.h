// Chojnice-BPU model pre-computation path
#pragma once

#include <array>
#include <cstdint>

#include "chj_model_types.h"

namespace chj {

class ApbRegs;
class Ftq;
class IsoCtrl;
class PredPipe;

// Sizes
constexpr int kProducerWindow = 16;
constexpr int kDepSets = 64;
constexpr int kDepWays = 4;
constexpr int kChains = 8;
constexpr int kChainLoads = 4;
constexpr int kStrideEntries = 32;
constexpr int kPotEntries = 32;
constexpr int kPotInstances = 8;
constexpr int kPbtEntries = 32;
constexpr int kLearnQueueDepth = 8;
constexpr int kLearnUrgent = 4;
constexpr int kPclQueueDepth = 2;
constexpr int kLaunchPerLane = 2;
constexpr int kAddrGens = 2;
constexpr uint8_t kConfident = 2;
constexpr uint8_t kConfMax = 3;

// 10-bit PC hash of the dependence predictor, stride table and PBT
inline uint16_t DepHash(uint64_t pc) {
  return static_cast<uint16_t>(((pc & 0x3FFu) ^ ((pc >> 10) & 0x3FFu) ^ ((pc >> 20) & 0x3FFu) ^
                                ((pc >> 30) & 0xFFu)) &
                               0x3FFu);
}

// Dependence table set of a producer hash
inline int DepSet(uint16_t hash, uint8_t tid, uint8_t mode) {
  if (mode == kModePart) return ((tid & 1) << 5) | (hash & 0x1F);
  return hash & 0x3F;
}

// Stride table entry of a producer hash
inline int StrideIndex(uint16_t hash, uint8_t tid, uint8_t mode) {
  if (mode == kModePart) return ((tid & 1) << 4) | (hash & 0xF);
  return hash & 0x1F;
}

inline int PbtIndex(uint16_t hash, uint8_t tid, uint8_t mode) {
  if (mode == kModePart) return ((tid & 1) << 4) | (hash & 0xF);
  return hash & 0x1F;
}

// Tags keep the index bit that partitioned mode drops, so they are the same in every mode
inline uint8_t DepTag(uint16_t hash) { return static_cast<uint8_t>((hash >> 5) & 0x1F); }
inline uint8_t StrideTag(uint16_t hash) { return static_cast<uint8_t>((hash >> 4) & 0x3F); }
inline uint8_t PbtTag(uint16_t hash) { return static_cast<uint8_t>((hash >> 4) & 0x3F); }

inline uint64_t SignExtend12(uint16_t imm) {
  const uint64_t value = imm & 0xFFFu;
  return (value & 0x800u) != 0 ? value | ~uint64_t{0xFFF} : value;
}

// Halfword PC as a 64-bit byte address
inline uint64_t PcToVa(uint64_t pc) {
  const uint64_t byte = (pc & kPcMask) << 1;
  return ((pc >> (kPcBits - 1)) & 1) != 0 ? byte | ~((uint64_t{1} << (kPcBits + 1)) - 1) : byte;
}

// A pre-computed value is a target only when bits 63 to 38 agree
inline bool PceTargetOk(uint64_t value) {
  const uint64_t top = value >> kPcBits;
  return top == 0 || top == (uint64_t{1} << (64 - kPcBits)) - 1;
}

enum DepKind : uint8_t { kDepL2L = 0, kDepL2J = 1 };

struct DepLink {
  bool valid = false;
  uint8_t kind = kDepL2L;
  Context ctx;
  uint8_t ptag = 0;    // producer hash bits 9:5
  uint16_t chash = 0;  // consumer hash
  uint16_t offset = 0;  // 12 bits
  uint8_t conf = 0;
};

using DepRow = std::array<DepLink, kDepWays>;

struct LearnReq {
  uint8_t kind = kDepL2L;
  Context ctx;
  uint16_t phash = 0;
  uint16_t chash = 0;
  uint16_t offset = 0;
};

// Doubleword snoop in P1 or P2
struct SnoopRec {
  bool valid = false;
  uint8_t tid = 0;
  Context ctx;
  uint16_t fsn = 0;
  uint64_t pc = 0;
  uint16_t hash = 0;
  uint64_t addr = 0;
  uint64_t base = 0;
  uint16_t imm = 0;
  uint64_t value = 0;
  DepRow links{};  // P2 only: ways whose tag and context match, as read in P1
};

struct PbtResult {
  bool valid = false;
  uint64_t target = 0;
  uint64_t opc = 0;
  uint16_t ofsn = 0;
};

struct PbtEntry {
  bool valid = false;
  uint8_t tag = 0;
  Context ctx;
  uint8_t conf = 0;
  PbtResult simple;
  PbtResult lookahead;
};

struct PotInstance {
  bool valid = false;
  uint16_t fsn = 0;
};

struct PotEntry {
  bool valid = false;
  uint64_t opc = 0;
  Context ctx;
  std::array<PotInstance, kPotInstances> inst{};
};

struct PceComplete {
  bool valid = false;
  uint16_t jalr_hash = 0;
  Context ctx;
  bool lookahead = false;
  PbtResult result;
};

// Correspondence check of the block in s2
struct PceS2Check {
  bool applies = false;  // the final end is a jalr or indirect call
  bool wait = false;     // before the no-wait mark and the squash are applied
  uint8_t wait_mask = 0;
  PceMeta meta;
};

// Signals between the pre-computation units and the rest of one cycle
struct PceWires {
  bool pcl_idle = true;
  std::array<bool, kThreads> waiting{};
  std::array<bool, kThreads> nowait{};
  std::array<bool, kThreads> limit_mark{};
  PceS2Check s2;
  bool wait_squash = false;
  uint8_t wait_tid = 0;
  std::array<bool, kRetireLanes> trains{};
  PceComplete complete;
  uint8_t chain_end = 0;
};

// Control fields read at the start of the cycle
struct PceCtrl {
  bool pce_en = true;
  bool lookahead_en = true;
  uint8_t conf_threshold = 2;
  uint8_t wait_limit = 4;
};

// Quarter of the FSN range that a thread scrubs in a cycle starting with this tail, or -1
inline int ScrubQuarter(uint16_t tail) {
  if ((tail & 0x3FFF) != 0x3FFF) return -1;
  return (static_cast<uint16_t>(tail + 1) >> 14) & 3;
}

// Redirect drop rule for a position (FSN, slot) of the redirect's thread
bool RedirectDrops(const Redirect& redirect, uint16_t fsn, uint8_t slot, uint16_t head,
                   uint16_t tail, bool context_change_drops_all);

// Producer windows, dependence table, learning queues and the snoop stages P0 and P1
class DependencePredictor {
 public:
  // A link of the load's own launch read that was saturated (conf 3) when the load was inserted
  struct SaturatedLink {
    bool valid = false;
    uint8_t kind = kDepL2L;
    uint16_t chash = 0;
    uint16_t offset = 0;
  };
  struct WindowEntry {
    bool valid = false;
    Context ctx;
    uint16_t hash = 0;
    uint64_t value = 0;
    std::array<SaturatedLink, kDepWays> saturated{};
  };
  struct Window {
    std::array<WindowEntry, kProducerWindow> entry{};
    int next = 0;  // slot of the next insert, the oldest entry
  };
  struct LearnQueue {
    std::array<LearnReq, kLearnQueueDepth> entry{};
    int count = 0;
  };
  // Learning request with its producer's window entry, taken in the cycle after its lookup
  struct PendingRequest {
    uint8_t tid = 0;
    LearnReq request;
    WindowEntry producer;
    bool forwarded = false;  // the producer is lane 0's load of the same P1
  };
  struct PendingRequests {
    std::array<PendingRequest, kSnoopLanes + kRetireLanes> entry{};
    int count = 0;
  };

  void Reset();
  bool Idle() const;
  const DepRow& ReadSet(int set) const { return table_[set & (kDepSets - 1)]; }

  // The shared read port goes to learning ahead of the chains in this cycle
  bool LearnUrgent(const CycleWires& wires) const;
  void Evaluate(const PortsIn& in, CycleWires& wires, const Ftq& ftq, bool port_taken);
  void Commit();

  // P1 records of this cycle with their launch reads, for P2 in the next cycle
  const std::array<SnoopRec, kSnoopLanes>& launch() const { return launch_; }

  const Window& window(int tid) const { return windows_[tid & 1]; }
  const DepLink& link(int set, int way) const { return table_[set][way]; }
  const LearnQueue& learn_queue(int tid) const { return queues_[tid & 1]; }
  const std::array<SnoopRec, kSnoopLanes>& p1() const { return p1_; }
  const PendingRequests& pending() const { return pending_; }

 private:
  static int FindProducer(const Window& window, const Context& ctx, uint64_t value);
  static void Insert(Window& window, const SnoopRec& snoop, const DepRow& row);
  static bool Filtered(const WindowEntry& producer, const LearnReq& request);
  void Learn(CycleWires& wires, uint8_t tid, const LearnReq& request);

  std::array<Window, kThreads> windows_{};
  std::array<FlopClear, kThreads> flop_clear_{};
  std::array<bool, kThreads> hold_{};
  int table_write_alloc_ = -1;
  std::array<Window, kThreads> windows_next_{};
  std::array<DepRow, kDepSets> table_{};
  bool table_write_ = false;
  int table_write_set_ = 0;
  DepRow table_write_row_{};
  std::array<LearnQueue, kThreads> queues_{};
  std::array<LearnQueue, kThreads> queues_next_{};
  uint8_t last_learn_ = 1;
  uint8_t last_learn_next_ = 1;
  std::array<SnoopRec, kSnoopLanes> p1_{};
  std::array<SnoopRec, kSnoopLanes> p1_next_{};
  PendingRequests pending_{};
  PendingRequests pending_next_{};
  std::array<SnoopRec, kSnoopLanes> launch_{};
  bool clear_ = false;
};

// Chain table, address generators, stride table, request queues and the tagged port
class PrecomputeEngine {
 public:
  enum class Phase : uint8_t { kFree, kWantLoad, kQueued, kLoad, kHoldValue, kWaitComplete };
  struct Chain {
    Phase phase = Phase::kFree;
    bool aborted = false;
    uint8_t tid = 0;
    Context ctx;
    uint64_t opc = 0;
    uint16_t ofsn = 0;
    uint16_t ohash = 0;
    uint16_t asid = 0;
    bool lookahead = false;
    uint64_t value = 0;      // loaded value, or the target while waiting to complete
    uint64_t load_addr = 0;  // address of the wanted load
    bool load_steps = false;  // the wanted load follows the next link and needs its read
    uint8_t loads = 0;
    bool outstanding = false;
    bool need_read = false;
    uint16_t read_hash = 0;
    bool next_known = false;
    DepLink next;
    uint16_t jalr_hash = 0;
    bool Valid() const { return phase != Phase::kFree; }
  };
  struct Request {
    uint8_t tag = 0;
    uint8_t tid = 0;
    uint8_t priv = 0;
    uint16_t asid = 0;
    uint64_t addr = 0;  // doubleword address VA[63:3]
    uint64_t push_cycle = 0;
  };
  struct Queue {
    std::array<Request, kPclQueueDepth> entry{};
    int count = 0;
  };
  struct StrideEntry {
    bool valid = false;
    uint8_t tag = 0;
    Context ctx;
    uint64_t addr = 0;
    int16_t stride = 0;
    uint8_t conf = 0;
  };
  // Shared-port read of a chain, granted in one cycle and used in the next
  struct LinkRead {
    bool valid = false;
    int chain = 0;
    DepRow row{};
  };
  struct Response {
    bool valid = false;
    bool outstanding = false;
    uint8_t tag = 0;
    uint8_t status = 0;
    uint64_t data = 0;
  };

  void Reset();
  bool Idle() const;
  void Evaluate(const PortsIn& in, CycleWires& wires, const DependencePredictor& dep,
                const Ftq& ftq, const IsoCtrl& iso, const PceCtrl& ctrl);
  void Commit();

  // Lowest chain that needs the shared read port at the start of the cycle, or -1. In
  // partitioned mode only the chains of the cycle's owner are served.
  int ReadRequest(uint8_t mode, uint8_t cycle_tid) const;
  PclReqOut Presented(uint8_t mode, uint8_t cycle_tid) const;
  static DepLink ChooseLink(const DepRow& row, uint16_t hash, const Context& ctx, bool lookahead,
                            uint16_t ohash);

  const Chain& chain(int index) const { return chains_[index]; }
  const Queue& queue(int tid) const { return queues_[tid & 1]; }
  const StrideEntry& stride(int index) const { return stride_[index]; }
  const LinkRead& link_read() const { return read_; }
  const std::array<SnoopRec, kSnoopLanes>& p2() const { return p2_; }

 private:
  int PresentedThread(uint8_t mode, uint8_t cycle_tid) const;

  std::array<Chain, kChains> chains_{};
  std::array<bool, kStrideEntries> stride_clear_{};
  std::array<bool, kStrideEntries> stride_alloc_{};
  std::array<Chain, kChains> chains_next_{};
  std::array<Queue, kThreads> queues_{};
  std::array<Queue, kThreads> queues_next_{};
  std::array<StrideEntry, kStrideEntries> stride_{};
  std::array<StrideEntry, kStrideEntries> stride_next_{};
  std::array<SnoopRec, kSnoopLanes> p2_{};
  std::array<SnoopRec, kSnoopLanes> p2_next_{};
  Response response_;
  Response response_next_;
  LinkRead read_;
  LinkRead read_next_;
};

// POT, PBT, confidence, wait rule and wraparound scrub
class Correspondence {
 public:
  void Reset();
  void Begin(CycleWires& wires, const PredPipe& pipe, const Ftq& ftq,
             const PrecomputeEngine& pce, const PceCtrl& ctrl) const;
  void Evaluate(CycleWires& wires, const Ftq& ftq, const PceCtrl& ctrl, bool walk_clear);
  void Commit();

  const PotEntry& pot(int index) const { return pot_[index]; }
  const PbtEntry& pbt(int index) const { return pbt_[index]; }
  uint8_t pot_pointer() const { return pointer_; }
  uint8_t pot_thread_pointer(int tid) const { return thread_pointer_[tid & 1]; }
  bool waiting(int tid) const { return waiting_[tid & 1]; }
  bool nowait(int tid) const { return nowait_[tid & 1]; }
  bool limit_mark(int tid) const { return limit_mark_[tid & 1]; }
  uint8_t wait_mask(int tid) const { return wait_mask_[tid & 1]; }

 private:
  int FindPot(uint64_t opc, const Context& ctx) const;

  std::array<PotEntry, kPotEntries> pot_{};
  std::array<PotEntry, kPotEntries> pot_next_{};
  uint8_t pointer_ = 0;
  uint8_t pointer_next_ = 0;
  std::array<uint8_t, kThreads> thread_pointer_{};
  std::array<uint8_t, kThreads> thread_pointer_next_{};
  std::array<bool, kPotEntries> pot_clear_{};
  std::array<bool, kPotEntries> pot_alloc_{};
  std::array<bool, kPbtEntries> pbt_clear_{};
  std::array<bool, kPbtEntries> pbt_reset_{};
  std::array<PbtEntry, kPbtEntries> pbt_{};
  std::array<PbtEntry, kPbtEntries> pbt_next_{};
  std::array<bool, kThreads> waiting_{};
  std::array<uint8_t, kThreads> wait_mask_{};
  std::array<uint64_t, kThreads> wait_end_{};
  std::array<bool, kThreads> nowait_{};
  std::array<bool, kThreads> limit_mark_{};
  std::array<bool, kThreads> limit_mark_next_{};
  std::array<bool, kThreads> waiting_next_{};
  std::array<uint8_t, kThreads> wait_mask_next_{};
  std::array<uint64_t, kThreads> wait_end_next_{};
  std::array<bool, kThreads> nowait_next_{};
};

}  // namespace chj
