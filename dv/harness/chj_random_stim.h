// Random top-level stimulus
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "chj_stimulus.h"

namespace chj {

struct StimKnobs {
  std::string name;

  // Threads and traffic
  bool shared_mode = false;        // switch to shared mode after reset and start thread 1
  double fetch_ready = 0.9;        // probability that i_fetch_ready is high
  double stall_on = 0.0;           // per-cycle chance that a thread's stall hint rises
  double stall_off = 0.3;          // per-cycle chance that it falls again
  double retire_lane = 0.7;        // chance that a retire lane carries a record when one is ready
  double branch_density = 0.0;     // chance of a branch record at each slot inside a block
  double end_branch = 0.0;         // chance that a fall-through block ends in a not-taken branch record

  // Redirects
  double start_rate = 0.0;         // random start redirects per cycle
  double mispredict_rate = 0.0;    // mispredict redirects per cycle
  double replay_rate = 0.0;        // replay redirects per cycle
  double predecode_share = 0.5;    // share of mispredicts sent on the predecode port
  double out_of_range = 0.0;       // share of mispredict and replay redirects made out of range
  double both_ports = 0.0;         // predecode and execute redirect of one thread in one cycle
  double both_threads = 0.0;       // redirects of both threads in one cycle, with two retires
  double context_change = 0.0;     // execute redirect with a new privilege level or ASID
  double any_type = 0.2;           // share of in-range mispredicts with a type drawn from all seven
  double dense_burst = 0.0;        // per-cycle chance to start a burst of a redirect in every cycle
  int dense_burst_cycles = 40;     // length of such a burst

  // Errors and junk
  double retire_junk = 0.0;        // out-of-order or out-of-range retire records
  double thread1_junk = 0.0;       // thread 1 inputs while in single mode
  double burst_retire = 0.0;       // chance to hold retire and then retire two block ends per cycle

  // Registers
  double apb_rate = 0.0;           // chance to start an APB transfer in an idle cycle
  double mode_change_rate = 0.0;   // chance per cycle to request a mode change when none is pending
  bool apb_errors = false;         // unmapped, read-only, FLUSH and refused CTRL writes
  bool register_sweep = false;     // scripted reads and writes of every register and error case
  int counter_sweeps = 0;          // reads of every counter of both threads under traffic
  bool all_transitions = false;    // mode changes go through all six transitions in turn
  double flush_rate = 0.0;         // chance per idle APB cycle of a FLUSH command, some refused
  double flush_kind4 = 0.0;        // share of those that are kind 4 (thread and ASID)
  bool flush_each_mode = false;    // finish only after kinds 1 to 4 were accepted in every mode
  uint64_t target_asid_flushes = 0;

  // Directed scenarios
  int replay_full_rounds = 0;
  bool start_in_walk = false;
  bool start_in_quiesce = false;
  double start_with_block_end = 0.0;
  int mid_resets = 0;
  int script_resets = 0;           // resets of 1 to 3 cycles while a scripted register access is open
  bool first_cycle_access = true;
  bool first_cycle_apb = false;    // the APB transfer of that access alone
  bool random_init = false;

  // Snooped loads and the pre-computation port
  double snoop_junk = 0.05;        // per lane, a snoop near the head with random fields
  double snoop_sites = 0.0;        // per cycle, a producer and consumer pair that teaches a load-to-load link
  double snoop_stale = 0.0;        // share of site snoops sent with an FSN that is not in flight
  int site_ring = 0;               // a consumer's value is the next site's object, followed this many sites on
  double learn_flood = 0.0;        // per lane, a load at a PC drawn from 512 that chases the last one, a new link
  bool site_strides = false;       // producer loads walk an array with a stride of their own site
  bool walk_end_snoops = false;    // snoops on both lanes in every cycle of a quiesce and around the walk end
  std::string cover;               // pre-computation cover minimums of the test, as for --cover
  double pcl_ready = 0.7;          // chance that i_pcl_req_ready is high
  double pcl_stall = 0.0;          // per-cycle chance to start a stretch with i_pcl_req_ready low
  int pcl_stall_cycles = 300;      // length of such a stretch
  int pcl_latency = 4;             // response latency of a transferred request
  int pcl_jitter = 0;              // extra latency 0 to this, so responses come back out of order
  double pcl_no_trans = 0.0;       // share of responses that say no translation
  double pcl_junk = 0.01;          // per-cycle chance of a response whose tag is not outstanding
  bool pcl_answer_in_reset = false;  // answer requests of before a reset while it lasts
  uint64_t target_pcl_requests = 0;
  uint64_t target_ready_low_stretches = 0;

