// Chojnice-BPU model pre-computation tests
#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <vector>

#include "chj_model.h"

namespace {

using chj::BpuModel;
using chj::Event;
using chj::EventKind;
using chj::PortsIn;
using chj::PortsOut;

int failures = 0;
int checks = 0;

#define CHECK(cond, ...)                                            \
  do {                                                              \
    ++checks;                                                       \
    if (!(cond)) {                                                  \
      ++failures;                                                   \
      std::printf("  FAIL %s:%d: %s: ", __FILE__, __LINE__, #cond); \
      std::printf(__VA_ARGS__);                                     \
      std::printf("\n");                                            \
    }                                                               \
  } while (0)

using ull = unsigned long long;

// Hash of the specification, written out again here
uint16_t Hash(uint64_t pc) {
  return static_cast<uint16_t>((pc & 0x3FF) ^ ((pc >> 10) & 0x3FF) ^ ((pc >> 20) & 0x3FF) ^
                               ((pc >> 30) & 0xFF));
}

uint64_t Pc(uint64_t window, unsigned slot) { return (window << 4) | slot; }

constexpr uint64_t kWalkEnd = 2048;
using chj::kAddrCtrl;
using chj::kAddrErr;
constexpr uint32_t kCtrlReset = 0x42C;  // wait 4, threshold 2, lookahead and pce on

// Counters of the pre-computation path
enum : int {
  kLaunched = 13,
  kCompleted = 14,
  kAborted = 15,
  kNoTrans = 16,
  kUsable = 17,
  kUsed = 18,
  kCorrect = 19,
  kSnoopsDropped = 20,
  kPclDropped = 26,
  kWait = 28,
  kFiltered = 31
};

// One instruction of the test programs, 4 bytes each
struct Load {
  uint64_t addr = 0;
  uint16_t imm = 0;
  uint64_t value = 0;
};
struct Branch {
  bool valid = false;
  uint8_t slot = 0;
  uint8_t type = chj::kBrNone;
  uint64_t target = 0;
};

// A program of thread 0: branch and loads of a window for a loop iteration
struct Program {
  uint64_t head = 0;  // first PC of the loop, counts iterations
  std::function<Branch(uint64_t window, unsigned from_slot, int iteration)> branch;
  std::function<std::map<unsigned, Load>(uint64_t window, int iteration)> loads;
  std::map<uint64_t, uint64_t> memory;  // doubleword values by byte address
};

// Follow the model's blocks like a core: redirect wrong ones, snoop, retire, answer loads
class Core {
 public:
  struct Block {
    uint16_t fsn = 0;
    uint64_t pc = 0;
    chj::BlockPred pred;
    uint64_t written = 0;
    bool correct = false;
    int iteration = -1;
    Branch truth;
    unsigned end = 15;  // last slot of a block without a branch
    uint64_t true_next = 0;
    bool redirect = false;
    bool snooped = false;
    unsigned loads_done = 0;
  };
  struct Pending {
    uint64_t due = 0;
    uint8_t tag = 0;
    uint8_t status = 0;
    uint64_t data = 0;
  };
  struct SnoopRecord {
    uint64_t cycle = 0;  // the cycle in which the snoop acts, one after it is presented
    uint16_t fsn = 0;
    uint64_t pc = 0;
    int iteration = 0;
  };
  struct Transfer {
    uint64_t cycle = 0;
    chj::PclReqOut req;
  };

  explicit Core(Program program) : program_(std::move(program)) {
    idle_.rst_n = true;
    idle_.fetch_ready = true;
    idle_.pcl_req_ready = true;
    model_.set_event_callback([this](const Event& event) { OnEvent(event); });
  }

  void Reset() {
    PortsIn in;
    for (int i = 0; i < 3; ++i) model_.step(in);
  }

  // Start thread 0 and run to the end of the walk
  void Start(uint64_t pc, uint16_t asid) {
    PortsIn in = idle_;
    in.ex_redirect.valid = true;
    in.ex_redirect.kind = chj::kRedirStart;
    in.ex_redirect.pc = pc;
    in.ex_redirect.asid = asid;
    resume_pc_ = pc;
    last_iteration_ = -1;
    Step(in);
  }

  PortsOut Step(PortsIn in) {
    const uint64_t cycle = model_.cycle();
    if (inject_.valid) {
      // Apply a mispredict of the test at an in-flight block, squashing the younger ones
      if (inject_execute_) {
        in.ex_redirect = inject_;
      } else {
        in.pd_redirect = inject_;
      }
      size_t keep = 0;
      while (keep < blocks_.size() && blocks_[keep].fsn != inject_.fsn) ++keep;
      if (keep < blocks_.size()) {
        blocks_[keep].redirect = false;
        blocks_[keep].truth.slot = inject_.slot;
        blocks_.resize(keep + 1);
      }
      inject_ = chj::RedirectIn{};
      inject_execute_ = false;
    }
    if (!manual_) Drive(cycle, in);
    if (inject_rsp_valid_) {
      in.pcl_rsp_valid = true;
      in.pcl_rsp_tag = inject_rsp_tag_;
      in.pcl_rsp_status = 0;
      in.pcl_rsp_data = 0;
      inject_rsp_valid_ = false;
    }
    in.pcl_req_ready = pcl_ready_;

    // Drop the block written in the cycle that presents a redirect, which squashes it a cycle later
    squashing_ = in.pd_redirect.valid || in.ex_redirect.valid;
    const PortsOut out = model_.step(in);
    squashing_ = false;
    if (out.pcl_req.valid && in.pcl_req_ready) {
      transfers_.push_back({cycle, out.pcl_req});
      Pending pending;
      pending.due = cycle + pcl_latency_;
      pending.tag = out.pcl_req.tag;
      const auto found = program_.memory.find(out.pcl_req.addr << 3);
      pending.status = found == program_.memory.end() || no_translation_ ? 1 : 0;
      pending.data = found == program_.memory.end() ? 0 : found->second;
      if (answer_) responses_.push_back(pending);
    }
    if (out.pcl_req.valid) presented_.push_back({cycle, out.pcl_req});
    std::array<uint32_t, chj::kCounters> counts{};
    for (int i = 0; i < chj::kCounters; ++i) counts[i] = model_.counter(0, i);
    counts_[cycle] = counts;
    return out;
  }
  PortsOut Step() { return Step(idle_); }
  void Run(uint64_t cycles) {
    const uint64_t end = model_.cycle() + cycles;
    while (model_.cycle() < end) Step();
  }
  void RunUntil(const std::function<bool()>& done, uint64_t limit) {
    const uint64_t end = model_.cycle() + limit;
    while (!done() && model_.cycle() < end) Step();
  }

  uint32_t Counter(int index) const { return model_.counter(0, index); }

  // Events of one counter counted in a cycle, read after that cycle
  uint32_t Counted(uint64_t cycle, int index) const {
    const auto now = counts_.find(cycle);
    const auto before = counts_.find(cycle - 1);
    if (now == counts_.end() || before == counts_.end()) return 0xFFFFFFFF;
    return now->second[index] - before->second[index];
  }

  // First cycle at or after from in which a counter counted
  uint64_t FirstCount(int index, uint64_t from) const {
    for (auto it = counts_.lower_bound(from); it != counts_.end(); ++it) {
      if (Counted(it->first, index) != 0 && Counted(it->first, index) != 0xFFFFFFFF) return it->first;
    }
    return 0;
  }

  // Inject an execute mispredict with an ASID in the next step
  void ExecuteMispredict(uint16_t fsn, uint8_t slot, uint8_t type, uint64_t pc, uint16_t asid) {
    Mispredict(fsn, slot, type, pc);
    inject_.asid = asid;
    inject_execute_ = true;
  }

  // Inject a mispredict redirect in the next step
  void Mispredict(uint16_t fsn, uint8_t slot, uint8_t type, uint64_t pc) {
    inject_.valid = true;
    inject_.tid = 0;
    inject_.fsn = fsn;
    inject_.slot = slot;
    inject_.type = type;
    inject_.taken = true;
    inject_.pc = pc;
  }

  // Write CTRL through the APB like a bus master: setup, access, wait for PREADY
  void WriteCtrl(uint32_t value) { WriteReg(kAddrCtrl, value); }
  void WriteReg(uint16_t addr, uint32_t value) {
    PortsIn in = idle_;
    in.psel = true;
    in.pwrite = true;
    in.paddr = addr;
    in.pwdata = value;
    in.pstrb = 0xF;
    Step(in);
    in.penable = true;
    for (int i = 0; i < 4; ++i) {
      if (Step(in).pready) break;
    }
  }
  uint32_t Read(uint16_t addr) {
    PortsIn in = idle_;
    in.psel = true;
    in.paddr = addr;
    Step(in);
    in.penable = true;
    for (int i = 0; i < 4; ++i) {
      const PortsOut out = Step(in);
      if (out.pready) return out.prdata;
    }
    return 0xDEADBEEF;
  }

  BpuModel model_;
  PortsIn idle_;
  Program program_;
  bool manual_ = false;
  bool answer_ = true;
  bool no_translation_ = false;
  bool pcl_ready_ = true;
  unsigned pcl_latency_ = 1;
  unsigned snoop_delay_ = 1;
  unsigned redirect_delay_ = 2;
  unsigned retire_delay_ = 24;
  std::deque<Block> blocks_;
  std::deque<Pending> responses_;
  std::vector<SnoopRecord> snooped_;
  std::vector<Transfer> transfers_;
  std::vector<Transfer> presented_;
  std::vector<Block> written_;
  std::vector<Block> retired_;
  std::set<uint64_t> skip_pcs_;
  std::map<uint64_t, std::array<uint32_t, chj::kCounters>> counts_;
  chj::RedirectIn inject_;
  bool inject_execute_ = false;
  bool inject_rsp_valid_ = false;
  uint8_t inject_rsp_tag_ = 0;

 private:
  void OnEvent(const Event& event) {
    if (event.kind != EventKind::kBlockPredicted || event.tid != 0 || squashing_) return;
    Block block;
    block.fsn = event.fsn;
    block.pc = event.pc;
    block.pred = event.pred;
    block.written = event.cycle;
    const bool after_good = blocks_.empty() ? true : blocks_.back().correct && !blocks_.back().redirect;
    const uint64_t expected = blocks_.empty() ? resume_pc_ : blocks_.back().true_next;
    const int previous = blocks_.empty() ? last_iteration_ : blocks_.back().iteration;
    block.correct = after_good && block.pc == expected;
    if (block.correct) {
      block.iteration = previous + (block.pc == program_.head ? 1 : 0);
      block.truth = program_.branch(block.pc >> 4, block.pc & 0xF, block.iteration);
      const unsigned true_end = block.truth.valid ? block.truth.slot : 15u;
      if (block.pred.end_slot < true_end) {
        // A false BTB hit ends the block early at an instruction that is not a branch
        block.truth = Branch{};
        block.end = block.pred.end_slot;
        block.true_next = Pc(block.pc >> 4, (block.end | 1u) + 1);
        block.redirect = block.pred.taken || block.pred.next_pc != block.true_next;
      } else if (block.truth.valid) {
        block.true_next = block.truth.target;
        block.redirect = block.pred.end_slot != block.truth.slot || !block.pred.taken ||
                         block.pred.next_pc != block.truth.target;
      } else {
        block.true_next = ((block.pc >> 4) + 1) << 4;
        block.redirect = block.pred.taken || block.pred.next_pc != block.true_next;
      }
    }
    blocks_.push_back(block);
    written_.push_back(block);
  }

  void Drive(uint64_t cycle, PortsIn& in) {
    // Redirect the oldest wrong block and squash the younger ones
    for (size_t i = 0; i < blocks_.size() && !in.pd_redirect.valid; ++i) {
      Block& block = blocks_[i];
      if (!block.correct) break;
      if (!block.redirect) continue;
      if (cycle < block.written + redirect_delay_) break;
      in.pd_redirect.valid = true;
      in.pd_redirect.tid = 0;
      in.pd_redirect.fsn = block.fsn;
      in.pd_redirect.slot = static_cast<uint8_t>(block.truth.valid ? block.truth.slot : block.end);
      in.pd_redirect.type = block.truth.valid ? block.truth.type : uint8_t{chj::kBrNone};
      in.pd_redirect.taken = block.truth.valid;
      in.pd_redirect.pc = block.true_next;
      block.redirect = false;
      block.pred.end_slot = in.pd_redirect.slot;
      block.pred.taken = block.truth.valid;
      block.pred.next_pc = block.true_next;
      blocks_.resize(i + 1);
      break;
    }

    // Snoop the loads of correct blocks, two a cycle, oldest first
    int lanes = 0;
    for (Block& block : blocks_) {
      if (!block.correct || block.redirect) break;
      if (block.snooped) continue;
      if (cycle < block.written + snoop_delay_) break;
      const unsigned end = block.truth.valid ? block.truth.slot : block.end;
      const std::map<unsigned, Load> loads = program_.loads(block.pc >> 4, block.iteration);
      std::vector<std::pair<unsigned, Load>> due;
      for (const auto& [slot, load] : loads) {
        if (slot >= (block.pc & 0xF) && slot <= end) due.push_back({slot, load});
      }
      for (; block.loads_done < due.size() && lanes < chj::kSnoopLanes; ++block.loads_done) {
        const auto& [slot, load] = due[block.loads_done];
        if (skip_pcs_.count(Pc(block.pc >> 4, slot)) != 0) continue;
        chj::SnoopIn& snoop = in.snoop[lanes++];
        snoop.valid = true;
        snoop.tid = 0;
        snoop.fsn = block.fsn;
        snoop.pc = Pc(block.pc >> 4, slot);
        snoop.addr = load.addr;
        snoop.imm = load.imm;
        snoop.size = 3;
        snoop.value = load.value;
        snooped_.push_back({cycle + 1, block.fsn, snoop.pc, block.iteration});
      }
      if (block.loads_done < due.size()) break;
      block.snooped = true;
    }

    // Retire the head block once it is resolved
    if (!blocks_.empty()) {
      const Block& head = blocks_.front();
      if (head.correct && !head.redirect && head.snooped && cycle >= head.written + retire_delay_ &&
          !in.pd_redirect.valid) {
        chj::RetireIn& rec = in.retire[0];
        rec.valid = true;
        rec.tid = 0;
        rec.fsn = head.fsn;
        rec.block_end = true;
        if (head.truth.valid) {
          rec.slot = head.truth.slot;
          rec.type = head.truth.type;
          rec.taken = true;
          rec.target = head.truth.target;
        } else {
          rec.slot = static_cast<uint8_t>(head.end == 15 ? 14 : head.end);
          rec.type = chj::kBrNone;
        }
        // Continue from the retired block when the queue runs empty
        last_iteration_ = head.iteration;
        resume_pc_ = head.true_next;
        retired_.push_back(head);
        blocks_.pop_front();
      }
    }

    // Answer one pre-computation load whose latency has passed
    if (!inject_rsp_valid_ && !responses_.empty() && responses_.front().due <= cycle) {
      in.pcl_rsp_valid = true;
      in.pcl_rsp_tag = responses_.front().tag;
      in.pcl_rsp_status = responses_.front().status;
      in.pcl_rsp_data = responses_.front().data;
      responses_.pop_front();
    }
  }

  uint64_t resume_pc_ = 0;
  int last_iteration_ = -1;
  bool squashing_ = false;
};

// Virtual-dispatch loop: O loads arr[i], then the vtable and the function pointer, and the jalr
// sits far enough downstream for a chain to finish first
constexpr uint64_t kHeadWindow = 0x100;
constexpr uint64_t kJalrWindow = 0x114;
constexpr unsigned kJalrSlot = 4;
constexpr uint64_t kArray = 0x80000;
constexpr uint64_t kObjects = 0x90000;
constexpr uint64_t kVtables[2] = {0xA0000, 0xA1000};
constexpr uint64_t kFunctions[2] = {0x4000, 0x6000};  // byte addresses, windows 0x200 and 0x300

struct LoopShape {
  uint64_t jalr_window = kJalrWindow;
  unsigned jalr_slot = kJalrSlot;
  bool scattered = false;   // objects at addresses without a stride
  bool two_loads = false;   // O, then the function load in the jalr block
  uint64_t o_window = kHeadWindow;
  int exit_after = -1;      // last iteration before the loop runs into a straight stream
};
constexpr uint64_t kStreamWindow = 0x10000;

uint64_t Object(const LoopShape& shape, int iteration) {
  const int index = shape.scattered ? (37 * iteration) % 256 : iteration % 256;
  return kObjects + 0x40 * static_cast<uint64_t>(index);
}

Program DispatchLoop(std::function<int(int)> type_of, LoopShape shape = LoopShape{}) {
  Program program;
  program.head = Pc(kHeadWindow, 0);
  program.branch = [type_of, shape](uint64_t window, unsigned from, int iteration) {
    Branch branch;
    if (window == shape.jalr_window && from <= shape.jalr_slot) {
      branch.valid = true;
      branch.slot = static_cast<uint8_t>(shape.jalr_slot);
      branch.type = chj::kBrJalr;
      branch.target = kFunctions[type_of(iteration)] >> 1;
    } else if (window == (kFunctions[0] >> 5) || window == (kFunctions[1] >> 5)) {
      branch.valid = true;
      branch.slot = 0;
      branch.type = chj::kBrJal;
      const bool leave = shape.exit_after >= 0 && iteration >= shape.exit_after;
      branch.target = leave ? Pc(kStreamWindow, 0) : Pc(kHeadWindow, 0);
    }
    return branch;
  };
  program.loads = [type_of, shape](uint64_t window, int iteration) {
    std::map<unsigned, Load> loads;
    const int type = type_of(iteration);
    const uint64_t object = Object(shape, iteration);
    if (window == shape.o_window) {
      loads[0] = {kArray + 8 * static_cast<uint64_t>(iteration), 0, object};
      if (!shape.two_loads) {
        loads[2] = {object, 0, kVtables[type]};
        loads[4] = {kVtables[type] + 8, 8, kFunctions[type]};
      }
    } else if (window == shape.jalr_window && shape.two_loads) {
      loads[0] = {object + 8, 8, kFunctions[type]};
    }
    return loads;
  };
  for (int i = 0; i < 256; ++i) {
    const uint64_t object = Object(shape, i);
    program.memory[kArray + 8 * static_cast<uint64_t>(i)] = object;
    program.memory[object] = kVtables[type_of(i)];
    program.memory[object + 8] = kFunctions[type_of(i)];
  }
  program.memory[kVtables[0] + 8] = kFunctions[0];
  program.memory[kVtables[1] + 8] = kFunctions[1];
  return program;
}

int RandomType(int iteration) { return ((iteration * 7 + 3) / 5) & 1; }

// Reset, start thread 0 at the loop head with ASID 7 and pass the walk
void Boot(Core& core, uint32_t ctrl) {
  core.Reset();
  core.Start(Pc(kHeadWindow, 0), 7);
  core.Run(kWalkEnd - 1);
  core.WriteCtrl(ctrl);
}

// Run until two jalr blocks have retired, so that every link has been learned twice
void Learn(Core& core) {
  core.RunUntil([&] {
    int jalrs = 0;
    for (const Core::Block& block : core.retired_) jalrs += block.truth.type == chj::kBrJalr;
    return jalrs >= 2;
  }, 3000);
  core.Run(3);
}

struct Snooped {
  uint64_t cycle = 0;
  uint16_t fsn = 0;
  int iteration = 0;
};

// Run to the next snoop of a PC and return it
Snooped NextSnoop(Core& core, uint64_t pc) {
  const size_t seen = core.snooped_.size();
  Snooped found;
  core.RunUntil([&] {
    for (size_t i = seen; i < core.snooped_.size(); ++i) {
      if (core.snooped_[i].pc != pc) continue;
      found.cycle = core.snooped_[i].cycle;
      found.fsn = core.snooped_[i].fsn;
      found.iteration = core.snooped_[i].iteration;
      return true;
    }
    return false;
  }, 3000);
  CHECK(found.cycle != 0, "snoop of %#llx seen", static_cast<ull>(pc));
  return found;
}

// Run to the start of a cycle
void RunTo(Core& core, uint64_t cycle) {
  while (core.model_.cycle() < cycle) core.Step();
}

// Learn the links, launch on O, follow the loads, write the PBT, then use the result
void TestChainAndUse() {
  std::printf("learned chain, request timing, completion and a used result\n");
  Core core(DispatchLoop(RandomType));
  core.Reset();
  core.Start(Pc(kHeadWindow, 0), 7);
  core.Run(kWalkEnd - 1);
  core.WriteCtrl(kCtrlReset & ~0x8u);  // lookahead off in this test

  const uint64_t o_pc = Pc(kHeadWindow, 0);
  const uint64_t vtbl_pc = Pc(kHeadWindow, 2);
  const uint64_t fn_pc = Pc(kHeadWindow, 4);
  const uint64_t jalr_pc = Pc(kJalrWindow, kJalrSlot);

  // Run two iterations and check the learned links
  core.RunUntil([&] { return core.retired_.size() > 0 && core.retired_.back().iteration >= 1 &&
                             core.retired_.back().pc == Pc(kJalrWindow, 0); },
                2000);
  const chj::DependencePredictor& dep = core.model_.dependence();
  const auto find_link = [&](uint64_t producer, uint64_t consumer, uint8_t kind, uint16_t offset) {
    const uint16_t hp = Hash(producer);
    for (int w = 0; w < chj::kDepWays; ++w) {
      const chj::DepLink& link = dep.link(hp & 63, w);
      if (link.valid && link.kind == kind && link.ptag == chj::DepTag(hp) && link.chash == Hash(consumer) &&
          link.offset == offset && link.ctx.Packed() == 0) {
        return static_cast<int>(link.conf);
      }
    }
    return -1;
  };
  // Each consumer snoop and each trained jalr adds one, visible four cycles after it
  core.Run(4);
  const uint64_t learned_by = core.model_.cycle() - 4;
  int vtbl_snoops = 0;
  int fn_snoops = 0;
  for (const Core::SnoopRecord& snoop : core.snooped_) {
    if (snoop.cycle > learned_by) continue;
    if (snoop.pc == vtbl_pc) ++vtbl_snoops;
    if (snoop.pc == fn_pc) ++fn_snoops;
  }
  int jalr_retires = 0;
  for (const Core::Block& block : core.retired_) {
    if (block.pc == Pc(kJalrWindow, 0)) ++jalr_retires;
  }
  CHECK(core.Counter(kSnoopsDropped) == 0, "no snoop dropped");
  CHECK(find_link(o_pc, vtbl_pc, chj::kDepL2L, 0) == std::min(3, vtbl_snoops),
        "O to vtable link conf %d after %d", find_link(o_pc, vtbl_pc, chj::kDepL2L, 0), vtbl_snoops);
  CHECK(find_link(vtbl_pc, fn_pc, chj::kDepL2L, 8) == std::min(3, fn_snoops),
        "vtable to function link conf %d after %d", find_link(vtbl_pc, fn_pc, chj::kDepL2L, 8),
        fn_snoops);
  CHECK(jalr_retires == 2 && find_link(fn_pc, jalr_pc, chj::kDepL2J, 0) == 2,
        "function to jalr link conf %d after %d", find_link(fn_pc, jalr_pc, chj::kDepL2J, 0),
        jalr_retires);

  // Follow the first launch of the O load after the links are confident
  const size_t seen = core.snooped_.size();
  core.RunUntil([&] {
    for (size_t i = seen; i < core.snooped_.size(); ++i) {
      if (core.snooped_[i].pc == o_pc) return true;
    }
    return false;
  }, 2000);
  uint64_t c = 0;
  uint16_t o_fsn = 0;
  int iteration = 0;
  for (size_t i = seen; i < core.snooped_.size(); ++i) {
    if (core.snooped_[i].pc == o_pc) {
      c = core.snooped_[i].cycle;
      o_fsn = core.snooped_[i].fsn;
      iteration = core.snooped_[i].iteration;
    }
  }
  const uint64_t object = kObjects + 0x40 * static_cast<uint64_t>(iteration);
  const uint64_t vtable = kVtables[RandomType(iteration)];
  const uint64_t function = kFunctions[RandomType(iteration)];
  const uint32_t launched = core.Counter(kLaunched);
  const size_t transfers = core.transfers_.size();
  core.Run(12);

  // O and the vtable load launch in c+2, the function load's zero-load chain in c+3
  CHECK(core.Counter(kLaunched) == launched + 3, "three launches %u", core.Counter(kLaunched) - launched);
  std::vector<Core::Transfer> sent(core.transfers_.begin() + static_cast<long>(transfers),
                                   core.transfers_.end());
  CHECK(sent.size() == 3, "three requests, %zu", sent.size());
  if (sent.size() == 3) {
    CHECK(sent[0].cycle == c + 4 && sent[0].req.tag == 0 && sent[0].req.addr == object >> 3 &&
              sent[0].req.asid == 7 && sent[0].req.priv == 0 && sent[0].req.tid == 0,
          "O chain first load: cycle c+%lld tag %u addr %#llx asid %u",
          static_cast<long long>(sent[0].cycle - c), sent[0].req.tag,
          static_cast<ull>(sent[0].req.addr << 3), sent[0].req.asid);
    CHECK(sent[1].cycle == c + 5 && sent[1].req.tag == 1 && sent[1].req.addr == (vtable + 8) >> 3,
          "vtable chain load: cycle c+%lld tag %u", static_cast<long long>(sent[1].cycle - c),
          sent[1].req.tag);
    CHECK(sent[2].cycle == c + 7 && sent[2].req.tag == 0 && sent[2].req.addr == (vtable + 8) >> 3,
          "O chain second load: cycle c+%lld tag %u", static_cast<long long>(sent[2].cycle - c),
          sent[2].req.tag);
  }

  // The O chain completes last, in c+9, and leaves its result in the PBT
  const uint16_t hj = Hash(jalr_pc);
  const chj::PbtEntry& pbt = core.model_.correspondence().pbt(hj & 31);
  CHECK(pbt.valid && pbt.tag == chj::PbtTag(hj) && pbt.simple.valid && pbt.simple.opc == o_pc &&
            pbt.simple.ofsn == o_fsn && pbt.simple.target == function >> 1 && !pbt.lookahead.valid,
        "PBT simple result opc %#llx fsn %u target %#llx", static_cast<ull>(pbt.simple.opc),
        pbt.simple.ofsn, static_cast<ull>(pbt.simple.target));
  for (int i = 0; i < chj::kChains; ++i) {
    CHECK(!core.model_.pce().chain(i).Valid(), "chain %d free after completion", i);
  }

  // Run until the jalr block predicts with a used result and check it
  core.RunUntil([&] { return core.Counter(kUsed) >= 3; }, 4000);
  CHECK(core.Counter(kUsed) >= 3, "results used %u", core.Counter(kUsed));
  bool checked = false;
  for (const Core::Block& block : core.written_) {
    if (block.pc != Pc(kJalrWindow, 0) || !block.correct || block.iteration < iteration + 3) continue;
    const chj::Ftq::Entry& entry = core.model_.ftq_entry(0, block.fsn);
    if (entry.start_pc != block.pc || !entry.meta.pce.used) continue;
    CHECK(entry.meta.pce.usable && !entry.meta.pce.lookahead && entry.meta.pce.pbt_idx == (hj & 31),
          "used metadata");
    CHECK(block.pred.next_pc == entry.meta.pce.target &&
              entry.meta.pce.target == kFunctions[RandomType(block.iteration)] >> 1,
          "used target %#llx for iteration %d", static_cast<ull>(block.pred.next_pc),
          block.iteration);
    checked = true;
    break;
  }
  CHECK(checked, "a used block is in the queue");
  CHECK(core.Counter(kCorrect) >= 1 && core.Counter(kUsable) >= core.Counter(kUsed),
        "correct %u usable %u used %u", core.Counter(kCorrect), core.Counter(kUsable),
        core.Counter(kUsed));
}


// A mispredict that squashes O aborts its chains; the transferred load keeps its tag
void TestRedirectAbort() {
  std::printf("redirect with chains in flight\n");
  Core core(DispatchLoop(RandomType));
  Boot(core, kCtrlReset & ~0x8u);
  Learn(core);
  core.pcl_latency_ = 12;
  const uint64_t o_pc = Pc(kHeadWindow, 0);
  const Snooped o = NextSnoop(core, o_pc);
  const uint64_t c = o.cycle;
  const uint64_t object = Object(LoopShape{}, o.iteration);

  // Squash from the F block before O in c+4, when O's first load is transferred
  RunTo(core, c + 3);
  const uint32_t aborted = core.Counter(kAborted);
  core.Mispredict(static_cast<uint16_t>(o.fsn - 1), 0, chj::kBrJal, o_pc);
  core.Step();
  core.Step();
  CHECK(core.Counted(c + 4, kAborted) == 3, "three chains aborted, %u", core.Counted(c + 4, kAborted));
  CHECK(!core.transfers_.empty() && core.transfers_.back().cycle == c + 4 &&
            core.transfers_.back().req.tag == 0,
        "O load transferred in the abort cycle");
  const chj::PrecomputeEngine& pce = core.model_.pce();
  CHECK(pce.chain(0).Valid() && pce.chain(0).aborted, "O chain keeps its entry");
  CHECK(!pce.chain(1).Valid() && !pce.chain(2).Valid(), "other chains freed");
  CHECK(pce.queue(0).count == 0, "vtable request left the queue");

  // Hold the tag until the response in c+16, handled in c+17
  RunTo(core, c + 17);
  CHECK(pce.chain(0).Valid() && pce.chain(0).aborted, "tag held until its response is handled");
  core.Step();
  CHECK(!pce.chain(0).Valid() || !pce.chain(0).aborted, "tag freed after its response");
  uint32_t later = 0;
  for (uint64_t cycle = c + 4; cycle <= c + 12; ++cycle) later += core.Counted(cycle, kCompleted);
  CHECK(core.Counter(kAborted) == aborted + 3 && later == 0,
        "nothing else counted for the aborted chains");
  for (const Core::Transfer& seen : core.presented_) {
    CHECK(!(seen.cycle > c + 4 && seen.cycle < c + 14), "nothing presented in c+%lld",
          static_cast<long long>(seen.cycle - c));
  }

  // O is fetched again in c+8, its snoop presented in c+9 acts in c+10, and its new chain takes
  // entry 1
  bool found = false;
  for (const Core::Transfer& seen : core.presented_) {
    if (seen.cycle != c + 14) continue;
    found = true;
    CHECK(seen.req.tag == 1 && seen.req.addr == object >> 3, "new O chain tag %u addr %#llx",
          seen.req.tag, static_cast<ull>(seen.req.addr << 3));
  }
  CHECK(found, "new O chain presented in c+14");
}

// No translation ends a chain; unknown tags set the error and count on thread 0
void TestNoTranslationAndTags() {
  std::printf("no translation and unknown tags\n");
  {
    Core core(DispatchLoop(RandomType));
    core.Reset();

    // A response in cycle 0 finds nothing outstanding
    PortsIn in = core.idle_;
    in.pcl_rsp_valid = true;
    in.pcl_rsp_tag = 3;
    core.manual_ = true;
    core.Step(in);
    CHECK(core.Read(kAddrErr) == 0x10, "pcl_tag flag after a response in cycle 0");
    CHECK(core.Counter(kPclDropped) == 1 && core.Counter(25) == 0,
          "pcl_rsp_dropped %u, errors %u", core.Counter(kPclDropped), core.Counter(25));
    CHECK(core.Counted(1, kPclDropped) == 1, "counted in the cycle after the response");
  }

  Core core(DispatchLoop(RandomType));
  Boot(core, kCtrlReset & ~0x8u);
  Learn(core);
  const uint64_t o_pc = Pc(kHeadWindow, 0);
  const uint64_t fn_pc = Pc(kHeadWindow, 4);

  // A response in the cycle of its own transfer, and a tag of 8 or more in a free cycle
  const Snooped first = NextSnoop(core, o_pc);
  RunTo(core, first.cycle + 4);
  core.inject_rsp_valid_ = true;
  core.inject_rsp_tag_ = 0;
  core.Step();
  RunTo(core, first.cycle + 7);
  core.inject_rsp_valid_ = true;
  core.inject_rsp_tag_ = 12;
  core.Run(10);
  CHECK(core.Counted(first.cycle + 5, kPclDropped) == 1 &&
            core.Counted(first.cycle + 8, kPclDropped) == 1 && core.Counter(kPclDropped) == 2,
        "both responses dropped in the next cycle");
  CHECK(core.Counted(first.cycle + 9, kCompleted) == 1, "O chain still completes in c+9");
  CHECK((core.Read(kAddrErr) & 0x10) != 0 && core.Counter(25) == 0, "pcl_tag without errors");

  // Every load answers no translation
  core.no_translation_ = true;
  const Snooped o = NextSnoop(core, o_pc);
  const uint64_t c = o.cycle;
  const uint32_t completed = core.Counter(kCompleted);
  const uint32_t no_trans = core.Counter(kNoTrans);
  core.Run(14);
  CHECK(core.Counted(c + 6, kNoTrans) == 1 && core.Counted(c + 7, kNoTrans) == 1 &&
            core.Counter(kNoTrans) == no_trans + 2,
        "two chains end without translation");
  CHECK(core.Counted(c + 4, kCompleted) == 1 && core.Counter(kCompleted) == completed + 1,
        "only the zero-load chain completes");
  const uint16_t hj = Hash(Pc(kJalrWindow, kJalrSlot));
  const chj::PbtEntry& pbt = core.model_.correspondence().pbt(hj & 31);
  CHECK(pbt.simple.valid && pbt.simple.opc == fn_pc && pbt.simple.ofsn == o.fsn,
        "PBT keeps the function load's result");
  for (int i = 0; i < chj::kChains; ++i) {
    CHECK(!core.model_.pce().chain(i).Valid(), "chain %d ended", i);
  }
}

// The jalr block waits for O's chain: ended by the chain, or by the limit and then marked
void TestWaitRule() {
  std::printf("wait rule\n");
  LoopShape shape;
  shape.jalr_window = kHeadWindow + 8;
  shape.jalr_slot = 2;
  shape.two_loads = true;
  shape.scattered = true;
  const uint64_t jalr_block = Pc(shape.jalr_window, 0);
  const uint64_t fn_pc = Pc(shape.jalr_window, 0);
  for (unsigned latency : {6u, 30u}) {
    Core core(DispatchLoop(RandomType, shape));
    Boot(core, kCtrlReset & ~0x8u);
    core.RunUntil([&] { return core.Counter(kUsed) >= 2; }, 4000);
    CHECK(core.Counter(kUsed) >= 2, "results used before the wait phase");

    // Stop the function load's own chains and slow the loads down
    core.skip_pcs_.insert(fn_pc);
    core.pcl_latency_ = latency;
    const uint64_t from = core.model_.cycle();
    core.RunUntil([&] { return core.Counter(kWait) >= 1; }, 3000);
    const uint64_t c = core.FirstCount(kWait, from);
    CHECK(c != 0, "a block waited");
    core.Run(60);

    // Find the block predicted again and the end of the wait
    const Core::Block* again = nullptr;
    for (const Core::Block& block : core.written_) {
      CHECK(!(block.written == c && block.pc == jalr_block), "waiting block not written");
      if (block.written > c && block.pc == jalr_block && again == nullptr) again = &block;
    }
    uint64_t y = core.FirstCount(kCompleted, c + 1);
    if (y == 0 || y > c + 4) y = c + 4;
    for (uint64_t cycle = c + 1; cycle <= y; ++cycle) {
      CHECK(core.Counted(cycle, 27) == 0, "no prediction slot in c+%lld",
            static_cast<long long>(cycle - c));
    }
    CHECK(again != nullptr && again->written == y + 3, "predicted again in c+%lld, expected c+%lld",
          again == nullptr ? -1LL : static_cast<long long>(again->written - c),
          static_cast<long long>(y + 3 - c));
    CHECK(core.Counted(y + 3, kWait) == 0 && core.Counter(kWait) >= 1, "no second wait");
    if (again != nullptr) {
      const chj::Ftq::Entry& entry = core.model_.ftq_entry(0, again->fsn);
      const bool chain_done = latency == 6;
      CHECK(entry.meta.pce.used == chain_done, "latency %u: used %d", latency, entry.meta.pce.used);
      if (chain_done) {
        CHECK(entry.meta.pce.target == kFunctions[RandomType(again->iteration)] >> 1,
              "waited-for target");
      }

      // Check the cause recorded for the block predicted again, at the jalr's slot
      const uint8_t cause = chain_done ? chj::kMissWrong
                                       : (entry.meta.pce.usable ? chj::kMissLowConf : chj::kMissWaitLimit);
      CHECK(entry.meta.pce.miss_cause == cause && entry.meta.pce.end_slot == shape.jalr_slot,
            "latency %u: cause %u slot %u, expected cause %u slot %u", latency, entry.meta.pce.miss_cause,
            entry.meta.pce.end_slot, cause, shape.jalr_slot);
    }
  }
}

// A stride-predicted next object gives a lookahead result that a later jalr uses
void TestLookahead() {
  std::printf("lookahead on a strided array\n");
  LoopShape shape;
  shape.two_loads = true;
  shape.o_window = kHeadWindow + 13;  // stride index 20, apart from the function load's 4
  shape.jalr_window = kHeadWindow + 20;
  shape.jalr_slot = 2;
  Core core(DispatchLoop(RandomType, shape));
  Boot(core, kCtrlReset & ~0xF00u);  // no waiting

  // Loads of 5 cycles make every simple chain late for its jalr, 7 blocks on
  core.pcl_latency_ = 5;
  core.Run(700);
  const uint64_t o_pc = Pc(shape.o_window, 0);
  const uint16_t ho = Hash(o_pc);
  const chj::PrecomputeEngine::StrideEntry& stride = core.model_.pce().stride(ho & 31);
  CHECK(stride.valid && stride.tag == chj::StrideTag(ho) && stride.stride == 8 && stride.conf == 3,
        "stride entry %d conf %u", stride.stride, stride.conf);
  int lookahead_used = 0;
  for (const Core::Block& block : core.written_) {
    if (block.pc != Pc(shape.jalr_window, 0) || !block.correct) continue;
    const chj::Ftq::Entry& entry = core.model_.ftq_entry(0, block.fsn);
    if (entry.start_pc != block.pc || !entry.meta.pce.used) continue;
    CHECK(entry.meta.pce.lookahead, "a late simple chain leaves only lookahead results");
    CHECK(entry.meta.pce.target == kFunctions[RandomType(block.iteration)] >> 1,
          "lookahead target of iteration %d", block.iteration);
    ++lookahead_used;
  }
  CHECK(lookahead_used >= 3, "lookahead results used %d", lookahead_used);
  CHECK(core.Counter(kCorrect) >= 1,
        "used %u correct %u", core.Counter(kUsed), core.Counter(kCorrect));
  const chj::PbtEntry& pbt =
      core.model_.correspondence().pbt(Hash(Pc(shape.jalr_window, shape.jalr_slot)) & 31);
  CHECK(pbt.lookahead.valid && pbt.lookahead.opc == o_pc, "PBT lookahead result from O");
}

// Clearing pce_en lets running chains finish and stops launches and use
void TestPceDisable() {
  std::printf("pce_en cleared with chains in flight\n");
  Core core(DispatchLoop(RandomType));
  Boot(core, kCtrlReset & ~0x8u);
  core.RunUntil([&] { return core.Counter(kUsed) >= 2; }, 4000);
  const Snooped o = NextSnoop(core, Pc(kHeadWindow, 0));
  RunTo(core, o.cycle + 3);
  const uint32_t completed = core.Counter(kCompleted);
  core.WriteCtrl(kCtrlReset & ~0xCu);
  const uint32_t launched = core.Counter(kLaunched);
  const uint32_t used = core.Counter(kUsed);
  const uint32_t usable = core.Counter(kUsable);
  core.Run(300);
  CHECK(core.Counter(kCompleted) == completed + 3, "running chains complete, %u",
        core.Counter(kCompleted) - completed);
  CHECK(core.Counter(kLaunched) == launched, "nothing launched");
  CHECK(core.Counter(kUsed) == used, "nothing used");
  CHECK(core.Counter(kUsable) == usable + 1, "the last result is still usable, %u",
        core.Counter(kUsable) - usable);
}

// A mode change waits for the chains to end, then the walk clears the tables
void TestModeChange() {
  std::printf("mode change with chains in flight\n");
  Core core(DispatchLoop(RandomType));
  Boot(core, kCtrlReset & ~0x8u);
  Learn(core);
  core.pcl_latency_ = 40;
  const Snooped o = NextSnoop(core, Pc(kHeadWindow, 0));
  RunTo(core, o.cycle + 3);
  const uint32_t aborted = core.Counter(kAborted);
  core.WriteCtrl(kCtrlReset | 1u);
  uint64_t last_busy = 0;
  uint64_t walk = 0;
  while (core.model_.cycle() < o.cycle + 3000 && walk == 0) {
    if (!core.model_.pce().Idle() || !core.model_.dependence().Idle()) last_busy = core.model_.cycle();
    if (core.model_.walk_busy()) walk = core.model_.cycle();
    core.Step();
  }
  CHECK(walk != 0 && last_busy != 0 && walk >= last_busy + 2,
        "walk from %llu, engine busy until %llu", static_cast<ull>(walk),
        static_cast<ull>(last_busy));
  CHECK(core.Counter(kAborted) == aborted, "a mode change aborts nothing");
  core.Step();
  const chj::Correspondence& corr = core.model_.correspondence();
  bool clear = true;
  for (int i = 0; i < chj::kPbtEntries; ++i) clear = clear && !corr.pbt(i).valid && !corr.pot(i).valid;
  for (int set = 0; set < chj::kDepSets; ++set) {
    for (int way = 0; way < chj::kDepWays; ++way) {
      clear = clear && !core.model_.dependence().link(set, way).valid;
    }
  }
  for (int i = 0; i < chj::kStrideEntries; ++i) clear = clear && !core.model_.pce().stride(i).valid;
  CHECK(clear, "first walk cycle clears the tables");
  core.Run(2100);
  CHECK(core.model_.mode() == chj::kModeShared, "shared mode");
}

// Entering a quarter of the FSN range scrubs its results, instances and chains
void TestWraparound() {
  std::printf("sequence-number wraparound\n");
  LoopShape shape;
  shape.exit_after = 8;
  Core core(DispatchLoop(RandomType, shape));
  Boot(core, kCtrlReset & ~0x8u);
  Learn(core);

  // Keep the O chain of the last loop iteration waiting for its first load
  Snooped o;
  do {
    o = NextSnoop(core, Pc(kHeadWindow, 0));
  } while (o.iteration < 8);
  RunTo(core, o.cycle + 4);
  core.answer_ = false;
  core.Step();
  core.answer_ = true;
  core.Run(40);
  const uint64_t o_pc = Pc(kHeadWindow, 0);
  const chj::Correspondence& corr = core.model_.correspondence();
  const chj::PrecomputeEngine& pce = core.model_.pce();
  const uint16_t hj = Hash(Pc(kJalrWindow, kJalrSlot));
  CHECK(pce.chain(0).Valid() && !pce.chain(0).aborted && pce.chain(0).ofsn == o.fsn,
        "O chain waits for its load");
  CHECK(corr.pbt(hj & 31).simple.valid, "a simple result before the wrap");
  int pot = -1;
  for (int i = 0; i < chj::kPotEntries; ++i) {
    if (corr.pot(i).valid && corr.pot(i).opc == o_pc) pot = i;
  }
  CHECK(pot >= 0 && corr.pot(pot).inst[0].valid, "O instances before the wrap");

  // Stream to FSN 0xFFFF and stop retiring at block 0xFFBF, so that the full queue parks the tail
  // there; the quarters 1 to 3 scrubbed on the way leave quarter 0 alone
  const uint32_t aborted = core.Counter(kAborted);
  core.RunUntil([&] { return !core.blocks_.empty() && core.blocks_.front().fsn == 0xFFBF; }, 70000);
  core.retire_delay_ = 1000000;
  core.RunUntil([&] { return core.model_.tail(0) == 0xFFFF; }, 200);
  CHECK(core.model_.tail(0) == 0xFFFF && core.model_.head(0) == 0xFFBF, "tail parked at 0xFFFF, head %#x",
        core.model_.head(0));
  CHECK(corr.pbt(hj & 31).simple.valid && pot >= 0 && corr.pot(pot).inst[0].valid &&
            core.Counter(kAborted) == aborted,
        "quarter 0 kept through the other scrubs");

  // The first cycle that starts with the tail at 0xFFFF scrubs quarter 0, with no block written
  core.Step();
  CHECK(core.model_.tail(0) == 0xFFFF, "tail still parked");
  CHECK(!corr.pbt(hj & 31).simple.valid && !corr.pbt(hj & 31).lookahead.valid,
        "results of quarter 0 invalidated");
  bool none = true;
  for (int i = 0; i < chj::kPotEntries; ++i) {
    for (const chj::PotInstance& instance : corr.pot(i).inst) none = none && !instance.valid;
  }
  CHECK(none, "instances of quarter 0 dropped");
  CHECK(core.Counter(kAborted) == aborted + 1 && pce.chain(0).Valid() && pce.chain(0).aborted,
        "O chain aborted and holding its tag");

  // The scrub repeats while the tail stays, and the chain is counted once
  core.Run(20);
  CHECK(core.model_.tail(0) == 0xFFFF && core.Counter(kAborted) == aborted + 1, "parked scrubs count no abort again");
  core.retire_delay_ = 24;

  // Its response frees the entry and counts nothing
  const uint32_t completed = core.Counter(kCompleted);
  core.inject_rsp_valid_ = true;
  core.inject_rsp_tag_ = 0;
  core.Step();
  core.Step();
  CHECK(!pce.chain(0).Valid() && core.Counter(kCompleted) == completed &&
            core.Counter(kPclDropped) == 0,
        "late response frees the tag");
}
}  // namespace


// Partitioned mode: thread 0's chains use entries 0 to 3 and its requests go out in even cycles
void TestPartitioned() {
  std::printf("partitioned port and chain entries\n");
  Core core(DispatchLoop(RandomType));
  Boot(core, (kCtrlReset & ~0x8u) | 2u);
  core.RunUntil([&] { return core.model_.mode() == chj::kModePart; }, 6000);
  CHECK(core.model_.mode() == chj::kModePart, "partitioned mode");
  Learn(core);
  const uint64_t o_pc = Pc(kHeadWindow, 0);
  const Snooped o = NextSnoop(core, o_pc);
  const uint64_t c = o.cycle;
  const size_t transfers = core.transfers_.size();
  core.Run(16);

  // O launches in c + 2, its address is formed in the first even cycle g from c + 3, and the
  // request is presented in g + 2
  const uint64_t g = (c + 3) % 2 == 0 ? c + 3 : c + 4;
  CHECK(core.transfers_.size() > transfers, "requests after the O snoop");
  if (core.transfers_.size() > transfers) {
    const Core::Transfer& first = core.transfers_[transfers];
    CHECK(first.cycle == g + 2 && first.req.tag == 0 && first.req.tid == 0,
          "O chain first load in c+%lld tag %u", static_cast<long long>(first.cycle - c),
          first.req.tag);
  }
  core.RunUntil([&] { return core.Counter(kUsed) >= 3; }, 6000);
  CHECK(core.Counter(kUsed) >= 3, "results used in partitioned mode %u", core.Counter(kUsed));
  for (const Core::Transfer& seen : core.presented_) {
    if (seen.cycle < c) continue;
    CHECK(seen.cycle % 2 == 0 && seen.req.tag < 4, "request tag %u presented in cycle %llu",
          seen.req.tag, static_cast<ull>(seen.cycle));
  }
  for (int i = 4; i < chj::kChains; ++i) {
    CHECK(!core.model_.pce().chain(i).Valid(), "thread 1 entry %d unused", i);
  }
}

// A FLUSH of thread 0 with chains in flight: hold, aborts, no learning, flop clear of the links
void TestFlushHold() {
  std::printf("flush with chains in flight\n");
  Core core(DispatchLoop(RandomType));
  Boot(core, kCtrlReset & ~0x8u);
  Learn(core);
  core.pcl_latency_ = 20;
  const Snooped o = NextSnoop(core, Pc(kHeadWindow, 0));
  RunTo(core, o.cycle + 5);
  int chains = 0;
  for (int i = 0; i < chj::kChains; ++i) chains += core.model_.pce().chain(i).Valid() ? 1 : 0;
  CHECK(chains > 0, "chains in flight before the flush");

  // FLUSH kind 2 of thread 0: setup in a - 1, first access in a
  const uint64_t a = core.model_.cycle() + 1;
  const uint32_t aborted = core.Counter(kAborted);
  const uint32_t launched = core.Counter(kLaunched);
  core.WriteReg(0x00C, 0x2);
  CHECK(core.model_.thread_walk(0), "walk pending");
  RunTo(core, a + 2);
  CHECK(core.Counted(a + 1, kAborted) == static_cast<uint32_t>(chains), "every chain aborted in a + 1");
  CHECK(core.model_.dependence().learn_queue(0).count == 0, "learning queue emptied from a + 1");
  RunTo(core, a + 4);
  bool links = false;
  for (int set = 0; set < chj::kDepSets; ++set) {
    for (int way = 0; way < chj::kDepWays; ++way) {
      links = links || core.model_.dependence().link(set, way).valid;
    }
  }
  CHECK(!links, "flop clear in a + 3 removes every thread 0 link");
  bool tables = false;
  for (int i = 0; i < chj::kPbtEntries; ++i) {
    tables = tables || core.model_.correspondence().pbt(i).valid ||
             core.model_.correspondence().pot(i).valid;
  }
  CHECK(!tables, "flop clear removes the POT and PBT entries");

  // Nothing is learned, launched or presented until the walk ends in a + 4098
  RunTo(core, a + 4098);
  CHECK(core.model_.thread_walk(0), "walk running in a + 4098");
  CHECK(core.Counter(kAborted) == aborted + static_cast<uint32_t>(chains), "each chain counted once");
  CHECK(core.Counter(kLaunched) == launched, "nothing launched while held");
  for (const Core::Transfer& seen : core.presented_) {
    CHECK(seen.cycle <= a + 1 || seen.cycle >= a + 4099, "request presented in a + %lld",
          static_cast<long long>(seen.cycle - a));
  }
  for (int set = 0; set < chj::kDepSets; ++set) {
    for (int way = 0; way < chj::kDepWays; ++way) {
      CHECK(!core.model_.dependence().link(set, way).valid, "no link learned while held");
    }
  }
  core.Step();
  CHECK(!core.model_.thread_walk(0), "walk done from a + 4099");
}

// Thread 0 loops on one window whose blocks are left in flight, so that snoops, responses and
// their cycles can be driven by hand against blocks that nothing retires
class Hand {
 public:
  struct Snoop {
    uint64_t pc = 0;
    uint64_t addr = 0;
    uint16_t imm = 0;
    uint64_t value = 0;
  };

