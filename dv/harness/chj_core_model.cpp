// Core model for program replay
#include "chj_core_model.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <sstream>
#include <stdexcept>

#include "chj_reg_map.h"

namespace chj {

namespace {

constexpr uint64_t kPcMask = (uint64_t{1} << 38) - 1;

// Names of the pre-computation counters read at the end
constexpr std::pair<int, const char*> kPceCounters[] = {
    {CHJ_BPU_CNT_CHAIN_LAUNCHED, "chain_launched"},
    {CHJ_BPU_CNT_CHAIN_COMPLETED, "chain_completed"},
    {CHJ_BPU_CNT_CHAIN_ABORTED, "chain_aborted"},
    {CHJ_BPU_CNT_CHAIN_NO_TRANS, "chain_no_trans"},
    {CHJ_BPU_CNT_PCE_USABLE, "pce_usable"},
    {CHJ_BPU_CNT_PCE_USED, "pce_used"},
    {CHJ_BPU_CNT_PCE_CORRECT, "pce_correct"},
    {CHJ_BPU_CNT_SNOOPS_DROPPED, "snoops_dropped"},
    {CHJ_BPU_CNT_PCL_RSP_DROPPED, "pcl_rsp_dropped"},
    {CHJ_BPU_CNT_PCE_WAIT, "pce_wait"},
    {CHJ_BPU_CNT_LEARN_DROPPED, "learn_dropped"},
    {CHJ_BPU_CNT_LAUNCH_DROPPED, "launch_dropped"},
    {CHJ_BPU_CNT_LEARN_FILTERED, "learn_filtered"},
    {CHJ_BPU_CNT_IND_MISS_JUMP, "ind_miss_jump"},
    {CHJ_BPU_CNT_IND_MISS_UNPREDICTED, "ind_miss_unpredicted"},
    {CHJ_BPU_CNT_IND_MISS_NO_ENTRY, "ind_miss_no_entry"},
    {CHJ_BPU_CNT_IND_MISS_NO_RESULT, "ind_miss_no_result"},
    {CHJ_BPU_CNT_IND_MISS_FSN, "ind_miss_fsn"},
    {CHJ_BPU_CNT_IND_MISS_WAIT_LIMIT, "ind_miss_wait_limit"},
    {CHJ_BPU_CNT_IND_MISS_LOW_CONF, "ind_miss_low_conf"},
    {CHJ_BPU_CNT_IND_MISS_WRONG, "ind_miss_wrong"}};

// Indirect-miss causes
constexpr int kCntIndMissFirst = CHJ_BPU_CNT_IND_MISS_JUMP;
constexpr int kCntIndMissLast = CHJ_BPU_CNT_IND_MISS_WRONG;

// Counter indices
constexpr int kCntBlocks = CHJ_BPU_CNT_BLOCKS;
constexpr int kCntRedirPredecode = CHJ_BPU_CNT_REDIR_PREDECODE;
constexpr int kCntWriteStolen = CHJ_BPU_CNT_WRITE_STOLEN;
constexpr int kCntInputsDropped = CHJ_BPU_CNT_INPUTS_DROPPED;
constexpr int kCntErrors = CHJ_BPU_CNT_ERRORS;
constexpr int kCntPredSlots = CHJ_BPU_CNT_PRED_SLOTS;
constexpr int kSnapshotCounters[3] = {kCntBlocks, kCntWriteStolen, kCntPredSlots};

uint64_t Halfword(uint64_t address) { return (address >> 1) & kPcMask; }
uint8_t Slot(uint64_t pc) { return static_cast<uint8_t>(pc & 0xF); }
uint64_t WindowBase(uint64_t pc) { return pc & ~uint64_t{0xF}; }

uint8_t BranchType(trace::ControlClass control) {
  switch (control) {
    case trace::ControlClass::branch:
      return kBrCond;
    case trace::ControlClass::jal:
      return kBrJal;
    case trace::ControlClass::jalr:
      return kBrJalr;
    case trace::ControlClass::call:
      return kBrCall;
    case trace::ControlClass::ret:
      return kBrRet;
    case trace::ControlClass::indirect_call:
      return kBrIcall;
    default:
      return kBrNone;
  }
}

bool IsLoad(const trace::Retired& record) {
  return record.decoded.is_load && record.memory.valid && !record.memory.is_store;
}

uint8_t Log2Bytes(unsigned bytes) {
  uint8_t size = 0;
  while ((1u << size) < bytes && size < 3) ++size;
  return size;
}

// True when (fsn_a, slot_a) is older than (fsn_b, slot_b) in one thread
bool Older(uint16_t fsn_a, uint8_t slot_a, uint16_t fsn_b, uint8_t slot_b) {
  const int16_t distance = static_cast<int16_t>(static_cast<uint16_t>(fsn_a - fsn_b));
  if (distance != 0) return distance < 0;
  return slot_a < slot_b;
}

std::string Hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

std::string BaseName(const std::string& path) {
  const size_t slash = path.find_last_of('/');
  std::string name = slash == std::string::npos ? path : path.substr(slash + 1);
  const size_t dot = name.find_last_of('.');
  return dot == std::string::npos ? name : name.substr(0, dot);
}

std::string Fixed(double value, int digits = 3) {
  char text[32];
  std::snprintf(text, sizeof text, "%.*f", digits, value);
  return text;
}

}  // namespace

// Options

void parse_core_programs(const std::string& text, CoreConfig& config) {
  config.programs.clear();
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) {
    const size_t colon = item.find(':');
    if (colon == std::string::npos || colon == 0 || colon + 1 == item.size()) {
      throw std::invalid_argument("--program wants ELF:LOG, got '" + item + "'");
    }
    config.programs.emplace_back(item.substr(0, colon), item.substr(colon + 1));
  }
  if (config.programs.empty() || config.programs.size() > kThreads) {
    throw std::invalid_argument("--program wants one or two ELF:LOG pairs");
  }
}

void parse_core_options(const std::string& text, CoreConfig& config) {
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) {
    if (item.empty() || item == "-") continue;
    const size_t equal = item.find('=');
    if (equal == std::string::npos) throw std::invalid_argument("core option without value: " + item);
    const std::string key = item.substr(0, equal);
    const std::string value = item.substr(equal + 1);
    char* end = nullptr;
    const double number = std::strtod(value.c_str(), &end);
    const bool numeric = end != value.c_str() && *end == '\0';
    auto need = [&](double low, double high) {
      if (!numeric || number < low || number > high) {
        throw std::invalid_argument("core option " + key + " out of range: " + value);
      }
      return number;
    };
    if (key == "perf") {
      if (value != "blocks" && value != "share" && value != "mispredicts") {
        throw std::invalid_argument("perf wants blocks, share or mispredicts");
      }
      config.perf = value;
    } else if (key == "ret_clean") {
      config.ret_clean_after = static_cast<uint64_t>(need(1, 1e9));
    } else if (key == "reset") {
      config.reset_cycles = static_cast<uint64_t>(need(1, 1000));
    } else if (key == "start") {
      config.start_cycle = static_cast<uint64_t>(need(0, 1e9));
    } else if (key == "mode_cycle") {
      config.mode_cycle = static_cast<uint64_t>(need(0, 1e9));
    } else if (key == "asid0") {
      config.asid[0] = static_cast<uint16_t>(need(0, 65535));
    } else if (key == "asid1") {
      config.asid[1] = static_cast<uint16_t>(need(0, 65535));
    } else if (key == "ready") {
      config.ready_probability = need(0.01, 1);
    } else if (key == "stall") {
      config.stall_probability = need(0, 1);
    } else if (key == "pd_latency") {
      config.predecode_latency = static_cast<unsigned>(need(1, 1000));
    } else if (key == "ex_latency") {
      config.execute_latency = static_cast<unsigned>(need(1, 1000));
    } else if (key == "ex_jitter") {
      config.execute_jitter = static_cast<unsigned>(need(0, 1000));
    } else if (key == "replay") {
      config.replay_probability = need(0, 1);
    } else if (key == "wrong_pd") {
      config.wrong_path_predecode = need(0, 1) != 0;
    } else if (key == "retire_latency") {
      config.retire_latency = static_cast<unsigned>(need(1, 10000));
    } else if (key == "pcl_latency") {
      config.pcl_latency = static_cast<unsigned>(need(1, 1000));
    } else if (key == "pcl_ready") {
      config.pcl_ready_probability = need(0.01, 1);
    } else if (key == "pcl_no_trans") {
      config.pcl_no_translation_probability = need(0, 1);
    } else if (key == "pcl_jitter") {
      config.pcl_jitter = static_cast<unsigned>(need(0, 1000));
    } else if (key == "pcl_stall") {
      config.pcl_stall_probability = need(0, 1);
    } else if (key == "pcl_stall_cycles") {
      config.pcl_stall_cycles = static_cast<unsigned>(need(1, 100000));
    } else if (key == "pcl_junk") {
      config.pcl_junk_probability = need(0, 1);
    } else if (key == "device") {
      // BASE:SIZE in hexadecimal or decimal
      const size_t colon = value.find(':');
      if (colon == std::string::npos) throw std::invalid_argument("device wants BASE:SIZE");
      config.device_base = std::stoull(value.substr(0, colon), nullptr, 0);
      config.device_size = std::stoull(value.substr(colon + 1), nullptr, 0);
    } else if (key == "fifo") {
      config.fifo_address = std::stoull(value, nullptr, 0);
    } else if (key == "pce_en") {
      config.pce_en = static_cast<int>(need(0, 1));
    } else if (key == "lookahead_en") {
      config.lookahead_en = static_cast<int>(need(0, 1));
    } else if (key == "conf_threshold") {
      config.conf_threshold = static_cast<int>(need(0, 3));
    } else if (key == "wait_limit") {
      config.wait_limit = static_cast<int>(need(0, 15));
    } else if (key == "snoop_every_load") {
      config.snoop_every_load = need(0, 1) != 0;
    } else if (key == "snoop_at") {
      if (value != "execute" && value != "retire") throw std::invalid_argument("snoop_at wants execute or retire");
      config.snoop_at_execute = value == "execute";
    } else if (key == "snoop_delay") {
      config.snoop_delay_max = static_cast<unsigned>(need(config.snoop_delay_min, 1000));
    } else if (key == "min_correct_share") {
      config.correct_share_minimum = need(0, 1);
    } else if (key == "min_device") {
      config.device_minimum = static_cast<uint64_t>(need(0, 1e12));
    } else if (key.rfind("min_", 0) == 0) {
      static const std::pair<const char*, int> kNames[] = {
          {"chain_launched", 13}, {"chain_completed", 14}, {"chain_aborted", 15}, {"chain_no_trans", 16},
          {"pce_usable", 17},     {"pce_used", 18},        {"pce_correct", 19},   {"snoops_dropped", 20},
          {"pcl_rsp_dropped", 26}, {"pce_wait", 28},       {"learn_dropped", 29}, {"launch_dropped", 30},
          {"learn_filtered", 31}};
      int index = -1;
      for (const auto& [name, i] : kNames) {
        if (key.substr(4) == name) index = i;
      }
      if (index < 0) throw std::invalid_argument("unknown core option: " + key);
      config.counter_minimum.emplace_back(index, static_cast<uint64_t>(need(0, 1e12)));
    } else if (key == "snapshot") {
      config.snapshot_interval = static_cast<unsigned>(need(32, 1e6));
    } else if (key == "margin") {
      config.steady_margin = static_cast<unsigned>(need(1, 1e6));
    } else if (key == "blocks_target") {
      config.blocks_target = need(0, 1);
    } else if (key == "share_target") {
      config.share_target = need(0, 0.5);
    } else if (key == "final_check") {
      config.final_check = need(0, 1) != 0;
    } else if (key == "mode") {
      if (value == "single") {
        config.mode = kModeSingle;
      } else if (value == "shared") {
        config.mode = kModeShared;
      } else if (value == "part") {
        config.mode = kModePart;
      } else {
        throw std::invalid_argument("mode wants single, shared or part");
      }
    } else if (key == "t1_flush") {
      config.t1_flush = need(0, 1);
    } else if (key == "t1_switch") {
      config.t1_switch = need(0, 1);
    } else if (key == "t1_asids") {
      config.t1_asids = static_cast<unsigned>(need(1, 64));
    } else if (key == "walk_share") {
      config.walk_share = need(0, 1) != 0;
    } else if (key == "walk_share_cycles") {
      config.walk_share_cycles = static_cast<unsigned>(need(100, 100000));
    } else {
      throw std::invalid_argument("unknown core option: " + key);
    }
  }
}

