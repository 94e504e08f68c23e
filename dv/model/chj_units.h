// Chojnice-BPU model units
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "chj_model_types.h"
#include "chj_precompute.h"

namespace chj {

class Btb;
class Bimodal;
class Ftq;
class History;
class Ittage;
class ReturnStack;
class TageTagged;
class IsoCtrl;
class L0Btb;
class PredPipe;
class SmtArb;
class Train;

// L0 BTB, flops, written from s2 on an override
class L0Btb {
 public:
  struct Entry {
    bool valid = false;
    Context ctx;
    uint16_t tag = 0;
    BlockPred pred;
  };
  struct Lookup {
    bool hit = false;
    uint8_t idx = 0;
    BlockPred pred;
  };

  void Reset();
  Lookup Find(uint64_t pc, const Context& ctx, uint8_t tid, uint8_t mode) const;
  void Write(const L0Write& write);
  void Clear() { clear_pending_ = true; }
  void ClearMatching(const FlushSel& sel);
  void Commit();

  const Entry& entry(int index) const { return entries_[index]; }
  uint8_t pointer() const { return pointer_; }
  uint8_t thread_pointer(int tid) const { return thread_pointer_[tid & 1]; }

 private:
  std::array<Entry, kL0Entries> entries_{};
  uint8_t pointer_ = 0;
  std::array<uint8_t, kThreads> thread_pointer_{};
  bool write_pending_ = false;
  uint8_t write_index_ = 0;
  Entry write_entry_;
  uint8_t pointer_next_ = 0;
  std::array<uint8_t, kThreads> thread_pointer_next_{};
  bool clear_pending_ = false;
  std::array<bool, kL0Entries> flop_clear_{};
};

// Main BTB, four single-port way arrays
class Btb {
 public:
  using Row = std::array<BtbEntry, kBtbWays>;

  void Reset();
  const Row& ReadSet(uint16_t set) const { return rows_[set % kBtbSets]; }
  static BtbResponse Respond(const Row& row, uint64_t pc, const Context& ctx);
  void Write(const BtbWrite& write);
  void Commit();

  const BtbEntry& entry(int set, int way) const { return rows_[set][way]; }

 private:
  std::array<Row, kBtbSets> rows_{};
  bool write_pending_ = false;
  BtbWrite write_;
};

// TAGE bimodal base table
class Bimodal {
 public:
  void Reset();
  const BimRow& Read(uint16_t idx) const { return rows_[idx % kBimRows]; }
  static uint8_t Counter(const BimRow& row, const Context& ctx, int slot);
  void Write(const BimWrite& write);
  void Commit();

  const BimRow& row(int idx) const { return rows_[idx]; }

 private:
  std::array<BimRow, kBimRows> rows_{};
  bool write_pending_ = false;
  BimWrite write_;
};

// TAGE tagged tables and the use-alternate counters
class TageTagged {
 public:
  struct Read {
    std::array<uint16_t, kTageTables> idx{};
    std::array<uint16_t, kTageTables> tag{};
    std::array<std::array<TageEntry, kTageTables>, kBranchSlots> entry{};
  };
  struct Response {
    std::array<bool, kBranchSlots> dir{};
    TageMeta meta;
  };

  void Reset();
  static uint16_t Index(uint64_t pc, const TageFold& fold, uint8_t tid, uint8_t mode);
  static uint16_t Tag(uint64_t pc, const TageFold& fold);
  Read Lookup(uint64_t pc, uint8_t tid, uint8_t mode, const HistCkpt& hist) const;
  static Response Respond(const Read& read, const Context& ctx, const BimRow& bim_row,
                          uint8_t use_alt);
  const TageEntry& entry(int table, int slot, int row) const {
    return rows_[Position(table, slot, row)];
  }
  // Use-alternate counter of a context (thread, privilege and context ID)
  uint8_t use_alt(const Context& ctx) const { return use_alt_[ctx.Packed()]; }
  void StepUseAlt(const Context& ctx, bool up);
  void ResetUseAlt() { use_alt_reset_ = true; }
  void ResetUseAlt(const FlushSel& sel);
  void Write(const TageWrite& write);
  void WalkRow(int row);
  void Commit();