  Hand(uint32_t ctrl, bool partitioned) : core(Loop()) {
    Boot(core, partitioned ? ctrl | 2u : ctrl);
    if (partitioned) core.RunUntil([&] { return core.model_.mode() == chj::kModePart; }, 6000);
    core.Run(40);
    core.manual_ = true;
    core.Run(100);
  }

  // Step one cycle with up to two doubleword snoops on the oldest block and an optional response
  void Step(const std::vector<Snoop>& loads = {}, int tag = -1, uint64_t data = 0) {
    PortsIn in = core.idle_;
    for (size_t lane = 0; lane < loads.size() && lane < chj::kSnoopLanes; ++lane) {
      chj::SnoopIn& snoop = in.snoop[lane];
      snoop.valid = true;
      snoop.tid = 0;
      snoop.fsn = core.model_.head(0);
      snoop.pc = loads[lane].pc;
      snoop.addr = loads[lane].addr;
      snoop.imm = loads[lane].imm;
      snoop.size = 3;
      snoop.value = loads[lane].value;
    }
    if (tag >= 0) {
      in.pcl_rsp_valid = true;
      in.pcl_rsp_tag = static_cast<uint8_t>(tag);
      in.pcl_rsp_data = data;
    }
    core.Step(in);
  }
  void Idle(int cycles) {
    for (int i = 0; i < cycles; ++i) Step();
  }