bool is_core_option(const std::string& arg) { return arg == "--program" || arg == "--core"; }

std::unique_ptr<Stimulus> make_core_stimulus(int argc, char** argv, uint64_t seed) {
  std::string programs;
  std::string options;
  for (int i = 1; i + 1 < argc; ++i) {
    const std::string arg = argv[i];
    if (arg == "--program") programs = argv[++i];
    else if (arg == "--core") options = argv[++i];
  }
  if (programs.empty()) return nullptr;
  CoreConfig config;
  config.seed = seed;
  parse_core_programs(programs, config);
  parse_core_options(options, config);
  return std::make_unique<CoreModel>(config);
}

// Construction and reset

CoreModel::CoreModel(const CoreConfig& config) : config_(config), rng_(config.seed) {
  if (config_.programs.empty() || config_.programs.size() > kThreads) {
    throw std::invalid_argument("core model wants one or two programs");
  }
  for (const auto& [elf, log] : config_.programs) {
    programs_.push_back(trace::load_program(elf, log));
    names_.push_back(BaseName(elf));
    const trace::ProgramTrace& program = programs_.back();
    if (program.retired.empty()) throw std::runtime_error(log + ": empty trace");
    if (program.exit_code != 0) {
      throw std::runtime_error(log + ": program exited with code " + std::to_string(program.exit_code));
    }

    // Check the log against the image, since wrong-path fetch reads the image
    for (const trace::Retired& record : program.retired) {
      const uint32_t mask = record.length == 2 ? 0xFFFFu : 0xFFFFFFFFu;
      if ((program.image.memory.fetch_instruction(record.pc) & mask) != (record.bits & mask)) {
        throw std::runtime_error(log + ": instruction at " + Hex(record.pc) + " differs from the ELF image");
      }
    }
  }
  thread_count_ = static_cast<int>(programs_.size());
  Restart();
}

void CoreModel::Restart() {
  for (int t = 0; t < kThreads; ++t) {
    threads_[t] = Thread{};
    if (t >= thread_count_) continue;
    Thread& thread = threads_[t];
    thread.active = true;
    thread.name = names_[t];
    thread.program = &programs_[t];
    thread.memory = programs_[t].image.memory;
    thread.asid = config_.asid[t];
  }
  for (int t = 0; t < kThreads; ++t) threads_[t].rng.seed(config_.seed * 0x9E3779B97F4A7C15ULL + 977 * (t + 1));
  for (auto& pending : pcl_thread_pending_) pending.clear();
  pcl_rsp_thread_ = -1;
  stream_origin_ = -1;
  stream_end_ = -1;
  plan_ = Plan{};
  mode_written_ = false;
  mode_ready_ = false;
  status_poll_queued_ = false;
  next_poll_ = 0;
  apb_.clear();
  pcl_pending_.clear();
  unsent_loads_.clear();
  pcl_stall_left_ = 0;
  ctrl_written_ = false;
  fifo_.clear();
  snapshots_.clear();
  next_snapshot_ = 0;
  final_queued_ = false;
  final_start_ = 0;
  check_failures_.clear();
  finished_ = false;
}

void CoreModel::Fail(const std::string& message) const {
  throw std::runtime_error("core model: cycle " + std::to_string(ticks_) + ": " + message);
}

bool CoreModel::AllFinished() const {
  for (int t = 0; t < thread_count_; ++t) {
    if (!threads_[t].finished) return false;
  }
  return true;
}

uint8_t CoreModel::TargetMode() const {
  if (config_.mode >= 0) return static_cast<uint8_t>(config_.mode);
  return thread_count_ == kThreads ? kModeShared : kModeSingle;
}

// CTRL with the requested mode and pre-computation fields
uint32_t CoreModel::CtrlValue(uint8_t mode) const {
  uint32_t value =
      ReplaceField(CHJ_BPU_CTRL_RESET, mode, CHJ_BPU_CTRL_MODE_REQ_MASK, CHJ_BPU_CTRL_MODE_REQ_SHIFT);
  if (config_.pce_en >= 0) {
    value = ReplaceField(value, config_.pce_en, CHJ_BPU_CTRL_PCE_EN_MASK, CHJ_BPU_CTRL_PCE_EN_SHIFT);
  }
  if (config_.lookahead_en >= 0) {
    value = ReplaceField(value, config_.lookahead_en, CHJ_BPU_CTRL_LOOKAHEAD_EN_MASK, CHJ_BPU_CTRL_LOOKAHEAD_EN_SHIFT);
  }
  if (config_.conf_threshold >= 0) {
    value = ReplaceField(value, config_.conf_threshold, CHJ_BPU_CTRL_CONF_THRESHOLD_MASK,
                         CHJ_BPU_CTRL_CONF_THRESHOLD_SHIFT);
  }
  if (config_.wait_limit >= 0) {
    value = ReplaceField(value, config_.wait_limit, CHJ_BPU_CTRL_WAIT_LIMIT_MASK, CHJ_BPU_CTRL_WAIT_LIMIT_SHIFT);
  }
  return value;
}

// Drive