 private:
  static int Position(int table, int slot, int row) {
    return (table * kBranchSlots + slot) * kTageRows + (row % kTageRows);
  }

  std::vector<TageEntry> rows_ = std::vector<TageEntry>(kTageTables * kBranchSlots * kTageRows);
  static constexpr int kContexts = 64;
  std::array<uint8_t, kContexts> use_alt_{};
  std::array<uint8_t, kContexts> use_alt_next_{};
  bool use_alt_reset_ = false;
  std::array<bool, kContexts> use_alt_clear_{};
  bool write_pending_ = false;
  TageWrite write_;
  int walk_row_ = -1;
};

// ITTAGE indirect target tables on the path history
class Ittage {
 public:
  struct Read {
    std::array<uint16_t, kIttageTables> idx{};
    std::array<uint16_t, kIttageTables> tag{};
    std::array<IttageCtrl, kIttageTables> ctrl{};
    std::array<uint64_t, kIttageTables> target{};
  };
  struct Response {
    uint64_t target = 0;
    IttageMeta meta;
  };

  void Reset();
  static uint32_t PathFold(uint64_t phr, int width, int bits);
  static uint16_t Index(uint64_t pc, uint64_t phr, int table, uint8_t tid, uint8_t mode);
  static uint16_t Tag(uint64_t pc, uint64_t phr, int table);
  Read Lookup(uint64_t pc, uint8_t tid, uint8_t mode, uint64_t phr) const;
  static Response Respond(const Read& read, const Context& ctx);
  const IttageCtrl& ctrl(int table, int row) const { return ctrl_[table][row % kIttageRows]; }
  uint64_t target(int table, int row) const { return target_[table][row % kIttageRows]; }
  void Write(const IttageWrite& write);
  void WalkRow(int row);
  void Commit();

 private:
  std::array<std::array<IttageCtrl, kIttageRows>, kIttageTables> ctrl_{};
  std::array<std::array<uint64_t, kIttageRows>, kIttageTables> target_{};
  bool write_pending_ = false;
  IttageWrite write_;
  int walk_row_ = -1;
};

// Speculative global and path histories with their folds
class History {
 public:
  struct Thread {
    std::array<bool, kGhrLength> buffer{};
    HistCkpt state;
    // Bit of a given age, 0 the newest
    bool Bit(int age) const { return buffer[(state.ptr - 1 - age) & (kGhrLength - 1)]; }
  };

  void Reset();
  static void PushBit(Thread& thread, bool bit);
  static void ApplyPrediction(Thread& thread, const BlockPred& pred);
  static void ApplyRepair(Thread& thread, const Repair& repair);
  static TageFold FoldFromBuffer(const Thread& thread, int table);
  void Evaluate(CycleWires& wires, const Ftq& ftq);
  void Commit() { threads_ = next_; }

  const Thread& thread(int tid) const { return threads_[tid & 1]; }

 private:
  std::array<Thread, kThreads> threads_{};
  std::array<Thread, kThreads> next_{};
};

// Per-thread speculative return queue and committed return stack
class ReturnStack {
 public:
  struct QueueEntry {
    bool valid = false;
    uint64_t addr = 0;
    Context ctx;
    bool link_valid = false;
    uint8_t link = 0;
    bool operator==(const QueueEntry& other) const {
      return valid == other.valid && addr == other.addr && ctx == other.ctx &&
             link_valid == other.link_valid && link == other.link;
    }
    bool operator!=(const QueueEntry& other) const { return !(*this == other); }
  };
  struct StackEntry {
    bool valid = false;
    uint64_t addr = 0;
    Context ctx;
  };
  struct Thread {
    std::array<QueueEntry, kRasDepth> queue{};
    std::array<StackEntry, kRasDepth> stack{};
    RasCkpt ptr;
    uint8_t bottom = 0;
    uint8_t cdepth = 0;
    uint8_t cvalid = 0;
    bool Live(uint8_t index) const {
      return ((index - bottom) & 63) < ((ptr.alloc - bottom) & 63);
    }
    int LiveCount() const { return (ptr.alloc - bottom) & 63; }
  };