  uint64_t Cycle() const { return core.model_.cycle(); }
  const chj::PrecomputeEngine::Chain& Chain(int index) const { return core.model_.pce().chain(index); }

  // Confidence of the link from a producer to a consumer, -1 when absent, and the ways holding it
  int Conf(uint64_t producer, uint64_t consumer, uint16_t offset, int* ways = nullptr) const {
    const uint16_t hp = Hash(producer);
    const int set = core.model_.mode() == chj::kModePart ? hp & 31 : hp & 63;
    int conf = -1;
    int count = 0;
    for (int w = 0; w < chj::kDepWays; ++w) {
      const chj::DepLink& link = core.model_.dependence().link(set, w);
      if (link.valid && link.kind == chj::kDepL2L && link.ptag == chj::DepTag(hp) &&
          link.chash == Hash(consumer) && link.offset == offset) {
        conf = link.conf;
        ++count;
      }
    }
    if (ways != nullptr) *ways = count;
    return conf;
  }

  // Requests presented in a cycle
  std::vector<chj::PclReqOut> Presented(uint64_t cycle) const {
    std::vector<chj::PclReqOut> found;
    for (const Core::Transfer& seen : core.presented_) {
      if (seen.cycle == cycle) found.push_back(seen.req);
    }
    return found;
  }