void CoreModel::drive(uint64_t cycle, const PortsOut&, PortsIn& in) {
  plan_ = Plan{};
  const uint64_t now = Now();
  in = PortsIn{};
  in.rst_n = cycle >= config_.reset_cycles;
  if (!in.rst_n) return;

  // Drive the instruction cache handshake and stall hints
  if (Partitioned()) {
    DrivePartitionedCache(in);
  } else {
    in.fetch_ready = Random() < config_.ready_probability;
    for (int t = 0; t < kThreads; ++t) in.icache_stall[t] = Random() < config_.stall_probability;
  }
  in.pd_redirect = RedirectIn{};
  in.ex_redirect = RedirectIn{};
  in.retire = {};
  in.snoop = {};

  // Switch to the test's mode before the start
  const bool mode_change = TargetMode() != kModeSingle;
  if (!mode_change && !ctrl_written_ && now >= config_.mode_cycle &&
      (config_.pce_en >= 0 || config_.lookahead_en >= 0 || config_.conf_threshold >= 0 ||
       config_.wait_limit >= 0)) {
    QueueWrite(kRegCtrl, CtrlValue(kModeSingle));
    ctrl_written_ = true;
  }
  if (mode_change && !mode_written_ && now >= config_.mode_cycle) {
    QueueWrite(kRegCtrl, CtrlValue(TargetMode()));
    mode_written_ = true;
    next_poll_ = now;
  }
  if (mode_change && mode_written_ && !mode_ready_ && !status_poll_queued_ && now >= next_poll_) {
    status_poll_queued_ = true;
    QueueRead(kRegStatus, [this](uint32_t status) {
      status_poll_queued_ = false;
      if (GetField(status, CHJ_BPU_STATUS_MODE_MASK, CHJ_BPU_STATUS_MODE_SHIFT) == TargetMode() &&
          (status & CHJ_BPU_STATUS_QUIESCE_MASK) == 0) {
        mode_ready_ = true;
        // The read showed the state of its first access cycle, the cycle before this one
        if (TargetMode() == kModePart) stream_origin_ = static_cast<int64_t>(harness_cycle_) - 1;
      } else {
        next_poll_ = Now() + 16;
      }
    });
  }

  // Queue the start redirects
  const bool may_start = now >= config_.start_cycle && (!mode_change || mode_ready_);
  for (int t = 0; t < thread_count_ && may_start; ++t) {
    Thread& thread = threads_[t];
    if (thread.start_queued) continue;
    thread.start_queued = true;
    PendingRedirect start;
    start.due = now;
    start.execute = true;
    start.correct_path = true;
    start.redirect.valid = true;
    start.redirect.kind = kRedirStart;
    start.redirect.tid = static_cast<uint8_t>(t);
    start.redirect.pc = Halfword(thread.program->retired.front().pc);
    if (thread.program->retired.front().pc != thread.program->image.entry) {
      Fail(thread.name + ": trace does not begin at the ELF entry");
    }
    start.redirect.priv = static_cast<uint8_t>(thread.program->retired.front().privilege);
    start.redirect.asid = thread.asid;
    thread.pending.push_back(start);
  }

  if (Partitioned() || config_.t1_flush > 0 || config_.t1_switch > 0) DriveThreadOne();
  if (walk_window_.open && !walk_window_.closing && now >= walk_window_.due) CloseWalkWindow();

  // Present the oldest due redirect on each port
  size_t index = 0;
  int tid = PickPending(false, index);
  if (tid >= 0) {
    plan_.pd_valid = true;
    plan_.pd_thread = tid;
    plan_.pd_index = index;
    in.pd_redirect = threads_[tid].pending[index].redirect;
  }
  // In partitioned mode thread 0 takes the execute port first, for a redirect or a replay, so
  // its own draws never depend on thread 1
  for (int t = Partitioned() ? 0 : -1; t < (Partitioned() ? thread_count_ : 0) && !plan_.ex_valid; ++t) {
    tid = PickPending(true, index, t);
    if (tid >= 0) {
      plan_.ex_valid = true;
      plan_.ex_thread = tid;
      plan_.ex_index = index;
      in.ex_redirect = threads_[tid].pending[index].redirect;
    } else {
      ChooseReplay(in, t);
    }
  }

  PlanRetire(in);

  // Read the counters for the measurements
  bool all_started = true;
  for (int t = 0; t < thread_count_; ++t) all_started = all_started && threads_[t].started;
  // Baseline of ret_mispredict once the warm-up has retired
  if (config_.ret_clean_after > 0 && all_started && !ret_baseline_queued_) {
    bool warm = true;
    for (int t = 0; t < thread_count_; ++t) warm = warm && threads_[t].stats.retired >= config_.ret_clean_after;
    if (warm) {
      ret_baseline_queued_ = true;
      for (int t = 0; t < thread_count_; ++t) {
        QueueRead(CounterOffset(t, 12), [this, t](uint32_t value) {
          ret_baseline_[t] = value;
          if (t == thread_count_ - 1) ret_baseline_read_ = true;
        });
      }
    }
  }

  if ((config_.perf == "blocks" || config_.perf == "share") && all_started && !AllFinished() &&
      now >= next_snapshot_) {
    QueueSnapshot();
    next_snapshot_ = now + config_.snapshot_interval;
  }
  if (AllFinished() && !final_queued_) {
    if (final_start_ == 0) final_start_ = now + 16;
    if (now >= final_start_) {
      final_queued_ = true;
      QueueFinalCheck();
    }
  }

  // Drive the APB sequencer
  in.psel = false;
  in.penable = false;
  in.pwrite = false;
  in.paddr = 0;
  in.pwdata = 0;
  in.pstrb = 0;
  if (!apb_.empty()) {
    const ApbOp& op = apb_.front();
    in.psel = true;
    in.penable = op.access;
    in.pwrite = op.write;
    in.paddr = op.addr;
    in.pwdata = op.write ? op.data : 0;
    in.pstrb = op.write ? 0xF : 0;
  }

  // Answer pre-computation loads
  if (Partitioned()) return;
  in.pcl_req_ready = Random() < config_.pcl_ready_probability;
  if (pcl_stall_left_ > 0) {
    --pcl_stall_left_;
    in.pcl_req_ready = false;
  } else if (config_.pcl_stall_probability > 0 && Random() < config_.pcl_stall_probability) {
    pcl_stall_left_ = config_.pcl_stall_cycles;
    in.pcl_req_ready = false;
  }
  if (!in.pcl_req_ready) ++pcl_ready_low_;
  in.pcl_rsp_valid = false;
  in.pcl_rsp_tag = 0;
  in.pcl_rsp_status = 0;
  in.pcl_rsp_data = 0;
  if (!pcl_pending_.empty() && pcl_pending_.front().due <= now) {
    plan_.pcl_rsp = true;
    in.pcl_rsp_valid = true;
    in.pcl_rsp_tag = pcl_pending_.front().tag;
    in.pcl_rsp_status = pcl_pending_.front().status;
    in.pcl_rsp_data = pcl_pending_.front().data;
  } else if (config_.pcl_junk_probability > 0 && Random() < config_.pcl_junk_probability) {
    // A response whose tag is not outstanding, tags 8 to 15 included
    uint8_t tag = static_cast<uint8_t>(rng_() & 15);
    bool outstanding = false;
    for (const PclResponse& response : pcl_pending_) outstanding = outstanding || response.tag == tag;
    if (!outstanding) {
      in.pcl_rsp_valid = true;
      in.pcl_rsp_tag = tag;
      in.pcl_rsp_status = static_cast<uint8_t>(rng_() & 1);
      in.pcl_rsp_data = rng_();
      ++pcl_junk_;
    }
  }
}

// Cache and load-pipeline answers in partitioned mode. Each thread draws the same numbers in
// every cycle from its own stream, and the owner of the cycle uses its own draws, so nothing
// thread 0 sees depends on thread 1.
void CoreModel::DrivePartitionedCache(PortsIn& in) {
  const int owner = static_cast<int>(Now() & 1);
  bool fetch_ready[kThreads];
  bool pcl_ready[kThreads];
  for (int t = 0; t < kThreads; ++t) {
    Thread& thread = threads_[t];
    fetch_ready[t] = Random(t) < config_.ready_probability;
    in.icache_stall[t] = Random(t) < config_.stall_probability;
    pcl_ready[t] = Random(t) < config_.pcl_ready_probability;
    if (thread.pcl_stall_left > 0) {
      --thread.pcl_stall_left;
      pcl_ready[t] = false;
    } else if (config_.pcl_stall_probability > 0 && Random(t) < config_.pcl_stall_probability) {
      thread.pcl_stall_left = config_.pcl_stall_cycles;
      pcl_ready[t] = false;
    }
  }
  in.fetch_ready = fetch_ready[owner];
  in.pcl_req_ready = pcl_ready[owner];
  if (!in.pcl_req_ready) ++pcl_ready_low_;

  // One response port: the owner's oldest due response, or a junk response in thread 1's cycles
  pcl_rsp_thread_ = -1;
  const std::vector<PclResponse>& pending = pcl_thread_pending_[owner];
  if (!pending.empty() && pending.front().due <= Now()) {
    plan_.pcl_rsp = true;
    pcl_rsp_thread_ = owner;
    in.pcl_rsp_valid = true;
    in.pcl_rsp_tag = pending.front().tag;
    in.pcl_rsp_status = pending.front().status;
    in.pcl_rsp_data = pending.front().data;
  } else if (owner == 1 && config_.pcl_junk_probability > 0 && Random(1) < config_.pcl_junk_probability) {
    // Thread 1's tag range only (tag bit 2 set), 12 to 15 included
    const uint8_t tag = static_cast<uint8_t>(4 | (Rng(1)() & 11));
    bool outstanding = false;
    for (const PclResponse& response : pcl_thread_pending_[1]) outstanding = outstanding || response.tag == tag;
    if (!outstanding) {
      in.pcl_rsp_valid = true;
      in.pcl_rsp_tag = tag;
      in.pcl_rsp_status = static_cast<uint8_t>(Rng(1)() & 1);
      in.pcl_rsp_data = Rng(1)();
      ++pcl_junk_;
    }
  }
}

// Read thread 0's charged slots at the start of a window inside thread 1's walk. A counter read
// in first access cycle a counts the events up to a - 1, and both counters are read in the same
// order at both ends, so each sum covers exactly the cycles between its two reads.
void CoreModel::OpenWalkWindow() {
  walk_window_ = WalkWindow();
  walk_window_.open = true;
  walk_window_.due = Now() + config_.walk_share_cycles;
  auto sum = std::make_shared<uint32_t>(0);
  QueueRead(CounterOffset(0, kCntPredSlots), [this, sum](uint32_t value) {
    *sum += value;
    walk_window_.first_cycle = Now() - 1;
  });
  QueueRead(CounterOffset(0, kCntWriteStolen), [this, sum](uint32_t value) { walk_window_.first_slots = *sum + value; });
}

// Read them again, then STATUS: the window counts only when thread 1's walk still runs
void CoreModel::CloseWalkWindow() {
  walk_window_.closing = true;
  auto sum = std::make_shared<uint32_t>(0);
  QueueRead(CounterOffset(0, kCntPredSlots), [this, sum](uint32_t value) {
    *sum += value;
    walk_window_.last_cycle = Now() - 1;
  });
  QueueRead(CounterOffset(0, kCntWriteStolen), [this, sum](uint32_t value) { walk_window_.last_slots = *sum + value; });
  QueueRead(kRegStatus, [this](uint32_t status) {
    const uint64_t cycles = walk_window_.last_cycle - walk_window_.first_cycle;
    if ((status & CHJ_BPU_STATUS_THREAD_WALK(1)) != 0 && cycles > 0 && !threads_[0].finished) {
      walk_shares_.push_back(static_cast<double>(walk_window_.last_slots - walk_window_.first_slots) /
                             static_cast<double>(cycles));
    } else {
      ++walk_windows_lost_;
    }
    walk_window_ = WalkWindow();
    // Measure again while the walk goes on
    if ((status & CHJ_BPU_STATUS_THREAD_WALK(1)) != 0 && !threads_[0].finished) OpenWalkWindow();
  });
}