  void Reset();
  static RasPred Predict(const Thread& thread, const Context& ctx);
  static void Push(Thread& thread, uint64_t addr, const Context& ctx);
  static void Pop(Thread& thread);
  static void Restore(Thread& thread, const RasCkpt& ckpt, bool push = false);
  void Evaluate(CycleWires& wires, const Ftq& ftq, const PredPipe& pipe);
  void WalkClear() { walk_clear_ = true; }
  void Commit();

  const Thread& thread(int tid) const { return threads_[tid & 1]; }

 private:
  std::array<Thread, kThreads> threads_{};
  std::array<Thread, kThreads> next_{};
  bool walk_clear_ = false;
};

// Prediction pipeline s0 to s2 with the thread PC registers
class PredPipe {
 public:
  struct Stage {
    bool valid = false;
    uint8_t tid = 0;
    Context ctx;
    uint64_t pc = 0;
    BlockPred s0_pred;
    bool l0_hit = false;
    uint8_t l0_idx = 0;
    Btb::Row btb_row{};
    BtbResponse btb;
    uint16_t bim_idx = 0;
    BimRow bim_row;
    HistCkpt hist;
    TageTagged::Read tage_read;
    TageTagged::Response tage;
    Ittage::Read ittage_read;
    Ittage::Response ittage;
    bool nowait = false;
    bool limit_mark = false;
  };
  struct ThreadState {
    bool started = false;
    uint64_t pc = 0;
    Context ctx;
    bool recovering = false;
  };

  void Reset();
  void Evaluate(CycleWires& wires, L0Btb& l0, const Btb& btb, const Bimodal& bim,
                const TageTagged& tage, const Ittage& ittage, const History& history,
                const ReturnStack& ras, const Ftq& ftq, const IsoCtrl& iso);
  void Commit();

  static BlockPred FinalPrediction(const Stage& stage, uint8_t epoch, const RasPred& ras_pred,
                                   Meta* meta, Ckpt* ckpt);

  const ThreadState& thread(int tid) const { return threads_[tid]; }
  int Inflight(int tid) const;
  bool Empty() const { return !s1_.valid && !s2_.valid; }
  const Stage& s1() const { return s1_; }
  const Stage& s2() const { return s2_; }

 private:
  std::array<ThreadState, kThreads> threads_{};
  std::array<ThreadState, kThreads> threads_next_{};
  Stage s1_;
  Stage s2_;
  Stage s1_next_;
  Stage s2_next_;
};

// Fetch target queue: pointers, entries, issue, redirects and retire
class Ftq {
 public:
  struct Entry {
    uint64_t start_pc = 0;
    BlockPred pred;
    Meta meta;
    uint8_t start_slot = 0;
    uint8_t end_slot = 15;
    bool end_rvc = false;
    uint8_t end_type = kBrNone;
    bool taken = false;
    uint64_t next_pc = 0;
    bool redirected = false;
    uint8_t redirect_slot = 0;
    Ckpt ckpt;
    bool clear_mark = false;  // predicted before a history clear of its thread
  };
  struct ThreadState {
    uint16_t head = 0;
    uint16_t issue = 0;
    uint16_t tail = 0;
    bool replay_valid = false;
    bool replay_skip = false;
    uint16_t replay_fsn = 0;
    uint8_t replay_slot = 0;
    bool retired_any = false;
    uint8_t last_retired_slot = 0;
  };

