// Directed top-level scenarios
#include "chj_directed_stim.h"

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <deque>
#include <exception>
#include <functional>
#include <iterator>
#include <map>
#include <random>
#include <sstream>
#include <stdexcept>
#include <utility>

#include "chj_model.h"
#include "chj_model_types.h"
#include "chj_ports.h"
#include "chj_reg_map.h"

namespace chj {
namespace {

constexpr uint64_t kResetCycles = 4;
constexpr uint64_t kWalkCycles = 2048;
constexpr uint64_t kInstr = 2;  // every instruction of the scenarios is 4 bytes
constexpr uint64_t kDrainBound = 600;

// Register values
constexpr uint32_t kCtrlReset = CHJ_BPU_CTRL_RESET;  // reset fields with mode_req 0
constexpr uint32_t kCntFreeze = CHJ_BPU_CNT_CTRL_FREEZE_MASK;
constexpr uint32_t kCntClear = CHJ_BPU_CNT_CTRL_CLEAR_MASK;
constexpr uint32_t kErrAll = CHJ_BPU_ERR_ALL_MASK;
constexpr uint32_t kErrRetireRange = CHJ_BPU_ERR_RETIRE_RANGE_MASK;

// CTRL at reset with another wait limit
constexpr uint32_t CtrlWaitLimit(uint32_t limit) {
  return ReplaceField(kCtrlReset, limit, CHJ_BPU_CTRL_WAIT_LIMIT_MASK, CHJ_BPU_CTRL_WAIT_LIMIT_SHIFT);
}

// CTRL with a mode request in place of its mode_req field
constexpr uint32_t CtrlMode(uint32_t ctrl, uint32_t mode) {
  return ReplaceField(ctrl, mode, CHJ_BPU_CTRL_MODE_REQ_MASK, CHJ_BPU_CTRL_MODE_REQ_SHIFT);
}

constexpr uint8_t kUser = 0;
constexpr uint16_t kAsidA = 1;
constexpr uint16_t kAsidB = 2;

uint16_t Dist(uint16_t from, uint16_t to) { return static_cast<uint16_t>(to - from); }
bool After(uint16_t base, uint16_t fsn) { return Dist(base, fsn) != 0 && Dist(base, fsn) < 0x8000; }
bool AtOrAfter(uint16_t base, uint16_t fsn) { return Dist(base, fsn) < 0x8000; }
uint64_t Pc(uint64_t window, unsigned slot) { return WindowPc(window, slot); }

std::string Hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof(text), "0x%" PRIx64, value);
  return text;
}

std::string Describe(const FetchOut& f) {
  std::ostringstream s;
  s << "{t" << int(f.tid) << " fsn " << f.fsn << " pc " << Hex(f.pc) << " len " << int(f.len) << " end "
    << int(f.end_slot) << " type " << int(f.end_type) << " taken " << f.taken << " next " << Hex(f.next_pc)
    << "}";
  return s.str();
}

bool SamePayload(const FetchOut& a, const FetchOut& b) {
  return a.tid == b.tid && a.fsn == b.fsn && a.pc == b.pc && a.len == b.len && a.taken == b.taken &&
         a.end_slot == b.end_slot && a.end_type == b.end_type && a.next_pc == b.next_pc;
}

[[noreturn]] void Fail(uint64_t now, const std::string& message) {
  throw std::runtime_error("cycle " + std::to_string(now) + " after reset: " + message);
}

// Expected request of a block from start pc s that ends at (slot, type, taken, next)
FetchOut Request(int tid, uint16_t fsn, uint64_t pc, uint8_t end_slot, uint8_t type, bool taken, uint64_t next) {
  FetchOut f;
  f.valid = true;
  f.tid = static_cast<uint8_t>(tid);
  f.fsn = fsn;
  f.pc = pc;
  f.len = ReqLength(PcSlot(pc), end_slot, false, type);
  f.taken = taken;
  f.end_slot = end_slot;
  f.end_type = type;
  f.next_pc = next;
  return f;
}

struct Branch {
  uint8_t type = kBrNone;
  uint64_t target = 0;
  bool taken = true;  // conditional branches only
};

// Program of one thread: 4-byte instructions at slots of one parity, branches by PC
struct Program {
  int parity = 0;
  std::map<uint64_t, Branch> branches;
  std::function<bool(uint64_t, Branch&)> rule;

  void Add(uint64_t pc, uint8_t type, uint64_t target, bool taken = true) {
    Branch branch;
    branch.type = type;
    branch.target = target;
    branch.taken = taken;
    branches[pc] = branch;
  }

  bool Find(uint64_t pc, Branch& branch) const {
    const auto it = branches.find(pc);
    if (it != branches.end()) {
      branch = it->second;
      return true;
    }
    return rule && rule(pc, branch);
  }
};

struct Record {
  RetireIn rec;
  uint64_t ready = 0;
};

struct SentRedirect {
  uint64_t cycle = 0;
  int tid = 0;
  bool execute = false;
  uint8_t kind = kRedirMispredict;
};

// APB master, one transfer every three cycles with the slave's wait state
class Apb {
 public:
  using Done = std::function<void(uint32_t, bool, uint64_t)>;

  void Read(uint16_t addr, Done done) { ops_.push_back({false, addr, 0, std::move(done)}); }
  void Write(uint16_t addr, uint32_t data, Done done = nullptr) {
    ops_.push_back({true, addr, data, std::move(done)});
  }
  bool idle() const { return ops_.empty(); }
  uint64_t transfers() const { return transfers_; }

  void Drive(PortsIn& in) {
    access_ = false;
    if (ops_.empty()) return;
    const Op& op = ops_.front();
    in.psel = true;
    in.penable = setup_done_;
    in.pwrite = op.write;
    in.paddr = op.addr;
    in.pwdata = op.data;
    in.pstrb = op.write ? 0xF : 0x0;
    access_ = setup_done_;
    setup_done_ = true;
  }

  void Observe(uint64_t now, const PortsOut& out) {
    if (!access_ || !out.pready) return;
    const Op op = ops_.front();
    ops_.pop_front();
    setup_done_ = false;
    ++transfers_;
    if (op.done) op.done(out.prdata, out.pslverr, now);
  }

 private:
  struct Op {
    bool write;
    uint16_t addr;
    uint32_t data;
    Done done;
  };
  std::deque<Op> ops_;
  bool setup_done_ = false;
  bool access_ = false;
  uint64_t transfers_ = 0;
};

// Core model: runs the transferred blocks of the correct path, redirects and retires them
class Core {
 public:
  struct Thread {
    Program program;
    bool started = false;
    uint8_t priv = 0;
    uint16_t asid = 0;

    // Correct path
    uint16_t head = 0;
    uint16_t expect_fsn = 0;
    uint64_t expect_pc = 0;
    uint64_t arch_pc = 0;
    bool skip_ok = false;
    bool wrong_path = false;
    bool redirect_pending = false;
    RedirectIn redirect;
    uint64_t redirect_due = 0;
    std::map<uint16_t, FetchOut> blocks;  // transferred and not retired, latest payload

    // Retire
    std::deque<Record> records;
    bool head_partly_retired = false;
    bool hold_retire = false;
    bool stop_valid = false;  // retire nothing of the block stop_fsn or later
    uint16_t stop_fsn = 0;
    bool straddle_waiting = false;
    uint64_t straddle_halfword = 0;
    Record straddle_record;

    // Statistics
    uint64_t transfers = 0;
    uint64_t dropped_transfers = 0;
    uint64_t executed = 0;
    uint64_t retired_blocks = 0;
    uint64_t cond_records = 0;
    uint64_t mispredicts = 0;
    uint64_t straddles_in_request = 0;
    uint64_t straddles_late = 0;
    bool straddle_seen = false;
    uint16_t last_straddle_fsn = 0;
    uint64_t last_transfer_cycle = 0;
  };

  struct StartRequest {
    bool valid = false;
    bool sent = false;
    uint64_t pc = 0;
    uint8_t priv = 0;
    uint16_t asid = 0;
    int pattern = 0;  // retire records that must go in the same cycle, 0 for none
    uint64_t sent_cycle = 0;
    uint16_t head_before = 0;
    uint16_t next_fsn = 0;
  };

  struct Injection {
    bool valid = false;
    std::array<int, kRetireLanes> lane_tid{{-1, -1}};
    RedirectIn pd;
    RedirectIn ex;
    bool dropped = false;  // the redirects are out of range, so the core keeps its path
  };

  bool fetch_ready = true;
  std::array<bool, kThreads> stall{};
  uint64_t retire_latency = 10;
  std::array<uint64_t, kThreads> retire_skew{};  // extra retire latency of each thread
  uint64_t redirect_latency = 4;
  bool alternate_ports = false;  // every other mispredict tries the predecode port first

  Thread& thread(int tid) { return threads_[tid]; }
  const Thread& thread(int tid) const { return threads_[tid]; }
  const StartRequest& start(int tid) const { return starts_[tid]; }
  const std::vector<SentRedirect>& redirects() const { return sent_; }

  void Start(int tid, uint64_t pc, uint8_t priv, uint16_t asid, int pattern = 0) {
    StartRequest& s = starts_[tid];
    s = StartRequest();
    s.valid = true;
    s.pc = pc;
    s.priv = priv;
    s.asid = asid;
    s.pattern = pattern;
  }

  void Replay(int tid, uint16_t fsn, uint8_t slot) {
    replay_valid_ = true;
    replay_tid_ = tid;
    replay_fsn_ = fsn;
    replay_slot_ = slot;
    replay_fields_ = false;
  }

  // Replay whose privilege and ASID fields differ from the thread's own, which the block ignores
  void Replay(int tid, uint16_t fsn, uint8_t slot, uint8_t priv, uint16_t asid) {
    Replay(tid, fsn, slot);
    replay_fields_ = true;
    replay_priv_ = priv;
    replay_asid_ = asid;
  }

  void Inject(const Injection& injection) { injection_ = injection; }

  // A record sent alone in lane 0 at the next drive, outside the retire stream
  void ExtraRecord(const RetireIn& rec) {
    extra_ = rec;
    extra_valid_ = true;
  }

  void Drive(uint64_t now, PortsIn& in) {
    now_ = now;
    squash_before_ = squash_;
    squash_.fill(Squash());
    in.fetch_ready = fetch_ready;
    in.icache_stall = stall;

    // Scenario injection owns both lanes and both redirect ports
    if (injection_.valid) {
      int lane = 0;
      for (int tid : injection_.lane_tid) {
        if (tid < 0) continue;
        if (threads_[tid].records.empty()) Fail(now, "injected retire lane of thread " + std::to_string(tid) + " has no record");
        SendRecord(tid, in.retire[lane++]);
      }
      if (injection_.pd.valid) {
        in.pd_redirect = injection_.pd;
        if (!injection_.dropped) ApplyMispredict(injection_.pd.tid & 1, injection_.pd, false);
        Log(injection_.pd.tid & 1, false, kRedirMispredict);
      }
      if (injection_.ex.valid) {
        in.ex_redirect = injection_.ex;
        if (!injection_.dropped) ApplyMispredict(injection_.ex.tid & 1, injection_.ex, true);
        Log(injection_.ex.tid & 1, true, injection_.ex.kind);
      }
      injection_ = Injection();
      return;
    }

    // Retire: a stale extra record alone, else start patterns, then the plain stream
    int lane = 0;
    std::array<bool, kThreads> fire{};
    std::array<int, kThreads> limit{{kRetireLanes, kRetireLanes}};
    if (extra_valid_) {
      in.retire[0] = extra_;
      extra_valid_ = false;
      lane = kRetireLanes;
    }
    for (int tid = 0; tid < kThreads; ++tid) {
      StartRequest& s = starts_[tid];
      if (!s.valid || s.sent || s.pattern == 0) continue;
      limit[tid] = 1;
      const int count = MatchPattern(tid, s.pattern);
      if (count == 0 || lane + count > kRetireLanes) continue;
      s.head_before = threads_[tid].head;
      for (int i = 0; i < count; ++i) SendRecord(tid, in.retire[lane++]);
      fire[tid] = true;
      limit[tid] = 0;
    }
    PlanRetire(in, lane, limit);

    // Redirects: starts and replays on the execute port, then the core's own mispredicts
    bool ex_used = false;
    bool pd_used = false;
    for (int tid = 0; tid < kThreads; ++tid) {
      StartRequest& s = starts_[tid];
      if (!s.valid || s.sent || (s.pattern != 0 && !fire[tid]) || ex_used) continue;
      if (s.pattern == 0) s.head_before = threads_[tid].head;
      RedirectIn& r = in.ex_redirect;
      r = RedirectIn();
      r.valid = true;
      r.kind = kRedirStart;
      r.tid = static_cast<uint8_t>(tid);
      r.pc = s.pc;
      r.priv = s.priv;
      r.asid = s.asid;
      ApplyStart(tid, s);
      s.sent = true;
      s.sent_cycle = now;
      s.next_fsn = threads_[tid].head;
      ex_used = true;
      Log(tid, true, kRedirStart);
    }
    if (replay_valid_ && !ex_used) {
      Thread& t = threads_[replay_tid_];
      RedirectIn& r = in.ex_redirect;
      r = RedirectIn();
      r.valid = true;
      r.kind = kRedirReplay;
      r.tid = static_cast<uint8_t>(replay_tid_);
      r.fsn = replay_fsn_;
      r.slot = replay_slot_;
      r.priv = replay_fields_ ? replay_priv_ : t.priv;
      r.asid = replay_fields_ ? replay_asid_ : t.asid;
      ApplyReplay(replay_tid_, replay_fsn_, replay_slot_);
      replay_valid_ = false;
      ex_used = true;
      Log(replay_tid_, true, kRedirReplay);
    }
    for (int k = 0; k < kThreads; ++k) {
      const int tid = (redirect_priority_ + k) % kThreads;
      Thread& t = threads_[tid];
      if (!t.redirect_pending || now < t.redirect_due) continue;
      const bool predecode_first = alternate_ports && (alternation_++ & 1) != 0;
      if (predecode_first && !pd_used) {
        in.pd_redirect = t.redirect;
        pd_used = true;
        Log(tid, false, kRedirMispredict);
      } else if (!ex_used) {
        in.ex_redirect = t.redirect;
        ex_used = true;
        Log(tid, true, kRedirMispredict);
      } else if (!pd_used) {
        in.pd_redirect = t.redirect;
        pd_used = true;
        Log(tid, false, kRedirMispredict);
      } else {
        continue;
      }
      ApplyMispredict(tid, t.redirect, false);
    }
    redirect_priority_ ^= 1;
  }

  // Returns true with the block when a correct-path block was transferred and run
  bool Observe(uint64_t now, const PortsIn& in, const PortsOut& out, FetchOut& block) {
    now_ = now;
    if (!(out.fetch.valid && in.fetch_ready)) return false;
    const FetchOut f = out.fetch;
    const int tid = f.tid & 1;
    Thread& t = threads_[tid];
    ++t.transfers;
    t.last_transfer_cycle = now;
    // Drop a squashed request transferred in the cycle of its redirect or in the next, in which
    // the redirect acts
    for (const Squash& squash : {squash_[tid], squash_before_[tid]}) {
      if (!squash.valid) continue;
      const bool dropped = squash.kind == kRedirStart ||
                           (squash.kind == kRedirMispredict && After(squash.fsn, f.fsn)) ||
                           (squash.kind == kRedirReplay && AtOrAfter(squash.fsn, f.fsn));
      if (dropped) {
        ++t.dropped_transfers;
        return false;
      }
    }
    if (t.wrong_path || !t.started) {
      ++t.dropped_transfers;
      return false;
    }
    if (f.fsn != t.expect_fsn) {
      Fail(now, "thread " + std::to_string(tid) + " transferred " + Describe(f) + " where the core expects FSN " +
                    std::to_string(t.expect_fsn));
    }
    if (f.pc != t.expect_pc) {
      Fail(now, "thread " + std::to_string(tid) + " transferred " + Describe(f) + " where the correct path continues at " +
                    Hex(t.expect_pc));
    }
    t.blocks[f.fsn] = f;
    Execute(now, tid, f);
    block = f;
    return true;
  }

 private:
  struct Squash {
    bool valid = false;
    uint8_t kind = kRedirMispredict;
    uint16_t fsn = 0;
  };

  void Log(int tid, bool execute, uint8_t kind) {
    SentRedirect sent;
    sent.cycle = now_;
    sent.tid = tid;
    sent.execute = execute;
    sent.kind = kind;
    sent_.push_back(sent);
  }

  // Number of records that make up the start's pattern at the queue front, 0 when not there yet
  int MatchPattern(int tid, int pattern) const {
    const Thread& t = threads_[tid];
    const std::deque<Record>& q = t.records;
    auto ready = [&](size_t i) { return i < q.size() && q[i].ready <= now_; };
    if (t.head_partly_retired || !ready(0)) return 0;
    switch (pattern) {
      case 1:
        return q[0].rec.block_end ? 1 : 0;
      case 2:
        return ready(1) && !q[0].rec.block_end && q[1].rec.block_end && q[0].rec.fsn == q[1].rec.fsn ? 2 : 0;
      case 3:
        return ready(1) && q[0].rec.block_end && q[1].rec.block_end ? 2 : 0;
      default:
        return 0;
    }
  }

  void SendRecord(int tid, RetireIn& lane) {
    Thread& t = threads_[tid];
    const Record r = t.records.front();
    t.records.pop_front();
    if (r.rec.fsn != t.head) {
      Fail(now_, "core retire queue out of order: record FSN " + std::to_string(r.rec.fsn) + " with head " +
                     std::to_string(t.head));
    }
    lane = r.rec;
    if (r.rec.type == kBrCond) ++t.cond_records;
    if (r.rec.block_end) {
      t.blocks.erase(r.rec.fsn);
      ++t.head;
      ++t.retired_blocks;
      t.head_partly_retired = false;
    } else {
      t.head_partly_retired = true;
    }
  }

  void PlanRetire(PortsIn& in, int lane, const std::array<int, kThreads>& limit) {
    const int first = retire_priority_;
    retire_priority_ ^= 1;
    std::array<int, kThreads> sent{};
    for (; lane < kRetireLanes; ++lane) {
      int choice = -1;
      for (int k = 0; k < kThreads && choice < 0; ++k) {
        const int tid = lane == 0 ? (first + k) % kThreads : (first + 1 + k) % kThreads;
        const Thread& t = threads_[tid];
        if (t.hold_retire || t.records.empty() || t.records.front().ready > now_ || sent[tid] >= limit[tid]) continue;
        if (t.stop_valid && AtOrAfter(t.stop_fsn, t.records.front().rec.fsn)) continue;
        choice = tid;
      }
      if (choice < 0) break;
      SendRecord(choice, in.retire[lane]);
      ++sent[choice];
    }
  }

  void ApplyStart(int tid, const StartRequest& s) {
    Thread& t = threads_[tid];
    t.records.clear();
    t.blocks.clear();
    t.started = true;
    t.priv = s.priv;
    t.asid = s.asid;
    t.expect_fsn = t.head;
    t.expect_pc = s.pc;
    t.arch_pc = s.pc;
    t.skip_ok = false;
    t.wrong_path = false;
    t.redirect_pending = false;
    t.straddle_waiting = false;
    t.head_partly_retired = false;
    squash_[tid].valid = true;
    squash_[tid].kind = kRedirStart;
  }

  void ApplyMispredict(int tid, const RedirectIn& r, bool execute) {
    Thread& t = threads_[tid];
    const uint16_t f = r.fsn;
    auto younger = [&](const Record& rec) {
      return After(f, rec.rec.fsn) || (rec.rec.fsn == f && rec.rec.slot > r.slot);
    };
    t.records.erase(std::remove_if(t.records.begin(), t.records.end(), younger), t.records.end());
    for (auto it = t.blocks.begin(); it != t.blocks.end();) {
      it = After(f, it->first) ? t.blocks.erase(it) : std::next(it);
    }
    t.expect_fsn = static_cast<uint16_t>(f + 1);
    t.expect_pc = r.pc & kPcMask;
    t.arch_pc = r.pc & kPcMask;
    t.skip_ok = false;
    t.wrong_path = false;
    t.redirect_pending = false;
    t.straddle_waiting = false;
    if (execute) {
      t.priv = r.priv;
      t.asid = r.asid;
    }
    squash_[tid].valid = true;
    squash_[tid].kind = kRedirMispredict;
    squash_[tid].fsn = f;
  }

  void ApplyReplay(int tid, uint16_t fsn, uint8_t slot) {
    Thread& t = threads_[tid];
    const auto block = t.blocks.find(fsn);
    if (block == t.blocks.end()) Fail(now_, "replay of FSN " + std::to_string(fsn) + ", a block the core does not hold");
    auto younger = [&](const Record& rec) {
      return After(fsn, rec.rec.fsn) || (rec.rec.fsn == fsn && rec.rec.slot >= slot);
    };
    t.records.erase(std::remove_if(t.records.begin(), t.records.end(), younger), t.records.end());
    t.expect_fsn = fsn;
    t.expect_pc = Pc(PcWindow(block->second.pc), slot);
    t.arch_pc = t.expect_pc;
    t.skip_ok = false;
    t.wrong_path = false;
    t.redirect_pending = false;
    t.straddle_waiting = false;
    squash_[tid].valid = true;
    squash_[tid].kind = kRedirReplay;
    squash_[tid].fsn = fsn;
  }

  // Run the instructions of block b from the thread's correct-path PC
  void Execute(uint64_t now, int tid, const FetchOut& b) {
    Thread& t = threads_[tid];
    ++t.executed;
    const uint64_t window = PcWindow(b.pc);
    const uint64_t fetched_end = b.pc + b.len;

    // Finish a 4-byte instruction that waited for this block's first halfword
    if (t.straddle_waiting) {
      if (b.pc != t.straddle_halfword) {
        Fail(now, "block " + Describe(b) + " does not bring halfword " + Hex(t.straddle_halfword) +
                      " that the previous block's last instruction waits for");
      }
      t.straddle_waiting = false;
      Record late = t.straddle_record;
      late.ready = now + retire_latency + retire_skew[tid];
      t.records.push_back(late);
      ++t.straddles_late;
    }
    uint64_t x = t.arch_pc;
    if (x != b.pc && !(t.skip_ok && x == b.pc + 1 && PcSlot(b.pc) == 0)) {
      Fail(now, "block " + Describe(b) + " does not start at the next instruction " + Hex(x));
    }
    t.skip_ok = false;

    std::vector<RetireIn> records;
    for (;;) {
      const uint8_t slot = PcSlot(x);
      if (PcWindow(x) != window || slot > b.end_slot) {
        Fail(now, "block " + Describe(b) + " holds no instruction of the program at " + Hex(x));
      }
      Branch branch;
      const bool is_branch = t.program.Find(x, branch);
      const bool taken = is_branch && (IsUnconditional(branch.type) || branch.taken);
      const uint64_t after = (x + kInstr) & kPcMask;
      const uint64_t next = taken ? (branch.target & kPcMask) : after;
      RetireIn rec;
      rec.valid = true;
      rec.tid = static_cast<uint8_t>(tid);
      rec.fsn = b.fsn;
      rec.slot = slot;
      rec.type = is_branch ? branch.type : static_cast<uint8_t>(kBrNone);
      rec.taken = taken;
      rec.target = is_branch ? branch.target & kPcMask : 0;
      const bool more = !taken && PcWindow(after) == window && PcSlot(after) <= b.end_slot;
      if (more) {
        if (is_branch) records.push_back(rec);
        x = after;
        continue;
      }

      // Last instruction of the block: compare the control flow with the prediction
      rec.block_end = true;
      const bool straddles = slot == 15;
      const bool beyond = x + 1 >= fetched_end;
      bool match = b.taken == taken;
      if (taken) {
        match = match && b.end_slot == slot && b.next_pc == next;
      } else {
        match = match && (b.next_pc == next || (straddles && PcSlot(b.next_pc) == 0 && next == b.next_pc + 1));
      }
      const uint64_t ready = now + retire_latency + retire_skew[tid];
      if (match) {
        for (const RetireIn& r : records) t.records.push_back({r, ready});
        t.expect_fsn = static_cast<uint16_t>(b.fsn + 1);
        t.expect_pc = b.next_pc;
        t.arch_pc = next;
        t.skip_ok = straddles;
        if (straddles && beyond) {
          t.straddle_waiting = true;
          t.straddle_halfword = x + 1;
          t.straddle_record = {rec, 0};
        } else {
          t.records.push_back({rec, ready});
          if (straddles) {
            ++t.straddles_in_request;
            t.straddle_seen = true;
            t.last_straddle_fsn = b.fsn;
          }
        }
        return;
      }

      // Mispredicted: the redirect goes out after the latency, retire after it
      if (straddles && beyond) Fail(now, "mispredicted block " + Describe(b) + " ends in an instruction it did not fetch whole");
      ++t.mispredicts;
      RedirectIn& r = t.redirect;
      r = RedirectIn();
      r.valid = true;
      r.kind = kRedirMispredict;
      r.tid = static_cast<uint8_t>(tid);
      r.fsn = b.fsn;
      r.slot = slot;
      r.type = rec.type;
      r.taken = taken;
      r.pc = next;
      r.priv = t.priv;
      r.asid = t.asid;
      t.redirect_pending = true;
      t.redirect_due = now + redirect_latency;
      t.wrong_path = true;
      t.expect_fsn = static_cast<uint16_t>(b.fsn + 1);
      t.expect_pc = next;
      t.arch_pc = next;
      const uint64_t late = std::max(ready, t.redirect_due + 1);
      for (const RetireIn& record : records) t.records.push_back({record, late});
      t.records.push_back({rec, late});
      return;
    }
  }

  std::array<Thread, kThreads> threads_;
  std::array<StartRequest, kThreads> starts_;
  std::array<Squash, kThreads> squash_{};
  std::array<Squash, kThreads> squash_before_{};
  std::vector<SentRedirect> sent_;
  Injection injection_;
  RetireIn extra_;
  bool extra_valid_ = false;
  bool replay_valid_ = false;
  int replay_tid_ = 0;
  uint16_t replay_fsn_ = 0;
  uint8_t replay_slot_ = 0;
  bool replay_fields_ = false;
  uint8_t replay_priv_ = 0;
  uint16_t replay_asid_ = 0;
  int retire_priority_ = 0;
  int redirect_priority_ = 0;
  uint64_t alternation_ = 0;
  uint64_t now_ = 0;
};

}  // namespace

// Scenario base: core model, APB master, mode change and register helpers
class DirectedStimulus::Scenario {
 public:
  Scenario(std::string name, uint64_t seed, const BpuModel& model)
      : name_(std::move(name)), seed_(seed), model_(model), rng_(seed) {}
  virtual ~Scenario() = default;

  void Drive(uint64_t now, PortsIn& in) {
    now_ = now;
    Step();
    core_.Drive(now, in);
    apb_.Drive(in);
    OnDrive(in);
  }

  void Observe(uint64_t now, const PortsIn& in, const PortsOut& out) {
    now_ = now;
    apb_.Observe(now, out);
    FetchOut block;
    if (core_.Observe(now, in, out, block)) OnTransfer(block);
    OnCycle(in, out);
  }

  // Inputs of a reset cycle, which the block must discard
  void DriveReset(uint64_t cycle, PortsIn& in) { OnReset(cycle, in); }

  bool finished() const { return finished_; }
  const std::string& name() const { return name_; }

  // Cycles with rst_n low at the start, and whether the design starts from random state
  virtual uint64_t ResetCycles() const { return kResetCycles; }
  virtual bool RandomInit() const { return false; }

  std::string Summary() const {
    std::ostringstream s;
    s << "scenario " << name_ << " step " << step_;
    for (int tid = 0; tid < kThreads; ++tid) {
      const Core::Thread& t = core_.thread(tid);
      if (!t.started) continue;
      s << ", t" << tid << " transfers " << t.transfers << " retired " << t.retired_blocks << " mispredicts "
        << t.mispredicts;
    }
    s << ", apb " << apb_.transfers();
    const std::string extra = Details();
    if (!extra.empty()) s << ", " << extra;
    return s.str();
  }

 protected:
  struct ModeWatch {
    bool requested = false;
    uint8_t target = 0;
    bool written = false;
    uint64_t write_cycle = 0;
    bool first_read = false;
    bool quiesce_seen = false;
    bool walk_seen = false;
    uint64_t walk_first = 0;
    uint64_t walk_last = 0;
    bool completed = false;
    uint64_t completed_cycle = 0;
  };

  virtual void Step() = 0;
  virtual void OnReset(uint64_t, PortsIn&) {}
  virtual void OnDrive(PortsIn&) {}
  virtual void OnTransfer(const FetchOut&) {}
  virtual void OnCycle(const PortsIn&, const PortsOut&) {}
  virtual void OnWalkSeen() {}
  virtual void OnModeDone() {}
  virtual std::string Details() const { return {}; }

  [[noreturn]] void Fail(const std::string& message) const { chj::Fail(now_, message); }
  void Check(bool ok, const std::string& message) const {
    if (!ok) Fail(message);
  }

  // Start a mode change with a CTRL write
  void RequestMode(uint8_t mode, uint32_t ctrl = kCtrlReset) {
    mode_ = ModeWatch();
    mode_.requested = true;
    mode_.target = mode;
    apb_.Write(kRegCtrl, CtrlMode(ctrl, mode), [this](uint32_t, bool error, uint64_t cycle) {
      Check(!error, "CTRL write starting a mode change returned PSLVERR");
      mode_.written = true;
      mode_.write_cycle = cycle;
    });
  }

  // Read STATUS back to back until the change has completed
  void PollStatus() {
    if (!mode_.requested || mode_.completed || !apb_.idle()) return;
    apb_.Read(kRegStatus, [this](uint32_t data, bool error, uint64_t cycle) {
      Check(!error, "STATUS read returned PSLVERR");
      if (!mode_.written) return;
      const uint8_t mode = static_cast<uint8_t>(GetField(data, CHJ_BPU_STATUS_MODE_MASK, CHJ_BPU_STATUS_MODE_SHIFT));
      const bool quiesce = (data & CHJ_BPU_STATUS_QUIESCE_MASK) != 0;
      const bool walk = (data & CHJ_BPU_STATUS_WALK_BUSY_MASK) != 0;
      const bool pending = (data & CHJ_BPU_STATUS_MODE_PENDING_MASK) != 0;
      if (!mode_.first_read) {
        mode_.first_read = true;
        Check(quiesce && pending, "STATUS " + Hex(data) + " in cycle " + std::to_string(cycle) +
                                      " after the CTRL write in cycle " + std::to_string(mode_.write_cycle) +
                                      ": expected quiesce and mode_pending set from the next cycle on");
      }
      if (quiesce) mode_.quiesce_seen = true;
      if (walk) {
        if (!mode_.walk_seen) {
          mode_.walk_seen = true;
          mode_.walk_first = cycle;
          OnWalkSeen();
        }
        mode_.walk_last = cycle;
      }
      if (pending) return;
      Check(mode == mode_.target && !quiesce && !walk,
            "STATUS " + Hex(data) + ": mode change to " + std::to_string(mode_.target) + " ended wrongly");
      mode_.completed = true;
      mode_.completed_cycle = cycle;
      OnModeDone();
    });
  }

  // Fail when a started mode change has not finished within the drain bound and the walk
  void CheckModeBound() const {
    const uint64_t drain_from = std::max(mode_.write_cycle, kWalkCycles);
    if (mode_.written && !mode_.completed && now_ > drain_from + kWalkCycles + kDrainBound) {
      Fail("mode change written in cycle " + std::to_string(mode_.write_cycle) + " has not completed after " +
           std::to_string(now_ - mode_.write_cycle) + " cycles (walk " +
           (mode_.walk_seen ? "seen" : "never seen") + ")");
    }
  }