// Thread 1 flushes its own entries and switches its ASID
void CoreModel::DriveThreadOne() {
  if (thread_count_ < kThreads) return;
  Thread& thread = threads_[1];
  if (!thread.started || thread.finished) return;

  // FLUSH kinds 2 to 4 on thread 1, now and then with privilege 2 or an unmapped ASID. A share
  // measurement stops them once thread 0 has nothing left to predict.
  const bool measuring = !config_.walk_share || !threads_[0].finished;
  if (config_.t1_flush > 0 && measuring && apb_.empty() && Random(1) < config_.t1_flush) {
    const uint32_t kind = 2 + static_cast<uint32_t>(Rng(1)() % 3);
    static const uint32_t kPrivs[] = {0, 1, 3, 2};
    const uint32_t priv = kPrivs[Rng(1)() % (Random(1) < 0.1 ? 4 : 3)];
    uint32_t asid = config_.asid[1] + static_cast<uint32_t>(Rng(1)() % config_.t1_asids);
    if (Random(1) < 0.1) asid = 0xFFF0;
    QueueWrite(kRegFlush, PutField(kind, CHJ_BPU_FLUSH_KIND_MASK, CHJ_BPU_FLUSH_KIND_SHIFT) | CHJ_BPU_FLUSH_THREAD_MASK |
                              PutField(priv, CHJ_BPU_FLUSH_PRIV_MASK, CHJ_BPU_FLUSH_PRIV_SHIFT) |
                              PutField(asid, CHJ_BPU_FLUSH_ASID_MASK, CHJ_BPU_FLUSH_ASID_SHIFT));
    apb_.back().may_fail = true;
  }

  // Context switch at the retire point, never inside a block
  if (config_.t1_switch > 0 && !thread.wrong_path && thread.pending.empty() && !thread.mid_block &&
      thread.retired_index < thread.program->retired.size() && Random(1) < config_.t1_switch) {
    thread.asid_index = (thread.asid_index + 1) % config_.t1_asids;
    const trace::Retired& next = thread.program->retired[thread.retired_index];
    PendingRedirect start;
    start.due = Now();
    start.execute = true;
    start.correct_path = true;
    start.redirect.valid = true;
    start.redirect.kind = kRedirStart;
    start.redirect.tid = 1;
    start.redirect.pc = Halfword(next.pc);
    start.redirect.priv = static_cast<uint8_t>(next.privilege);
    start.redirect.asid = static_cast<uint16_t>(config_.asid[1] + thread.asid_index);
    thread.pending.push_back(start);
    ++thread.switches;
  }
}

int CoreModel::PickPending(bool execute, size_t& index, int only) const {
  int best = -1;
  uint64_t best_due = 0;
  for (int t = 0; t < thread_count_; ++t) {
    if (only >= 0 && t != only) continue;
    const Thread& thread = threads_[t];
    // Thread 0 goes first in partitioned mode, so its redirects never wait for thread 1
    if (Partitioned() && best >= 0) break;
    for (size_t i = 0; i < thread.pending.size(); ++i) {
      const PendingRedirect& pending = thread.pending[i];
      if (pending.execute != execute || pending.due > Now()) continue;
      if (best < 0 || pending.due < best_due) {
        best = t;
        best_due = pending.due;
        index = i;
      }
    }
  }
  return best;
}

void CoreModel::ChooseReplay(PortsIn& in, int only) {
  if (config_.replay_probability <= 0) return;
  int tid = -1;
  if (only >= 0) {
    // The thread draws from its own stream
    for (int t = only; t == only && tid < 0; ++t) {
      const Thread& thread = threads_[t];
      if (plan_.pd_valid && plan_.pd_thread == t) continue;
      if (!thread.started || thread.wrong_path || !thread.pending.empty() || thread.queue.empty()) continue;
      if (Random(t) < config_.replay_probability) tid = t;
    }
    if (tid < 0) return;
  } else {
    if (plan_.pd_valid || Random() >= config_.replay_probability) return;

    // Pick a thread on its correct path with nothing pending
    std::vector<int> candidates;
    for (int t = 0; t < thread_count_; ++t) {
      const Thread& thread = threads_[t];
      if (thread.started && !thread.wrong_path && thread.pending.empty() && !thread.queue.empty()) {
        candidates.push_back(t);
      }
    }
    if (candidates.empty()) return;
    tid = candidates[rng_() % candidates.size()];
  }
  Thread& thread = threads_[tid];

  // Replay from an unretired instruction fetched by its block's latest request
  std::vector<size_t> positions;
  for (size_t i = 0; i < thread.queue.size(); ++i) {
    const Item& item = thread.queue[i];
    if (item.index < 0 || item.wait_redirect) continue;
    const auto latest = thread.latest_start.find(item.fsn);
    if (latest == thread.latest_start.end() || item.slot < latest->second) continue;
    positions.push_back(i);
  }
  if (positions.empty()) return;
  const size_t position = positions[Rng(tid)() % positions.size()];
  const Item& item = thread.queue[position];
  const trace::Retired& record = thread.program->retired[static_cast<size_t>(item.index)];

  plan_.ex_valid = true;
  plan_.ex_thread = tid;
  plan_.replay_position[tid] = static_cast<int64_t>(position);
  plan_.replay_item = item;
  in.ex_redirect.valid = true;
  in.ex_redirect.kind = kRedirReplay;
  in.ex_redirect.tid = static_cast<uint8_t>(tid);
  in.ex_redirect.fsn = item.fsn;
  in.ex_redirect.slot = item.slot;
  in.ex_redirect.pc = Halfword(record.pc);
  in.ex_redirect.priv = static_cast<uint8_t>(record.privilege);
  in.ex_redirect.asid = thread.asid;
}

RetireIn CoreModel::MakeRecord(const Thread& thread, int tid, const Item& item) const {
  RetireIn record;
  record.valid = true;
  record.tid = static_cast<uint8_t>(tid);
  record.fsn = item.fsn;
  record.slot = item.slot;
  record.block_end = item.block_end;
  if (item.index < 0) return record;

  const std::vector<trace::Retired>& retired = thread.program->retired;
  const size_t index = static_cast<size_t>(item.index);
  const trace::Retired& instruction = retired[index];
  const uint64_t pc = Halfword(instruction.pc);
  const uint64_t fall = pc + instruction.length / 2;
  const uint64_t next = index + 1 < retired.size() ? Halfword(retired[index + 1].pc) : fall;
  record.rvc = instruction.length == 2;
  record.type = BranchType(instruction.decoded.control);
  if (record.type == kBrNone) return record;
  record.taken = record.type == kBrCond ? next != fall : true;
  if (record.taken) {
    record.target = next;
  } else {
    record.target = Halfword(instruction.decoded.target);
  }
  return record;
}

void CoreModel::PlanRetire(PortsIn& in) {
  const uint64_t now = Now();
  int lanes = 0;
  int snoop_lanes = 0;

  // Loads that execute in this cycle, the earliest due first
  if (config_.snoop_at_execute) {
    for (int round = 0; round < kSnoopLanes; ++round) {
      int best = -1;
      for (int t = 0; t < thread_count_; ++t) {
        const Thread& thread = threads_[t];
        if (!thread.active || thread.snoops.empty() || thread.snoops.front().due > now) continue;
        if (Partitioned() && best >= 0) break;
        if (best < 0 || thread.snoops.front().due < threads_[best].snoops.front().due) best = t;
      }
      if (best < 0) break;
      Thread& thread = threads_[best];
      in.snoop[snoop_lanes++] = thread.snoops.front().snoop;
      unsent_loads_.erase(thread.snoops.front().id);
      if (thread.snoops.front().id == 0) ++thread.stats.wrong_path_snoops;
      thread.snoops.pop_front();
      ++plan_.snoops[best];
    }
  }
  retire_priority_ = Partitioned() ? 1 : retire_priority_ ^ 1;
  for (int n = 0; n < kThreads; ++n) {
    const int tid = Partitioned() ? n : (retire_priority_ + n) % kThreads;
    Thread& thread = threads_[tid];
    if (!thread.active || !thread.started) continue;
    // A context switch waits for no retire, so it never splits a block
    bool start_pending = false;
    for (const PendingRedirect& pending : thread.pending) start_pending |= pending.redirect.kind == kRedirStart;
    if (start_pending) continue;
    const size_t limit = plan_.replay_position[tid] >= 0 ? static_cast<size_t>(plan_.replay_position[tid])
                                                         : thread.queue.size();
    size_t count = 0;
    for (size_t i = 0; i < limit; ++i) {
      const Item& item = thread.queue[i];
      if (item.ready > now || item.wait_redirect) break;
      // A load retires only after it was snooped
      if (item.load_id != 0 && unsent_loads_.count(item.load_id) != 0) break;
      const bool load = !config_.snoop_at_execute && item.index >= 0 &&
                        IsLoad(thread.program->retired[static_cast<size_t>(item.index)]);
      if (load && snoop_lanes >= kSnoopLanes && config_.snoop_every_load) break;
      if (item.record) {
        if (lanes >= kRetireLanes) break;
        in.retire[lanes++] = MakeRecord(thread, tid, item);
      }
      if (item.index >= 0) {
        const trace::Retired& instruction = thread.program->retired[static_cast<size_t>(item.index)];
        if (!config_.snoop_at_execute && IsLoad(instruction)) {
          if (snoop_lanes < kSnoopLanes) {
            SnoopIn& snoop = in.snoop[snoop_lanes++];
            snoop.valid = true;
            snoop.tid = static_cast<uint8_t>(tid);
            snoop.fsn = item.fsn;
            snoop.pc = Halfword(instruction.pc);
            snoop.addr = instruction.memory.address;
            snoop.imm = static_cast<uint16_t>(instruction.decoded.immediate & 0xFFF);
            snoop.size = Log2Bytes(instruction.memory.size);
            snoop.value = instruction.memory.value;
            ++plan_.snoops[tid];
          } else {
            ++plan_.snoops_skipped[tid];
          }
        }
      }
      ++count;
    }
    plan_.retire_count[tid] = count;
  }
}

// Observe

