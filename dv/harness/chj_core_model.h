// Core model for program replay
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <utility>
#include <vector>

#include "chj_ports.h"
#include "chj_stimulus.h"
#include "chj_trace.h"

namespace chj {

struct CoreConfig {
  // ELF and commit log per thread, thread 0 first
  std::vector<std::pair<std::string, std::string>> programs;
  uint64_t seed = 1;

  // Reset, start and mode change; start and mode cycles count from the end of reset
  uint64_t reset_cycles = 4;
  uint64_t start_cycle = 10;
  uint64_t mode_cycle = 10;
  uint16_t asid[kThreads] = {1, 2};

  // Instruction cache
  double ready_probability = 1.0;
  double stall_probability = 0.0;

  // Redirects and replays
  unsigned predecode_latency = 3;
  unsigned execute_latency = 12;
  unsigned execute_jitter = 0;
  double replay_probability = 0.0;
  bool wrong_path_predecode = false;

  // Retire
  unsigned retire_latency = 20;

  // Pre-computation loads
  unsigned pcl_latency = 4;
  unsigned pcl_jitter = 0;
  double pcl_ready_probability = 1.0;
  double pcl_no_translation_probability = 0.0;
  double pcl_stall_probability = 0.0;
  unsigned pcl_stall_cycles = 200;
  double pcl_junk_probability = 0.0;

  // Device region, answered "no translation" and never read, with an optional FIFO data register
  uint64_t device_base = 0;
  uint64_t device_size = 0;
  uint64_t fifo_address = 0;

  // CTRL fields written before the start, -1 keeps the reset value
  int pce_en = -1;
  int lookahead_en = -1;
  int conf_threshold = -1;
  int wait_limit = -1;

  // Hold retire rather than leave a third load of a cycle unsnooped
  bool snoop_every_load = true;

  // Snoop loads when they execute, a few cycles after their block is fetched, wrong path
  // included, rather than at retire
  bool snoop_at_execute = true;
  unsigned snoop_delay_min = 3;
  unsigned snoop_delay_max = 12;

  // Lowest sum over both threads of pre-computation counters read at the end, by counter index
  std::vector<std::pair<int, uint64_t>> counter_minimum;
  uint64_t device_minimum = 0;
  // Lowest share of used pre-computation results that retired with the right target
  double correct_share_minimum = 0.0;

  // Measurements: "" (none), "blocks" (blocks per cycle) or "share" (slot share)
  std::string perf;
  unsigned snapshot_interval = 256;
  unsigned steady_margin = 100;
  double blocks_target = 0.9;
  double share_target = 0.45;

  // Compare the event counters with the replayed stream at the end
  bool final_check = true;

  // Require ret_mispredict to stay where it was once every thread has retired this many
  // instructions (0 for no such check)
  uint64_t ret_clean_after = 0;

  // Mode entered before the start: -1 gives single thread for one program and shared for two.
  // In partitioned mode every thread has its own random stream, owns the fetch and
  // pre-computation answers of its own cycles and goes first on no shared input port but
  // thread 0, which always goes first, so thread 0's inputs never depend on thread 1.
  int mode = -1;

  // Thread 1 disturbances: FLUSH kinds 2 to 4 per cycle, and context switches (a start at its
  // retire point with the next of t1_asids ASIDs) per cycle
  double t1_flush = 0.0;
  double t1_switch = 0.0;
  unsigned t1_asids = 1;

  // Thread 0's share of slots (pred_slots + write_stolen) over windows inside thread 1's
  // selective walks, read over APB, with its lowest allowed value
  bool walk_share = false;
  unsigned walk_share_cycles = 2000;
};

// Parses "key=value,key=value" into the knobs. Throws std::invalid_argument.
void parse_core_options(const std::string& text, CoreConfig& config);

// Parses "ELF:LOG[,ELF:LOG]" into the programs. Throws std::invalid_argument.
void parse_core_programs(const std::string& text, CoreConfig& config);

class CoreModel : public Stimulus {
 public:
  explicit CoreModel(const CoreConfig& config);

  void drive(uint64_t cycle, const PortsOut& prev, PortsIn& in) override;
  void observe(uint64_t cycle, const PortsIn& in, const PortsOut& out) override;
  bool done() const override { return finished_; }
  std::string summary() const override;

  // Measurement lines; every line of a missed target contains "FAIL"
  std::vector<std::string> report() const;
  bool targets_met() const;

  // Harness cycle of the first STATUS read that showed partitioned mode, and of the retire that
  // finished thread 0's program, -1 until seen
  int64_t stream_origin() const override { return stream_origin_; }
  int64_t stream_end() const override { return stream_end_; }