  void Reset();
  void EvaluateRetire(const PortsIn& in, CycleWires& wires);
  void EvaluateRedirects(const PortsIn& in, CycleWires& wires, IsoCtrl& iso, const PredPipe& pipe);
  void EvaluateIssue(const PortsIn& in, CycleWires& wires, SmtArb& arb);
  void Commit();

  static int Index(int tid, uint16_t fsn, uint8_t mode);

  const ThreadState& thread(int tid) const { return threads_[tid]; }
  uint16_t Occupancy(int tid) const {
    return static_cast<uint16_t>(threads_[tid].tail - threads_[tid].head);
  }
  bool Empty() const;
  bool StagesEmpty() const { return !stages_[0].valid && !stages_[1].valid; }
  // Output stage of a thread (stage 0 for both threads outside partitioned mode)
  const FetchOut& stage(int index) const { return stages_[index & 1]; }
  // Request on the port in a cycle: the owner's stage in partitioned mode
  const FetchOut& Port(uint8_t mode, uint8_t cycle_tid) const {
    return stages_[mode == kModePart ? cycle_tid & 1 : 0];
  }
  bool stale(int index) const { return stale_[index]; }
  const std::array<TrainRecord, kRetireLanes>& train_out() const { return train_out_; }
  const Repair& repair(int tid) const { return repair_[tid & 1]; }
  const Entry& entry(int index) const { return entries_[index]; }

 private:
  struct Truncation {
    bool valid = false;
    int index = 0;
    uint8_t slot = 0;
    bool rvc = false;
    uint8_t type = kBrNone;
    bool taken = false;
    uint64_t next_pc = 0;
  };

  std::array<Entry, kFtqDepth> entries_{};
  std::array<bool, kFtqDepth> stale_{};
  std::array<bool, kFtqDepth> stale_set_{};
  std::array<bool, kFtqDepth> mark_set_{};
  std::array<ThreadState, kThreads> threads_{};
  std::array<ThreadState, kThreads> threads_next_{};
  std::array<FetchOut, kThreads> stages_{};
  std::array<FetchOut, kThreads> stages_next_{};
  std::array<TrainRecord, kRetireLanes> train_out_{};
  std::array<TrainRecord, kRetireLanes> train_out_next_{};
  std::array<Repair, kThreads> repair_{};
  std::array<Repair, kThreads> repair_next_{};
  bool write_pending_ = false;
  int write_index_ = 0;
  Entry write_entry_;
  std::array<Truncation, kThreads> truncations_{};
};

// Retire training: accumulators, update queues and the allocation filter
class Train {
 public:
  struct Accumulator {
    bool active = false;
    uint16_t bim_idx = 0;
    BimRow bim_row;
    bool bim_trained = false;
    uint16_t set = 0;
    uint8_t way_mask = 0;
    std::array<BtbEntry, kBtbWays> data{};
    uint16_t retired_slots = 0;
    TageWrite tage;
    std::array<TageAlloc, kBranchSlots> tage_alloc{};
    IttageWrite ittage;
    IttageAlloc ittage_alloc;
  };
  // Entries read in the first cycle of a two-cycle write slot
  struct AllocRead {
    std::array<std::array<TageEntry, kTageTables>, kBranchSlots> tage{};
    std::array<IttageCtrl, kIttageTables> ittage{};
  };
  struct FilterEntry {
    uint64_t pc = 0;
    Context ctx;
    uint16_t set = 0;
    uint8_t way = 0;
  };
  struct ThreadState {
    Accumulator acc;
    std::array<UpdateEntry, kUpdateQueueDepth> queue{};
    int queue_count = 0;
    std::array<FilterEntry, kAllocFilterDepth> filter{};
    int filter_count = 0;
    bool clear_pending = false;
    AllocRead alloc_read;
  };

  void Reset();
  void Evaluate(CycleWires& wires, const Ftq& ftq, const IsoCtrl& iso, Btb& btb, Bimodal& bim,
                TageTagged& tage, Ittage& ittage);
  void ClearAll() { clear_all_pending_ = true; }
  void Commit();