void CoreModel::observe(uint64_t cycle, const PortsIn& in, const PortsOut& out) {
  harness_cycle_ = cycle;
  // Start over after a reset in mid-run
  if (!in.rst_n) {
    bool active = mode_written_;
    for (int t = 0; t < thread_count_; ++t) active = active || threads_[t].start_queued;
    if (active) Restart();
    ticks_ = 0;
    return;
  }

  // Apply the retire records, as the block does before the redirects
  for (int t = 0; t < thread_count_; ++t) {
    if (plan_.retire_count[t] > 0) CommitRetire(t, plan_.retire_count[t]);
    threads_[t].stats.snoops += plan_.snoops[t];
    threads_[t].stats.snoops_skipped += plan_.snoops_skipped[t];
  }

  // Apply the redirects; of two of one thread the start or the older one wins
  std::array<bool, kThreads> squashed{};
  const bool pd_valid = plan_.pd_valid;
  const bool ex_valid = plan_.ex_valid;
  PendingRedirect pd;
  PendingRedirect ex;
  if (pd_valid) {
    Thread& thread = threads_[plan_.pd_thread];
    pd = thread.pending[plan_.pd_index];
    thread.pending.erase(thread.pending.begin() + static_cast<std::ptrdiff_t>(plan_.pd_index));
  }
  if (ex_valid) {
    if (plan_.replay_position[plan_.ex_thread] >= 0) {
      ex.execute = true;
      ex.correct_path = true;
      ex.redirect = in.ex_redirect;
    } else {
      Thread& thread = threads_[plan_.ex_thread];
      size_t index = plan_.ex_index;
      if (pd_valid && plan_.pd_thread == plan_.ex_thread && plan_.pd_index < index) --index;
      ex = thread.pending[index];
      thread.pending.erase(thread.pending.begin() + static_cast<std::ptrdiff_t>(index));
    }
  }
  bool apply_pd = pd_valid;
  bool apply_ex = ex_valid;
  if (pd_valid && ex_valid && plan_.pd_thread == plan_.ex_thread) {
    const RedirectIn& p = pd.redirect;
    const RedirectIn& e = ex.redirect;
    const bool execute_wins = e.kind == kRedirStart || !Older(p.fsn, p.slot, e.fsn, e.slot);
    apply_pd = !execute_wins;
    apply_ex = execute_wins;
  }
  if (apply_ex) {
    if (ex.redirect.kind == kRedirReplay) {
      Thread& thread = threads_[plan_.ex_thread];
      const size_t position =
          static_cast<size_t>(plan_.replay_position[plan_.ex_thread]) - plan_.retire_count[plan_.ex_thread];
      thread.queue.erase(thread.queue.begin() + static_cast<std::ptrdiff_t>(position), thread.queue.end());
      thread.fetch_index = static_cast<size_t>(plan_.replay_item.index);
    }
    ApplyRedirect(plan_.ex_thread, ex.redirect, true, ex.correct_path);
    squashed[plan_.ex_thread] = true;
  }
  if (apply_pd) {
    ApplyRedirect(plan_.pd_thread, pd.redirect, false, pd.correct_path);
    squashed[plan_.pd_thread] = true;
  }

  // Take the fetch transfer. A redirect acts in the cycle after the one that presents it, so a
  // transfer of its thread in either cycle is of a squashed request and is dropped.
  if (out.fetch.valid && in.fetch_ready) {
    const int tid = out.fetch.tid & 1;
    if (squashed[tid] || threads_[tid].squash_pending) {
      ++threads_[tid].stats.squashed_transfers;
    } else {
      AcceptBlock(tid, out.fetch);
    }
  }
  for (int t = 0; t < kThreads; ++t) threads_[t].squash_pending = squashed[t];

  // Complete the APB phase
  if (!apb_.empty()) {
    ApbOp& op = apb_.front();
    if (!op.access) {
      op.access = true;
    } else if (!out.pready) {
      // Wait state of the slave
      if (++op.waits > 2) Fail("no PREADY in the access phase of an APB transfer to " + Hex(op.addr));
    } else {
      if (out.pslverr && !op.may_fail) Fail("PSLVERR on an access to " + Hex(op.addr));
      if (op.may_fail && op.addr == kRegFlush) {
        if (out.pslverr) {
          ++threads_[1].flushes_refused;
        } else {
          ++threads_[1].flushes;
          // Only a thread 0 that still runs its program wants every slot
          if (config_.walk_share && !walk_window_.open && threads_[0].started && !threads_[0].finished) OpenWalkWindow();
        }
      }
      const std::function<void(uint32_t)> done = op.done;
      const uint32_t data = out.prdata;
      apb_.pop_front();
      if (done) done(data);
    }
  }

  // Answer pre-computation requests, per thread in partitioned mode
  if (plan_.pcl_rsp) {
    if (pcl_rsp_thread_ >= 0) {
      auto& pending = pcl_thread_pending_[pcl_rsp_thread_];
      pending.erase(pending.begin());
    } else {
      pcl_pending_.erase(pcl_pending_.begin());
    }
  }
  if (out.pcl_req.valid && in.pcl_req_ready) {
    const int tid = out.pcl_req.tid & 1;
    std::vector<PclResponse>& queue = Partitioned() ? pcl_thread_pending_[tid] : pcl_pending_;
    PclResponse response;
    response.due = Now() + config_.pcl_latency;
    if (config_.pcl_jitter > 0) response.due += Rng(tid)() % (config_.pcl_jitter + 1);
    response.tag = out.pcl_req.tag;
    const uint64_t address = out.pcl_req.addr << 3;
    ++pcl_requests_;
    for (const auto& pending_list : {std::cref(pcl_pending_), std::cref(pcl_thread_pending_[0]),
                                     std::cref(pcl_thread_pending_[1])}) {
      for (const PclResponse& pending : pending_list.get()) {
        if (pending.tag == response.tag) {
          Fail("pre-computation tag " + std::to_string(response.tag) + " sent while outstanding");
        }
      }
    }
    if (response.tag >= 8) Fail("pre-computation request with tag " + std::to_string(response.tag));
    // Device addresses are refused without any access; every other address outside the image too
    const bool device = config_.device_size > 0 && address + 8 > config_.device_base &&
                        address < config_.device_base + config_.device_size;
    if (device) ++pcl_device_;
    bool translated = !device && tid < thread_count_ && threads_[tid].memory.mapped(address) &&
                      Random(tid) >= config_.pcl_no_translation_probability;
    if (translated) {
      try {
        response.data = threads_[tid].memory.read(address, 8);
      } catch (const std::out_of_range&) {
        translated = false;
      }
    }
    if (!translated) {
      response.status = 1;
      response.data = 0;
      ++pcl_no_translation_;
    }
    for (const PclResponse& pending : queue) {
      if (pending.due > response.due) {
        ++pcl_out_of_order_;
        break;
      }
    }
    queue.push_back(response);
    std::stable_sort(queue.begin(), queue.end(),
                     [](const PclResponse& a, const PclResponse& b) { return a.due < b.due; });
  }

  ++ticks_;
}

// Fetch side

void CoreModel::AcceptBlock(int tid, const FetchOut& request) {
  Thread& thread = threads_[tid];
  if (!thread.active || !thread.started) {
    Fail("fetch request of thread " + std::to_string(tid) + ", which was never started");
  }
  ++thread.stats.blocks;
  const std::vector<trace::Retired>& retired = thread.program->retired;
  if (!thread.wrong_path && thread.fetch_index >= retired.size()) {
    ++thread.stats.blocks_after_end;
    return;
  }
  if (request.fsn != thread.expected_fsn) {
    Fail("thread " + std::to_string(tid) + " block fsn " + std::to_string(request.fsn) + ", expected " +
         std::to_string(thread.expected_fsn) + (thread.wrong_path ? " (wrong path)" : ""));
  }
  ++thread.expected_fsn;

  // Check the request length against its end
  const uint8_t start_slot = Slot(request.pc);
  const int span = static_cast<int>(request.end_slot) - static_cast<int>(start_slot);
  const bool length_ok = request.end_type == kBrNone
                             ? request.len == span + 2
                             : (request.len == span + 1 || request.len == span + 2);
  if (span < 0 || !length_ok) {
    Fail("thread " + std::to_string(tid) + " block fsn " + std::to_string(request.fsn) + " at " +
         Hex(request.pc) + " has length " + std::to_string(request.len) + " for end slot " +
         std::to_string(request.end_slot));
  }

  if (thread.wrong_path) {
    AcceptWrongPath(thread, tid, request);
  } else {
    AcceptCorrectPath(thread, tid, request);
  }
}