  // Work to finish before the watchdog
  uint64_t target_blocks = 1000;
  int target_mode_changes = 0;
  int target_start_block_end = 0;
  int target_quiesce_starts = 0;
  int target_both_threads = 0;
};

// Knob set of a named test, false when the name is unknown
bool KnobsForTest(const std::string& test, StimKnobs& knobs);
std::vector<std::string> TestNames();

class RandomStimulus : public Stimulus {
 public:
  RandomStimulus(const StimKnobs& knobs, uint64_t seed);

  void drive(uint64_t cycle, const PortsOut& prev, PortsIn& in) override;
  void observe(uint64_t cycle, const PortsIn& in, const PortsOut& out) override;
  bool done() const override;
  std::string summary() const override;

  const StimKnobs& knobs() const { return knobs_; }

 private:
  struct Block {
    uint16_t fsn = 0;
    uint64_t pc = 0;
    uint8_t start_slot = 0;
    uint8_t end_slot = 15;
    uint8_t end_type = 0;
    bool taken = false;
    uint64_t next_pc = 0;
    bool fetched = false;
    bool records_made = false;
    int last_sent_slot = -1;
    uint64_t fetch_cycle = 0;
  };

  struct ThreadView {
    bool started = false;
    uint8_t priv = 0;
    uint16_t asid = 0;
    uint16_t head = 0;
    std::deque<Block> blocks;   // transferred blocks from the head on, consecutive FSNs
    std::deque<RetireIn> records;
    bool stall = false;
    bool start_pending = false;
  };

  // Redirect planned in drive and applied in observe
  struct PlannedRedirect {
    bool valid = false;
    bool accepted = false;
    RedirectIn in;
    bool execute = false;
  };

  enum class ApbPhase { kIdle, kSetup, kAccess };
  enum class ReplayPhase { kOff, kAccept, kFill, kReplay, kDrain };

  // Random helpers
  bool Chance(double p);
  uint64_t Range(uint64_t lo, uint64_t hi);  // inclusive
  uint64_t PoolPc();
  uint8_t RandomPriv();
  uint16_t RandomAsid(int tid);

  // Views
  void ResetViews();
  bool Shared() const { return mode_ == 1 && !mode_pending_; }
  bool ThreadActive(int tid) const;
  int KnownIndex(const ThreadView& view, uint16_t fsn) const;
  void MakeRecords(int tid);
  bool NextRecord(int tid, RetireIn& rec);
  bool InRange(int tid, const RedirectIn& r) const;
  uint8_t NextMode();
  bool FlushKindsDone(int mode) const;
  uint64_t FlushesOfKind(int kind) const;
  uint32_t FlushCommand();

  // Drive parts
  void DriveReset(PortsIn& in);
  void DriveFirstCycle(PortsIn& in);
  void DriveJunk(PortsIn& in);
  void DriveRetire(PortsIn& in, bool two_blocks);
  bool MakeRedirect(int tid, bool allow_junk, uint8_t kind, RedirectIn& r);
  void DriveRedirects(PortsIn& in);
  void DriveApb(PortsIn& in);
  void DriveReplayFull(PortsIn& in);
  void DriveSnoops(PortsIn& in);
  uint64_t ProducerAddress(int tid, size_t index);
  bool InSnoopWindow() const;
  void DriveWindowSnoops(PortsIn& in);
  void DrivePcl(PortsIn& in);
  void ObservePcl(const PortsIn& in, const PortsOut& out);
  void PlanWinner(int tid, const PortsIn& in);

  // Observe parts
  void ObserveApb(const PortsIn& in, const PortsOut& out);
  void ObserveTransfer(const PortsIn& in, const PortsOut& out);
  void ObserveRetire(const PortsIn& in);
  void ApplyRedirect(const RedirectIn& r, bool execute);

  StimKnobs knobs_;
  std::mt19937_64 rng_;
  std::vector<uint64_t> pool_;

  // Reset schedule
  int reset_left_ = 0;
  uint64_t since_reset_ = 0;
  bool in_reset_ = true;
  std::vector<uint64_t> reset_at_blocks_;
  int resets_done_ = 0;
  uint64_t walk_start_cycle_ = 0;
  int script_resets_done_ = 0;
  int script_resets_last_ = 0;     // of those, on the last access of a script
  uint64_t script_reset_wait_ = 0; // open access cycles before the next one, when not on a last access

  ThreadView threads_[kThreads];
  PlannedRedirect planned_[kThreads][2];  // per thread: predecode, execute
  // Redirects applied in the cycle before, which act in this one and squash its transfers
  PlannedRedirect squashing_[kThreads][2];
  std::vector<std::pair<int, bool>> sent_records_;  // (tid, block end) of this cycle
  int retiring_[kThreads] = {0, 0};                 // block ends sent this cycle