  // Read a list of registers and hand the values over together
  void ReadRegisters(const std::vector<uint16_t>& addresses, std::function<void(const std::vector<uint32_t>&)> done) {
    auto values = std::make_shared<std::vector<uint32_t>>();
    for (size_t i = 0; i < addresses.size(); ++i) {
      const bool last = i + 1 == addresses.size();
      const uint16_t addr = addresses[i];
      apb_.Read(addr, [this, values, last, done, addr](uint32_t data, bool error, uint64_t) {
        Check(!error, "read of register " + Hex(addr) + " returned PSLVERR");
        values->push_back(data);
        if (last) done(*values);
      });
    }
  }

  void Next(int step) { step_ = step; }

  std::string name_;
  uint64_t seed_;
  const BpuModel& model_;
  std::mt19937_64 rng_;
  Core core_;
  Apb apb_;
  ModeWatch mode_;
  uint64_t now_ = 0;
  int step_ = 0;
  bool finished_ = false;
};

namespace {

using Scenario = DirectedStimulus::Scenario;

// Design review row 15: the last block before a mode change ends in a straddling instruction
class StraddleScenario : public Scenario {
 public:
  StraddleScenario(uint64_t seed, const BpuModel& model) : Scenario("straddle_mode_change", seed, model) {
    window_ = 0x40000 + rng_() % 0x400;
    core_.thread(0).program.parity = 1;
    core_.retire_latency = 12 + rng_() % 8;
    request_at_ = kWalkCycles + 120 + rng_() % 64;
  }

 protected:
  void Step() override {
    if (now_ == 0) core_.Start(0, Pc(window_, 1), kUser, kAsidA);
    // Request the change with blocks still waiting to retire
    if (step_ == 0 && now_ >= request_at_ && core_.thread(0).blocks.size() >= 3) {
      RequestMode(kModeShared);
      head_at_request_ = core_.thread(0).head;
      Next(1);
    }
    PollStatus();
    CheckModeBound();
    if (step_ == 2 && after_checked_ && core_.thread(0).retired_blocks >= retired_at_done_ + 40) finished_ = true;
  }

  void OnTransfer(const FetchOut& f) override {
    ++blocks_checked_;

    // Length rule: a fall-through block reaches the first halfword past its window
    if (f.end_type == kBrNone && PcSlot(f.pc) + f.len != 17) {
      Fail("fall-through block " + Describe(f) + " has length " + std::to_string(f.len) + ", expected " +
           std::to_string(17 - PcSlot(f.pc)) + " so that it includes the halfword past the window");
    }
    if (step_ <= 1) {
      Check(!mode_.walk_seen, "block " + Describe(f) + " transferred after the walk started");
      last_ = f;
      have_last_ = true;
    } else if (step_ == 2 && !after_checked_) {
      Check(f.fsn == static_cast<uint16_t>(last_.fsn + 1) && f.pc == last_.next_pc,
            "first block after the mode change " + Describe(f) + " does not follow the last block " + Describe(last_));
      after_checked_ = true;
    }
  }

  void OnWalkSeen() override {
    const Core::Thread& t = core_.thread(0);
    Check(have_last_ && AtOrAfter(head_at_request_, last_.fsn),
          "the last block before the walk had retired before the CTRL write, so the change did not wait for it");
    Check(last_.end_type == kBrNone && last_.end_slot == 15 && !last_.taken,
          "the last block before the walk " + Describe(last_) + " does not run to the window end");
    Check(t.head == static_cast<uint16_t>(last_.fsn + 1),
          "the walk started with thread 0 head at FSN " + std::to_string(t.head) + ", before the last block " +
              std::to_string(last_.fsn) + " retired");
    Check(t.straddle_seen && t.last_straddle_fsn == last_.fsn && t.straddles_late == 0,
          "the 4-byte instruction in the last halfword of block " + std::to_string(last_.fsn) +
              " was not completed from that block's own request");
  }

  void OnModeDone() override {
    Check(mode_.walk_seen && mode_.quiesce_seen, "mode change completed without a quiesce and a walk seen in STATUS");
    retired_at_done_ = core_.thread(0).retired_blocks;
    Next(2);
  }

  std::string Details() const override {
    std::ostringstream s;
    s << "blocks checked " << blocks_checked_ << ", straddles completed in their own request "
      << core_.thread(0).straddles_in_request;
    if (have_last_) s << ", last block before the change " << Describe(last_);
    if (mode_.completed) s << ", change " << mode_.write_cycle << " to " << mode_.completed_cycle;
    return s.str();
  }

 private:
  uint64_t window_ = 0;
  uint64_t request_at_ = 0;
  uint16_t head_at_request_ = 0;
  FetchOut last_;
  bool have_last_ = false;
  bool after_checked_ = false;
  uint64_t retired_at_done_ = 0;
  uint64_t blocks_checked_ = 0;
};

// Design review row 16: tenant B's prediction of tenant A's trained branch
class BimodalScenario : public Scenario {
 public:
  BimodalScenario(uint64_t seed, const BpuModel& model) : Scenario("bimodal_tenant", seed, model) {
    window_ = 0x52340 + (rng_() % 0x80) * 2;
    const Context a{0, kUser, 0};
    const uint16_t idx0 = BimIndex(Pc(window_, 0), a, kModeShared);
    const uint16_t idx2 = BimIndex(Pc(window_, 2), a, kModeShared);
    loop_ = window_ + 0x155;
    for (;; ++loop_) {
      const uint16_t loop_idx = BimIndex(Pc(loop_, 0), a, kModeShared);
      const uint16_t exit_idx = BimIndex(Pc(window_ + 1, 0), a, kModeShared);
      const bool sets_apart = (loop_ & 0x3FF) != (window_ & 0x3FF) && (loop_ & 0x3FF) != ((window_ + 1) & 0x3FF);
      if (sets_apart && loop_idx != idx0 && loop_idx != idx2 && exit_idx != idx0 && exit_idx != idx2) break;
    }
    // Place a prologue whose taken conditional leads to the window, in a set and row of its own
    prologue_ = loop_ + 0x233;
    for (;; ++prologue_) {
      const uint16_t prologue_idx = BimIndex(Pc(prologue_, 0), a, kModeShared);
      const uint16_t loop_idx = BimIndex(Pc(loop_, 0), a, kModeShared);
      const bool sets_apart = (prologue_ & 0x3FF) != (window_ & 0x3FF) &&
                              (prologue_ & 0x3FF) != ((window_ + 1) & 0x3FF) && (prologue_ & 0x3FF) != (loop_ & 0x3FF);
      if (sets_apart && prologue_idx != idx0 && prologue_idx != idx2 && prologue_idx != loop_idx) break;
    }
    Program& p = core_.thread(0).program;
    p.Add(Pc(window_, 4), kBrCond, Pc(loop_, 0), true);
    p.Add(Pc(window_ + 1, 0), kBrJal, Pc(loop_, 0));
    p.Add(Pc(loop_, 0), kBrJal, Pc(loop_, 0));
    p.Add(Pc(prologue_, 2), kBrCond, Pc(window_, 0), true);
    core_.retire_latency = 8 + rng_() % 6;
  }

 protected:
  struct Phase {
    const char* name;
    uint16_t asid;
    uint8_t start_slot;
    bool outcome;
    bool expect_taken;
    bool via_prologue;
  };

  static const std::array<Phase, 8>& Phases() {
    static const std::array<Phase, 8> phases{{
        {"A allocates the branch", kAsidA, 0, true, false, false},
        {"A trains the counter down", kAsidA, 0, false, true, false},
        {"A trains to strongly not-taken", kAsidA, 0, false, false, false},
        {"A predicts not-taken", kAsidA, 0, false, false, false},
        {"B allocates its own entry from slot 2", kAsidB, 2, true, false, false},
        {"B predicts A's PC with the reset counter", kAsidB, 0, true, true, false},
        {"B follows its own row", kAsidB, 0, true, true, false},
        {"A reads B's row as the reset value", kAsidA, 0, false, true, true},
    }};
    return phases;
  }

  void Step() override {
    if (now_ == 0) core_.Start(0, Pc(loop_, 0), kUser, kAsidA);
    if (now_ == 1) RequestMode(kModeShared);
    PollStatus();
    CheckModeBound();
    if (!mode_.completed) return;
    switch (state_) {
      case State::kIdle:
        if (now_ >= mode_.completed_cycle + 300) Begin(0);
        break;
      case State::kFirst:
        Check(now_ < phase_start_ + 200, "no block transferred after the start of phase '" +
                                             std::string(Phases()[phase_].name) + "'");
        break;
      case State::kRetire: {
        const uint16_t head = core_.thread(0).head;
        if (After(fsn_, head)) {
          settle_until_ = now_ + 30;
          state_ = State::kSettle;
        }
        Check(now_ < phase_start_ + 400, "block " + std::to_string(fsn_) + " of phase '" +
                                             std::string(Phases()[phase_].name) + "' never retired");
        break;
      }
      case State::kSettle:
        if (now_ < settle_until_) break;
        CheckModel(phase_);
        if (phase_ + 1 < static_cast<int>(Phases().size())) {
          Begin(phase_ + 1);
        } else {
          finished_ = true;
        }
        break;
    }
  }

  void OnTransfer(const FetchOut& f) override {
    if (state_ != State::kFirst) return;
    const Phase& phase = Phases()[phase_];
    const uint64_t pc = Pc(window_, phase.start_slot);
    if (phase.via_prologue && f.pc != pc) return;
    const FetchOut expected =
        phase.expect_taken ? Request(0, f.fsn, pc, 4, kBrCond, true, Pc(loop_, 0))
                           : Request(0, f.fsn, pc, 15, kBrNone, false, Pc(window_ + 1, 0));
    Check(SamePayload(f, expected), "phase '" + std::string(phase.name) + "': expected " + Describe(expected) +
                                        ", seen " + Describe(f));
    fsn_ = f.fsn;
    state_ = State::kRetire;
  }

  std::string Details() const override {
    return "phases done " + std::to_string(phase_ + (finished_ ? 1 : 0)) + "/" + std::to_string(Phases().size());
  }

 private:
  enum class State { kIdle, kFirst, kRetire, kSettle };

  void Begin(int phase) {
    phase_ = phase;
    const Phase& p = Phases()[phase];
    core_.thread(0).program.branches[Pc(window_, 4)].taken = p.outcome;

    // Reach the window behind a taken conditional when the phase must miss A's tagged entry
    // A start clears the histories, so A's TAGE entry, allocated at the empty history of an earlier
    // phase, would otherwise hit and hide the bimodal row.
    core_.Start(0, p.via_prologue ? Pc(prologue_, 0) : Pc(window_, p.start_slot), kUser, p.asid);
    phase_start_ = now_;
    state_ = State::kFirst;
    Next(phase + 1);
  }

  // The reference model's row agrees with the counter rules (second check beside the ports)
  void CheckModel(int phase) const {
    const Context a{0, kUser, 0};
    const Context b{0, kUser, 1};
    const uint16_t idx = BimIndex(Pc(window_, 0), a, kModeShared);
    const BimRow& row = model_.bim_row(idx);
    auto text = [&row]() {
      return "valid " + std::to_string(row.valid) + " ctx " + Hex(row.ctx.Packed()) + " counters " +
             std::to_string(row.ctr[0]) + "," + std::to_string(row.ctr[1]);
    };
    if (phase == 3 || phase == 4) {
      Check(row.valid && row.ctx == a && row.ctr[0] == 0, "model row " + std::to_string(idx) + " after tenant A: " +
                                                             text() + ", expected A's context with counter 0");
    }
    if (phase == 5 || phase == 6) {
      Check(row.valid && row.ctx == b && row.ctr[0] == 3, "model row " + std::to_string(idx) + " after tenant B: " +
                                                             text() + ", expected B's context with counter 3");
    }
  }

  uint64_t window_ = 0;
  uint64_t loop_ = 0;
  uint64_t prologue_ = 0;
  State state_ = State::kIdle;
  int phase_ = 0;
  uint64_t phase_start_ = 0;
  uint64_t settle_until_ = 0;
  uint16_t fsn_ = 0;
};

// Design review row 18: a replay keeps the tail and sends the stored blocks again
class ReplayScenario : public Scenario {
 public:
  ReplayScenario(uint64_t seed, const BpuModel& model) : Scenario("replay_keeps_tail", seed, model) {
    window_ = 0x61000 + (rng_() % 0x100) * 4;
    target_ = window_ + 0x2A0;
    core_.thread(0).program.Add(Pc(window_ + 1, kJumpSlot), kBrJal, Pc(target_, 0));
    core_.retire_latency = 6;
    core_.thread(0).hold_retire = true;
  }

 protected:
  static constexpr uint8_t kJumpSlot = 6;
  static constexpr uint8_t kReplaySlot = 2;
  static constexpr uint16_t kReplayFsn = 1;
  static constexpr uint16_t kShare = 64;

  void Step() override {
    const Core::Thread& t = core_.thread(0);
    if (now_ == 0) core_.Start(0, Pc(window_, 4), kUser, kAsidA);
    switch (step_) {
      case 0:
        // Fill the whole share behind a core that retires nothing
        if (now_ > kWalkCycles + 200 && now_ > t.last_transfer_cycle + 40 && !t.redirect_pending) {
          Check(t.blocks.size() == kShare, "thread 0 holds " + std::to_string(t.blocks.size()) +
                                               " transferred blocks, expected the full share of 64");
          Check(t.mispredicts == 1, "expected one mispredict (the jump in block 1), seen " + std::to_string(t.mispredicts));
          stored_ = t.blocks;
          tail_ = static_cast<uint16_t>(t.head + kShare);
          ReadCounters([this](const std::vector<uint32_t>& v) {
            before_ = v;
            Next(2);
          });
          Next(1);
        }
        break;
      case 2:
        // Replay at (1, 2) with blocks 2 to 63 in flight behind it
        Check(stored_.count(kReplayFsn) && stored_.count(static_cast<uint16_t>(kReplayFsn + 2)),
              "no younger blocks in flight at the replay");
        core_.Replay(0, kReplayFsn, kReplaySlot);
        replay_cycle_ = now_;
        next_resend_ = kReplayFsn;
        Next(3);
        break;
      case 3:
        Check(now_ < replay_cycle_ + 400, "only " + std::to_string(resends_) + " of " + std::to_string(kShare - 1) +
                                              " blocks were sent again after the replay");
        if (resends_ == kShare - kReplayFsn && now_ > t.last_transfer_cycle + 20) {
          ReadCounters([this](const std::vector<uint32_t>& v) {
            Check(v[0] == before_[0] && v[1] == before_[1],
                  "counters blocks " + std::to_string(before_[0]) + " -> " + std::to_string(v[0]) + ", pred_slots " +
                      std::to_string(before_[1]) + " -> " + std::to_string(v[1]) +
                      ": a block was predicted again after the replay");
            Check(v[2] == before_[2] + 1, "redir_replay " + std::to_string(before_[2]) + " -> " + std::to_string(v[2]) +
                                               ", expected one accepted replay");
            core_.thread(0).hold_retire = false;
            Next(5);
          });
          Next(4);
        }
        break;
      case 5:
        if (new_seen_ && t.retired_blocks >= kShare + 40) {
          ReadRegisters({kRegErr, CounterOffset(0, kCntErrors)}, [this](const std::vector<uint32_t>& v) {
            Check((v[0] & kErrInputs) == 0 && v[1] == 0, "ERR " + Hex(v[0]) + ", errors " + std::to_string(v[1]) +
                                                             ": blocks predicted before the replay did not retire cleanly");
            finished_ = true;
          });
          Next(6);
        }
        break;
      default:
        break;
    }
  }

  void OnTransfer(const FetchOut& f) override {
    if (step_ == 3 || step_ == 4) {
      // Same FSN and payload as the first transfer, block 1 from the replay slot with its truncated end
      Check(f.fsn == next_resend_, "after the replay FSN " + std::to_string(f.fsn) + " came where FSN " +
                                       std::to_string(next_resend_) + " was due");
      FetchOut expected = stored_.at(f.fsn);
      if (f.fsn == kReplayFsn) {
        expected = Request(0, f.fsn, Pc(PcWindow(expected.pc), kReplaySlot), kJumpSlot, kBrJal, true, Pc(target_, 0));
      }
      Check(SamePayload(f, expected), "block sent again after the replay " + Describe(f) + ", expected " +
                                          Describe(expected));
      ++resends_;
      ++next_resend_;
      return;
    }
    if (step_ >= 5 && !new_seen_) {
      const FetchOut& last = stored_.at(static_cast<uint16_t>(tail_ - 1));
      Check(f.fsn == tail_ && f.pc == last.next_pc, "first new block " + Describe(f) + " does not take FSN " +
                                                        std::to_string(tail_) + " after " + Describe(last));
      new_seen_ = true;
    }
  }

  std::string Details() const override {
    return "blocks sent again " + std::to_string(resends_) + "/" + std::to_string(kShare - kReplayFsn) +
           (new_seen_ ? ", new block after the tail seen" : "");
  }

 private:
  void ReadCounters(std::function<void(const std::vector<uint32_t>&)> done) {
    ReadRegisters({CounterOffset(0, kCntBlocks), CounterOffset(0, kCntPredSlots), CounterOffset(0, kCntRedirReplay)},
                  std::move(done));
  }

  uint64_t window_ = 0;
  uint64_t target_ = 0;
  std::map<uint16_t, FetchOut> stored_;
  std::vector<uint32_t> before_;
  uint16_t tail_ = 0;
  uint64_t replay_cycle_ = 0;
  uint16_t next_resend_ = 0;
  int resends_ = 0;
  bool new_seen_ = false;
};

// Design review row 9: records of blocks from before a mode-change walk train nothing after it
class EpochScenario : public Scenario {
 public:
  EpochScenario(uint64_t seed, const BpuModel& model) : Scenario("epoch_drop", seed, model) {
    window_ = 0x73000 + (rng_() % 0x100) * 2;
    loop_ = window_ + 0x1C3;
    Program& p = core_.thread(0).program;
    p.Add(Pc(window_, 4), kBrJal, Pc(loop_, 0));
    p.Add(Pc(loop_, 0), kBrJal, Pc(loop_, 0));
    core_.retire_latency = 8;
  }

 protected:
  static constexpr int kStaleRecords = 2;

  void Step() override {
    Core::Thread& t = core_.thread(0);
    if (now_ == 0) core_.Start(0, Pc(window_, 0), kUser, kAsidA);
    PollStatus();
    CheckModeBound();
    switch (step_) {
      case 0:
        // Positive control: the retired jump was allocated and is predicted
        if (now_ == kWalkCycles + 300) {
          core_.Start(0, Pc(window_, 0), kUser, kAsidA);
          t.hold_retire = true;
          Next(1);
        }
        break;
      case 2:
        if (mode_.written && now_ >= mode_.write_cycle + 60) {
          for (const Record& r : t.records) {
            if (r.rec.fsn == stale_fsn_) stale_.push_back(r.rec);
          }
          Check(!stale_.empty() && stale_.back().block_end, "the held block has no block-end record to present later");

          // Interrupt in the quiesce: squash every held block so that the queue drains
          core_.Start(0, Pc(loop_, 0), kUser, kAsidA);
          t.hold_retire = false;
          Next(3);
        }
        break;
      case 4:
        if (After(stale_fsn_, t.head) && now_ >= mode_.completed_cycle + 20 && now_ >= stale_next_) {
          Check(model_.epoch(0) == static_cast<uint8_t>(epoch_before_ + 1),
                "model epoch of thread 0 went from " + std::to_string(epoch_before_) + " to " +
                    std::to_string(model_.epoch(0)) + " over one mode-change walk");
          // The record goes out in this cycle and acts in the next
          core_.ExtraRecord(stale_.back());
          stale_cycle_ = now_ + 1;
          stale_checked_ = false;
          ++stale_sent_;
          stale_next_ = now_ + 100;
          if (stale_sent_ == kStaleRecords) Next(5);
        }
        break;
      case 5:
        if (stale_checked_ && now_ >= stale_next_) {
          CheckModelBtb();
          final_start_ = true;
          core_.Start(0, Pc(window_, 0), kUser, kAsidA);
          Next(6);
        }
        break;
      case 7:
        ReadRegisters({kRegErr, CounterOffset(0, kCntErrors)}, [this](const std::vector<uint32_t>& v) {
          Check((v[0] & kErrRetireRange) != 0 && v[1] == kStaleRecords,
                "ERR " + Hex(v[0]) + ", errors " + std::to_string(v[1]) + ": expected retire_range and " +
                    std::to_string(kStaleRecords) + " dropped stale records");
          finished_ = true;
        });
        Next(8);
        break;
      default:
        break;
    }
  }

  void OnTransfer(const FetchOut& f) override {
    if (step_ == 1) {
      const FetchOut expected = Request(0, f.fsn, Pc(window_, 0), 4, kBrJal, true, Pc(loop_, 0));
      Check(SamePayload(f, expected), "positive control: the allocated jump is not predicted, expected " +
                                          Describe(expected) + ", seen " + Describe(f));
      stale_fsn_ = f.fsn;
      epoch_before_ = model_.epoch(0);
      RequestMode(kModeShared);
      Next(2);
    } else if (step_ == 6) {
      const FetchOut expected = Request(0, f.fsn, Pc(window_, 0), 15, kBrNone, false, Pc(window_ + 1, 0));
      Check(SamePayload(f, expected), "after the walk the stale jump record trained the BTB: expected " +
                                          Describe(expected) + ", seen " + Describe(f));
      Next(7);
    }
  }

  void OnCycle(const PortsIn&, const PortsOut&) override {
    for (const Event& e : model_.events()) {
      if (e.kind == EventKind::kWalkStarted) walk_started_ = true;
      if (e.kind == EventKind::kTrainingDropped && e.reason == DropReason::kEpoch) ++epoch_drops_;
      const bool window_set = e.btb_set == BtbSet(Pc(window_, 0), 0, kModeShared) && e.way_mask != 0;
      if (e.kind == EventKind::kTrainingWrite && window_set && walk_started_ && !final_start_) {
        Fail("model wrote BTB set " + Hex(e.btb_set) + " of the stale block's window after the walk");
      }
      if (stale_sent_ > 0 && !stale_checked_ && now_ == stale_cycle_ && e.kind == EventKind::kRetireDropped &&
          e.fsn == stale_fsn_) {
        Check(e.reason == DropReason::kRange, "model dropped the stale record for another reason than its range");
        stale_checked_ = true;
      }
    }
    if (stale_sent_ > 0 && now_ == stale_cycle_ && !stale_checked_) {
      Fail("model accepted the stale record of FSN " + std::to_string(stale_fsn_) + " presented after the walk");
    }
    if (step_ == 3 && mode_.completed) Next(4);
  }

  void OnModeDone() override {
    Check(mode_.walk_seen, "mode change completed without a walk seen in STATUS");
  }

  std::string Details() const override {
    return "stale records " + std::to_string(stale_sent_) + "/" + std::to_string(kStaleRecords) +
           ", epoch drops in the model " + std::to_string(epoch_drops_);
  }

 private:
  void CheckModelBtb() const {
    const uint16_t set = BtbSet(Pc(window_, 0), 0, kModeShared);
    for (int way = 0; way < kBtbWays; ++way) {
      const BtbEntry& e = model_.btb_entry(set, way);
      Check(!(e.valid && e.tag == BtbTag(Pc(window_, 0)) && e.slot == 4),
            "model BTB set " + Hex(set) + " way " + std::to_string(way) + " holds the stale jump after the walk");
    }
  }

  uint64_t window_ = 0;
  uint64_t loop_ = 0;
  uint16_t stale_fsn_ = 0;
  uint8_t epoch_before_ = 0;
  std::vector<RetireIn> stale_;
  int stale_sent_ = 0;
  uint64_t stale_cycle_ = 0;
  uint64_t stale_next_ = 0;
  bool stale_checked_ = false;
  bool walk_started_ = false;
  bool final_start_ = false;
  int epoch_drops_ = 0;
};

// Design review row 7: a start redirect with the head block's block-end record in the same cycle
class StartBlockEndScenario : public Scenario {
 public:
  StartBlockEndScenario(uint64_t seed, const BpuModel& model) : Scenario("start_same_cycle_block_end", seed, model) {
    region_ = 0x84000 + (rng_() % 0x40) * 0x10;
    const uint64_t region = region_;
    const uint64_t far = Pc(region_ + 0x3000, 0);
    core_.thread(0).program.rule = [region, far](uint64_t pc, Branch& branch) {
      const uint64_t window = PcWindow(pc);
      const unsigned slot = PcSlot(pc);
      if (window < region || window >= region + 0x1000) return false;
      if (slot != 14 && !(slot == 6 && window % 3 == 0)) return false;
      branch.type = kBrCond;
      branch.target = far;
      branch.taken = false;
      return true;
    };
    core_.retire_latency = 10;
  }

 protected:
  static constexpr int kRounds = 3;

  void Step() override {
    if (now_ == 0) core_.Start(0, Pc(region_, 0), kUser, kAsidA);
    switch (step_) {
      case 0:
        if (now_ >= kWalkCycles + 150 && now_ >= next_round_) {
          start_pc_ = Pc(region_ + 0x100 * (round_ + 1) + rng_() % 0x40, 0);
          core_.Start(0, start_pc_, kUser, kAsidA, round_ + 1);
          request_cycle_ = now_;
          Next(1);
        }
        break;
      case 1: {
        const Core::StartRequest& s = core_.start(0);
        if (s.sent) {
          const uint16_t ends = round_ == 2 ? 2 : 1;
          expected_fsn_ = static_cast<uint16_t>(s.head_before + ends);
          Check(s.next_fsn == expected_fsn_, "core bookkeeping: next FSN " + std::to_string(s.next_fsn));
          Next(2);
        }
        Check(now_ < request_cycle_ + 400, "no head block with the record pattern of round " +
                                               std::to_string(round_ + 1) + " came up");
        break;
      }
      case 3:
        if (now_ >= next_round_) {
          core_.thread(0).hold_retire = true;
          settle_until_ = now_ + 12;
          Next(4);
        }
        break;
      case 4:
        if (now_ >= settle_until_) {
          ReadRegisters({CounterOffset(0, kCntRetiredCond), CounterOffset(0, kCntErrors),
                         CounterOffset(0, kCntRedirStart), kRegErr},
                        [this](const std::vector<uint32_t>& v) {
                          const Core::Thread& t = core_.thread(0);
                          Check(v[0] == t.cond_records, "retired_cond " + std::to_string(v[0]) + ", expected " +
                                                            std::to_string(t.cond_records) + " conditional records sent");
                          Check(v[1] == 0 && v[3] == 0, "errors " + std::to_string(v[1]) + ", ERR " + Hex(v[3]) +
                                                            ": a record sent with a start was dropped");
                          Check(v[2] == kRounds + 1, "redir_start " + std::to_string(v[2]) + ", expected " +
                                                         std::to_string(kRounds + 1));
                          finished_ = true;
                        });
          Next(5);
        }
        break;
      default:
        break;
    }
  }

  void OnTransfer(const FetchOut& f) override {
    if (step_ != 2) return;
    Check(f.fsn == expected_fsn_ && f.pc == start_pc_,
          "round " + std::to_string(round_ + 1) + ": first block after the start " + Describe(f) + ", expected FSN " +
              std::to_string(expected_fsn_) + " at " + Hex(start_pc_));
    ++round_;
    next_round_ = now_ + 80;
    Next(round_ == kRounds ? 3 : 0);
  }

  std::string Details() const override {
    return "rounds " + std::to_string(round_) + "/" + std::to_string(kRounds) + ", conditional records " +
           std::to_string(core_.thread(0).cond_records);
  }

 private:
  uint64_t region_ = 0;
  uint64_t start_pc_ = 0;
  int round_ = 0;
  uint64_t next_round_ = 0;
  uint64_t request_cycle_ = 0;
  uint64_t settle_until_ = 0;
  uint16_t expected_fsn_ = 0;
};

// Design review row 3: both threads redirect while both lanes retire, at full prediction rate
class TwoThreadScenario : public Scenario {
 public:
  TwoThreadScenario(uint64_t seed, const BpuModel& model) : Scenario("two_thread_redirect_retire", seed, model) {
    loop_[0] = 0x91000 + (rng_() % 0x40) * 2;
    loop_[1] = loop_[0] + 0x2D1;
    for (int tid = 0; tid < kThreads; ++tid) {
      core_.thread(tid).program.Add(Pc(loop_[tid], kJumpSlot), kBrJal, Pc(loop_[tid], 0));
    }
    core_.retire_latency = 8;
  }

 protected:
  static constexpr uint8_t kJumpSlot = 6;
  static constexpr uint64_t kWindow = 256;
  static constexpr uint64_t kRedirectLoss = 4;  // s2, s1 and s0 squashed, then one recovering cycle
  static constexpr int kCounterCount = 8;
  static constexpr std::array<uint8_t, kCounterCount> kCounters{{kCntBlocks, kCntL0Hits, kCntOverrides, kCntWriteStolen,
                                                                 kCntErrors, kCntUpdatesDropped, kCntRedirPredecode,
                                                                 kCntRedirExecute}};

  struct Measurement {
    uint64_t from = 0;
    uint64_t to = 0;
    std::array<std::array<uint32_t, kCounterCount>, kThreads> value{};
    uint32_t err = 0;
  };

  void Step() override {
    if (now_ == 0) core_.Start(0, Pc(loop_[0], 0), kUser, kAsidA);
    if (now_ == 1) RequestMode(kModeShared);
    PollStatus();
    CheckModeBound();
    if (!mode_.completed) return;
    if (!thread1_started_) {
      core_.Start(1, Pc(loop_[1], 0), kUser, kAsidB);
      thread1_started_ = true;
      warm_until_ = now_ + 1500;
    }
    if (now_ < warm_until_) return;
    StepMeasure();
    if (measuring_ && window_ == 1 && !injected_) TryInject();
  }

  std::string Details() const override {
    std::ostringstream s;
    s << "windows " << results_.size() << "/3";
    if (injected_) s << ", injection in cycle " << inject_cycle_;
    for (const Measurement& m : results_) {
      s << ", [" << m.from << ".." << m.to << "] blocks " << m.value[0][0] + m.value[1][0] << " writes "
        << m.value[0][3] + m.value[1][3];
    }
    return s.str();
  }

 private:
  // Clear, count for kWindow cycles, freeze, read, then judge the window
  void StepMeasure() {
    switch (measure_state_) {
      case 0:
        if (!apb_.idle()) break;
        measuring_ = true;
        current_ = Measurement();
        apb_.Write(kRegErr, kErrAll);
        apb_.Write(kRegCntCtrl, kCntClear, [this](uint32_t, bool error, uint64_t cycle) {
          Check(!error, "CNT_CTRL clear returned PSLVERR");
          current_.from = cycle;
          measure_state_ = 2;
        });
        measure_state_ = 1;
        break;
      case 2:
        if (now_ + 1 == current_.from + kWindow) {
          Check(apb_.idle(), "APB busy at the end of the counting window");
          apb_.Write(kRegCntCtrl, kCntFreeze, [this](uint32_t, bool error, uint64_t cycle) {
            Check(!error, "CNT_CTRL freeze returned PSLVERR");
            current_.to = cycle;
            std::vector<uint16_t> addresses;
            for (int tid = 0; tid < kThreads; ++tid) {
              for (uint8_t counter : kCounters) addresses.push_back(CounterOffset(tid, counter));
            }
            addresses.push_back(kRegErr);
            ReadRegisters(addresses, [this](const std::vector<uint32_t>& v) {
              for (int tid = 0; tid < kThreads; ++tid) {
                for (int i = 0; i < kCounterCount; ++i) current_.value[tid][i] = v[tid * kCounterCount + i];
              }
              current_.err = v.back();
              Judge(current_);
            });
          });
          measure_state_ = 3;
        }
        break;
      default:
        break;
    }
  }