 private:
  // One retiring instruction, or the end of an empty block (index < 0)
  struct Item {
    int64_t index = -1;
    uint16_t fsn = 0;
    uint8_t slot = 0;
    bool record = false;
    bool block_end = false;
    bool wait_redirect = false;
    bool mispredicted = false;
    uint64_t ready = 0;
    uint64_t load_id = 0;  // snoop of this load that must be sent before it retires
  };

  // Load that completes some cycles after its block was fetched
  struct ScheduledSnoop {
    uint64_t due = 0;
    uint64_t id = 0;
    SnoopIn snoop;
  };

  struct PendingRedirect {
    uint64_t due = 0;
    bool execute = false;
    bool correct_path = false;
    RedirectIn redirect;
  };

  struct Stats {
    uint64_t retired = 0;
    uint64_t blocks = 0;
    uint64_t correct_blocks = 0;
    uint64_t wrong_blocks = 0;
    uint64_t squashed_transfers = 0;
    uint64_t blocks_after_end = 0;
    uint64_t straddles = 0;
    uint64_t empty_blocks = 0;
    uint64_t redirect_predecode = 0;
    uint64_t redirect_execute = 0;
    uint64_t redirect_replay = 0;
    uint64_t redirect_start = 0;
    uint64_t wrong_path_predecode = 0;
    uint64_t retired_cond = 0;
    uint64_t retired_indirect = 0;
    uint64_t retired_return = 0;
    uint64_t cond_mispredict = 0;
    uint64_t indirect_mispredict = 0;
    uint64_t return_mispredict = 0;
    uint64_t snoops = 0;
    uint64_t snoops_skipped = 0;
    uint64_t wrong_path_snoops = 0;
    uint64_t snoops_cancelled = 0;
    uint64_t stores = 0;
    uint64_t wrong_path_halfwords = 0;
    uint64_t unmapped_halfwords = 0;
  };

  struct Thread {
    bool active = false;
    std::string name;
    const trace::ProgramTrace* program = nullptr;
    trace::Memory memory;
    uint16_t asid = 0;

    bool start_queued = false;
    bool started = false;
    size_t fetch_index = 0;
    bool skip_valid = false;
    uint64_t skip_pc = 0;
    uint16_t expected_fsn = 0;
    uint16_t head_fsn = 0;
    bool wrong_path = false;
    uint16_t diverged_fsn = 0;
    bool squash_pending = false;  // a redirect presented last cycle, which acts in this one
    std::deque<Item> queue;
    std::vector<PendingRedirect> pending;
    std::unordered_map<uint16_t, uint8_t> latest_start;
    std::unordered_map<uint16_t, uint8_t> redirected;
    size_t retired_index = 0;
    bool finished = false;
    std::vector<uint64_t> block_cycles;
    std::deque<ScheduledSnoop> snoops;
    std::array<uint64_t, 32> regs{};
    Stats stats;

    // Own random stream in partitioned mode, and the thread's pre-computation answers
    std::mt19937_64 rng;
    uint64_t pcl_stall_left = 0;
    bool mid_block = false;
    unsigned asid_index = 0;
    uint64_t switches = 0;
    uint64_t flushes = 0;
    uint64_t flushes_refused = 0;
  };

  struct ApbOp {
    bool write = false;
    uint16_t addr = 0;
    uint32_t data = 0;
    std::function<void(uint32_t)> done;
    bool access = false;
    unsigned waits = 0;
    bool may_fail = false;  // a FLUSH command, which a walk of its thread refuses
  };

  struct Snapshot {
    uint64_t cycle = 0;
    std::array<std::array<uint32_t, 3>, kThreads> values{};
  };

  struct PclResponse {
    uint64_t due = 0;
    uint8_t tag = 0;
    uint8_t status = 0;
    uint64_t data = 0;
  };

  // Drive planned for one cycle, committed by observe
  struct Plan {
    std::array<size_t, kThreads> retire_count{};
    std::array<int64_t, kThreads> replay_position{{-1, -1}};
    bool pd_valid = false;
    int pd_thread = 0;
    size_t pd_index = 0;
    bool ex_valid = false;
    int ex_thread = 0;
    size_t ex_index = 0;
    Item replay_item;
    bool pcl_rsp = false;
    std::array<uint64_t, kThreads> snoops{};
    std::array<uint64_t, kThreads> snoops_skipped{};
  };

  void Restart();
  uint32_t CtrlValue(uint8_t mode) const;
  uint64_t Now() const { return ticks_; }
  double Random() { return uniform_(rng_); }
  bool Partitioned() const { return config_.mode == kModePart; }
  uint8_t TargetMode() const;
  // Thread's own stream in partitioned mode, the shared one otherwise
  std::mt19937_64& Rng(int tid) { return Partitioned() ? threads_[tid & 1].rng : rng_; }
  double Random(int tid) { return uniform_(Rng(tid)); }
  void DrivePartitionedCache(PortsIn& in);
  void DriveThreadOne();
  [[noreturn]] void Fail(const std::string& message) const;

