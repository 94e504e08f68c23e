// Random top-level stimulus
#include "chj_random_stim.h"

#include <algorithm>
#include <sstream>
#include <stdexcept>

#include "chj_reg_map.h"

namespace chj {
namespace {

constexpr uint64_t kPcMask = (1ULL << 38) - 1;
constexpr uint64_t kWalkCycles = 2048;
constexpr uint16_t kShareMax = 64;

// CTRL at reset with mode_req shared, and the pre-computation enables
constexpr uint32_t kCtrlShared =
    ReplaceField(CHJ_BPU_CTRL_RESET, CHJ_BPU_MODE_SHARED, CHJ_BPU_CTRL_MODE_REQ_MASK, CHJ_BPU_CTRL_MODE_REQ_SHIFT);
constexpr uint32_t kCtrlEnables = CHJ_BPU_CTRL_PCE_EN_MASK | CHJ_BPU_CTRL_LOOKAHEAD_EN_MASK;

// Unmapped words from the one after CNT_CTRL up to 0x0FC, and the end of the counter windows
constexpr uint16_t kRegFirstHole = CHJ_BPU_CNT_CTRL_OFFSET + 4;
constexpr uint16_t kRegHoles = (0x100 - kRegFirstHole) / 4;
constexpr uint16_t kRegCntEnd = CHJ_BPU_CNT_T1_OFFSET + 4 * CHJ_BPU_CNT_WINDOW;

// STATUS flags below thread_walk
constexpr uint32_t kStatusFlags = CHJ_BPU_STATUS_MODE_MASK | CHJ_BPU_STATUS_QUIESCE_MASK |
                                  CHJ_BPU_STATUS_WALK_BUSY_MASK | CHJ_BPU_STATUS_INIT_DONE_MASK |
                                  CHJ_BPU_STATUS_MODE_PENDING_MASK | CHJ_BPU_STATUS_FLUSH_BUSY_MASK;

uint16_t Dist(uint16_t from, uint16_t to) { return static_cast<uint16_t>(to - from); }

uint64_t Hash(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdULL;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ULL;
  x ^= x >> 33;
  return x;
}

// Branch type of a static location: half conditional, the rest spread over the jumps
uint8_t StaticType(uint64_t h) {
  return h % 10 < 5 ? static_cast<uint8_t>(kBrCond) : static_cast<uint8_t>(2 + (h >> 8) % 5);
}

// A call, indirect call or return retires only where its block ends in it, because the return
// stack pushed or popped for it there
uint8_t InsideType(uint8_t type) {
  if (type == kBrCall) return kBrJal;
  if (type == kBrIcall || type == kBrRet) return kBrJalr;
  return type;
}

}  // namespace

bool KnobsForTest(const std::string& test, StimKnobs& k) {
  k = StimKnobs();
  k.name = test;
  if (test == "smoke") {
    k.fetch_ready = 1.0;
    k.retire_lane = 0.8;
    k.first_cycle_access = false;
    k.target_blocks = 3000;
  } else if (test == "redirects") {
    k.fetch_ready = 0.8;
    k.stall_on = 0.02;
    k.branch_density = 0.15;
    k.end_branch = 0.2;
    k.start_rate = 0.0005;
    k.mispredict_rate = 0.03;
    k.replay_rate = 0.01;
    k.out_of_range = 0.15;
    k.both_ports = 0.01;
    k.context_change = 0.05;
    k.apb_rate = 0.01;
    k.target_blocks = 20000;
  } else if (test == "replay_full") {
    k.fetch_ready = 0.9;
    k.branch_density = 0.1;
    k.mispredict_rate = 0.005;
    k.replay_full_rounds = 8;
    k.target_blocks = 3000;
  } else if (test == "start_any_state") {
    k.fetch_ready = 0.85;
    k.stall_on = 0.01;
    k.branch_density = 0.1;
    k.mispredict_rate = 0.01;
    k.start_rate = 0.001;
    k.start_in_walk = true;
    k.start_in_quiesce = true;
    k.start_with_block_end = 0.05;
    k.mode_change_rate = 0.0002;
    k.mid_resets = 2;
    k.apb_rate = 0.01;
    k.target_blocks = 8000;
    k.target_mode_changes = 2;
    k.target_start_block_end = 10;
    k.target_quiesce_starts = 2;
  } else if (test == "two_redirects") {
    k.shared_mode = true;
    k.fetch_ready = 0.85;
    k.stall_on = 0.01;
    k.branch_density = 0.1;
    k.mispredict_rate = 0.01;
    k.replay_rate = 0.005;
    k.out_of_range = 0.1;
    k.both_ports = 0.02;
    k.both_threads = 0.02;
    k.apb_rate = 0.01;
    k.target_blocks = 10000;
    k.target_both_threads = 50;
  } else if (test == "mode_change") {
    k.fetch_ready = 0.85;
    k.stall_on = 0.01;
    k.branch_density = 0.1;
    k.mispredict_rate = 0.01;
    k.replay_rate = 0.005;
    k.mode_change_rate = 0.002;
    k.apb_rate = 0.01;
    k.target_blocks = 5000;
    k.target_mode_changes = 6;
  } else if (test == "errors") {
    k.fetch_ready = 0.85;
    k.stall_on = 0.01;
    k.branch_density = 0.3;
    k.end_branch = 0.2;
    k.mispredict_rate = 0.02;
    k.replay_rate = 0.01;
    k.out_of_range = 0.5;
    k.both_ports = 0.01;
    k.retire_junk = 0.05;
    k.thread1_junk = 0.02;
    k.burst_retire = 0.01;
    k.apb_rate = 0.02;
    k.apb_errors = true;
    k.target_blocks = 8000;
  } else if (test == "apb") {
    k.fetch_ready = 0.9;
    k.branch_density = 0.1;
    k.mispredict_rate = 0.005;
    k.apb_rate = 0.5;
    k.apb_errors = true;
    k.mode_change_rate = 0.0005;
    k.target_blocks = 4000;
    k.target_mode_changes = 2;
  } else if (test == "reset_mid") {
    k.fetch_ready = 0.85;
    k.stall_on = 0.01;
    k.branch_density = 0.15;
    k.mispredict_rate = 0.01;
    k.replay_rate = 0.005;
    k.apb_rate = 0.02;
    k.mid_resets = 5;
    k.target_blocks = 10000;
  } else if (test == "random_init") {
    k.random_init = true;
    k.fetch_ready = 0.9;
    k.branch_density = 0.1;
    k.mispredict_rate = 0.01;
    k.apb_rate = 0.02;
    k.mid_resets = 1;
    k.target_blocks = 3000;
  } else if (test == "asid_reuse") {
    // Ten ASIDs per thread against eight map entries, so entries are reused often
    k.fetch_ready = 0.9;
    k.branch_density = 0.15;
    k.mispredict_rate = 0.02;
    k.predecode_share = 0.2;
    k.context_change = 0.6;
    k.target_blocks = 6000;
  } else if (test == "dense_redirects") {
    // Bursts of redirects of every kind, type and source on both threads
    k.shared_mode = true;
    k.fetch_ready = 0.85;
    k.stall_on = 0.02;
    k.branch_density = 0.2;
    k.end_branch = 0.2;
    k.start_rate = 0.002;
    k.mispredict_rate = 0.05;
    k.replay_rate = 0.02;
    k.out_of_range = 0.1;
    k.both_ports = 0.05;
    k.both_threads = 0.08;
    k.context_change = 0.1;
    k.any_type = 0.6;
    k.dense_burst = 0.01;
    k.dense_burst_cycles = 40;
    k.apb_rate = 0.01;
    k.target_blocks = 15000;
    k.target_both_threads = 50;
  } else if (test == "registers" || test == "registers_reset") {
    // Every register and PSLVERR case against the model, reset values, counters under traffic
    k.fetch_ready = 0.85;
    k.stall_on = 0.01;
    k.branch_density = 0.15;
    k.mispredict_rate = 0.01;
    k.replay_rate = 0.005;
    k.apb_rate = 0.05;
    k.apb_errors = true;
    k.mode_change_rate = 0.0005;
    k.register_sweep = true;
    k.counter_sweeps = 6;
    k.script_resets = test == "registers_reset" ? 8 : 0;
    k.first_cycle_access = false;
    k.first_cycle_apb = test == "registers_reset";
    k.target_blocks = 6000;
    k.target_mode_changes = 1;
  } else if (test == "pcl_backpressure") {
    // Long stretches of i_pcl_req_ready low and out-of-order responses with chains in flight
    k.shared_mode = true;
    k.fetch_ready = 0.85;
    k.branch_density = 0.15;
    k.mispredict_rate = 0.01;
    k.replay_rate = 0.005;
    k.snoop_sites = 0.3;
    k.pcl_ready = 0.6;
    k.pcl_stall = 0.004;
    k.pcl_stall_cycles = 400;
    k.pcl_latency = 6;
    k.pcl_jitter = 30;
    k.target_blocks = 20000;
    k.target_pcl_requests = 200;
    k.target_ready_low_stretches = 3;
  } else if (test == "pcl_errors") {
    // No translation, responses with tags that are not outstanding, snoops out of flight
    k.fetch_ready = 0.9;
    k.branch_density = 0.1;
    k.mispredict_rate = 0.01;
    k.snoop_sites = 0.3;
    k.snoop_stale = 0.1;
    k.pcl_no_trans = 0.3;
    k.pcl_junk = 0.05;
    k.pcl_jitter = 10;
    k.target_blocks = 15000;
    k.target_pcl_requests = 200;
  } else if (test == "pcl_reset" || test == "pcl_reset_answer") {
    // Resets with pre-computation loads outstanding, each followed by an access in the first cycle
    k.fetch_ready = 0.9;
    k.branch_density = 0.1;
    k.mispredict_rate = 0.01;
    k.snoop_sites = 0.4;
    k.pcl_latency = 40;
    k.pcl_jitter = 40;
    k.mid_resets = 4;
    k.pcl_answer_in_reset = test == "pcl_reset_answer";
    k.target_blocks = 20000;
    k.target_pcl_requests = 200;
  } else if (test == "chains_redirect") {
    // Mispredicts, replays and starts while chains are in flight
    k.shared_mode = true;
    k.fetch_ready = 0.85;
    k.branch_density = 0.15;
    k.start_rate = 0.001;
    k.mispredict_rate = 0.03;
    k.replay_rate = 0.01;
    k.dense_burst = 0.002;
    k.both_threads = 0.01;
    k.snoop_sites = 0.4;
    k.pcl_latency = 8;
    k.pcl_jitter = 8;
    k.target_blocks = 20000;
    k.target_pcl_requests = 200;
  } else if (test == "chains_context") {
    // Context changes, ASID changes and mode changes while chains are in flight
    k.shared_mode = true;
    k.fetch_ready = 0.85;
    k.branch_density = 0.1;
    k.mispredict_rate = 0.02;
    k.context_change = 0.15;
    k.start_rate = 0.0005;
    k.mode_change_rate = 0.00005;
    k.apb_rate = 0.01;
    k.snoop_sites = 0.4;
    k.pcl_latency = 12;
    k.pcl_jitter = 12;
    k.target_blocks = 20000;
    k.target_mode_changes = 2;
    k.target_pcl_requests = 200;
  } else if (test == "fsn_wrap") {
    // One thread past 65,536 blocks with chains and snoops throughout
    k.fetch_ready = 1.0;
    k.retire_lane = 0.9;
    k.branch_density = 0.05;
    k.mispredict_rate = 0.002;
    k.snoop_sites = 0.3;
    k.target_blocks = 70000;
    k.target_pcl_requests = 1000;
  } else if (test == "mode_transitions") {
    // All six changes between single, shared and partitioned mode under traffic of both threads
    k.fetch_ready = 0.85;
    k.stall_on = 0.01;
    k.branch_density = 0.1;
    k.mispredict_rate = 0.01;
    k.replay_rate = 0.005;
    k.context_change = 0.02;
    k.snoop_sites = 0.1;
    k.mode_change_rate = 0.001;
    k.all_transitions = true;
    k.apb_rate = 0.01;
    k.target_blocks = 8000;
    k.target_mode_changes = 6;
  } else if (test == "snoop_mode_change") {
    // Snoops on both lanes through the quiesce and around the walk end of all six mode changes
    k.fetch_ready = 0.9;
    k.branch_density = 0.1;
    k.mispredict_rate = 0.005;
    k.snoop_sites = 0.3;
    k.site_strides = true;
    k.walk_end_snoops = true;
    k.mode_change_rate = 0.004;
    k.all_transitions = true;
    k.pcl_ready = 0.8;
    k.target_blocks = 2000;
    k.target_mode_changes = 6;
    k.target_pcl_requests = 100;
  } else if (test == "flush_traffic") {
    // FLUSH kinds 1 to 4 accepted in every mode under traffic, with refused commands between
    k.fetch_ready = 0.85;
    k.stall_on = 0.01;
    k.branch_density = 0.1;
    k.mispredict_rate = 0.01;
    k.replay_rate = 0.005;
    k.context_change = 0.05;
    k.snoop_sites = 0.1;
    k.mode_change_rate = 0.002;
    k.all_transitions = true;
    k.flush_rate = 0.002;
    k.flush_each_mode = true;
    k.apb_rate = 0.01;
    k.target_blocks = 6000;
    k.target_mode_changes = 2;
  } else if (test == "chains_flush") {
    // ASID flushes of both threads while chains are in flight, shared mode
    k.shared_mode = true;
    k.fetch_ready = 0.85;
    k.branch_density = 0.1;
    k.mispredict_rate = 0.01;
    k.context_change = 0.1;
    k.snoop_sites = 0.4;
    k.pcl_latency = 12;
    k.pcl_jitter = 12;
    k.flush_rate = 0.001;
    k.flush_kind4 = 0.8;
    k.target_blocks = 15000;
    k.target_pcl_requests = 200;
    k.target_asid_flushes = 6;
  } else if (test == "window_alias") {
    // Consumers that load the next site's object, so two window entries hold the base of a consumer
    k.fetch_ready = 0.95;
    k.branch_density = 0.05;
    k.snoop_sites = 0.4;
    k.site_ring = 2;
    k.pcl_latency = 6;
    k.pcl_jitter = 6;
    k.target_blocks = 4000;
    k.target_pcl_requests = 100;
  } else if (test == "readahead_contention") {
    // Chains of four loads on both threads, answered one cycle after each transfer
    k.shared_mode = true;
    k.fetch_ready = 1.0;
    k.retire_lane = 0.9;
    k.branch_density = 0.05;
    k.snoop_sites = 0.8;
    k.site_ring = 4;
    k.pcl_ready = 1.0;
    k.pcl_latency = 1;
    k.pcl_jitter = 0;
    k.pcl_junk = 0.0;
    k.target_blocks = 4000;
    k.target_pcl_requests = 300;
  } else if (test == "learn_counters") {
    // Learning and launch drops, filtered requests and stale snoops, read under traffic
    k.fetch_ready = 1.0;
    k.retire_lane = 0.9;
    k.branch_density = 0.05;
    k.snoop_sites = 0.5;
    k.site_ring = 4;
    k.snoop_stale = 0.05;
    k.learn_flood = 0.6;
    k.pcl_ready = 1.0;
    k.pcl_latency = 1;
    k.pcl_junk = 0.0;
    k.register_sweep = true;
    k.counter_sweeps = 8;
    k.first_cycle_access = false;
    k.target_blocks = 6000;
    k.target_pcl_requests = 300;
    k.cover = "learn_dropped=1,learn_filtered=1,read_learn_dropped=4,read_launch_dropped=4,"
              "read_learn_filtered=4,read_snoops_dropped=4";
  } else if (test == "program") {
    // Program runs take their stimulus from the core model and keep the default knobs
  } else if (test == "soak") {
    k.shared_mode = true;
    k.fetch_ready = 0.8;
    k.stall_on = 0.02;
    k.branch_density = 0.2;
    k.end_branch = 0.2;
    k.start_rate = 0.0003;
    k.mispredict_rate = 0.02;
    k.replay_rate = 0.008;
    k.out_of_range = 0.1;
    k.both_ports = 0.01;
    k.both_threads = 0.005;
    k.context_change = 0.03;
    k.retire_junk = 0.01;
    k.thread1_junk = 0.01;
    k.burst_retire = 0.002;
    k.apb_rate = 0.05;
    k.apb_errors = true;
    k.mode_change_rate = 0.00004;
    k.replay_full_rounds = 2;
    k.start_in_walk = true;
    k.start_in_quiesce = true;
    k.start_with_block_end = 0.01;
    k.mid_resets = 2;
    k.target_blocks = 60000;
    k.target_mode_changes = 2;
  } else {
    return false;
  }
  return true;
}

std::vector<std::string> TestNames() {
  return {"smoke",       "redirects", "replay_full", "start_any_state", "two_redirects", "mode_change",
          "errors",      "apb",       "reset_mid",   "random_init",     "soak",
          "asid_reuse",  "dense_redirects", "registers", "registers_reset", "pcl_backpressure", "pcl_errors",
          "pcl_reset", "pcl_reset_answer", "chains_redirect", "chains_context", "fsn_wrap", "mode_transitions",
          "snoop_mode_change", "flush_traffic", "chains_flush", "window_alias", "readahead_contention",
          "learn_counters"};
}

RandomStimulus::RandomStimulus(const StimKnobs& knobs, uint64_t seed) : knobs_(knobs), rng_(seed) {
  // Draw the target pool, a few windows sharing BTB sets
  const uint64_t base_window = 0x80000;
  for (int i = 0; i < 32; ++i) {
    uint64_t window = base_window + Range(0, 127);
    if (i % 8 == 7) window = base_window + Range(0, 7) + 1024 * Range(1, 3);
    pool_.push_back(((window << 4) | Range(0, 15)) & kPcMask);
  }

  // Producer and consumer load sites of each thread, objects 8-byte aligned
  for (int t = 0; t < kThreads; ++t) {
    for (int i = 0; i < 6; ++i) {
      LoadSite site;
      site.producer_pc = ((uint64_t{0x90000 + 0x40 * t + 3 * i} << 4) | Range(0, 15)) & kPcMask;
      site.consumer_pc = ((uint64_t{0x90020 + 0x40 * t + 3 * i} << 4) | Range(0, 15)) & kPcMask;
      site.imm = static_cast<uint16_t>(8 * Range(0, 6));
      site.object = 0x80100000ULL + 0x1000ULL * t + 0x40ULL * i;
      site.producer_addr = 0x80200000ULL + 8 * i;
      if (knobs_.site_strides) {
        site.producer_addr = 0x80300000ULL + 0x10000ULL * t + 0x2000ULL * i;
        site.stride = 8 * Range(1, 4);
      }
      sites_[t].push_back(site);
    }
  }

  // Reset at the start and at fixed shares of the work
  reset_left_ = knobs_.random_init ? static_cast<int>(Range(4, 10)) : static_cast<int>(Range(2, 5));
  for (int i = 0; i < knobs_.mid_resets; ++i) {
    reset_at_blocks_.push_back(knobs_.target_blocks * static_cast<uint64_t>(i + 1) /
                               static_cast<uint64_t>(knobs_.mid_resets + 1));
  }
  ResetViews();
}

bool RandomStimulus::Chance(double p) {
  if (p <= 0.0) return false;
  if (p >= 1.0) return true;
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p;
}

uint64_t RandomStimulus::Range(uint64_t lo, uint64_t hi) {
  return std::uniform_int_distribution<uint64_t>(lo, hi)(rng_);
}

uint64_t RandomStimulus::PoolPc() {
  if (Chance(0.9)) return pool_[Range(0, pool_.size() - 1)];
  return Range(0, kPcMask);
}

uint8_t RandomStimulus::RandomPriv() {
  static const uint8_t kPrivs[] = {0, 1, 3};
  return kPrivs[Range(0, 2)];
}

// Ten ASIDs per thread, so that the eight-entry map reuses an entry now and then
uint16_t RandomStimulus::RandomAsid(int tid) {
  return static_cast<uint16_t>(0x100 * (tid + 1) + Range(0, 9));
}

void RandomStimulus::ResetViews() {
  for (int t = 0; t < kThreads; ++t) {
    threads_[t] = ThreadView();
    threads_[t].priv = RandomPriv();
    threads_[t].asid = RandomAsid(t);
  }
  threads_[0].start_pending = true;
  for (auto& thread_plans : planned_) {
    for (auto& plan : thread_plans) plan = PlannedRedirect();
  }
  for (auto& thread_plans : squashing_) {
    for (auto& plan : thread_plans) plan = PlannedRedirect();
  }
  mode_ = 0;
  ctrl_mode_req_ = 0;
  mode_pending_ = false;
  mode_write_due_ = false;
  shared_requested_ = false;
  quiesce_start_due_ = -1;
  since_reset_ = 0;
  walk_start_at_ = knobs_.start_in_walk ? Range(2, kWalkCycles - 8) : 0;
  replay_phase_ = ReplayPhase::kOff;
  hold_ready_low_ = 0;
  burst_hold_ = 0;
  burst_active_ = false;

  // Abandon the open register accesses, FLUSH command and snoop window. The register sweep starts
  // again, because its expected values begin with the reset values and build on its own writes.
  script_.clear();
  script_active_ = false;
  sweep_queued_ = false;
  flush_sent_ = false;
  walk_seen_ = false;
  window_swept_ = true;
  for (auto& fsns : quiesce_fsns_) fsns.clear();
}

bool RandomStimulus::ThreadActive(int tid) const {
  if (tid == 0) return true;
  return mode_ != 0 && !mode_pending_;
}

// Next mode to request: the six transitions in turn, or a toggle of single and shared
uint8_t RandomStimulus::NextMode() {
  if (!knobs_.all_transitions) return mode_ == 0 ? 1U : 0U;
  static const uint8_t kSequence[] = {1, 2, 0, 2, 1, 0};
  for (int i = 0; i < 6; ++i) {
    const uint8_t target = kSequence[sequence_pos_++ % 6];
    if (target != mode_) return target;
  }
  return mode_ == 0 ? 1U : 0U;
}

bool RandomStimulus::FlushKindsDone(int mode) const {
  for (int k = 0; k < 4; ++k) {
    if (flushes_done_[mode][k] == 0) return false;
  }
  return true;
}

uint64_t RandomStimulus::FlushesOfKind(int kind) const {
  uint64_t total = 0;
  for (int m = 0; m < 3; ++m) total += flushes_done_[m][kind - 1];
  return total;
}

// FLUSH command: kinds still missing in this mode first, now and then a refused one
uint32_t RandomStimulus::FlushCommand() {
  uint32_t kind = 0;
  if (Chance(knobs_.flush_kind4)) {
    kind = 4;
  } else if (mode_ < 3 && !FlushKindsDone(mode_) && Chance(0.7)) {
    for (uint32_t k = 1; k <= 4 && kind == 0; ++k) {
      if (flushes_done_[mode_][k - 1] == 0) kind = k;
    }
  } else {
    kind = Chance(0.1) ? 1U : static_cast<uint32_t>(Range(2, 4));
  }
  if (Chance(0.03)) kind = Chance(0.5) ? 0U : static_cast<uint32_t>(Range(5, 7));
  int tid = mode_ == 0 ? 0 : static_cast<int>(Range(0, 1));
  if (Chance(0.03)) tid = 1 - tid;
  static const uint32_t kPrivs[] = {0, 1, 3};
  uint32_t priv = Chance(0.5) ? threads_[tid].priv : kPrivs[Range(0, 2)];
  if (Chance(0.03)) priv = 2;
  const uint32_t asid = Chance(0.7) ? threads_[tid].asid : RandomAsid(tid);
  return PutField(kind, CHJ_BPU_FLUSH_KIND_MASK, CHJ_BPU_FLUSH_KIND_SHIFT) |
         PutField(static_cast<uint32_t>(tid), CHJ_BPU_FLUSH_THREAD_MASK, CHJ_BPU_FLUSH_THREAD_SHIFT) |
         PutField(priv, CHJ_BPU_FLUSH_PRIV_MASK, CHJ_BPU_FLUSH_PRIV_SHIFT) |
         PutField(asid, CHJ_BPU_FLUSH_ASID_MASK, CHJ_BPU_FLUSH_ASID_SHIFT);
}

int RandomStimulus::KnownIndex(const ThreadView& view, uint16_t fsn) const {
  const uint16_t index = Dist(view.head, fsn);
  if (index >= view.blocks.size()) return -1;
  return index;
}

// Records of the first block that has none yet, once it was fetched a few cycles ago
void RandomStimulus::MakeRecords(int tid) {
  ThreadView& v = threads_[tid];
  for (size_t i = 0; i < v.blocks.size(); ++i) {
    Block& b = v.blocks[i];
    if (b.records_made) continue;
    if (!b.fetched || cycle_ < b.fetch_cycle + 3) return;
    const int low = std::max<int>(b.start_slot, b.last_sent_slot + 1);
    const int high = b.end_slot;
    b.records_made = true;
    if (low > high) return;
    const uint64_t window = b.pc >> 4;

    // Branch records inside the block, each static location with a fixed type
    if (!burst_active_) {
      for (int s = low; s < high; ++s) {
        if (!Chance(knobs_.branch_density)) continue;
        const uint64_t h = Hash((window << 4) | static_cast<uint64_t>(s));
        RetireIn r;
        r.valid = true;
        r.tid = static_cast<uint8_t>(tid);
        r.fsn = b.fsn;
        r.slot = static_cast<uint8_t>(s);
        // Calls and returns end their block, so inside a block they retire as plain jumps
        r.type = InsideType(StaticType(h));
        r.rvc = (h >> 16) & 1;
        r.taken = r.type == kBrCond ? Chance(0.5) : Chance(0.9);
        r.target = (r.type == kBrCond || r.type == kBrJal || r.type == kBrCall)
                       ? pool_[(h >> 20) % pool_.size()]
                       : PoolPc();
        v.records.push_back(r);
      }
    }

    // Block-end record at the block's end slot
    const uint64_t h = Hash((window << 4) | static_cast<uint64_t>(high));
    RetireIn r;
    r.valid = true;
    r.tid = static_cast<uint8_t>(tid);
    r.fsn = b.fsn;
    r.slot = static_cast<uint8_t>(high);
    r.block_end = true;
    r.rvc = (h >> 16) & 1;
    if (burst_active_) {
      r.type = static_cast<uint8_t>(2 + (h >> 8) % 5);
      if (r.type != b.end_type) r.type = InsideType(r.type);
      r.taken = true;
      r.target = PoolPc();
    } else if (b.end_type != kBrNone) {
      r.type = b.end_type;
      r.taken = b.end_type == kBrCond ? (Chance(0.85) ? b.taken : !b.taken) : true;
      r.target = Chance(0.8) ? b.next_pc : PoolPc();
    } else if (Chance(knobs_.end_branch)) {
      r.type = kBrCond;
      r.taken = false;
      r.target = pool_[(h >> 20) % pool_.size()];
    }
    v.records.push_back(r);
    return;
  }
}

bool RandomStimulus::NextRecord(int tid, RetireIn& rec) {
  ThreadView& v = threads_[tid];
  if (v.records.empty()) MakeRecords(tid);
  if (v.records.empty()) return false;
  rec = v.records.front();
  v.records.pop_front();
  const int index = KnownIndex(v, rec.fsn);
  if (index >= 0) v.blocks[index].last_sent_slot = rec.slot;
  if (rec.block_end) ++retiring_[tid];
  return true;
}

// Range check on the view after this cycle's retire records
bool RandomStimulus::InRange(int tid, const RedirectIn& r) const {
  if (r.kind == kRedirStart) return true;
  const ThreadView& v = threads_[tid];
  const int index = KnownIndex(v, r.fsn);
  if (index < retiring_[tid]) return false;
  const Block& b = v.blocks[index];
  return r.slot >= b.start_slot && r.slot <= b.end_slot;
}

void RandomStimulus::DriveReset(PortsIn& in) {
  // Drive noise on every input, none of which may be accepted
  in.rst_n = false;
  in.fetch_ready = Chance(0.5);
  in.icache_stall = {Chance(0.5), Chance(0.5)};
  in.pd_redirect.valid = Chance(0.3);
  in.pd_redirect.fsn = static_cast<uint16_t>(Range(0, 0xFFFF));
  in.ex_redirect.valid = Chance(0.3);
  in.ex_redirect.kind = static_cast<uint8_t>(Range(0, 2));
  in.ex_redirect.pc = PoolPc();
  in.retire[0].valid = Chance(0.3);
  in.retire[0].block_end = true;
  in.snoop[0].valid = Chance(0.3);
  in.pcl_rsp_valid = Chance(0.3);
  pcl_rsp_planned_ = false;
  if (knobs_.pcl_answer_in_reset && !pcl_pending_.empty()) {
    // The load pipeline answers a request of before the reset while the reset lasts
    in.pcl_rsp_valid = true;
    in.pcl_rsp_tag = pcl_pending_.front().tag;
    in.pcl_rsp_status = pcl_pending_.front().status;
    in.pcl_rsp_data = pcl_pending_.front().data;
    pcl_rsp_planned_ = true;
  }
  in.psel = Chance(0.3);
  in.penable = Chance(0.5);
  in.pwrite = Chance(0.5);
  in.paddr = static_cast<uint16_t>(Range(0, 0xFFF));
  in.pwdata = static_cast<uint32_t>(Range(0, 0xFFFFFFFF));
  in.pstrb = static_cast<uint8_t>(Range(0, 15));
  apb_phase_ = ApbPhase::kIdle;

  // Set up an APB transfer whose access phase falls in cycle 0
  if (reset_left_ == 1 && (knobs_.first_cycle_access || knobs_.first_cycle_apb)) {
    apb_write_ = Chance(0.5);
    if (knobs_.shared_mode) {
      apb_write_ = true;
      apb_addr_ = kRegCtrl;
      apb_wdata_ = kCtrlShared;
      apb_strb_ = 0xF;
      shared_requested_ = true;
    } else if (apb_write_) {
      apb_addr_ = Chance(0.5) ? kRegErr : kRegCntCtrl;
      apb_wdata_ = static_cast<uint32_t>(Range(0, 0xFFFFFFFF)) & ~1U;
      apb_strb_ = 0xF;
    } else {
      static const uint16_t kReads[] = {kRegId, kRegCtrl, kRegStatus, kRegErr, kRegCntT0};
      apb_addr_ = kReads[Range(0, 4)];
    }
    in.psel = true;
    in.penable = false;
    in.pwrite = apb_write_;
    in.paddr = apb_addr_;
    in.pwdata = apb_wdata_;
    in.pstrb = apb_strb_;
    apb_phase_ = ApbPhase::kSetup;
  }
}

// Cycle 0: an access on every input
void RandomStimulus::DriveFirstCycle(PortsIn& in) {
  ThreadView& t0 = threads_[0];
  in.fetch_ready = true;
  in.icache_stall = {Chance(0.5), Chance(0.5)};

  in.ex_redirect.valid = true;
  in.ex_redirect.kind = kRedirStart;
  in.ex_redirect.tid = 0;
  in.ex_redirect.pc = PoolPc();
  in.ex_redirect.priv = t0.priv;
  in.ex_redirect.asid = t0.asid;
  planned_[0][1] = {true, true, in.ex_redirect, true};
  t0.start_pending = false;

  in.pd_redirect.valid = true;
  in.pd_redirect.tid = static_cast<uint8_t>(Range(0, 1));
  in.pd_redirect.fsn = static_cast<uint16_t>(Range(0, 0xFFFF));
  in.pd_redirect.slot = static_cast<uint8_t>(Range(0, 15));
  in.pd_redirect.type = static_cast<uint8_t>(Range(0, 6));
  in.pd_redirect.taken = true;
  in.pd_redirect.pc = PoolPc();

  for (int lane = 0; lane < kRetireLanes; ++lane) {
    RetireIn& r = in.retire[lane];
    r.valid = true;
    r.tid = static_cast<uint8_t>(Range(0, 1));
    r.fsn = static_cast<uint16_t>(Range(0, 0xFFFF));
    r.slot = static_cast<uint8_t>(Range(0, 15));
    r.type = static_cast<uint8_t>(Range(0, 6));
    r.taken = Chance(0.5);
    r.target = PoolPc();
    r.block_end = Chance(0.5);
  }
  for (int lane = 0; lane < kSnoopLanes; ++lane) {
    SnoopIn& s = in.snoop[lane];
    s.valid = true;
    s.tid = static_cast<uint8_t>(lane);
    s.fsn = static_cast<uint16_t>(Range(0, 0xFFFF));
    s.pc = PoolPc();
    s.addr = Range(0, ~0ULL);
    s.imm = static_cast<uint16_t>(Range(0, 0xFFF));
    s.size = 3;
    s.value = Range(0, ~0ULL);
  }
  in.pcl_req_ready = true;
  in.pcl_rsp_valid = true;
  in.pcl_rsp_tag = static_cast<uint8_t>(Range(0, 15));
  in.pcl_rsp_status = static_cast<uint8_t>(Range(0, 1));
  in.pcl_rsp_data = Range(0, ~0ULL);
}

// Inputs that this build ignores, and thread 1 inputs in single mode
void RandomStimulus::DriveJunk(PortsIn& in) {
  for (int lane = 0; lane < kSnoopLanes; ++lane) {
    if (in.snoop[lane].valid || !Chance(knobs_.snoop_junk)) continue;
    SnoopIn& s = in.snoop[lane];
    s.valid = true;
    s.tid = static_cast<uint8_t>(Range(0, 1));
    s.fsn = static_cast<uint16_t>(threads_[s.tid].head + Range(0, 3));
    s.pc = PoolPc();
    s.addr = Range(0, ~0ULL) & ~7ULL;
    s.imm = static_cast<uint16_t>(Range(0, 0xFFF));
    s.size = static_cast<uint8_t>(Range(0, 3));
    s.value = Range(0, ~0ULL);
  }
  DrivePcl(in);

  // Thread 1 traffic in single mode, always at an FSN that cannot be in flight
  if (mode_ != 0 || mode_pending_ || !Chance(knobs_.thread1_junk)) return;
  const ThreadView& v = threads_[1];
  const uint16_t fsn = static_cast<uint16_t>(
      Chance(0.5) ? v.head - 1 - Range(0, 100) : v.head + kShareMax + 2 + Range(0, 1000));
  switch (Range(0, 2)) {
    case 0:
      if (in.pd_redirect.valid) break;
      in.pd_redirect.valid = true;
      in.pd_redirect.tid = 1;
      in.pd_redirect.fsn = fsn;
      in.pd_redirect.slot = static_cast<uint8_t>(Range(0, 15));
      in.pd_redirect.taken = true;
      in.pd_redirect.pc = PoolPc();
      break;
    case 1:
      if (in.ex_redirect.valid) break;
      in.ex_redirect.valid = true;
      in.ex_redirect.tid = 1;
      in.ex_redirect.kind = static_cast<uint8_t>(Range(0, 1));
      in.ex_redirect.fsn = fsn;
      in.ex_redirect.slot = static_cast<uint8_t>(Range(0, 15));
      in.ex_redirect.pc = PoolPc();
      in.ex_redirect.priv = RandomPriv();
      in.ex_redirect.asid = RandomAsid(1);
      break;
    default:
      if (!in.retire[1].valid) {
        RetireIn& r = in.retire[1];
        r.valid = true;
        r.tid = 1;
        r.fsn = fsn;
        r.slot = static_cast<uint8_t>(Range(0, 15));
        r.type = static_cast<uint8_t>(Range(0, 6));
        r.taken = Chance(0.5);
        r.target = PoolPc();
        r.block_end = Chance(0.5);
      }
      break;
  }
}

void RandomStimulus::DriveRetire(PortsIn& in, bool two_blocks) {
  sent_records_.clear();
  retiring_[0] = retiring_[1] = 0;
  if (burst_hold_ > 0) {
    --burst_hold_;
    return;
  }

  int last_real_lane = -1;
  for (int lane = 0; lane < kRetireLanes; ++lane) {
    if (!two_blocks && !burst_active_ && !Chance(knobs_.retire_lane)) continue;
    int order[kThreads] = {0, 1};
    if (Chance(0.5)) std::swap(order[0], order[1]);
    for (int tid : order) {
      if (!threads_[tid].started && threads_[tid].blocks.empty()) continue;
      RetireIn rec;
      if (!NextRecord(tid, rec)) continue;
      in.retire[lane] = rec;
      sent_records_.push_back({tid, rec.block_end});
      last_real_lane = lane;
      break;
    }
  }
  if (burst_active_ && sent_records_.empty() && threads_[0].blocks.size() <= 1) burst_active_ = false;

  // Out-of-order and out-of-range records after the real ones
  if (!Chance(knobs_.retire_junk) || last_real_lane == kRetireLanes - 1) return;
  const int lane = last_real_lane + 1;
  int tid = static_cast<int>(Range(0, 1));
  if (!ThreadActive(tid)) tid = 0;
  const ThreadView& v = threads_[tid];
  RetireIn r;
  r.valid = true;
  r.tid = static_cast<uint8_t>(tid);
  r.type = static_cast<uint8_t>(Range(0, 6));
  r.taken = Chance(0.5);
  r.target = PoolPc();
  r.block_end = Chance(0.5);
  r.slot = static_cast<uint8_t>(Range(0, 15));
  const int choice = static_cast<int>(Range(0, 3));
  const bool head_known = retiring_[tid] == 0 && !v.blocks.empty();
  if (choice == 2 && head_known && v.blocks[0].last_sent_slot >= 0) {
    r.fsn = v.head;
    r.slot = static_cast<uint8_t>(Range(0, static_cast<uint64_t>(v.blocks[0].last_sent_slot)));
  } else if (choice == 3 && head_known) {
    r.fsn = static_cast<uint16_t>(v.head + 1);
  } else if (choice == 0) {
    r.fsn = static_cast<uint16_t>(v.head - 1 - Range(0, 200));
  } else {
    r.fsn = static_cast<uint16_t>(v.head + kShareMax + 2 + Range(0, 1000));
  }
  in.retire[lane] = r;
}

// A mispredict or replay at a transferred block, or a deliberately out-of-range one
bool RandomStimulus::MakeRedirect(int tid, bool allow_junk, uint8_t kind, RedirectIn& r) {
  ThreadView& v = threads_[tid];
  const int first = retiring_[tid];
  r = RedirectIn();
  r.valid = true;
  r.kind = kind;
  r.tid = static_cast<uint8_t>(tid);
  r.priv = v.priv;
  r.asid = v.asid;
  if (kind == kRedirMispredict && Chance(knobs_.context_change)) {
    r.priv = RandomPriv();
    r.asid = RandomAsid(tid);
  }
  r.taken = Chance(0.8);
  r.rvc = Chance(0.3);
  r.pc = PoolPc();

  if (allow_junk && Chance(knobs_.out_of_range)) {
    const int choice = static_cast<int>(Range(0, 2));
    if (choice == 2 && static_cast<int>(v.blocks.size()) > first) {
      const Block& b = v.blocks[Range(first, v.blocks.size() - 1)];
      if (b.start_slot > 0 || b.end_slot < 15) {
        r.fsn = b.fsn;
        if (b.start_slot > 0 && (b.end_slot == 15 || Chance(0.5))) {
          r.slot = static_cast<uint8_t>(Range(0, b.start_slot - 1));
        } else {
          r.slot = static_cast<uint8_t>(Range(b.end_slot + 1, 15));
        }
        r.type = static_cast<uint8_t>(Range(0, 6));
        return true;
      }
    }
    r.fsn = static_cast<uint16_t>(choice == 0 ? v.head - 1 - Range(0, 200)
                                              : v.head + kShareMax + 2 + Range(0, 1000));
    r.slot = static_cast<uint8_t>(Range(0, 15));
    r.type = static_cast<uint8_t>(Range(0, 6));
    return true;
  }

  // Only blocks the core holds: transferred and not rewound by a replay since
  int last = first - 1;
  while (last + 1 < static_cast<int>(v.blocks.size()) && v.blocks[last + 1].fetched) ++last;
  if (last < first) return false;
  const Block& b = v.blocks[Range(first, last)];

  // Keep slots above what already retired from the head block
  int low = b.start_slot;
  if (b.last_sent_slot >= 0) low = std::max(low, b.last_sent_slot + 1);
  if (low > b.end_slot) return false;
  r.fsn = b.fsn;
  r.slot = static_cast<uint8_t>(Range(low, b.end_slot));
  const uint64_t h = Hash(((b.pc >> 4) << 4) | r.slot);
  r.type = Chance(knobs_.any_type) ? static_cast<uint8_t>(Range(0, 6)) : StaticType(h);
  return true;
}

void RandomStimulus::DriveRedirects(PortsIn& in) {
  // Pending starts first: after reset, after a switch to shared mode, in a walk or a quiesce
  for (int tid = 0; tid < kThreads && !in.ex_redirect.valid; ++tid) {
    ThreadView& v = threads_[tid];
    bool want = v.start_pending && ThreadActive(tid);
    if (tid == 0 && knobs_.start_in_walk && since_reset_ == walk_start_at_) want = true;
    if (tid == 0 && quiesce_start_due_ == 0) {
      want = true;
      ++quiesce_starts_done_;
    }
    if (!want && ThreadActive(tid) && v.started && Chance(knobs_.start_rate)) want = true;
    if (!want) continue;
    v.priv = RandomPriv();
    v.asid = RandomAsid(tid);
    in.ex_redirect = RedirectIn();
    in.ex_redirect.valid = true;
    in.ex_redirect.kind = kRedirStart;
    in.ex_redirect.tid = static_cast<uint8_t>(tid);
    in.ex_redirect.pc = PoolPc();
    in.ex_redirect.priv = v.priv;
    in.ex_redirect.asid = v.asid;
    in.ex_redirect.fsn = static_cast<uint16_t>(Range(0, 0xFFFF));
    in.ex_redirect.slot = static_cast<uint8_t>(Range(0, 15));
    v.start_pending = false;
  }
  if (quiesce_start_due_ >= 0) --quiesce_start_due_;

  // A start in the cycle of a block-end record of the same thread
  if (!in.ex_redirect.valid && Chance(knobs_.start_with_block_end)) {
    for (const auto& sent : sent_records_) {
      if (!sent.second || !ThreadActive(sent.first)) continue;
      ThreadView& v = threads_[sent.first];
      in.ex_redirect = RedirectIn();
      in.ex_redirect.valid = true;
      in.ex_redirect.kind = kRedirStart;
      in.ex_redirect.tid = static_cast<uint8_t>(sent.first);
      in.ex_redirect.pc = PoolPc();
      in.ex_redirect.priv = v.priv;
      in.ex_redirect.asid = v.asid;
      ++start_block_end_done_;
      break;
    }
  }

  int active[kThreads];
  int count = 0;
  for (int tid = 0; tid < kThreads; ++tid) {
    if (ThreadActive(tid) && threads_[tid].started) active[count++] = tid;
  }
  if (count == 0) return;

  // Both threads redirect in one cycle
  if (count == 2 && !in.pd_redirect.valid && !in.ex_redirect.valid && Chance(knobs_.both_threads)) {
    const int pd_tid = static_cast<int>(Range(0, 1));
    RedirectIn pd;
    RedirectIn ex;
    if (MakeRedirect(pd_tid, false, kRedirMispredict, pd) &&
        MakeRedirect(1 - pd_tid, false, Chance(0.7) ? kRedirMispredict : kRedirReplay, ex)) {
      in.pd_redirect = pd;
      in.ex_redirect = ex;
      if (sent_records_.size() == 2) ++both_threads_done_;
      return;
    }
  }

  // Predecode and execute redirect of one thread
  if (!in.pd_redirect.valid && !in.ex_redirect.valid && Chance(knobs_.both_ports)) {
    const int tid = active[Range(0, count - 1)];
    RedirectIn pd;
    RedirectIn ex;
    if (MakeRedirect(tid, true, kRedirMispredict, pd) &&
        MakeRedirect(tid, true, Chance(0.7) ? kRedirMispredict : kRedirReplay, ex)) {
      in.pd_redirect = pd;
      in.ex_redirect = ex;
      return;
    }
  }

  // Dense bursts: a redirect of some kind and source in nearly every cycle
  if (dense_left_ == 0 && Chance(knobs_.dense_burst)) {
    dense_left_ = knobs_.dense_burst_cycles;
    ++dense_bursts_;
  }
  if (dense_left_ > 0) {
    --dense_left_;
    const int tid = active[Range(0, count - 1)];
    const int pick = static_cast<int>(Range(0, 9));
    RedirectIn r;
    if (pick < 4 && !in.pd_redirect.valid) {
      if (MakeRedirect(tid, true, kRedirMispredict, r)) in.pd_redirect = r;
    } else if (pick < 7 && !in.ex_redirect.valid) {
      if (MakeRedirect(tid, true, kRedirMispredict, r)) in.ex_redirect = r;
    } else if (pick < 9 && !in.ex_redirect.valid) {
      if (MakeRedirect(tid, true, kRedirReplay, r)) in.ex_redirect = r;
    }
    if (count == 2 && Chance(0.3)) {
      const int other = tid == active[0] ? active[1] : active[0];
      RedirectIn& port = in.pd_redirect.valid ? in.ex_redirect : in.pd_redirect;
      const bool execute = &port == &in.ex_redirect;
      if (!port.valid && MakeRedirect(other, true, execute && Chance(0.3) ? kRedirReplay : kRedirMispredict, r)) {
        port = r;
      }
    }
  }

  if (Chance(knobs_.mispredict_rate)) {
    const int tid = active[Range(0, count - 1)];
    const bool predecode = Chance(knobs_.predecode_share);
    RedirectIn& port = predecode ? in.pd_redirect : in.ex_redirect;
    RedirectIn r;
    if (!port.valid && MakeRedirect(tid, true, kRedirMispredict, r)) port = r;
  }
  if (Chance(knobs_.replay_rate) && !in.ex_redirect.valid) {
    const int tid = active[Range(0, count - 1)];
    RedirectIn r;
    if (MakeRedirect(tid, true, kRedirReplay, r)) in.ex_redirect = r;
  }
}

// Decide which redirects take effect, by the rules of two redirects in one cycle
void RandomStimulus::PlanWinner(int tid, const PortsIn& in) {
  PlannedRedirect& pd = planned_[tid][0];
  PlannedRedirect& ex = planned_[tid][1];
  pd = PlannedRedirect();
  ex = PlannedRedirect();
  if (in.pd_redirect.valid && in.pd_redirect.tid == tid) {
    pd.valid = true;
    pd.in = in.pd_redirect;
    pd.in.kind = kRedirMispredict;
    pd.accepted = ThreadActive(tid) && InRange(tid, pd.in);
  }
  if (in.ex_redirect.valid && in.ex_redirect.tid == tid) {
    ex.valid = true;
    ex.execute = true;
    ex.in = in.ex_redirect;
    ex.accepted = ThreadActive(tid) && InRange(tid, ex.in);
  }
  if (pd.accepted && ex.accepted) {
    if (ex.in.kind == kRedirStart) {
      pd.accepted = false;
    } else {
      const uint16_t head = threads_[tid].head;
      const uint32_t pd_age = (static_cast<uint32_t>(Dist(head, pd.in.fsn)) << 4) | pd.in.slot;
      const uint32_t ex_age = (static_cast<uint32_t>(Dist(head, ex.in.fsn)) << 4) | ex.in.slot;
      if (pd_age < ex_age) {
        ex.accepted = false;
      } else {
        pd.accepted = false;
      }
    }
  }
}

void RandomStimulus::DriveApb(PortsIn& in) {
  // Access phase of the transfer set up earlier, held until PREADY completes it
  if (apb_phase_ == ApbPhase::kSetup || apb_phase_ == ApbPhase::kAccess) {
    in.psel = true;
    in.penable = true;
    in.pwrite = apb_write_;
    in.paddr = apb_addr_;
    in.pwdata = apb_wdata_;
    in.pstrb = apb_strb_;
    apb_phase_ = ApbPhase::kAccess;
    return;
  }

  // Idle bus with noise on the fields
  in.psel = false;
  in.penable = false;
  in.pwrite = Chance(0.5);
  in.paddr = static_cast<uint16_t>(Range(0, 0xFFF));
  in.pwdata = static_cast<uint32_t>(Range(0, 0xFFFFFFFF));
  in.pstrb = static_cast<uint8_t>(Range(0, 15));

  bool start = false;
  apb_write_ = false;
  apb_wdata_ = 0;
  apb_strb_ = 0;
  const uint32_t ctrl_keep = ctrl_mode_req_;

  if (knobs_.shared_mode && !shared_requested_ && !mode_pending_ && mode_ == 0) {
    // Switch to shared mode once after reset
    start = true;
    apb_write_ = true;
    apb_addr_ = kRegCtrl;
    apb_wdata_ = kCtrlShared;
    apb_strb_ = 0xF;
    shared_requested_ = true;
  } else if (mode_pending_ && cycle_ >= last_status_poll_ + (knobs_.walk_end_snoops ? 0 : 50)) {
    start = true;
    apb_addr_ = kRegStatus;
    last_status_poll_ = cycle_;
  } else if (!script_.empty() && !(script_.front().addr == kRegCtrl && script_.front().write && mode_pending_ &&
                                   script_.front().expect_err != 1)) {
    // Scripted register access
    start = true;
    script_op_ = script_.front();
    script_.pop_front();
    script_active_ = true;
    apb_write_ = script_op_.write;
    apb_addr_ = script_op_.addr;
    apb_wdata_ = script_op_.data;
    apb_strb_ = script_op_.strb;
  } else if (knobs_.register_sweep && script_.empty() && counter_sweeps_done_ < knobs_.counter_sweeps &&
             sweep_queued_ && !mode_pending_ && blocks_retired_ > 200) {
    QueueCounterSweep();
  } else if (mode_write_due_ && hold_ready_low_ == 0 && !mode_pending_ && window_swept_) {
    start = true;
    apb_write_ = true;
    apb_addr_ = kRegCtrl;
    apb_wdata_ = static_cast<uint32_t>(Range(0, 0xFFFFFFFF)) & ~CHJ_BPU_CTRL_MODE_REQ_MASK;
    apb_wdata_ |= PutField(NextMode(), CHJ_BPU_CTRL_MODE_REQ_MASK, CHJ_BPU_CTRL_MODE_REQ_SHIFT);

    // Keep pre-computation and lookahead on, so chains run through every change
    if (knobs_.walk_end_snoops) apb_wdata_ |= kCtrlEnables;
    apb_strb_ = static_cast<uint8_t>(1U | Range(0, 15));
    mode_write_due_ = false;
  } else if (knobs_.flush_rate > 0 && !mode_pending_ && Chance(knobs_.flush_rate)) {
    start = true;
    apb_write_ = true;
    apb_addr_ = kRegFlush;
    apb_wdata_ = FlushCommand();
    apb_strb_ = 0xF;
    flush_sent_ = true;
    flush_mode_ = mode_;
  } else if (Chance(knobs_.apb_rate)) {
    start = true;
    const int choice = static_cast<int>(Range(0, knobs_.apb_errors ? 13 : 8));
    switch (choice) {
      case 0:
        apb_addr_ = kRegId;
        break;
      case 1:
        apb_addr_ = Chance(0.5) ? kRegCtrl : kRegStatus;
        break;
      case 2:
        apb_addr_ = Chance(0.5) ? kRegErr : kRegCntCtrl;
        break;
      case 3:
      case 4:
        apb_addr_ = static_cast<uint16_t>((Chance(0.5) ? kRegCntT0 : kRegCntT1) + 4 * Range(0, kRegCntWindow - 1));
        break;
      case 5:
        // CTRL fields other than the mode, with random strobes
        apb_write_ = true;
        apb_addr_ = kRegCtrl;
        apb_wdata_ = (static_cast<uint32_t>(Range(0, 0xFFFFFFFF)) & ~CHJ_BPU_CTRL_MODE_REQ_MASK) |
                     PutField(ctrl_keep, CHJ_BPU_CTRL_MODE_REQ_MASK, CHJ_BPU_CTRL_MODE_REQ_SHIFT);
        apb_strb_ = static_cast<uint8_t>(Range(0, 15));
        break;
      case 6:
        apb_write_ = true;
        apb_addr_ = kRegErr;
        apb_wdata_ = static_cast<uint32_t>(Range(0, 0xFFFFFFFF));
        apb_strb_ = static_cast<uint8_t>(Range(0, 15));
        break;
      case 7:
        apb_write_ = true;
        apb_addr_ = kRegCntCtrl;
        apb_wdata_ = (Chance(0.2) ? CHJ_BPU_CNT_CTRL_FREEZE_MASK : 0U) | (Chance(0.3) ? CHJ_BPU_CNT_CTRL_CLEAR_MASK : 0U);
        apb_strb_ = Chance(0.9) ? 0xF : static_cast<uint8_t>(Range(0, 15));
        break;
      case 8:
        apb_addr_ = kRegFlush;
        break;
      case 9:
        // Unmapped or unaligned offsets
        apb_write_ = Chance(0.5);
        apb_wdata_ = static_cast<uint32_t>(Range(0, 0xFFFFFFFF));
        apb_strb_ = 0xF;
        switch (Range(0, 2)) {
          case 0:
            apb_addr_ = static_cast<uint16_t>(kRegFirstHole + 4 * Range(0, kRegHoles - 1));
            break;
          case 1:
            apb_addr_ = static_cast<uint16_t>(kRegCntT0 + 4 * Range(0, (0x1000 - kRegCntT0) / 4 - 1));
            break;
          default:
            apb_addr_ = static_cast<uint16_t>((Range(0, 0x1FF) & ~3ULL) | Range(1, 3));
            break;
        }
        break;
      case 10: {
        // Writes to read-only registers
        static const uint16_t kReadOnly[] = {kRegId, kRegStatus, kRegCntT0, CounterOffset(1, 9)};
        apb_write_ = true;
        apb_addr_ = kReadOnly[Range(0, 3)];
        apb_wdata_ = static_cast<uint32_t>(Range(0, 0xFFFFFFFF));
        apb_strb_ = 0xF;
        break;
      }
      case 11:
        apb_write_ = true;
        apb_addr_ = kRegFlush;
        apb_wdata_ = static_cast<uint32_t>(Range(0, 0xFFFFFFFF));
        apb_strb_ = 0xF;
        break;
      case 12:
        // Partitioned or reserved mode request
        apb_write_ = true;
        apb_addr_ = kRegCtrl;
        apb_wdata_ = (static_cast<uint32_t>(Range(0, 0xFFFFFFFF)) & ~CHJ_BPU_CTRL_MODE_REQ_MASK) |
                     (static_cast<uint32_t>(Range(CHJ_BPU_MODE_PART, 3)) << CHJ_BPU_CTRL_MODE_REQ_SHIFT);
        apb_strb_ = static_cast<uint8_t>(1U | Range(0, 15));
        break;
      default:
        // A mode change while one is pending, else a plain STATUS read
        if (mode_pending_) {
          apb_write_ = true;
          apb_addr_ = kRegCtrl;
          apb_wdata_ = PutField(ctrl_mode_req_ ^ 1U, CHJ_BPU_CTRL_MODE_REQ_MASK, CHJ_BPU_CTRL_MODE_REQ_SHIFT);
          apb_strb_ = 0xF;
        } else {
          apb_addr_ = kRegStatus;
        }
        break;
    }
  }
  if (!start) return;
  in.psel = true;
  in.penable = false;
  in.pwrite = apb_write_;
  in.paddr = apb_addr_;
  in.pwdata = apb_wdata_;
  in.pstrb = apb_strb_;
  apb_phase_ = ApbPhase::kSetup;
  ++apb_transfers_;
}

// Fill a thread's queue share behind a stalled cache, then replay into it
void RandomStimulus::DriveReplayFull(PortsIn& in) {
  ++replay_phase_cycles_;
  switch (replay_phase_) {
    case ReplayPhase::kOff:
      if (replay_rounds_done_ < knobs_.replay_full_rounds && since_reset_ > kWalkCycles + 100 &&
          !mode_pending_ && threads_[0].started && Chance(0.002)) {
        replay_phase_ = ReplayPhase::kAccept;
        replay_phase_cycles_ = 0;
      }
      break;
    case ReplayPhase::kAccept:
      in.fetch_ready = true;
      if (threads_[0].blocks.size() >= 4 || replay_phase_cycles_ > 300) {
        replay_phase_ = ReplayPhase::kFill;
        replay_phase_cycles_ = 0;
      }
      break;
    case ReplayPhase::kFill:
      in.fetch_ready = false;
      in.icache_stall = {true, true};
      if (replay_phase_cycles_ > 160) {
        replay_phase_ = ReplayPhase::kReplay;
        replay_phase_cycles_ = 0;
      }
      break;
    case ReplayPhase::kReplay: {
      in.fetch_ready = false;
      in.icache_stall = {true, true};
      RedirectIn r;
      if (!in.ex_redirect.valid && MakeRedirect(0, false, kRedirReplay, r)) in.ex_redirect = r;
      replay_phase_ = ReplayPhase::kDrain;
      replay_phase_cycles_ = 0;
      break;
    }
    case ReplayPhase::kDrain:
      in.fetch_ready = true;
      if (replay_phase_cycles_ > 300) {
        replay_phase_ = ReplayPhase::kOff;
        ++replay_rounds_done_;
      }
      break;
  }
}

void RandomStimulus::drive(uint64_t cycle, const PortsOut& prev, PortsIn& in) {
  (void)prev;
  cycle_ = cycle;
  in = PortsIn();
  sent_records_.clear();
  retiring_[0] = retiring_[1] = 0;

  // Enter a reset in mid-traffic at its share of the work
  if (!in_reset_ && resets_done_ < static_cast<int>(reset_at_blocks_.size()) &&
      blocks_retired_ >= reset_at_blocks_[resets_done_]) {
    in_reset_ = true;
    reset_left_ = static_cast<int>(Range(1, 8));
    ++resets_done_;
  }

  // Enter a short reset in an open scripted access, every other one on the last access of a script
  if (!in_reset_ && script_active_ && script_resets_done_ < knobs_.script_resets) {
    bool place = false;
    if (script_resets_done_ % 2 == 0) {
      place = script_.empty() && (apb_phase_ == ApbPhase::kAccess || Chance(0.5));
    } else if (script_reset_wait_ > 0) {
      --script_reset_wait_;
    } else {
      place = true;
    }
    if (place) {
      in_reset_ = true;
      reset_left_ = static_cast<int>(Range(1, 3));
      if (script_.empty()) ++script_resets_last_;
      ++script_resets_done_;
      script_reset_wait_ = Range(0, 300);
    }
  }
  if (in_reset_) {
    DriveReset(in);
    for (int tid = 0; tid < kThreads; ++tid) planned_[tid][0] = planned_[tid][1] = PlannedRedirect();
    if (--reset_left_ <= 0) in_reset_ = false;
    return;
  }
  in.rst_n = true;
  if (knobs_.register_sweep && !sweep_queued_) QueueRegisterSweep();

  if (since_reset_ == 0 && knobs_.first_cycle_access) {
    DriveFirstCycle(in);
    DriveApb(in);
    for (int tid = 0; tid < kThreads; ++tid) PlanWinner(tid, in);
    return;
  }

  // Fetch backpressure and stall hints
  for (int tid = 0; tid < kThreads; ++tid) {
    ThreadView& v = threads_[tid];
    v.stall = v.stall ? !Chance(knobs_.stall_off) : Chance(knobs_.stall_on);
    in.icache_stall[tid] = v.stall;
  }
  in.fetch_ready = Chance(knobs_.fetch_ready);
  if (hold_ready_low_ > 0) {
    in.fetch_ready = false;
    --hold_ready_low_;
  }

  // Replay of a block after reset at cycle 1
  if (since_reset_ == 1 && knobs_.first_cycle_access) {
    in.ex_redirect.valid = true;
    in.ex_redirect.kind = kRedirReplay;
    in.ex_redirect.fsn = static_cast<uint16_t>(Range(0, 0xFFFF));
    in.ex_redirect.slot = static_cast<uint8_t>(Range(0, 15));
    in.ex_redirect.priv = threads_[0].priv;
    in.ex_redirect.asid = threads_[0].asid;
  }

  // Scenario phases
  const bool replay_busy = replay_phase_ != ReplayPhase::kOff && replay_phase_ != ReplayPhase::kDrain;
  if (knobs_.replay_full_rounds > 0) DriveReplayFull(in);

  // Retire burst: hold retire, then two block ends per cycle
  if (!burst_active_ && burst_hold_ == 0 && Chance(knobs_.burst_retire)) {
    burst_hold_ = 40;
  } else if (burst_hold_ == 1) {
    burst_active_ = true;
  }
  if (mode_write_due_ == false && !mode_pending_ && Chance(knobs_.mode_change_rate) && !replay_busy &&
      (!knobs_.flush_each_mode || FlushKindsDone(mode_))) {
    mode_write_due_ = true;
    hold_ready_low_ = static_cast<int>(Range(5, 30));
  }

  const bool two_retires = Chance(knobs_.both_threads);
  if (!replay_busy) {
    DriveRetire(in, two_retires);
    if (!in.ex_redirect.valid) DriveRedirects(in);
  }
  DriveSnoops(in);
  DriveJunk(in);

  // Fill both snoop lanes around a mode change, then read every counter once the window is over
  if (InSnoopWindow()) {
    DriveWindowSnoops(in);
  } else if (walk_seen_ && !window_swept_ && !mode_pending_) {
    window_swept_ = true;
    ++snoop_windows_;
    QueueCounterSweep();
  }
  DriveApb(in);
  for (int tid = 0; tid < kThreads; ++tid) PlanWinner(tid, in);
  redirects_sent_ += (in.pd_redirect.valid ? 1 : 0) + (in.ex_redirect.valid ? 1 : 0);
}

void RandomStimulus::ObserveApb(const PortsIn& in, const PortsOut& out) {
  if (!(in.psel && in.penable && out.pready)) return;
  if (apb_phase_ == ApbPhase::kAccess) apb_phase_ = ApbPhase::kIdle;
  if (script_active_) {
    script_active_ = false;
    CheckScriptOp(script_op_, out);
  }
  if (in.pwrite && in.paddr == kRegFlush && flush_sent_) {
    flush_sent_ = false;
    const uint32_t kind = GetField(in.pwdata, CHJ_BPU_FLUSH_KIND_MASK, CHJ_BPU_FLUSH_KIND_SHIFT);
    if (out.pslverr) {
      ++flushes_refused_;
    } else if (kind >= 1 && kind <= 4 && flush_mode_ < 3) {
      ++flushes_done_[flush_mode_][kind - 1];
    }
  }
  if (in.pwrite && in.paddr == kRegCtrl && !out.pslverr) {
    const uint8_t new_req =
        (in.pstrb & 1U)
            ? static_cast<uint8_t>(GetField(in.pwdata, CHJ_BPU_CTRL_MODE_REQ_MASK, CHJ_BPU_CTRL_MODE_REQ_SHIFT))
            : ctrl_mode_req_;
    if (!mode_pending_ && new_req != mode_) {
      mode_pending_ = true;
      pending_since_ = cycle_;
      last_status_poll_ = cycle_;
      walk_seen_ = false;
      for (int tid = 0; tid < kThreads; ++tid) {
        quiesce_fsns_[tid].clear();
        for (const Block& b : threads_[tid].blocks) quiesce_fsns_[tid].push_back(b.fsn);
      }
      if (knobs_.start_in_quiesce) quiesce_start_due_ = static_cast<int>(Range(1, 60));
    }
    ctrl_mode_req_ = new_req;
  }
  if (!in.pwrite && in.paddr == kRegStatus && !out.pslverr) {
    const uint8_t mode = static_cast<uint8_t>(GetField(out.prdata, CHJ_BPU_STATUS_MODE_MASK, CHJ_BPU_STATUS_MODE_SHIFT));
    const bool pending = (out.prdata & CHJ_BPU_STATUS_MODE_PENDING_MASK) != 0;
    const bool walk = (out.prdata & CHJ_BPU_STATUS_WALK_BUSY_MASK) != 0;
    const bool init_done = (out.prdata & CHJ_BPU_STATUS_INIT_DONE_MASK) != 0;
    if (mode_pending_ && pending && walk && init_done && !walk_seen_) {
      walk_seen_ = true;
      walk_seen_at_ = cycle_;
      window_swept_ = false;
    }
    if (mode_pending_ && !pending) {
      if (mode == ctrl_mode_req_) ++mode_changes_done_;
      if (mode < 3 && mode_ < 3 && mode != mode_) transitions_ |= 1U << (3 * mode_ + mode);
      if (mode != 0) {
        threads_[1].start_pending = true;
      } else {
        threads_[1].started = false;
        threads_[1].start_pending = false;
      }
    }
    mode_ = mode;
    mode_pending_ = pending;
  }
}

void RandomStimulus::ObserveTransfer(const PortsIn& in, const PortsOut& out) {
  if (!(out.fetch.valid && in.fetch_ready)) return;
  ++transfers_;
  const int tid = out.fetch.tid & 1U;
  ThreadView& v = threads_[tid];

  // Drop a request squashed by a redirect of the cycle before, which acts in this cycle
  for (const PlannedRedirect& plan : squashing_[tid]) {
    if (!plan.valid || !plan.accepted) continue;
    const uint16_t distance = Dist(plan.in.fsn, out.fetch.fsn);
    if (plan.in.kind == kRedirStart || (plan.in.kind == kRedirMispredict && distance != 0 && distance < 0x8000) ||
        (plan.in.kind == kRedirReplay && distance < 0x8000)) {
      return;
    }
  }
  const uint16_t index = Dist(v.head, out.fetch.fsn);
  if (index == v.blocks.size()) {
    Block b;
    b.fsn = out.fetch.fsn;
    b.pc = out.fetch.pc;
    b.start_slot = out.fetch.pc & 15U;
    b.end_slot = out.fetch.end_slot;
    b.end_type = out.fetch.end_type;
    b.taken = out.fetch.taken;
    b.next_pc = out.fetch.next_pc;
    b.fetched = true;
    b.fetch_cycle = cycle_;
    v.blocks.push_back(b);
  } else if (index < v.blocks.size()) {
    v.blocks[index].fetched = true;
    v.blocks[index].fetch_cycle = cycle_;
  }
}

void RandomStimulus::ObserveRetire(const PortsIn& in) {
  (void)in;
  for (const auto& sent : sent_records_) {
    if (!sent.second) continue;
    ThreadView& v = threads_[sent.first];
    if (v.blocks.empty()) continue;
    v.blocks.pop_front();
    ++v.head;
    ++blocks_retired_;
  }
}

void RandomStimulus::ApplyRedirect(const RedirectIn& r, bool execute) {
  ThreadView& v = threads_[r.tid & 1U];
  if (execute) {
    v.priv = r.priv;
    v.asid = r.asid;
  }
  if (r.kind == kRedirStart) {
    v.blocks.clear();
    v.records.clear();
    v.started = true;
    return;
  }
  const int index = KnownIndex(v, r.fsn);
  if (index < 0) return;

  // Drop the queued records from the redirected block on
  while (!v.records.empty() && Dist(v.head, v.records.back().fsn) >= index) v.records.pop_back();
  if (r.kind == kRedirMispredict) {
    Block& b = v.blocks[index];
    b.end_slot = r.slot;
    b.end_type = r.type;
    b.taken = r.taken;
    b.next_pc = r.pc;
    b.records_made = false;
    v.blocks.erase(v.blocks.begin() + index + 1, v.blocks.end());
  } else {
    for (size_t i = index; i < v.blocks.size(); ++i) {
      v.blocks[i].fetched = false;
      v.blocks[i].records_made = false;
    }
  }
}

void RandomStimulus::observe(uint64_t cycle, const PortsIn& in, const PortsOut& out) {
  cycle_ = cycle;
  ObservePcl(in, out);
  if (!in.rst_n) {
    const uint64_t retired = blocks_retired_;
    const ApbPhase phase = apb_phase_;
    ResetViews();
    blocks_retired_ = retired;
    apb_phase_ = phase;
    return;
  }
  ObserveApb(in, out);
  ObserveTransfer(in, out);
  ObserveRetire(in);
  for (int tid = 0; tid < kThreads; ++tid) {
    for (const PlannedRedirect& plan : planned_[tid]) {
      if (plan.valid && plan.accepted) ApplyRedirect(plan.in, plan.execute);
    }
    squashing_[tid][0] = planned_[tid][0];
    squashing_[tid][1] = planned_[tid][1];
  }
  ++since_reset_;
}

bool RandomStimulus::done() const {
  return !in_reset_ && blocks_retired_ >= knobs_.target_blocks && counter_sweeps_done_ >= knobs_.counter_sweeps &&
         (!knobs_.register_sweep || (sweep_queued_ && script_.empty() && !script_active_)) &&
         resets_done_ >= knobs_.mid_resets && script_resets_done_ >= knobs_.script_resets &&
         mode_changes_done_ >= knobs_.target_mode_changes &&
         replay_rounds_done_ >= knobs_.replay_full_rounds &&
         start_block_end_done_ >= knobs_.target_start_block_end &&
         quiesce_starts_done_ >= knobs_.target_quiesce_starts &&
         both_threads_done_ >= knobs_.target_both_threads && pcl_requests_ >= knobs_.target_pcl_requests &&
         pcl_stretches_ >= knobs_.target_ready_low_stretches &&
         (!knobs_.all_transitions || transitions_ == kAllTransitions) &&
         (!knobs_.flush_each_mode || (FlushKindsDone(0) && FlushKindsDone(1) && FlushKindsDone(2))) &&
         FlushesOfKind(4) >= knobs_.target_asid_flushes &&
         (!knobs_.walk_end_snoops || (snoop_windows_ >= knobs_.target_mode_changes && script_.empty() && !script_active_));
}

std::string RandomStimulus::summary() const {
  std::ostringstream s;
  s << "retired " << blocks_retired_ << "/" << knobs_.target_blocks << ", transfers " << transfers_
    << ", redirect inputs " << redirects_sent_ << ", apb " << apb_transfers_ << ", resets "
    << resets_done_ << "/" << knobs_.mid_resets << ", mode changes " << mode_changes_done_ << "/"
    << knobs_.target_mode_changes << ", replay rounds " << replay_rounds_done_ << "/"
    << knobs_.replay_full_rounds << ", starts with block end " << start_block_end_done_ << "/"
    << knobs_.target_start_block_end << ", starts in quiesce " << quiesce_starts_done_ << "/"
    << knobs_.target_quiesce_starts << ", two-thread redirects " << both_threads_done_ << "/"
    << knobs_.target_both_threads;
  if (knobs_.script_resets > 0) {
    s << ", resets in register scripts " << script_resets_done_ << "/" << knobs_.script_resets << " ("
      << script_resets_last_ << " on the last access)";
  }
  if (knobs_.dense_burst > 0) s << ", dense bursts " << dense_bursts_;
  if (knobs_.all_transitions) s << ", transitions " << std::hex << transitions_ << std::dec;
  if (knobs_.flush_rate > 0) {
    s << ", flushes accepted by mode and kind";
    for (int m = 0; m < 3; ++m) {
      s << " m" << m << ":";
      for (int k = 0; k < 4; ++k) s << (k ? "/" : "") << flushes_done_[m][k];
    }
    s << " refused " << flushes_refused_;
  }
  if (knobs_.walk_end_snoops) s << ", snoop windows " << snoop_windows_ << " with " << window_snoops_ << " snoops";
  s << ", site snoops " << site_snoops_ << ", pcl requests " << pcl_requests_ << "/" << knobs_.target_pcl_requests
    << " answered " << pcl_answered_ << " no_trans " << pcl_no_trans_sent_ << " out_of_order " << pcl_out_of_order_
    << " junk " << pcl_junk_sent_ << " ready_low_stretches " << pcl_stretches_ << "/"
    << knobs_.target_ready_low_stretches << " dropped_by_reset " << pcl_dropped_by_reset_;
  if (knobs_.register_sweep) {
    s << ", register checks " << script_checks_ << ", counter sweeps " << counter_sweeps_done_ << "/"
      << knobs_.counter_sweeps;
  }
  return s.str();
}

// Every register after reset, every write and every PSLVERR case, in the reset walk and after it
void RandomStimulus::QueueRegisterSweep() {
  auto read = [this](uint16_t addr, int err, bool check, uint32_t value, uint32_t mask = 0xFFFFFFFF) {
    ScriptOp op;
    op.addr = addr;
    op.expect_err = err;
    op.expect_data = check;
    op.data_value = value;
    op.data_mask = mask;
    script_.push_back(op);
  };
  auto write = [this](uint16_t addr, uint32_t data, uint8_t strb, int err) {
    ScriptOp op;
    op.write = true;
    op.addr = addr;
    op.data = data;
    op.strb = strb;
    op.expect_err = err;
    script_.push_back(op);
  };

  // Reset values, read during the reset walk
  read(kRegId, 0, true, CHJ_BPU_ID_VALUE);
  read(kRegCtrl, 0, true, CHJ_BPU_CTRL_RESET);
  read(kRegStatus, 0, true, CHJ_BPU_STATUS_WALK_BUSY_MASK, kStatusFlags);
  read(kRegFlush, 0, true, 0);
  // A response with no tag outstanding sets ERR.pcl_tag, which is left to the comparison with the model
  read(kRegErr, 0, true, 0, ~CHJ_BPU_ERR_PCL_TAG_MASK);
  read(kRegCntCtrl, 0, true, 0);
  // Thread 0 starts in the walk, and snoops and responses with nothing in flight count drops
  // (counters 20, 24, 26 and the learning and launch drops 29 to 31), so those are left to the
  // comparison with the model
  auto fixed_zero = [](unsigned i) {
    return i != CHJ_BPU_CNT_REDIR_START && i != CHJ_BPU_CNT_SNOOPS_DROPPED && i != CHJ_BPU_CNT_INPUTS_DROPPED &&
           i != CHJ_BPU_CNT_PCL_RSP_DROPPED && (i < CHJ_BPU_CNT_LEARN_DROPPED || i > CHJ_BPU_CNT_LEARN_FILTERED);
  };
  for (int i = 0; i < kRegCntWindow; ++i) read(CounterOffset(0, i), 0, fixed_zero(i), 0);
  for (int i = 0; i < kRegCntWindow; ++i) read(CounterOffset(1, i), 0, fixed_zero(i), 0);

  // Unmapped and unaligned offsets
  static const uint16_t kUnmapped[] = {kRegFirstHole,  kRegFirstHole + 4, 0x0FC,     0x100,     0x1FC,
                                       kRegCntEnd,     0x7FC,             0xFFC,     kRegId + 1, kRegId + 2,
                                       kRegId + 3,     kRegCntT0 + 2,     kRegCntT1 + 1};
  for (uint16_t addr : kUnmapped) {
    read(addr, 1, true, 0);
    write(addr, 0xFFFFFFFF, 0xF, 1);
  }

  // Writes to read-only registers and counters, and to FLUSH
  write(kRegId, 0, 0xF, 1);
  write(kRegStatus, 0xFFFFFFFF, 0xF, 1);
  for (int i = 0; i < kRegCntWindow; i += 5) {
    write(CounterOffset(0, i), 0x1234, 0xF, 1);
    write(CounterOffset(1, i), 0x1234, 0x1, 1);
  }
  // FLUSH kind 1 is accepted during the reset walk and quiesces the block, so the kind 4 write and
  // the mode request below are refused by the quiesce
  write(kRegFlush, PutField(CHJ_BPU_FLUSH_ALL, CHJ_BPU_FLUSH_KIND_MASK, CHJ_BPU_FLUSH_KIND_SHIFT), 0xF, 0);
  write(kRegFlush,
        PutField(7, CHJ_BPU_FLUSH_ASID_MASK, CHJ_BPU_FLUSH_ASID_SHIFT) |
            PutField(CHJ_BPU_FLUSH_THREAD_ASID, CHJ_BPU_FLUSH_KIND_MASK, CHJ_BPU_FLUSH_KIND_SHIFT),
        0xF, 1);
  read(kRegId, 0, true, CHJ_BPU_ID_VALUE);
  read(kRegStatus, 0, true,
       CHJ_BPU_STATUS_QUIESCE_MASK | CHJ_BPU_STATUS_WALK_BUSY_MASK | CHJ_BPU_STATUS_FLUSH_BUSY_MASK, kStatusFlags);

  // CTRL fields with every strobe, the mode kept at 0, and refused mode requests
  for (uint8_t strb = 0; strb < 16; ++strb) {
    write(kRegCtrl, (0xFFFFF0FCu ^ (uint32_t(strb) << 8)) & ~CHJ_BPU_CTRL_MODE_REQ_MASK, strb, 0);
    read(kRegCtrl, 0, false, 0);
  }
  const uint32_t ctrl_fields = CHJ_BPU_CTRL_PCE_EN_MASK | CHJ_BPU_CTRL_LOOKAHEAD_EN_MASK |
                               CHJ_BPU_CTRL_CONF_THRESHOLD_MASK | CHJ_BPU_CTRL_WAIT_LIMIT_MASK;
  const uint32_t mode_part = PutField(CHJ_BPU_MODE_PART, CHJ_BPU_CTRL_MODE_REQ_MASK, CHJ_BPU_CTRL_MODE_REQ_SHIFT);
  write(kRegCtrl, ctrl_fields | mode_part, 0xF, 1);
  write(kRegCtrl, CHJ_BPU_CTRL_MODE_REQ_MASK, 0x1, 1);
  write(kRegCtrl, mode_part, 0xE, 0);  // byte 0 not strobed, so mode_req stays 0
  write(kRegCtrl, CHJ_BPU_CTRL_RESET, 0xF, 0);
  read(kRegCtrl, 0, true, CHJ_BPU_CTRL_RESET);

  // ERR and CNT_CTRL with partial strobes
  write(kRegErr, 0xFFFFFFFF, 0xE, 0);
  write(kRegErr, 0xFFFFFFFF, 0x1, 0);
  read(kRegErr, 0, false, 0);
  write(kRegCntCtrl, CHJ_BPU_CNT_CTRL_FREEZE_MASK, 0xF, 0);
  read(kRegCntCtrl, 0, true, CHJ_BPU_CNT_CTRL_FREEZE_MASK);
  write(kRegCntCtrl, CHJ_BPU_CNT_CTRL_FREEZE_MASK | CHJ_BPU_CNT_CTRL_CLEAR_MASK, 0xE, 0);
  read(kRegCntCtrl, 0, true, CHJ_BPU_CNT_CTRL_FREEZE_MASK);
  write(kRegCntCtrl, CHJ_BPU_CNT_CTRL_CLEAR_MASK, 0x1, 0);
  read(kRegCntCtrl, 0, true, 0x0);
  for (int i = 0; i < 28; i += 3) read(CounterOffset(0, i), 0, false, 0);
  for (int i = kRegCntCount; i < kRegCntWindow; ++i) read(CounterOffset(1, i), 0, true, 0);
  sweep_queued_ = true;
}

// Every counter of both threads, read while traffic runs
void RandomStimulus::QueueCounterSweep() {
  for (int t = 0; t < kThreads; ++t) {
    for (int i = 0; i < kRegCntWindow; ++i) {
      ScriptOp op;
      op.addr = CounterOffset(t, i);
      op.expect_err = 0;
      op.expect_data = i >= kRegCntCount;
      op.counter_sweep_end = t == kThreads - 1 && i == kRegCntWindow - 1;
      script_.push_back(op);
    }
  }
}

void RandomStimulus::CheckScriptOp(const ScriptOp& op, const PortsOut& out) {
  ++script_checks_;
  std::ostringstream s;
  if (op.expect_err >= 0 && static_cast<int>(out.pslverr) != op.expect_err) {
    s << "APB " << (op.write ? "write" : "read") << " of 0x" << std::hex << op.addr << " gave PSLVERR "
      << out.pslverr << ", the specification gives " << op.expect_err;
  } else if (!op.write && (op.expect_data || op.expect_err == 1) &&
             ((out.prdata ^ op.data_value) & op.data_mask) != 0) {
    s << "APB read of 0x" << std::hex << op.addr << " returned 0x" << out.prdata << ", the specification gives 0x"
      << op.data_value << " under mask 0x" << op.data_mask;
  }
  if (s.tellp() != 0) throw std::runtime_error("register check: " + s.str());
  if (op.counter_sweep_end) ++counter_sweeps_done_;
}

// Snoops of load sites: a producer whose value is an object address, then a consumer that loads from it
void RandomStimulus::DriveSnoops(PortsIn& in) {
  if (knobs_.snoop_sites <= 0) return;
  int lane = 0;
  auto fsn_for = [this](int tid, uint64_t pc, uint16_t* fsn) {
    const ThreadView& v = threads_[tid];
    std::vector<uint16_t> fits;
    for (const Block& b : v.blocks) {
      const uint8_t slot = pc & 15U;
      if (b.fetched && slot >= b.start_slot && slot <= b.end_slot) fits.push_back(b.fsn);
    }
    if (fits.empty()) return false;
    *fsn = fits[Range(0, fits.size() - 1)];
    if (Chance(knobs_.snoop_stale)) *fsn = static_cast<uint16_t>(v.head + v.blocks.size() + Range(1, 40));
    return true;
  };
  auto emit = [&](int tid, uint64_t pc, uint64_t addr, uint16_t imm, uint64_t value) {
    uint16_t fsn = 0;
    if (lane >= kSnoopLanes || !fsn_for(tid, pc, &fsn)) return false;
    SnoopIn& s = in.snoop[lane++];
    s.valid = true;
    s.tid = static_cast<uint8_t>(tid);
    s.fsn = fsn;
    s.pc = pc;
    s.addr = addr;
    s.imm = imm;
    s.size = Chance(0.9) ? 3 : static_cast<uint8_t>(Range(0, 2));
    s.value = value;
    ++site_snoops_;
    return true;
  };

  // Consumers of earlier producers first
  while (!consumer_due_.empty() && lane < kSnoopLanes) {
    const ConsumerDue due = consumer_due_.front();
    consumer_due_.pop_front();
    const LoadSite& site = sites_[due.tid][due.site];
    const uint64_t target = site.object + site.imm;
    uint64_t value = 0x80100000ULL + ((target * 0x9E3779B97F4A7C15ULL) >> 52) * 8;

    // Follow the ring: the consumer loads the next site's object, which its own consumer reads
    if (knobs_.site_ring > 0) {
      const size_t next = (due.site + 1) % sites_[due.tid].size();
      value = sites_[due.tid][next].object;
      if (emit(due.tid, site.consumer_pc, target, site.imm, value) && due.ring_left > 0 && consumer_due_.size() < 8) {
        consumer_due_.push_back({due.tid, next, due.ring_left - 1});
      }
      continue;
    }
    emit(due.tid, site.consumer_pc, target, site.imm, value);
  }
  // Flood loads: each chases the last one of its thread from a PC drawn anew, so that nearly every
  // one asks to learn a link that the table does not hold
  for (int tid = 0; tid < kThreads && knobs_.learn_flood > 0; ++tid) {
    if (!ThreadActive(tid) || !threads_[tid].started) continue;
    while (lane < kSnoopLanes && Chance(knobs_.learn_flood)) {
      const uint64_t pc = ((uint64_t{0xA0000} << 4) + 2 * Range(0, 511)) & kPcMask;
      const uint64_t value = 0x80400000ULL + 8 * Range(0, 0xFFFF);
      if (!emit(tid, pc, flood_value_[tid] + 8, 8, value)) break;
      flood_value_[tid] = value;
    }
  }
  for (int tid = 0; tid < kThreads && lane < kSnoopLanes; ++tid) {
    if (!ThreadActive(tid) || !threads_[tid].started || !Chance(knobs_.snoop_sites)) continue;
    const size_t index = Range(0, sites_[tid].size() - 1);
    const LoadSite& site = sites_[tid][index];
    if (emit(tid, site.producer_pc, ProducerAddress(tid, index), 0, site.object)) {
      if (consumer_due_.size() < 8) consumer_due_.push_back({tid, index, knobs_.site_ring});
    }
  }
}

// Address of a site's next producer load, which advances by the site's stride
uint64_t RandomStimulus::ProducerAddress(int tid, size_t index) {
  LoadSite& site = sites_[tid][index];
  const uint64_t addr = site.producer_addr;
  site.producer_addr += site.stride;
  return addr;
}

// From the CTRL write until the walk is seen, and from 16 cycles before the walk end to 40 after.
// STATUS is read back to back, so the walk start is known within one transfer.
bool RandomStimulus::InSnoopWindow() const {
  if (!knobs_.walk_end_snoops) return false;
  if (mode_pending_ && !walk_seen_) return true;
  if (!walk_seen_) return false;
  const uint64_t walk_end = walk_seen_at_ + kWalkCycles;
  return cycle_ + 16 >= walk_end && cycle_ <= walk_end + 40;
}

// Producer snoops on both lanes, each of a random thread, with an FSN from before the quiesce, of a
// block transferred since, or of a block not transferred yet
void RandomStimulus::DriveWindowSnoops(PortsIn& in) {
  for (int lane = 0; lane < kSnoopLanes; ++lane) {
    const int tid = static_cast<int>(Range(0, kThreads - 1));
    const ThreadView& v = threads_[tid];
    const std::vector<uint16_t>& old = quiesce_fsns_[tid];
    const uint64_t pick = Range(0, 2);
    uint16_t fsn = static_cast<uint16_t>(v.head + v.blocks.size() + Range(0, 3));
    if (pick == 0 && !old.empty()) fsn = old[Range(0, old.size() - 1)];
    if (pick == 1 && !v.blocks.empty()) fsn = v.blocks[Range(0, v.blocks.size() - 1)].fsn;
    const size_t index = Range(0, sites_[tid].size() - 1);
    SnoopIn& s = in.snoop[lane];
    s = SnoopIn();
    s.valid = true;
    s.tid = static_cast<uint8_t>(tid);
    s.fsn = fsn;
    s.pc = sites_[tid][index].producer_pc;
    s.addr = ProducerAddress(tid, index);
    s.size = 3;
    s.value = sites_[tid][index].object;
    ++window_snoops_;
  }
}

// Pre-computation port: ready with long low stretches, answers after a jittered latency, junk tags
void RandomStimulus::DrivePcl(PortsIn& in) {
  in.pcl_req_ready = Chance(knobs_.pcl_ready);
  if (pcl_stall_left_ > 0) {
    --pcl_stall_left_;
    in.pcl_req_ready = false;
  } else if (Chance(knobs_.pcl_stall)) {
    pcl_stall_left_ = knobs_.pcl_stall_cycles;
    ++pcl_stretches_;
    in.pcl_req_ready = false;
  }
  pcl_rsp_planned_ = false;
  if (!pcl_pending_.empty() && pcl_pending_.front().due <= cycle_) {
    in.pcl_rsp_valid = true;
    in.pcl_rsp_tag = pcl_pending_.front().tag;
    in.pcl_rsp_status = pcl_pending_.front().status;
    in.pcl_rsp_data = pcl_pending_.front().data;
    pcl_rsp_planned_ = true;
  } else if (Chance(knobs_.pcl_junk)) {
    const uint8_t tag = static_cast<uint8_t>(Range(0, 15));
    bool outstanding = false;
    for (const PclPending& p : pcl_pending_) outstanding = outstanding || p.tag == tag;
    if (!outstanding) {
      in.pcl_rsp_valid = true;
      in.pcl_rsp_tag = tag;
      in.pcl_rsp_status = static_cast<uint8_t>(Range(0, 1));
      in.pcl_rsp_data = Range(0, ~0ULL);
      ++pcl_junk_sent_;
    }
  }
}

void RandomStimulus::ObservePcl(const PortsIn& in, const PortsOut& out) {
  if (pcl_rsp_planned_) {
    pcl_pending_.erase(pcl_pending_.begin());
    ++pcl_answered_;
  }
  pcl_rsp_planned_ = false;
  if (!in.rst_n) {
    // Requests of before a reset are answered while it lasts or never
    if (!knobs_.pcl_answer_in_reset) {
      pcl_dropped_by_reset_ += pcl_pending_.size();
      pcl_pending_.clear();
    }
    consumer_due_.clear();
    pcl_stall_left_ = 0;
    return;
  }
  if (knobs_.pcl_answer_in_reset && since_reset_ == 0) {
    pcl_dropped_by_reset_ += pcl_pending_.size();
    pcl_pending_.clear();
  }
  if (!(out.pcl_req.valid && in.pcl_req_ready)) return;
  ++pcl_requests_;
  for (const PclPending& p : pcl_pending_) {
    if (p.tag == out.pcl_req.tag) {
      throw std::runtime_error("pre-computation tag " + std::to_string(out.pcl_req.tag) + " sent while outstanding");
    }
  }
  PclPending r;
  r.due = cycle_ + static_cast<uint64_t>(knobs_.pcl_latency) + Range(0, static_cast<uint64_t>(knobs_.pcl_jitter));
  r.tag = out.pcl_req.tag;
  r.status = Chance(knobs_.pcl_no_trans) ? 1 : 0;
  const uint64_t address = out.pcl_req.addr << 3;
  // Memory of the sites: another object address, so that chains go on
  r.data = r.status ? 0 : 0x80100000ULL + ((address * 0x9E3779B97F4A7C15ULL) >> 52) * 8;
  if (r.status) ++pcl_no_trans_sent_;
  for (const PclPending& p : pcl_pending_) {
    if (p.due > r.due) {
      ++pcl_out_of_order_;
      break;
    }
  }
  pcl_pending_.push_back(r);
  std::stable_sort(pcl_pending_.begin(), pcl_pending_.end(),
                   [](const PclPending& a, const PclPending& b) { return a.due < b.due; });
}

}  // namespace chj