  void Judge(const Measurement& m) {
    results_.push_back(m);
    const uint64_t length = m.to - m.from;
    const uint64_t blocks = m.value[0][0] + m.value[1][0];
    const uint64_t writes = m.value[0][3] + m.value[1][3];
    std::ostringstream where;
    where << "window " << window_ << " (cycles " << m.from + 1 << " to " << m.to << ", " << length
          << " cycles): blocks " << m.value[0][0] << "+" << m.value[1][0] << ", L0 hits " << m.value[0][1] << "+"
          << m.value[1][1] << ", overrides " << m.value[0][2] << "+" << m.value[1][2] << ", write slots " << writes
          << ", errors " << m.value[0][4] << "+" << m.value[1][4] << ", updates dropped " << m.value[0][5] << "+"
          << m.value[1][5] << ", ERR " << Hex(m.err);
    const uint64_t loss = window_ == 1 ? kRedirectLoss : 0;
    Check(blocks + writes + loss + 1 >= length, where.str() + ": fewer than one block per cycle");
    for (int tid = 0; tid < kThreads; ++tid) {
      Check(m.value[tid][1] == m.value[tid][0] && m.value[tid][2] == 0,
            where.str() + ": a block of thread " + std::to_string(tid) + " missed the L0 or was overridden");
    }
    if (window_ >= 1) {
      Check(m.value[0][4] == 0 && m.value[1][4] == 0 && m.value[0][5] == 0 && m.value[1][5] == 0 && m.err == 0,
            where.str() + ": an input or an update was dropped");
    }
    if (window_ == 1) {
      Check(injected_, where.str() + ": the two redirects were never sent");
      auto sent = [&](int tid, bool execute) {
        uint32_t count = 0;
        // A redirect is counted in the cycle after the one that presents it, when it acts
        for (const SentRedirect& r : core_.redirects()) {
          if (r.tid == tid && r.execute == execute && r.kind == kRedirMispredict && r.cycle + 1 > m.from &&
              r.cycle + 1 <= m.to) {
            ++count;
          }
        }
        return count;
      };
      for (int tid = 0; tid < kThreads; ++tid) {
        Check(m.value[tid][6] == sent(tid, false) && m.value[tid][7] == sent(tid, true),
              where.str() + ": thread " + std::to_string(tid) + " redir_predecode " + std::to_string(m.value[tid][6]) +
                  ", redir_execute " + std::to_string(m.value[tid][7]) + ", expected " + std::to_string(sent(tid, false)) +
                  " and " + std::to_string(sent(tid, true)));
      }
    }
    ++window_;
    measure_state_ = 0;
    measuring_ = false;
    if (window_ == 3) finished_ = true;
  }

  // Two block-end records in the lanes and a mispredict of each thread, all in one cycle
  void TryInject() {
    if (current_.from == 0 || now_ <= current_.from + 8) return;
    Check(now_ + 40 < current_.from + kWindow, "no cycle with both threads ready for the injection");

    // Hold both retire streams a few cycles so that both heads have a block end waiting
    core_.thread(0).hold_retire = true;
    core_.thread(1).hold_retire = true;
    Core::Injection injection;
    for (int tid = 0; tid < kThreads; ++tid) {
      const Core::Thread& t = core_.thread(tid);
      if (t.records.empty() || t.head_partly_retired || t.wrong_path || t.redirect_pending) return;
      const Record& front = t.records.front();
      if (front.ready > now_ || !front.rec.block_end || front.rec.fsn != t.head) return;
      const uint16_t young = static_cast<uint16_t>(t.expect_fsn - 1);
      const auto block = t.blocks.find(young);
      if (!After(t.head, young) || block == t.blocks.end() || block->second.end_slot != kJumpSlot) return;
      RedirectIn r;
      r.valid = true;
      r.kind = kRedirMispredict;
      r.tid = static_cast<uint8_t>(tid);
      r.fsn = young;
      r.slot = kJumpSlot;
      r.type = kBrJal;
      r.taken = true;
      r.pc = Pc(loop_[tid], 0);
      r.priv = t.priv;
      r.asid = t.asid;
      injection.lane_tid[tid] = tid;
      (tid == 0 ? injection.pd : injection.ex) = r;
    }
    injection.valid = true;
    core_.Inject(injection);
    core_.thread(0).hold_retire = false;
    core_.thread(1).hold_retire = false;
    injected_ = true;
    inject_cycle_ = now_;
  }

  std::array<uint64_t, kThreads> loop_{};
  bool thread1_started_ = false;
  uint64_t warm_until_ = 0;
  int measure_state_ = 0;
  bool measuring_ = false;
  int window_ = 0;
  Measurement current_;
  std::vector<Measurement> results_;
  bool injected_ = false;
  uint64_t inject_cycle_ = 0;
};

// Design review row 5: a redirect at (f, k) takes k's taken effect in the path history, whatever
// the branch type at k. The expected history is formed here from f's checkpoint and compared with
// the model's history after the repair; the design is compared with the model at the ports.
class PathRepairScenario : public Scenario {
 public:
  PathRepairScenario(uint64_t seed, const BpuModel& model) : Scenario("path_repair", seed, model) {
    base_ = 0xA3000 + (rng_() % 0x100) * 32;
    Program& p = core_.thread(0).program;
    p.rule = [this](uint64_t pc, Branch& b) { return Rule(pc, b); };
    core_.retire_latency = 10;
    core_.redirect_latency = 3 + rng_() % 4;
  }

 protected:
  static constexpr int kTypes = 7;

  void Step() override {
    if (now_ == 0) core_.Start(0, Pc(W(0), 0), kUser, kAsidA);
    bool covered = checked_[kBrIcall] >= 1 && checked_[kBrRet] >= 1;
    for (int type : {int(kBrCond), int(kBrJal), int(kBrJalr)}) covered = covered && checked_[type] >= 2;
    if (covered && core_.thread(0).retired_blocks >= 1500) finished_ = true;
  }

  void OnCycle(const PortsIn& in, const PortsOut&) override {
    // The repair of a redirect accepted in cycle c is applied at the end of c+1
    for (auto it = pending_.begin(); it != pending_.end();) {
      if (it->due != now_) {
        ++it;
        continue;
      }
      const HistCkpt& seen = model_.hist(0).state;
      if (seen.phr != it->expect.phr || seen.ptr != it->expect.ptr) {
        Fail("history after the repair of a redirect at (" + std::to_string(it->fsn) + ", " +
             std::to_string(it->slot) + ") of type " + std::to_string(it->type) + " to " + Hex(it->pc) +
             ": path " + Hex(seen.phr) + " pointer " + std::to_string(seen.ptr) + ", expected path " +
             Hex(it->expect.phr) + " pointer " + std::to_string(it->expect.ptr) + " from the checkpoint path " +
             Hex(it->ckpt_phr));
      }
      ++checked_[it->type];
      it = pending_.erase(it);
    }

    // Redirects presented in the cycle before, which the model accepted in this one
    for (const RedirectIn* r : {&presented_[0], &presented_[1]}) {
      if (!r->valid || (r->tid & 1) != 0 || r->kind != kRedirMispredict) continue;
      const Ftq::Entry& e = model_.ftq_entry(0, r->fsn);
      if (!e.redirected || e.redirect_slot != r->slot) continue;
      Pending check;
      check.due = now_ + 1;
      check.fsn = r->fsn;
      check.slot = r->slot;
      check.type = r->type;
      check.pc = r->pc;
      check.ckpt_phr = e.ckpt.hist.phr;
      check.expect = e.ckpt.hist;
      int bits = 0;
      for (int i = 0; i < e.ckpt.cond_cnt && i < kBranchSlots; ++i) {
        if (e.ckpt.cond_slot[i] < r->slot) ++bits;
      }
      if (r->type == kBrCond) ++bits;
      check.expect.ptr = static_cast<uint16_t>((check.expect.ptr + bits) & (kGhrLength - 1));
      if (r->taken) check.expect.phr = (check.expect.phr << 2) | ((r->slot ^ r->pc) & 3U);
      if (r->taken && r->type < kTypes) pending_.push_back(check);
    }
    presented_ = {in.pd_redirect, in.ex_redirect};
  }

  std::string Details() const override {
    std::ostringstream s;
    s << "repairs checked cond " << checked_[kBrCond] << " jal " << checked_[kBrJal] << " jalr "
      << checked_[kBrJalr] << " call " << checked_[kBrCall] << " icall " << checked_[kBrIcall] << " ret "
      << checked_[kBrRet];
    return s.str();
  }

 private:
  struct Pending {
    uint64_t due = 0;
    uint16_t fsn = 0;
    uint8_t slot = 0;
    uint8_t type = 0;
    uint64_t pc = 0;
    uint64_t ckpt_phr = 0;
    HistCkpt expect;
  };

  uint64_t W(int i) const { return base_ + 3 * static_cast<uint64_t>(i); }

  // A loop through an indirect jump with a period-3 target, a conditional that alternates, a jal,
  // an indirect call and its return
  bool Rule(uint64_t pc, Branch& b) {
    const uint64_t window = PcWindow(pc);
    const unsigned slot = PcSlot(pc);
    if (window == W(0) && slot == 4) {
      b.type = kBrJalr;
      b.target = Pc(jalr_count_++ % 3 == 2 ? W(2) : W(1), 0);
      return true;
    }
    if (window == W(1) && slot == 2) {
      b.type = kBrCond;
      b.taken = (cond_count_++ & 1) != 0;
      b.target = Pc(W(1), 8);
      return true;
    }
    if (window == W(1) && slot == 10) {
      b.type = kBrJal;
      b.target = Pc(W(3), 0);
      return true;
    }
    if (window == W(2) && slot == 6) {
      b.type = kBrIcall;
      b.target = Pc(W(4), 0);
      return true;
    }
    if (window == W(2) && slot == 8) {
      b.type = kBrJal;
      b.target = Pc(W(3), 0);
      return true;
    }
    if (window == W(4) && slot == 2) {
      b.type = kBrRet;
      b.target = Pc(W(2), 8);
      return true;
    }
    if (window == W(3) && slot == 12) {
      b.type = kBrJal;
      b.target = Pc(W(0), 0);
      return true;
    }
    return false;
  }

  uint64_t base_ = 0;
  uint64_t jalr_count_ = 0;
  uint64_t cond_count_ = 0;
  std::vector<Pending> pending_;
  std::array<uint64_t, 8> checked_{};
  std::array<RedirectIn, 2> presented_{};
};

// Scenario as a list of steps, each run every cycle until it reports done
class SequenceScenario : public Scenario {
 public:
  SequenceScenario(std::string name, uint64_t seed, const BpuModel& model) : Scenario(std::move(name), seed, model) {}

 protected:
  using Action = std::function<bool()>;

  struct Item {
    std::string what;
    Action run;
    uint64_t limit;
  };

  void Then(const std::string& what, Action run, uint64_t limit = 40000) { items_.push_back({what, std::move(run), limit}); }

  void Step() override {
    PollStatus();
    if (index_ >= items_.size()) {
      finished_ = true;
      return;
    }
    if (!begun_) {
      begun_ = true;
      begin_ = now_;
    }
    Item& item = items_[index_];
    if (item.run()) {
      ++index_;
      begun_ = false;
      Next(static_cast<int>(index_));
      return;
    }
    if (now_ > begin_ + item.limit) {
      Fail("step " + std::to_string(index_) + " '" + item.what + "' not done after " + std::to_string(item.limit) +
           " cycles");
    }
  }

  void OnTransfer(const FetchOut& f) override {
    for (auto it = watches_.begin(); it != watches_.end(); ++it) {
      if ((*it)(f)) {
        watches_.erase(it);
        break;
      }
    }
  }

  std::string Details() const override {
    return "step " + std::to_string(index_) + "/" + std::to_string(items_.size()) +
           (index_ < items_.size() ? " '" + items_[index_].what + "'" : std::string()) + ", checks " +
           std::to_string(checks_);
  }

  // APB write whose PSLVERR the specification fixes (-1 leaves it to the model comparison)
  Action Write(uint16_t addr, uint32_t data, int expect_err, const std::string& what) {
    auto state = std::make_shared<int>(0);
    return [this, state, addr, data, expect_err, what]() {
      if (*state == 0) {
        *state = 1;
        apb_.Write(addr, data, [this, state, expect_err, what](uint32_t, bool error, uint64_t) {
          Check(expect_err < 0 || static_cast<int>(error) == expect_err,
                what + ": PSLVERR " + std::to_string(error) + ", the specification gives " + std::to_string(expect_err));
          ++checks_;
          *state = 2;
        });
      }
      return *state == 2;
    };
  }

  static uint32_t FlushWord(uint32_t kind, int tid, uint32_t priv, uint32_t asid) {
    return PutField(kind, CHJ_BPU_FLUSH_KIND_MASK, CHJ_BPU_FLUSH_KIND_SHIFT) |
           PutField(static_cast<uint32_t>(tid), CHJ_BPU_FLUSH_THREAD_MASK, CHJ_BPU_FLUSH_THREAD_SHIFT) |
           PutField(priv, CHJ_BPU_FLUSH_PRIV_MASK, CHJ_BPU_FLUSH_PRIV_SHIFT) |
           PutField(asid, CHJ_BPU_FLUSH_ASID_MASK, CHJ_BPU_FLUSH_ASID_SHIFT);
  }

  void Flush(uint32_t kind, int tid, uint32_t priv, uint32_t asid, int expect_err, const std::string& why) {
    const std::string what = "FLUSH kind " + std::to_string(kind) + " thread " + std::to_string(tid) + " priv " +
                             std::to_string(priv) + " asid " + Hex(asid) + " (" + why + ")";
    Then(what, Write(kRegFlush, FlushWord(kind, tid, priv, asid), expect_err, what));
  }

  // STATUS read once with the masked value the specification gives
  void ExpectStatus(uint32_t mask, uint32_t value, const std::string& why) {
    auto state = std::make_shared<int>(0);
    Then("STATUS " + why, [this, state, mask, value, why]() {
      if (*state == 0) {
        *state = 1;
        apb_.Read(kRegStatus, [this, state, mask, value, why](uint32_t data, bool error, uint64_t) {
          Check(!error && (data & mask) == value, "STATUS " + Hex(data) + " (mask " + Hex(mask) + ") " + why +
                                                      ": expected " + Hex(value));
          ++checks_;
          *state = 2;
        });
      }
      return *state == 2;
    });
  }

  // STATUS read until the masked value is reached
  void WaitStatus(uint32_t mask, uint32_t value, const std::string& why, uint64_t limit = 40000) {
    auto state = std::make_shared<int>(0);
    Then("wait for STATUS " + why, [this, state, mask, value]() {
      if (*state == 0) {
        *state = 1;
        apb_.Read(kRegStatus, [state, mask, value](uint32_t data, bool error, uint64_t) {
          *state = (!error && (data & mask) == value) ? 2 : 0;
        });
      }
      return *state == 2;
    }, limit);
  }

  void Wait(uint64_t cycles) {
    Then("wait " + std::to_string(cycles) + " cycles", [this, cycles]() { return now_ >= begin_ + cycles; });
  }

  // Read the first 40 counters of both threads, which the harness compares with the model
  void ReadCounters(const std::string& why) {
    auto state = std::make_shared<int>(0);
    Then("counters " + why, [this, state]() {
      if (*state == 0) {
        *state = 1;
        std::vector<uint16_t> addresses;
        for (int t = 0; t < kThreads; ++t) {
          for (int i = 0; i <= kCntIndMissWrong; ++i) addresses.push_back(CounterOffset(t, i));
        }
        ReadRegisters(addresses, [this, state](const std::vector<uint32_t>&) {
          ++checks_;
          *state = 2;
        });
      }
      return *state == 2;
    });
  }

  void Mode(uint8_t mode, uint32_t ctrl = kCtrlReset) {
    auto state = std::make_shared<int>(0);
    Then("mode change to " + std::to_string(mode), [this, state, mode, ctrl]() {
      if (*state == 0) {
        *state = 1;
        RequestMode(mode, ctrl);
      }
      return mode_.completed;
    }, 20000);
  }

  void Start(int tid, uint64_t pc, uint16_t asid) {
    Then("start thread " + std::to_string(tid) + " at " + Hex(pc), [this, tid, pc, asid]() {
      core_.Start(tid, pc, kUser, asid);
      return true;
    });
  }

  // The next transfer of the thread from pc, checked against the expected request. With
  // later set, the check is armed here and waited for by ExpectDone.
  void Expect(int tid, uint64_t pc, uint8_t end_slot, uint8_t type, bool taken, uint64_t next, const std::string& why,
              uint16_t* fsn = nullptr, bool later = false) {
    auto state = std::make_shared<int>(0);
    if (later) armed_.push_back(state);
    Then("block at " + Hex(pc) + " " + why, [this, state, tid, pc, end_slot, type, taken, next, why, fsn, later]() {
      if (later && *state != 0) return true;
      if (*state == 0) {
        *state = 1;
        watches_.push_back([this, state, tid, pc, end_slot, type, taken, next, why, fsn](const FetchOut& f) {
          if ((f.tid & 1) != tid || f.pc != pc) return false;
          const FetchOut expected = Request(tid, f.fsn, pc, end_slot, type, taken, next);
          Check(SamePayload(f, expected), why + ": expected " + Describe(expected) + ", seen " + Describe(f));
          ++checks_;
          if (fsn != nullptr) *fsn = f.fsn;
          *state = 2;
          return true;
        });
      }
      return *state == 2;
    }, 20000);
  }

  // Wait for every check armed with later set
  void ExpectDone() {
    auto states = armed_;
    armed_.clear();
    Then("armed block checks", [states]() {
      for (const auto& state : states) {
        if (*state != 2) return false;
      }
      return true;
    }, 20000);
  }

  void Do(const std::string& what, std::function<void()> action) {
    Then(what, [action]() {
      action();
      return true;
    });
  }

  // Valid entries of the model whose context matches, over every table and both return stacks
  struct Census {
    int l0 = 0, btb = 0, bim = 0, tage = 0, ittage = 0, ras = 0;
    int total() const { return l0 + btb + bim + tage + ittage + ras; }
    std::string text() const {
      return "L0 " + std::to_string(l0) + ", BTB " + std::to_string(btb) + ", bimodal " + std::to_string(bim) +
             ", TAGE " + std::to_string(tage) + ", ITTAGE " + std::to_string(ittage) + ", return stacks " +
             std::to_string(ras);
    }
  };

  Census Count(const std::function<bool(const Context&)>& match) const {
    Census c;
    for (int i = 0; i < kL0Entries; ++i) c.l0 += model_.l0_entry(i).valid && match(model_.l0_entry(i).ctx);
    for (int s = 0; s < kBtbSets; ++s) {
      for (int w = 0; w < kBtbWays; ++w) c.btb += model_.btb_entry(s, w).valid && match(model_.btb_entry(s, w).ctx);
    }
    for (int r = 0; r < kBimRows; ++r) c.bim += model_.bim_row(r).valid && match(model_.bim_row(r).ctx);
    for (int t = 0; t < kTageTables; ++t) {
      for (int s = 0; s < kBranchSlots; ++s) {
        for (int r = 0; r < kTageRows; ++r) {
          const TageEntry& e = model_.tage_entry(t, s, r);
          c.tage += e.valid && match(e.ctx);
        }
      }
    }
    for (int t = 0; t < kIttageTables; ++t) {
      for (int r = 0; r < kIttageRows; ++r) c.ittage += model_.ittage_ctrl(t, r).valid && match(model_.ittage_ctrl(t, r).ctx);
    }
    for (int tid = 0; tid < kThreads; ++tid) {
      const ReturnStack::Thread& ras = model_.ras(tid);
      for (const auto& e : ras.queue) c.ras += e.valid && match(e.ctx);
      for (const auto& e : ras.stack) c.ras += e.valid && match(e.ctx);
    }
    return c;
  }

  std::vector<std::function<bool(const FetchOut&)>> watches_;
  std::vector<std::shared_ptr<int>> armed_;
  std::vector<Item> items_;
  size_t index_ = 0;
  bool begun_ = false;
  uint64_t begin_ = 0;
  uint64_t checks_ = 0;
};

// Two-block loop of a thread: jal at slot 6 of window w to w + 3, jal at slot 8 back to w
void AddLoop(Program& p, uint64_t w) {
  p.Add(Pc(w, 6), kBrJal, Pc(w + 3, 0));
  p.Add(Pc(w + 3, 8), kBrJal, Pc(w, 0));
}

constexpr uint32_t kStatusMode = CHJ_BPU_STATUS_MODE_MASK;
constexpr uint32_t kStatusQuiesce = CHJ_BPU_STATUS_QUIESCE_MASK;
constexpr uint32_t kStatusInit = CHJ_BPU_STATUS_INIT_DONE_MASK;
constexpr uint32_t kStatusPending = CHJ_BPU_STATUS_MODE_PENDING_MASK;
constexpr uint32_t kStatusFlushBusy = CHJ_BPU_STATUS_FLUSH_BUSY_MASK;
constexpr uint32_t kStatusWalk0 = CHJ_BPU_STATUS_THREAD_WALK(0);
constexpr uint32_t kStatusWalk1 = CHJ_BPU_STATUS_THREAD_WALK(1);
constexpr uint32_t kStatusWalks = CHJ_BPU_STATUS_THREAD_WALK_MASK;
constexpr uint32_t kStatusPart = PutField(CHJ_BPU_MODE_PART, CHJ_BPU_STATUS_MODE_MASK, CHJ_BPU_STATUS_MODE_SHIFT);

// Every FLUSH refusal of the interface document, and the accepted cases beside them, under traffic
class FlushErrorsScenario : public SequenceScenario {
 public:
  FlushErrorsScenario(uint64_t seed, const BpuModel& model) : SequenceScenario("flush_errors", seed, model) {
    const uint64_t w0 = 0x61000 + (rng_() % 0x40) * 8;
    const uint64_t w1 = 0x62000 + (rng_() % 0x40) * 8;
    AddLoop(core_.thread(0).program, w0);
    AddLoop(core_.thread(1).program, w1);
    core_.retire_latency = 8 + rng_() % 8;

    Start(0, Pc(w0, 0), kAsidA);
    // Reset walk: kinds 2 to 4 and the reserved kinds are refused, kind 1 is taken
    Flush(2, 0, 0, kAsidA, 1, "kind 2 during the reset walk");
    Flush(3, 0, 1, kAsidA, 1, "kind 3 during the reset walk");
    Flush(4, 0, 0, kAsidA, 1, "kind 4 during the reset walk");
    for (uint32_t kind : {0u, 5u, 6u, 7u}) Flush(kind, 0, 0, kAsidA, 1, "reserved kind");
    ExpectStatus(kStatusInit | kStatusQuiesce | kStatusFlushBusy | kStatusWalks, 0, "in the reset walk before any flush");
    Flush(1, 0, 0, 0, 0, "kind 1 during the reset walk");
    ExpectStatus(kStatusInit | kStatusQuiesce | kStatusFlushBusy, kStatusQuiesce | kStatusFlushBusy,
                 "after the kind 1 flush in the reset walk");
    Flush(1, 0, 0, 0, 1, "kind 1 while quiesce is set");
    Flush(2, 0, 0, 0, 1, "kind 2 while quiesce is set");
    Then("CTRL mode request while quiesce is set", Write(kRegCtrl, CtrlMode(kCtrlReset, CHJ_BPU_MODE_SHARED), 1, "CTRL mode 1 during the flush quiesce"));
    WaitStatus(kStatusInit | kStatusQuiesce | kStatusFlushBusy, kStatusInit, "flush kind 1 done");

    // Single-thread mode
    Wait(200);
    Flush(2, 1, 0, kAsidB, 1, "thread 1 in single-thread mode");
    Flush(4, 1, 0, kAsidB, 1, "thread 1 in single-thread mode");
    Flush(3, 0, 2, 0, 1, "privilege 2");
    Flush(4, 0, 0, 0x7777, 0, "an ASID the thread has not mapped");
    ExpectStatus(kStatusFlushBusy | kStatusWalks, 0, "after a kind 4 flush of an unmapped ASID");
    Flush(4, 0, 0, kAsidA, 0, "the running ASID");
    ExpectStatus(kStatusFlushBusy | kStatusWalks, kStatusFlushBusy | kStatusWalk0, "during thread 0's walk");
    Flush(2, 0, 0, 0, 1, "thread 0 while its walk runs");
    Flush(3, 0, 0, 0, 1, "thread 0 while its walk runs");
    WaitStatus(kStatusFlushBusy | kStatusWalks, 0, "thread 0's walk done");

    // Shared mode: the walks of the two threads overlap, a walk refuses only its own thread
    Mode(kModeShared);
    Start(1, Pc(w1, 0), kAsidB);
    Wait(400);
    Flush(2, 1, 0, 0, 0, "thread 1 in shared mode");
    Flush(3, 0, 0, 0, 0, "thread 0 while thread 1 walks");
    ExpectStatus(kStatusFlushBusy | kStatusWalks, kStatusFlushBusy | kStatusWalks, "with both walks running");
    Flush(4, 1, 0, kAsidB, 1, "thread 1 while its walk runs");
    Flush(2, 0, 0, 0, 1, "thread 0 while its walk runs");
    Flush(3, 1, 2, 0, 1, "privilege 2");

    // A mode change during selective walks is accepted, and its quiesce refuses every kind
    Then("CTRL mode 2 during selective walks", Write(kRegCtrl, CtrlMode(kCtrlReset, CHJ_BPU_MODE_PART), 0, "CTRL mode 2 during walks"));
    ExpectStatus(kStatusQuiesce | kStatusPending, kStatusQuiesce | kStatusPending, "after the mode request");
    Flush(1, 0, 0, 0, 1, "kind 1 during a mode change");
    Flush(2, 1, 0, 0, 1, "kind 2 during a mode change");
    WaitStatus(kStatusMode | kStatusQuiesce | kStatusPending | kStatusFlushBusy | kStatusWalks, kStatusPart,
               "partitioned mode after the walks", 60000);

    // Partitioned mode
    Wait(400);
    Flush(3, 1, 2, 0, 1, "privilege 2 in partitioned mode");
    Flush(6, 1, 0, 0, 1, "reserved kind in partitioned mode");
    Flush(2, 1, 0, 0, 0, "thread 1 in partitioned mode");
    Flush(4, 0, 0, kAsidA, 0, "thread 0 while thread 1 walks");
    Flush(2, 0, 0, 0, 1, "thread 0 while its walk runs");
    WaitStatus(kStatusFlushBusy | kStatusWalks, 0, "both walks done", 60000);
    Flush(1, 0, 0, 0, 0, "kind 1 in partitioned mode");
    Flush(4, 1, 0, kAsidB, 1, "kind 4 during the kind 1 quiesce");
    WaitStatus(kStatusMode | kStatusQuiesce | kStatusFlushBusy, kStatusPart, "flush kind 1 done in partitioned mode");
    Wait(400);
  }
};

// Design review row 9: an update read before a selective walk retires after it and is dropped
class FlushEpochScenario : public SequenceScenario {
 public:
  FlushEpochScenario(uint64_t seed, const BpuModel& model) : SequenceScenario("flush_epoch", seed, model) {
    probe_ = 0x74000 + (rng_() % 0x40) * 4;
    window_ = probe_ + 0x101;
    loop_ = probe_ + 0x2C3;
    Program& p = core_.thread(0).program;
    p.Add(Pc(probe_, 4), kBrJal, Pc(loop_, 0));
    p.Add(Pc(window_, 4), kBrJal, Pc(loop_, 0));
    p.Add(Pc(loop_, 0), kBrJal, Pc(loop_, 0));
    core_.retire_latency = 8 + rng_() % 8;
    Core::Thread& t = core_.thread(0);

    // Positive control: the same jump retired without a walk is allocated and predicted
    Start(0, Pc(probe_, 0), kAsidA);
    WaitStatus(kStatusInit, kStatusInit, "reset walk done");
    Wait(300);
    Start(0, Pc(probe_, 0), kAsidA);
    Expect(0, Pc(probe_, 0), 4, kBrJal, true, Pc(loop_, 0), "positive control, the retired jump is predicted");

    // The block is predicted before the flush and retires after the walk
    Do("hold retire", [&t]() { t.hold_retire = true; });
    Start(0, Pc(window_, 0), kAsidA);
    Expect(0, Pc(window_, 0), 15, kBrNone, false, Pc(window_ + 1, 0), "first visit, not yet in the BTB", &fsn_);
    Wait(40);
    Do("note the epoch", [this]() { epoch_before_ = model_.epoch(0); });
    Flush(2, 0, 0, 0, 0, "thread 0 with the block in flight");
    ExpectStatus(kStatusWalk0, kStatusWalk0, "during the walk");
    WaitStatus(kStatusWalks | kStatusFlushBusy, 0, "walk done");
    Do("release retire", [this, &t]() {
      Check(model_.epoch(0) == static_cast<uint8_t>(epoch_before_ + 1),
            "model epoch of thread 0 went from " + std::to_string(epoch_before_) + " to " +
                std::to_string(model_.epoch(0)) + " over one selective walk");
      released_ = true;
      t.hold_retire = false;
    });
    Then("the held block retires", [this, &t]() { return After(fsn_, t.head); });
    Wait(60);
    Do("check the model", [this]() {
      Check(epoch_drop_, "the model did not drop the held block's record for its epoch");
      const uint16_t set = BtbSet(Pc(window_, 0), 0, kModeSingle);
      for (int way = 0; way < kBtbWays; ++way) {
        const BtbEntry& e = model_.btb_entry(set, way);
        Check(!(e.valid && e.tag == BtbTag(Pc(window_, 0)) && e.slot == 4),
              "model BTB set " + Hex(set) + " way " + std::to_string(way) + " holds the jump of the dropped record");
      }
    });
    Start(0, Pc(window_, 0), kAsidA);
    Expect(0, Pc(window_, 0), 15, kBrNone, false, Pc(window_ + 1, 0), "after the walk, the dropped record trained nothing");
  }

 protected:
  void OnCycle(const PortsIn&, const PortsOut&) override {
    for (const Event& e : model_.events()) {
      if (e.kind == EventKind::kTrainingDropped && e.tid == 0 && e.fsn == fsn_ && e.reason == DropReason::kEpoch &&
          released_) {
        epoch_drop_ = true;
      }
    }
  }

