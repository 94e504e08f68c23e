// Chojnice-BPU model pre-computation tests
#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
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
constexpr uint16_t kAddrCtrl = 0x004;
constexpr uint16_t kAddrErr = 0x010;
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
  kWait = 28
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
    uint64_t cycle = 0;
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
    if (!manual_) Drive(cycle, in);
    in.pcl_req_ready = pcl_ready_;
    const PortsOut out = model_.step(in);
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

  // Write CTRL through the APB like a bus master: setup, access, wait for PREADY
  void WriteCtrl(uint32_t value) {
    PortsIn in = idle_;
    in.psel = true;
    in.pwrite = true;
    in.paddr = kAddrCtrl;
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
  std::vector<uint64_t> waits_;

 private:
  void OnEvent(const Event& event) {
    if (event.kind != EventKind::kBlockPredicted || event.tid != 0) return;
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
      if (block.truth.valid) {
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
    for (size_t i = 0; i < blocks_.size(); ++i) {
      Block& block = blocks_[i];
      if (!block.correct) break;
      if (!block.redirect) continue;
      if (cycle < block.written + redirect_delay_) break;
      in.pd_redirect.valid = true;
      in.pd_redirect.tid = 0;
      in.pd_redirect.fsn = block.fsn;
      in.pd_redirect.slot = block.truth.valid ? block.truth.slot : 15;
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
      const unsigned end = block.truth.valid ? block.truth.slot : 15;
      const std::map<unsigned, Load> loads = program_.loads(block.pc >> 4, block.iteration);
      std::vector<std::pair<unsigned, Load>> due;
      for (const auto& [slot, load] : loads) {
        if (slot >= (block.pc & 0xF) && slot <= end) due.push_back({slot, load});
      }
      for (; block.loads_done < due.size() && lanes < chj::kSnoopLanes; ++block.loads_done) {
        const auto& [slot, load] = due[block.loads_done];
        chj::SnoopIn& snoop = in.snoop[lanes++];
        snoop.valid = true;
        snoop.tid = 0;
        snoop.fsn = block.fsn;
        snoop.pc = Pc(block.pc >> 4, slot);
        snoop.addr = load.addr;
        snoop.imm = load.imm;
        snoop.size = 3;
        snoop.value = load.value;
        snooped_.push_back({cycle, block.fsn, snoop.pc, block.iteration});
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
          rec.slot = 14;
          rec.type = chj::kBrNone;
        }
        last_iteration_ = head.iteration;
        retired_.push_back(head);
        blocks_.pop_front();
      }
    }

    // Answer one pre-computation load whose latency has passed
    if (!responses_.empty() && responses_.front().due <= cycle) {
      in.pcl_rsp_valid = true;
      in.pcl_rsp_tag = responses_.front().tag;
      in.pcl_rsp_status = responses_.front().status;
      in.pcl_rsp_data = responses_.front().data;
      responses_.pop_front();
    }
  }

  uint64_t resume_pc_ = 0;
  int last_iteration_ = -1;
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

Program DispatchLoop(std::function<int(int)> type_of) {
  Program program;
  program.head = Pc(kHeadWindow, 0);
  program.branch = [type_of](uint64_t window, unsigned from, int iteration) {
    Branch branch;
    if (window == kJalrWindow && from <= kJalrSlot) {
      branch.valid = true;
      branch.slot = kJalrSlot;
      branch.type = chj::kBrJalr;
      branch.target = kFunctions[type_of(iteration)] >> 1;
    } else if (window == (kFunctions[0] >> 5) || window == (kFunctions[1] >> 5)) {
      branch.valid = true;
      branch.slot = 0;
      branch.type = chj::kBrJal;
      branch.target = Pc(kHeadWindow, 0);
    }
    return branch;
  };
  program.loads = [type_of](uint64_t window, int iteration) {
    std::map<unsigned, Load> loads;
    if (window != kHeadWindow) return loads;
    const int type = type_of(iteration);
    const uint64_t object = kObjects + 0x40 * static_cast<uint64_t>(iteration);
    loads[0] = {kArray + 8 * static_cast<uint64_t>(iteration), 0, object};
    loads[2] = {object, 0, kVtables[type]};
    loads[4] = {kVtables[type] + 8, 8, kFunctions[type]};
    return loads;
  };
  for (int i = 0; i < 64; ++i) {
    const uint64_t object = kObjects + 0x40 * static_cast<uint64_t>(i);
    program.memory[kArray + 8 * static_cast<uint64_t>(i)] = object;
    program.memory[object] = kVtables[type_of(i)];
  }
  program.memory[kVtables[0] + 8] = kFunctions[0];
  program.memory[kVtables[1] + 8] = kFunctions[1];
  return program;
}

int RandomType(int iteration) { return ((iteration * 7 + 3) / 5) & 1; }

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
      if (link.valid && link.kind == kind && link.ptag == (hp >> 6) && link.chash == Hash(consumer) &&
          link.offset == offset && link.ctx.Packed() == 0) {
        return static_cast<int>(link.conf);
      }
    }
    return -1;
  };
  // Each consumer snoop and each trained jalr adds one, visible three cycles after it
  core.Run(3);
  const uint64_t learned_by = core.model_.cycle() - 3;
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
  CHECK(pbt.valid && pbt.tag == (hj >> 5) && pbt.simple.valid && pbt.simple.opc == o_pc &&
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

}  // namespace

int main() {
  TestChainAndUse();
  std::printf("%d checks, %d failed\n", checks, failures);
  return failures == 0 ? 0 : 1;
}