void CoreModel::AcceptCorrectPath(Thread& thread, int tid, const FetchOut& request) {
  const std::vector<trace::Retired>& retired = thread.program->retired;
  const uint64_t start = request.pc;
  const uint64_t end = WindowBase(start) + request.end_slot;
  const uint64_t expected = thread.skip_valid ? thread.skip_pc : Halfword(retired[thread.fetch_index].pc);
  if (start != expected) {
    Fail("thread " + std::to_string(tid) + " block fsn " + std::to_string(request.fsn) + " starts at " +
         Hex(start) + ", the committed path continues at " + Hex(expected));
  }
  thread.skip_valid = false;
  thread.latest_start[request.fsn] = Slot(start);
  ++thread.stats.correct_blocks;
  thread.block_cycles.push_back(Now());

  const uint64_t ready = Now() + config_.retire_latency;
  const auto redirected = thread.redirected.find(request.fsn);
  auto add_item = [&](int64_t index, uint8_t slot, bool record, bool block_end) {
    Item item;
    item.index = index;
    item.fsn = request.fsn;
    item.slot = slot;
    item.record = record;
    item.block_end = block_end;
    item.ready = ready;
    item.mispredicted = redirected != thread.redirected.end() && redirected->second == slot && index >= 0;
    thread.queue.push_back(item);
    return &thread.queue.back();
  };

  PendingRedirect divergence;
  bool diverged = false;
  size_t index = thread.fetch_index;
  const uint64_t first = Halfword(retired[index].pc);

  // Close a block that holds only the skipped halfword of a straddling instruction
  if (first > end) {
    ++thread.stats.empty_blocks;
    add_item(-1, request.end_slot, true, true);
    if (request.next_pc != first) {
      diverged = true;
      divergence.execute = false;
      divergence.redirect.slot = request.end_slot;
      divergence.redirect.type = kBrNone;
      divergence.redirect.rvc = false;
      divergence.redirect.taken = false;
      divergence.redirect.pc = first;
    }
  } else {
    // Walk the block along the committed path
    while (true) {
      const trace::Retired& instruction = retired[index];
      const uint64_t pc = Halfword(instruction.pc);
      const uint64_t fall = pc + instruction.length / 2;
      const bool has_next = index + 1 < retired.size();
      const uint64_t next = has_next ? Halfword(retired[index + 1].pc) : fall;
      const uint8_t type = BranchType(instruction.decoded.control);
      const bool last = fall > end;
      bool breaks = false;
      if (!has_next) {
        breaks = false;
      } else if (!last) {
        breaks = next != fall;
      } else {
        const bool straddle = request.end_type == kBrNone && !request.taken && Slot(pc) == 15 &&
                              instruction.length == 4 && next == fall && request.next_pc == pc + 1;
        breaks = next != request.next_pc && !straddle;
        if (!breaks && straddle) {
          ++thread.stats.straddles;
          thread.skip_valid = true;
          thread.skip_pc = pc + 1;
        }
      }

      if (breaks) {
        diverged = true;
        const bool direct_jump = instruction.decoded.control == trace::ControlClass::jal ||
                                 instruction.decoded.control == trace::ControlClass::call;
        const bool plain = type == kBrNone && next == fall;
        divergence.execute = !(direct_jump || plain);
        divergence.redirect.slot = Slot(pc);
        divergence.redirect.type = type;
        divergence.redirect.rvc = instruction.length == 2;
        divergence.redirect.taken = next != fall || (type != kBrNone && type != kBrCond);
        divergence.redirect.pc = next;
        divergence.redirect.priv = static_cast<uint8_t>(retired[index + 1].privilege);
      }
      const bool block_end = last || breaks || !has_next;
      Item* added = add_item(static_cast<int64_t>(index), Slot(pc), type != kBrNone || block_end, block_end);
      if (config_.snoop_at_execute && IsLoad(instruction)) {
        added->load_id = next_load_id_++;
        ScheduleSnoop(thread, tid, request.fsn, pc, instruction.memory.address,
                      static_cast<uint16_t>(instruction.decoded.immediate & 0xFFF), instruction.memory.size,
                      instruction.memory.value, added->load_id);
      }
      ++index;
      if (block_end) break;
    }
    thread.fetch_index = index;
  }

  if (!diverged) return;

  // Hold the breaking instruction until its redirect and leave the committed path
  Item& breaking = thread.queue.back();
  breaking.wait_redirect = true;
  thread.wrong_path = true;
  thread.diverged_fsn = request.fsn;
  divergence.correct_path = true;
  divergence.redirect.valid = true;
  divergence.redirect.kind = kRedirMispredict;
  divergence.redirect.tid = static_cast<uint8_t>(tid);
  divergence.redirect.fsn = request.fsn;
  divergence.redirect.asid = divergence.execute ? thread.asid : 0;
  if (!divergence.execute) divergence.redirect.priv = 0;
  unsigned latency = divergence.execute ? config_.execute_latency : config_.predecode_latency;
  if (divergence.execute && config_.execute_jitter > 0) {
    latency += static_cast<unsigned>(Rng(tid)() % (config_.execute_jitter + 1));
  }
  divergence.due = Now() + latency;
  thread.pending.push_back(divergence);
}

void CoreModel::AcceptWrongPath(Thread& thread, int tid, const FetchOut& request) {
  ++thread.stats.wrong_blocks;
  const uint64_t start = request.pc;
  const uint64_t end = WindowBase(start) + request.end_slot;

  // Wrong-path loads execute with the registers of the last retired instruction
  for (uint64_t pc = start; config_.snoop_at_execute && pc <= end;) {
    const uint64_t address = pc << 1;
    if (!thread.memory.mapped(address)) break;
    uint32_t bits = thread.memory.fetch_halfword(address);
    const unsigned length = trace::instruction_length(bits);
    if (length == 4) {
      if (!thread.memory.mapped(address + 2)) break;
      bits = thread.memory.fetch_instruction(address);
    }
    const trace::Decoded decoded = trace::decode(bits, address);
    if (decoded.is_load && !decoded.is_float && decoded.memory_bytes > 0) {
      const uint64_t target = thread.regs[decoded.rs1] + static_cast<uint64_t>(static_cast<int64_t>(decoded.immediate));
      const bool device = config_.device_size > 0 && target + 8 > config_.device_base &&
                          target < config_.device_base + config_.device_size;
      if (!device && (target % decoded.memory_bytes) == 0 && thread.memory.mapped(target)) {
        uint64_t value = thread.memory.read(target, decoded.memory_bytes);
        const unsigned bits_read = 8 * decoded.memory_bytes;
        if (bits_read < 64 && !decoded.is_unsigned && ((value >> (bits_read - 1)) & 1) != 0) {
          value |= ~((uint64_t{1} << bits_read) - 1);
        }
        ScheduleSnoop(thread, tid, request.fsn, pc, target, static_cast<uint16_t>(decoded.immediate & 0xFFF),
                      decoded.memory_bytes, value, 0);
      }
    }
    pc += length / 2;
  }

  // Fetch the requested halfwords from the image
  for (uint64_t halfword = start; halfword < start + request.len; ++halfword) {
    if (thread.memory.mapped(halfword << 1)) {
      (void)thread.memory.fetch_halfword(halfword << 1);
      ++thread.stats.wrong_path_halfwords;
    } else {
      ++thread.stats.unmapped_halfwords;
    }
  }
  if (!config_.wrong_path_predecode) return;

  // Predecode the wrong path up to the first branch whose outcome needs execution
  uint64_t pc = start;
  while (pc <= end) {
    const uint64_t address = pc << 1;
    if (!thread.memory.mapped(address)) return;
    uint32_t bits = thread.memory.fetch_halfword(address);
    const unsigned length = trace::instruction_length(bits);
    if (length == 4) {
      if (!thread.memory.mapped(address + 2)) return;
      bits = thread.memory.fetch_instruction(address);
    }
    const trace::Decoded decoded = trace::decode(bits, address);
    const uint64_t fall = pc + length / 2;
    const bool last = fall > end;
    const uint8_t type = BranchType(decoded.control);
    PendingRedirect redirect;
    bool found = false;
    if (decoded.control == trace::ControlClass::jal || decoded.control == trace::ControlClass::call) {
      const uint64_t target = Halfword(decoded.target);
      if (!last || request.next_pc != target) {
        found = true;
        redirect.redirect.taken = true;
        redirect.redirect.pc = target;
      }
    } else if (type == kBrNone) {
      const bool straddle =
          request.end_type == kBrNone && Slot(pc) == 15 && length == 4 && request.next_pc == pc + 1;
      if (last && request.next_pc != fall && !straddle) {
        found = true;
        redirect.redirect.taken = false;
        redirect.redirect.pc = fall;
      }
      if (!last && !found) {
        pc = fall;
        continue;
      }
    }
    if (found) {
      redirect.due = Now() + config_.predecode_latency;
      redirect.execute = false;
      redirect.correct_path = false;
      redirect.redirect.valid = true;
      redirect.redirect.kind = kRedirMispredict;
      redirect.redirect.tid = static_cast<uint8_t>(tid);
      redirect.redirect.fsn = request.fsn;
      redirect.redirect.slot = Slot(pc);
      redirect.redirect.type = type;
      redirect.redirect.rvc = length == 2;
      thread.pending.push_back(redirect);
    }
    return;
  }
}

// Redirects

void CoreModel::ApplyRedirect(int tid, const RedirectIn& redirect, bool execute, bool correct_path) {
  Thread& thread = threads_[tid];
  CancelSnoops(thread, redirect);

  if (redirect.kind == kRedirStart) {
    // Fetch again from the next instruction to retire, in the start's context
    thread.started = true;
    thread.wrong_path = false;
    thread.skip_valid = false;
    thread.expected_fsn = thread.head_fsn;
    thread.redirected.clear();
    thread.latest_start.clear();
    thread.pending.clear();
    thread.queue.clear();
    thread.fetch_index = thread.retired_index;
    thread.asid = redirect.asid;
    ++thread.stats.redirect_start;
    return;
  }

  // Cancel the pending redirects that this one squashes
  auto& pending = thread.pending;
  pending.erase(std::remove_if(pending.begin(), pending.end(),
                               [&](const PendingRedirect& other) {
                                 return other.redirect.kind != kRedirStart &&
                                        Older(redirect.fsn, redirect.slot, other.redirect.fsn,
                                              other.redirect.slot);
                               }),
                pending.end());

  if (redirect.kind == kRedirReplay) {
    thread.expected_fsn = redirect.fsn;
    thread.skip_valid = false;
    ++thread.stats.redirect_replay;
    return;
  }

  // Forget the marks of squashed blocks, then mark the truncated one
  for (auto it = thread.redirected.begin(); it != thread.redirected.end();) {
    const int16_t distance = static_cast<int16_t>(static_cast<uint16_t>(it->first - redirect.fsn));
    it = distance > 0 ? thread.redirected.erase(it) : std::next(it);
  }
  if (correct_path) {
    if (!thread.wrong_path || thread.diverged_fsn != redirect.fsn) {
      Fail("thread " + std::to_string(tid) + " committed-path redirect at fsn " + std::to_string(redirect.fsn) +
           " without a divergence there");
    }
    thread.wrong_path = false;
    thread.redirected[redirect.fsn] = redirect.slot;
    for (Item& item : thread.queue) {
      if (item.wait_redirect && item.fsn == redirect.fsn) {
        item.wait_redirect = false;
        item.mispredicted = item.index >= 0;
      }
    }
  } else {
    ++thread.stats.wrong_path_predecode;
  }
  thread.expected_fsn = static_cast<uint16_t>(redirect.fsn + 1);
  if (execute) {
    ++thread.stats.redirect_execute;
  } else {
    ++thread.stats.redirect_predecode;
  }
}

// Retire