 private:
  uint64_t probe_ = 0;
  uint64_t window_ = 0;
  uint64_t loop_ = 0;
  uint16_t fsn_ = 0;
  uint8_t epoch_before_ = 0;
  bool released_ = false;
  bool epoch_drop_ = false;
};

// Design review row 16: after a kind 4 flush the same ASID finds nothing of the old tenant
class AsidFlushTenantScenario : public SequenceScenario {
 public:
  AsidFlushTenantScenario(uint64_t seed, const BpuModel& model) : SequenceScenario("asid_flush_tenant", seed, model) {
    window_ = 0x53000 + (rng_() % 0x40) * 4;
    call_ = window_ + 0x111;
    callee_ = window_ + 0x1E5;
    loop_ = window_ + 0x2C3;
    Program& p = core_.thread(0).program;
    p.Add(Pc(window_, 4), kBrCond, Pc(loop_, 0), true);
    p.Add(Pc(call_, 2), kBrCall, Pc(callee_, 0));
    p.Add(Pc(callee_, 0), kBrRet, Pc(call_, 4));
    p.Add(Pc(call_ + 1, 0), kBrJal, Pc(loop_, 0));
    p.Add(Pc(loop_, 0), kBrJal, Pc(loop_, 0));
    core_.retire_latency = 8 + rng_() % 8;
    const Context a{0, kUser, 0};

    // Tenant A trains the branch, the call and the return
    Start(0, Pc(window_, 0), kAsidA);
    WaitStatus(kStatusInit, kStatusInit, "reset walk done");
    for (int i = 0; i < 3; ++i) {
      Wait(200);
      Start(0, Pc(window_, 0), kAsidA);
    }
    Wait(200);
    Start(0, Pc(window_, 0), kAsidA);
    Expect(0, Pc(window_, 0), 4, kBrCond, true, Pc(loop_, 0), "tenant A predicts its trained branch taken");
    for (int i = 0; i < 2; ++i) {
      Wait(200);
      Start(0, Pc(call_, 0), kAsidA);
    }
    Wait(200);
    Expect(0, Pc(call_, 0), 2, kBrCall, true, Pc(callee_, 0), "tenant A predicts its call", nullptr, true);
    Expect(0, Pc(callee_, 0), 0, kBrRet, true, Pc(call_, 4), "tenant A's return from its return stack", nullptr, true);
    Start(0, Pc(call_, 0), kAsidA);
    ExpectDone();
    Wait(200);
    Do("tenant A's entries are in the model", [this, a]() {
      const Census c = Count([a](const Context& ctx) { return ctx == a; });
      Check(c.btb > 0 && c.bim > 0 && c.ras > 0, "tenant A's entries before the flush: " + c.text());
    });

    // The ASID is flushed and then runs a new tenant, which keeps context ID 0
    Flush(4, 0, 0, kAsidA, 0, "tenant A's ASID");
    WaitStatus(kStatusWalks | kStatusFlushBusy, 0, "walk done");
    Do("no entry of context ID 0 is left", [this, a]() {
      const Census c = Count([a](const Context& ctx) { return ctx.tid == a.tid && ctx.cid == a.cid; });
      Check(c.total() == 0, "entries of thread 0 context ID 0 after its flush: " + c.text());
    });
    Start(0, Pc(window_, 0), kAsidA);
    Expect(0, Pc(window_, 0), 15, kBrNone, false, Pc(window_ + 1, 0), "the new tenant is not steered by A's branch");
    Do("the map entry stays", [this]() {
      Check(model_.context(0).cid == 0, "model context ID " + std::to_string(model_.context(0).cid) + " for ASID A after the flush");
    });
    Wait(200);
    Expect(0, Pc(call_, 0), 15, kBrNone, false, Pc(call_ + 1, 0), "the new tenant does not see A's call", nullptr, true);
    Expect(0, Pc(callee_, 0), 15, kBrNone, false, Pc(callee_ + 1, 0), "the new tenant does not return to A's address",
           nullptr, true);
    Start(0, Pc(call_, 0), kAsidA);
    ExpectDone();
  }

 private:
  uint64_t window_ = 0;
  uint64_t call_ = 0;
  uint64_t callee_ = 0;
  uint64_t loop_ = 0;
};

// Context-ID reuse: nine ASIDs in turn on thread 0, the ninth reuses the first one's context ID
class CidReuseScenario : public SequenceScenario {
 public:
  CidReuseScenario(uint64_t seed, const BpuModel& model) : SequenceScenario("cid_reuse_nine", seed, model) {
    window_ = 0x57000 + (rng_() % 0x40) * 4;
    loop_ = window_ + 0x2C3;
    Program& p = core_.thread(0).program;
    p.Add(Pc(window_, 4), kBrJal, Pc(loop_, 0));
    p.Add(Pc(loop_, 0), kBrJal, Pc(loop_, 0));
    core_.retire_latency = 8 + rng_() % 8;

    // The first ASID trains the jump
    Start(0, Pc(window_, 0), Asid(0));
    WaitStatus(kStatusInit, kStatusInit, "reset walk done");
    Wait(300);
    Start(0, Pc(window_, 0), Asid(0));
    Expect(0, Pc(window_, 0), 4, kBrJal, true, Pc(loop_, 0), "the first ASID predicts its jump");
    Wait(100);

    // ASIDs 2 to 8 fill the other map entries, none of them walks
    for (int k = 1; k < 8; ++k) {
      Start(0, Pc(loop_, 0), Asid(k));
      Wait(150);
      Do("ASID " + std::to_string(k + 1) + " maps to its own context ID", [this, k]() {
        Check(model_.context(0).cid == k, "model context ID " + std::to_string(model_.context(0).cid) + " for the ASID number " +
                                              std::to_string(k + 1));
        Check(!model_.thread_walk(0), "a walk started for a free map entry");
      });
    }
    ExpectStatus(kStatusWalks, 0, "before the ninth ASID");

    // The ninth ASID reuses context ID 0 and the block walks it before the thread predicts. Retire
    // is held so that the census sees the tables as the walk left them.
    Core::Thread& t = core_.thread(0);
    Do("hold retire", [&t]() { t.hold_retire = true; });
    Expect(0, Pc(window_, 0), 15, kBrNone, false, Pc(window_ + 1, 0), "the ninth ASID does not hit the first one's jump",
           nullptr, true);
    Start(0, Pc(window_, 0), Asid(8));
    ExpectStatus(kStatusWalks | kStatusFlushBusy, kStatusWalk0, "after the reusing start");
    WaitStatus(kStatusWalks, 0, "reuse walk done");
    Do("no entry of the first ASID is left", [this, &t]() {
      Check(model_.context(0).cid == 0, "the ninth ASID got context ID " + std::to_string(model_.context(0).cid));
      const Census c = Count([](const Context& ctx) { return ctx.tid == 0 && ctx.cid == 0; });
      Check(c.total() == 0, "entries of context ID 0 after the reuse walk: " + c.text());
      t.hold_retire = false;
    });
    ExpectDone();
  }

 private:
  static uint16_t Asid(int k) { return static_cast<uint16_t>(0x300 + 7 * k); }
  uint64_t window_ = 0;
  uint64_t loop_ = 0;
};

// Context-ID reuse under quiesce with chains in flight. Thread 0 maps ASIDs 1 to 8 to context IDs
// 0 to 7 and runs ASID 1 in a virtual-dispatch loop: an object-pointer load O at slot 0, a load F
// of the object's function pointer at slot 2 and an indirect call through it at slot 4. O learns a
// load-to-load link to F and F a load-to-jalr link to the call, so most O loads launch a chain
// whose load reads F's address. Loads are snooped 30 to 60 cycles after their block is sent and
// retire 90 cycles after it. Just after a chain launch the snoops are held, as if the loads
// missed, and a mode change (or a FLUSH kind 1) sets quiesce. A few cycles later the core presents
// an execute mispredict at the last instruction of the newest sent block f with a ninth ASID,
// which reuses context ID 0, and the held loads of blocks up to f are snooped from that cycle on.
// The reuse walks context ID 0 as at any other time, so these loads launch nothing, and every
// pre-computation request must carry ASID 1, the only ASID whose loads are snooped.
class ReuseQuiesceScenario : public SequenceScenario {
 public:
  ReuseQuiesceScenario(std::string name, bool flush, uint64_t seed, const BpuModel& model)
      : SequenceScenario(std::move(name), seed, model), flush_(flush) {
    core_.retire_latency = 90;
    for (int i = 0; i < kObjects; ++i) {
      const uint64_t object = kObjectBase + 0x40 * static_cast<uint64_t>(i);
      object_type_[i] = static_cast<int>(rng_() % kTypes);
      memory_[object + kField] = FunctionPc(object_type_[i]) << 1;
    }
    Program& p = core_.thread(0).program;
    p.Add(Pc(kPark, 0), kBrJal, Pc(kPark, 0));
    for (int k = 0; k < kTypes; ++k) p.Add(FunctionPc(k), kBrRet, Pc(kLoop, 6));
    p.Add(Pc(kLoop, 6), kBrJal, Pc(kHop, 0));
    p.Add(Pc(kHop, 0), kBrJal, Pc(kLoop, 0));
    p.rule = [this](uint64_t pc, Branch& branch) { return Run(pc, branch); };

    // Map ASIDs 1 to 8 to context IDs 0 to 7, then run ASID 1's loop until its chains launch
    Start(0, Pc(kPark, 0), kAsidFirst);
    WaitStatus(kStatusInit, kStatusInit, "reset walk done");
    for (uint16_t asid = kAsidFirst + 1; asid < kAsidFirst + kCidsPerThread; ++asid) {
      Wait(40);
      Start(0, Pc(kPark, 0), asid);
    }
    Wait(40);
    Do("eight ASIDs mapped", [this]() {
      Check(model_.context(0).cid == kCidsPerThread - 1 && !model_.thread_walk(0),
            "model context ID " + std::to_string(model_.context(0).cid) + " after eight ASIDs, walk " +
                std::to_string(model_.thread_walk(0)));
    });
    Start(0, Pc(kLoop, 0), kAsidFirst);
    Then("loop iterations", [this]() { return iterations_ >= kIterations; }, 60000);
    Do("chains launched", [this]() {
      launched_before_ = model_.counter(0, kCntChainLaunched);
      Check(launched_before_ >= kMinLaunches, "only " + std::to_string(launched_before_) +
                                                  " chains launched before the quiesce");
    });

    // Just after a launch, hold the snoops as if the loads missed, quiesce, then reuse
    Then("a chain launch", [this]() {
      int pending = 0;
      for (const auto& entry : snoops_) pending += entry.second.pc == Pc(kLoop, 0);
      return launched_now_ && pending > kMinLate;
    }, 2000);
    Do("hold the snoops", [this]() { hold_snoops_ = true; });
    if (flush_) {
      Then("FLUSH kind 1", Write(kRegFlush, FlushWord(1, 0, 0, 0), 0, "FLUSH kind 1 under traffic"));
    } else {
      Then("mode request", Write(kRegCtrl, CtrlMode(kCtrlReset, CHJ_BPU_MODE_SHARED), 0, "CTRL mode 1 under traffic"));
    }
    Do("note the quiesce", [this]() { quiesce_from_ = now_; });
    Then("reuse under quiesce", [this]() { return TryReuse(); }, 200);
    Then("late snoops sent", [this]() { return snoops_.empty() && now_ >= reuse_cycle_ + 40; }, 400);
    ExpectStatus(kStatusQuiesce | kStatusWalk0, kStatusQuiesce | kStatusWalk0, "after the reuse under quiesce");
    WaitStatus(kStatusQuiesce | kStatusPending | kStatusFlushBusy | kStatusWalks, 0, "quiesce and walks over", 20000);
    const uint32_t shared = PutField(CHJ_BPU_MODE_SHARED, CHJ_BPU_STATUS_MODE_MASK, CHJ_BPU_STATUS_MODE_SHIFT);
    ExpectStatus(kStatusMode, flush_ ? 0u : shared, "after the quiesce");
    Wait(300);
    Do("targeted event", [this]() {
      Check(reuses_ == 1 && quiesce_at_reuse_ && chains_at_reuse_ > 0,
            "reuses under quiesce " + std::to_string(reuses_) + ", quiesce at the reuse " +
                std::to_string(quiesce_at_reuse_) + ", chains in flight " + std::to_string(chains_at_reuse_));
      Check(late_snoops_ >= kMinLate, "only " + std::to_string(late_snoops_) +
                                          " object loads older than f snooped after the reuse");
      Check(requests_ > 0 && transfers_after_ > 0, "no pre-computation request, or no block of the ninth ASID sent");
    });
    ReadCounters("at the end");
  }

 protected:
  static constexpr uint64_t kPark = 0x79000;
  static constexpr uint64_t kLoop = 0x7A000;
  static constexpr uint64_t kHop = 0x7A100;
  static constexpr uint64_t kFunctions = 0x7B000;
  static constexpr uint64_t kNewCode = 0x7D000;
  static constexpr uint64_t kArray = 0x80100000ULL;
  static constexpr uint64_t kObjectBase = 0x80200000ULL;
  static constexpr uint64_t kField = 0x18;
  static constexpr uint16_t kAsidFirst = 1;
  static constexpr uint16_t kAsidNinth = kAsidFirst + kCidsPerThread;
  static constexpr int kObjects = 64;
  static constexpr int kTypes = 4;
  static constexpr uint64_t kIterations = 300;
  static constexpr uint32_t kMinLaunches = 50;
  static constexpr int kMinLate = 3;

  static uint64_t FunctionPc(int type) { return Pc(kFunctions + 4 * static_cast<uint64_t>(type), 0); }

  void Step() override {
    core_.fetch_ready = rng_() % 4 != 0;
    SequenceScenario::Step();
  }

  // Loads of the loop are snooped once their block is sent, the call goes to the object's type
  bool Run(uint64_t pc, Branch& branch) {
    if (pc == Pc(kLoop, 0)) {
      object_ = static_cast<int>(rng_() % kObjects);
      SnoopIn snoop;
      snoop.valid = true;
      snoop.pc = pc;
      snoop.addr = kArray + 8 * (rng_() % 0x1000);
      snoop.size = 3;
      snoop.value = kObjectBase + 0x40 * static_cast<uint64_t>(object_);
      pending_.push_back(snoop);
    } else if (pc == Pc(kLoop, 2)) {
      const uint64_t object = kObjectBase + 0x40 * static_cast<uint64_t>(object_);
      SnoopIn snoop;
      snoop.valid = true;
      snoop.pc = pc;
      snoop.addr = object + kField;
      snoop.imm = kField;
      snoop.size = 3;
      snoop.value = memory_[object + kField];
      pending_.push_back(snoop);
    } else if (pc == Pc(kLoop, 4)) {
      branch.type = kBrIcall;
      branch.target = FunctionPc(object_type_[object_]);
      ++iterations_;
      return true;
    }
    return false;
  }

  void OnTransfer(const FetchOut& f) override {
    const uint64_t due = now_ + 30 + rng_() % 31;
    for (SnoopIn& snoop : pending_) {
      snoop.fsn = f.fsn;
      snoops_.insert({due, snoop});
    }
    pending_.clear();
    if (reused_ && core_.thread(0).asid == kAsidNinth) ++transfers_after_;
    SequenceScenario::OnTransfer(f);
  }

  void OnDrive(PortsIn& in) override {
    if (reused_ && now_ >= reuse_cycle_) hold_snoops_ = false;
    int lane = 0;
    while (!hold_snoops_ && lane < kSnoopLanes && !snoops_.empty() && snoops_.begin()->first <= now_) {
      const SnoopIn& snoop = snoops_.begin()->second;
      if (reused_ && snoop.pc == Pc(kLoop, 0) && After(snoop.fsn, reuse_fsn_)) ++late_snoops_;
      in.snoop[lane++] = snoop;
      snoops_.erase(snoops_.begin());
    }
    in.pcl_req_ready = true;
    if (!responses_.empty() && responses_.front().due <= now_) {
      in.pcl_rsp_valid = true;
      in.pcl_rsp_tag = responses_.front().tag;
      in.pcl_rsp_status = 0;
      in.pcl_rsp_data = responses_.front().data;
      responses_.pop_front();
    }
  }

  // Answer every request with the doubleword of the object, and check the ASID that it carries
  void OnCycle(const PortsIn& in, const PortsOut& out) override {
    if (out.pcl_req.valid) {
      Check(out.pcl_req.tid == 0 && out.pcl_req.asid == kAsidFirst && out.pcl_req.priv == kUser,
            "pre-computation request tag " + std::to_string(out.pcl_req.tag) + " address " +
                Hex(out.pcl_req.addr << 3) + " carries thread " + std::to_string(out.pcl_req.tid) + " ASID " +
                std::to_string(out.pcl_req.asid) + " privilege " + std::to_string(out.pcl_req.priv) +
                ", but only loads of ASID 1 in user mode are snooped");
      if (in.pcl_req_ready) {
        ++requests_;
        const auto word = memory_.find(out.pcl_req.addr << 3);
        const uint64_t due = std::max(now_ + 10 + rng_() % 10, responses_.empty() ? 0 : responses_.back().due + 1);
        responses_.push_back({due, out.pcl_req.tag, word == memory_.end() ? 0 : word->second});
      }
    }

    const uint32_t launched = model_.counter(0, kCntChainLaunched);
    launched_now_ = launched != launched_last_;
    launched_last_ = launched;

    // Chains in flight at the start of the reuse cycle, and the reuse as the model took it
    if (reused_ && now_ + 1 == reuse_cycle_) {
      for (int i = 0; i < kChains; ++i) {
        const PrecomputeEngine::Chain& chain = model_.pce().chain(i);
        if (chain.Valid() && chain.tid == 0 && !chain.aborted) ++chains_at_reuse_;
      }
    }
    if (reused_ && now_ == reuse_cycle_) {
      quiesce_at_reuse_ = model_.quiesce();
      reuses_ += model_.context(0).cid == 0 && model_.iso().state().cid_asid[0][0] == kAsidNinth;
    }
  }

  // Mispredict at the last instruction of the newest sent block f with the ninth ASID, once
  // quiesce is set, with a chain in flight and object loads of older blocks still to be snooped
  bool TryReuse() {
    const Core::Thread& t = core_.thread(0);
    if (!model_.quiesce() || now_ < quiesce_from_ + 2 || t.redirect_pending || t.wrong_path) return false;
    const uint16_t f = static_cast<uint16_t>(t.expect_fsn - 1);
    if (t.blocks.count(f) == 0) return false;
    const Record* end = nullptr;
    for (const Record& r : t.records) {
      if (r.rec.fsn == f && r.rec.block_end) end = &r;
    }
    int late = 0;
    for (const auto& entry : snoops_) {
      if (entry.second.pc == Pc(kLoop, 0) && After(entry.second.fsn, f)) ++late;
    }
    int chains = 0;
    for (int i = 0; i < kChains; ++i) chains += model_.pce().chain(i).Valid() && model_.pce().chain(i).tid == 0;
    if (end == nullptr || late < kMinLate || chains == 0) return false;

    Core::Injection injection;
    injection.valid = true;
    RedirectIn& r = injection.ex;
    r.valid = true;
    r.kind = kRedirMispredict;
    r.tid = 0;
    r.fsn = f;
    r.slot = end->rec.slot;
    r.type = end->rec.type;
    r.taken = true;
    r.pc = Pc(kNewCode, 0);
    r.priv = kUser;
    r.asid = kAsidNinth;
    core_.Inject(injection);
    reused_ = true;
    reuse_fsn_ = f;
    reuse_cycle_ = now_ + 1;
    return true;
  }

  std::string Details() const override {
    return SequenceScenario::Details() + ", iterations " + std::to_string(iterations_) + ", chains launched before " +
           std::to_string(launched_before_) + ", reuses under quiesce " + std::to_string(reuses_) + " (FSN " +
           std::to_string(reuse_fsn_) + ", cycle " + std::to_string(reuse_cycle_) + ", chains in flight " +
           std::to_string(chains_at_reuse_) + "), object loads snooped after it " + std::to_string(late_snoops_) +
           ", requests checked " + std::to_string(requests_);
  }

 private:
  struct Response {
    uint64_t due;
    uint8_t tag;
    uint64_t data;
  };

  bool flush_;
  std::array<int, kObjects> object_type_{};
  std::map<uint64_t, uint64_t> memory_;
  int object_ = 0;
  std::vector<SnoopIn> pending_;
  std::multimap<uint64_t, SnoopIn> snoops_;
  std::deque<Response> responses_;
  uint64_t iterations_ = 0;
  uint32_t launched_before_ = 0;
  uint64_t quiesce_from_ = 0;
  bool reused_ = false;
  uint16_t reuse_fsn_ = 0;
  uint64_t reuse_cycle_ = 0;
  int reuses_ = 0;
  bool quiesce_at_reuse_ = false;
  int chains_at_reuse_ = 0;
  int late_snoops_ = 0;
  bool hold_snoops_ = false;
  bool launched_now_ = false;
  uint32_t launched_last_ = 0;
  uint64_t requests_ = 0;
  uint64_t transfers_after_ = 0;
};

// 256 context-ID reuses that restart one walk. Thread 0 maps ASIDs 1 to 8 to context IDs 0 to 7
// and runs ASID 1 through block B, which ends in a taken jal at slot 3, into block B+1, which ends
// in a jalr at slot 3. With retire held, the core presents 256 execute mispredicts at (B+1, 3)
// three cycles apart, each with a new ASID, so each reuses a context ID and restarts the walk of
// thread 0. The epoch steps once over all restarts, so B's record, which retires after the walk,
// is dropped as stale. The ASID that then holds context ID 0 starts at B's address, where its code
// has no branch at slot 3, and its first block must not be predicted taken.
class RestartEpochScenario : public SequenceScenario {
 public:
  RestartEpochScenario(uint64_t seed, const BpuModel& model) : SequenceScenario("reuse_restart_epoch", seed, model) {
    block_ = 0x7C000 + (rng_() % 0x40) * 4;
    target_ = block_ + 0x105;
    loop_ = block_ + 0x2C3;
    code_ = block_ + 0x3A1;
    Program& p = core_.thread(0).program;
    p.Add(Pc(block_, 3), kBrJal, Pc(target_, 1));
    p.Add(Pc(target_, 3), kBrJalr, Pc(loop_, 1));
    p.Add(Pc(loop_, 1), kBrJal, Pc(loop_, 1));
    core_.retire_latency = 8 + rng_() % 8;
    Core::Thread& t = core_.thread(0);

    // Map ASIDs 1 to 8 to context IDs 0 to 7
    Start(0, Pc(loop_, 1), kAsidFirst);
    WaitStatus(kStatusInit, kStatusInit, "reset walk done");
    for (uint16_t asid = kAsidFirst + 1; asid < kAsidFirst + kCidsPerThread; ++asid) {
      Wait(40);
      Start(0, Pc(loop_, 1), asid);
    }
    Wait(40);

    // ASID 1 runs B and B+1 and keeps them unretired
    Do("hold retire", [&t]() { t.hold_retire = true; });
    Expect(0, Pc(block_, 1), 15, kBrNone, false, Pc(block_ + 1, 0), "B is not in the BTB yet", &fsn_, true);
    Start(0, Pc(block_, 1), kAsidFirst);
    ExpectDone();
    Then("B+1 sent and redirected at slot 3", [this, &t]() {
      const uint16_t next = static_cast<uint16_t>(fsn_ + 1);
      if (t.blocks.count(next) == 0 || t.redirect_pending || t.wrong_path) return false;
      for (const Record& r : t.records) {
        if (r.rec.fsn == next && r.rec.block_end && r.rec.slot == 3) return true;
      }
      return false;
    });
    Do("note the epoch", [this]() {
      Check(model_.context(0).cid == 0, "ASID 1 runs in model context ID " + std::to_string(model_.context(0).cid));
      epoch_before_ = model_.epoch(0);
      first_reuse_ = now_;
    });

    // The restarts, then the walk of the whole thread
    Then("256 reuses at (B+1, 3)", [this]() { return Restart(); }, 4 * kReuses);
    WaitStatus(kStatusWalks, 0, "the restarted walk done", 10000);
    Do("release retire", [this, &t]() {
      Check(walk_requests_ == kReuses, "the model requested " + std::to_string(walk_requests_) + " walks for " +
                                           std::to_string(kReuses) + " reuses");
      Check(model_.epoch(0) == static_cast<uint8_t>(epoch_before_ + 1),
            "model epoch of thread 0 went from " + std::to_string(epoch_before_) + " to " +
                std::to_string(model_.epoch(0)) + " over " + std::to_string(kReuses) + " restarts");
      released_ = true;
      t.hold_retire = false;
    });
    Then("B and B+1 retire", [this, &t]() { return After(static_cast<uint16_t>(fsn_ + 1), t.head); });
    Wait(60);
    Do("check the model", [this, &p]() {
      Check(b_retired_ && b_dropped_, "B's record of FSN " + std::to_string(fsn_) +
                                          (b_retired_ ? " retired" : " never retired") +
                                          (b_dropped_ ? " and was dropped for its epoch" : ", not dropped for its epoch"));
      const uint16_t set = BtbSet(Pc(block_, 0), 0, kModeSingle);
      for (int way = 0; way < kBtbWays; ++way) {
        const BtbEntry& e = model_.btb_entry(set, way);
        Check(!(e.valid && e.tag == BtbTag(Pc(block_, 0)) && e.slot == 3),
              "model BTB set " + Hex(set) + " way " + std::to_string(way) + " holds the jal of B's stale record");
      }
      Check(model_.iso().state().cid_asid[0][0] == kAsidCid0,
            "model context ID 0 holds ASID " + std::to_string(model_.iso().state().cid_asid[0][0]) + ", expected " +
                std::to_string(kAsidCid0));

      // The new ASID's code at B's address runs on to a jal at slot 5
      p.branches.erase(Pc(block_, 3));
      p.Add(Pc(block_, 5), kBrJal, Pc(code_, 0));
    });
    Expect(0, Pc(block_, 1), 15, kBrNone, false, Pc(block_ + 1, 0),
           "the ASID holding context ID 0 must not be steered by B's stale record", &last_fsn_, true);
    Start(0, Pc(block_, 1), kAsidCid0);
    ExpectDone();
    Do("first block seen", [this]() { first_block_seen_ = true; });
    Wait(100);
    ReadCounters("at the end");
  }

 protected:
  static constexpr uint16_t kAsidFirst = 1;
  static constexpr int kReuses = 256;
  // The victim pointer gives context ID 0 to every eighth reuse, last to reuse 248
  static constexpr uint16_t kAsidCid0 = kAsidFirst + kCidsPerThread + kReuses - kCidsPerThread;

  // One mispredict at (B+1, 3) with a new ASID every three cycles
  bool Restart() {
    if (now_ < next_reuse_) return false;
    Core::Injection injection;
    injection.valid = true;
    RedirectIn& r = injection.ex;
    r.valid = true;
    r.kind = kRedirMispredict;
    r.tid = 0;
    r.fsn = static_cast<uint16_t>(fsn_ + 1);
    r.slot = 3;
    r.type = kBrJalr;
    r.taken = true;
    r.pc = Pc(code_, 0);
    r.priv = kUser;
    r.asid = static_cast<uint16_t>(kAsidFirst + kCidsPerThread + reuses_);
    core_.Inject(injection);
    ++reuses_;
    next_reuse_ = now_ + 3;
    return reuses_ == kReuses;
  }

  void OnCycle(const PortsIn& in, const PortsOut&) override {
    for (const RetireIn& rec : in.retire) {
      if (released_ && rec.valid && rec.tid == 0 && rec.fsn == fsn_ && rec.block_end) b_retired_ = true;
    }
    for (const Event& e : model_.events()) {
      if (e.kind == EventKind::kSelectiveWalkRequested && e.tid == 0 && now_ >= first_reuse_) ++walk_requests_;
      if (e.kind == EventKind::kTrainingDropped && e.tid == 0 && e.fsn == fsn_ && released_) {
        Check(e.reason == DropReason::kEpoch, "the model dropped B's record for another reason than its epoch");
        b_dropped_ = true;
      }
    }
  }

  std::string Details() const override {
    std::string text = SequenceScenario::Details() + ", restarts " + std::to_string(reuses_) + "/" +
                       std::to_string(kReuses) + ", B at FSN " + std::to_string(fsn_) +
                       (b_retired_ ? " retired" : " not retired") + (b_dropped_ ? " and dropped as stale" : "") +
                       ", epoch " + std::to_string(epoch_before_) + " to " + std::to_string(model_.epoch(0));
    if (first_block_seen_) {
      text += ", first block of ASID " + std::to_string(kAsidCid0) + " at FSN " + std::to_string(last_fsn_) +
              " falls through";
    }
    return text;
  }

 private:
  uint64_t block_ = 0;
  uint64_t target_ = 0;
  uint64_t loop_ = 0;
  uint64_t code_ = 0;
  uint16_t fsn_ = 0;
  uint16_t last_fsn_ = 0;
  uint8_t epoch_before_ = 0;
  uint64_t first_reuse_ = ~0ULL;
  uint64_t next_reuse_ = 0;
  int reuses_ = 0;
  int walk_requests_ = 0;
  bool released_ = false;
  bool b_retired_ = false;
  bool b_dropped_ = false;
  bool first_block_seen_ = false;
};

// Stall hints: both threads loop in shared mode with the cache often not ready and hints that
// change every few cycles. A request first presented in cycle d was chosen in d - 1 from the
// hints of d - 2 (the harness fails a choice against them). This scenario also requires choices
// that a same-cycle hint would have forbidden, and contested prediction slots under unequal
// hints, so that a design that reads the hints of the current cycle fails the comparison.
class StallHintScenario : public SequenceScenario {
 public:
  StallHintScenario(uint64_t seed, const BpuModel& model) : SequenceScenario("stall_hint_register", seed, model) {
    const uint64_t w0 = 0x51000 + (rng_() % 0x40) * 8;
    const uint64_t w1 = 0x53000 + (rng_() % 0x40) * 8;
    AddLoop(core_.thread(0).program, w0);
    AddLoop(core_.thread(1).program, w1);
    core_.retire_latency = 6 + rng_() % 6;

    Mode(kModeShared);
    Start(0, Pc(w0, 0), kAsidA);
    Start(1, Pc(w1, 0), kAsidB);
    Then("choices and slots against the hints of the cycle before",
         [this]() { return late_choices_ >= 200 && stalled_contests_ >= 50; }, 40000);
  }

 protected:
  void Step() override {
    // Change the hints every one to three cycles and the cache readiness every cycle
    if (hold_ == 0) {
      for (int t = 0; t < kThreads; ++t) core_.stall[t] = (rng_() % 2) == 0;
      hold_ = 1 + rng_() % 3;
    }
    --hold_;
    core_.fetch_ready = (rng_() % 4) != 0;
    SequenceScenario::Step();
  }

  void OnCycle(const PortsIn& in, const PortsOut& out) override {
    // A new request whose thread had its hint high in the cycle before it was chosen
    const FetchOut& f = out.fetch;
    const bool fresh = f.valid && (!last_.valid || last_transfer_ || !SamePayload(last_, f));
    if (fresh && stall_[0][f.tid & 1] && !stall_[1][f.tid & 1]) ++late_choices_;

    // Prediction slots that both threads wanted while the hints of the cycle before differed
    const SmtArb& arb = model_.arbiter();
    if (arb.wanted(0) && arb.wanted(1) && stall_[0][0] != stall_[0][1]) ++stalled_contests_;
    last_ = f;
    last_transfer_ = f.valid && in.fetch_ready;
    stall_[1] = stall_[0];
    stall_[0] = in.icache_stall;
  }

  std::string Details() const override {
    return SequenceScenario::Details() + ", choices with the hint high only in their own cycle " +
           std::to_string(late_choices_) + ", contests under unequal hints " + std::to_string(stalled_contests_);
  }