  int queue_size(int tid) const { return threads_[tid].queue_count; }
  bool write_two(int tid) const {
    return threads_[tid].queue_count > 0 && threads_[tid].queue[0].TwoCycle();
  }
  bool Idle() const;
  const ThreadState& thread(int tid) const { return threads_[tid]; }
  // BTB victim counter: one global counter, and one per thread in partitioned mode
  uint8_t alloc_pointer(int index = kThreads) const { return alloc_pointer_[index]; }

 private:
  void Accumulate(CycleWires& wires, uint8_t tid, const TrainRecord& record, TageTagged& tage);
  void WriteHead(CycleWires& wires, uint8_t tid, Btb& btb, Bimodal& bim, TageTagged& tage,
                 Ittage& ittage);
  static bool FilterHolds(const ThreadState& thread, uint64_t pc, const Context& ctx);
  static void FilterPush(ThreadState& thread, uint64_t pc, const Context& ctx, uint16_t set,
                         uint8_t way);
  bool FilterNames(uint16_t set, int way) const;

  std::array<ThreadState, kThreads> threads_{};
  std::array<ThreadState, kThreads> next_{};
  std::array<uint8_t, kThreads + 1> alloc_pointer_{};
  std::array<uint8_t, kThreads + 1> alloc_pointer_next_{};
  std::array<bool, kThreads> thread_clear_{};
  bool clear_all_pending_ = false;
};

// SMT arbiter for prediction slots and cache slots
class SmtArb {
 public:
  void Reset();
  void EvaluatePredSlot(const PortsIn& in, CycleWires& wires, const PredPipe& pipe, const Ftq& ftq,
                        const Train& train, const ReturnStack& ras);
  int ChooseCache(const std::array<bool, kThreads>& ready);
  void Commit();

  uint32_t history(int tid) const { return history_[tid]; }
  int credits(int tid) const;
  uint8_t last_pred_winner() const { return last_pred_winner_; }
  bool second_pending() const { return second_[0].valid || second_[1].valid; }
  bool second_due(int tid) const { return second_[tid & 1].valid; }
  // Hold, want, request before the hold and charge of the cycle evaluated last
  bool held(int tid) const { return held_[tid]; }
  bool wanted(int tid) const { return want_[tid]; }
  bool requested(int tid) const { return requested_[tid]; }
  bool charged(int tid) const { return charged_[tid]; }
  // Stall hint of the previous cycle, used by both slot choices
  bool stall_hint(int tid) const { return stall_[tid]; }

 private:
  // Second cycle of a two-cycle slot, due in the next cycle (two later in partitioned mode)
  struct Second {
    bool valid = false;
    bool walk = false;
    uint64_t due = 0;
  };