void CoreModel::CommitRetire(int tid, size_t count) {
  Thread& thread = threads_[tid];
  const std::vector<trace::Retired>& retired = thread.program->retired;
  for (size_t n = 0; n < count; ++n) {
    const Item item = thread.queue.front();
    thread.queue.pop_front();
    if (item.index >= 0) {
      const size_t index = static_cast<size_t>(item.index);
      if (index != thread.retired_index) {
        Fail("thread " + std::to_string(tid) + " retires trace record " + std::to_string(index) + ", expected " +
             std::to_string(thread.retired_index));
      }
      ++thread.retired_index;
      ++thread.stats.retired;
      const trace::Retired& instruction = retired[index];
      if (instruction.rd.valid && !instruction.rd.is_float && instruction.rd.index != 0) {
        thread.regs[instruction.rd.index & 31] = instruction.rd.value;
      }
      if (instruction.memory.valid && instruction.memory.is_store) {
        thread.memory.write(instruction.memory.address, instruction.memory.size, instruction.memory.value);
        ++thread.stats.stores;
        if (config_.fifo_address != 0 && instruction.memory.address == config_.fifo_address) {
          fifo_.push_back(instruction.memory.value);
          ++fifo_pushes_;
        }
      }
      if (config_.fifo_address != 0 && IsLoad(instruction) && instruction.memory.address == config_.fifo_address) {
        // The program must read back every entry in order
        if (fifo_.empty()) Fail("device FIFO read while empty at " + Hex(instruction.pc));
        if (fifo_.front() != instruction.memory.value) {
          Fail("device FIFO entry lost: read " + Hex(instruction.memory.value) + ", oldest entry " + Hex(fifo_.front()));
        }
        fifo_.pop_front();
        ++fifo_pops_;
      }
      const uint8_t type = BranchType(instruction.decoded.control);
      const bool indirect = type == kBrJalr || type == kBrIcall;
      if (type == kBrCond) ++thread.stats.retired_cond;
      if (indirect) ++thread.stats.retired_indirect;
      if (type == kBrRet) ++thread.stats.retired_return;
      if (item.mispredicted) {
        if (type == kBrCond) ++thread.stats.cond_mispredict;
        if (indirect) ++thread.stats.indirect_mispredict;
        if (type == kBrRet) ++thread.stats.return_mispredict;
      }
    }
    if (item.block_end) {
      ++thread.head_fsn;
      thread.latest_start.erase(item.fsn);
      thread.redirected.erase(item.fsn);
    }
    thread.mid_block = !item.block_end;
  }
  if (thread.retired_index == retired.size()) {
    if (tid == 0 && !thread.finished) stream_end_ = static_cast<int64_t>(harness_cycle_);
    thread.finished = true;
  }
}

// APB sequencer and counter checks

void CoreModel::QueueRead(uint16_t addr, std::function<void(uint32_t)> done) {
  ApbOp op;
  op.addr = addr;
  op.done = std::move(done);
  apb_.push_back(std::move(op));
}

void CoreModel::QueueWrite(uint16_t addr, uint32_t data) {
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  apb_.push_back(std::move(op));
}

void CoreModel::QueueSnapshot() {
  auto snapshot = std::make_shared<Snapshot>();
  snapshot->cycle = Now();
  for (int t = 0; t < kThreads; ++t) {
    for (int i = 0; i < 3; ++i) {
      const bool last = t == kThreads - 1 && i == 2;
      QueueRead(CounterOffset(t, kSnapshotCounters[i]), [this, snapshot, t, i, last](uint32_t value) {
        snapshot->values[t][i] = value;
        if (last) snapshots_.push_back(*snapshot);
      });
    }
  }
}

void CoreModel::QueueFinalCheck() {
  if (!config_.final_check) {
    Finish();
    return;
  }
  struct Expect {
    int tid;
    int index;
    uint64_t value;
    const char* name;
  };
  std::vector<Expect> expects;
  for (int t = 0; t < thread_count_; ++t) {
    const Stats& s = threads_[t].stats;
    expects.push_back({t, kCntRedirPredecode, s.redirect_predecode, "redir_predecode"});
    expects.push_back({t, 4, s.redirect_execute, "redir_execute"});
    expects.push_back({t, 5, s.redirect_replay, "redir_replay"});
    expects.push_back({t, 6, s.redirect_start, "redir_start"});
    // Records of a thread whose walk is pending or running train nothing and count nothing
    const bool walks = t == 1 && (config_.t1_flush > 0 || (config_.t1_switch > 0 && config_.t1_asids > 8));
    if (!walks) {
      expects.push_back({t, 7, s.retired_cond, "retired_cond"});
      expects.push_back({t, 8, s.retired_indirect, "retired_ind"});
      expects.push_back({t, 9, s.retired_return, "retired_ret"});
      expects.push_back({t, 10, s.cond_mispredict, "cond_mispredict"});
      expects.push_back({t, 11, s.indirect_mispredict, "ind_mispredict"});
      expects.push_back({t, 12, s.return_mispredict, "ret_mispredict"});
    }
    expects.push_back({t, kCntErrors, 0, "errors"});
  }
  expects.push_back({1, kCntInputsDropped, 0, "inputs_dropped"});
  for (const Expect& expect : expects) {
    QueueRead(CounterOffset(expect.tid, expect.index), [this, expect](uint32_t value) {
      if (expect.index >= 7 && expect.index <= 12) final_counters_[expect.tid][expect.index] = value;
      if (expect.index == 12 && config_.ret_clean_after > 0) {
        if (!ret_baseline_read_) {
          check_failures_.push_back("ret_mispredict was never read after the warm-up of " +
                                    std::to_string(config_.ret_clean_after) + " instructions");
        } else if (value != ret_baseline_[expect.tid]) {
          check_failures_.push_back("ret_mispredict of thread " + std::to_string(expect.tid) + " rose from " +
                                    std::to_string(ret_baseline_[expect.tid]) + " after the warm-up to " +
                                    std::to_string(value));
        } else {
          std::printf("core: t%d ret_mispredict %u after the warm-up and at the end\n", expect.tid, value);
        }
      }
      if (value != static_cast<uint32_t>(expect.value)) {
        check_failures_.push_back("counter " + std::string(expect.name) + " of thread " + std::to_string(expect.tid) +
                                  " reads " + std::to_string(value) + ", the replayed stream gives " +
                                  std::to_string(expect.value));
      }
    });
  }
  for (int t = 0; t < thread_count_; ++t) {
    for (const auto& [index, name] : kPceCounters) {
      QueueRead(CounterOffset(t, index), [this, t, index = index](uint32_t value) { pce_counters_[t][index] = value; });
    }
  }
  QueueRead(kRegErr, [this](uint32_t value) {
    if ((value & kErrInputs) != 0) check_failures_.push_back("ERR reads " + Hex(value) + " after the run");
    for (const auto& [index, minimum] : config_.counter_minimum) {
      uint64_t sum = 0;
      for (int t = 0; t < thread_count_; ++t) sum += pce_counters_[t][index];
      const char* name = "?";
      for (const auto& [i, n] : kPceCounters) {
        if (i == index) name = n;
      }
      if (sum < minimum) {
        check_failures_.push_back("counter " + std::string(name) + " reads " + std::to_string(sum) + ", below " +
                                  std::to_string(minimum));
      }
    }
    uint64_t used = 0;
    uint64_t correct = 0;
    for (int t = 0; t < thread_count_; ++t) {
      used += pce_counters_[t][18];
      correct += pce_counters_[t][19];
    }
    if (config_.correct_share_minimum > 0 &&
        (used == 0 || static_cast<double>(correct) < config_.correct_share_minimum * static_cast<double>(used))) {
      check_failures_.push_back("pce_correct " + std::to_string(correct) + " of pce_used " + std::to_string(used) +
                                ", below the share " + Fixed(config_.correct_share_minimum, 2));
    }
    if (pcl_device_ < config_.device_minimum) {
      check_failures_.push_back("pre-computation requests to the device region " + std::to_string(pcl_device_) +
                                ", below " + std::to_string(config_.device_minimum));
    }
    if (config_.fifo_address != 0 && !fifo_.empty()) {
      check_failures_.push_back("device FIFO holds " + std::to_string(fifo_.size()) + " entries at the end");
    }
    Finish();
  });
}

void CoreModel::Finish() {
  finished_ = true;
  for (const std::string& line : report()) std::printf("%s\n", line.c_str());
  std::fflush(stdout);
  if (!check_failures_.empty()) {
    std::string message = "counter check failed:";
    for (const std::string& failure : check_failures_) message += "\n  " + failure;
    Fail(message);
  }
}

// Measurements