 private:
  int hold_ = 0;
  FetchOut last_;
  bool last_transfer_ = false;
  std::array<std::array<bool, kThreads>, 2> stall_{};
  uint64_t late_choices_ = 0;
  uint64_t stalled_contests_ = 0;
};

// Slot arbitration: both threads walk at once, so that both reach 16 credits with two-cycle
// requests again and again, with random stall hints. The harness checks the 15-of-32 floor in
// every window, and this scenario fails when the case it aims at never came up.
class HoldMutualScenario : public SequenceScenario {
 public:
  HoldMutualScenario(uint64_t seed, const BpuModel& model) : SequenceScenario("hold_mutual", seed, model) {
    const uint64_t w0 = 0x61000 + (rng_() % 0x40) * 8;
    const uint64_t w1 = 0x63000 + (rng_() % 0x40) * 8;
    AddLoop(core_.thread(0).program, w0);
    AddLoop(core_.thread(1).program, w1);
    core_.retire_latency = 6 + rng_() % 6;

    Mode(kModeShared);
    Start(0, Pc(w0, 0), kAsidA);
    Start(1, Pc(w1, 0), kAsidB);
    Wait(400);
    for (int round = 0; round < kRounds; ++round) {
      // Walks of both threads, the second requested while the first runs
      Flush(2, round & 1, 0, 0, 0, "first walk of round " + std::to_string(round));
      Flush(2, (round & 1) ^ 1, 0, 0, 0, "second walk of round " + std::to_string(round));
      ExpectStatus(kStatusWalks, kStatusWalks, "both walks run");
      WaitStatus(kStatusWalks | kStatusFlushBusy, 0, "both walks done", 30000);
      Wait(200);
    }
    Do("check the cases reached", [this]() {
      Check(both16_ >= 20, "both threads were at 16 credits while walking in only " + std::to_string(both16_) +
                               " arbitrated cycles");
      Check(held_[0] > 0 && held_[1] > 0, "a thread was never held: " + std::to_string(held_[0]) + " and " +
                                              std::to_string(held_[1]) + " cycles");
      Check(steps_ >= 2 * kRounds * 1024, "only " + std::to_string(steps_) + " walk steps read");
    });
  }

 protected:
  void Step() override {
    // Draw the stall hints, each thread's often high
    for (int t = 0; t < kThreads; ++t) core_.stall[t] = (rng_() % 3) == 0;
    SequenceScenario::Step();
  }

  void OnCycle(const PortsIn& in, const PortsOut& out) override {
    SequenceScenario::OnCycle(in, out);
    const SmtArb& arb = model_.arbiter();
    for (int t = 0; t < kThreads; ++t) held_[t] += arb.held(t);
    if (walks_ && credits_[0] == 16 && credits_[1] == 16 && !second_) ++both16_;
    for (const Event& e : model_.events()) steps_ += e.kind == EventKind::kSelectiveWalkRead;

    // Keep the state at the start of the next cycle
    for (int t = 0; t < kThreads; ++t) credits_[t] = model_.credits(t);
    walks_ = model_.iso().state().walker[0].age >= 3 && model_.iso().state().walker[1].age >= 3;
    second_ = arb.second_pending();
  }

  std::string Details() const override {
    return SequenceScenario::Details() + ", both at 16 while walking in " + std::to_string(both16_) +
           " cycles, held " + std::to_string(held_[0]) + "/" + std::to_string(held_[1]) + ", walk steps " +
           std::to_string(steps_);
  }

 private:
  static constexpr int kRounds = 3;
  std::array<int, kThreads> credits_{};
  bool walks_ = false;
  bool second_ = false;
  std::array<uint64_t, kThreads> held_{};
  uint64_t both16_ = 0;
  uint64_t steps_ = 0;
};

// Partitioned mode: two pairs of jumps 16 KiB apart share a BTB set of thread 0's half, at the
// same slot, and each jump must be predicted with its own target once trained
class PartAlias16kScenario : public SequenceScenario {
 public:
  PartAlias16kScenario(uint64_t seed, const BpuModel& model) : SequenceScenario("part_alias_16k", seed, model) {
    wx_ = 0x48000 + (rng_() % 0x20) * 8;
    wa_ = wx_ + 0x40;
    wy_ = wx_ + kApart;
    wb_ = wa_ + kApart;
    Program& p = core_.thread(0).program;
    p.Add(Pc(wx_, 4), kBrJal, Pc(wa_, 0));
    p.Add(Pc(wa_, 2), kBrJal, Pc(wy_, 0));
    p.Add(Pc(wy_, 4), kBrJal, Pc(wb_, 0));
    p.Add(Pc(wb_, 2), kBrJal, Pc(wx_, 0));
    const uint64_t w1 = 0x76000 + (rng_() % 0x40) * 8;
    AddLoop(core_.thread(1).program, w1);
    core_.retire_latency = 8 + rng_() % 8;

    Mode(kModePart);
    Start(0, Pc(wx_, 0), kAsidA);
    Start(1, Pc(w1, 0), kAsidB);
    Wait(1500);
    Do("note the mispredicts", [this]() { mispredicts_ = core_.thread(0).mispredicts; });
    for (int lap = 0; lap < 3; ++lap) {
      Expect(0, Pc(wx_, 0), 4, kBrJal, true, Pc(wa_, 0), "jump at window x");
      Expect(0, Pc(wa_, 0), 2, kBrJal, true, Pc(wy_, 0), "jump at window a");
      Expect(0, Pc(wy_, 0), 4, kBrJal, true, Pc(wb_, 0), "jump at window x + 16 KiB");
      Expect(0, Pc(wb_, 0), 2, kBrJal, true, Pc(wx_, 0), "jump at window a + 16 KiB");
    }
    Wait(500);
    Do("check the trained entries", [this]() {
      Check(core_.thread(0).mispredicts == mispredicts_,
            "thread 0 mispredicted " + std::to_string(core_.thread(0).mispredicts - mispredicts_) +
                " times after training");
      for (uint64_t w : {wx_, wa_}) {
        const uint16_t set = BtbSet(Pc(w, 0), 0, kModePart);
        Check(set == BtbSet(Pc(w + kApart, 0), 0, kModePart), "the pair does not share a set");
        int entries = 0;
        for (int way = 0; way < kBtbWays; ++way) {
          const BtbEntry& e = model_.btb_entry(set, way);
          entries += e.valid && e.ctx.tid == 0 && (e.tag == BtbTag(Pc(w, 0)) || e.tag == BtbTag(Pc(w + kApart, 0)));
        }
        Check(entries == 2, "set " + Hex(set) + " holds " + std::to_string(entries) + " entries of the pair, expected 2");
      }
    });
  }

 private:
  static constexpr uint64_t kApart = 0x200;  // windows in 16 KiB
  uint64_t wx_ = 0, wa_ = 0, wy_ = 0, wb_ = 0;
  uint64_t mispredicts_ = 0;
};

// Design review row 17: thread 1's flushes leave thread 0's training alone in partitioned mode
class PartFlushTrainingScenario : public SequenceScenario {
 public:
  PartFlushTrainingScenario(uint64_t seed, const BpuModel& model) : SequenceScenario("part_flush_training", seed, model) {
    probe_ = 0x75000 + (rng_() % 0x40) * 4;
    window_ = probe_ + 0x101;
    loop_ = probe_ + 0x2C3;
    const uint64_t w1 = 0x76000 + (rng_() % 0x40) * 8;
    Program& p = core_.thread(0).program;
    p.Add(Pc(probe_, 4), kBrJal, Pc(loop_, 0));
    p.Add(Pc(window_, 4), kBrJal, Pc(loop_, 0));
    p.Add(Pc(loop_, 0), kBrJal, Pc(loop_, 0));
    AddLoop(core_.thread(1).program, w1);
    core_.retire_latency = 8 + rng_() % 8;
    Core::Thread& t = core_.thread(0);

    Mode(kModePart);
    Start(0, Pc(probe_, 0), kAsidA);
    Start(1, Pc(w1, 0), kAsidB);
    Wait(300);
    Start(0, Pc(probe_, 0), kAsidA);
    Expect(0, Pc(probe_, 0), 4, kBrJal, true, Pc(loop_, 0), "thread 0 predicts its trained jump");

    // Thread 0's block is predicted before thread 1's flush and retires during thread 1's walk
    Do("hold retire", [&t]() { t.hold_retire = true; });
    Start(0, Pc(window_, 0), kAsidA);
    Expect(0, Pc(window_, 0), 15, kBrNone, false, Pc(window_ + 1, 0), "first visit, not yet in the BTB", &fsn_);
    Wait(40);
    Do("note the epoch", [this]() { epoch_before_ = model_.epoch(0); });
    Flush(2, 1, 0, 0, 0, "thread 1");
    ExpectStatus(kStatusWalks, kStatusWalk1, "during thread 1's walk");
    Do("release retire", [&t]() { t.hold_retire = false; });
    Then("the held block retires", [this, &t]() { return After(fsn_, t.head); });
    ExpectStatus(kStatusWalks, kStatusWalk1, "thread 1's walk still runs after the retire");
    Do("check the model", [this]() {
      Check(model_.epoch(0) == epoch_before_, "thread 1's walk moved thread 0's epoch");
      Check(!epoch_drop_, "thread 0's record was dropped during thread 1's walk");
    });
    WaitStatus(kStatusWalks | kStatusFlushBusy, 0, "thread 1's walk done");
    Flush(3, 1, kUser, 0, 0, "thread 1, user");
    WaitStatus(kStatusWalks | kStatusFlushBusy, 0, "thread 1's walk done");
    Flush(4, 1, 0, kAsidB, 0, "thread 1, its ASID");
    WaitStatus(kStatusWalks | kStatusFlushBusy, 0, "thread 1's walk done");
    Start(0, Pc(window_, 0), kAsidA);
    Expect(0, Pc(window_, 0), 4, kBrJal, true, Pc(loop_, 0), "thread 0 trained during thread 1's walk");
    Wait(60);
    Start(0, Pc(probe_, 0), kAsidA);
    Expect(0, Pc(probe_, 0), 4, kBrJal, true, Pc(loop_, 0), "thread 0's older entry survived thread 1's flushes");
    Do("thread 0's entries are in the model", [this]() {
      const Census c = Count([](const Context& ctx) { return ctx.tid == 0; });
      Check(c.btb >= 2, "thread 0's entries after thread 1's flushes: " + c.text());
    });
  }

 protected:
  void OnCycle(const PortsIn&, const PortsOut&) override {
    for (const Event& e : model_.events()) {
      if (e.kind == EventKind::kTrainingDropped && e.tid == 0 && e.reason != DropReason::kNone) epoch_drop_ = true;
    }
  }

 private:
  uint64_t probe_ = 0;
  uint64_t window_ = 0;
  uint64_t loop_ = 0;
  uint16_t fsn_ = 0;
  uint8_t epoch_before_ = 0;
  bool epoch_drop_ = false;
};

// Design review row 29: two blocks in flight allocate in one BTB set from the same empty summary.
// The second takes the next free way, so the first block's jump is still predicted on later laps.
// A victim taken from the summary alone puts both in way 0, and the first jump is lost.
class VictimInFlightScenario : public SequenceScenario {
 public:
  VictimInFlightScenario(uint64_t seed, const BpuModel& model) : SequenceScenario("btb_victim_in_flight", seed, model) {
    window_ = 0x52000 + (rng_() % 0x100) * 4;
    far_ = window_ + 0x105 + rng_() % 0x40;
    Program& p = core_.thread(0).program;
    p.Add(Pc(window_, 2), kBrJal, Pc(window_, 6));
    p.Add(Pc(window_, 10), kBrJal, Pc(far_, 0));
    p.Add(Pc(far_, 4), kBrJal, Pc(window_, 0));
    core_.retire_latency = 8 + rng_() % 8;

    // Run the first lap with both jumps missing from the BTB
    Start(0, Pc(window_, 0), kAsidA);
    Expect(0, Pc(window_, 0), 15, kBrNone, false, Pc(window_ + 1, 0), "first visit, jump at slot 2 not yet in the BTB");
    Expect(0, Pc(window_, 6), 15, kBrNone, false, Pc(window_ + 1, 0), "second block of the set, jump at slot 10 not yet in the BTB",
           &second_);
    Do("check the second block's summary", [this]() {
      const Ftq::Entry& entry = model_.ftq_entry(0, second_);
      for (int way = 0; way < kBtbWays; ++way) {
        Check(!entry.meta.btb[way].valid, "the second block read way " + std::to_string(way) +
                                              " valid, so the first block's allocation was already written");
      }
      ++checks_;
    });

    // Let both allocations land, then check three laps
    Wait(400);
    Do("note the mispredicts", [this]() { mispredicts_ = core_.thread(0).mispredicts; });
    for (int lap = 0; lap < 3; ++lap) {
      Expect(0, Pc(window_, 0), 2, kBrJal, true, Pc(window_, 6), "jump at slot 2 kept in its way");
      Expect(0, Pc(window_, 6), 10, kBrJal, true, Pc(far_, 0), "jump at slot 10 in the next way");
      Expect(0, Pc(far_, 0), 4, kBrJal, true, Pc(window_, 0), "jump back from the far window");
    }
    Do("check the set", [this]() {
      Check(core_.thread(0).mispredicts == mispredicts_,
            "thread 0 mispredicted " + std::to_string(core_.thread(0).mispredicts - mispredicts_) + " times after training");
      const uint16_t set = BtbSet(Pc(window_, 0), 0, kModeSingle);
      const BtbEntry& first = model_.btb_entry(set, 0);
      const BtbEntry& next = model_.btb_entry(set, 1);
      Check(first.valid && first.slot == 2 && next.valid && next.slot == 10,
            "set " + Hex(set) + " holds slot " + std::to_string(first.slot) + " in way 0 and slot " +
                std::to_string(next.slot) + " in way 1, expected 2 and 10");
      ++checks_;
    });

    // In shared mode thread 1 allocates in the same set while thread 0's first lap is in flight
    const uint64_t window1 = window_ + 0x400;
    const uint64_t far1 = far_ + 0x40;
    Program& p1 = core_.thread(1).program;
    p1.Add(Pc(window1, 4), kBrJal, Pc(far1, 0));
    p1.Add(Pc(far1, 8), kBrJal, Pc(window1, 0));
    Mode(kModeShared);
    Start(0, Pc(window_, 0), kAsidA);
    Start(1, Pc(window1, 0), kAsidB);
    Wait(600);
    Do("note the mispredicts of both threads", [this]() {
      mispredicts_ = core_.thread(0).mispredicts;
      mispredicts1_ = core_.thread(1).mispredicts;
    });
    for (int lap = 0; lap < 3; ++lap) {
      Expect(0, Pc(window_, 0), 2, kBrJal, true, Pc(window_, 6), "thread 0's jump at slot 2 in shared mode", nullptr, true);
      Expect(1, Pc(window1, 0), 4, kBrJal, true, Pc(far1, 0), "thread 1's jump in the same set", nullptr, true);
      ExpectDone();
    }
    Do("check the shared set", [this, window1]() {
      Check(core_.thread(0).mispredicts == mispredicts_ && core_.thread(1).mispredicts == mispredicts1_,
            "mispredicts after training in shared mode: thread 0 " +
                std::to_string(core_.thread(0).mispredicts - mispredicts_) + ", thread 1 " +
                std::to_string(core_.thread(1).mispredicts - mispredicts1_));
      const uint16_t set = BtbSet(Pc(window_, 0), 0, kModeShared);
      Check(set == BtbSet(Pc(window1, 0), 1, kModeShared), "the two threads' windows do not share a set");
      int found = 0;
      for (int way = 0; way < kBtbWays; ++way) {
        const BtbEntry& e = model_.btb_entry(set, way);
        if (!e.valid) continue;
        found += (e.ctx.tid == 0 && (e.slot == 2 || e.slot == 10)) || (e.ctx.tid == 1 && e.slot == 4);
      }
      Check(found == 3, "shared set " + Hex(set) + " holds " + std::to_string(found) + " of the three jumps");
      ++checks_;
    });
  }

 private:
  uint64_t window_ = 0;
  uint64_t far_ = 0;
  uint16_t second_ = 0;
  uint64_t mispredicts_ = 0;
  uint64_t mispredicts1_ = 0;
};

// Snoops of thread 0 that teach a producer-to-consumer link in two rounds and launch a chain from
// the producer in the third, and the load port of that chain, whose one load waits for an answer
class ProducerChain {
 public:
  // Draw the consumer's object and offset and the producer's address
  void Draw(std::mt19937_64& rng) {
    object_ = 0x80200000ULL + (rng() % 0x100) * 0x40;
    offset_ = static_cast<uint16_t>(8 * (1 + rng() % 6));
    producer_addr_ = 0x80300000ULL + (rng() % 0x100) * 8;
  }

  // Snoop the producer, and in the first two rounds the consumer, from this in-flight block
  void OnTransfer(uint64_t now, const FetchOut& f, uint64_t loop, uint64_t transfers) {
    if (rounds_ >= 3 || transfers < 24 || now < next_round_) return;
    SnoopIn producer;
    producer.valid = true;
    producer.tid = 0;
    producer.fsn = f.fsn;
    producer.pc = Pc(loop, 0);
    producer.addr = producer_addr_;
    producer.imm = 0;
    producer.size = 3;
    producer.value = object_;
    snoops_.push_back({now + 1, producer});
    if (rounds_ < 2) {
      SnoopIn consumer = producer;
      consumer.pc = Pc(loop, 2);
      consumer.addr = ConsumerAddress();
      consumer.imm = offset_;
      consumer.value = 0x80400000ULL;
      snoops_.push_back({now + 2, consumer});
    }
    ofsn_ = f.fsn;
    ++rounds_;
    next_round_ = now + 40;
  }

  void Drive(uint64_t now, PortsIn& in) {
    while (!snoops_.empty() && snoops_.front().first <= now) {
      in.snoop[0] = snoops_.front().second;
      snoops_.pop_front();
    }
    in.pcl_req_ready = ready_;
    if (response_) {
      in.pcl_rsp_valid = true;
      in.pcl_rsp_tag = tag_;
      in.pcl_rsp_status = 0;
      in.pcl_rsp_data = 0x80500000ULL;
      response_ = false;
    }
  }

  // Take the chain's load and hold the port low again, true in the cycle of the transfer
  bool Observe(const PortsIn& in, const PortsOut& out) {
    if (!(in.pcl_req_ready && out.pcl_req.valid)) return false;
    tag_ = out.pcl_req.tag;
    transferred_ = true;
    ready_ = false;
    return true;
  }

  // All three rounds of snoops sent
  bool Taught() const { return rounds_ == 3 && snoops_.empty(); }

  // Launch once more from the producer
  void Relaunch() {
    rounds_ = 2;
    transferred_ = false;
  }

  void Accept() { ready_ = true; }
  void Answer() { response_ = true; }
  bool transferred() const { return transferred_; }
  uint16_t ofsn() const { return ofsn_; }
  uint8_t tag() const { return tag_; }
  uint64_t ConsumerAddress() const { return object_ + offset_; }

 private:
  uint64_t object_ = 0;
  uint16_t offset_ = 0;
  uint64_t producer_addr_ = 0;
  std::deque<std::pair<uint64_t, SnoopIn>> snoops_;
  int rounds_ = 0;
  uint64_t next_round_ = 0;
  uint16_t ofsn_ = 0;
  bool ready_ = false;
  bool response_ = false;
  bool transferred_ = false;
  uint8_t tag_ = 0;
};

// A chain whose load is never answered lives until its thread's tail enters the quarter of the FSN
// range that holds its O FSN, and the wraparound scrub aborts it with no redirect around
class ScrubAbortScenario : public Scenario {
 public:
  ScrubAbortScenario(uint64_t seed, const BpuModel& model) : Scenario("chain_scrub_abort", seed, model) {
    loop_ = 0x61000 + (rng_() % 0x100) * 4;
    core_.thread(0).program.Add(Pc(loop_, 4), kBrJal, Pc(loop_, 0));
    core_.retire_latency = 8 + rng_() % 6;
    chain_.Draw(rng_);
  }

 protected:
  void Step() override {
    if (now_ == 0) core_.Start(0, Pc(loop_, 0), kUser, kAsidA);
    tail_older_ = tail_before_;
    tail_before_ = tail_start_;
    tail_start_ = model_.tail(0);
    const uint32_t launched = model_.counter(0, kCntChainLaunched);
    const uint32_t aborted = model_.counter(0, kCntChainAborted);
    switch (step_) {
      case 0:
        // Teach the producer-to-consumer link in two rounds, then launch from the producer
        if (chain_.Taught()) {
          launch_wait_ = now_ + 20;
          Next(1);
        }
        break;
      case 1:
        if (launched == 1) {
          Check(model_.pce().chain(0).Valid() && model_.pce().chain(0).ofsn == chain_.ofsn(),
                "the launched chain is not the producer's of FSN " + std::to_string(chain_.ofsn()));
          chain_.Accept();
          Next(2);
        } else if (now_ > launch_wait_) {
          Fail("no chain launched after the third producer load (launched " + std::to_string(launched) + ")");
        }
        break;
      case 2:
        // Hold the response while thread 0 runs until the scrub of the chain's quarter
        if (chain_.transferred()) Next(3);
        break;
      case 3:
        if (aborted > 0) {
          OnAbort();
          Next(4);
        } else if (core_.thread(0).transfers > 0x10000 + 4096) {
          Fail("the chain of FSN " + std::to_string(chain_.ofsn()) + " was not aborted after " +
               std::to_string(core_.thread(0).transfers) + " blocks");
        }
        break;
      case 4:
        // Answer the aborted chain's load late, then read the counters back
        if (now_ == abort_cycle_ + 6) {
          chain_.Answer();
        } else if (now_ == abort_cycle_ + 10) {
          Check(!model_.pce().chain(chain_.tag()).Valid(), "the aborted chain kept its entry after its response");
          ReadCounters(1, 0, 1, [this]() { Next(5); });
          Next(40);
        }
        break;
      case 5:
        // Launch again from the producer: the freed entry takes the chain, which ends without a result
        chain_.Relaunch();
        Next(6);
        break;
      case 6:
        if (chain_.Taught()) {
          launch_wait_ = now_ + 20;
          Next(7);
        }
        break;
      case 7:
        if (launched == 2) {
          chain_.Accept();
          Next(8);
        } else if (now_ > launch_wait_) {
          Fail("no chain launched by the producer load after the scrub");
        }
        break;
      case 8:
        if (chain_.transferred() && now_ == transfer_cycle_ + 3) chain_.Answer();
        if (chain_.transferred() && now_ == transfer_cycle_ + 20) {
          Check(model_.pce().Idle(), "the engine is not idle after the second chain's response");
          ReadCounters(2, 0, 1, [this]() { finished_ = true; });
          Next(40);
        }
        break;
      default:
        break;
    }
  }

  void OnTransfer(const FetchOut& f) override { chain_.OnTransfer(now_, f, loop_, core_.thread(0).transfers); }

  void OnDrive(PortsIn& in) override { chain_.Drive(now_, in); }

  void OnCycle(const PortsIn& in, const PortsOut& out) override {
    if (!chain_.Observe(in, out)) return;
    Check(out.pcl_req.tid == 0 && out.pcl_req.addr == (chain_.ConsumerAddress() >> 3),
          "pre-computation request of thread " + std::to_string(out.pcl_req.tid) + " at " + Hex(out.pcl_req.addr << 3) +
              ", expected the consumer's address " + Hex(chain_.ConsumerAddress()));
    transfer_cycle_ = now_;
  }

  std::string Details() const override {
    std::ostringstream s;
    s << "chain O FSN " << chain_.ofsn() << " tag " << int(chain_.tag());
    if (abort_cycle_ != 0) s << ", aborted in cycle " << abort_cycle_;
    return s.str();
  }

 private:
  // The abort, seen in the cycle after it, comes in the first cycle that starts with the tail at
  // 0xFFFF, and no redirect of the thread is near
  void OnAbort() {
    abort_cycle_ = now_;
    Check(chain_.ofsn() >> 14 == 0 && tail_before_ == 0xFFFF && tail_older_ != 0xFFFF,
          "chain of FSN " + std::to_string(chain_.ofsn()) + " aborted in a cycle that starts with tail " +
              std::to_string(tail_before_) + " after tail " + std::to_string(tail_older_) +
              ", expected the first cycle with tail 65535, whose next block ends quarter 3");
    for (const SentRedirect& r : core_.redirects()) {
      Check(r.tid != 0 || r.cycle + 8 < now_, "a redirect of thread 0 in cycle " + std::to_string(r.cycle) + " is near the abort");
    }
    const PrecomputeEngine::Chain& chain = model_.pce().chain(chain_.tag());
    Check(chain.Valid() && chain.aborted && chain.outstanding,
          "the aborted chain with its load outstanding does not keep its entry until the response");
  }

  // Read the chain counters and ERR, which the harness compares with the model, and check them
  void ReadCounters(uint32_t launched, uint32_t completed, uint32_t aborted, std::function<void()> done) {
    ReadRegisters({CounterOffset(0, kCntChainLaunched), CounterOffset(0, kCntChainCompleted),
                   CounterOffset(0, kCntChainAborted), CounterOffset(0, kCntPclRspDropped), kRegErr},
                  [this, launched, completed, aborted, done](const std::vector<uint32_t>& v) {
                    Check(v[0] == launched && v[1] == completed && v[2] == aborted && v[3] == 0 && v[4] == 0,
                          "chain counters launched " + std::to_string(v[0]) + " completed " + std::to_string(v[1]) +
                              " aborted " + std::to_string(v[2]) + " responses dropped " + std::to_string(v[3]) +
                              " ERR " + Hex(v[4]) + ", expected " + std::to_string(launched) + ", " +
                              std::to_string(completed) + ", " + std::to_string(aborted) + ", 0 and 0");
                    done();
                  });
  }

  uint64_t loop_ = 0;
  ProducerChain chain_;
  uint64_t launch_wait_ = 0;
  uint64_t transfer_cycle_ = 0;
  uint64_t abort_cycle_ = 0;
  uint16_t tail_start_ = 0;
  uint16_t tail_before_ = 0;
  uint16_t tail_older_ = 0;
};

// A chain whose load returns while urgent learning holds the shared dependence port. The port
// goes to the chain in the first cycle g without urgency, the link read decides at the end of g+1,
// and the step load is presented in g+3.
class ReadaheadUrgentScenario : public Scenario {
 public:
  ReadaheadUrgentScenario(uint64_t seed, const BpuModel& model) : Scenario("readahead_urgent", seed, model) {
    loop_ = 0x62000 + (rng_() % 0x100) * 4;
    core_.thread(0).program.Add(Pc(loop_, 4), kBrJal, Pc(loop_, 0));
    core_.retire_latency = 8 + rng_() % 6;
    object_ = 0x80200000ULL + (rng_() % 0x100) * 0x40;
    first_offset_ = static_cast<uint16_t>(8 * (1 + rng_() % 6));
    second_offset_ = static_cast<uint16_t>(8 * (1 + rng_() % 6));
    first_value_ = 0x80600000ULL + (rng_() % 0x100) * 0x40;
    second_value_ = 0x80700000ULL + (rng_() % 0x100) * 0x40;
    producer_addr_ = 0x80300000ULL + (rng_() % 0x100) * 8;
    for (int slot = 0; slot < 3; ++slot) busy_sets_[slot] = DepHash(Pc(loop_, slot)) & 63;
  }

 protected:
  void Step() override {
    if (now_ == 0) core_.Start(0, Pc(loop_, 0), kUser, kAsidA);
    switch (step_) {
      case 0:
        // Teach the producer-to-first and first-to-second links to conf 2, 40 cycles apart
        if (core_.thread(0).transfers >= 24 && now_ >= next_round_) {
          ScheduleTeach(now_ + 1);
          next_round_ = now_ + 40;
          if (++teach_rounds_ == 2) Next(1);
        }
        break;
      case 1:
        if (now_ >= next_round_) Next(2);
        break;
      case 2:
        // Flood learning on both lanes, with the producer on lane 0 in the fifth cycle
        ScheduleRound(now_ + 1, 10 + 2 * rounds_);
        round_start_ = now_;
        Next(3);
        break;
      case 3:
        if (now_ > round_start_ + 400) Fail("round " + std::to_string(rounds_) + " did not end within 400 cycles");
        if (schedule_.empty() && round_end_ != 0 && now_ > round_end_ + 4 && model_.pce().Idle() &&
            model_.dependence().learn_queue(0).count == 0) {
          EndRound();
        }
        break;
      default:
        break;
    }
  }

  void OnTransfer(const FetchOut& f) override { fsn_ = f.fsn; }

  void OnDrive(PortsIn& in) override {
    while (!schedule_.empty() && schedule_.front().cycle <= now_) {
      const Planned& planned = schedule_.front();
      for (int lane = 0; lane < kSnoopLanes; ++lane) {
        if (!planned.valid[lane]) continue;
        in.snoop[lane] = planned.snoop[lane];
        in.snoop[lane].fsn = fsn_;
      }
      schedule_.pop_front();
    }
    in.pcl_req_ready = true;
    if (!responses_.empty() && responses_.front().first <= now_) {
      in.pcl_rsp_valid = true;
      in.pcl_rsp_tag = responses_.front().second.first;
      in.pcl_rsp_status = 0;
      in.pcl_rsp_data = responses_.front().second.second;
      responses_.pop_front();
    }
  }

  void OnCycle(const PortsIn& in, const PortsOut& out) override {
    // Answer each load one cycle after its transfer
    if (in.pcl_req_ready && out.pcl_req.valid) {
      const uint64_t addr = out.pcl_req.addr << 3;
      uint64_t data = 0;
      if (addr == object_ + first_offset_) {
        data = first_value_;
        tag_ = out.pcl_req.tag;
        first_sent_ = true;
      } else if (addr == first_value_ + second_offset_) {
        data = second_value_;
        Check(out.pcl_req.tag == tag_, "step load of tag " + std::to_string(out.pcl_req.tag) + ", expected " +
                                           std::to_string(tag_));
        if (grant_ != 0) {
          Check(now_ == grant_ + 3, "step load presented in cycle " + std::to_string(now_) +
                                        ", expected g+3 for the shared-port grant in cycle " + std::to_string(grant_));
          ++timed_steps_;
        }
        step_sent_ = true;
      }
      responses_.push_back({now_ + 1, {out.pcl_req.tag, data}});
    }
    if (step_ != 3 || !first_sent_ || step_sent_) return;

    // Follow the chain: its value held while learning is urgent, then its grant
    const PrecomputeEngine::Chain& chain = model_.pce().chain(tag_);
    const bool holding = chain.Valid() && chain.phase == PrecomputeEngine::Phase::kHoldValue;
    if (holding && chain.need_read && model_.dependence().learn_queue(0).count >= 4) ++urgent_holds_;
    const PrecomputeEngine::LinkRead& read = model_.pce().link_read();
    if (holding && read.valid && read.chain == tag_ && urgent_holds_ > 0 && grant_ == 0) grant_ = now_;
  }

  std::string Details() const override {
    std::ostringstream s;
    s << "rounds " << rounds_ << ", urgent holds " << urgent_holds_total_ << ", timed steps " << timed_steps_;
    return s.str();
  }

 private:
  struct Planned {
    uint64_t cycle = 0;
    std::array<bool, kSnoopLanes> valid{};
    std::array<SnoopIn, kSnoopLanes> snoop{};
  };

  static SnoopIn Load(uint64_t pc, uint64_t addr, uint16_t imm, uint64_t value) {
    SnoopIn snoop;
    snoop.valid = true;
    snoop.tid = 0;
    snoop.pc = pc;
    snoop.addr = addr;
    snoop.imm = imm;
    snoop.size = 3;
    snoop.value = value;
    return snoop;
  }

  SnoopIn Producer() const {
    return Load(Pc(loop_, 0), producer_addr_ + 0x100ULL * rounds_ * rounds_, 0, object_);
  }

  // Producer, first and second load in three cycles
  void ScheduleTeach(uint64_t cycle) {
    Planned planned;
    planned.cycle = cycle;
    planned.valid[0] = true;
    planned.snoop[0] = Producer();
    schedule_.push_back(planned);
    planned.cycle = cycle + 1;
    planned.snoop[0] = Load(Pc(loop_, 1), object_ + first_offset_, first_offset_, first_value_);
    schedule_.push_back(planned);
    planned.cycle = cycle + 2;
    planned.snoop[0] = Load(Pc(loop_, 2), first_value_ + second_offset_, second_offset_, second_value_);
    schedule_.push_back(planned);
  }