  std::array<uint32_t, kThreads> history_{};
  std::array<uint32_t, kThreads> history_next_{};
  uint8_t last_pred_winner_ = 1;
  uint8_t last_pred_winner_next_ = 1;
  uint8_t last_cache_winner_ = 1;
  uint8_t last_cache_winner_next_ = 1;
  std::array<Second, kThreads> second_{};
  std::array<Second, kThreads> second_next_{};
  std::array<bool, kThreads> held_{};
  std::array<bool, kThreads> want_{};
  std::array<bool, kThreads> requested_{};
  std::array<bool, kThreads> charged_{};
  std::array<bool, kThreads> stall_{};
  std::array<bool, kThreads> stall_next_{};
};

// Isolation and mode control: modes, quiesce, clean and selective walks, ASID map
class IsoCtrl {
 public:
  // One step of a selective walk between its read and its write
  struct Step {
    bool valid = false;
    bool counts = true;  // false for a step read before a restart of its walk
    uint16_t index = 0;
    uint8_t mode = kModeSingle;
    FlushSel sel;
  };
  struct Walker {
    bool active = false;  // pending or running, a+1 to z
    uint8_t age = 0;      // 1 in a+1, 2 in a+2, 3 from a+3 on
    FlushSel sel;
    bool command = false;  // started by a FLUSH command
    uint16_t step = 0;     // next step to read
    bool epoch_stepped = false;  // epoch taken at a queue clear since the walker was idle
    Step in_flight;
  };
  enum class FlushOutcome { kRefused, kClean, kNothing, kWalk };
  struct State {
    uint8_t mode = kModeSingle;
    uint8_t target_mode = kModeSingle;
    bool pending = false;
    bool flush_all = false;
    bool quiesce = false;
    bool walk_active = true;
    bool walk_for_mode = false;
    uint16_t walk_row = 0;
    bool init_done = false;
    std::array<uint8_t, kThreads> epoch{};
    std::array<std::array<bool, kCidsPerThread>, kThreads> cid_valid{};
    std::array<std::array<uint16_t, kCidsPerThread>, kThreads> cid_asid{};
    std::array<uint8_t, kThreads> victim{};
    std::array<Walker, kThreads> walker{};
  };

  void Reset();
  void Begin(CycleWires& wires, const Ftq& ftq, const PredPipe& pipe, const Train& train);
  int MappedCid(int tid, uint16_t asid) const;  // context ID that holds the ASID, or -1
  uint8_t LookupCid(int tid, uint16_t asid) const;
  void AcceptAsid(CycleWires& wires, int tid, uint16_t asid);
  void RequestMode(uint8_t mode);
  FlushOutcome JudgeFlush(uint32_t value) const;
  void ApplyFlush(CycleWires& wires, uint32_t value);
  void EvaluateWalk(CycleWires& wires, Btb& btb, Bimodal& bim, L0Btb& l0, Train& train,
                    TageTagged& tage, Ittage& ittage, ReturnStack& ras);
  void Commit() { state_ = next_; }

  const State& state() const { return state_; }
  uint8_t epoch(int tid) const { return state_.epoch[tid]; }
  bool thread_walk(int tid) const { return state_.walker[tid & 1].active; }
  bool flush_busy() const;
  static int WalkSteps(uint8_t mode) { return mode == kModeSingle ? kWalkRows : kWalkRows / 2; }

 private:
  void RequestWalk(CycleWires& wires, int tid, const FlushSel& sel, bool command);
  void WriteStep(const Step& step, Btb& btb, Bimodal& bim, TageTagged& tage, Ittage& ittage);

  State state_;
  State next_;
  std::array<bool, kThreads> requested_{};
};

// APB registers and event counters
class ApbRegs {
 public:
  struct State {
    uint8_t mode_req = kModeSingle;
    bool pce_en = true;
    bool lookahead_en = true;
    uint8_t conf_threshold = 2;
    uint8_t wait_limit = 4;
    uint8_t err = 0;
    bool freeze = false;
    std::array<std::array<uint32_t, kCounters>, kThreads> counters{};
    // Registered response of the access whose first cycle was the previous one
    bool first_before = false;
    bool response = false;
    uint32_t response_data = 0;
    bool response_error = false;
  };

  void Reset() { state_ = State{}; next_ = state_; }
  void Access(PortsOut& out) const;
  void Evaluate(const PortsIn& in, CycleWires& wires, IsoCtrl& iso);
  void Commit() { state_ = next_; }

  const State& state() const { return state_; }
  uint32_t CtrlValue() const;
  static uint32_t StatusValue(const IsoCtrl& iso);

 private:
  enum class WriteAction { kError, kCtrl, kFlush, kErr, kCounterCtrl };
  WriteAction Decode(const PortsIn& in, const IsoCtrl& iso, State* written) const;
  void Respond(const PortsIn& in, const IsoCtrl& iso, uint32_t* data, bool* error) const;

  State state_;
  State next_;
};

}  // namespace chj