  // Mode tracking from the register traffic
  uint8_t mode_ = 0;
  uint8_t ctrl_mode_req_ = 0;
  bool mode_pending_ = false;
  uint64_t pending_since_ = 0;
  uint64_t last_status_poll_ = 0;
  int mode_changes_done_ = 0;
  static constexpr uint32_t kAllTransitions = 0xEE;  // bit 3 * from + to for every from != to
  uint32_t transitions_ = 0;
  unsigned sequence_pos_ = 0;
  bool flush_sent_ = false;
  uint8_t flush_mode_ = 0;
  uint64_t flushes_done_[3][4] = {};
  uint64_t flushes_refused_ = 0;
  int quiesce_start_due_ = -1;
  bool mode_write_due_ = false;
  bool shared_requested_ = false;
  uint64_t walk_start_at_ = 0;

  // Scripted register accesses with their expected outcome where it is fixed by the specification
  struct ScriptOp {
    bool write = false;
    uint16_t addr = 0;
    uint32_t data = 0;
    uint8_t strb = 0;
    int expect_err = -1;       // -1 unchecked, else PSLVERR
    bool expect_data = false;
    uint32_t data_value = 0;
    uint32_t data_mask = 0xFFFFFFFF;
    bool counter_sweep_end = false;
  };
  void QueueRegisterSweep();
  void QueueCounterSweep();
  void CheckScriptOp(const ScriptOp& op, const PortsOut& out);
  std::deque<ScriptOp> script_;
  bool script_active_ = false;
  ScriptOp script_op_;
  int counter_sweeps_done_ = 0;
  uint64_t script_checks_ = 0;
  bool sweep_queued_ = false;
  int dense_left_ = 0;
  uint64_t dense_bursts_ = 0;

  // APB transfer in progress
  ApbPhase apb_phase_ = ApbPhase::kIdle;
  bool apb_write_ = false;
  uint16_t apb_addr_ = 0;
  uint32_t apb_wdata_ = 0;
  uint8_t apb_strb_ = 0;

  // Scenario state
  ReplayPhase replay_phase_ = ReplayPhase::kOff;
  uint64_t replay_phase_cycles_ = 0;
  int replay_rounds_done_ = 0;
  int hold_ready_low_ = 0;
  int burst_hold_ = 0;
  bool burst_active_ = false;

  // Load sites that teach links, and the pre-computation responder
  struct LoadSite {
    uint64_t producer_pc = 0;
    uint64_t consumer_pc = 0;
    uint16_t imm = 0;
    uint64_t object = 0;
    uint64_t producer_addr = 0;
    uint64_t stride = 0;
  };
  struct PclPending {
    uint64_t due = 0;
    uint8_t tag = 0;
    uint8_t status = 0;
    uint64_t data = 0;
  };
  std::vector<LoadSite> sites_[kThreads];
  struct ConsumerDue {
    int tid = 0;
    size_t site = 0;
    int ring_left = 0;  // sites still to follow along the ring
  };
  std::deque<ConsumerDue> consumer_due_;

  // Value of the last flood load of each thread, the base of the next
  std::array<uint64_t, 2> flood_value_{};
  std::vector<PclPending> pcl_pending_;
  bool pcl_rsp_planned_ = false;
  int pcl_stall_left_ = 0;
  uint64_t pcl_requests_ = 0;
  uint64_t pcl_answered_ = 0;
  uint64_t pcl_no_trans_sent_ = 0;
  uint64_t pcl_junk_sent_ = 0;
  uint64_t pcl_out_of_order_ = 0;
  uint64_t pcl_stretches_ = 0;
  uint64_t pcl_dropped_by_reset_ = 0;
  uint64_t site_snoops_ = 0;

  // Snoops around each mode change: FSNs in flight when it was written, and the walk seen by STATUS
  std::array<std::vector<uint16_t>, kThreads> quiesce_fsns_;
  bool walk_seen_ = false;
  uint64_t walk_seen_at_ = 0;
  bool window_swept_ = true;
  int snoop_windows_ = 0;
  uint64_t window_snoops_ = 0;

  // Progress
  uint64_t blocks_retired_ = 0;
  uint64_t transfers_ = 0;
  uint64_t redirects_sent_ = 0;
  uint64_t apb_transfers_ = 0;
  int start_block_end_done_ = 0;
  int quiesce_starts_done_ = 0;
  int both_threads_done_ = 0;
  uint64_t cycle_ = 0;
};

}  // namespace chj