  // Flood loads, each based on the value of the load before it, so that every one gives a request.
  // Their PCs stay off the sets of the chain's links.
  SnoopIn Flood() {
    uint64_t pc = 0;
    do {
      pc = Pc(0xA4000 + rng_() % 0x400, static_cast<unsigned>(2 * (rng_() % 8)));
    } while (std::find(busy_sets_.begin(), busy_sets_.end(), DepHash(pc) & 63) != busy_sets_.end());
    const uint64_t value = 0x80800000ULL + 8 * (rng_() % 0x10000);
    const SnoopIn snoop = Load(pc, flood_value_ + 8, 8, value);
    flood_value_ = value;
    return snoop;
  }

  void ScheduleRound(uint64_t cycle, int length) {
    for (int i = 0; i < length; ++i) {
      Planned planned;
      planned.cycle = cycle + static_cast<uint64_t>(i);
      planned.valid = {true, true};
      planned.snoop[0] = i == 4 ? Producer() : Flood();
      planned.snoop[1] = Flood();
      schedule_.push_back(planned);
    }
    round_end_ = cycle + static_cast<uint64_t>(length);
  }

  void EndRound() {
    Check(first_sent_ && step_sent_, "round " + std::to_string(rounds_) + ": the chain's loads were not both sent");
    Check(urgent_holds_ > 0 && grant_ != 0,
          "round " + std::to_string(rounds_) + ": the chain's value was never held while learning was urgent");
    urgent_holds_total_ += urgent_holds_;
    urgent_holds_ = 0;
    grant_ = 0;
    first_sent_ = false;
    step_sent_ = false;
    round_end_ = 0;
    if (++rounds_ == 4) {
      Check(timed_steps_ == 4, "only " + std::to_string(timed_steps_) + " step loads timed");
      finished_ = true;
    } else {
      Next(2);
    }
  }

  uint64_t loop_ = 0;
  uint64_t object_ = 0;
  uint16_t first_offset_ = 0;
  uint16_t second_offset_ = 0;
  uint64_t first_value_ = 0;
  uint64_t second_value_ = 0;
  uint64_t producer_addr_ = 0;
  std::array<int, 3> busy_sets_{};
  uint64_t flood_value_ = 0x80900000ULL;
  uint16_t fsn_ = 0;
  std::deque<Planned> schedule_;
  std::deque<std::pair<uint64_t, std::pair<uint8_t, uint64_t>>> responses_;
  int teach_rounds_ = 0;
  uint64_t next_round_ = 0;
  int rounds_ = 0;
  uint64_t round_start_ = 0;
  uint64_t round_end_ = 0;
  uint8_t tag_ = 0;
  bool first_sent_ = false;
  bool step_sent_ = false;
  uint64_t grant_ = 0;
  int urgent_holds_ = 0;
  int urgent_holds_total_ = 0;
  int timed_steps_ = 0;
};

// Start redirects presented in the last cycles before the first prediction slot, after a redirect,
// a retire record and a snoop presented in the last reset cycle, which the input registers discard
class PortRegisterResetScenario : public Scenario {
 public:
  PortRegisterResetScenario(uint64_t seed, const BpuModel& model) : Scenario("port_register_reset", seed, model) {
    start_cycle_ = kWalkCycles - 3 + (seed & 1);
    region_ = 0x85000 + (rng_() % 0x40) * 0x40;
    const uint64_t region = region_;
    core_.thread(0).program.rule = [region](uint64_t pc, Branch& branch) {
      const uint64_t window = PcWindow(pc);
      if (window < region || window >= region + kWindows || PcSlot(pc) != 4 + 2 * (window % 5)) return false;
      branch.type = kBrJal;
      branch.target = Pc(window + 1 == region + kWindows ? region : window + 1, 0);
      return true;
    };
    core_.retire_latency = 6;
  }

 protected:
  static constexpr uint64_t kWindows = 48;
  static constexpr uint64_t kRetireTarget = 400;

  void OnReset(uint64_t cycle, PortsIn& in) override {
    if (cycle + 1 != kResetCycles) return;

    // Present a start, a mispredict, a block-end record and a snoop of thread 0 in the last reset cycle
    in.ex_redirect.valid = true;
    in.ex_redirect.kind = kRedirStart;
    in.ex_redirect.pc = Pc(region_ + 0x400, 0);
    in.ex_redirect.asid = kAsidA;
    in.pd_redirect.valid = true;
    in.pd_redirect.fsn = 0;
    in.pd_redirect.slot = 3;
    in.pd_redirect.taken = true;
    in.pd_redirect.type = kBrJal;
    in.pd_redirect.pc = Pc(region_ + 0x500, 0);
    in.retire[0].valid = true;
    in.retire[0].fsn = 0;
    in.retire[0].slot = 14;
    in.retire[0].block_end = true;
    in.snoop[0].valid = true;
    in.snoop[0].fsn = 0;
    in.snoop[0].pc = Pc(region_, 2);
    in.snoop[0].addr = 0x80100000ULL;
    in.snoop[0].size = 3;
    in.snoop[0].value = 0x80200000ULL;
  }

  void Step() override {
    // Start thread 0 in one of cycles 2045 and 2046 and thread 1, which single-thread mode drops, in the other
    if (now_ == start_cycle_) core_.Start(0, Pc(region_, 0), kUser, kAsidA);
    if (now_ == 2 * kWalkCycles - 5 - start_cycle_) core_.Start(1, Pc(region_ + 0x200, 0), kUser, kAsidB);
    if (step_ == 0 && core_.thread(0).retired_blocks >= kRetireTarget) {
      core_.thread(0).hold_retire = true;
      ReadRegisters({kRegErr, CounterOffset(0, kCntErrors), CounterOffset(0, kCntSnoopsDropped),
                     CounterOffset(1, kCntInputsDropped), CounterOffset(0, kCntRedirStart),
                     CounterOffset(0, kCntRedirExecute)},
                    [this](const std::vector<uint32_t>& v) {
                      Check(v[0] == 0 && v[1] == 0, "ERR " + Hex(v[0]) + ", errors " + std::to_string(v[1]) +
                                                        ": an input of the last reset cycle acted");
                      Check(v[2] == 0, "snoops_dropped " + std::to_string(v[2]) + ": the reset cycle's snoop acted");
                      Check(v[3] == 1, "inputs_dropped of thread 1 " + std::to_string(v[3]) +
                                           ", expected its one start in single-thread mode");
                      Check(v[4] == 1, "redir_start " + std::to_string(v[4]) + ", expected the one start after reset");
                      Check(v[5] > 0, "no mispredict accepted");
                      finished_ = true;
                    });
      Next(1);
    }
  }

  void OnCycle(const PortsIn&, const PortsOut& out) override {
    if (first_fetch_ != 0 || !out.fetch.valid) return;
    first_fetch_ = now_;
    const uint64_t expected = start_cycle_ + 7;
    Check(now_ == expected && out.fetch.tid == 0 && out.fetch.fsn == 0 && out.fetch.pc == Pc(region_, 0),
          "first fetch request " + Describe(out.fetch) + " in cycle " + std::to_string(now_) + ", expected FSN 0 at " +
              Hex(Pc(region_, 0)) + " in cycle " + std::to_string(expected) + " for the start presented in cycle " +
              std::to_string(start_cycle_));
  }

  std::string Details() const override {
    return "start in cycle " + std::to_string(start_cycle_) + ", first request in cycle " + std::to_string(first_fetch_);
  }

 private:
  uint64_t start_cycle_ = 0;
  uint64_t region_ = 0;
  uint64_t first_fetch_ = 0;
};

// Every block of a straight stream ends in a taken jump that the empty BTB misses, so each one is
// truncated by a mispredict, and the core retires the new end in the very next cycle. Then a
// block-end record and a mispredict of that same block go out in one cycle.
class RetireAfterRedirectScenario : public Scenario {
 public:
  RetireAfterRedirectScenario(uint64_t seed, const BpuModel& model) : Scenario("retire_after_redirect", seed, model) {
    region_ = 0x100000 + (rng_() % 0x40) * 0x1000;
    const uint64_t region = region_;
    core_.thread(0).program.rule = [region](uint64_t pc, Branch& branch) {
      const uint64_t window = PcWindow(pc);
      if (window < region || PcSlot(pc) != 2 * (1 + window % 6)) return false;
      branch.type = kBrJal;
      branch.target = Pc(window + 1 + window % 2, 0);
      return true;
    };
    core_.retire_latency = 1;
    core_.redirect_latency = 2 + rng_() % 3;
  }

 protected:
  static constexpr uint64_t kTarget = 60;

  void Step() override {
    if (now_ == 0) core_.Start(0, Pc(region_, 0), kUser, kAsidA);
    switch (step_) {
      case 0:
        if (next_to_end_ >= kTarget) {
          ReadRegisters({kRegErr, CounterOffset(0, kCntErrors)}, [this](const std::vector<uint32_t>& v) {
            Check(v[0] == 0 && v[1] == 0, "ERR " + Hex(v[0]) + ", errors " + std::to_string(v[1]) +
                                              " after records sent right behind their mispredicts");
            Next(2);
          });
          Next(1);
        }
        Check(now_ < kWalkCycles + 20000, "only " + std::to_string(next_to_end_) +
                                              " block ends retired in the cycle after their mispredict");
        break;
      case 2:
        TryInject();
        break;
      case 3:
        if (now_ == inject_cycle_ + 8) {
          ReadRegisters({kRegErr, CounterOffset(0, kCntErrors)}, [this](const std::vector<uint32_t>& v) {
            Check(v[0] == 0x1 && v[1] == 1, "ERR " + Hex(v[0]) + ", errors " + std::to_string(v[1]) +
                                                ": a mispredict of a block freed in its own cycle must be dropped "
                                                "with redirect_range alone");
            finished_ = true;
          });
          Next(4);
        }
        break;
      default:
        break;
    }
  }

  void OnCycle(const PortsIn& in, const PortsOut&) override {
    // Count a block-end record presented in the cycle after a mispredict at the same position
    for (const RetireIn& rec : in.retire) {
      for (const RedirectIn& r : last_) {
        if (rec.valid && rec.block_end && r.valid && r.kind == kRedirMispredict && rec.tid == r.tid &&
            rec.fsn == r.fsn && rec.slot == r.slot) {
          ++next_to_end_;
        }
      }
    }
    last_ = {in.pd_redirect, in.ex_redirect};
  }

  std::string Details() const override {
    std::ostringstream s;
    s << "block ends after their mispredict " << next_to_end_;
    if (inject_cycle_ != 0) s << ", injection in cycle " << inject_cycle_;
    return s.str();
  }

 private:
  // Send the head's block-end record and a mispredict of its block in one cycle
  void TryInject() {
    const Core::Thread& t = core_.thread(0);
    if (t.records.empty() || t.head_partly_retired || !t.records.front().rec.block_end ||
        t.records.front().ready > now_) {
      return;
    }
    const RetireIn& rec = t.records.front().rec;
    Core::Injection injection;
    injection.valid = true;
    injection.dropped = true;
    injection.lane_tid = {0, -1};
    injection.ex.valid = true;
    injection.ex.kind = kRedirMispredict;
    injection.ex.tid = 0;
    injection.ex.fsn = rec.fsn;
    injection.ex.slot = rec.slot;
    injection.ex.type = kBrJal;
    injection.ex.taken = true;
    injection.ex.pc = Pc(region_ + 0x800, 0);
    injection.ex.priv = t.priv;
    injection.ex.asid = t.asid;
    core_.Inject(injection);
    inject_cycle_ = now_;
    Next(3);
  }

  uint64_t region_ = 0;
  uint64_t next_to_end_ = 0;
  std::array<RedirectIn, 2> last_{};
  uint64_t inject_cycle_ = 0;
};

// Thread 0's tail parks at 0xFFFF with a chain of quarter 0 in flight, whose scrub must come in
// the first parked cycle, before the block 0xFFFF is written. Later both threads park at 0x3FFF
// and scrub in the same cycles.
class ScrubTailParkedScenario : public Scenario {
 public:
  ScrubTailParkedScenario(uint64_t seed, const BpuModel& model) : Scenario("scrub_tail_parked", seed, model) {
    for (int tid = 0; tid < kThreads; ++tid) {
      loop_[tid] = 0x63000 + (rng_() % 0x100) * 4 + 0x1000 * static_cast<uint64_t>(tid);
      core_.thread(tid).program.Add(Pc(loop_[tid], 4), kBrJal, Pc(loop_[tid], 0));
    }
    core_.retire_latency = 8 + rng_() % 6;
    chain_.Draw(rng_);
  }

 protected:
  static constexpr uint16_t kShare = 32;
  static constexpr uint64_t kParkCycles = 400;

  void Step() override {
    if (now_ == 0) core_.Start(0, Pc(loop_[0], 0), kUser, kAsidA);
    if (now_ == 1) RequestMode(kModeShared);
    PollStatus();
    CheckModeBound();
    std::array<uint16_t, kThreads> tail{};
    for (int tid = 0; tid < kThreads; ++tid) tail[tid] = model_.tail(tid);
    const uint32_t aborted = model_.counter(0, kCntChainAborted);
    switch (step_) {
      case 0:
        // Teach the producer-to-consumer link in two rounds, then launch from the producer
        if (chain_.Taught()) {
          launch_wait_ = now_ + 20;
          Next(1);
        }
        break;
      case 1:
        if (model_.counter(0, kCntChainLaunched) == 1) {
          Check(chain_.ofsn() >> 14 == 0,
                "chain launched from FSN " + std::to_string(chain_.ofsn()) + ", outside quarter 0");
          chain_.Accept();
          Next(2);
        } else if (now_ > launch_wait_) {
          Fail("no chain launched after the third producer load");
        }
        break;
      case 2:
        // Hold the chain's response and stop retiring 32 blocks short of 0xFFFF
        if (chain_.transferred() && Dist(core_.thread(0).head, 0xFFFF - kShare) < 0x8000) {
          core_.thread(0).stop_valid = true;
          core_.thread(0).stop_fsn = 0xFFFF - kShare;
          Next(3);
        }
        break;
      case 3:
        if (tail[0] == 0xFFFF) {
          park_cycle_ = now_;
          aborted_before_ = aborted;
          Next(4);
        }
        Check(aborted == 0, "the chain of FSN " + std::to_string(chain_.ofsn()) + " was aborted with tail " +
                                std::to_string(tail[0]) + ", before the tail reached 0xFFFF");
        break;
      case 4:
        // The scrub of quarter 0 aborts the chain at the end of the first parked cycle
        Check(tail[0] == 0xFFFF, "thread 0's tail left 0xFFFF while parked");
        if (now_ == park_cycle_ + 1) {
          Check(aborted == aborted_before_ + 1, "chain of FSN " + std::to_string(chain_.ofsn()) +
                                                    " not aborted in the first cycle that starts with tail 0xFFFF");
          const PrecomputeEngine::Chain& chain = model_.pce().chain(chain_.tag());
          Check(chain.Valid() && chain.aborted && chain.outstanding, "the aborted chain does not hold its tag");
        }
        if (now_ == park_cycle_ + kParkCycles) {
          ReadRegisters({CounterOffset(0, kCntChainLaunched), CounterOffset(0, kCntChainAborted), kRegErr},
                        [this](const std::vector<uint32_t>& v) {
                          Check(model_.tail(0) == 0xFFFF, "thread 0 no longer parked at the counter read");
                          Check(v[0] == 1 && v[1] == 1 && v[2] == 0,
                                "launched " + std::to_string(v[0]) + " aborted " + std::to_string(v[1]) + " ERR " +
                                    Hex(v[2]) + " while parked at 0xFFFF, expected 1, 1 and 0");
                          chain_.Answer();
                          Next(6);
                        });
          Next(5);
        }
        break;
      case 6:
        // Release thread 0, start thread 1 and park both at 0x3FFF
        for (int tid = 0; tid < kThreads; ++tid) {
          core_.thread(tid).stop_valid = true;
          core_.thread(tid).stop_fsn = 0x3FFF - kShare;
        }
        core_.Start(1, Pc(loop_[1], 0), kUser, kAsidB);
        Next(7);
        break;
      case 7:
        if (tail[0] == 0x3FFF && tail[1] == 0x3FFF) {
          both_cycle_ = now_;
          Next(8);
        }
        break;
      case 8:
        Check(tail[0] == 0x3FFF && tail[1] == 0x3FFF, "a thread left 0x3FFF while both were parked");
        if (now_ == both_cycle_ + kParkCycles) {
          ReadRegisters({CounterOffset(0, kCntChainAborted), CounterOffset(1, kCntChainAborted), kRegErr,
                         CounterOffset(0, kCntErrors), CounterOffset(1, kCntErrors)},
                        [this](const std::vector<uint32_t>& v) {
                          Check(v[0] == 1 && v[1] == 0 && v[2] == 0 && v[3] == 0 && v[4] == 0,
                                "aborted " + std::to_string(v[0]) + " and " + std::to_string(v[1]) + ", ERR " + Hex(v[2]) +
                                    ", errors " + std::to_string(v[3]) + " and " + std::to_string(v[4]) +
                                    " with both threads parked");
                          finished_ = true;
                        });
          Next(9);
        }
        break;
      default:
        break;
    }
    Check(core_.thread(0).transfers < 0x18000, "thread 0 ran past 98,304 blocks");
  }

  void OnTransfer(const FetchOut& f) override {
    // Teach from thread 0's blocks once the thread runs in shared mode
    if (f.tid != 0 || !mode_.completed) return;
    chain_.OnTransfer(now_, f, loop_[0], core_.thread(0).transfers);
  }

  void OnDrive(PortsIn& in) override { chain_.Drive(now_, in); }

  void OnCycle(const PortsIn& in, const PortsOut& out) override { chain_.Observe(in, out); }

  std::string Details() const override {
    std::ostringstream s;
    s << "chain O FSN " << chain_.ofsn() << ", tails " << model_.tail(0) << " and " << model_.tail(1);
    if (park_cycle_ != 0) s << ", parked at 0xFFFF from cycle " << park_cycle_;
    if (both_cycle_ != 0) s << ", both parked at 0x3FFF from cycle " << both_cycle_;
    return s.str();
  }

 private:
  static uint16_t Dist(uint16_t from, uint16_t to) { return static_cast<uint16_t>(to - from); }

  std::array<uint64_t, kThreads> loop_{};
  ProducerChain chain_;
  uint64_t launch_wait_ = 0;
  uint64_t park_cycle_ = 0;
  uint32_t aborted_before_ = 0;
  uint64_t both_cycle_ = 0;
};

// List walk of one thread: the loop loads an object's vtable pointer (V) and function pointer (F),
// calls the function and loads the next pointer (O), whose load links to itself. Every loop
// instruction runs on the correct path only, and each load is snooped two cycles after the
// transfer of its block. The walk also holds the memory that the pre-computation loads read.
class ListWalk {
 public:
  static constexpr int kTypes = 4;
  static constexpr int kNodes = 61;
  static constexpr unsigned kSlotV = 0;
  static constexpr unsigned kSlotF = 2;
  static constexpr unsigned kSlotCall = 4;
  static constexpr unsigned kSlotO = 6;
  static constexpr unsigned kSlotJal = 8;
  static constexpr uint16_t kNextOffset = 16;
  static constexpr uint16_t kFunctionOffset = 8;
  static constexpr uint64_t kBody = 12;  // blocks per called function, so that a lookahead chain ends in time
  static constexpr std::array<uint64_t, kTypes> kRuler{{0, 1, 3, 7}};
  static constexpr uint64_t kCondHop = 1;
  static constexpr unsigned kSlotCondJal = 6;

  // Place the loop, the functions and the vtables of thread tid, and install the program. With
  // conditionals set, the second block of every function holds two conditionals whose
  // directions follow the iteration count with periods 2 and 3.
  // A second walk keeps the loads and the call of its loop off the first walk's dependence sets
  // and PBT entries in every mode, so that the two never evict each other's links and results.
  // With share_with set instead, the load at share_slot goes to the dependence set of the other
  // walk's F load.
  ListWalk(int tid, std::mt19937_64& rng, Program& program, bool conditionals = false,
           const ListWalk* apart_from = nullptr, uint64_t body = kBody, const ListWalk* share_with = nullptr,
           unsigned share_slot = kSlotF)
      : tid_(tid), conditionals_(conditionals) {
    const uint64_t code = 0x2000 * static_cast<uint64_t>(tid);
    const uint64_t data = 0x200000ULL * static_cast<uint64_t>(tid);
    const auto shares_f = [&]() {
      return ((DepHash(Pc(loop_, share_slot)) ^ DepHash(Pc(share_with->loop_, kSlotF))) & 0x3F) == 0;
    };
    do {
      loop_ = 0x66000 + code + (rng() % 0x100) * 4;
    } while ((apart_from != nullptr && SharesSets(*apart_from)) || (share_with != nullptr && !shares_f()));
    for (int type = 0; type < kTypes; ++type) {
      function_[type] = 0x6A000 + code + static_cast<uint64_t>(type) * 0x40 + rng() % 0x20;
      vtable_[type] = 0x80400000ULL + data + kRuler[type] * 0x1000;
      for (uint64_t hop = 0; hop + 1 < body; ++hop) {
        const unsigned slot = conditionals && hop == kCondHop ? kSlotCondJal : 0;
        program.Add(Pc(function_[type] + hop, slot), kBrJal, Pc(function_[type] + hop + 1, 0));
      }
      program.Add(Pc(function_[type] + body - 1, 0), kBrRet, Pc(loop_, kSlotO));
    }
    program.Add(Pc(loop_, kSlotJal), kBrJal, Pc(loop_, kSlotV));
    program.rule = [this](uint64_t pc, Branch& branch) { return Run(pc, branch); };
    data_ = data;
  }

  // Nodes at distinct random addresses, no two neighbouring strides equal, the types of
  // neighbours different
  void PlaceNodes(std::mt19937_64& rng) {
    for (bool done = false; !done;) {
      std::map<uint64_t, bool> taken;
      for (int i = 0; i < kNodes; ++i) {
        uint64_t addr = 0;
        do {
          addr = 0x80800000ULL + data_ + (rng() % 0x8000) * 0x20;
        } while (taken.count(addr) != 0);
        taken[addr] = true;
        node_[i] = addr;
      }
      done = true;
      for (int i = 0; i < kNodes; ++i) {
        const uint64_t first = node_[(i + 1) % kNodes] - node_[i];
        const uint64_t second = node_[(i + 2) % kNodes] - node_[(i + 1) % kNodes];
        done = done && first != second;
      }
    }
    for (int i = 0; i < kNodes; ++i) {
      do {
        type_[i] = static_cast<int>(rng() % kTypes);
      } while ((i > 0 && type_[i] == type_[i - 1]) || (i == kNodes - 1 && type_[i] == type_[0]));
    }
    for (int i = 0; i < kNodes; ++i) {
      memory_[node_[i]] = vtable_[type_[i]];
      memory_[node_[i] + kNextOffset] = node_[(i + 1) % kNodes];
    }
    for (int type = 0; type < kTypes; ++type) memory_[vtable_[type] + kFunctionOffset] = Pc(function_[type], 0) << 1;
  }

  uint64_t entry() const { return Pc(loop_, kSlotV); }
  uint64_t resume() const { return Pc(loop_, kSlotO); }

  bool SharesSets(const ListWalk& other) const {
    for (unsigned mine : {kSlotV, kSlotF, kSlotCall, kSlotO}) {
      for (unsigned theirs : {kSlotV, kSlotF, kSlotCall, kSlotO}) {
        if (((DepHash(Pc(loop_, mine)) ^ DepHash(Pc(other.loop_, theirs))) & 0x3F) == 0) return true;
      }
    }
    return false;
  }
  uint64_t iterations() const { return iteration_; }
  uint64_t used(int kind) const { return used_[kind]; }
  uint64_t results(int kind) const { return results_[kind]; }
  bool Holds(uint64_t addr) const { return memory_.count(addr) != 0; }
  uint64_t Read(uint64_t addr) const { return memory_.at(addr); }
  bool IsNextPointer(uint64_t addr) const {
    for (int i = 0; i < kNodes; ++i) {
      if (addr == node_[i] + kNextOffset) return true;
    }
    return false;
  }

  // Snoop the loads of a transferred correct-path block, and check a used result against the
  // target of the block's own call
  void OnTransfer(uint64_t now, const FetchOut& f, const BpuModel& model, bool check_used,
                  std::deque<std::pair<uint64_t, SnoopIn>>& snoops, uint64_t snoop_delay = 2) {
    for (auto& [snoop, node] : pending_) {
      snoop.fsn = f.fsn;
      snoops.push_back({now + snoop_delay, snoop});
      node_of_load_[{snoop.pc, f.fsn}] = node;
    }
    pending_.clear();
    if (!call_pending_) return;
    call_pending_ = false;
    const PceMeta& pce = model.ftq_entry(tid_, f.fsn).meta.pce;
    if (!pce.used) return;
    if (check_used && pce.target != call_target_) {
      Fail(now, "block " + Describe(f) + " used a " + (pce.lookahead ? "lookahead" : "simple") + " result with target " +
                    Hex(pce.target) + ", its call goes to " + Hex(call_target_));
    }
    ++used_[pce.lookahead ? 1 : 0];
  }

  // Check a result written into the PBT against the node of its O instance
  void CheckResult(uint64_t now, int entry, int kind, const PbtResult& result) {
    const auto it = node_of_load_.find({result.opc, result.ofsn});
    if (it == node_of_load_.end()) {
      Fail(now, "PBT entry " + std::to_string(entry) + " holds a result of O " + Hex(result.opc) + " in FSN " +
                    std::to_string(result.ofsn) + ", which is no load of the walk on the correct path");
    }
    const int call = result.opc == Pc(loop_, kSlotO) ? it->second + 1 : it->second;
    const int node = (call + kind) % kNodes;
    const uint64_t expected = Pc(function_[type_[node]], 0);
    if (result.target != expected) {
      Fail(now, std::string(kind == 0 ? "simple" : "lookahead") + " result of O " + Hex(result.opc) + " FSN " +
                    std::to_string(result.ofsn) + " has target " + Hex(result.target) + ", the call " +
                    (kind == 0 ? "after it" : "one instance later") + " goes to " + Hex(expected));
    }
    ++results_[kind];
  }

 private:
  static SnoopIn Load(int tid, uint64_t pc, uint64_t addr, uint16_t imm, uint64_t value) {
    SnoopIn snoop;
    snoop.valid = true;
    snoop.tid = static_cast<uint8_t>(tid);
    snoop.pc = pc;
    snoop.addr = addr;
    snoop.imm = imm;
    snoop.size = 3;
    snoop.value = value;
    return snoop;
  }

  // Execute one instruction of the walk on the correct path
  bool Run(uint64_t pc, Branch& branch) {
    const int node = static_cast<int>(iteration_ % kNodes);
    if (conditionals_ && PcSlot(pc) <= 2 && PcWindow(pc) == function_[type_[node]] + kCondHop) {
      branch.type = kBrCond;
      branch.target = Pc(PcWindow(pc), kSlotCondJal);
      branch.taken = PcSlot(pc) == 0 ? iteration_ % 2 == 0 : iteration_ % 3 == 0;
      return true;
    }
    const uint64_t object = node_[node];
    if (pc == Pc(loop_, kSlotV)) {
      pending_.push_back({Load(tid_, pc, object, 0, vtable_[type_[node]]), node});
    } else if (pc == Pc(loop_, kSlotF)) {
      const uint64_t table = vtable_[type_[node]];
      pending_.push_back(
          {Load(tid_, pc, table + kFunctionOffset, kFunctionOffset, Pc(function_[type_[node]], 0) << 1), node});
    } else if (pc == Pc(loop_, kSlotCall)) {
      branch.type = kBrIcall;
      branch.target = Pc(function_[type_[node]], 0);
      call_pending_ = true;
      call_target_ = branch.target;
      return true;
    } else if (pc == Pc(loop_, kSlotO)) {
      pending_.push_back({Load(tid_, pc, object + kNextOffset, kNextOffset, node_[(node + 1) % kNodes]), node});
      ++iteration_;
    }
    return false;
  }

  int tid_ = 0;
  bool conditionals_ = false;
  uint64_t data_ = 0;
  uint64_t loop_ = 0;
  std::array<uint64_t, kTypes> function_{};
  std::array<uint64_t, kTypes> vtable_{};
  std::array<uint64_t, kNodes> node_{};
  std::array<int, kNodes> type_{};
  std::map<uint64_t, uint64_t> memory_;
  uint64_t iteration_ = 0;
  std::vector<std::pair<SnoopIn, int>> pending_;
  bool call_pending_ = false;
  uint64_t call_target_ = 0;
  std::map<std::pair<uint64_t, uint16_t>, int> node_of_load_;
  std::array<uint64_t, 2> results_{};
  std::array<uint64_t, 2> used_{};
};

// Snoop lanes and pre-computation load port of the list walks: two snoops a cycle in order, every
// request taken, and each answered from the walk that holds its address after a random latency,
// one response a cycle
class ListLoads {
 public:
  explicit ListLoads(uint64_t min_latency = 1, uint64_t spread = 2) : min_latency_(min_latency), spread_(spread) {}
  void Add(const ListWalk* walk) { walks_.push_back(walk); }
  std::deque<std::pair<uint64_t, SnoopIn>>& snoops() { return snoops_; }
  bool idle() const { return snoops_.empty(); }
  uint64_t next_pointer_loads() const { return next_pointer_loads_; }

  // Drop the queued snoops of a thread, whose loads a start redirect cancels
  void Cancel(int tid) {
    snoops_.erase(std::remove_if(snoops_.begin(), snoops_.end(),
                                 [tid](const std::pair<uint64_t, SnoopIn>& s) { return (s.second.tid & 1) == tid; }),
                  snoops_.end());
  }

  void Drive(uint64_t now, PortsIn& in) {
    for (int lane = 0; lane < kSnoopLanes && !snoops_.empty() && snoops_.front().first <= now; ++lane) {
      in.snoop[lane] = snoops_.front().second;
      snoops_.pop_front();
    }
    in.pcl_req_ready = true;
    if (!responses_.empty() && responses_.begin()->first <= now) {
      const Response& response = responses_.begin()->second;
      in.pcl_rsp_valid = true;
      in.pcl_rsp_tag = response.tag;
      in.pcl_rsp_status = response.found ? 0 : 1;
      in.pcl_rsp_data = response.data;
      responses_.erase(responses_.begin());
    }
  }

  void Observe(uint64_t now, const PortsIn& in, const PortsOut& out, std::mt19937_64& rng) {
    if (!in.pcl_req_ready || !out.pcl_req.valid) return;
    const uint64_t addr = out.pcl_req.addr << 3;
    Response response;
    response.tag = out.pcl_req.tag;
    for (const ListWalk* walk : walks_) {
      if (!walk->Holds(addr)) continue;
      response.found = true;
      response.data = walk->Read(addr);
      next_pointer_loads_ += walk->IsNextPointer(addr) ? 1 : 0;
    }
    uint64_t due = now + min_latency_ + rng() % spread_;
    while (responses_.count(due) != 0) ++due;
    responses_[due] = response;
  }

 private:
  struct Response {
    uint8_t tag = 0;
    bool found = false;
    uint64_t data = 0;
  };