std::vector<std::string> CoreModel::report() const {
  std::vector<std::string> lines;
  for (int t = 0; t < thread_count_; ++t) {
    const Thread& thread = threads_[t];
    const Stats& s = thread.stats;
    std::ostringstream line;
    line << "core: t" << t << " " << thread.name << " retired " << s.retired << "/"
         << thread.program->retired.size() << " blocks " << s.blocks << " correct " << s.correct_blocks
         << " wrong " << s.wrong_blocks << " squashed " << s.squashed_transfers << " after_end "
         << s.blocks_after_end << " straddles " << s.straddles << " empty " << s.empty_blocks;
    lines.push_back(line.str());
    line.str("");
    line << "core: t" << t << " redirects predecode " << s.redirect_predecode << " (wrong path "
         << s.wrong_path_predecode << ") execute " << s.redirect_execute << " replay " << s.redirect_replay
         << " start " << s.redirect_start;
    lines.push_back(line.str());
    line.str("");
    line << "core: t" << t << " retired cond " << s.retired_cond << " ind " << s.retired_indirect << " ret "
         << s.retired_return << " mispredicted cond " << s.cond_mispredict << " ind " << s.indirect_mispredict
         << " ret " << s.return_mispredict << " snoops " << s.snoops << " (skipped " << s.snoops_skipped
         << ") wrong-path snoops " << s.wrong_path_snoops << " cancelled " << s.snoops_cancelled << " stores "
         << s.stores;
    lines.push_back(line.str());
    if (thread.switches > 0 || thread.flushes > 0 || thread.flushes_refused > 0) {
      lines.push_back("core: t" + std::to_string(t) + " context switches " + std::to_string(thread.switches) +
                      " flushes accepted " + std::to_string(thread.flushes) + " refused " +
                      std::to_string(thread.flushes_refused));
    }
  }
  if (pcl_requests_ > 0 || pcl_junk_ > 0) {
    lines.push_back("core: pcl requests " + std::to_string(pcl_requests_) + " no_translation " +
                    std::to_string(pcl_no_translation_) + " device " + std::to_string(pcl_device_) +
                    " out_of_order " + std::to_string(pcl_out_of_order_) + " junk_responses " +
                    std::to_string(pcl_junk_) + " ready_low_cycles " + std::to_string(pcl_ready_low_));
  }
  if (config_.fifo_address != 0) {
    lines.push_back("core: device FIFO pushes " + std::to_string(fifo_pushes_) + " pops " + std::to_string(fifo_pops_));
  }
  if (final_queued_) {
    for (int t = 0; t < thread_count_; ++t) {
      std::ostringstream line;
      line << "core: t" << t << " pce";
      for (const auto& [index, name] : kPceCounters) line << " " << name << " " << pce_counters_[t][index];
      lines.push_back(line.str());
    }
  }
  if (config_.walk_share) {
    const double lowest = walk_shares_.empty() ? 0.0 : *std::min_element(walk_shares_.begin(), walk_shares_.end());
    const bool pass = !walk_shares_.empty() && lowest >= config_.share_target;
    lines.push_back("perf: t0_slot_share_in_t1_walks lowest " + Fixed(lowest) + " over " +
                    std::to_string(walk_shares_.size()) + " windows of " + std::to_string(config_.walk_share_cycles) +
                    " cycles (" + std::to_string(walk_windows_lost_) + " windows left out, the walk or thread 0 ended) (target " +
                    Fixed(config_.share_target, 2) + ") " + (pass ? "PASS" : "FAIL"));
  }
  if (config_.perf.empty()) return lines;

  // Window of steady blocks: from the margin-th committed-path block to the margin-th last
  const size_t margin = config_.steady_margin;
  std::string name;
  for (int t = 0; t < thread_count_; ++t) name += (t ? "+" : "") + threads_[t].name;
  uint64_t window_start = 0;
  uint64_t window_end = UINT64_MAX;
  bool window_ok = true;
  for (int t = 0; t < thread_count_; ++t) {
    const std::vector<uint64_t>& cycles = threads_[t].block_cycles;
    if (cycles.size() < 2 * margin + 2) {
      window_ok = false;
      continue;
    }
    window_start = std::max(window_start, cycles[margin - 1]);
    window_end = std::min(window_end, cycles[cycles.size() - margin - 1]);
  }
  window_ok = window_ok && window_end > window_start;

  // Snapshots inside the window
  const Snapshot* first = nullptr;
  const Snapshot* last = nullptr;
  for (const Snapshot& snapshot : snapshots_) {
    if (window_ok && snapshot.cycle >= window_start && snapshot.cycle <= window_end) {
      if (first == nullptr) first = &snapshot;
      last = &snapshot;
    }
  }
  const bool counters_ok = first != nullptr && last != first;
  if (window_ok) {
    lines.push_back("core: steady window cycles " + std::to_string(window_start) + " to " +
                    std::to_string(window_end) +
                    (counters_ok ? ", counters read at " + std::to_string(first->cycle) + " and " +
                                       std::to_string(last->cycle)
                                 : ", no two counter snapshots inside"));
  }

  if (config_.perf == "mispredicts") {
    // Counters 7 to 12 as read over APB at the end of the run
    for (int t = 0; t < thread_count_; ++t) {
      const auto& c = final_counters_[t];
      auto rate = [](uint32_t miss, uint32_t total) {
        return total ? Fixed(100.0 * miss / total, 2) + "%" : std::string("-");
      };
      std::ostringstream line;
      line << "perf: " << threads_[t].name << " t" << t << " cond_mispredict " << c[10] << " of " << c[7] << " ("
           << rate(c[10], c[7]) << ") ind_mispredict " << c[11] << " of " << c[8] << " (" << rate(c[11], c[8])
           << ") ret_mispredict " << c[12] << " of " << c[9] << " (" << rate(c[12], c[9]) << ")";
      lines.push_back(line.str());

      // Split the indirect mispredictions by cause; the causes must add up to ind_mispredict
      const auto& p = pce_counters_[t];
      uint64_t sum = 0;
      line.str("");
      line << "perf: " << threads_[t].name << " t" << t << " ind_causes";
      for (const auto& [index, name] : kPceCounters) {
        if (index < kCntIndMissFirst || index > kCntIndMissLast) continue;
        line << " " << std::string(name).substr(9) << " " << p[index];
        sum += p[index];
      }
      line << " sum " << sum << " of " << c[11] << " " << (sum == c[11] ? "PASS" : "FAIL");
      lines.push_back(line.str());
      line.str("");
      line << "perf: " << threads_[t].name << " t" << t << " learning filtered " << p[31] << " dropped " << p[29]
           << " launch_dropped " << p[30] << " snoops_dropped " << p[20];
      lines.push_back(line.str());
    }
    return lines;
  }
  if (config_.perf == "blocks") {
    double rate = 0;
    if (window_ok) {
      const std::vector<uint64_t>& cycles = threads_[0].block_cycles;
      const size_t blocks = cycles.size() - 2 * margin;
      rate = static_cast<double>(blocks) / static_cast<double>(window_end - window_start);
    }
    const bool pass = window_ok && rate >= config_.blocks_target;
    lines.push_back("perf: " + name + " blocks_per_cycle " + Fixed(rate) + " (target " +
                    Fixed(config_.blocks_target, 2) + ") " + (pass ? "PASS" : "FAIL"));
    if (counters_ok) {
      const double written = static_cast<double>(last->values[0][0] - first->values[0][0]) /
                             static_cast<double>(last->cycle - first->cycle);
      const uint32_t stolen = last->values[0][1] - first->values[0][1];
      lines.push_back("core: " + name + " blocks written per cycle " + Fixed(written) + ", write slots " +
                      std::to_string(stolen));
    }
  } else {
    for (int t = 0; t < kThreads; ++t) {
      // A slot spent on the thread's own training write counts as the thread's slot
      double share = 0;
      uint64_t slots_total = 0;
      if (counters_ok) {
        const uint64_t mine =
            (last->values[t][2] - first->values[t][2]) + (last->values[t][1] - first->values[t][1]);
        slots_total = last->cycle - first->cycle;
        share = slots_total ? static_cast<double>(mine) / static_cast<double>(slots_total) : 0.0;
      }
      const bool pass = window_ok && counters_ok && thread_count_ == kThreads && slots_total > 0 &&
                        share >= config_.share_target;
      lines.push_back("perf: " + name + " t" + std::to_string(t) + "_slot_share " + Fixed(share) + " (target " +
                      Fixed(config_.share_target, 2) + ") " + (pass ? "PASS" : "FAIL"));
    }
    if (counters_ok) {
      std::ostringstream line;
      const uint64_t cycles = last->cycle - first->cycle;
      line << "core: " << name << " over " << cycles << " cycles:";
      for (int t = 0; t < kThreads; ++t) {
        line << " t" << t << " pred_slots " << (last->values[t][2] - first->values[t][2]) << " blocks "
             << (last->values[t][0] - first->values[t][0]) << " write_stolen "
             << (last->values[t][1] - first->values[t][1]);
      }
      lines.push_back(line.str());

      // Share of every charged slot, write slots included
      const double t0 = (last->values[0][2] - first->values[0][2]) + (last->values[0][1] - first->values[0][1]);
      const double t1 = (last->values[1][2] - first->values[1][2]) + (last->values[1][1] - first->values[1][1]);
      if (t0 + t1 > 0) {
        lines.push_back("core: " + name + " share of prediction and write slots t0 " + Fixed(t0 / (t0 + t1)) +
                        " t1 " + Fixed(t1 / (t0 + t1)));
      }
    }
  }
  return lines;
}

bool CoreModel::targets_met() const {
  for (const std::string& line : report()) {
    if (line.rfind("perf: ", 0) == 0 && line.find(" FAIL") != std::string::npos) return false;
  }
  return true;
}

std::string CoreModel::summary() const {
  std::ostringstream line;
  line << "core:";
  for (int t = 0; t < thread_count_; ++t) {
    const Thread& thread = threads_[t];
    line << " t" << t << " " << thread.name << " " << thread.stats.retired << "/" << thread.program->retired.size()
         << " retired";
  }
  line << (finished_ ? ", done" : ", not done");
  return line.str();
}

// Snoop of a load, sent in a cycle between the minimum and maximum delay from now
void CoreModel::ScheduleSnoop(Thread& thread, int tid, uint16_t fsn, uint64_t pc, uint64_t address, uint16_t imm,
                              unsigned bytes, uint64_t value, uint64_t id) {
  ScheduledSnoop scheduled;
  const unsigned spread = config_.snoop_delay_max - config_.snoop_delay_min;
  scheduled.due = Now() + config_.snoop_delay_min + (spread ? Rng(tid)() % (spread + 1) : 0);
  if (!thread.snoops.empty()) scheduled.due = std::max(scheduled.due, thread.snoops.back().due);
  scheduled.id = id;
  scheduled.snoop.valid = true;
  scheduled.snoop.tid = static_cast<uint8_t>(tid);
  scheduled.snoop.fsn = fsn;
  scheduled.snoop.pc = pc & kPcMask;
  scheduled.snoop.addr = address;
  scheduled.snoop.imm = imm;
  scheduled.snoop.size = Log2Bytes(bytes);
  scheduled.snoop.value = value;
  thread.snoops.push_back(scheduled);
  if (id != 0) unsent_loads_[id] = true;
}

// Drop the loads that a redirect squashes; they are never snooped after its cycle
void CoreModel::CancelSnoops(Thread& thread, const RedirectIn& redirect) {
  auto& snoops = thread.snoops;
  const auto squashed = [&](const ScheduledSnoop& scheduled) {
    if (redirect.kind == kRedirStart) return true;
    const uint8_t slot = scheduled.snoop.pc & 15;
    if (redirect.kind == kRedirReplay) {
      return !Older(scheduled.snoop.fsn, slot, redirect.fsn, redirect.slot);
    }
    return Older(redirect.fsn, redirect.slot, scheduled.snoop.fsn, slot);
  };
  for (const ScheduledSnoop& scheduled : snoops) {
    if (squashed(scheduled)) {
      unsent_loads_.erase(scheduled.id);
      ++thread.stats.snoops_cancelled;
    }
  }
  snoops.erase(std::remove_if(snoops.begin(), snoops.end(), squashed), snoops.end());
}

}  // namespace chj