  // Fetch side
  void AcceptBlock(int tid, const FetchOut& request);
  void AcceptCorrectPath(Thread& thread, int tid, const FetchOut& request);
  void AcceptWrongPath(Thread& thread, int tid, const FetchOut& request);

  // Redirects
  void ApplyRedirect(int tid, const RedirectIn& redirect, bool execute, bool correct_path);
  int PickPending(bool execute, size_t& index, int only = -1) const;
  void ChooseReplay(PortsIn& in, int only = -1);
  RetireIn MakeRecord(const Thread& thread, int tid, const Item& item) const;

  // Retire and snoop
  void PlanRetire(PortsIn& in);
  void CommitRetire(int tid, size_t count);
  bool AllFinished() const;

  // APB sequencer
  void QueueRead(uint16_t addr, std::function<void(uint32_t)> done);
  void QueueWrite(uint16_t addr, uint32_t data);
  void QueueSnapshot();
  void QueueFinalCheck();

  void Finish();

  CoreConfig config_;
  std::vector<trace::ProgramTrace> programs_;
  std::vector<std::string> names_;
  std::array<Thread, kThreads> threads_;
  int thread_count_ = 0;

  std::mt19937_64 rng_;
  std::uniform_real_distribution<double> uniform_{0.0, 1.0};
  uint64_t ticks_ = 0;
  Plan plan_;
  int retire_priority_ = 0;

  // Mode change
  bool mode_written_ = false;
  bool mode_ready_ = false;
  bool status_poll_queued_ = false;
  uint64_t next_poll_ = 0;

  std::deque<ApbOp> apb_;

  std::vector<PclResponse> pcl_pending_;
  std::array<std::vector<PclResponse>, kThreads> pcl_thread_pending_;

  // Thread 0's slot share in thread 1's walks
  struct WalkWindow {
    bool open = false;
    bool closing = false;
    uint64_t due = 0;
    uint64_t first_cycle = 0;
    uint32_t first_slots = 0;
    uint64_t last_cycle = 0;
    uint32_t last_slots = 0;
  };
  void OpenWalkWindow();
  void CloseWalkWindow();
  WalkWindow walk_window_;
  std::vector<double> walk_shares_;
  uint64_t walk_windows_lost_ = 0;
  int pcl_rsp_thread_ = -1;
  int64_t stream_origin_ = -1;
  int64_t stream_end_ = -1;
  uint64_t harness_cycle_ = 0;
  uint64_t pcl_requests_ = 0;
  uint64_t pcl_no_translation_ = 0;
  uint64_t pcl_device_ = 0;
  uint64_t pcl_junk_ = 0;
  uint64_t pcl_stall_left_ = 0;
  uint64_t pcl_ready_low_ = 0;
  uint64_t pcl_out_of_order_ = 0;
  std::deque<uint64_t> fifo_;
  uint64_t next_load_id_ = 1;
  std::unordered_map<uint64_t, bool> unsent_loads_;
  void ScheduleSnoop(Thread& thread, int tid, uint16_t fsn, uint64_t pc, uint64_t address, uint16_t imm,
                     unsigned bytes, uint64_t value, uint64_t id);
  void CancelSnoops(Thread& thread, const RedirectIn& redirect);
  uint64_t fifo_pushes_ = 0;
  uint64_t fifo_pops_ = 0;
  bool ctrl_written_ = false;
  std::array<std::array<uint32_t, 64>, kThreads> pce_counters_{};

  // Measurements
  std::vector<Snapshot> snapshots_;
  uint64_t next_snapshot_ = 0;
  bool final_queued_ = false;
  uint64_t final_start_ = 0;
  std::vector<std::string> check_failures_;
  bool finished_ = false;

  // Retired and mispredicted branch counters read at the end, and the warm-up read
  std::array<std::array<uint32_t, 13>, kThreads> final_counters_{};
  bool ret_baseline_queued_ = false;
  bool ret_baseline_read_ = false;
  std::array<uint32_t, kThreads> ret_baseline_{};
};

// Builds the core model from the command line when it holds --program; returns nullptr
// otherwise. Reads --program ELF:LOG[,ELF:LOG] and --core KEY=VALUE[,KEY=VALUE].
std::unique_ptr<Stimulus> make_core_stimulus(int argc, char** argv, uint64_t seed);

// True for an option that make_core_stimulus reads; each takes one value
bool is_core_option(const std::string& arg);

}  // namespace chj