  uint64_t min_latency_;
  uint64_t spread_;
  std::vector<const ListWalk*> walks_;
  std::deque<std::pair<uint64_t, SnoopIn>> snoops_;
  std::map<uint64_t, Response> responses_;
  uint64_t next_pointer_loads_ = 0;
};

// Design review row 11: a list walk whose next-pointer load links to itself. Every PBT result
// is checked when it is written, against the call that follows its O instance (one call later
// for a lookahead result), and every used result on the correct path against the target of its
// own call. The vtables are spaced as a Golomb ruler, no two neighbours share a type and no two
// neighbouring strides of the list are equal, so no stride is ever confirmed and every
// lookahead chain comes from the self-link.
class SelfLinkListScenario : public Scenario {
 public:
  SelfLinkListScenario(uint64_t seed, const BpuModel& model)
      : Scenario("selflink_list", seed, model), walk_(0, rng_, core_.thread(0).program) {
    core_.retire_latency = 12 + rng_() % 6;
    walk_.PlaceNodes(rng_);
    loads_.Add(&walk_);
  }

 protected:
  static constexpr int kLaps = 12;

  void Step() override {
    if (now_ == 0) core_.Start(0, walk_.entry(), kUser, kAsidA);
    switch (step_) {
      case 0:
        // Let waits run long enough for a simple chain of three loads
        if (now_ == 16) {
          apb_.Write(kRegCtrl, CtrlWaitLimit(12), [this](uint32_t, bool error, uint64_t) {
            Check(!error, "CTRL write returned PSLVERR");
          });
          Next(1);
        }
        break;
      case 1:
        if (walk_.iterations() >= static_cast<uint64_t>(ListWalk::kNodes) * kLaps) Next(2);
        break;
      case 2:
        if (model_.pce().Idle() && loads_.idle()) {
          Check(walk_.results(0) >= 100 && walk_.results(1) >= 100,
                "too few results written: " + std::to_string(walk_.results(0)) + " simple, " +
                    std::to_string(walk_.results(1)) + " lookahead");
          Check(walk_.used(1) >= 100, "too few lookahead results used: " + std::to_string(walk_.used(1)));
          Check(loads_.next_pointer_loads() >= 100,
                "too few next-pointer loads sent: " + std::to_string(loads_.next_pointer_loads()));
          finished_ = true;
        }
        break;
      default:
        break;
    }
  }

  void OnTransfer(const FetchOut& f) override { walk_.OnTransfer(now_, f, model_, true, loads_.snoops()); }

  void OnDrive(PortsIn& in) override { loads_.Drive(now_, in); }

  void OnCycle(const PortsIn& in, const PortsOut& out) override {
    loads_.Observe(now_, in, out, rng_);

    // Check every result written in this cycle against the node of its O instance
    for (int i = 0; i < kPbtEntries; ++i) {
      const PbtEntry& entry = model_.correspondence().pbt(i);
      for (int kind = 0; kind < 2; ++kind) {
        const PbtResult& result = kind == 0 ? entry.simple : entry.lookahead;
        PbtResult& seen = seen_[i][kind];
        const bool written = result.valid && (!seen.valid || seen.target != result.target || seen.ofsn != result.ofsn ||
                                              seen.opc != result.opc);
        seen = result;
        if (written) walk_.CheckResult(now_, i, kind, result);
      }
    }
  }

  std::string Details() const override {
    std::ostringstream s;
    s << "iterations " << walk_.iterations() << ", results " << walk_.results(0) << " simple " << walk_.results(1)
      << " lookahead, used " << walk_.used(0) << " simple " << walk_.used(1) << " lookahead, self-link loads "
      << loads_.next_pointer_loads();
    return s.str();
  }

 private:
  ListWalk walk_;
  ListLoads loads_;
  std::array<std::array<PbtResult, 2>, kPbtEntries> seen_{};
};

// Two list walks, one a thread, with their snoops and pre-computation loads. Thread 1's walk
// keeps apart from thread 0's dependence sets or shares one of them, as the options say.
class TwoWalkScenario : public SequenceScenario {
 public:
  struct WalkOptions {
    bool conditionals = false;
    bool apart = true;
    uint64_t body1 = ListWalk::kBody;
    bool share = false;
    unsigned share_slot = ListWalk::kSlotF;
    uint64_t load_latency = 1;
    uint64_t load_spread = 8;
    uint64_t snoop_delay = 2;
  };

  TwoWalkScenario(std::string name, uint64_t seed, const BpuModel& model, const WalkOptions& options)
      : SequenceScenario(std::move(name), seed, model),
        walk0_(0, rng_, core_.thread(0).program, options.conditionals),
        walk1_(1, rng_, core_.thread(1).program, options.conditionals, options.apart ? &walk0_ : nullptr,
               options.body1, options.share ? &walk0_ : nullptr, options.share_slot),
        loads_(options.load_latency, options.load_spread),
        snoop_delay_(options.snoop_delay) {
    core_.retire_latency = 10 + rng_() % 6;
    walk0_.PlaceNodes(rng_);
    walk1_.PlaceNodes(rng_);
    loads_.Add(&walk0_);
    loads_.Add(&walk1_);
  }

 protected:
  // Let waits run long enough for a simple chain of three loads
  static constexpr uint32_t kWalkCtrl = CtrlWaitLimit(12);

  ListWalk& walk(int tid) { return (tid & 1) == 0 ? walk0_ : walk1_; }
  const ListWalk& walk(int tid) const { return (tid & 1) == 0 ? walk0_ : walk1_; }
  ListLoads& loads() { return loads_; }

  void OnTransfer(const FetchOut& f) override {
    walk(f.tid).OnTransfer(now_, f, model_, false, loads_.snoops(), snoop_delay_);
    SequenceScenario::OnTransfer(f);
  }

  void OnDrive(PortsIn& in) override { loads_.Drive(now_, in); }

  void OnCycle(const PortsIn& in, const PortsOut& out) override { loads_.Observe(now_, in, out, rng_); }

 private:
  ListWalk walk0_;
  ListWalk walk1_;
  ListLoads loads_;
  uint64_t snoop_delay_;
};

// Overrides and waits in s2 at a high rate in both threads, in shared and partitioned mode, with
// start redirects, the core's own redirects on both ports, stall hints and full FTQ shares. Each
// thread walks its own self-linked list, so that its calls wait for chains and use their
// results. The histories that the overrides and waits set are seen at the ports through the
// TAGE and ITTAGE predictions and the checkpoints of later repairs, which the harness compares
// with the model. The result checks of selflink_list are left out, because a start redirect
// gives the FSNs of its squashed blocks to new ones.
class HistSquashScenario : public TwoWalkScenario {
 public:
  HistSquashScenario(uint64_t seed, const BpuModel& model)
      : TwoWalkScenario("hist_squash_mix", seed, model, Options()) {
    core_.alternate_ports = true;
    Mode(kModeShared, kWalkCtrl);
    Start(0, walk(0).entry(), kAsidA);
    Start(1, walk(1).entry(), kAsidB);
    Do("start the traffic", [this]() { traffic_ = true; });
    Phase("shared");
    Mode(kModePart, kWalkCtrl);
    Phase("partitioned");
    Mode(kModeShared, kWalkCtrl);
    Phase("shared again");
    Mode(kModePart, kWalkCtrl);
    Phase("partitioned again");
    Mode(kModeShared, kWalkCtrl);
    Phase("shared at the end");
  }

 protected:
  static constexpr uint32_t kCntOverrides = 2;
  static constexpr uint32_t kCntPceWait = 28;
  static constexpr uint64_t kPhaseWaits = 150;
  static constexpr uint64_t kPhaseOverrides = 300;
  static constexpr uint64_t kStartPeriod = 200;  // mean cycles between start redirects of a thread

  // Walk with conditionals, and slow loads so that a call often reaches s2 with its chain still running
  static WalkOptions Options() {
    WalkOptions options;
    options.conditionals = true;
    options.load_latency = 3;
    options.load_spread = 18;
    return options;
  }

  // Run until both threads have waited and overridden often enough in this mode
  void Phase(const std::string& what) {
    auto base = std::make_shared<std::array<uint64_t, 4>>();
    auto begun = std::make_shared<bool>(false);
    Then(what + ": waits and overrides of both threads", [this, base, begun]() {
      std::array<uint64_t, 4> now{};
      for (int t = 0; t < kThreads; ++t) {
        now[2 * t] = model_.counter(t, kCntPceWait);
        now[2 * t + 1] = model_.counter(t, kCntOverrides);
      }
      if (!*begun) {
        *begun = true;
        *base = now;
      }
      bool done = true;
      for (int t = 0; t < kThreads; ++t) {
        phase_waits_[t] = now[2 * t] - (*base)[2 * t];
        phase_overrides_[t] = now[2 * t + 1] - (*base)[2 * t + 1];
        done = done && phase_waits_[t] >= kPhaseWaits && phase_overrides_[t] >= kPhaseOverrides;
      }
      return done;
    }, 120000);
  }

  void Step() override {
    if (traffic_) Traffic();
    SequenceScenario::Step();
  }

  // Change the hints every one to three cycles and the cache readiness every cycle, hold the
  // cache off now and then until the shares fill, and restart a thread at its loop now and then
  void Traffic() {
    if (hold_ == 0) {
      for (int t = 0; t < kThreads; ++t) core_.stall[t] = (rng_() % 3) == 0;
      hold_ = 1 + rng_() % 3;
    }
    --hold_;
    if (blocked_ == 0 && rng_() % 400 == 0) blocked_ = 60 + rng_() % 60;
    core_.fetch_ready = blocked_ == 0 && (rng_() % 4) != 0;
    if (blocked_ > 0) --blocked_;
    for (int t = 0; t < kThreads; ++t) {
      const Core::StartRequest& pending = core_.start(t);
      if ((pending.valid && !pending.sent) || rng_() % kStartPeriod != 0) continue;
      core_.Start(t, walk(t).entry(), kUser, t == 0 ? kAsidA : kAsidB);
      loads().Cancel(t);
      ++starts_;
    }
  }

  std::string Details() const override {
    const ListWalk& walk0 = walk(0);
    const ListWalk& walk1 = walk(1);
    std::ostringstream s;
    s << SequenceScenario::Details() << ", iterations " << walk0.iterations() << " and " << walk1.iterations()
      << ", used results " << walk0.used(0) + walk0.used(1) << " and " << walk1.used(0) + walk1.used(1)
      << ", phase waits " << phase_waits_[0] << " and " << phase_waits_[1] << ", phase overrides "
      << phase_overrides_[0] << " and " << phase_overrides_[1] << ", starts " << starts_;
    return s.str();
  }

 private:
  bool traffic_ = false;
  int hold_ = 0;
  int blocked_ = 0;
  uint64_t starts_ = 0;
  std::array<uint64_t, kThreads> phase_waits_{};
  std::array<uint64_t, kThreads> phase_overrides_{};
};

// Redirects at the FSN wraparound edge in every structure that applies the age rule. Each thread
// walks its own self-linked list until its head reaches 0xFFFF, where retire is held. Thread 1's
// functions are one block longer and its records retire one cycle later, so that the calls of
// the two threads drift against each other and now and then retire in one cycle. Then, round
// after round, the thread is started again at its O block, so that the O block takes FSN 0xFFFF
// and the next block, with the V and F loads, takes 0x0000. A replay or a mispredict at 0xFFFF or
// at 0x0000 follows the transfer of block 0x0000 after a delay that is drawn anew in each round,
// so that it meets the snoops of the other block in P0, P1 and P2, its chains, its PBT results
// and its POT instances. A redirect at 0xFFFF must squash what belongs to block 0x0000, and one at
// 0x0000 must keep what belongs to block 0xFFFF. The harness compares the design with the model
// throughout, and the functional bins squash_wrap and squash_edge show what each round met.
class WrapEdgeScenario : public TwoWalkScenario {
 public:
  WrapEdgeScenario(const std::string& name, uint8_t mode, uint64_t seed, const BpuModel& model)
      : TwoWalkScenario(name, seed, model, Options()), threads_(mode == kModeSingle ? 1 : kThreads) {
    core_.retire_skew[1] = 1;
    if (mode != kModeSingle) Mode(mode, kWalkCtrl);
    if (mode == kModeSingle) {
      Then("CTRL wait limit", Write(kRegCtrl, kWalkCtrl, 0, "CTRL write of the wait limit"));
    }
    Start(0, walk(0).entry(), kAsidA);
    if (threads_ == kThreads) Start(1, walk(1).entry(), kAsidB);
    Do("run to the edge", [this]() { running_ = true; });
    Then("redirect rounds at the edge", [this]() {
      bool done = true;
      for (int t = 0; t < threads_; ++t) done = done && edge_[t].phase == Phase::kDone;
      return done;
    }, 400000);
    Wait(200);
    ReadCounters("after the rounds");
  }

 protected:
  enum class Phase { kRun, kPark, kWaitEdge, kDelay, kSettle, kDone };
  struct Edge {
    Phase phase = Phase::kRun;
    int round = 0;
    uint64_t since = 0;
    uint64_t delay = 0;
    uint64_t fired = 0;
    uint64_t skipped = 0;
  };

  static constexpr int kRounds = 96;
  static constexpr uint64_t kSettle = 24;
  static constexpr uint64_t kMaxDelay = 64;
  static constexpr uint64_t kShortDelay = 6;

  // Thread 1's functions one block longer. Snoop one cycle later than the other walks, so that
  // the O load of block 0xFFFF is still ahead of P0 when block 0x0000 is seen in partitioned mode.
  static WalkOptions Options() {
    WalkOptions options;
    options.body1 = ListWalk::kBody + 1;
    options.snoop_delay = 3;
    return options;
  }

  void Step() override {
    if (running_) {
      for (int t = 0; t < threads_; ++t) StepEdge(t);
    }
    SequenceScenario::Step();
  }

  // Walk one thread through its rounds
  void StepEdge(int tid) {
    Edge& edge = edge_[tid];
    Core::Thread& thread = core_.thread(tid);
    const ListWalk& thread_walk = walk(tid);
    switch (edge.phase) {
      case Phase::kRun:
        // Hold retire at 0xFFFF once the head is close to it
        if (Dist(thread.head, 0xFFFF) < 0x1000) {
          thread.stop_valid = true;
          thread.stop_fsn = 0xFFFF;
          edge.phase = Phase::kPark;
        }
        break;
      case Phase::kPark:
      case Phase::kSettle:
        if (thread.head != 0xFFFF || now_ < edge.since + kSettle || StartPending()) break;
        if (edge.round == kRounds) {
          thread.stop_valid = false;
          edge.phase = Phase::kDone;
          break;
        }
        // Start the thread again at its O block, which takes FSN 0xFFFF. The first round goes
        // without a start, so that chains of loads retired before the park are still running.
        if (edge.round > 0) {
          core_.Start(tid, thread_walk.resume(), kUser, tid == 0 ? kAsidA : kAsidB);
          loads().Cancel(tid);
        }

        // Step through the short delays in half of the rounds, to meet the snoops in P0 to P2,
        // and draw the others
        edge.delay = edge.round % 8 < 4 ? (edge.round / 8) % kShortDelay : rng_() % kMaxDelay;
        edge.phase = Phase::kWaitEdge;
        break;
      case Phase::kWaitEdge:
        // Count the delay from the transfer of block 0x0000, which was seen in the cycle before
        if (thread.blocks.count(0x0000) == 0 || thread.blocks.count(0xFFFF) == 0) break;
        edge.since = now_ - 1;
        edge.phase = Phase::kDelay;
        [[fallthrough]];
      case Phase::kDelay:
        if (now_ < edge.since + 1 + edge.delay || now_ < fired_cycle_ + 3 || StartPending()) break;
        Fire(tid);
        ++edge.round;
        edge.since = now_;
        edge.phase = Phase::kSettle;
        break;
      case Phase::kDone:
        break;
    }
  }

  // A start that the core has not sent yet takes the execute port ahead of a replay
  bool StartPending() const {
    for (int t = 0; t < kThreads; ++t) {
      if (core_.start(t).valid && !core_.start(t).sent) return true;
    }
    return false;
  }

  // Send the round's redirect: replay or mispredict, at 0xFFFF or at 0x0000
  void Fire(int tid) {
    Edge& edge = edge_[tid];
    Core::Thread& thread = core_.thread(tid);
    const int kind = edge.round % 4;
    const uint16_t fsn = (kind & 1) == 0 ? 0xFFFF : 0x0000;
    // A replay keeps the path. A mispredict sends the block's own next PC, so the core's pending
    // mispredict must lie after the block.
    const auto block = thread.blocks.find(fsn);
    const bool path_known = !thread.redirect_pending || After(fsn, thread.redirect.fsn);
    if (block == thread.blocks.end() || (kind >= 2 && !path_known)) {
      ++edge.skipped;
      return;
    }
    const FetchOut& f = block->second;
    fired_cycle_ = now_;
    ++edge.fired;
    if (kind < 2) {
      core_.Replay(tid, fsn, static_cast<uint8_t>(PcSlot(f.pc) + rng_() % (f.end_slot - PcSlot(f.pc) + 1)));
      return;
    }
    Core::Injection injection;
    RedirectIn& r = (edge.round / 4) % 2 == 0 ? injection.ex : injection.pd;
    r.valid = true;
    r.kind = kRedirMispredict;
    r.tid = static_cast<uint8_t>(tid);
    r.fsn = fsn;
    r.slot = f.end_slot;
    r.type = f.end_type;
    r.taken = f.taken;
    r.pc = f.next_pc;
    r.priv = thread.priv;
    r.asid = thread.asid;
    core_.Inject(injection);
  }

  std::string Details() const override {
    std::ostringstream s;
    s << SequenceScenario::Details();
    for (int t = 0; t < threads_; ++t) {
      s << ", t" << t << " rounds " << edge_[t].round << " fired " << edge_[t].fired << " skipped "
        << edge_[t].skipped;
    }
    return s.str();
  }

 private:
  int threads_;
  bool running_ = false;
  uint64_t fired_cycle_ = 0;
  std::array<Edge, kThreads> edge_{};
};

// Two retire lanes that both step a use-alternate counter in one cycle. Each thread runs a ring
// of four blocks, each with conditionals at slots 2 and 4 whose outcomes are drawn anew at every
// execution, so that TAGE keeps allocating weak providers that differ from the alternate. The two
// conditionals of a block retire in one cycle, and retire is held now and then and released, so
// that the records of two blocks leave together too. Thread 0 runs alone first (one context in
// both lanes), then thread 1 joins with its records one cycle later (two contexts in one cycle).
class UseAltLanesScenario : public SequenceScenario {
 public:
  UseAltLanesScenario(uint64_t seed, const BpuModel& model) : SequenceScenario("use_alt_two_lanes", seed, model) {
    core_.retire_latency = 10;
    core_.retire_skew[1] = 1;
    for (int t = 0; t < kThreads; ++t) {
      const uint64_t base = kBase + kThreadApart * static_cast<uint64_t>(t);
      Program& program = core_.thread(t).program;
      for (uint64_t i = 0; i < kRing; ++i) {
        const uint64_t next = Pc(base + (i + 1) % kRing * kWindowApart, 0);
        program.Add(Pc(base + i * kWindowApart, kSlotJal), kBrJal, next);
        conditionals_[Pc(base + i * kWindowApart, kSlotCond)] = next;
        conditionals_[Pc(base + i * kWindowApart, kSlotCond + 2)] = next;
      }
      entry_[t] = Pc(base, 0);
      program.rule = [this](uint64_t pc, Branch& branch) {
        const auto it = conditionals_.find(pc);
        if (it == conditionals_.end()) return false;
        branch.type = kBrCond;
        branch.target = it->second;
        branch.taken = (visits_[pc]++ % kPeriod == 0) != (rng_() % kNoise == 0);
        return true;
      };
    }
    Mode(kModeShared);
    Start(0, entry_[0], kAsidA);
    Do("hold retire now and then", [this]() { traffic_ = true; });
    for (uint64_t i = 0; i < kPhaseCycles; i += kWaitStep) Wait(kWaitStep);
    Start(1, entry_[1], kAsidB);
    for (uint64_t i = 0; i < kPhaseCycles; i += kWaitStep) Wait(kWaitStep);
    Do("stop", [this]() {
      traffic_ = false;
      for (int t = 0; t < kThreads; ++t) core_.thread(t).hold_retire = false;
    });
    Wait(200);
    ReadCounters("at the end");
  }

 protected:
  static constexpr uint64_t kBase = 0x71000;
  static constexpr uint64_t kThreadApart = 0x400;
  static constexpr uint64_t kWindowApart = 0x25;
  static constexpr uint64_t kRing = 4;
  static constexpr unsigned kSlotCond = 2;
  static constexpr unsigned kSlotJal = 6;
  static constexpr uint64_t kPhaseCycles = 50000;
  static constexpr uint64_t kWaitStep = 10000;
  static constexpr uint64_t kPeriod = 3;
  static constexpr uint64_t kNoise = 4;

  void Step() override {
    // Hold retire for 12 of every 40 cycles, so that records queue up and leave two a cycle
    if (traffic_) {
      const bool hold = now_ % 40 < 12;
      for (int t = 0; t < kThreads; ++t) core_.thread(t).hold_retire = hold;
    }
    SequenceScenario::Step();
  }

 private:
  std::map<uint64_t, uint64_t> conditionals_;
  std::map<uint64_t, uint64_t> visits_;
  std::array<uint64_t, kThreads> entry_{};
  bool traffic_ = false;
};

// Loops whose loads the scenario snoops two cycles after their block is sent, and whose chain loads
// it answers three cycles after the request, with no translation
class SnoopedLoopScenario : public SequenceScenario {
 public:
  SnoopedLoopScenario(std::string name, uint64_t seed, const BpuModel& model)
      : SequenceScenario(std::move(name), seed, model) {}

  void OnTransfer(const FetchOut& f) override {
    for (SnoopIn& snoop : pending_[f.tid & 1]) {
      snoop.fsn = f.fsn;
      snoops_.push_back({now_ + 2, snoop});
    }
    pending_[f.tid & 1].clear();
    SequenceScenario::OnTransfer(f);
  }

  void OnDrive(PortsIn& in) override {
    for (int lane = 0; lane < kSnoopLanes && !snoops_.empty() && snoops_.front().first <= now_; ++lane) {
      in.snoop[lane] = snoops_.front().second;
      snoops_.pop_front();
    }
    in.pcl_req_ready = true;
    if (!responses_.empty() && responses_.front().first <= now_) {
      in.pcl_rsp_valid = true;
      in.pcl_rsp_tag = responses_.front().second;
      in.pcl_rsp_status = 1;
      responses_.pop_front();
    }
  }

  void OnCycle(const PortsIn& in, const PortsOut& out) override {
    if (in.pcl_req_ready && out.pcl_req.valid) responses_.push_back({now_ + 3, out.pcl_req.tag});
  }

 protected:
  // Snoop a load of thread tid once its block is sent
  void SnoopLoad(int tid, const SnoopIn& snoop) { pending_[tid & 1].push_back(snoop); }

 private:
  std::array<std::vector<SnoopIn>, kThreads> pending_;
  std::deque<std::pair<uint64_t, SnoopIn>> snoops_;
  std::deque<std::pair<uint64_t, uint8_t>> responses_;
};

// Two indirect calls in one window, each fed by a load of its own. Block K loads the two function
// pointers (P1 at slot 0, P2 at slot 2) and jumps through 12 blocks to window L, where an indirect
// call at slot 2
// goes to P1's target and, after its return to slot 4, an indirect call at slot 6 goes to P2's
// target. The targets and the load addresses are drawn anew in every iteration, so that no stride
// is confirmed. Both calls learn load-to-jalr links, so both PBT entries hold results. The block from slot 0 of L has both calls as BTB hits and must
// take its correspondence data from the first, and the block from slot 4 has the first call below
// its start slot and must take the second. A jalr candidate from the wrong hit uses the other
// call's result and predicts the other target, which the comparison with the model fails.
class TwoCallsScenario : public SnoopedLoopScenario {
 public:
  TwoCallsScenario(uint64_t seed, const BpuModel& model) : SnoopedLoopScenario("jalr_two_calls", seed, model) {
    core_.retire_latency = 10;
    Program& program = core_.thread(0).program;
    for (int call = 0; call < 2; ++call) {
      for (int i = 0; i < kTargets; ++i) {
        const uint64_t function = kFunctions + 0x40 * static_cast<uint64_t>(2 * i + call);
        target_[call][i] = Pc(function, 0);
        for (uint64_t hop = 0; hop + 1 < kBody; ++hop) program.Add(Pc(function + hop, 0), kBrJal, Pc(function + hop + 1, 0));
        program.Add(Pc(function + kBody - 1, 0), kBrRet, Pc(kCalls, call == 0 ? 4 : 8));
      }
    }
    program.Add(Pc(kLoads, 4), kBrJal, Pc(kHops, 0));
    for (uint64_t hop = 0; hop < kHopBlocks; ++hop) {
      program.Add(Pc(kHops + hop, 0), kBrJal, hop + 1 < kHopBlocks ? Pc(kHops + hop + 1, 0) : Pc(kCalls, 0));
    }
    program.Add(Pc(kCalls, 8), kBrJal, Pc(kLoads, 0));
    program.rule = [this](uint64_t pc, Branch& branch) { return Run(pc, branch); };

    // Let waits run long enough for the results of the two loads
    Then("CTRL wait limit", Write(kRegCtrl, CtrlWaitLimit(12), 0, "CTRL write of the wait limit"));
    Start(0, Pc(kLoads, 0), kAsidA);
    Then("iterations", [this]() { return iterations_ >= kIterations; }, 200000);
    Wait(200);
    ReadCounters("at the end");
  }

 protected:
  static constexpr uint64_t kLoads = 0x74000;
  static constexpr uint64_t kCalls = 0x74100;
  static constexpr uint64_t kFunctions = 0x75000;
  static constexpr uint64_t kHops = 0x74200;
  static constexpr uint64_t kHopBlocks = 12;  // so that the first call's result is written before it reaches s2
  static constexpr uint64_t kData = 0x80600000ULL;
  static constexpr int kTargets = 4;
  static constexpr uint64_t kBody = 6;
  static constexpr uint64_t kIterations = 3000;

  // Execute a load or an indirect call of the loop
  bool Run(uint64_t pc, Branch& branch) {
    for (int call = 0; call < 2; ++call) {
      if (pc == Pc(kLoads, call == 0 ? 0 : 2)) {
        choice_[call] = static_cast<int>(rng_() % kTargets);
        SnoopIn snoop;
        snoop.valid = true;
        snoop.tid = 0;
        snoop.pc = pc;
        snoop.addr = kData + 0x10000 * static_cast<uint64_t>(call) + 8 * (rng_() % 0x1000);
        snoop.size = 3;
        snoop.value = target_[call][choice_[call]] << 1;
        SnoopLoad(0, snoop);
        return false;
      }
      if (pc == Pc(kCalls, call == 0 ? 2 : 6)) {
        branch.type = kBrIcall;
        branch.target = target_[call][choice_[call]];
        if (call == 1) ++iterations_;
        return true;
      }
    }
    return false;
  }

  std::string Details() const override {
    return SequenceScenario::Details() + ", iterations " + std::to_string(iterations_) + ", results usable " +
           std::to_string(model_.counter(0, kCntPceUsable)) + " used " + std::to_string(model_.counter(0, kCntPceUsed)) +
           " correct " + std::to_string(model_.counter(0, kCntPceCorrect));
  }

 private:
  std::array<std::array<uint64_t, kTargets>, 2> target_{};
  std::array<int, 2> choice_{};
  uint64_t iterations_ = 0;
};

// Learning requests of both threads for one dependence set in one cycle, in shared mode. Two
// list walks run as in wrap_edge_shared, with thread 1's loop placed so that its F load (seed
// 531) or its O load (seed 532) has the set of thread 0's F load. Thread 0's load-to-jalr
// requests then meet thread 1's load-to-jalr requests, or its load-to-load requests, in one set.
// Every counter of both threads is read at the end.
class LearnSameSetScenario : public TwoWalkScenario {
 public:
  LearnSameSetScenario(uint64_t seed, const BpuModel& model)
      : TwoWalkScenario("learn_same_set", seed, model, Options(seed)) {
    core_.retire_skew[1] = 1;
    Mode(kModeShared, kWalkCtrl);
    Start(0, walk(0).entry(), kAsidA);
    Start(1, walk(1).entry(), kAsidB);
    Then("iterations", [this]() { return walk(0).iterations() >= kIterations && walk(1).iterations() >= kIterations; },
         200000);
    Wait(200);
    ReadCounters("at the end");
  }

 protected:
  static constexpr uint64_t kIterations = 900;

  // Thread 1's F load or O load in the set of thread 0's F load
  static WalkOptions Options(uint64_t seed) {
    WalkOptions options;
    options.apart = false;
    options.body1 = ListWalk::kBody + 1;
    options.share = true;
    options.share_slot = seed % 2 == 1 ? ListWalk::kSlotF : ListWalk::kSlotO;
    return options;
  }

  std::string Details() const override {
    return SequenceScenario::Details() + ", iterations " + std::to_string(walk(0).iterations()) + " and " +
           std::to_string(walk(1).iterations());
  }
};

// POT allocations up to the last entry of each range. Each thread loops over 16 blocks of one load
// each (16 O PCs in 16 dependence sets, at addresses drawn anew so that no stride is confirmed),
// each load feeding an indirect call of its own further on, so that every load learns a
// load-to-jalr link and its chains complete. Every completion for a new O PC allocates a POT
// entry, the lowest invalid one, until the 32 entries (seed 541, shared mode) or the 16 of each
// thread's half (seed 542, partitioned mode) are taken. Every counter is read at the end.
class PotFillScenario : public SnoopedLoopScenario {
 public:
  PotFillScenario(uint64_t seed, const BpuModel& model) : SnoopedLoopScenario("pot_fill", seed, model) {
    core_.retire_latency = 10;
    for (int t = 0; t < kThreads; ++t) {
      Program& program = core_.thread(t).program;
      const uint64_t apart = 0x800 * static_cast<uint64_t>(t);
      for (uint64_t w = 0; w < kSites; ++w) {
        const uint64_t next = w + 1 < kSites ? Pc(kLoads + apart + w + 1, 0) : Pc(kCalls + apart, 0);
        program.Add(Pc(kLoads + apart + w, LoadSlot(w) + 2), kBrJal, next);
      }
      for (uint64_t c = 0; c < kSites; ++c) {
        const uint64_t call = kCalls + apart + c;
        const uint64_t function = kFunctions + apart + 4 * c;
        program.Add(Pc(call, 0), kBrIcall, Pc(function, 0));
        program.Add(Pc(function, 0), kBrRet, Pc(call, 2));
        program.Add(Pc(call, 2), kBrJal, c + 1 < kSites ? Pc(call + 1, 0) : Pc(kLoads + apart, 0));
        sites_[Pc(kLoads + apart + c, LoadSlot(c))] = {t, Pc(function, 0), kData + apart * 0x100 + 0x10000 * c};
      }
      program.rule = [this](uint64_t pc, Branch&) {
        const auto it = sites_.find(pc);
        if (it == sites_.end()) return false;
        SnoopIn snoop;
        snoop.valid = true;
        snoop.tid = static_cast<uint8_t>(it->second.tid);
        snoop.pc = pc;
        snoop.addr = it->second.addr + 8 * (rng_() % 0x1000);
        snoop.size = 3;
        snoop.value = it->second.target << 1;
        SnoopLoad(it->second.tid, snoop);
        if (pc == Pc(kLoads + 0x800 * static_cast<uint64_t>(it->second.tid), LoadSlot(0))) ++iterations_[it->second.tid];
        return false;
      };
    }
    Mode(seed % 2 == 1 ? kModeShared : kModePart);
    Start(0, Pc(kLoads, 0), kAsidA);
    Start(1, Pc(kLoads + 0x800, 0), kAsidB);
    Then("iterations", [this]() { return iterations_[0] >= kIterations && iterations_[1] >= kIterations; }, 100000);
    Wait(200);
    ReadCounters("at the end");
  }