  Core core;

 private:
  static Program Loop() {
    Program program;
    program.head = Pc(kHeadWindow, 0);
    program.branch = [](uint64_t window, unsigned from, int) {
      Branch branch;
      if (window == kHeadWindow && from <= 6) {
        branch.valid = true;
        branch.slot = 6;
        branch.type = chj::kBrJal;
        branch.target = Pc(kHeadWindow, 0);
      }
      return branch;
    };
    program.loads = [](uint64_t, int) { return std::map<unsigned, Load>{}; };
    return program;
  }
};

// Load PCs below 0x400, so each hash is the PC itself and the set its low six bits
constexpr uint64_t kProducerPc = 0x041;
constexpr uint64_t kFirstPc = 0x042;
constexpr uint64_t kSecondPc = 0x043;
constexpr uint64_t kThirdPc = 0x045;
constexpr uint64_t kProducerValue = 0x82000;
constexpr uint64_t kFirstValue = 0x83000;
constexpr uint64_t kSecondValue = 0x84000;
constexpr uint64_t kThirdValue = 0x85000;

// Teach producer to first (offset 8), producer to second (16) and first to third (24) to conf 2
void TeachChainLinks(Hand& hand, int last_idle = 12) {
  const Hand::Snoop producer{kProducerPc, 0x81000, 0, kProducerValue};
  const Hand::Snoop first{kFirstPc, kProducerValue + 8, 8, kFirstValue};
  const Hand::Snoop second{kSecondPc, kProducerValue + 16, 16, kSecondValue};
  const Hand::Snoop third{kThirdPc, kFirstValue + 24, 24, kThirdValue};
  for (int round = 0; round < 2; ++round) {
    hand.Step({producer});
    hand.Step({first, second});
    hand.Step({third});
    hand.Idle(round == 0 ? 12 : last_idle);
  }
  CHECK(hand.Conf(kProducerPc, kFirstPc, 8) == 2 && hand.Conf(kProducerPc, kSecondPc, 16) == 2 &&
            hand.Conf(kFirstPc, kThirdPc, 24) == 2,
        "links at conf %d, %d and %d", hand.Conf(kProducerPc, kFirstPc, 8),
        hand.Conf(kProducerPc, kSecondPc, 16), hand.Conf(kFirstPc, kThirdPc, 24));
}

// Two chains of one launch take the shared port in turn, each deciding a cycle after its grant
void TestReadAhead() {
  std::printf("shared-port read granted in g, decided at the end of g+1\n");
  Hand hand(kCtrlReset & ~0x8u, false);
  TeachChainLinks(hand, 11);
  for (int i = 0; i < chj::kChains; ++i) CHECK(!hand.Chain(i).Valid(), "no chain before the launch");

  // Launch in L from the producer snooped in L-2, presented in L-3: chain 0 on the first link,
  // chain 1 on the second
  const uint64_t s = hand.Cycle() + 1;
  const uint64_t L = s + 2;
  hand.Step({{kProducerPc, 0x81000, 0, kProducerValue}});
  hand.Idle(3);
  CHECK(hand.core.Counted(L, kLaunched) == 2, "two launches in L, %u", hand.core.Counted(L, kLaunched));
  CHECK(hand.Chain(0).need_read && hand.Chain(0).read_hash == Hash(kFirstPc) && hand.Chain(1).need_read &&
            hand.Chain(1).read_hash == Hash(kSecondPc),
        "both chains want a link read after L");

  // L+1: chain 0 is granted and stops wanting the port, but nothing is decided yet
  hand.Step();
  const chj::PrecomputeEngine& pce = hand.core.model_.pce();
  CHECK(!hand.Chain(0).need_read && !hand.Chain(0).next_known && hand.Chain(1).need_read,
        "after L+1: chain 0 need %d known %d, chain 1 need %d", hand.Chain(0).need_read,
        hand.Chain(0).next_known, hand.Chain(1).need_read);
  CHECK(pce.link_read().valid && pce.link_read().chain == 0, "chain 0's read in flight after L+1");

  // L+2: chain 0 decides on the third link, chain 1 is granted as chain 0 is no candidate
  hand.Step();
  CHECK(hand.Chain(0).next_known && hand.Chain(0).next.valid && hand.Chain(0).next.chash == Hash(kThirdPc) &&
            hand.Chain(0).next.offset == 24,
        "chain 0 decided in L+2: known %d chash %#x", hand.Chain(0).next_known, hand.Chain(0).next.chash);
  CHECK(!hand.Chain(1).need_read && !hand.Chain(1).next_known && pce.link_read().valid &&
            pce.link_read().chain == 1,
        "chain 1 granted in L+2");

  // L+3: chain 1 decides on no link; answer chain 0's load
  hand.Step({}, 0, kFirstValue);
  CHECK(hand.Chain(1).next_known && !hand.Chain(1).next.valid && !pce.link_read().valid,
        "chain 1 decided in L+3 on no link, port idle");

  // L+4: chain 0 steps with its known link; answer chain 1's load, which ends it in L+5
  hand.Step({}, 1, kSecondValue);
  hand.Step();
  CHECK(!hand.Chain(1).Valid(), "chain 1 ends in L+5");
  CHECK(hand.Chain(0).Valid() && !hand.Chain(0).need_read && pce.link_read().valid && pce.link_read().chain == 0,
        "chain 0 granted its second read in L+5");

  // L+6: answer the second load; the read of L+5 decides on no link at the end of L+6
  hand.Step({}, 0, 0x86000);
  CHECK(hand.Chain(0).Valid() && hand.Chain(0).next_known && !hand.Chain(0).next.valid,
        "chain 0 decided in L+6");
  hand.Step();
  CHECK(!hand.Chain(0).Valid(), "chain 0 ends in L+7 when its response is handled");
  hand.Idle(4);

  // Requests: chain 0 in L+2, chain 1 in L+3, chain 0's step in L+5
  const uint64_t expected[][3] = {{L + 2, 0, (kProducerValue + 8) >> 3},
                                  {L + 3, 1, (kProducerValue + 16) >> 3},
                                  {L + 5, 0, (kFirstValue + 24) >> 3}};
  int presented = 0;
  for (uint64_t cycle = L; cycle < L + 12; ++cycle) {
    for (const chj::PclReqOut& req : hand.Presented(cycle)) {
      CHECK(presented < 3 && cycle == expected[presented][0] && req.tag == expected[presented][1] &&
                req.addr == expected[presented][2],
            "request %d in L+%lld tag %u addr %#llx", presented, static_cast<long long>(cycle - L), req.tag,
            static_cast<ull>(req.addr << 3));
      ++presented;
    }
  }
  CHECK(presented == 3, "three requests, %d", presented);
}

// Learning given the port in g is seen by the next request and by a launch read addressed in g+1
void TestLearnVisible() {
  std::printf("learning write seen in the next cycle\n");
  Hand hand(kCtrlReset & ~0x8u, false);
  const uint64_t producer = 0x051;
  const uint64_t consumer = 0x052;
  const Hand::Snoop load{producer, 0x81800, 0, 0x88000};

  // Two equal requests looked up in t+2 are pushed in t+3 and granted in t+4 and t+5. Each snoop
  // is presented a cycle before the one named.
  hand.Step({load});
  const uint64_t t = hand.Cycle();
  hand.Step({{consumer, 0x88008, 8, 0x89000}, {consumer, 0x88008, 8, 0x89100}});
  hand.Step();
  hand.Step();
  CHECK(hand.core.model_.dependence().learn_queue(0).count == 0, "nothing queued after t+2, %d",
        hand.core.model_.dependence().learn_queue(0).count);
  hand.Step({load});
  CHECK(hand.core.model_.dependence().learn_queue(0).count == 2, "two requests queued after t+3, %d",
        hand.core.model_.dependence().learn_queue(0).count);
  int ways = 0;
  hand.Step({load});
  CHECK(hand.Conf(producer, consumer, 8, &ways) == 1 && ways == 1, "after t+4: conf %d in %d ways",
        hand.Conf(producer, consumer, 8), ways);

  // The second request sees the first one's link and raises it; a launch read in t+5 sees conf 1
  hand.Step();
  CHECK(hand.Conf(producer, consumer, 8, &ways) == 2 && ways == 1, "after t+5: conf %d in %d ways",
        hand.Conf(producer, consumer, 8), ways);

  // The launch read of t+6, one after the grant of t+5, sees conf 2 and launches in t+7
  hand.Idle(4);
  CHECK(hand.core.Counted(t + 6, kLaunched) == 0, "no launch from the read of t+5, %u",
        hand.core.Counted(t + 6, kLaunched));
  CHECK(hand.core.Counted(t + 7, kLaunched) == 1, "launch from the read of t+6, %u",
        hand.core.Counted(t + 7, kLaunched));
}

// The saturated-link flags: taken from the launch data in the producer's P2, never in its P1,
// and the requests filtered one cycle after their lookup
void TestWindowFlags() {
  std::printf("window flags in P2 and lane 1 of the producer's own cycle\n");
  Hand hand(kCtrlReset & ~0xCu, false);  // no launches, learning only
  const uint64_t producer = 0x061;
  const uint64_t consumer = 0x062;
  const Hand::Snoop load{producer, 0x81C00, 0, 0x8A000};
  const Hand::Snoop use{consumer, 0x8A010, 16, 0x8B000};
  for (int round = 0; round < 3; ++round) {
    hand.Step({load});
    hand.Step({use});
    hand.Idle(6);
  }
  CHECK(hand.Conf(producer, consumer, 16) == 3, "link saturated, conf %d", hand.Conf(producer, consumer, 16));

  // The consumer's lookup in the producer's P2 takes the flags of the producer's launch read,
  // and its request is filtered in the next cycle
  hand.Step({load});
  uint64_t u = hand.Cycle();
  hand.Step({use});
  hand.Idle(4);
  CHECK(hand.core.Counted(u + 2, kFiltered) == 0 && hand.core.Counted(u + 3, kFiltered) == 1 &&
            hand.core.model_.dependence().learn_queue(0).count == 0,
        "request looked up in the producer's P2 filtered in P3, %u", hand.core.Counted(u + 3, kFiltered));

  // On lane 1 beside the producer the lookup comes before the flags, and the request is filtered
  // in P2 with the producer's launch data
  hand.Step({load, use});
  u = hand.Cycle();
  hand.Step();
  hand.Step();
  hand.Step();
  CHECK(hand.core.Counted(u + 1, kFiltered) == 0 && hand.core.Counted(u + 2, kFiltered) == 1 &&
            hand.core.model_.dependence().learn_queue(0).count == 0,
        "lane 1 request of the producer's own cycle filtered in P2: filtered %u, queued %d",
        hand.core.Counted(u + 2, kFiltered), hand.core.model_.dependence().learn_queue(0).count);
  hand.Idle(2);
  CHECK(hand.Conf(producer, consumer, 16) == 3, "conf stays 3");

  // A link saturated by learning granted in the producer's P1 is not in its flags
  const uint64_t other = 0x063;
  const Hand::Snoop use_other{other, 0x8A018, 24, 0x8C000};
  for (int round = 0; round < 2; ++round) {
    hand.Step({load});
    hand.Step({use_other});
    hand.Idle(6);
  }
  CHECK(hand.Conf(producer, other, 24) == 2, "second link at conf 2, %d", hand.Conf(producer, other, 24));

  // u: producer and consumer on lane 1, whose request is pushed in u+2 and granted in u+3; the
  // consumer again in u+2, looked up in u+3 and taken in u+4. Each snoop is presented a cycle
  // before the one named.
  hand.Step({load, use_other});
  u = hand.Cycle();
  hand.Step();
  hand.Step({use_other});
  hand.Step();
  hand.Step();
  CHECK(hand.core.Counted(u + 2, kFiltered) == 0, "lane 1 request against a launch read of conf 2 pushed");
  CHECK(hand.Conf(producer, other, 24) == 3, "saturated in u+3");
  hand.Step();
  CHECK(hand.core.Counted(u + 4, kFiltered) == 0, "request against a snapshot of conf 2 not filtered");
  hand.Idle(4);
}

// A chain's value returns while urgent learning holds the port: granted in the first cycle g
// without urgency, it decides at the end of g+1 and presents its step load in g+3
void TestReadBehindLearning() {
  std::printf("shared-port read behind urgent learning\n");
  Hand hand(kCtrlReset & ~0x8u, false);
  const Hand::Snoop producer{kProducerPc, 0x81000, 0, kProducerValue};
  for (int round = 0; round < 2; ++round) {
    hand.Step({producer});
    hand.Step({{kFirstPc, kProducerValue + 8, 8, kFirstValue}});
    hand.Step({{kThirdPc, kFirstValue + 24, 24, kThirdValue}});
    hand.Idle(10);
  }
  CHECK(hand.Conf(kProducerPc, kFirstPc, 8) == 2 && hand.Conf(kFirstPc, kThirdPc, 24) == 2, "links at conf 2");

  // Flood pairs in sets 16 to 23 and 48 to 55, each lane based on the load before it; the
  // producer replaces the lane 0 load of f+4. Each pair is presented a cycle before the one named.
  const uint64_t f = hand.Cycle() + 1;
  uint64_t previous = 0x9F000;
  for (int k = 0; k < 8; ++k) {
    const uint64_t lane0 = 0x90000 + 0x100 * static_cast<uint64_t>(k);
    const uint64_t lane1 = 0xA0000 + 0x100 * static_cast<uint64_t>(k);
    const Hand::Snoop second{0x130 + static_cast<uint64_t>(k), (k == 4 ? previous : lane0) + 8, 8, lane1};
    if (k == 4) {
      hand.Step({producer, second});
    } else {
      hand.Step({{0x110 + static_cast<uint64_t>(k), previous + 8, 8, lane0}, second});
    }
    previous = lane1;
    if (k == 7) {
      CHECK(hand.core.model_.dependence().learn_queue(0).count == 4 && hand.Chain(0).need_read,
            "queue of 4 and a chain wanting the port at the start of L+1, %d",
            hand.core.model_.dependence().learn_queue(0).count);
      hand.Step();
      hand.Step();
      hand.Step({}, 0, kFirstValue);  // f+9: answer the load of f+8
    }
  }
  const chj::PrecomputeEngine& pce = hand.core.model_.pce();
  CHECK(hand.Cycle() == f + 10, "flood ends in f+9");
  hand.Step();
  CHECK(hand.Chain(0).phase == chj::PrecomputeEngine::Phase::kHoldValue && hand.Chain(0).need_read,
        "value held from f+10 without a link");

  // The queue drains from 7 to 3 by the start of f+14
  hand.Idle(3);
  CHECK(hand.Chain(0).need_read && !pce.link_read().valid, "no grant through f+13");
  hand.Step();
  CHECK(!hand.Chain(0).need_read && pce.link_read().valid && pce.link_read().chain == 0 &&
            hand.core.model_.dependence().learn_queue(0).count == 3,
        "granted in f+14, the queue of 3 left waiting");
  hand.Step();
  CHECK(hand.Chain(0).phase == chj::PrecomputeEngine::Phase::kWantLoad && hand.Chain(0).next_known,
        "decided at the end of f+15");
  hand.Idle(4);
  int presented = 0;
  for (uint64_t cycle = f; cycle < f + 20; ++cycle) {
    for (const chj::PclReqOut& req : hand.Presented(cycle)) {
      const bool first = cycle == f + 8 && req.addr == (kProducerValue + 8) >> 3;
      const bool step = cycle == f + 17 && req.addr == (kFirstValue + 24) >> 3;
      CHECK(req.tag == 0 && (first || step), "request in f+%lld addr %#llx", static_cast<long long>(cycle - f),
            static_cast<ull>(req.addr << 3));
      ++presented;
    }
  }
  CHECK(presented == 2, "two requests, %d", presented);
}

// A chain aborted in its grant cycle drops its read, and the chain launched into its entry in
// the data cycle keeps its own state
void TestReadAfterAbort() {
  std::printf("shared-port read of a chain aborted in its grant cycle\n");
  Hand hand(kCtrlReset & ~0x8u, false);
  const uint64_t late = 0x04A;     // slot 10 of the head block, behind the redirect
  const uint64_t early = 0x071;    // slot 1, before it
  const uint64_t late_use = 0x04B;
  const uint64_t early_use = 0x072;
  const Hand::Snoop late_load{late, 0x81E00, 0, 0x8D000};
  const Hand::Snoop early_load{early, 0x81F00, 0, 0x8E000};
  for (int round = 0; round < 2; ++round) {
    hand.Step({late_load, early_load});
    hand.Step({{late_use, 0x8D008, 8, 0x8F000}, {early_use, 0x8E010, 16, 0x90000}});
    hand.Idle(8);
  }
  CHECK(hand.Conf(late, late_use, 8) == 2 && hand.Conf(early, early_use, 16) == 2, "both links at conf 2");

  // L-2: the late producer; L: the early one, whose P1 meets the redirect of L+1
  const uint64_t L = hand.Cycle() + 3;
  hand.Step({late_load});
  hand.Step();
  hand.Step({early_load});
  hand.core.Mispredict(hand.core.model_.head(0), 5, chj::kBrJal, Pc(kHeadWindow, 0));
  hand.Step();
  CHECK(hand.core.Counted(L, kLaunched) == 1 && hand.Chain(0).Valid() && hand.Chain(0).opc == late &&
            hand.Chain(0).need_read,
        "late chain in entry 0 after L");

  // L+1: chain 0 is granted the port and aborted by a mispredict at slot 5 of its block,
  // presented in L
  hand.Step();
  const chj::PrecomputeEngine& pce = hand.core.model_.pce();
  CHECK(hand.core.Counted(L + 1, kAborted) == 1 && !hand.Chain(0).Valid() && !pce.link_read().valid,
        "chain 0 aborted and freed in L+1, its read dropped");

  // L+2: the early producer's chain takes entry 0 and keeps wanting its own read
  hand.Step();
  CHECK(hand.core.Counted(L + 2, kLaunched) == 1 && hand.Chain(0).Valid() && hand.Chain(0).opc == early &&
            hand.Chain(0).need_read && !hand.Chain(0).next_known && hand.Chain(0).read_hash == Hash(early_use),
        "new chain 0 after L+2: opc %#llx need %d known %d", static_cast<ull>(hand.Chain(0).opc),
        hand.Chain(0).need_read, hand.Chain(0).next_known);
  hand.Step();
  CHECK(!hand.Chain(0).need_read && pce.link_read().valid && pce.link_read().chain == 0, "granted in L+3");
  hand.Step();
  CHECK(hand.Chain(0).next_known && !hand.Chain(0).next.valid, "decided on no link in L+4");
}

// Partitioned mode: thread 0's grant in an even cycle, its decision in the odd cycle after it
void TestPartitionedReadAhead() {
  std::printf("partitioned grant in an own cycle, decided in the other thread's cycle\n");
  Hand hand(kCtrlReset & ~0x8u, true);
  CHECK(hand.core.model_.mode() == chj::kModePart, "partitioned mode");
  TeachChainLinks(hand, 11);
  const chj::PrecomputeEngine& pce = hand.core.model_.pce();

  // Launch in L from the producer presented in L-3, then the first even cycle g from L+1 grants
  // chain 0
  const uint64_t L = hand.Cycle() + 3;
  hand.Step({{kProducerPc, 0x81000, 0, kProducerValue}});
  hand.Idle(3);
  CHECK(hand.core.Counted(L, kLaunched) == 2, "two launches, %u", hand.core.Counted(L, kLaunched));
  const uint64_t g = (L + 1) % 2 == 0 ? L + 1 : L + 2;
  while (hand.Cycle() < g) {
    hand.Step();
    CHECK(hand.Chain(0).need_read && !pce.link_read().valid, "no grant in the odd cycle %llu",
          static_cast<ull>(hand.Cycle() - 1));
  }
  hand.Step();
  CHECK(!hand.Chain(0).need_read && !hand.Chain(0).next_known && pce.link_read().valid &&
            pce.link_read().chain == 0,
        "chain 0 granted in the even cycle g");

  // g+1, thread 1's cycle: chain 0 decides, chain 1 waits for g+2
  hand.Step();
  CHECK(hand.Chain(0).next_known && hand.Chain(0).next.chash == Hash(kThirdPc), "chain 0 decided in g+1");
  CHECK(hand.Chain(1).need_read && !pce.link_read().valid, "chain 1 not granted in g+1");
  hand.Step();
  CHECK(!hand.Chain(1).need_read && pce.link_read().valid && pce.link_read().chain == 1, "chain 1 granted in g+2");
  hand.Step();
  CHECK(hand.Chain(1).next_known && !hand.Chain(1).next.valid, "chain 1 decided in g+3");
}

// A ninth ASID that reuses the thread's own context ID is a context change, so a mispredict that
// keeps O aborts O's chains in its own cycle, one before the reuse walk would
void TestReuseContextChange() {
  std::printf("reuse of the current context ID with chains in flight\n");
  Core core(DispatchLoop(RandomType));
  core.Reset();
  for (uint16_t asid = 1; asid <= 8; ++asid) {
    core.Start(Pc(kHeadWindow, 0), asid);
    core.Step();
  }
  core.Start(Pc(kHeadWindow, 0), 1);
  core.Run(kWalkEnd);
  core.WriteCtrl(kCtrlReset & ~0x8u);
  Learn(core);
  core.pcl_latency_ = 12;
  const uint64_t o_pc = Pc(kHeadWindow, 0);
  const Snooped o = NextSnoop(core, o_pc);
  const uint64_t c = o.cycle;
  CHECK(core.model_.context(0).cid == 0, "ASID 1 runs in context ID 0");

  // Mispredict at slot 4 of O's block, which squashes none of its chains, with ASID 9 in c+4
  RunTo(core, c + 3);
  core.ExecuteMispredict(o.fsn, 4, chj::kBrNone, Pc(kStreamWindow, 0), 9);
  core.Step();
  uint32_t chains = 0;
  for (int i = 0; i < chj::kChains; ++i) chains += core.model_.pce().chain(i).Valid() ? 1 : 0;
  core.Step();
  core.Step();
  CHECK(core.model_.context(0).cid == 0 && core.model_.iso().state().cid_asid[0][0] == 9 &&
            core.model_.thread_walk(0),
        "ASID 9 reuses context ID 0 and walks it");
  CHECK(chains > 0 && core.Counted(c + 4, kAborted) == chains && core.Counted(c + 5, kAborted) == 0,
        "%u chains in flight, %u aborted in c+4 and %u in c+5", chains, core.Counted(c + 4, kAborted),
        core.Counted(c + 5, kAborted));
}

int main() {
  TestChainAndUse();
  TestRedirectAbort();
  TestNoTranslationAndTags();
  TestWaitRule();
  TestLookahead();
  TestPceDisable();
  TestModeChange();
  TestWraparound();
  TestPartitioned();
  TestFlushHold();
  TestReadAhead();
  TestLearnVisible();
  TestWindowFlags();
  TestReadBehindLearning();
  TestReadAfterAbort();
  TestPartitionedReadAhead();
  TestReuseContextChange();
  std::printf("%d checks, %d failed\n", checks, failures);
  return failures == 0 ? 0 : 1;
}