 protected:
  struct Site {
    int tid = 0;
    uint64_t target = 0;
    uint64_t addr = 0;
  };

  static constexpr uint64_t kLoads = 0x76000;
  static constexpr uint64_t kCalls = 0x76100;
  static constexpr uint64_t kFunctions = 0x77000;
  static constexpr uint64_t kData = 0x80700000ULL;
  static constexpr uint64_t kSites = 16;
  static constexpr uint64_t kIterations = 40;

  // Slot of load c in its window, so that the 16 loads of a thread have 16 dependence sets
  static unsigned LoadSlot(uint64_t c) { return static_cast<unsigned>(2 * ((c / 4) % 4)); }

  std::string Details() const override {
    int pot = 0;
    for (int i = 0; i < kPotEntries; ++i) pot += model_.correspondence().pot(i).valid ? 1 : 0;
    return SequenceScenario::Details() + ", iterations " + std::to_string(iterations_[0]) + " and " +
           std::to_string(iterations_[1]) + ", valid POT entries " + std::to_string(pot);
  }

 private:
  std::map<uint64_t, Site> sites_;
  std::array<uint64_t, kThreads> iterations_{};
};

// Selective walks in each mode against the row table of the specification. Thread 0 trains
// probes in ASIDs A and B, and thread 1 (shared and partitioned mode) in ASID C, in the windows of
// the first and last BTB set and the two sets around the middle (the first and last set of each
// thread's half in partitioned mode). FLUSH kind 4 of A, kind 2 of thread 0 and kind 2 of thread 1
// must remove exactly the selected entries: the selected probes are predicted as fall-through
// blocks afterwards, the others are still predicted, the model holds no selected entry in any
// table and every other entry as before, and the walk lasts at least its 2,048 or 1,024 two-cycle
// steps.
class WalkRowsScenario : public SequenceScenario {
 public:
  WalkRowsScenario(uint64_t seed, const BpuModel& model) : SequenceScenario("walk_rows", seed, model) {
    const uint64_t base = 0x40000 + (rng_() % 8) * 0x400;
    for (uint64_t set : {0x000, 0x1FF, 0x200, 0x3FF}) probes_.push_back(base + set);
    loop_[0] = base + 0x1080 + rng_() % 0x40;
    loop_[1] = base + 0x1280 + rng_() % 0x40;
    for (int tid = 0; tid < kThreads; ++tid) {
      Program& p = core_.thread(tid).program;
      for (size_t i = 0; i < probes_.size(); ++i) {
        p.Add(Pc(probes_[i], kSlot), Conditional(i) ? kBrCond : kBrJal, Pc(loop_[tid], 0));
      }
      p.Add(Pc(loop_[tid], 0), kBrJal, Pc(loop_[tid], 0));

      // A conditional and an indirect jump that alternate, so that TAGE and ITTAGE allocate
      const uint64_t trainer = trainer_[tid] = base + 0x1100 + 0x200 * static_cast<uint64_t>(tid) + rng_() % 0x40;
      p.Add(Pc(trainer + 1, 0), kBrJal, Pc(trainer, 0));
      p.Add(Pc(trainer + 2, 0), kBrJal, Pc(trainer, 0));
      p.rule = [this, tid, trainer](uint64_t pc, Branch& branch) {
        if (pc == Pc(trainer, kSlotCond)) {
          branch.type = kBrCond;
          branch.target = Pc(trainer, kSlotJump);
          branch.taken = (visits_[tid] & 1) != 0;
          return true;
        }
        if (pc != Pc(trainer, kSlotJump)) return false;
        branch.type = kBrJalr;
        branch.target = Pc(trainer + 1 + (visits_[tid]++ & 1), 0);
        return true;
      };
    }
    core_.retire_latency = 8 + rng_() % 8;

    WaitStatus(kStatusInit, kStatusInit, "reset walk done");
    for (uint8_t mode : {kModeSingle, kModeShared, kModePart}) {
      if (mode != kModeSingle) Mode(mode);
      Train(0, kAsidA);
      Train(0, kAsidB);
      if (mode != kModeSingle) Train(1, kAsidC);

      // Remove ASID A of thread 0, then the whole thread
      FlushAndCheck(mode, 0, 4, kAsidA, [](const Context& ctx) { return ctx.tid == 0 && ctx.cid == 0; });
      Probe(0, kAsidA, false, "ASID A after its flush");
      Probe(0, kAsidB, true, "ASID B after the flush of ASID A");
      if (mode != kModeSingle) Probe(1, kAsidC, true, "thread 1 after the flush of ASID A");
      FlushAndCheck(mode, 0, 2, 0, [](const Context& ctx) { return ctx.tid == 0; });
      Probe(0, kAsidB, false, "ASID B after the flush of thread 0");
      if (mode == kModeSingle) continue;
      Probe(1, kAsidC, true, "thread 1 after the flush of thread 0");

      // Then thread 1, whose rows lie in the upper halves
      Train(0, kAsidB);
      FlushAndCheck(mode, 1, 2, 0, [](const Context& ctx) { return ctx.tid == 1; });
      Probe(1, kAsidC, false, "thread 1 after its flush");
      Probe(0, kAsidB, true, "thread 0 after the flush of thread 1");
    }
  }

 private:
  static constexpr unsigned kSlot = 4;
  static constexpr unsigned kSlotCond = 2;
  static constexpr unsigned kSlotJump = 8;
  static constexpr uint16_t kAsidC = 3;

  static bool Conditional(size_t probe) { return (probe & 1) != 0; }

  // Visit every probe until it is predicted, then check it once more from a start
  void Train(int tid, uint16_t asid) {
    for (int round = 0; round < 2; ++round) {
      for (size_t i = 0; i < probes_.size(); ++i) {
        Start(tid, Pc(probes_[i], 0), asid);
        Wait(60);
      }
    }
    Start(tid, Pc(trainer_[tid], 0), asid);
    Wait(1500);
    Probe(tid, asid, true, "trained");
  }

  void Probe(int tid, uint16_t asid, bool trained, const std::string& why) {
    for (size_t i = 0; i < probes_.size(); ++i) {
      const uint64_t pc = Pc(probes_[i], 0);
      Start(tid, pc, asid);
      const std::string what = "thread " + std::to_string(tid) + " ASID " + std::to_string(asid) + " probe " +
                               std::to_string(i) + " " + why;
      if (trained) {
        Expect(tid, pc, kSlot, Conditional(i) ? kBrCond : kBrJal, true, Pc(loop_[tid], 0), what);
      } else {
        Expect(tid, pc, 15, kBrNone, false, Pc(probes_[i] + 1, 0), what);
      }
      Wait(60);
    }
  }

  // Snapshot of the model's entries outside the selection
  struct Kept {
    std::vector<std::pair<int, BtbEntry>> btb;
    int bim = 0, tage = 0, ittage = 0;
  };

  Kept Keep(const std::function<bool(const Context&)>& selected) const {
    Kept kept;
    for (int s = 0; s < kBtbSets; ++s) {
      for (int w = 0; w < kBtbWays; ++w) {
        const BtbEntry& e = model_.btb_entry(s, w);
        if (e.valid && !selected(e.ctx)) kept.btb.push_back({s * kBtbWays + w, e});
      }
    }
    const Census other = Count([&selected](const Context& ctx) { return !selected(ctx); });
    kept.bim = other.bim;
    kept.tage = other.tage;
    kept.ittage = other.ittage;
    return kept;
  }

  void FlushAndCheck(uint8_t mode, int tid, uint32_t kind, uint16_t asid, std::function<bool(const Context&)> selected) {
    const std::string what = "FLUSH kind " + std::to_string(kind) + " of thread " + std::to_string(tid) + " in mode " +
                             std::to_string(mode);
    auto state = std::make_shared<int>(0);
    Then(what, [this, state, tid, kind, asid, selected, what]() {
      if (*state == 0) {
        *state = 1;
        const Census before = Count(selected);
        // ASID B's bimodal rows replace A's, because the row index holds no context ID
        Check(before.btb >= 4 && (kind == 4 || (before.bim >= 2 && before.tage >= 1 && before.ittage >= 1)),
              what + " found too few selected entries: " + before.text());
        selected_total_ += before.total();
        kept_ = Keep(selected);
        apb_.Write(kRegFlush, FlushWord(kind, tid, 0, asid), [this, state, what](uint32_t, bool error, uint64_t cycle) {
          Check(!error, what + " returned PSLVERR");
          accepted_ = cycle;
          *state = 2;
        });
      }
      return *state == 2;
    });
    WaitStatus((tid == 0 ? kStatusWalk0 : kStatusWalk1) | kStatusFlushBusy, 0, what + " done", 20000);
    Then(what + ": duration and tables", [this, mode, selected, what]() {
      const uint64_t steps = mode == kModeSingle ? 2048 : 1024;
      const uint64_t cycles = mode == kModePart ? 4 * steps : 2 * steps;
      Check(now_ >= accepted_ + cycles, what + " ended after " + std::to_string(now_ - accepted_) +
                                            " cycles, below the " + std::to_string(cycles) + " of its steps");
      const Census left = Count(selected);
      Check(left.total() == 0, what + " left selected entries: " + left.text());
      const Kept kept = Keep(selected);
      Check(kept.btb.size() == kept_.btb.size() && kept.bim == kept_.bim && kept.tage == kept_.tage &&
                kept.ittage == kept_.ittage,
            what + " changed the other entries: BTB " + std::to_string(kept_.btb.size()) + " to " +
                std::to_string(kept.btb.size()) + ", bimodal " + std::to_string(kept_.bim) + " to " +
                std::to_string(kept.bim) + ", TAGE " + std::to_string(kept_.tage) + " to " + std::to_string(kept.tage) +
                ", ITTAGE " + std::to_string(kept_.ittage) + " to " + std::to_string(kept.ittage));
      for (size_t i = 0; i < kept.btb.size(); ++i) {
        const BtbEntry& a = kept_.btb[i].second;
        const BtbEntry& b = kept.btb[i].second;
        Check(kept.btb[i].first == kept_.btb[i].first && a.tag == b.tag && a.ctx == b.ctx && a.slot == b.slot &&
                  a.type == b.type && a.target == b.target,
              what + " changed the BTB entry at set " + std::to_string(kept_.btb[i].first / kBtbWays));
      }
      ++checks_;
      return true;
    });
  }

  std::string Details() const override {
    return SequenceScenario::Details() + ", selected entries removed " + std::to_string(selected_total_);
  }

  std::vector<uint64_t> probes_;
  std::array<uint64_t, kThreads> loop_{};
  std::array<uint64_t, kThreads> trainer_{};
  std::array<uint64_t, kThreads> visits_{};
  uint64_t selected_total_ = 0;
  Kept kept_;
  uint64_t accepted_ = 0;
};

// Partitioned mode with both threads training, and one-cycle resets placed against the two-cycle
// write slots that the model grants. For a slot whose first cycle c is an own cycle of thread t,
// rst_n is low in c itself, in c+1 (the other thread's cycle between the two) or in the second
// cycle c+2. After each reset the block walks, changes mode and runs the traffic again, and the
// harness compares every output with the model throughout. The power-up variant has one reset
// cycle at the first rising edge, from random initial state, and no other.
class ResetWriteSlotScenario : public Scenario {
 public:
  ResetWriteSlotScenario(const std::string& name, bool power_up, uint64_t seed, const BpuModel& model)
      : Scenario(name, seed, model), power_up_(power_up) {
    for (int t = 0; t < kThreads; ++t) base_[t] = kBase + kThreadApart * static_cast<uint64_t>(t) + (rng_() % 0x40) * 0x40;
    if (!power_up_) {
      // Plan per thread two resets in the cycle after a slot's first cycle, one in it and one in its second cycle
      for (int t = 0; t < kThreads; ++t) {
        for (int offset : {1, 1, 0, 2}) plan_.push_back({t, offset});
      }
      for (size_t i = plan_.size() - 1; i > 0; --i) std::swap(plan_[i], plan_[rng_() % (i + 1)]);
    }
  }

  uint64_t ResetCycles() const override { return power_up_ ? 1 : kResetCycles; }
  bool RandomInit() const override { return power_up_; }

 protected:
  enum class Phase { kBoot, kMode, kTraffic, kArmed };

  struct Target {
    int tid = 0;
    int offset = 0;  // cycles from the slot's first cycle to the reset cycle
  };

  static constexpr uint64_t kBase = 0x66000;
  static constexpr uint64_t kThreadApart = 0x1000;
  static constexpr uint64_t kWindowApart = 0x25;
  static constexpr uint64_t kRing = 5;
  static constexpr unsigned kSlotJump = 8;
  static constexpr uint64_t kPeriod = 3;
  static constexpr uint64_t kNoise = 3;
  static constexpr uint64_t kTrafficCycles = 4000;
  static constexpr uint64_t kMinSlots = 8;
  static constexpr uint64_t kModeBound = 2 * kWalkCycles + 2 * kDrainBound;
  static constexpr uint64_t kArmBound = 20000;

  void Step() override {
    if (phase_ == Phase::kBoot) Boot();
    PollStatus();
    switch (phase_) {
      case Phase::kMode:
        if (mode_.completed) {
          for (int t = 0; t < kThreads; ++t) core_.Start(t, Pc(base_[t], 0), kUser, t == 0 ? kAsidA : kAsidB);
          traffic_from_ = now_;
          round_slots_.fill(0);
          phase_ = Phase::kTraffic;
        } else if (now_ > boot_cycle_ + kModeBound) {
          Fail("the change to partitioned mode after the reset in cycle " + std::to_string(boot_cycle_) +
               " has not completed after " + std::to_string(now_ - boot_cycle_) + " cycles");
        }
        break;
      case Phase::kTraffic:
        Traffic();
        if (now_ >= traffic_from_ + kTrafficCycles && round_slots_[0] >= kMinSlots && round_slots_[1] >= kMinSlots) {
          EndRound();
        } else if (now_ > traffic_from_ + kTrafficCycles + kArmBound) {
          Fail("two-cycle write slots of threads 0 and 1 after the reset: " + std::to_string(round_slots_[0]) + " and " +
               std::to_string(round_slots_[1]) + ", expected " + std::to_string(kMinSlots) + " each");
        }
        break;
      case Phase::kArmed:
        Traffic();
        if (now_ > armed_from_ + kArmBound) {
          Fail("no two-cycle write slot of thread " + std::to_string(plan_[next_].tid) + " to place a reset against in " +
               std::to_string(kArmBound) + " cycles");
        }
        break;
      case Phase::kBoot:
        break;
    }
  }

  // Find the slots that started in the cycle before, then place a reset in this cycle if it is due
  void OnDrive(PortsIn& in) override {
    const uint64_t cycle = model_.cycle();
    const SmtArb& arb = model_.arbiter();
    std::array<bool, kThreads> first{};
    for (int t = 0; t < kThreads; ++t) {
      const bool second = arb.second_due(t) && !model_.thread_walk(t);
      first[t] = second && !second_seen_[t] && cycle > 0 && ((cycle - 1) & 1) == static_cast<uint64_t>(t) &&
                 model_.mode() == kModePart && model_.train().write_two(t);
      second_seen_[t] = second;
      round_slots_[t] += first[t];
      slots_[t] += first[t];
    }
    if (phase_ != Phase::kArmed) return;

    const Target& target = plan_[next_];
    const int t = target.tid;
    bool reset = false;
    if (target.offset == 1) {
      reset = first[t];
    } else if (target.offset == 2) {
      if (second_cycle_ && cycle == second_cycle_at_) {
        Check(arb.second_due(t), "the second cycle of thread " + std::to_string(t) + "'s slot is not due in cycle " +
                                     std::to_string(cycle) + " after reset");
        reset = true;
      }
      if (first[t]) {
        second_cycle_ = true;
        second_cycle_at_ = cycle + 1;
      }
    } else if ((cycle & 1) == static_cast<uint64_t>(t) && model_.mode() == kModePart && model_.train().write_two(t) &&
               !second_seen_[t]) {
      // Step a copy of the model with this cycle's inputs to learn whether the cycle starts a slot
      BpuModel probe(model_);
      probe.set_event_callback(nullptr);
      probe.step(in);
      reset = probe.arbiter().second_due(t) && !probe.thread_walk(t) && probe.train().write_two(t);
    }
    if (!reset) return;

    std::printf("harness: %s: rst_n low in harness cycle %" PRIu64 " (cycle %" PRIu64
                " after reset), %d cycles after the first cycle of a two-cycle write slot of thread %d\n",
                name_.c_str(), now_ + ResetCycles(), cycle, target.offset, t);
    in = PortsIn();
    ++placed_[t][target.offset];
    ++next_;
    second_cycle_ = false;
    second_seen_.fill(false);
    phase_ = Phase::kBoot;
  }

  // Forget the core and the APB master in the first cycle after a reset, and request partitioned mode
  void Boot() {
    core_ = Core();
    apb_ = Apb();
    mode_ = ModeWatch();
    core_.retire_latency = 8 + rng_() % 6;
    for (int t = 0; t < kThreads; ++t) Build(t);
    boot_cycle_ = now_;
    ++rounds_;
    RequestMode(kModePart);
    phase_ = Phase::kMode;
  }

  // Build a ring of windows with two noisy conditionals each and an indirect jump back into the ring
  void Build(int t) {
    Program& program = core_.thread(t).program;
    for (uint64_t i = 0; i < kRing; ++i) {
      const uint64_t window = base_[t] + i * kWindowApart;
      const uint64_t next = Pc(base_[t] + (i + 1) % kRing * kWindowApart, 0);
      conditionals_[Pc(window, 2)] = next;
      conditionals_[Pc(window, 4)] = next;
      if (i + 1 < kRing) program.Add(Pc(window, kSlotJump), kBrJal, next);
    }
    const uint64_t jump = Pc(base_[t] + (kRing - 1) * kWindowApart, kSlotJump);
    const uint64_t base = base_[t];
    program.rule = [this, jump, base](uint64_t pc, Branch& branch) {
      if (pc == jump) {
        branch.type = kBrJalr;
        branch.target = Pc(base + (rng_() % 3) * kWindowApart, 0);
        return true;
      }
      const auto it = conditionals_.find(pc);
      if (it == conditionals_.end()) return false;
      branch.type = kBrCond;
      branch.target = it->second;
      branch.taken = (visits_[pc]++ % kPeriod == 0) != (rng_() % kNoise == 0);
      return true;
    };
  }

  // Change the stall hints now and then and keep the cache ready in seven cycles of eight
  void Traffic() {
    if (rng_() % 8 == 0) {
      for (int t = 0; t < kThreads; ++t) core_.stall[t] = rng_() % 4 == 0;
    }
    core_.fetch_ready = rng_() % 8 != 0;
  }

  // Arm the next reset, or check what the run placed and finish
  void EndRound() {
    for (int t = 0; t < kThreads; ++t) {
      Check(core_.thread(t).retired_blocks > 0, "thread " + std::to_string(t) + " retired nothing after the reset in cycle " +
                                                    std::to_string(boot_cycle_));
    }
    if (next_ < plan_.size()) {
      phase_ = Phase::kArmed;
      armed_from_ = now_;
      second_cycle_ = false;
      return;
    }
    for (const Target& target : plan_) {
      Check(placed_[target.tid][target.offset] > 0, "no reset placed " + std::to_string(target.offset) +
                                                         " cycles after the first cycle of a slot of thread " +
                                                         std::to_string(target.tid));
    }
    finished_ = true;
  }

  std::string Details() const override {
    std::ostringstream s;
    s << "round " << rounds_ << ", resets " << next_ << "/" << plan_.size() << " placed at write_first t0/t1 "
      << placed_[0][0] << "/" << placed_[1][0] << ", at write_first+1 " << placed_[0][1] << "/" << placed_[1][1]
      << ", at write_first+2 " << placed_[0][2] << "/" << placed_[1][2] << ", two-cycle write slots " << slots_[0] << "/"
      << slots_[1];
    return s.str();
  }

 private:
  bool power_up_ = false;
  std::array<uint64_t, kThreads> base_{};
  std::map<uint64_t, uint64_t> conditionals_;
  std::map<uint64_t, uint64_t> visits_;
  std::vector<Target> plan_;
  size_t next_ = 0;
  Phase phase_ = Phase::kBoot;
  uint64_t boot_cycle_ = 0;
  uint64_t traffic_from_ = 0;
  uint64_t armed_from_ = 0;
  int rounds_ = 0;
  bool second_cycle_ = false;
  uint64_t second_cycle_at_ = 0;
  std::array<bool, kThreads> second_seen_{};
  std::array<uint64_t, kThreads> round_slots_{};
  std::array<uint64_t, kThreads> slots_{};
  std::array<std::array<uint64_t, 3>, kThreads> placed_{};
};
#include "chj_directed_history.h"

std::unique_ptr<Scenario> MakeScenario(const std::string& test, uint64_t seed, const BpuModel& model) {
  if (test == "stall_hint_register") return std::unique_ptr<Scenario>(new StallHintScenario(seed, model));
  if (test == "hold_mutual") return std::unique_ptr<Scenario>(new HoldMutualScenario(seed, model));
  if (test == "part_alias_16k") return std::unique_ptr<Scenario>(new PartAlias16kScenario(seed, model));
  if (test == "straddle_mode_change") return std::unique_ptr<Scenario>(new StraddleScenario(seed, model));
  if (test == "bimodal_tenant") return std::unique_ptr<Scenario>(new BimodalScenario(seed, model));
  if (test == "replay_keeps_tail") return std::unique_ptr<Scenario>(new ReplayScenario(seed, model));
  if (test == "epoch_drop") return std::unique_ptr<Scenario>(new EpochScenario(seed, model));
  if (test == "start_same_cycle_block_end") return std::unique_ptr<Scenario>(new StartBlockEndScenario(seed, model));
  if (test == "two_thread_redirect_retire") return std::unique_ptr<Scenario>(new TwoThreadScenario(seed, model));
  if (test == "path_repair") return std::unique_ptr<Scenario>(new PathRepairScenario(seed, model));
  if (test == "flush_errors") return std::unique_ptr<Scenario>(new FlushErrorsScenario(seed, model));
  if (test == "flush_epoch") return std::unique_ptr<Scenario>(new FlushEpochScenario(seed, model));
  if (test == "asid_flush_tenant") return std::unique_ptr<Scenario>(new AsidFlushTenantScenario(seed, model));
  if (test == "cid_reuse_nine") return std::unique_ptr<Scenario>(new CidReuseScenario(seed, model));
  if (test == "reuse_quiesce_chains") {
    return std::unique_ptr<Scenario>(new ReuseQuiesceScenario(test, false, seed, model));
  }
  if (test == "reuse_flush_chains") return std::unique_ptr<Scenario>(new ReuseQuiesceScenario(test, true, seed, model));
  if (test == "reuse_restart_epoch") return std::unique_ptr<Scenario>(new RestartEpochScenario(seed, model));
  if (test == "part_flush_training") return std::unique_ptr<Scenario>(new PartFlushTrainingScenario(seed, model));
  if (test == "chain_scrub_abort") return std::unique_ptr<Scenario>(new ScrubAbortScenario(seed, model));
  if (test == "btb_victim_in_flight") return std::unique_ptr<Scenario>(new VictimInFlightScenario(seed, model));
  if (test == "readahead_urgent") return std::unique_ptr<Scenario>(new ReadaheadUrgentScenario(seed, model));
  if (test == "port_register_reset") return std::unique_ptr<Scenario>(new PortRegisterResetScenario(seed, model));
  if (test == "retire_after_redirect") return std::unique_ptr<Scenario>(new RetireAfterRedirectScenario(seed, model));
  if (test == "scrub_tail_parked") return std::unique_ptr<Scenario>(new ScrubTailParkedScenario(seed, model));
  if (test == "walk_rows") return std::unique_ptr<Scenario>(new WalkRowsScenario(seed, model));
  if (test == "selflink_list") return std::unique_ptr<Scenario>(new SelfLinkListScenario(seed, model));
  if (test == "hist_squash_mix") return std::unique_ptr<Scenario>(new HistSquashScenario(seed, model));
  if (test == "pot_fill") return std::unique_ptr<Scenario>(new PotFillScenario(seed, model));
  if (test == "learn_same_set") return std::unique_ptr<Scenario>(new LearnSameSetScenario(seed, model));
  if (test == "jalr_two_calls") return std::unique_ptr<Scenario>(new TwoCallsScenario(seed, model));
  if (test == "use_alt_two_lanes") return std::unique_ptr<Scenario>(new UseAltLanesScenario(seed, model));
  if (test == "wrap_edge_single") return std::unique_ptr<Scenario>(new WrapEdgeScenario(test, kModeSingle, seed, model));
  if (test == "wrap_edge_shared") return std::unique_ptr<Scenario>(new WrapEdgeScenario(test, kModeShared, seed, model));
  if (test == "wrap_edge_part") return std::unique_ptr<Scenario>(new WrapEdgeScenario(test, kModePart, seed, model));
  if (test == "reset_write_slot") return std::unique_ptr<Scenario>(new ResetWriteSlotScenario(test, false, seed, model));
  if (test == "reset_power_up") return std::unique_ptr<Scenario>(new ResetWriteSlotScenario(test, true, seed, model));
  if (test == "hist_tenant_start_single" || test == "hist_tenant_start_shared") {
    const uint8_t mode = test == "hist_tenant_start_single" ? kModeSingle : kModeShared;
    return std::unique_ptr<Scenario>(new TenantHistoryScenario(test, mode, {Switch::kStart}, seed, model));
  }
  if (test == "hist_tenant_change_single" || test == "hist_tenant_change_shared") {
    const uint8_t mode = test == "hist_tenant_change_single" ? kModeSingle : kModeShared;
    return std::unique_ptr<Scenario>(
        new TenantHistoryScenario(test, mode, {Switch::kMispredict}, seed, model));
  }
  if (test == "hist_tenant_older_single" || test == "hist_tenant_older_shared") {
    const uint8_t mode = test == "hist_tenant_older_single" ? kModeSingle : kModeShared;
    return std::unique_ptr<Scenario>(
        new TenantHistoryScenario(test, mode,
                                  {Switch::kOlderExecute, Switch::kOlderPredecode, Switch::kOlderMarked}, seed,
                                  model));
  }
  if (test == "hist_mark_cycle_single") {
    return std::unique_ptr<Scenario>(new TenantHistoryScenario(
        test, kModeSingle, {Switch::kSameCycle, Switch::kNextCycle, Switch::kNextCycle}, seed, model));
  }
  if (test == "hist_mark_cycle_shared") {
    return std::unique_ptr<Scenario>(new TenantHistoryScenario(
        test, kModeShared,
        {Switch::kSameCycle, Switch::kNextCycle, Switch::kOlderExecute, Switch::kOlderPredecode}, seed, model, 1));
  }
  if (test == "hist_mark_cycle_part") {
    return std::unique_ptr<Scenario>(
        new TenantHistoryScenario(test, kModePart, {Switch::kSameCycle, Switch::kNextCycle}, seed, model));
  }

  // Histories that must survive: mode, kind and the thread under test
  struct Keeping {
    uint8_t mode;
    Switch kind;
    int tid;
  };
  const std::map<std::string, Keeping> keeping{
      {"hist_mark_rewrite_single", {kModeSingle, Switch::kRewritten, 0}},
      {"hist_mark_rewrite_shared", {kModeShared, Switch::kRewritten, 1}},
      {"hist_mark_other_shared", {kModeShared, Switch::kOtherClear, 0}},
      {"hist_mark_other_part", {kModePart, Switch::kOtherClear, 1}},
      {"hist_mark_replay_single", {kModeSingle, Switch::kReplay, 0}},
      {"hist_mark_replay_shared", {kModeShared, Switch::kReplay, 1}}};
  const auto keep = keeping.find(test);
  if (keep != keeping.end()) {
    const Keeping& k = keep->second;
    return std::unique_ptr<Scenario>(new TenantHistoryScenario(test, k.mode, {k.kind}, seed, model, k.tid));
  }
  if (test == "hist_mark_map_miss") return std::unique_ptr<Scenario>(new MapMissScenario(test, seed, model));
  if (test == "hist_fold_leak_single") return std::unique_ptr<Scenario>(new FoldLeakScenario(test, kModeSingle, seed, model));
  if (test == "hist_fold_leak_shared") return std::unique_ptr<Scenario>(new FoldLeakScenario(test, kModeShared, seed, model));
  return nullptr;
}

}  // namespace

std::vector<std::string> DirectedTestNames() {
  return {"stall_hint_register", "hold_mutual", "part_alias_16k", "straddle_mode_change", "bimodal_tenant", "replay_keeps_tail", "epoch_drop", "start_same_cycle_block_end",
          "two_thread_redirect_retire", "path_repair", "flush_errors", "flush_epoch", "asid_flush_tenant",
          "cid_reuse_nine", "part_flush_training", "chain_scrub_abort", "btb_victim_in_flight",
          "readahead_urgent", "port_register_reset", "retire_after_redirect", "scrub_tail_parked",
          "selflink_list", "walk_rows", "hist_squash_mix", "wrap_edge_single", "wrap_edge_shared",
          "wrap_edge_part", "use_alt_two_lanes", "jalr_two_calls", "learn_same_set", "pot_fill",
          "reset_write_slot", "reset_power_up", "reuse_quiesce_chains", "reuse_flush_chains",
          "reuse_restart_epoch",
          "hist_tenant_start_single", "hist_tenant_start_shared", "hist_tenant_change_single",
          "hist_tenant_change_shared", "hist_tenant_older_single", "hist_tenant_older_shared",
          "hist_fold_leak_single", "hist_fold_leak_shared", "hist_mark_cycle_single", "hist_mark_cycle_shared",
          "hist_mark_cycle_part", "hist_mark_rewrite_single", "hist_mark_rewrite_shared", "hist_mark_other_shared",
          "hist_mark_other_part", "hist_mark_replay_single", "hist_mark_replay_shared", "hist_mark_map_miss"};
}

bool IsDirectedTest(const std::string& test) {
  const std::vector<std::string> names = DirectedTestNames();
  return std::find(names.begin(), names.end(), test) != names.end();
}

DirectedStimulus::DirectedStimulus(const std::string& test, uint64_t seed, const BpuModel& model)
    : scenario_(MakeScenario(test, seed, model)) {
  if (!scenario_) throw std::invalid_argument("unknown directed test " + test);
}

DirectedStimulus::~DirectedStimulus() = default;

void DirectedStimulus::drive(uint64_t cycle, const PortsOut& prev, PortsIn& in) {
  (void)prev;
  in = PortsIn();
  const uint64_t reset_cycles = scenario_->ResetCycles();
  in.rst_n = cycle >= reset_cycles;
  try {
    if (!in.rst_n) {
      scenario_->DriveReset(cycle, in);
      return;
    }
    scenario_->Drive(cycle - reset_cycles, in);
  } catch (const std::exception& error) {
    throw std::runtime_error(scenario_->name() + ": " + error.what());
  }
}

void DirectedStimulus::observe(uint64_t cycle, const PortsIn& in, const PortsOut& out) {
  if (!in.rst_n) return;
  try {
    scenario_->Observe(cycle - scenario_->ResetCycles(), in, out);
  } catch (const std::exception& error) {
    throw std::runtime_error(scenario_->name() + ": " + error.what());
  }
}

bool DirectedStimulus::done() const { return scenario_->finished(); }

std::string DirectedStimulus::summary() const { return scenario_->Summary(); }

bool DirectedStimulus::random_init() const { return scenario_->RandomInit(); }

}  // namespace chj
