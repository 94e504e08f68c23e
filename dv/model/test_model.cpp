// Chojnice-BPU model directed tests
#include <array>
#include <cstdio>
#include <string>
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

#define CHECK(cond, ...)                                        \
  do {                                                          \
    ++checks;                                                   \
    if (!(cond)) {                                              \
      ++failures;                                               \
      std::printf("  FAIL %s:%d: %s: ", __FILE__, __LINE__, #cond); \
      std::printf(__VA_ARGS__);                                 \
      std::printf("\n");                                        \
    }                                                           \
  } while (0)

struct LoggedEvent {
  uint64_t cycle;
  Event event;
};

// Drive the model one cycle at a time and keep what it did
class Bench {
 public:
  Bench() {
    idle_.rst_n = true;
    idle_.fetch_ready = true;
    model_.set_event_callback([this](const Event& event) { log_.push_back({event.cycle, event}); });
  }

  void Reset(int cycles = 3) {
    PortsIn in;
    in.rst_n = false;
    for (int i = 0; i < cycles; ++i) model_.step(in);
    log_.clear();
    fetch_.clear();
  }

  PortsOut Step(const PortsIn& in) {
    const uint64_t cycle = model_.cycle();
    const PortsOut out = model_.step(in);
    if (out.fetch.valid) fetch_.push_back({cycle, out.fetch});
    return out;
  }
  PortsOut Step() { return Step(idle_); }
  // Present redirect, retire or snoop inputs and run the next cycle, in which they act
  void Act(const PortsIn& in) {
    Step(in);
    Step();
  }
  void RunTo(uint64_t cycle) {
    while (model_.cycle() < cycle) Step();
  }

  // Build port inputs on top of the idle ones
  PortsIn Start(uint8_t tid, uint64_t pc, uint16_t asid = 0) const {
    PortsIn in = idle_;
    in.ex_redirect.valid = true;
    in.ex_redirect.kind = chj::kRedirStart;
    in.ex_redirect.tid = tid;
    in.ex_redirect.pc = pc;
    in.ex_redirect.asid = asid;
    return in;
  }
  PortsIn Mispredict(uint8_t tid, uint16_t fsn, uint8_t slot, uint8_t type, bool taken,
                     uint64_t pc) const {
    PortsIn in = idle_;
    in.ex_redirect.valid = true;
    in.ex_redirect.kind = chj::kRedirMispredict;
    in.ex_redirect.tid = tid;
    in.ex_redirect.fsn = fsn;
    in.ex_redirect.slot = slot;
    in.ex_redirect.type = type;
    in.ex_redirect.taken = taken;
    in.ex_redirect.pc = pc;
    return in;
  }
  PortsIn Replay(uint8_t tid, uint16_t fsn, uint8_t slot) const {
    PortsIn in = Mispredict(tid, fsn, slot, chj::kBrNone, false, 0);
    in.ex_redirect.kind = chj::kRedirReplay;
    return in;
  }
  PortsIn Retire(uint8_t tid, uint16_t fsn, uint8_t slot, uint8_t type, bool taken,
                 uint64_t target, bool block_end) const {
    PortsIn in = idle_;
    chj::RetireIn& rec = in.retire[0];
    rec.valid = true;
    rec.tid = tid;
    rec.fsn = fsn;
    rec.slot = slot;
    rec.type = type;
    rec.taken = taken;
    rec.target = target;
    rec.block_end = block_end;
    return in;
  }

  // Run an APB transfer: setup, the first access cycle with its wait state, then the
  // completing cycle; return the completing cycle outputs
  PortsOut Apb(bool write, uint16_t addr, uint32_t data = 0, uint8_t strobe = 0xF) {
    PortsIn in = idle_;
    in.psel = true;
    in.pwrite = write;
    in.paddr = addr;
    in.pwdata = data;
    in.pstrb = write ? strobe : 0;
    const PortsOut setup = Step(in);
    CHECK(!setup.pready && !setup.pslverr && setup.prdata == 0, "setup phase");
    in.penable = true;
    const PortsOut wait = Step(in);
    CHECK(!wait.pready && !wait.pslverr && wait.prdata == 0, "wait state");
    const PortsOut done = Step(in);
    CHECK(done.pready, "completing cycle");
    CHECK(!write || done.prdata == 0, "no read data on a write");
    return done;
  }
  uint32_t Read(uint16_t addr) { return Apb(false, addr).prdata; }

  std::vector<LoggedEvent> Events(EventKind kind, uint64_t from = 0) const {
    std::vector<LoggedEvent> result;
    for (const LoggedEvent& logged : log_) {
      if (logged.event.kind == kind && logged.cycle >= from) result.push_back(logged);
    }
    return result;
  }

  struct Fetched {
    uint64_t cycle;
    chj::FetchOut fetch;
  };

  BpuModel model_;
  PortsIn idle_;
  std::vector<LoggedEvent> log_;
  std::vector<Fetched> fetch_;
};

constexpr uint64_t kWalkEnd = 2048;
using chj::kAddrCounterCtrl;
using chj::kAddrCtrl;
using chj::kAddrErr;
using chj::kAddrFlush;
using chj::kAddrStatus;
constexpr uint16_t CounterAddr(int tid, int index) {
  return static_cast<uint16_t>((tid ? chj::kAddrCountersT1 : chj::kAddrCountersT0) + 4 * index);
}

// Start thread 0 in cycle 0 and stream fall-through blocks
void TestResetAndStream() {
  std::printf("reset, walk and fall-through stream\n");
  Bench bench;
  bench.Reset();
  const uint64_t start_pc = 0x1002;  // window 0x100, slot 2
  CHECK(bench.model_.cycle() == 0, "cycle after reset");
  bench.Act(bench.Start(0, start_pc));
  CHECK(bench.model_.started(0) && bench.model_.pc(0) == start_pc, "start applied");

  // Check status during the walk
  bench.RunTo(100);
  const uint32_t status_walk = bench.Read(kAddrStatus);
  CHECK(status_walk == 0x08, "status in walk %#x", status_walk);

  bench.RunTo(kWalkEnd + 1);
  CHECK(bench.Events(EventKind::kBlockPredicted).empty(), "no block before the walk ends");
  CHECK(bench.fetch_.empty(), "no fetch before the walk ends");
  bench.RunTo(kWalkEnd + 40);

  // First block in s2 at 2050, first fetch at 2052
  const auto blocks = bench.Events(EventKind::kBlockPredicted);
  CHECK(!blocks.empty() && blocks[0].cycle == kWalkEnd + 2, "first block at %llu",
        blocks.empty() ? 0ull : static_cast<unsigned long long>(blocks[0].cycle));
  CHECK(!bench.fetch_.empty() && bench.fetch_[0].cycle == kWalkEnd + 4, "first fetch cycle");

  // One block per cycle, consecutive FSNs, next PC = next window
  for (size_t i = 0; i < 30 && i < bench.fetch_.size(); ++i) {
    const chj::FetchOut& fetch = bench.fetch_[i].fetch;
    const uint64_t window = (start_pc >> 4) + i;
    const uint64_t pc = i == 0 ? start_pc : window << 4;
    CHECK(bench.fetch_[i].cycle == kWalkEnd + 4 + i, "fetch %zu cycle", i);
    CHECK(fetch.tid == 0 && fetch.fsn == i, "fetch %zu fsn %u", i, fetch.fsn);
    CHECK(fetch.pc == pc, "fetch %zu pc %#llx", i, static_cast<unsigned long long>(fetch.pc));
    CHECK(fetch.len == (i == 0 ? 15 : 17), "fetch %zu len %u", i, fetch.len);
    CHECK(!fetch.taken && fetch.end_slot == 15 && fetch.end_type == chj::kBrNone, "fetch %zu end", i);
    CHECK(fetch.next_pc == (window + 1) << 4, "fetch %zu next", i);
  }
  for (size_t i = 0; i < blocks.size(); ++i) {
    CHECK(blocks[i].cycle == kWalkEnd + 2 + i && blocks[i].event.fsn == i, "block %zu", i);
  }
  const uint32_t status_done = bench.Read(kAddrStatus);
  CHECK(status_done == 0x10, "status after walk %#x", status_done);

  // Without retire the queue fills to its share exactly
  bench.RunTo(kWalkEnd + 200);
  CHECK(bench.model_.tail(0) - bench.model_.head(0) == 64, "occupancy %d",
        bench.model_.tail(0) - bench.model_.head(0));
  CHECK(bench.Read(CounterAddr(0, chj::kCntBlocks)) == 64, "blocks counter");
  CHECK(bench.Read(CounterAddr(0, chj::kCntFtqFull)) > 100, "ftq_full counter");
  CHECK(bench.Read(CounterAddr(0, chj::kCntOverrides)) == 0, "no override on an empty BTB");
  CHECK(bench.Read(CounterAddr(0, chj::kCntPredSlots)) == 64, "pred_slots counter");
  CHECK(bench.Read(CounterAddr(0, 28)) == 0 && bench.Read(CounterAddr(1, 31)) == 0, "spare counters");
}

// Predecode and execute redirects of one thread in one cycle
void TestRedirectPairs() {
  std::printf("redirect pairs\n");
  Bench bench;
  bench.Reset();
  bench.Step(bench.Start(0, 0x6000));
  bench.RunTo(kWalkEnd + 20);
  const auto pair = [&](uint16_t pd_fsn, uint8_t pd_slot, uint16_t ex_fsn, uint8_t ex_slot,
                        uint8_t ex_kind) {
    PortsIn in = bench.Mispredict(0, ex_fsn, ex_slot, chj::kBrJal, true, 0xE000);
    in.ex_redirect.kind = ex_kind;
    in.pd_redirect = in.ex_redirect;
    in.pd_redirect.kind = chj::kRedirMispredict;
    in.pd_redirect.fsn = pd_fsn;
    in.pd_redirect.slot = pd_slot;
    in.pd_redirect.pc = 0xD000;
    bench.RunTo(bench.model_.cycle() + 6);
    bench.Act(in);
  };

  // Older predecode wins over a younger execute
  pair(10, 2, 12, 0, chj::kRedirMispredict);
  CHECK(bench.model_.tail(0) == 11 && bench.model_.ftq_entry(0, 10).next_pc == 0xD000, "older wins");

  // A tie goes to execute
  pair(5, 3, 5, 3, chj::kRedirMispredict);
  CHECK(bench.model_.tail(0) == 6 && bench.model_.ftq_entry(0, 5).next_pc == 0xE000, "tie to execute");
  CHECK(bench.Read(CounterAddr(0, chj::kCntErrors)) == 0, "no error for a loser");

  // An out-of-range execute is dropped alone and the predecode one applies
  pair(4, 1, 900, 0, chj::kRedirMispredict);
  CHECK(bench.model_.tail(0) == 5 && bench.model_.ftq_entry(0, 4).next_pc == 0xD000, "in-range survivor");
  CHECK(bench.Read(kAddrErr) == 0x1 && bench.Read(CounterAddr(0, chj::kCntErrors)) == 1, "range error");

  // A start wins over an in-range predecode redirect
  pair(2, 0, 0, 0, chj::kRedirStart);
  CHECK(bench.model_.tail(0) == 0 && bench.model_.pc(0) == 0xE000, "start wins");
  CHECK(bench.Read(CounterAddr(0, chj::kCntRedirPredecode)) == 2, "redir_predecode");
  CHECK(bench.Read(CounterAddr(0, chj::kCntRedirExecute)) == 1, "redir_execute");
  CHECK(bench.Read(CounterAddr(0, chj::kCntRedirStart)) == 2, "redir_start");
  CHECK(bench.Read(CounterAddr(0, chj::kCntErrors)) == 1, "errors");
}

// A start during the mode change predicts from the first cycle after the walk
void TestStartDuringModeChange() {
  std::printf("start during a mode change\n");
  Bench bench;
  bench.Reset();
  bench.RunTo(kWalkEnd + 10);
  const uint64_t access = bench.model_.cycle() + 1;
  bench.Apb(true, kAddrCtrl, 0x42D);
  bench.Step(bench.Start(0, 0x4440));
  const uint64_t drain = access + 1;
  const auto walks = bench.Events(EventKind::kWalkStarted);
  CHECK(walks.size() == 1 && walks[0].cycle == drain, "drained in the first quiesce cycle");
  bench.RunTo(drain + 2060);
  const auto blocks = bench.Events(EventKind::kBlockPredicted);
  CHECK(!blocks.empty() && blocks[0].cycle == drain + 2049 + 2 && blocks[0].event.pc == 0x4440,
        "first block in s2 two cycles after the first slot");
  CHECK(bench.model_.mode() == chj::kModeShared && !bench.model_.quiesce(), "shared mode");
}

// Truncate at (2, 5), restart at f+1, then replay the truncated block
void TestMispredictAndReplay() {
  std::printf("mispredict truncation, restart and replay\n");
  Bench bench;
  bench.Reset();
  const uint64_t start_pc = 0x4000;
  const uint64_t target = 0x9003;
  bench.Step(bench.Start(0, start_pc));
  const uint64_t redirect_cycle = kWalkEnd + 12;
  bench.RunTo(redirect_cycle - 1);
  const size_t fetched_before = bench.fetch_.size();
  bench.Step(bench.Mispredict(0, 2, 5, chj::kBrCond, true, target));
  const uint16_t tail_before = bench.model_.tail(0);
  CHECK(tail_before == 10, "tail before %u", tail_before);
  bench.Step();
  CHECK(bench.model_.tail(0) == 3, "tail after mispredict %u", bench.model_.tail(0));
  CHECK(bench.model_.issue(0) == 3, "issue after mispredict %u", bench.model_.issue(0));
  CHECK(bench.model_.recovering(0) && bench.model_.pc(0) == target, "restart pc");
  const chj::Ftq::Entry& entry = bench.model_.ftq_entry(0, 2);
  CHECK(entry.end_slot == 5 && entry.taken && entry.end_type == chj::kBrCond &&
            entry.next_pc == target && entry.redirected && entry.redirect_slot == 5,
        "truncated entry");
  bench.RunTo(redirect_cycle + 12);

  // FSN 3 reaches s2 four cycles after the redirect, at the new PC
  const auto blocks = bench.Events(EventKind::kBlockPredicted, redirect_cycle);
  CHECK(!blocks.empty() && blocks[0].cycle == redirect_cycle + 4, "restart block cycle");
  CHECK(!blocks.empty() && blocks[0].event.fsn == 3 && blocks[0].event.pc == target,
        "restart block fsn and pc");

  // The presented block is withdrawn and FSN 3 is presented at redirect + 6
  bool gap = true;
  for (size_t i = fetched_before; i < bench.fetch_.size(); ++i) {
    const auto& fetched = bench.fetch_[i];
    if (fetched.cycle > redirect_cycle && fetched.cycle < redirect_cycle + 6) gap = false;
  }
  CHECK(gap, "no fetch between withdrawal and restart");
  const auto withdrawn = bench.Events(EventKind::kFetchWithdrawn, redirect_cycle);
  CHECK(withdrawn.size() == 0, "a block accepted in the redirect cycle is not withdrawn");
  bool found = false;
  for (const auto& fetched : bench.fetch_) {
    if (fetched.cycle == redirect_cycle + 6) {
      found = fetched.fetch.fsn == 3 && fetched.fetch.pc == target && fetched.fetch.len == 14;
    }
  }
  CHECK(found, "restart fetch at redirect + 6");

  // Replay block 2 from slot 3 with its truncated end
  bench.Step(bench.Replay(0, 2, 3));
  const uint64_t replay_cycle = bench.model_.cycle();
  bench.Step();
  CHECK(bench.model_.issue(0) == 2 && bench.model_.tail(0) > 3, "replay pointers");
  bench.RunTo(replay_cycle + 4);
  const Bench::Fetched* replayed = nullptr;
  const Bench::Fetched* following = nullptr;
  for (const auto& fetched : bench.fetch_) {
    if (fetched.cycle == replay_cycle + 2) replayed = &fetched;
    if (fetched.cycle == replay_cycle + 3) following = &fetched;
  }
  CHECK(replayed != nullptr && replayed->fetch.fsn == 2 && replayed->fetch.pc == 0x4023 &&
            replayed->fetch.len == 4 && replayed->fetch.taken && replayed->fetch.end_slot == 5 &&
            replayed->fetch.next_pc == target,
        "replayed block");
  CHECK(following != nullptr && following->fetch.fsn == 3 && following->fetch.pc == target,
        "block after the replayed one");
  CHECK(bench.Read(CounterAddr(0, chj::kCntRedirExecute)) == 1, "redir_execute");
  CHECK(bench.Read(CounterAddr(0, chj::kCntRedirReplay)) == 1, "redir_replay");
  CHECK(bench.Read(CounterAddr(0, chj::kCntRedirStart)) == 1, "redir_start");
}

// Retire a taken jal, allocate it, then loop on the L0 without overrides
void TestAllocationAndLoop() {
  std::printf("BTB allocation and L0 loop\n");
  Bench bench;
  bench.Reset();
  const uint64_t loop_pc = 0x2000;  // jal at slot 4 back to itself
  bench.Step(bench.Start(0, loop_pc));
  const uint64_t first = kWalkEnd + 8;
  bench.RunTo(first - 1);

  // Redirect block 0 at the jal, retire it in the next cycle
  bench.Step(bench.Mispredict(0, 0, 4, chj::kBrJal, true, loop_pc));
  bench.Act(bench.Retire(0, 0, 4, chj::kBrJal, true, loop_pc, true));
  CHECK(bench.model_.head(0) == 1, "block 0 retired");
  bench.Step();
  CHECK(bench.model_.update_queue_size(0) == 1, "update queued at retire + 1");
  bench.Step();
  const auto writes = bench.Events(EventKind::kTrainingWrite, first);
  CHECK(writes.size() == 1 && writes[0].cycle == first + 3, "write slot at retire + 2");
  CHECK(writes.size() == 1 && writes[0].event.way_mask == 1 && !writes[0].event.bim_we,
        "allocation in way 0 without a bimodal write");
  const uint16_t set = chj::BtbSet(loop_pc, 0, chj::kModeSingle);
  const chj::BtbEntry& entry = bench.model_.btb_entry(set, 0);
  CHECK(entry.valid && entry.slot == 4 && entry.type == chj::kBrJal && entry.target == loop_pc &&
            entry.tag == chj::BtbTag(loop_pc),
        "BTB entry");

  // Block 1 was predicted before the write; redirect it at the jal too
  const uint64_t second = bench.model_.cycle() + 2;
  bench.RunTo(second - 1);
  bench.Step(bench.Mispredict(0, 1, 4, chj::kBrJal, true, loop_pc));
  bench.Step(bench.Retire(0, 1, 4, chj::kBrJal, true, loop_pc, true));
  bench.RunTo(second + 60);

  // One override, then a block per cycle from the L0
  const auto overrides = bench.Events(EventKind::kOverride, second);
  CHECK(overrides.size() == 1, "one override, got %zu", overrides.size());
  const auto blocks = bench.Events(EventKind::kBlockPredicted, second);
  CHECK(blocks.size() > 40, "loop blocks %zu", blocks.size());
  for (size_t i = 0; i < blocks.size() && i < 40; ++i) {
    const Event& event = blocks[i].event;
    CHECK(event.fsn == 2 + i, "loop fsn %u", event.fsn);
    CHECK(event.pc == loop_pc && event.pred.taken && event.pred.next_pc == loop_pc &&
              event.pred.end_slot == 4 && event.pred.end_type == chj::kBrJal,
          "loop block %zu", i);
    if (i >= 1) CHECK(event.l0_hit && blocks[i].cycle == blocks[0].cycle + 2 + i, "L0 block %zu", i);
  }
  CHECK(bench.model_.l0_entry(0).valid && bench.model_.l0_entry(0).pred.next_pc == loop_pc,
        "L0 entry 0");

  // Filter keeps the second retire of the jal from allocating again
  const auto second_writes = bench.Events(EventKind::kTrainingWrite, second);
  CHECK(second_writes.empty(), "second retire writes nothing");
  CHECK(!bench.model_.btb_entry(set, 1).valid, "no second allocation");
  const uint64_t access = bench.model_.cycle() + 1;
  const uint32_t l0_hits = bench.Read(CounterAddr(0, chj::kCntL0Hits));
  uint32_t hits = 0;
  for (const auto& logged : bench.Events(EventKind::kBlockPredicted)) {
    if (logged.cycle < access && logged.event.l0_hit) ++hits;
  }
  CHECK(hits > 30 && l0_hits == hits, "l0_hits counter %u, events %u", l0_hits, hits);

  // A block end that passes the jal without retiring it invalidates the way
  CHECK(bench.model_.head(0) == 2, "head at the override block");
  bench.Step(bench.Retire(0, 2, 15, chj::kBrNone, false, 0, true));
  const uint64_t stale = bench.model_.cycle();
  bench.RunTo(stale + 4);
  const auto invalidations = bench.Events(EventKind::kTrainingWrite, stale);
  CHECK(invalidations.size() == 1 && invalidations[0].event.way_mask == 1 &&
            !invalidations[0].event.bim_we,
        "invalidation write");
  CHECK(!bench.model_.btb_entry(set, 0).valid, "jal invalidated");

  // Retire the conditional loop not taken: the counter drops to weakly not taken
  Bench cond;
  cond.Reset();
  const uint64_t cond_pc = 0x7000;
  cond.Step(cond.Start(0, cond_pc));
  cond.RunTo(kWalkEnd + 8);
  cond.Step(cond.Mispredict(0, 0, 6, chj::kBrCond, true, cond_pc));
  cond.Step(cond.Retire(0, 0, 6, chj::kBrCond, true, cond_pc, true));
  cond.RunTo(cond.model_.cycle() + 4);
  cond.Step(cond.Mispredict(0, 1, 6, chj::kBrCond, true, cond_pc));
  const uint64_t again = cond.model_.cycle();
  cond.Step(cond.Retire(0, 1, 6, chj::kBrCond, true, cond_pc, true));
  cond.RunTo(again + 12);
  const auto taken_blocks = cond.Events(EventKind::kBlockPredicted, again);
  CHECK(taken_blocks.size() >= 4, "conditional loop blocks");
  for (size_t i = 0; i < taken_blocks.size(); ++i) {
    const chj::BlockPred& pred = taken_blocks[i].event.pred;
    CHECK(pred.taken && pred.end_slot == 6 && pred.hist_cnt == 1 && pred.hist_dir == 1 &&
              pred.next_pc == cond_pc,
          "weakly taken prediction %zu", i);
  }
  const uint16_t cond_row = chj::BimIndex(cond_pc, cond.model_.context(0), chj::kModeSingle);
  CHECK(!cond.model_.bim_row(cond_row).valid,
        "bimodal row untouched by conditionals that the prediction did not see");

  // Retire FSN 2 not taken; its metadata saw the conditional as counter 0
  const uint16_t head = cond.model_.head(0);
  CHECK(head == 2, "head before the not-taken retire %u", head);
  cond.Step(cond.Retire(0, 2, 6, chj::kBrCond, false, 0, false));
  const uint64_t not_taken = cond.model_.cycle();
  cond.Step(cond.Retire(0, 2, 15, chj::kBrNone, false, 0, true));

  // The miss also allocates in TAGE, so the write takes a two-cycle slot
  cond.RunTo(not_taken + 4);
  CHECK(!cond.model_.bim_row(cond_row).valid, "row still unwritten after the read cycle");
  cond.RunTo(not_taken + 5);
  CHECK(cond.model_.bim_row(cond_row).ctr[0] == 1, "counter decremented to %u",
        cond.model_.bim_row(cond_row).ctr[0]);
  cond.RunTo(not_taken + 12);
  const auto fall_blocks = cond.Events(EventKind::kBlockPredicted, not_taken + 4);
  bool fell_through = false;
  for (const auto& logged : fall_blocks) {
    const chj::BlockPred& pred = logged.event.pred;
    if (!pred.taken && pred.end_type == chj::kBrNone && pred.hist_cnt == 1 && pred.hist_dir == 0 &&
        pred.next_pc == chj::NextWindowPc(cond_pc)) {
      fell_through = true;
    }
  }
  CHECK(fell_through, "not-taken prediction after the bimodal write");
  CHECK(cond.Read(CounterAddr(0, chj::kCntRetiredCond)) == 3, "retired_cond");
  CHECK(cond.Read(CounterAddr(0, chj::kCntCondMispredict)) == 2, "cond_mispredict");

  // FSN 3 read the row before the decrement; its taken retire writes 3 from that row
  cond.Step(cond.Retire(0, 3, 6, chj::kBrCond, true, cond_pc, true));
  const uint64_t taken_again = cond.model_.cycle();
  cond.RunTo(taken_again + 4);
  CHECK(cond.model_.bim_row(cond_row).ctr[0] == 3, "counter from the metadata row %u",
        cond.model_.bim_row(cond_row).ctr[0]);
}

// Check the BTB sort and the block walk on a hand-built s1 row
void TestBlockWalk() {
  std::printf("BTB sort and block walk\n");
  const uint64_t pc = 0x12344;  // window 0x1234, slot 4
  chj::Context ctx;
  ctx.priv = 1;
  ctx.cid = 3;
  chj::Btb::Row row{};
  const auto make = [&](uint8_t slot, uint8_t type, uint64_t target) {
    chj::BtbEntry entry;
    entry.valid = true;
    entry.tag = chj::BtbTag(pc);
    entry.ctx = ctx;
    entry.slot = slot;
    entry.type = type;
    entry.target = target;
    return entry;
  };
  row[0] = make(9, chj::kBrJal, 0x500);
  row[1] = make(6, chj::kBrCond, 0x600);
  row[2] = make(2, chj::kBrCond, 0x700);  // before the start slot
  row[3] = make(6, chj::kBrJal, 0x800);   // same slot as way 1
  chj::BtbResponse response = chj::Btb::Respond(row, pc, ctx);
  CHECK(response.hits[0].valid && response.hits[0].way == 1 && response.hits[0].slot == 6, "hit 0");
  CHECK(response.hits[1].valid && response.hits[1].way == 0 && response.hits[1].slot == 9, "hit 1");
  CHECK(!response.hits[2].valid && !response.hits[3].valid, "packed");
  CHECK(response.ways[2].hit && response.ways[3].hit, "way summaries keep every hit");

  // Counter reset is weakly taken: the conditional at 6 ends the block
  chj::PredPipe::Stage stage;
  stage.pc = pc;
  stage.ctx = ctx;
  stage.btb = response;
  chj::Meta meta;
  chj::Ckpt ckpt;
  const chj::RasPred no_ras;
  const auto respond = [&]() {
    stage.tage = chj::TageTagged::Respond(stage.tage_read, stage.ctx, stage.bim_row, 8);
  };
  respond();
  chj::BlockPred pred = chj::PredPipe::FinalPrediction(stage, 5, no_ras, &meta, &ckpt);
  CHECK(pred.taken && pred.end_slot == 6 && pred.next_pc == 0x600 && pred.hist_cnt == 1 &&
            pred.hist_dir == 1,
        "taken conditional");
  CHECK(meta.cond_valid[0] && !meta.cond_valid[1] && meta.cond_slot[0] == 6 && meta.epoch == 5,
        "metadata");

  // Both counters not taken: the second conditional ends the block
  row[0] = make(9, chj::kBrCond, 0x500);
  row[0].rvc = true;
  stage.btb = chj::Btb::Respond(row, pc, ctx);
  stage.bim_row.valid = true;
  stage.bim_row.ctx = ctx;
  stage.bim_row.ctr = {1, 0};
  respond();
  pred = chj::PredPipe::FinalPrediction(stage, 0, no_ras, &meta, &ckpt);
  CHECK(!pred.taken && pred.end_slot == 9 && pred.end_rvc && pred.end_type == chj::kBrCond &&
            pred.next_pc == 0x1234A && pred.hist_cnt == 2 && pred.hist_dir == 0,
        "second not-taken conditional");
  CHECK(chj::ReqLength(4, pred.end_slot, pred.end_rvc, pred.end_type) == 6, "length");

  // A row of another context reads the reset counters
  stage.bim_row.ctx.cid = 4;
  respond();
  pred = chj::PredPipe::FinalPrediction(stage, 0, no_ras, &meta, &ckpt);
  CHECK(pred.taken && pred.end_slot == 6, "context mismatch is weakly taken");

  // Window carry of a not-taken end in the last halfword
  row.fill(chj::BtbEntry{});
  const uint64_t high = 0x1234E;
  row[0] = make(14, chj::kBrCond, 0);
  row[1] = make(15, chj::kBrCond, 0);
  row[0].tag = row[1].tag = chj::BtbTag(high);
  stage.pc = high;
  stage.btb = chj::Btb::Respond(row, high, ctx);
  stage.bim_row.ctx.cid = 3;
  respond();
  pred = chj::PredPipe::FinalPrediction(stage, 0, no_ras, &meta, &ckpt);
  CHECK(!pred.taken && pred.end_slot == 15 && pred.next_pc == 0x12351, "carry into the window");
}

// Fill the L0 past 64 entries and check the round-robin victims
void TestL0Replacement() {
  std::printf("L0 replacement\n");
  Bench bench;
  bench.Reset();
  const uint64_t base_window = 0x100;
  const int windows = 70;
  bench.Step(bench.Start(0, base_window << 4));
  bench.RunTo(kWalkEnd + 4);

  // Train a jal at slot 0 of every window, retiring one block a cycle
  const auto retire_head = [&](bool train_only_range) {
    PortsIn in = bench.idle_;
    const uint16_t head = bench.model_.head(0);
    if (head != bench.model_.tail(0)) {
      const uint64_t window = chj::PcWindow(bench.model_.ftq_entry(0, head).start_pc);
      if (!train_only_range || window < base_window + windows) {
        in = bench.Retire(0, head, 0, chj::kBrJal, true, (window + 1) << 4, true);
      }
    }
    bench.Step(in);
  };
  for (int i = 0; i < 400; ++i) retire_head(true);
  CHECK(bench.model_.update_queue_size(0) == 0, "training drained");
  for (int w = 0; w < windows; ++w) {
    const uint64_t pc = (base_window + w) << 4;
    CHECK(bench.model_.btb_entry(chj::BtbSet(pc, 0, chj::kModeSingle), 0).valid, "trained %d", w);
  }
  CHECK(bench.Events(EventKind::kOverride).empty(), "no override while training");

  // Predict the windows again: every one overrides and allocates in order
  bench.Step(bench.Start(0, base_window << 4));
  for (int i = 0; i < 400; ++i) retire_head(false);
  const auto overrides = bench.Events(EventKind::kOverride);
  CHECK(overrides.size() == static_cast<size_t>(windows), "overrides %zu", overrides.size());
  for (int i = 0; i < windows && i < static_cast<int>(overrides.size()); ++i) {
    CHECK(overrides[i].event.pc == (base_window + i) << 4, "override order %d", i);
  }
  const auto tag = [&](int w) { return chj::L0Tag((base_window + w) << 4); };
  CHECK(bench.model_.l0_entry(0).tag == tag(64) && bench.model_.l0_entry(5).tag == tag(69),
        "round-robin victims");
  CHECK(bench.model_.l0_entry(6).tag == tag(6) && bench.model_.l0_entry(63).tag == tag(63),
        "lowest free entries");
  CHECK(bench.model_.l0_entry(0).pred.end_type == chj::kBrJal, "entry prediction");
}

// Two block ends a cycle overflow the update queue
void TestUpdateDrop() {
  std::printf("update queue overflow\n");
  Bench bench;
  bench.Reset();
  bench.Step(bench.Start(0, 0x8000));
  bench.RunTo(kWalkEnd + 80);
  CHECK(bench.model_.tail(0) == 64, "queue full of blocks");
  for (int i = 0; i < 10; ++i) {
    PortsIn in = bench.idle_;
    for (int lane = 0; lane < 2; ++lane) {
      const uint16_t fsn = static_cast<uint16_t>(2 * i + lane);
      const uint64_t window = chj::PcWindow(bench.model_.ftq_entry(0, fsn).start_pc);
      chj::RetireIn& rec = in.retire[lane];
      rec.valid = true;
      rec.fsn = fsn;
      rec.slot = 3;
      rec.type = chj::kBrJal;
      rec.taken = true;
      rec.target = 0x100;
      rec.block_end = true;
      CHECK(window == 0x800u + fsn, "window of %u", fsn);
    }
    bench.Step(in);
  }
  bench.RunTo(bench.model_.cycle() + 10);
  CHECK(bench.model_.head(0) == 20, "all retired");
  CHECK((bench.Read(kAddrErr) & 0x8) != 0, "update_drop flag");
  const uint32_t dropped = bench.Read(CounterAddr(0, chj::kCntUpdatesDropped));
  const uint32_t stolen = bench.Read(CounterAddr(0, chj::kCntWriteStolen));
  CHECK(dropped > 0 && dropped + stolen == 20, "dropped %u written %u", dropped, stolen);
}

// Stall hint and credit urgency in shared mode
void TestArbitration() {
  std::printf("stall-aware and credit arbitration\n");
  Bench bench;
  bench.Reset();
  bench.RunTo(kWalkEnd + 1);
  bench.Apb(true, kAddrCtrl, 0x42D);
  while (bench.model_.mode() != chj::kModeShared) bench.Step();
  bench.idle_.icache_stall[1] = true;
  bench.Step(bench.Start(0, 0x10000));
  bench.Step(bench.Start(1, 0x20000));
  bench.Step();

  // Check the owner of every contested slot against the rule
  int contested = 0;
  int thread0_wins = 0;
  int urgent_wins = 0;
  int wanted1 = 0;
  for (int i = 0; i < 80; ++i) {
    std::array<bool, 2> want{};
    for (int t = 0; t < 2; ++t) {
      const int occupancy = bench.model_.tail(t) - bench.model_.head(t);
      want[t] = bench.model_.started(t) && !bench.model_.recovering(t) &&
                occupancy + bench.model_.pipe().Inflight(t) < 32;
    }
    const bool urgent0 = bench.model_.credits(0) <= chj::kUrgentBound;
    const bool urgent1 = bench.model_.credits(1) <= chj::kUrgentBound;
    // Hold thread 1 at 15 credits once it has wanted a slot for a whole window
    wanted1 = want[1] ? wanted1 + 1 : 0;
    CHECK(bench.model_.credits(1) >= chj::kCreditMin || wanted1 <= 32,
          "credits of thread 1: cycle %d, %d and %d", i, bench.model_.credits(0),
          bench.model_.credits(1));
    bench.Step();
    const bool owner0 = (bench.model_.arbiter().history(0) & 1) != 0;
    const bool owner1 = (bench.model_.arbiter().history(1) & 1) != 0;
    const bool any = want[0] || want[1];
    CHECK(any ? (owner0 != owner1 && (owner0 ? want[0] : want[1])) : (!owner0 && !owner1),
          "one owner that wants the slot");
    if (!(want[0] && want[1])) continue;
    ++contested;
    const int expected = urgent0 != urgent1 ? (urgent0 ? 0 : 1) : 0;
    CHECK(owner1 == (expected == 1), "contest %d winner", contested);
    if (owner0) ++thread0_wins;
    if (owner1 && urgent1) ++urgent_wins;
  }
  CHECK(contested >= 30, "contested cycles %d", contested);
  CHECK(thread0_wins > 10, "stalled thread 1 loses, thread 0 won %d", thread0_wins);
  CHECK(urgent_wins > 0, "urgent thread 1 wins");
}

// Retire out of order, out of range, and a thread 1 input in single mode
void TestErrors() {
  std::printf("errors and registers\n");
  Bench bench;
  bench.Reset();
  CHECK(bench.Read(0x000) == chj::kBpuId, "ID");
  CHECK(bench.Read(kAddrCtrl) == 0x42C, "CTRL reset");
  CHECK(bench.Apb(false, 0x020).pslverr, "unmapped read");
  CHECK(bench.Apb(false, 0x006).pslverr, "unaligned read");
  CHECK(bench.Apb(true, kAddrStatus, 0).pslverr, "write to status");
  CHECK(bench.Apb(true, kAddrFlush, 0).pslverr, "flush kind 0");
  CHECK(bench.Apb(true, kAddrFlush, 5).pslverr, "flush kind 5");
  CHECK(bench.Apb(true, kAddrFlush, 0xFFFFFFFF).pslverr, "flush kind 7");
  CHECK(bench.Apb(true, kAddrFlush, 2).pslverr, "flush kind 2 in the reset walk");
  CHECK(bench.Apb(true, kAddrFlush, 0x00070004).pslverr, "flush kind 4 in the reset walk");
  CHECK(bench.Apb(true, kAddrFlush, 0x1, 0xE).pslverr, "unstrobed kind reads 0");
  CHECK(bench.Read(kAddrFlush) == 0, "FLUSH reads 0");
  CHECK(bench.Apb(true, kAddrCtrl, 0x3).pslverr, "mode 3");
  CHECK(bench.Read(kAddrCtrl) == 0x42C, "CTRL unchanged");
  CHECK(!bench.Apb(true, kAddrCtrl, 0x00000F00, 0x2).pslverr, "wait_limit write");
  CHECK(bench.Read(kAddrCtrl) == 0xF2C, "byte strobe %#x", bench.Read(kAddrCtrl));

  bench.Step(bench.Start(0, 0x3000));
  bench.RunTo(kWalkEnd + 10);

  // Out of order: FSN 1 while the head is 0
  bench.Step(bench.Retire(0, 1, 0, chj::kBrNone, false, 0, true));
  CHECK(bench.model_.head(0) == 0, "head kept");
  CHECK(bench.Read(kAddrErr) == 0x4, "retire_order flag");
  CHECK(bench.Read(CounterAddr(0, chj::kCntErrors)) == 1, "errors counter");
  bench.Apb(true, kAddrErr, 0x4);
  CHECK(bench.Read(kAddrErr) == 0, "W1C");

  // Slot not increasing within one block
  bench.Step(bench.Retire(0, 0, 6, chj::kBrCond, false, 0, false));
  bench.Step(bench.Retire(0, 0, 6, chj::kBrCond, false, 0, false));
  CHECK(bench.Read(kAddrErr) == 0x4, "slot order flag");

  // Out of range retire and redirect
  bench.Step(bench.Retire(0, 500, 0, chj::kBrNone, false, 0, true));
  bench.Step(bench.Mispredict(0, 300, 0, chj::kBrCond, true, 0x10));
  CHECK(bench.Read(kAddrErr) == 0x7, "range flags %#x", bench.Read(kAddrErr));
  CHECK(bench.Read(CounterAddr(0, chj::kCntErrors)) == 4, "errors counter %u",
        bench.Read(CounterAddr(0, chj::kCntErrors)));

  // Truncate FSN 3 at slot 7, then redirect past its new end
  bench.Step(bench.Mispredict(0, 3, 7, chj::kBrCond, true, 0x10));
  bench.Step(bench.Mispredict(0, 3, 8, chj::kBrCond, true, 0x10));
  CHECK(bench.Read(CounterAddr(0, chj::kCntErrors)) == 5, "slot past a truncated end");

  // Thread 1 in single mode
  bench.Step(bench.Retire(1, 0, 0, chj::kBrNone, false, 0, true));
  bench.Step(bench.Start(1, 0x5000));
  CHECK(!bench.model_.started(1), "thread 1 not started in single mode");
  CHECK(bench.Read(CounterAddr(1, chj::kCntInputsDropped)) == 2, "inputs_dropped");

  // Freeze and clear the counters
  bench.Apb(true, kAddrCounterCtrl, 0x1);
  const uint32_t frozen = bench.Read(CounterAddr(0, chj::kCntBlocks));
  bench.Step();
  bench.Step();
  CHECK(bench.Read(CounterAddr(0, chj::kCntBlocks)) == frozen, "frozen");
  bench.Apb(true, kAddrCounterCtrl, 0x2);
  CHECK(bench.Read(kAddrCounterCtrl) == 0, "freeze off, clear reads 0");
  CHECK(bench.Read(CounterAddr(0, chj::kCntErrors)) == 0, "cleared");
}

// Switch to shared mode, then run both threads against each other
void TestModeChangeAndShared() {
  std::printf("mode change and shared mode\n");
  Bench bench;
  bench.Reset();
  bench.RunTo(kWalkEnd + 5);

  // Quiesce in the next cycle, walk from the one after
  const uint64_t write_cycle = bench.model_.cycle() + 1;
  bench.Apb(true, kAddrCtrl, 0x42D);
  CHECK(bench.model_.quiesce() && bench.model_.mode_pending(), "pending after write");
  CHECK(bench.Apb(true, kAddrCtrl, 0x42C).pslverr, "mode write while pending");
  CHECK(bench.Read(kAddrCtrl) == 0x42D, "mode_req kept");
  const auto walks = bench.Events(EventKind::kWalkStarted);
  CHECK(walks.size() == 1 && walks[0].cycle == write_cycle + 1, "walk start cycle");
  bench.RunTo(write_cycle + 2 + 2046);
  const uint32_t last_walk = bench.Read(kAddrStatus);
  CHECK(last_walk == (0x10 | 0x08 | 0x04 | 0x20), "status on the last walk row %#x", last_walk);
  const uint32_t done = bench.Read(kAddrStatus);
  CHECK(done == (0x10 | 0x01), "status after the change %#x", done);
  CHECK(bench.model_.epoch(0) == 1 && bench.model_.epoch(1) == 1, "epochs");

  // Start both threads; the first contest goes to thread 0
  bench.Step(bench.Start(0, 0x10000));
  bench.Step(bench.Start(1, 0x20000, 7));
  const uint64_t from = bench.model_.cycle();
  bench.RunTo(from + 120);
  const auto blocks = bench.Events(EventKind::kBlockPredicted, from);
  CHECK(blocks.size() == 64, "both shares filled, %zu blocks", blocks.size());
  CHECK(bench.model_.tail(0) == 32 && bench.model_.tail(1) == 32, "tails");
  CHECK(bench.model_.context(1).cid == 0 && bench.model_.context(1).tid == 1, "thread 1 context");
  int alternations = 0;
  for (size_t i = 1; i < blocks.size() && i < 40; ++i) {
    if (blocks[i].event.tid != blocks[i - 1].event.tid) ++alternations;
  }
  CHECK(alternations >= 36, "alternating slots %d", alternations);
  int fetch_alternations = 0;
  for (size_t i = 1; i < bench.fetch_.size() && i < 40; ++i) {
    if (bench.fetch_[i].fetch.tid != bench.fetch_[i - 1].fetch.tid) ++fetch_alternations;
  }
  CHECK(fetch_alternations >= 36, "alternating cache slots %d", fetch_alternations);

  // A start with a same-cycle block end squashes the rest
  PortsIn in = bench.Start(0, 0x30000);
  in.retire[0].valid = true;
  in.retire[0].tid = 0;
  in.retire[0].fsn = 0;
  in.retire[0].block_end = true;
  bench.Act(in);
  CHECK(bench.model_.head(0) == 1 && bench.model_.tail(0) == 1 && bench.model_.issue(0) == 1,
        "start squash");
  const uint64_t restart = bench.model_.cycle();
  bench.RunTo(restart + 8);
  const auto restarted = bench.Events(EventKind::kBlockPredicted, restart);
  CHECK(!restarted.empty() && restarted[0].event.fsn == 1 && restarted[0].event.pc == 0x30000,
        "restart takes the oldest squashed FSN");
}

// Return true when no way of the block's recorded summary is valid
bool EmptySummary(const Bench& bench, int tid, uint16_t fsn) {
  const chj::Meta& meta = bench.model_.ftq_entry(tid, fsn).meta;
  for (int w = 0; w < chj::kBtbWays; ++w) {
    if (meta.btb[w].valid) return false;
  }
  return true;
}

// Two blocks in flight allocate in one set from the same empty summary
void TestVictimInFlight() {
  std::printf("BTB victim of two blocks in flight\n");
  Bench bench;
  bench.Reset();
  const uint64_t pc = 0x2000;
  bench.Step(bench.Start(0, pc));
  bench.RunTo(kWalkEnd + 8);

  // Send block 0 back to its own window at slot 4, so block 1 reads the same empty set
  bench.Step(bench.Mispredict(0, 0, 4, chj::kBrJal, true, pc));
  bench.Step(bench.Retire(0, 0, 4, chj::kBrJal, true, pc, true));
  for (int i = 0; i < 8 && bench.model_.tail(0) < 2; ++i) bench.Step();
  CHECK(bench.model_.tail(0) > 1 && bench.model_.ftq_entry(0, 1).start_pc == pc,
        "block 1 at the target");
  CHECK(EmptySummary(bench, 0, 0) && EmptySummary(bench, 0, 1), "both summaries empty");

  // Retire a taken jal at slot 8 of block 1; way 0 is named by the filter, so way 1 is taken
  bench.Step(bench.Mispredict(0, 1, 8, chj::kBrJal, true, pc));
  const uint64_t second = bench.model_.cycle();
  bench.Step(bench.Retire(0, 1, 8, chj::kBrJal, true, pc, true));
  bench.RunTo(second + 6);
  const auto writes = bench.Events(EventKind::kTrainingWrite, second);
  CHECK(writes.size() == 1 && writes[0].event.way_mask == 2, "second allocation in way 1");
  const uint16_t set = chj::BtbSet(pc, 0, chj::kModeSingle);
  const chj::BtbEntry& first_way = bench.model_.btb_entry(set, 0);
  const chj::BtbEntry& second_way = bench.model_.btb_entry(set, 1);
  CHECK(first_way.valid && first_way.slot == 4 && first_way.type == chj::kBrJal, "way 0 kept");
  CHECK(second_way.valid && second_way.slot == 8 && second_way.type == chj::kBrJal,
        "way 1 written");
}

// In shared mode a filter entry of the other thread keeps lane 1 off its way
void TestVictimSharedFilters() {
  std::printf("BTB victim with the other thread's filter\n");
  Bench bench;
  bench.Reset();
  bench.RunTo(kWalkEnd + 5);
  const uint64_t write_cycle = bench.model_.cycle() + 1;
  bench.Apb(true, kAddrCtrl, 0x42D);
  bench.RunTo(write_cycle + 2 + 2050);
  CHECK(bench.model_.mode() == chj::kModeShared, "shared mode");

  // Start both threads in set 0, each with its own context
  const uint64_t pc0 = 0x10000;
  const uint64_t pc1 = 0x20000;
  const uint16_t set = chj::BtbSet(pc0, 0, chj::kModeShared);
  CHECK(set == chj::BtbSet(pc1, 1, chj::kModeShared), "one set for both threads");
  bench.Step(bench.Start(0, pc0));
  bench.Step(bench.Start(1, pc1, 7));
  bench.RunTo(bench.model_.cycle() + 10);
  CHECK(bench.model_.tail(0) > 0 && bench.model_.tail(1) > 0, "both threads predicted");
  CHECK(bench.model_.ftq_entry(0, 0).start_pc == pc0 && bench.model_.ftq_entry(1, 0).start_pc == pc1,
        "first blocks");
  CHECK(EmptySummary(bench, 0, 0) && EmptySummary(bench, 1, 0), "both summaries empty");

  // Retire both taken jals in one cycle, thread 0 on lane 0 and thread 1 on lane 1
  const uint64_t retire = bench.model_.cycle();
  PortsIn in = bench.Retire(0, 0, 4, chj::kBrJal, true, pc0, true);
  in.retire[1] = in.retire[0];
  in.retire[1].tid = 1;
  in.retire[1].slot = 6;
  in.retire[1].target = pc1;
  bench.Step(in);
  bench.RunTo(retire + 8);
  const auto writes = bench.Events(EventKind::kTrainingWrite, retire);
  CHECK(writes.size() == 2, "two writes, got %zu", writes.size());
  for (const auto& logged : writes) {
    const uint8_t expected = logged.event.tid == 0 ? 1 : 2;
    CHECK(logged.event.way_mask == expected, "thread %u way mask %#x", logged.event.tid,
          logged.event.way_mask);
  }
  const chj::BtbEntry& first_way = bench.model_.btb_entry(set, 0);
  const chj::BtbEntry& second_way = bench.model_.btb_entry(set, 1);
  CHECK(first_way.valid && first_way.slot == 4 && first_way.ctx.tid == 0, "way 0 of thread 0");
  CHECK(second_way.valid && second_way.slot == 6 && second_way.ctx.tid == 1,
        "way 1 of thread 1");
}

// Fold of a history of n ones over the last L bits, straight from the definition of F(W, L)
uint16_t OnesFold(int width, int length, int ones) {
  uint32_t fold = 0;
  for (int i = 0; i < length && i < ones; ++i) fold ^= 1u << (i % width);
  return static_cast<uint16_t>(fold);
}

// Retire head blocks with a bare block end below the loop branch until one has enough history
uint16_t SkipToHistory(Bench& bench, int bits, bool need_provider) {
  for (int i = 0; i < 200; ++i) {
    const uint16_t head = bench.model_.head(0);
    if (head != bench.model_.tail(0)) {
      const chj::Ftq::Entry& entry = bench.model_.ftq_entry(0, head);
      const bool provider = entry.meta.tage.slot[0].provider_valid;
      if (entry.ckpt.hist.ptr >= bits && entry.meta.cond_valid[0] && provider == need_provider &&
          entry.meta.bim_row.valid) {
        return head;
      }
      bench.Step(bench.Retire(0, head, 5, chj::kBrNone, false, 0, true));
    } else {
      bench.Step();
    }
  }
  CHECK(false, "no head block with %d history bits", bits);
  return bench.model_.head(0);
}

// Allocate in T1, take the alternate for a weak provider, then let a T2 provider decide
void TestTageAllocation() {
  std::printf("TAGE allocation, use-alternate and provider hit\n");
  Bench bench;
  bench.Reset();
  const uint64_t loop_pc = 0x7000;  // conditional at slot 6 back to itself
  bench.Step(bench.Start(0, loop_pc));
  bench.RunTo(kWalkEnd + 8);
  bench.Step(bench.Mispredict(0, 0, 6, chj::kBrCond, true, loop_pc));
  bench.Step(bench.Retire(0, 0, 6, chj::kBrCond, true, loop_pc, true));
  bench.RunTo(bench.model_.cycle() + 4);
  bench.Step(bench.Mispredict(0, 1, 6, chj::kBrCond, true, loop_pc));
  bench.Step(bench.Retire(0, 1, 6, chj::kBrCond, true, loop_pc, true));
  bench.RunTo(bench.model_.cycle() + 6);

  // FSN 2 is taken as predicted: bimodal 2 -> 3, no allocation, a one-cycle slot
  const uint16_t first = bench.model_.head(0);
  CHECK(first == 2 && bench.model_.ftq_entry(0, 2).ckpt.hist.ptr == 2, "FSN 2 after two bits");
  bench.Step(bench.Retire(0, 2, 6, chj::kBrCond, true, loop_pc, true));
  const uint64_t taken_retire = bench.model_.cycle();
  bench.RunTo(taken_retire + 4);
  const uint16_t row = chj::BimIndex(loop_pc, bench.model_.context(0), chj::kModeSingle);
  CHECK(bench.model_.bim_row(row).valid && bench.model_.bim_row(row).ctr[0] == 3, "bimodal 3");
  const auto one_cycle = bench.Events(EventKind::kTrainingWrite, taken_retire);
  CHECK(one_cycle.size() == 1 && one_cycle[0].cycle == taken_retire + 2, "one-cycle slot");

  // A not-taken retire with 16 ones of history allocates T1 {tag, ctx, 3, 0}
  const uint16_t h1 = SkipToHistory(bench, 16, false);
  const chj::Ftq::Entry& e1 = bench.model_.ftq_entry(0, h1);
  CHECK(e1.meta.bim_row.ctr[0] == 3 && e1.meta.cond_dir[0], "H1 saw bimodal 3 and predicted taken");
  for (int j = 0; j < chj::kTageTables; ++j) {
    const int length = 8 << j;
    const int ones = e1.ckpt.hist.ptr;
    CHECK(e1.ckpt.hist.fold[j].idx == OnesFold(10, length, ones) &&
              e1.ckpt.hist.fold[j].tag == OnesFold(11, length, ones) &&
              e1.ckpt.hist.fold[j].tag2 == OnesFold(9, length, ones),
          "fold of table %d over %d ones", j + 1, ones);
  }
  const uint16_t credits_before = static_cast<uint16_t>(bench.model_.counter(0, chj::kCntWriteStolen));
  bench.Step(bench.Retire(0, h1, 6, chj::kBrCond, false, 0, true));
  const uint64_t h1_retire = bench.model_.cycle();
  bench.RunTo(h1_retire + 6);

  // Two-cycle slot: read in retire + 2, write in retire + 3, both charged, no block predicted
  const auto writes = bench.Events(EventKind::kTrainingWrite, h1_retire);
  CHECK(writes.size() == 1 && writes[0].cycle == h1_retire + 3, "write in the second cycle");
  for (const auto& logged : bench.Events(EventKind::kBlockPredicted, h1_retire)) {
    CHECK(logged.cycle != h1_retire + 4 && logged.cycle != h1_retire + 5,
          "no block from the slot cycles, s2 in %llu", static_cast<unsigned long long>(logged.cycle));
  }
  CHECK(bench.model_.counter(0, chj::kCntWriteStolen) == credits_before + 2u, "write_stolen + 2");
  const uint32_t charged = bench.model_.arbiter().history(0);
  CHECK(((charged >> 2) & 3u) == 3u, "both slot cycles charged to thread 0");

  const chj::Context ctx = bench.model_.context(0);
  const uint16_t idx1 = 0x1C ^ 0xFF;                    // p[9:0] ^ p[19:10] ^ F(10, 8)
  const uint16_t tag1 = (0xFF ^ (0xFF << 2)) & 0x7FF;  // p[10:0] ^ F(11, 8) ^ F(9, 8) << 2, idx1[9] 0
  const chj::TageEntry& t1 = bench.model_.tage_entry(0, 0, idx1);
  CHECK(t1.valid && t1.tag == tag1 && t1.ctx == ctx && t1.ctr == 3 && t1.u == 0,
        "T1 entry tag %#x ctr %u u %u", t1.tag, t1.ctr, t1.u);
  CHECK(!bench.model_.tage_entry(1, 0, idx1).valid, "only the shortest table allocates");
  CHECK(bench.model_.bim_row(row).ctr[0] == 2, "bimodal 3 -> 2");

  // The weak T1 provider says not taken; use-alternate 8 takes the bimodal taken
  const uint16_t h2 = SkipToHistory(bench, 16, true);
  const chj::Ftq::Entry& e2 = bench.model_.ftq_entry(0, h2);
  const chj::TageSlotMeta& s2 = e2.meta.tage.slot[0];
  CHECK(s2.provider == 0 && s2.provider_ctr == 3 && s2.provider_u == 0 && s2.alt_dir,
        "H2 meta provider T%u ctr %u", s2.provider + 1, s2.provider_ctr);
  CHECK(e2.meta.cond_dir[0] && e2.taken && e2.next_pc == loop_pc, "alternate direction taken");
  CHECK(bench.model_.use_alt(ctx) == 8, "use-alternate counter 8");

  // H2 not taken: use-alternate 7 at the end of retire + 1, so the block in s1 at retire + 2
  // takes the weak T1 provider's own direction and falls through
  bench.Step(bench.Retire(0, h2, 6, chj::kBrCond, false, 0, true));
  const uint64_t h2_retire = bench.model_.cycle();
  bench.Step();
  bench.Step();
  CHECK(bench.model_.use_alt(ctx) == 7, "use-alternate counter 7 at retire + 2");
  chj::Context other = ctx;
  other.cid = 1;
  CHECK(bench.model_.use_alt(other) == 8, "another context's counter stays 8");
  bench.RunTo(h2_retire + 4);
  const auto around = bench.Events(EventKind::kBlockPredicted, h2_retire + 2);
  CHECK(around.size() == 2 && around[0].cycle == h2_retire + 2 && around[1].cycle == h2_retire + 3,
        "blocks in s2 at retire + 2 and + 3");
  if (around.size() == 2) {
    CHECK(around[0].event.pred.taken, "block in s1 at retire + 1 still takes the alternate");
    const chj::BlockPred& pred = around[1].event.pred;
    CHECK(!pred.taken && pred.hist_cnt == 1 && pred.hist_dir == 0 &&
              pred.end_type == chj::kBrNone && pred.next_pc == chj::NextWindowPc(loop_pc),
          "provider direction not taken");
    const chj::Ftq::Entry& e3 = bench.model_.ftq_entry(0, around[1].event.fsn);
    const chj::TageSlotMeta& s3 = e3.meta.tage.slot[0];
    CHECK(s3.provider_valid && s3.provider == 0 && s3.provider_ctr == 3 && s3.alt_dir &&
              !e3.meta.cond_dir[0],
          "meta of the provider decision");
  }

  // The slot writes T1 {ctr 2, u 1}, allocates T2 and trains the bimodal row down
  bench.RunTo(h2_retire + 6);
  const chj::TageEntry& t1_after = bench.model_.tage_entry(0, 0, idx1);
  CHECK(t1_after.ctr == 2 && t1_after.u == 1, "T1 ctr %u u %u", t1_after.ctr, t1_after.u);
  const uint16_t idx2 = 0x1C ^ 0x3C0;                   // F(10, 16) of 16 ones
  const uint16_t tag2 = 0x800 | ((0x7E0 ^ (0x180 << 2)) & 0x7FF);  // idx2[9] over F(11, 16) ^ F(9, 16) << 2
  const chj::TageEntry& t2 = bench.model_.tage_entry(1, 0, idx2);
  CHECK(t2.valid && t2.tag == tag2 && t2.ctx == ctx && t2.ctr == 3 && t2.u == 0,
        "T2 entry valid %d tag %#x ctr %u", t2.valid, t2.tag, t2.ctr);
  CHECK(bench.model_.bim_row(row).ctr[0] == 1, "bimodal 2 -> 1");
  CHECK(bench.model_.repair_check().checks() >= 2, "repairs checked against the replay");
}

// Allocate an indirect jump in ITTAGE T1, hit it, then train its confidence
void TestIttage() {
  std::printf("ITTAGE allocation and hit\n");
  Bench bench;
  bench.Reset();
  const uint64_t pc = 0x6003;  // jalr at slot 3 back to itself, path bits 3 ^ 3 = 0
  bench.Step(bench.Start(0, pc));
  bench.RunTo(kWalkEnd + 8);
  bench.Step(bench.Mispredict(0, 0, 3, chj::kBrJalr, true, pc));
  bench.Step(bench.Retire(0, 0, 3, chj::kBrJalr, true, pc, true));
  const uint64_t retire = bench.model_.cycle();
  bench.RunTo(retire + 5);

  // Path history 0: idx = p[7:0] ^ p[15:8] = 0x63, tag = p[16:8] = 0x60
  const chj::Context ctx = bench.model_.context(0);
  const chj::IttageCtrl& ctrl = bench.model_.ittage_ctrl(0, 0x63);
  CHECK(ctrl.valid && ctrl.tag == 0x60 && ctrl.ctx == ctx && ctrl.conf == 0 && !ctrl.u,
        "T1 allocated, tag %#x conf %u", ctrl.tag, ctrl.conf);
  CHECK(bench.model_.ittage_target(0, 0x63) == pc, "T1 target");
  CHECK(!bench.model_.ittage_ctrl(1, 0x63).valid, "only the shortest table allocates");
  const auto writes = bench.Events(EventKind::kTrainingWrite, retire);
  CHECK(writes.size() == 1 && writes[0].cycle == retire + 3, "two-cycle slot for ITTAGE");

  // Correct FSN 1, predicted before the writes, then find a block that hit T1
  const uint16_t second = bench.model_.head(0);
  CHECK(second == 1, "head %u", second);
  bench.Step(bench.Mispredict(0, 1, 3, chj::kBrJalr, true, pc));
  bench.Step(bench.Retire(0, 1, 3, chj::kBrJalr, true, pc, true));
  bench.RunTo(bench.model_.cycle() + 12);
  const uint16_t head = bench.model_.head(0);
  const chj::Ftq::Entry& entry = bench.model_.ftq_entry(0, head);
  CHECK(entry.meta.ittage.provider_valid && entry.meta.ittage.provider == 0 &&
            entry.meta.ittage.provider_conf == 0 && entry.ckpt.hist.phr == 0,
        "T1 provider in the metadata");
  CHECK(entry.taken && entry.end_type == chj::kBrJalr && entry.next_pc == pc, "loop prediction");

  // A correct retire raises conf and sets u in a one-cycle slot
  bench.Step(bench.Retire(0, head, 3, chj::kBrJalr, true, pc, true));
  const uint64_t correct = bench.model_.cycle();
  bench.RunTo(correct + 4);
  const chj::IttageCtrl& trained = bench.model_.ittage_ctrl(0, 0x63);
  CHECK(trained.valid && trained.conf == 1 && trained.u, "conf %u u %d", trained.conf, trained.u);
  const auto conf_writes = bench.Events(EventKind::kTrainingWrite, correct);
  CHECK(conf_writes.size() == 1 && conf_writes[0].cycle == correct + 2, "one-cycle slot");
}

// Target priority of s2 on hand-built stages, and the ITTAGE and TAGE hashes
void TestTargetPriority() {
  std::printf("s2 target priority and table hashes\n");
  const uint64_t pc = 0x12340;
  chj::Context ctx;
  chj::PredPipe::Stage stage;
  stage.pc = pc;
  stage.ctx = ctx;
  chj::Btb::Row row{};
  row[0].valid = true;
  row[0].tag = chj::BtbTag(pc);
  row[0].slot = 4;
  row[0].type = chj::kBrRet;
  row[0].target = 0x500;
  stage.btb = chj::Btb::Respond(row, pc, ctx);
  chj::Meta meta;
  chj::Ckpt ckpt;
  chj::RasPred ras;
  ras.valid = true;
  ras.pc = 0x777;
  chj::BlockPred pred = chj::PredPipe::FinalPrediction(stage, 0, ras, &meta, &ckpt);
  CHECK(pred.next_pc == 0x777 && pred.end_type == chj::kBrRet, "return from the return stack");
  ras.valid = false;
  pred = chj::PredPipe::FinalPrediction(stage, 0, ras, &meta, &ckpt);
  CHECK(pred.next_pc == 0x500, "return from the BTB without a stack entry");

  // An indirect call takes the ITTAGE provider, never the return stack
  row[0].type = chj::kBrIcall;
  stage.btb = chj::Btb::Respond(row, pc, ctx);
  stage.ittage.meta.provider_valid = true;
  stage.ittage.target = 0x999;
  ras.valid = true;
  pred = chj::PredPipe::FinalPrediction(stage, 0, ras, &meta, &ckpt);
  CHECK(pred.next_pc == 0x999, "indirect call from ITTAGE");
  stage.ittage.meta.provider_valid = false;
  pred = chj::PredPipe::FinalPrediction(stage, 0, ras, &meta, &ckpt);
  CHECK(pred.next_pc == 0x500, "indirect call from the BTB");
  CHECK(ckpt.window == 0x1234 && ckpt.cond_cnt == 0, "checkpoint window");

  // Path folds: G(9, 32) of all ones is 9 ^ 9 ^ 9 ^ 5 bits wide chunks
  CHECK(chj::Ittage::PathFold(~0ull, 9, 32) == (0x1FFu ^ 0x1Fu), "G(9, 32)");
  CHECK(chj::Ittage::PathFold(0x0102030405060708ull, 8, 64) == (1u ^ 2 ^ 3 ^ 4 ^ 5 ^ 6 ^ 7 ^ 8),
        "G(8, 64)");
  CHECK(chj::Ittage::Index(0xAB12CD, 0, 3, 1, chj::kModePart) == ((0xCD ^ 0x12) & 0x7F) + 0x80,
        "partitioned ITTAGE index takes the thread as top bit");
  chj::TageFold fold;
  fold.idx = 0x155;
  CHECK(chj::TageTagged::Index(0x403, fold, 1, chj::kModePart) == (((0x3 ^ 0x1 ^ 0x155) & 0x1FF) | 0x200),
        "partitioned TAGE index takes the thread as top bit");

  // The bit that a partitioned index gives up heads each tag, in every mode
  chj::TageFold high = fold;
  high.idx = 0x355;
  CHECK(chj::TageTagged::Tag(0x403, fold) == 0x403 && chj::TageTagged::Tag(0x403, high) == 0xC03,
        "TAGE tag bit 11 is index hash bit 9");
  CHECK(chj::TageTagged::Index(0x403, high, 1, chj::kModePart) == chj::TageTagged::Index(0x403, fold, 1, chj::kModePart),
        "partitioned TAGE indices that differ only in hash bit 9 meet");
  CHECK(chj::Ittage::Tag(0xAB12CD, 0, 3) == (0x200 | 0x112) && chj::Ittage::Tag(0xAB124D, 0, 3) == 0x112,
        "ITTAGE tag bit 9 is index hash bit 7");
  const uint64_t near = 0x12345670;
  const uint64_t far = near + (uint64_t{1} << 13);  // 16 KiB on, window bit 9 flipped
  CHECK(chj::BtbSet(near, 0, chj::kModePart) == chj::BtbSet(far, 0, chj::kModePart) &&
            chj::BtbTag(near) != chj::BtbTag(far) && (chj::BtbTag(near) ^ chj::BtbTag(far)) == 0x10000,
        "BTB tag bit 16 is window bit 9");
  CHECK(chj::BtbSet(near, 0, chj::kModeShared) != chj::BtbSet(far, 0, chj::kModeShared),
        "windows 16 KiB apart take different sets in shared mode");
}

// Call and return on back-to-back blocks, a repair with a call at k, and a start restore
void TestCallReturn() {
  std::printf("call and return, repair with a call, start restore\n");
  Bench bench;
  bench.Reset();
  const uint64_t caller = 0x1000;
  const uint64_t callee = 0x2000;
  const uint64_t btb_return_target = 0x3000;
  bench.Step(bench.Start(0, caller));
  bench.RunTo(kWalkEnd + 8);

  // Mispredict FSN 0 at a call in slot 5: the repair pushes 0x100 * 16 + 5 + 2 at c + 1
  bench.Step(bench.Mispredict(0, 0, 5, chj::kBrCall, true, callee));
  bench.Step();
  const chj::Context ctx = bench.model_.context(0);
  bench.Step();
  const chj::ReturnStack::Thread& ras = bench.model_.ras(0);
  CHECK(ras.ptr.top_valid && ras.ptr.top == 0 && ras.ptr.alloc == 1 && ras.ptr.depth == 1,
        "repaired pointers top %u alloc %u depth %u", ras.ptr.top, ras.ptr.alloc, ras.ptr.depth);
  CHECK(ras.queue[0].valid && ras.queue[0].addr == 0x1007 && ras.queue[0].ctx == ctx &&
            !ras.queue[0].link_valid,
        "pushed entry %#llx", static_cast<unsigned long long>(ras.queue[0].addr));
  CHECK(bench.model_.hist(0).state.ptr == 0, "no conditional bits from a call");

  // Retire the call: committed entry 0, cdepth 1, cvalid 1, bottom 1, top no longer live
  bench.Act(bench.Retire(0, 0, 5, chj::kBrCall, true, callee, true));
  bench.Step();
  CHECK(ras.stack[0].valid && ras.stack[0].addr == 0x1007 && ras.cdepth == 1 && ras.cvalid == 1 &&
            ras.bottom == 1 && !ras.ptr.top_valid,
        "committed call, bottom %u", ras.bottom);

  // Learn a return at slot 2 of the callee whose BTB target is elsewhere
  bench.RunTo(bench.model_.cycle() + 4);
  CHECK(bench.model_.tail(0) > 1, "callee block in flight");
  bench.Step(bench.Mispredict(0, 1, 2, chj::kBrRet, true, btb_return_target));
  bench.Act(bench.Retire(0, 1, 2, chj::kBrRet, true, btb_return_target, true));
  CHECK(ras.ptr.depth == 0 && ras.ptr.alloc == 1, "repair pop, depth %u", ras.ptr.depth);
  bench.Step();
  CHECK(ras.cdepth == 0 && ras.cvalid == 0, "committed return");
  bench.RunTo(bench.model_.cycle() + 8);

  // Start with blocks in flight: the pointers take the head block's checkpoint in c + 1 and the
  // histories are cleared
  const uint16_t head = bench.model_.head(0);
  CHECK(head != bench.model_.tail(0), "blocks in flight before the start");
  const chj::Ckpt restored = bench.model_.ftq_entry(0, head).ckpt;
  CHECK(restored.hist.phr != 0, "head checkpoint with a path history");
  bench.Step(bench.Start(0, caller));
  const uint64_t start = bench.model_.cycle();
  bench.Step();
  bench.Step();
  CHECK(bench.model_.hist(0).state == chj::HistCkpt{}, "history cleared by the start");
  CHECK(ras.ptr.alloc == restored.ras.alloc && ras.ptr.depth == restored.ras.depth, "pointers");

  // The caller pushes in s2 and the callee's return takes the pushed address
  bench.RunTo(start + 30);
  bool call_seen = false;
  bool return_seen = false;
  for (const auto& logged : bench.Events(EventKind::kBlockPredicted, start)) {
    const chj::BlockPred& pred = logged.event.pred;
    if (logged.event.pc == caller && pred.end_type == chj::kBrCall && pred.next_pc == callee) {
      call_seen = true;
    }
    if (call_seen && logged.event.pc == callee) {
      return_seen = pred.end_type == chj::kBrRet && pred.end_slot == 2 && pred.next_pc == 0x1007;
      break;
    }
  }
  CHECK(call_seen && return_seen, "return predicted from the call's push");
}

// A chain of calls stops at 31 live entries; the committed stack wraps past 32 frames
void TestReturnStackLimits() {
  std::printf("return stack overflow and underflow\n");
  Bench bench;
  bench.Reset();
  const uint64_t pc = 0x5000;  // call at slot 0 to itself
  bench.Step(bench.Start(0, pc));
  bench.RunTo(kWalkEnd + 8);
  bench.Step(bench.Mispredict(0, 0, 0, chj::kBrCall, true, pc));
  bench.Step(bench.Retire(0, 0, 0, chj::kBrCall, true, pc, true));
  bench.RunTo(bench.model_.cycle() + 4);
  bench.Step(bench.Mispredict(0, 1, 0, chj::kBrCall, true, pc));
  bench.Step(bench.Retire(0, 1, 0, chj::kBrCall, true, pc, true));
  bench.RunTo(bench.model_.cycle() + 120);
  const chj::ReturnStack::Thread& ras = bench.model_.ras(0);
  CHECK(ras.LiveCount() == 31, "live entries %d", ras.LiveCount());
  const int occupancy = bench.model_.tail(0) - bench.model_.head(0);
  CHECK(occupancy == 31 && occupancy < 64, "stopped by the return stack at %d blocks", occupancy);
  CHECK(bench.Events(EventKind::kBlockPredicted, bench.model_.cycle() - 40).empty(),
        "no prediction at the limit");

  // Retire the calls: every one advances the bottom and prediction resumes
  const uint16_t oldest = bench.model_.head(0);
  for (int i = 0; i < 4; ++i) {
    bench.Step(bench.Retire(0, static_cast<uint16_t>(oldest + i), 0, chj::kBrCall, true, pc, true));
  }
  bench.RunTo(bench.model_.cycle() + 10);
  CHECK(ras.cdepth == 6 && ras.cvalid == 6, "cdepth %u", ras.cdepth);
  CHECK(ras.LiveCount() == 31, "refilled to %d", ras.LiveCount());

  // Committed stack past 32 frames, by hand: 40 calls, then returns read (d - 1) mod 32
  chj::ReturnStack::Thread stack;
  chj::Context ctx;
  for (int i = 0; i < 40; ++i) {
    stack.stack[stack.cdepth % 32] = {true, static_cast<uint64_t>(0x100 + i), ctx};
    stack.cdepth = static_cast<uint8_t>(stack.cdepth + 1);
    if (stack.cvalid < 32) ++stack.cvalid;
  }
  stack.ptr.depth = 40;
  for (int d = 40; d >= 0; --d) {
    stack.ptr.depth = static_cast<uint8_t>(d & 63);
    const chj::RasPred pred = chj::ReturnStack::Predict(stack, ctx);
    if (d > 8) {
      CHECK(pred.valid && pred.pc == static_cast<uint64_t>(0x100 + d - 1), "frame %d", d);
    } else {
      CHECK(!pred.valid, "frame %d was overwritten or never pushed", d);
    }
  }

  // Underflow: a pop below depth 0 wraps the depth and predicts nothing
  chj::ReturnStack::Thread empty;
  chj::ReturnStack::Pop(empty);
  CHECK(empty.ptr.depth == 63 && !chj::ReturnStack::Predict(empty, ctx).valid, "underflow");
  chj::Context other = ctx;
  other.cid = 5;
  CHECK(!chj::ReturnStack::Predict(stack, other).valid, "another context never reads an entry");
}

// A mispredict below a pending replay slot with issue at f: f is not sent again
void TestReplayBelowMispredict() {
  std::printf("mispredict below a pending replay\n");
  Bench bench;
  bench.Reset();
  bench.Step(bench.Start(0, 0x4000));
  bench.RunTo(kWalkEnd + 14);
  CHECK(bench.model_.issue(0) > 4, "block 3 already sent, issue %u", bench.model_.issue(0));
  bench.Step(bench.Replay(0, 3, 9));
  const uint64_t replay = bench.model_.cycle();
  bench.Step(bench.Mispredict(0, 3, 4, chj::kBrCond, true, 0x9000));
  CHECK(bench.model_.issue(0) == 3 && bench.model_.ftq().thread(0).replay_valid, "pending (3, 9)");
  bench.Step();
  CHECK(bench.model_.issue(0) == 4 && bench.model_.tail(0) == 4 &&
            !bench.model_.ftq().thread(0).replay_valid,
        "replay cancelled, issue %u", bench.model_.issue(0));
  bench.RunTo(replay + 12);
  const Bench::Fetched* next = nullptr;
  for (const auto& fetched : bench.fetch_) {
    if (fetched.cycle <= replay) continue;
    CHECK(fetched.fetch.fsn != 3, "block 3 presented again in cycle %llu",
          static_cast<unsigned long long>(fetched.cycle));
    if (next == nullptr) next = &fetched;
  }
  CHECK(next != nullptr && next->fetch.fsn == 4 && next->fetch.pc == 0x9000 &&
            next->cycle == replay + 1 + 6,
        "next request is block 4 at the new PC");

  // A second replay at or after a pending one leaves it in force
  const uint64_t again = bench.model_.cycle();
  bench.RunTo(again + 4);
  const uint16_t f = static_cast<uint16_t>(bench.model_.issue(0) - 2);
  bench.Step(bench.Replay(0, f, 2));
  bench.Step(bench.Replay(0, f, 6));
  CHECK(bench.model_.ftq().thread(0).replay_slot == 2 && bench.Read(CounterAddr(0, chj::kCntRedirReplay)) == 3,
        "older pending replay kept, both counted");
}

// Shared mode with thread 0 (and thread 1 if asked) full of blocks of a learned loop, idle
constexpr std::array<uint64_t, 2> kLoopPc{0x7000, 0x9000};  // conditional at slot 6 to itself

void SetUpIdleLoops(Bench& bench, int threads) {
  bench.Reset();
  bench.RunTo(kWalkEnd + 1);
  bench.Apb(true, kAddrCtrl, 0x42D);
  while (bench.model_.mode() != chj::kModeShared) bench.Step();

  // Learn each loop branch, then let the thread fill its share
  for (uint8_t t = 0; t < threads; ++t) {
    bench.Step(bench.Start(t, kLoopPc[t]));
    bench.RunTo(bench.model_.cycle() + 8);
    bench.Step(bench.Mispredict(t, 0, 6, chj::kBrCond, true, kLoopPc[t]));
    bench.Step(bench.Retire(t, 0, 6, chj::kBrCond, true, kLoopPc[t], true));
    bench.RunTo(bench.model_.cycle() + 4);
    bench.Step(bench.Mispredict(t, 1, 6, chj::kBrCond, true, kLoopPc[t]));
    bench.Step(bench.Retire(t, 1, 6, chj::kBrCond, true, kLoopPc[t], true));
    bench.RunTo(bench.model_.cycle() + 40);
  }
  bench.RunTo(bench.model_.cycle() + 40);
  for (int t = 0; t < threads; ++t) {
    CHECK(bench.model_.head(t) == 2 && bench.model_.tail(t) == 34,
          "thread %d share full, tail %u", t, bench.model_.tail(t));
    CHECK(bench.model_.credits(t) == 0 && bench.model_.update_queue_size(t) == 0,
          "thread %d idle: credits %d", t, bench.model_.credits(t));

    // FSN 2 predicted taken from the untrained bimodal row without a provider
    const chj::Ftq::Entry& head = bench.model_.ftq_entry(t, 2);
    CHECK(head.meta.cond_valid[0] && head.meta.cond_slot[0] == 6 && head.meta.cond_dir[0] &&
              !head.meta.tage.slot[0].provider_valid,
          "thread %d FSN 2 predicted taken by the bimodal default", t);
  }
  CHECK(bench.model_.arbiter().last_pred_winner() == 1, "no contest yet");
}

// Record the owner of each cycle: -1 nobody, 0 or 1, 2 both
int StepOwner(Bench& bench, const PortsIn& in) {
  bench.Step(in);
  const bool owner0 = (bench.model_.arbiter().history(0) & 1) != 0;
  const bool owner1 = (bench.model_.arbiter().history(1) & 1) != 0;
  return owner0 && owner1 ? 2 : (owner0 ? 0 : (owner1 ? 1 : -1));
}

void CheckOwners(const std::vector<int>& owners, const std::vector<int>& expected,
                 const char* origin) {
  CHECK(owners == expected, "slot owners from %s, %zu cycles", origin, owners.size());
  for (size_t i = 0; i < owners.size() && i < expected.size(); ++i) {
    if (owners[i] != expected[i]) {
      std::printf("    cycle %s + %zu: owner %d, expected %d\n", origin, i, owners[i], expected[i]);
    }
  }
}

bool PredOk(const Bench& bench, int t) {
  const int occupancy = static_cast<uint16_t>(bench.model_.tail(t) - bench.model_.head(t));
  const int inflight = bench.model_.pipe().Inflight(t);
  return bench.model_.started(t) && !bench.model_.recovering(t) &&
         occupancy + inflight < chj::kFtqShareSmt &&
         bench.model_.ras(t).LiveCount() + inflight <= chj::kRasLiveLimit;
}

// Random retire traffic with the guarantee checked every cycle. A thread that wanted a slot for
// a whole window must hold 15 credits, also after a cycle in which both head updates needed
// two-cycle slots and each thread was close to its guarantee.
struct CreditStats {
  int below_floor = 0;
  std::array<int, 2> lowest{32, 32};
  int lowest_waived = 32;
  int mutual = 0;
  int held_cycles = 0;
  int held_charged = 0;
  int held_mismatch = 0;
  int contests16 = 0;
  int lost16 = 0;
};

CreditStats RunCreditTraffic(Bench& bench, bool loop1, int cycles, uint32_t seed) {
  CreditStats stats;
  std::array<int, 2> wanted{};
  std::array<int, 2> waived{};
  uint32_t random = seed;
  for (int i = 0; i < cycles; ++i) {
    PortsIn in = bench.idle_;

    // Retire loop blocks with random outcomes, thread 0's at random unless both loop, so that
    // they keep allocating, and thread 1's fall-through blocks every cycle
    for (int t = 0; t < 2; ++t) {
      const uint16_t head = bench.model_.head(t);
      random = random * 1103515245u + 12345u;
      const bool loop = t == 0 || loop1;
      if (head == bench.model_.tail(t) || (!loop1 && loop && ((random >> 20) & 1) != 0)) continue;
      chj::RetireIn& rec = in.retire[t];
      rec.valid = true;
      rec.tid = static_cast<uint8_t>(t);
      rec.fsn = head;
      rec.block_end = true;
      rec.slot = 15;
      if (loop) {
        rec.slot = 6;
        rec.type = chj::kBrCond;
        rec.taken = ((random >> 16) & 1) != 0;
        rec.target = rec.taken ? kLoopPc[t] : 0;
      }
    }

    // Work out the holds and wants of this cycle from the rule
    std::array<bool, 2> pred_ok{};
    std::array<bool, 2> queued{};
    std::array<bool, 2> close{};
    std::array<bool, 2> blocked{};
    std::array<bool, 2> held{};
    std::array<bool, 2> want{};
    std::array<int, 2> credits{};
    for (int t = 0; t < 2; ++t) {
      pred_ok[t] = PredOk(bench, t);
      queued[t] = bench.model_.update_queue_size(t) > 0;
      credits[t] = bench.model_.credits(t);
      close[t] = (pred_ok[t] || queued[t]) && credits[t] <= 16;
    }
    for (int t = 0; t < 2; ++t) blocked[t] = bench.model_.train().write_two(t) && close[1 - t];
    const int turn = bench.model_.arbiter().last_pred_winner() == 0 ? 1 : 0;
    for (int t = 0; t < 2; ++t) {
      held[t] = blocked[t] && (!blocked[1 - t] || t != turn);
      want[t] = !held[t] && (pred_ok[t] || queued[t]);
    }
    const bool second = bench.model_.arbiter().second_pending();
    if (blocked[0] && blocked[1] && !second) {
      ++stats.mutual;
      waived = {33, 33};
    }

    // Check the floor of each thread that wanted for a whole window
    for (int t = 0; t < 2; ++t) {
      wanted[t] = want[t] ? wanted[t] + 1 : 0;
      if (wanted[t] <= 32) continue;
      const int floor = chj::kCreditMin;
      if (credits[t] < floor) {
        ++stats.below_floor;
        std::printf("    thread %d at %d credits, floor %d\n", t, credits[t], floor);
      }
      if (credits[t] < stats.lowest[t]) stats.lowest[t] = credits[t];
      if (waived[t] > 0 && credits[t] < stats.lowest_waived) stats.lowest_waived = credits[t];
    }
    const bool at16 = want[1] && pred_ok[0] && !held[0] && credits[1] == 16;
    const bool stall0 = bench.model_.arbiter().stall_hint(0);
    const bool stall1 = bench.model_.arbiter().stall_hint(1);
    bench.Step(in);
    for (int t = 0; t < 2; ++t) {
      if (waived[t] > 0) --waived[t];
    }

    // A held thread neither predicts nor writes, outside the second cycle of its own slot
    for (int t = 0; t < 2; ++t) {
      if (bench.model_.arbiter().held(t) != held[t]) ++stats.held_mismatch;
      if (!held[t] || second) continue;
      ++stats.held_cycles;
      if ((bench.model_.arbiter().history(t) & 1) != 0) ++stats.held_charged;
    }

    // Thread 1 at 16 is not urgent, so the registered stall hint gives the slot to thread 0
    if (at16 && stall1 && !stall0) {
      ++stats.contests16;
      if ((bench.model_.arbiter().history(0) & 1) == 0) ++stats.lost16;
    }
  }
  return stats;
}

// Thread 0's allocating update is held, with its predictions, while thread 1 is at 16 credits
void TestTwoCycleHold() {
  std::printf("two-cycle write slot held near the other thread's guarantee\n");
  Bench bench;
  SetUpIdleLoops(bench, 1);

  // Start thread 1 in s: it predicts alone in s + 2 to s + 17, so 16 credits in r + 1
  bench.Step(bench.Start(1, 0x20000));
  const uint64_t s = bench.model_.cycle();
  const uint64_t r = s + 17;
  bench.Step();
  std::vector<int> owners;
  while (bench.model_.cycle() < r - 1) owners.push_back(StepOwner(bench, bench.idle_));

  // Retire FSN 2 not taken and FSN 3 taken in r, so that an allocating update and a bimodal
  // update are queued from r + 2 and thread 0 has a free entry left, and stall thread 0 from
  // r + 1 so that only urgency gives it a contested slot
  PortsIn retire = bench.Retire(0, 2, 6, chj::kBrCond, false, 0, true);
  retire.retire[1] = bench.Retire(0, 3, 6, chj::kBrCond, true, kLoopPc[0], true).retire[0];
  owners.push_back(StepOwner(bench, retire));
  owners.push_back(StepOwner(bench, bench.idle_));
  bench.idle_.icache_stall[0] = true;
  std::vector<std::array<int, 2>> credits_at;
  bool pred_ok_held = false;
  bool held_flags = true;
  for (uint64_t c = r + 1; c <= r + 7; ++c) {
    credits_at.push_back({bench.model_.credits(0), bench.model_.credits(1)});
    if (c == r + 2) pred_ok_held = PredOk(bench, 0);
    owners.push_back(StepOwner(bench, bench.idle_));
    held_flags = held_flags && bench.model_.arbiter().held(0) == (c == r + 2);
  }

  // Expected owners of s + 1 to r + 7, worked by hand:
  //   s + 1        nobody (thread 1 recovering, thread 0 full)
  //   s + 2 to r   thread 1 alone
  //   r + 1        thread 0 predicts into a freed entry: urgent at 0 against 16, despite its stall
  //   r + 2        thread 0's write held (thread 1 at 16), so it does not predict into its
  //                second free entry either, and thread 1 wins alone
  //   r + 3        thread 1 at 17: thread 0 urgent at 1 wins the first cycle of its slot
  //   r + 4        second cycle of the slot, writes done
  //   r + 5        thread 0 urgent at 3 wins the one-cycle write of FSN 3
  //   r + 6        thread 0 urgent at 4 predicts into its free entry
  //   r + 7        thread 1 alone, thread 0 full again
  std::vector<int> expected{-1};
  for (uint64_t c = s + 2; c <= r; ++c) expected.push_back(1);
  for (int owner : {0, 1, 0, 0, 0, 0, 1}) expected.push_back(owner);
  CheckOwners(owners, expected, "s + 1");
  const std::vector<std::array<int, 2>> credits_expected{{0, 16}, {1, 16}, {1, 17}, {2, 17},
                                                         {3, 17}, {4, 17}, {5, 17}};
  for (size_t i = 0; i < credits_at.size() && i < credits_expected.size(); ++i) {
    CHECK(credits_at[i] == credits_expected[i], "credits in r + %zu: %d and %d", i + 1,
          credits_at[i][0], credits_at[i][1]);
  }
  CHECK(pred_ok_held, "thread 0 had room in r + 2");
  CHECK(held_flags, "thread 0 held in r + 2 only");
  const auto writes = bench.Events(EventKind::kTrainingWrite, r);
  CHECK(writes.size() == 2 && writes[0].cycle == r + 4 && writes[0].event.tid == 0 &&
            writes[1].cycle == r + 5 && writes[1].event.tid == 0,
        "writes of thread 0 in r + 4 and r + 5, %zu writes", writes.size());
  const auto blocks = bench.Events(EventKind::kBlockPredicted, r + 3);
  CHECK(!blocks.empty() && blocks[0].cycle == r + 3 && blocks[0].event.tid == 0 &&
            blocks[0].event.fsn == 34,
        "thread 0's block of r + 1 written in r + 3");

  // Let thread 0 keep allocating while a stalled thread 1 wants every cycle: thread 1 is pushed
  // to 15 of 32 and never below, because thread 1 never needs a two-cycle slot
  bench.idle_.icache_stall[0] = false;
  bench.idle_.icache_stall[1] = true;
  const CreditStats stats = RunCreditTraffic(bench, false, 400, 12345);
  const uint32_t stolen = bench.model_.counter(0, chj::kCntWriteStolen);
  CHECK(stats.mutual == 0 && stats.below_floor == 0, "below the floor in %d cycles",
        stats.below_floor);
  CHECK(stats.lowest[1] == 15, "thread 1 held at 15, lowest %d", stats.lowest[1]);
  CHECK(stats.contests16 > 10 && stats.lost16 == 0, "thread 1 at 16 won %d of %d slots",
        stats.lost16, stats.contests16);
  CHECK(stats.held_cycles > 0 && stats.held_charged == 0 && stats.held_mismatch == 0,
        "held thread charged in %d of %d cycles, %d hold mismatches", stats.held_charged,
        stats.held_cycles, stats.held_mismatch);
  CHECK(stolen > 20, "thread 0 write cycles %u", stolen);
}

// Both head updates need two-cycle slots and each thread holds the other: only the thread whose
// turn it is goes
void TestMutualTwoCycleHold() {
  std::printf("two-cycle write slots of both threads close to their guarantees\n");
  Bench bench;
  SetUpIdleLoops(bench, 2);

  // Retire FSN 2 of both threads not taken in q, so that both queue an allocating update from
  // q + 2, and stall thread 1 from q + 1 (seen by the arbiter from q + 2)
  PortsIn retire = bench.Retire(0, 2, 6, chj::kBrCond, false, 0, true);
  retire.retire[1] = bench.Retire(1, 2, 6, chj::kBrCond, false, 0, true).retire[0];
  bench.Step(retire);
  const uint64_t q = bench.model_.cycle();
  std::vector<int> owners{StepOwner(bench, bench.idle_)};
  bench.idle_.icache_stall[1] = true;
  bool mutual_seen = false;
  bool held_flags = true;
  for (uint64_t c = q + 1; c <= q + 7; ++c) {
    if (c == q + 2) {
      mutual_seen = bench.model_.train().write_two(0) && bench.model_.train().write_two(1) &&
                    bench.model_.credits(0) == 1 && bench.model_.credits(1) == 0;
    }
    owners.push_back(StepOwner(bench, bench.idle_));
    const bool held0 = c >= q + 2 && c <= q + 4;
    if (bench.model_.arbiter().held(0) != held0 || bench.model_.arbiter().held(1)) {
      std::printf("    cycle q + %d: held %d and %d\n", static_cast<int>(c - q), bench.model_.arbiter().held(0),
                  bench.model_.arbiter().held(1));
      held_flags = false;
    }
  }

  // Expected owners of q to q + 7, worked by hand:
  //   q            nobody, both full
  //   q + 1        both urgent at 0, no stall seen yet: thread 0 wins the first contest and
  //                fills its share
  //   q + 2        both head updates allocate and both threads are at 16 or less, so each holds
  //                the other. Thread 1 did not win the last contest and is released alone; it
  //                starts its two-cycle slot uncontested
  //   q + 3        second cycle of thread 1's slot, whose entry still holds thread 0
  //   q + 4        thread 1 has a free entry and 2 credits, so thread 0 stays held, and thread 1
  //                predicts alone
  //   q + 5        thread 1 full with an empty queue is not close, thread 0's slot starts alone
  //   q + 6        second cycle of thread 0's slot
  //   q + 7        nobody, both full
  CheckOwners(owners, {-1, 0, 1, 1, 1, 0, 0, -1}, "q");
  CHECK(mutual_seen, "both heads allocate in q + 2 at credits 1 and 0");
  CHECK(held_flags, "thread 0 held in q + 2 to q + 4 only, thread 1 never");
  const auto writes = bench.Events(EventKind::kTrainingWrite, q);
  CHECK(writes.size() == 2 && writes[0].cycle == q + 3 && writes[0].event.tid == 1 &&
            writes[1].cycle == q + 6 && writes[1].event.tid == 0,
        "writes of thread 1 in q + 3 and thread 0 in q + 6, %zu writes", writes.size());

  // Retire both loops every cycle with random outcomes, so that both keep allocating and want
  // every cycle: no thread that wants for a whole window falls below 15
  bench.idle_.icache_stall[1] = false;
  const CreditStats stats = RunCreditTraffic(bench, true, 600, 777);
  std::printf("  mutual cycles %d, lowest credits %d and %d, lowest within a window after a mutual hold %d\n",
              stats.mutual, stats.lowest[0], stats.lowest[1], stats.lowest_waived);
  CHECK(stats.mutual > 0, "both threads held each other in %d cycles", stats.mutual);
  CHECK(stats.below_floor == 0, "below the floor in %d cycles", stats.below_floor);
  CHECK(stats.held_cycles > 0 && stats.held_charged == 0 && stats.held_mismatch == 0,
        "held thread charged in %d of %d cycles, %d hold mismatches", stats.held_charged,
        stats.held_cycles, stats.held_mismatch);
  CHECK(bench.model_.counter(0, chj::kCntWriteStolen) > 20 &&
            bench.model_.counter(1, chj::kCntWriteStolen) > 20,
        "write cycles %u and %u", bench.model_.counter(0, chj::kCntWriteStolen),
        bench.model_.counter(1, chj::kCntWriteStolen));
}

// A replay in c + 1 with another ASID keeps the context and the map, so the repair push keeps
// the mispredict's context
void TestRepairPushContext() {
  std::printf("context of a repair push\n");
  Bench bench;
  bench.Reset();
  bench.Step(bench.Start(0, 0x1000));
  bench.RunTo(kWalkEnd + 8);

  // Mispredict at a call in slot 5 with ASID 3 (context ID 1), replay in c + 1 with ASID 9
  PortsIn mispredict = bench.Mispredict(0, 0, 5, chj::kBrCall, true, 0x2000);
  mispredict.ex_redirect.asid = 3;
  bench.Step(mispredict);
  PortsIn replay = bench.Replay(0, 0, 3);
  replay.ex_redirect.asid = 9;
  bench.Step(replay);
  CHECK(bench.model_.context(0).cid == 1, "context ID 1 after the mispredict");
  bench.Step();
  const chj::ReturnStack::Thread& ras = bench.model_.ras(0);
  CHECK(bench.model_.context(0).cid == 1 && !bench.model_.iso().state().cid_valid[0][2],
        "context ID 1 and no map entry for the replay's ASID");
  CHECK(ras.ptr.top_valid && ras.ptr.top == 0 && ras.queue[0].valid &&
            ras.queue[0].addr == 0x1007 && ras.queue[0].ctx.tid == 0 &&
            ras.queue[0].ctx.priv == chj::kPrivUser && ras.queue[0].ctx.cid == 1,
        "pushed entry context ID %u", ras.queue[0].ctx.cid);
}

// Jal loop at 0x2000 whose jal at slot 5 adds path bits 01 on every block; the queue fills
void SetUpPathLoop(Bench& bench) {
  bench.Reset();
  bench.Step(bench.Start(0, 0x2000));
  bench.RunTo(kWalkEnd + 8);
  bench.Step(bench.Mispredict(0, 0, 5, chj::kBrJal, true, 0x2000));
  bench.Step(bench.Retire(0, 0, 5, chj::kBrJal, true, 0x2000, true));
  bench.RunTo(bench.model_.cycle() + 4);
  bench.Step(bench.Mispredict(0, 1, 5, chj::kBrJal, true, 0x2000));
  bench.Step(bench.Retire(0, 1, 5, chj::kBrJal, true, 0x2000, true));
  bench.RunTo(bench.model_.cycle() + 80);
  CHECK(bench.model_.head(0) == 2 && bench.model_.tail(0) == 66, "loop fills the queue");
  CHECK((bench.model_.hist(0).state.phr & 0xFFFF) == 0x5555, "path history %#llx",
        static_cast<unsigned long long>(bench.model_.hist(0).state.phr));
}

bool HistoryCleared(const chj::History::Thread& hist) {
  if (hist.state != chj::HistCkpt{}) return false;
  for (bool bit : hist.buffer) {
    if (bit) return false;
  }
  return true;
}

// Present a redirect, let it act in c and check the state at the end of c + 1
void Repair(Bench& bench, const PortsIn& in) {
  bench.Act(in);
  bench.Step();
}

// Context changes clear the histories, and so does a mispredict at a block in flight at a clear
void TestHistoryClears() {
  std::printf("history clears on context changes\n");
  Bench bench;
  SetUpPathLoop(bench);
  const chj::History::Thread& hist = bench.model_.hist(0);
  const chj::ReturnStack::Thread& ras = bench.model_.ras(0);
  const auto clears = [&bench]() { return bench.model_.repair_check().clears(); };

  // Mispredict in the same context: restore and apply, no clear
  uint64_t before = clears();
  chj::Ckpt ckpt = bench.model_.ftq_entry(0, 40).ckpt;
  Repair(bench, bench.Mispredict(0, 40, 5, chj::kBrJal, true, 0x2000));
  CHECK(hist.state.phr == ((ckpt.hist.phr << 2) | 1) && clears() == before,
        "same-context mispredict restores, path %#llx", static_cast<unsigned long long>(hist.state.phr));

  // Execute mispredict at a call with another ASID: clear, return stack repaired with the push
  bench.RunTo(bench.model_.cycle() + 80);
  before = clears();
  ckpt = bench.model_.ftq_entry(0, 30).ckpt;
  PortsIn change = bench.Mispredict(0, 30, 5, chj::kBrCall, true, 0x3000);
  change.ex_redirect.asid = 5;
  Repair(bench, change);
  const chj::Context other = bench.model_.context(0);
  CHECK(other.cid == 1, "ASID 5 takes context ID 1");
  CHECK(HistoryCleared(hist) && clears() == before + 1, "context-change mispredict clears");
  CHECK(ras.ptr.alloc == ((ckpt.ras.alloc + 1) & 63) && ras.ptr.top_valid &&
            ras.queue[ckpt.ras.alloc % chj::kRasDepth].addr == 0x2007 &&
            ras.queue[ckpt.ras.alloc % chj::kRasDepth].ctx == other,
        "return stack takes the checkpoint and the call, alloc %u", ras.ptr.alloc);

  // Privilege alone is a context change
  bench.RunTo(bench.model_.cycle() + 6);
  before = clears();
  const uint16_t head = bench.model_.head(0);
  change = bench.Mispredict(0, head, 5, chj::kBrJal, true, 0x2000);
  change.ex_redirect.asid = 5;
  change.ex_redirect.priv = 1;
  Repair(bench, change);
  CHECK(HistoryCleared(hist) && clears() == before + 1, "privilege change clears");

  // Back to ASID 0 and the loop, which fills the queue again
  change.ex_redirect.asid = 0;
  change.ex_redirect.priv = 0;
  change.ex_redirect.fsn = bench.model_.head(0);
  Repair(bench, change);
  bench.RunTo(bench.model_.cycle() + 100);
  CHECK(bench.model_.tail(0) - bench.model_.head(0) == 64, "queue full again");

  // Younger execute mispredict into ASID 5: the blocks in flight take the clear mark in c + 1
  const uint16_t oldest = bench.model_.head(0);
  change = bench.Mispredict(0, static_cast<uint16_t>(oldest + 40), 5, chj::kBrJal, true, 0x5000);
  change.ex_redirect.asid = 5;
  bench.Act(change);
  CHECK(!bench.model_.ftq_entry(0, static_cast<uint16_t>(oldest + 20)).clear_mark, "no mark in c");
  bench.Step();
  CHECK(bench.model_.ftq_entry(0, oldest).clear_mark &&
            bench.model_.ftq_entry(0, static_cast<uint16_t>(oldest + 40)).clear_mark,
        "blocks in flight marked at the end of c + 1");

  // A predecode mispredict at an older, marked block clears
  bench.RunTo(bench.model_.cycle() + 6);
  const uint16_t young_after = static_cast<uint16_t>(bench.model_.tail(0) - 1);
  CHECK(young_after != static_cast<uint16_t>(oldest + 40) && !bench.model_.ftq_entry(0, young_after).clear_mark,
        "a block written after the clear has no mark");
  before = clears();
  ckpt = bench.model_.ftq_entry(0, static_cast<uint16_t>(oldest + 20)).ckpt;
  PortsIn predecode = bench.idle_;
  predecode.pd_redirect = bench.Mispredict(0, static_cast<uint16_t>(oldest + 20), 5, chj::kBrJal, true,
                                           0x2000).ex_redirect;
  Repair(bench, predecode);
  CHECK(bench.model_.context(0) == other, "predecode redirect keeps the context");
  CHECK(HistoryCleared(hist) && clears() == before + 1, "predecode mispredict at a marked block clears");
  CHECK(ras.ptr.alloc == ckpt.ras.alloc && ras.ptr.depth == ckpt.ras.depth, "return stack restored");

  // Execute mispredict at a marked block with the thread's own context also clears
  bench.RunTo(bench.model_.cycle() + 6);
  before = clears();
  change = bench.Mispredict(0, static_cast<uint16_t>(oldest + 10), 5, chj::kBrJal, true, 0x2000);
  change.ex_redirect.asid = 5;
  Repair(bench, change);
  CHECK(HistoryCleared(hist) && clears() == before + 1, "execute mispredict at a marked block clears");

  // Back to ASID 0 at an older block, then a mispredict at a marked block of ASID 0 itself:
  // the contexts are equal, and the mark alone clears
  bench.RunTo(bench.model_.cycle() + 6);
  change = bench.Mispredict(0, static_cast<uint16_t>(oldest + 5), 5, chj::kBrJal, true, 0x2000);
  Repair(bench, change);
  CHECK(bench.model_.context(0).cid == 0, "back in context ID 0");
  bench.RunTo(bench.model_.cycle() + 6);
  const chj::Ftq::Entry& marked = bench.model_.ftq_entry(0, static_cast<uint16_t>(oldest + 2));
  CHECK(marked.clear_mark && marked.meta.ctx == bench.model_.context(0), "marked block of the thread's context");
  before = clears();
  predecode.pd_redirect.fsn = static_cast<uint16_t>(oldest + 2);
  Repair(bench, predecode);
  CHECK(HistoryCleared(hist) && clears() == before + 1, "mispredict at a marked block of the same context clears");

  // A block predicted after the last clear mispredicts by restoring its checkpoint
  bench.RunTo(bench.model_.cycle() + 12);
  const uint16_t young = static_cast<uint16_t>(bench.model_.tail(0) - 1);
  CHECK(!bench.model_.ftq_entry(0, young).clear_mark, "block predicted after the clear");
  ckpt = bench.model_.ftq_entry(0, young).ckpt;
  before = clears();
  predecode.pd_redirect.fsn = young;
  predecode.pd_redirect.slot = bench.model_.ftq_entry(0, young).end_slot;
  Repair(bench, predecode);
  CHECK(hist.state.phr == ((ckpt.hist.phr << 2) | ((predecode.pd_redirect.slot ^ 0x2000) & 3)) &&
            clears() == before,
        "mispredict at an unmarked block restores, path %#llx", static_cast<unsigned long long>(hist.state.phr));

  // A mispredict accepted in the cycle of a clear finds the blocks in flight marked already
  bench.RunTo(bench.model_.cycle() + 12);
  const uint16_t unmarked = static_cast<uint16_t>(bench.model_.tail(0) - 6);
  CHECK(!bench.model_.ftq_entry(0, unmarked).clear_mark, "block without a mark");
  change = bench.Mispredict(0, static_cast<uint16_t>(unmarked + 3), 5, chj::kBrJal, true, 0x2000);
  change.ex_redirect.asid = 9;
  bench.Step(change);
  before = clears();
  predecode.pd_redirect.fsn = unmarked;
  predecode.pd_redirect.slot = bench.model_.ftq_entry(0, unmarked).end_slot;
  bench.Step(predecode);
  bench.Step();
  bench.Step();
  CHECK(HistoryCleared(hist) && clears() == before + 2, "a mispredict in the clear cycle clears, %llu clears",
        static_cast<unsigned long long>(clears() - before));

  // A replay with another ASID keeps the context and the histories
  bench.RunTo(bench.model_.cycle() + 12);
  before = clears();
  const chj::Context context = bench.model_.context(0);
  const uint16_t replay_fsn = bench.model_.head(0);
  PortsIn replay = bench.Replay(0, replay_fsn, bench.model_.ftq_entry(0, replay_fsn).start_slot);
  replay.ex_redirect.asid = 7;
  replay.ex_redirect.priv = 1;
  Repair(bench, replay);
  CHECK(clears() == before && bench.model_.context(0) == context, "replay with other fields keeps the histories");
}

// An ASID that misses the map and reuses the current context ID is a context change
void TestHistoryClearReuse() {
  std::printf("history clear at a reuse of the current context ID\n");
  Bench bench;
  SetUpPathLoop(bench);
  const auto mispredict = [&bench](uint16_t asid) {
    PortsIn in = bench.Mispredict(0, bench.model_.head(0), 5, chj::kBrJal, true, 0x2000);
    in.ex_redirect.asid = asid;
    Repair(bench, in);
  };

  // Fill the map with ASIDs 1 to 7, then return to ASID 0 in context ID 0
  for (uint16_t asid = 1; asid < 8; ++asid) mispredict(asid);
  mispredict(0);
  bench.RunTo(bench.model_.cycle() + 20);
  const chj::Context before = bench.model_.context(0);
  CHECK(before.cid == 0 && bench.model_.hist(0).state.phr != 0, "context ID 0 with a path history");

  // ASID 8 misses the full map and takes context ID 0 again
  const uint64_t clears = bench.model_.repair_check().clears();
  mispredict(8);
  CHECK(bench.model_.context(0) == before, "reused context ID %u", bench.model_.context(0).cid);
  CHECK(HistoryCleared(bench.model_.hist(0)) && bench.model_.repair_check().clears() == clears + 1,
        "the reuse clears the histories");
}

// A start after more than 512 history bits leaves every buffer bit at 0
void TestHistoryClearWrapped() {
  std::printf("history clear with a wrapped buffer\n");
  Bench bench;
  bench.Reset();
  bench.Step(bench.Start(0, 0x4000));
  bench.RunTo(kWalkEnd + 8);
  bench.Step(bench.Mispredict(0, 0, 3, chj::kBrCond, true, 0x4000));
  bench.Step(bench.Retire(0, 0, 3, chj::kBrCond, true, 0x4000, true));

  // Retire each block as a taken conditional at slot 3 until the buffer has wrapped
  uint64_t pushes = 0;
  const uint64_t from = bench.model_.cycle();
  while (bench.model_.cycle() < from + 3000 && pushes < 700) {
    const uint16_t head = bench.model_.head(0);
    if (head != bench.model_.tail(0) && bench.model_.ftq_entry(0, head).end_slot == 3) {
      bench.Step(bench.Retire(0, head, 3, chj::kBrCond, true, 0x4000, true));
    } else if (head != bench.model_.tail(0)) {
      bench.Step(bench.Mispredict(0, head, 3, chj::kBrCond, true, 0x4000));
      bench.Step(bench.Retire(0, head, 3, chj::kBrCond, true, 0x4000, true));
    } else {
      bench.Step();
    }
    for (const auto& logged : bench.Events(EventKind::kBlockPredicted, bench.model_.cycle() - 1)) {
      pushes += logged.event.pred.hist_cnt;
    }
  }
  int ones = 0;
  for (bool bit : bench.model_.hist(0).buffer) ones += bit ? 1 : 0;
  CHECK(pushes >= 600 && ones >= 500, "pushes %llu, ones %d", static_cast<unsigned long long>(pushes), ones);
  bench.Step(bench.Start(0, 0x4000, 3));
  bench.Step();
  bench.Step();
  CHECK(HistoryCleared(bench.model_.hist(0)), "start clears the wrapped buffer");
}

// One wait state: outputs from flops in a + 1, the next access cycle starts a new access
void TestApbWaitState() {
  std::printf("APB wait state\n");
  Bench bench;
  bench.Reset();
  PortsIn in = bench.idle_;
  in.psel = true;
  in.penable = true;
  in.paddr = 0x000;
  const PortsOut first = bench.Step(in);
  CHECK(!first.pready && first.prdata == 0, "first access cycle in cycle 0 waits");
  in.paddr = 0x020;  // ignored in the completing cycle
  const PortsOut done = bench.Step(in);
  CHECK(done.pready && done.prdata == chj::kBpuId && !done.pslverr, "ID in the completing cycle");
  const PortsOut next_first = bench.Step(in);
  CHECK(!next_first.pready, "access cycle after a + 1 starts a new access");
  const PortsOut error = bench.Step(in);
  CHECK(error.pready && error.pslverr && error.prdata == 0, "unmapped offset");
  in.psel = false;
  in.penable = false;
  const PortsOut idle = bench.Step(in);
  CHECK(!idle.pready && !idle.pslverr && idle.prdata == 0, "idle cycle");

  // A CTRL write in first access cycle a sets quiesce from a + 1
  bench.RunTo(kWalkEnd + 4);
  const uint64_t a = bench.model_.cycle() + 1;
  bench.Apb(true, kAddrCtrl, 0x42D);
  const auto walks = bench.Events(EventKind::kWalkStarted);
  CHECK(walks.size() == 1 && walks[0].cycle == a + 1, "mode-change walk starts in a + 1");
}

}  // namespace

// Write an APB register and return the first access cycle
uint64_t WriteAt(Bench& bench, uint16_t addr, uint32_t data, bool* error) {
  const uint64_t first = bench.model_.cycle() + 1;
  *error = bench.Apb(true, addr, data).pslverr;
  return first;
}

// Cycles of the logged events of one kind and thread in a range
std::vector<uint64_t> EventCycles(const Bench& bench, EventKind kind, int tid, uint64_t from,
                                  uint64_t to) {
  std::vector<uint64_t> cycles;
  for (const LoggedEvent& logged : bench.Events(kind, from)) {
    if (logged.cycle <= to && (tid < 0 || logged.event.tid == tid)) cycles.push_back(logged.cycle);
  }
  return cycles;
}

// Learn the jal at slot 4 of 0x2000 in thread 0, let the L0 loop fill the queue
void SetUpJalLoop(Bench& bench) {
  bench.Reset();
  bench.Step(bench.Start(0, 0x2000));
  bench.RunTo(kWalkEnd + 8);
  bench.Step(bench.Mispredict(0, 0, 4, chj::kBrJal, true, 0x2000));
  bench.Step(bench.Retire(0, 0, 4, chj::kBrJal, true, 0x2000, true));
  bench.RunTo(bench.model_.cycle() + 4);
  bench.Step(bench.Mispredict(0, 1, 4, chj::kBrJal, true, 0x2000));
  bench.Step(bench.Retire(0, 1, 4, chj::kBrJal, true, 0x2000, true));
  bench.RunTo(bench.model_.cycle() + 80);
  CHECK(bench.model_.head(0) == 2 && bench.model_.tail(0) == 66, "loop fills the queue");
  CHECK(bench.model_.l0_entry(0).valid && bench.model_.l0_entry(0).ctx.cid == 0, "L0 entry 0");
  CHECK(bench.model_.btb_entry(0x200, 0).valid, "BTB entry of the jal in set 0x200");
}

// FLUSH kind 1 in the reset walk: quiesce, drain after the reset walk, clean walk, same mode
void TestFlushAll() {
  std::printf("flush kind 1 during the reset walk\n");
  Bench bench;
  bench.Reset();
  bench.RunTo(100);
  bool error = true;
  const uint64_t a = WriteAt(bench, kAddrFlush, 0x1, &error);
  CHECK(!error && a == 101, "kind 1 accepted in the reset walk");
  CHECK(bench.model_.quiesce() && bench.model_.flush_busy() && !bench.model_.mode_pending(),
        "quiesce and flush_busy from a+1");
  CHECK(bench.Read(kAddrStatus) == (0x08 | 0x04 | 0x40), "status walk, quiesce, flush_busy");

  // Refuse flushes and mode changes while quiesced, keep a CTRL write that keeps the mode
  CHECK(bench.Apb(true, kAddrFlush, 0x1).pslverr, "kind 1 while quiesced");
  CHECK(bench.Apb(true, kAddrCtrl, 0x42E).pslverr, "mode change while quiesced");
  CHECK(!bench.Apb(true, kAddrCtrl, 0x52C).pslverr, "CTRL write keeping the mode");
  CHECK(bench.Read(kAddrCtrl) == 0x52C, "wait_limit written");
  bench.Step(bench.Start(0, 0x4000));

  // The drain check passes in 2048, the walk runs in 2049 to 4096
  const uint64_t q = kWalkEnd;
  bench.RunTo(q + 2048);
  const auto walks = bench.Events(EventKind::kWalkStarted);
  CHECK(walks.size() == 1 && walks[0].cycle == q, "clean walk start in %llu",
        walks.empty() ? 0ull : static_cast<unsigned long long>(walks[0].cycle));
  CHECK(bench.model_.epoch(0) == 1 && bench.model_.epoch(1) == 1, "epochs of the flush walk");
  CHECK(bench.model_.walk_busy() && bench.model_.flush_busy(), "last walk cycle");
  bench.Step();
  CHECK(!bench.model_.quiesce() && !bench.model_.flush_busy() && bench.model_.mode() == 0,
        "flush done, mode kept");
  CHECK((bench.Read(kAddrCtrl) & 3) == 0, "CTRL mode_req kept");
  bench.RunTo(q + 2060);
  const auto blocks = bench.Events(EventKind::kBlockPredicted);
  CHECK(!blocks.empty() && blocks[0].cycle == q + 2049 + 2, "first block after the flush");
  CHECK(!bench.fetch_.empty() && bench.fetch_[0].cycle == q + 2049 + 4, "first fetch");
}

// FLUSH kind 2 of thread 0 in single-thread mode, with hand-worked walk cycles
void TestFlushThread() {
  std::printf("flush kind 2 in single-thread mode\n");
  Bench bench;
  SetUpJalLoop(bench);
  const uint8_t epoch = bench.model_.epoch(0);
  bool error = true;
  const uint64_t a = WriteAt(bench, kAddrFlush, 0x2, &error);
  CHECK(!error, "kind 2 accepted");
  const uint64_t w = a + 3;
  const uint64_t z = w + 2 * 2048 - 1;
  CHECK(bench.model_.cycle() == a + 2 && bench.model_.thread_walk(0) && bench.model_.flush_busy(),
        "thread_walk and flush_busy from a+1");
  CHECK(bench.model_.epoch(0) == epoch, "old epoch in a+2");
  bench.RunTo(a + 3);
  CHECK(bench.model_.epoch(0) == epoch + 1, "new epoch from a+3");
  CHECK(bench.model_.update_queue_size(0) == 0, "update queue cleared");
  CHECK(bench.model_.l0_entry(0).valid, "L0 entry kept to the end of w");
  bench.Step();
  CHECK(!bench.model_.l0_entry(0).valid, "L0 entry cleared at the end of w");

  // Retire during the walk: records train nothing, a retired call writes an invalid entry
  const uint8_t cdepth = bench.model_.ras(0).cdepth;
  bench.Step(bench.Retire(0, 2, 4, chj::kBrCall, true, 0x2000, true));
  for (uint16_t fsn = 3; fsn <= 40; ++fsn) bench.Step(bench.Retire(0, fsn, 4, chj::kBrJal, true, 0x2000, true));
  bench.Step();
  bench.Step();
  const chj::ReturnStack::Thread& ras = bench.model_.ras(0);
  CHECK(ras.cdepth == ((cdepth + 1) & 63) && !ras.stack[cdepth % 32].valid,
        "committed entry of a held call written invalid");
  CHECK(bench.Events(EventKind::kTrainingWrite, a).empty(), "no training write in the walk");
  CHECK(EventCycles(bench, EventKind::kTrainingDropped, 0, a, w + 200).size() == 39,
        "every held record dropped");

  // Step 0x200 reads in w + 1024 and writes in w + 1025
  bench.RunTo(w + 1025);
  CHECK(bench.model_.btb_entry(0x200, 0).valid, "BTB entry before its step writes");
  bench.Step();
  CHECK(!bench.model_.btb_entry(0x200, 0).valid, "BTB entry removed by step 0x200");
  const auto reads = EventCycles(bench, EventKind::kSelectiveWalkRead, 0, a, w + 7);
  const auto writes = EventCycles(bench, EventKind::kSelectiveWalkWrite, 0, a, w + 7);
  CHECK(reads.size() == 4 && reads[0] == w && reads[3] == w + 6, "reads in w + 2j");
  CHECK(writes.size() == 4 && writes[0] == w + 1 && writes[3] == w + 7, "writes in w + 2j + 1");

  // The walk ends in z, the thread predicts from z + 1 without the removed entries
  bench.RunTo(z);
  CHECK(bench.model_.thread_walk(0) && bench.model_.flush_busy(), "walk running in z");
  bench.Step();
  CHECK(!bench.model_.thread_walk(0) && !bench.model_.flush_busy(), "walk done from z + 1");
  const auto done = bench.Events(EventKind::kSelectiveWalkDone, a);
  CHECK(done.size() == 1 && done[0].cycle == z, "walk done in z");
  CHECK(EventCycles(bench, EventKind::kBlockPredicted, 0, a + 3, z + 2).empty(),
        "no block from a+1 to z");

  // FSN 41 was predicted before the walk: its call trains nothing, by its epoch
  const uint8_t cdepth_after = bench.model_.ras(0).cdepth;
  bench.Step(bench.Retire(0, 41, 4, chj::kBrCall, true, 0x2000, true));
  bench.RunTo(z + 4);
  CHECK(!bench.model_.ras(0).stack[cdepth_after % 32].valid, "old-epoch call written invalid");
  const auto blocks = bench.Events(EventKind::kBlockPredicted, z);
  CHECK(!blocks.empty() && blocks[0].cycle == z + 3 && blocks[0].event.fsn == 66 &&
            blocks[0].event.pc == 0x2000 && !blocks[0].event.pred.taken &&
            !blocks[0].event.l0_hit,
        "first block after the walk falls through");
}

// Refused FLUSH writes, an unmapped kind 4, and a FLUSH kind 1 that waits for a selective walk
void TestFlushRefused() {
  std::printf("refused flushes and a kind 1 behind a selective walk\n");
  Bench bench;
  bench.Reset();
  bench.RunTo(kWalkEnd + 4);
  CHECK(bench.Apb(true, kAddrFlush, 0x0A).pslverr, "kind 2 of thread 1 in single-thread mode");
  CHECK(bench.Apb(true, kAddrFlush, 0x23).pslverr, "kind 3 with privilege 2");
  CHECK(bench.Apb(true, kAddrFlush, 0x06).pslverr, "kind 6");
  bool error = true;
  WriteAt(bench, kAddrFlush, 0x12340004, &error);
  CHECK(!error && !bench.model_.thread_walk(0) && !bench.model_.flush_busy(),
        "unmapped kind 4 accepted, nothing walked");
  const uint64_t a = WriteAt(bench, kAddrFlush, 0x13, &error);
  CHECK(!error && bench.model_.thread_walk(0), "kind 3 of privilege 1 accepted");
  CHECK(bench.Read(kAddrStatus) == (0x10 | 0x40 | 0x100), "status %#x", bench.Read(kAddrStatus));
  CHECK(bench.Apb(true, kAddrFlush, 0x02).pslverr, "kind 2 while the thread walks");
  CHECK(bench.Apb(true, kAddrFlush, 0x12340004).pslverr, "kind 4 while the thread walks");

  // Kind 1 is accepted and its drain waits for the selective walk
  const uint64_t k = WriteAt(bench, kAddrFlush, 0x1, &error);
  CHECK(!error && bench.model_.quiesce(), "kind 1 accepted during the selective walk");
  CHECK(bench.Apb(true, kAddrFlush, 0x13).pslverr, "any kind while quiesced");
  const uint64_t z = a + 3 + 4095;
  bench.RunTo(z + 2050);
  const auto walks = bench.Events(EventKind::kWalkStarted, k);
  CHECK(walks.size() == 1 && walks[0].cycle == z + 1, "clean walk after the selective walk");
  CHECK(bench.model_.epoch(0) == 2 && bench.model_.epoch(1) == 1, "epochs %u %u",
        bench.model_.epoch(0), bench.model_.epoch(1));
  CHECK(!bench.model_.quiesce() && !bench.model_.flush_busy(), "both commands done in z + 2050");
}

// A thread's ninth ASID reuses context ID 0 and walks it before the thread predicts again
void TestAsidReuse() {
  std::printf("ninth ASID reuses a context ID\n");
  Bench bench;
  SetUpJalLoop(bench);
  for (uint16_t asid = 1; asid <= 7; ++asid) {
    bench.Step(bench.Start(0, 0x8000, asid));
    bench.RunTo(bench.model_.cycle() + 6);
  }
  CHECK(bench.model_.context(0).cid == 7 && !bench.model_.thread_walk(0), "eight ASIDs mapped");

  // A replay with an unmapped ASID neither looks it up nor changes the context
  const uint64_t r = bench.model_.cycle() + 1;
  PortsIn replay = bench.Replay(0, bench.model_.head(0), 0);
  replay.ex_redirect.asid = 99;
  bench.Act(replay);
  CHECK(bench.Events(EventKind::kRedirectAccepted, r).size() == 1 &&
            bench.Events(EventKind::kSelectiveWalkRequested, r).empty() &&
            bench.model_.iso().state().victim[0] == 0 && bench.model_.context(0).cid == 7,
        "replay with an unmapped ASID takes no context ID");
  bench.Step(bench.Start(0, 0x2000, 8));
  const uint64_t a = bench.model_.cycle();
  const uint64_t w = a + 3;
  const uint64_t z = w + 4095;
  bench.Step();
  CHECK(bench.model_.context(0).cid == 0 && bench.model_.iso().state().cid_asid[0][0] == 8 &&
            bench.model_.iso().state().victim[0] == 1,
        "ASID 8 takes context ID 0");
  CHECK(bench.model_.thread_walk(0) && !bench.model_.flush_busy(), "reuse walk without flush_busy");
  const auto requests = bench.Events(EventKind::kSelectiveWalkRequested, a);
  CHECK(requests.size() == 1 && requests[0].cycle == a &&
            requests[0].event.sel.kind == chj::kFlushThreadAsid && requests[0].event.sel.cid == 0,
        "walk of context ID 0 requested in a");
  bench.RunTo(w);
  CHECK(bench.model_.l0_entry(0).valid, "old L0 entry until the end of w");
  bench.Step();
  CHECK(!bench.model_.l0_entry(0).valid, "old L0 entry removed");
  bench.RunTo(w + 1026);
  CHECK(!bench.model_.btb_entry(0x200, 0).valid, "old BTB entry removed by step 0x200");
  bench.RunTo(z + 8);
  const auto done = bench.Events(EventKind::kSelectiveWalkDone, a);
  CHECK(done.size() == 1 && done[0].cycle == z, "walk done in a + 4098");
  const auto blocks = bench.Events(EventKind::kBlockPredicted, a);
  CHECK(!blocks.empty() && blocks[0].cycle == z + 3 && blocks[0].event.pc == 0x2000 &&
            !blocks[0].event.pred.taken,
        "new ASID predicts from z + 1 without the old entries");
}

// Partitioned setup: mode 2, both loops learned, both shares full
void SetUpPartitionedLoops(Bench& bench) {
  bench.Reset();
  bench.RunTo(kWalkEnd + 1);
  bool error = true;
  const uint64_t a = WriteAt(bench, kAddrCtrl, 0x42E, &error);
  CHECK(!error, "mode 2 accepted");
  bench.RunTo(a + 1 + 2048 + 1);
  CHECK(bench.model_.mode() == chj::kModePart && bench.Read(kAddrStatus) == 0x12, "partitioned");
  for (uint8_t t = 0; t < 2; ++t) {
    // Idle one cycle first, so that both starts act in cycles of the parity these loops are tuned to
    if (t == 0) bench.Step();
    bench.Step(bench.Start(t, kLoopPc[t]));
    bench.RunTo(bench.model_.cycle() + 8);
    bench.Step(bench.Mispredict(t, 0, 6, chj::kBrCond, true, kLoopPc[t]));
    bench.Step(bench.Retire(t, 0, 6, chj::kBrCond, true, kLoopPc[t], true));
    bench.RunTo(bench.model_.cycle() + 6);
    bench.Step(bench.Mispredict(t, 1, 6, chj::kBrCond, true, kLoopPc[t]));
    bench.Step(bench.Retire(t, 1, 6, chj::kBrCond, true, kLoopPc[t], true));
    bench.RunTo(bench.model_.cycle() + 80);
  }
  bench.RunTo(bench.model_.cycle() + 80);
  for (int t = 0; t < 2; ++t) {
    CHECK(bench.model_.head(t) == 2 && bench.model_.tail(t) == 34, "thread %d share full", t);
  }
}

// Slot pattern, fetch port, L0 halves and a two-cycle write slot in partitioned mode
void TestPartitioned() {
  std::printf("partitioned slots, fetch port and two-cycle write\n");
  Bench bench;
  SetUpPartitionedLoops(bench);

  // Every block entered s0 in an own cycle, every request was shown in an own cycle
  for (const LoggedEvent& logged : bench.Events(EventKind::kBlockPredicted)) {
    CHECK(((logged.cycle - 2) & 1) == logged.event.tid, "block of thread %u in s2 cycle %llu",
          logged.event.tid, static_cast<unsigned long long>(logged.cycle));
  }
  for (const Bench::Fetched& fetched : bench.fetch_) {
    CHECK((fetched.cycle & 1) == fetched.fetch.tid, "request of thread %u in cycle %llu",
          fetched.fetch.tid, static_cast<unsigned long long>(fetched.cycle));
  }
  const chj::L0Btb::Entry& l0_first = bench.model_.l0_entry(0);
  const chj::L0Btb::Entry& l0_second = bench.model_.l0_entry(32);
  CHECK(l0_first.valid && l0_first.ctx.tid == 0 && l0_second.valid && l0_second.ctx.tid == 1 &&
            !bench.model_.l0_entry(1).valid,
        "each loop in its own L0 half");

  // Retire in an even cycle r: thread 0 not taken (allocating), thread 1 taken (one cycle)
  if ((bench.model_.cycle() & 1) == 0) bench.Step();
  PortsIn retire = bench.Retire(0, 2, 6, chj::kBrCond, false, 0, true);
  retire.retire[1] = bench.Retire(1, 2, 6, chj::kBrCond, true, kLoopPc[1], true).retire[0];
  bench.Step(retire);
  const uint64_t r = bench.model_.cycle();
  const uint32_t stolen0 = bench.model_.counter(0, chj::kCntWriteStolen);
  const uint32_t stolen1 = bench.model_.counter(1, chj::kCntWriteStolen);
  bench.Step();
  const chj::Context ctx0{0, chj::kPrivUser, 0};
  const chj::Context ctx1{1, chj::kPrivUser, 0};
  const uint16_t row0 = chj::BimIndex(kLoopPc[0], ctx0, chj::kModePart);
  const uint16_t row1 = chj::BimIndex(kLoopPc[1], ctx1, chj::kModePart);
  CHECK(row0 != row1 && (row1 >> 10) == 1, "bimodal halves");

  // Thread 1: block in r + 1, write in r + 3. Thread 0: read in r + 2, write in r + 4
  bench.RunTo(r + 3);
  CHECK(!bench.model_.bim_row(row1).valid, "thread 1 row before its write");
  bench.Step();
  CHECK(bench.model_.bim_row(row1).ctr[0] == 3, "thread 1 row written in r + 3");
  CHECK(!bench.model_.bim_row(row0).valid, "thread 0 row unwritten after its read cycle");
  bench.Step();
  CHECK(bench.model_.bim_row(row0).ctr[0] == 1, "thread 0 row written in r + 4");
  bench.RunTo(r + 12);
  const auto writes0 = EventCycles(bench, EventKind::kTrainingWrite, 0, r, r + 12);
  const auto writes1 = EventCycles(bench, EventKind::kTrainingWrite, 1, r, r + 12);
  CHECK(writes0.size() == 1 && writes0[0] == r + 4, "thread 0 write in r + 4");
  CHECK(writes1.size() == 1 && writes1[0] == r + 3, "thread 1 write in r + 3, %zu writes from r + %lld",
        writes1.size(), writes1.empty() ? -1ll : static_cast<long long>(writes1[0] - r));
  const auto blocks0 = EventCycles(bench, EventKind::kBlockPredicted, 0, r, r + 12);
  const auto blocks1 = EventCycles(bench, EventKind::kBlockPredicted, 1, r, r + 12);
  CHECK(blocks0.size() == 1 && blocks0[0] == r + 8, "thread 0 predicts in r + 6");
  CHECK(blocks1.size() == 1 && blocks1[0] == r + 3, "thread 1 predicts in r + 1");
  CHECK(bench.model_.counter(0, chj::kCntWriteStolen) == stolen0 + 2 &&
            bench.model_.counter(1, chj::kCntWriteStolen) == stolen1 + 1,
        "write_stolen of both cycles");

  // Change to shared mode: drain by retiring every block, then the clean walk
  bool error = true;
  const uint64_t a = WriteAt(bench, kAddrCtrl, 0x42D, &error);
  CHECK(!error && bench.model_.mode_pending(), "mode change out of partitioned mode");
  for (int i = 0; i < 200 && !bench.model_.ftq_empty(); ++i) {
    PortsIn in = bench.idle_;
    for (uint8_t t = 0; t < 2; ++t) {
      if (bench.model_.head(t) == bench.model_.tail(t)) continue;
      in.retire[t] = bench.Retire(t, bench.model_.head(t), 6, chj::kBrCond, true, kLoopPc[t], true)
                         .retire[0];
    }
    bench.Step(in);
  }
  CHECK(bench.model_.ftq_empty(), "drained");
  bench.RunTo(bench.model_.cycle() + 40);
  const auto walks = bench.Events(EventKind::kWalkStarted, a);
  CHECK(walks.size() == 1, "one clean walk");
  const uint64_t q = walks.empty() ? 0 : walks[0].cycle;
  bench.RunTo(q + 2048);
  CHECK(bench.model_.mode() == chj::kModePart, "partitioned in the last walk cycle");
  bench.Step();
  CHECK(bench.model_.mode() == chj::kModeShared && !bench.model_.quiesce(), "shared from q + 2049");
  bench.RunTo(q + 2049 + 12);

  // The first contest ever goes to thread 0, then the threads alternate
  const auto shared_blocks = bench.Events(EventKind::kBlockPredicted, q);
  CHECK(shared_blocks.size() >= 8, "blocks in shared mode");
  for (size_t i = 0; i < shared_blocks.size() && i < 8; ++i) {
    CHECK(shared_blocks[i].cycle == q + 2051 + i && shared_blocks[i].event.tid == (i & 1),
          "shared block %zu of thread %u in %llu", i, shared_blocks[i].event.tid,
          static_cast<unsigned long long>(shared_blocks[i].cycle));
  }
}

// Selective walks in shared mode: thread 0 alone, then both threads at once
void TestSharedWalks() {
  std::printf("selective walks in shared mode\n");
  Bench bench;
  bench.Reset();
  bench.RunTo(kWalkEnd + 1);
  bool error = true;
  WriteAt(bench, kAddrCtrl, 0x42D, &error);
  while (bench.model_.mode() != chj::kModeShared) bench.Step();
  bench.Step(bench.Start(0, 0x3000, 5));
  bench.RunTo(bench.model_.cycle() + 60);

  // Kind 4 of ASID 5 keeps the map entry and walks context ID 0 in w + 2j, w + 2j + 1
  const uint64_t a = WriteAt(bench, kAddrFlush, 0x00050004, &error);
  CHECK(!error && bench.model_.iso().state().cid_valid[0][0] &&
            bench.model_.iso().state().cid_asid[0][0] == 5,
        "map entry kept");
  const auto kind4 = bench.Events(EventKind::kSelectiveWalkRequested, a);
  CHECK(kind4.size() == 1 && kind4[0].cycle == a && kind4[0].event.sel.kind == chj::kFlushThreadAsid &&
            kind4[0].event.sel.cid == 0,
        "walk of context ID 0");
  const uint64_t w = a + 3;
  const uint64_t z = w + 2 * 1024 - 1;
  bench.RunTo(w + 64);
  const auto reads = EventCycles(bench, EventKind::kSelectiveWalkRead, 0, a, w + 63);
  const auto writes = EventCycles(bench, EventKind::kSelectiveWalkWrite, 0, a, w + 63);
  CHECK(reads.size() == 32 && writes.size() == 32, "steps alone");
  for (size_t j = 0; j < reads.size() && j < writes.size(); ++j) {
    CHECK(reads[j] == w + 2 * j && writes[j] == w + 2 * j + 1, "step %zu", j);
  }
  CHECK(bench.model_.credits(0) == 32, "walk steps charged");

  // Thread 1 flushes itself while thread 0 walks. Both walks finish, pairs stay whole.
  bench.Step(bench.Start(1, 0x6000, 9));
  const uint64_t b = WriteAt(bench, kAddrFlush, 0x0000000A, &error);
  CHECK(!error && bench.model_.thread_walk(0) && bench.model_.thread_walk(1),
        "kind 2 of thread 1 during thread 0's walk");
  bench.RunTo(b + 3 + 4200);
  for (int t = 0; t < 2; ++t) {
    const auto t_reads = EventCycles(bench, EventKind::kSelectiveWalkRead, t, 0, ~0ull);
    const auto t_writes = EventCycles(bench, EventKind::kSelectiveWalkWrite, t, 0, ~0ull);
    CHECK(t_reads.size() == 1024 && t_writes.size() == 1024, "thread %d steps %zu", t,
          t_reads.size());
    for (size_t j = 0; j < t_reads.size() && j < t_writes.size(); ++j) {
      if (t_writes[j] != t_reads[j] + 1) {
        CHECK(false, "thread %d step %zu read %llu write %llu", t, j,
              static_cast<unsigned long long>(t_reads[j]),
              static_cast<unsigned long long>(t_writes[j]));
        break;
      }
    }
  }
  const auto done0 = bench.Events(EventKind::kSelectiveWalkDone, a);
  CHECK(!done0.empty() && done0[0].event.tid == 0 && done0[0].cycle > z, "thread 0 done after z");
  CHECK(!bench.model_.thread_walk(0) && !bench.model_.thread_walk(1), "both walks done");
}

// Partitioned mode: thread 1 flushes itself, thread 0's stream stays bit-identical
void TestPartitionedIsolation() {
  std::printf("partitioned thread 0 stream with a thread 1 flush\n");
  std::array<Bench, 2> benches;
  std::array<std::vector<std::string>, 2> streams;
  uint64_t a = 0;
  for (int run = 0; run < 2; ++run) {
    Bench& bench = benches[run];
    SetUpPartitionedLoops(bench);
    if ((bench.model_.cycle() & 1) != 0) bench.Step();
    const uint64_t from = bench.model_.cycle();
    a = from + 11;
    while (bench.model_.cycle() < from + 6000) {
      const uint64_t c = bench.model_.cycle();
      PortsIn in = bench.idle_;
      if (bench.model_.head(0) != bench.model_.tail(0)) {
        in.retire[0] = bench.Retire(0, bench.model_.head(0), 6, chj::kBrCond, true, kLoopPc[0], true)
                           .retire[0];
      }

      // Thread 1's FLUSH kind 2 in the second run, first access cycle a
      if (run == 1 && c + 1 >= a && c <= a + 1) {
        in.psel = true;
        in.penable = c >= a;
        in.pwrite = true;
        in.paddr = kAddrFlush;
        in.pwdata = 0x0A;
        in.pstrb = 0xF;
      }
      const PortsOut out = bench.Step(in);
      if (out.fetch.valid && out.fetch.tid == 0) {
        char line[128];
        std::snprintf(line, sizeof line, "%llu %u %llx %u %u %llx", static_cast<unsigned long long>(c),
                      out.fetch.fsn, static_cast<unsigned long long>(out.fetch.pc), out.fetch.len,
                      out.fetch.end_slot, static_cast<unsigned long long>(out.fetch.next_pc));
        streams[run].push_back(line);
      }
    }
  }
  CHECK(streams[0].size() > 2000 && streams[0] == streams[1], "thread 0 stream identical, %zu and %zu requests",
        streams[0].size(), streams[1].size());

  // Thread 1's steps read in odd cycles from a + 3 and write two cycles later
  const Bench& flushed = benches[1];
  const auto reads = EventCycles(flushed, EventKind::kSelectiveWalkRead, 1, a, ~0ull);
  const auto writes = EventCycles(flushed, EventKind::kSelectiveWalkWrite, 1, a, ~0ull);
  const uint64_t e0 = (a + 3) % 2 == 1 ? a + 3 : a + 4;
  CHECK(reads.size() == 1024 && writes.size() == 1024, "1024 steps");
  for (size_t j = 0; j < reads.size() && j < writes.size(); ++j) {
    if (reads[j] != e0 + 4 * j || writes[j] != e0 + 4 * j + 2) {
      CHECK(false, "step %zu read %llu write %llu", j, static_cast<unsigned long long>(reads[j]),
            static_cast<unsigned long long>(writes[j]));
      break;
    }
  }
  const auto done = flushed.Events(EventKind::kSelectiveWalkDone, a);
  CHECK(done.size() == 1 && done[0].cycle == e0 + 4094, "walk done after 4096 cycles");
}

// A second reuse in a' = a + 2 restarts the walk as a walk of the whole thread
void TestReuseRestart() {
  std::printf("reuse during a reuse walk restarts it\n");
  Bench bench;
  bench.Reset();
  bench.Step(bench.Start(0, 0x2000));
  bench.RunTo(kWalkEnd + 4);
  for (uint16_t asid = 1; asid <= 7; ++asid) bench.Step(bench.Start(0, 0x8000, asid));
  const uint8_t epoch = bench.model_.epoch(0);
  bench.Step(bench.Start(0, 0x2000, 8));
  const uint64_t a = bench.model_.cycle();
  bench.Step();
  bench.Step(bench.Start(0, 0x3000, 9));
  bench.Step();
  CHECK(bench.model_.context(0).cid == 1 && bench.model_.iso().state().cid_asid[0][1] == 9,
        "ASID 9 takes context ID 1");
  const auto requests = bench.Events(EventKind::kSelectiveWalkRequested, a);
  CHECK(requests.size() == 2 && requests[1].cycle == a + 2 &&
            requests[1].event.sel.kind == chj::kFlushThread,
        "restart in a + 2 as a walk of the whole thread");

  // The restart in a + 2 keeps that cycle's queue clear and epoch step, and its own clear in a + 4
  // steps nothing
  CHECK(bench.model_.epoch(0) == epoch + 1, "one epoch step at the end of a + 2");
  bench.RunTo(a + 5);
  CHECK(bench.model_.epoch(0) == epoch + 1, "no second epoch step at the end of a + 4");
  const uint64_t z = a + 5 + 4095;
  bench.RunTo(z + 6);
  const auto reads = EventCycles(bench, EventKind::kSelectiveWalkRead, 0, a, z);
  CHECK(!reads.empty() && reads[0] == a + 5 && reads.size() == 2048, "steps from a + 5");
  const auto done = bench.Events(EventKind::kSelectiveWalkDone, a);
  CHECK(done.size() == 1 && done[0].cycle == z, "restarted walk done in a + 4100");
  const auto blocks = bench.Events(EventKind::kBlockPredicted, a + 1);
  CHECK(!blocks.empty() && blocks[0].cycle == z + 3 && blocks[0].event.pc == 0x3000,
        "first block after the restarted walk");
}

// A reuse under quiesce before the drain walks, and the drain waits for that walk
void TestReuseUnderQuiesce() {
  std::printf("reuse under quiesce before the drain\n");
  Bench bench;
  SetUpJalLoop(bench);
  for (uint16_t asid = 1; asid <= 7; ++asid) {
    bench.Step(bench.Start(0, 0x8000, asid));
    bench.RunTo(bench.model_.cycle() + 6);
  }
  bench.RunTo(bench.model_.cycle() + 20);
  const uint16_t head = bench.model_.head(0);
  const uint16_t tail = bench.model_.tail(0);
  CHECK(tail - head >= 4, "blocks in flight before the mode request");

  // Request shared mode, then mispredict at the second block in flight with a ninth ASID
  bool error = true;
  const uint64_t k = WriteAt(bench, kAddrCtrl, 0x42D, &error);
  CHECK(!error && bench.model_.quiesce(), "mode request accepted");
  const uint8_t epoch = bench.model_.epoch(0);
  PortsIn reuse = bench.Mispredict(0, static_cast<uint16_t>(head + 1), 15, chj::kBrJal, true, 0x3000);
  reuse.ex_redirect.asid = 8;
  bench.Step(reuse);
  const uint64_t a = bench.model_.cycle();
  bench.Step();
  CHECK(bench.model_.context(0).cid == 0 && bench.model_.iso().state().cid_asid[0][0] == 8,
        "ASID 8 takes context ID 0 under quiesce");
  const auto requests = bench.Events(EventKind::kSelectiveWalkRequested, k);
  CHECK(requests.size() == 1 && requests[0].cycle == a &&
            requests[0].event.sel.kind == chj::kFlushThreadAsid && requests[0].event.sel.cid == 0,
        "walk of context ID 0 requested in a under quiesce");
  CHECK(bench.model_.thread_walk(0) && !bench.model_.flush_busy(), "reuse walk without flush_busy");
  bench.RunTo(a + 3);
  CHECK(bench.model_.epoch(0) == epoch + 1, "epoch step at the end of a + 2");

  // Retire the two surviving blocks; the drain still waits for the walk
  bench.Step(bench.Retire(0, head, 15, chj::kBrNone, false, 0, true));
  bench.Step(bench.Retire(0, static_cast<uint16_t>(head + 1), 15, chj::kBrJal, true, 0x3000, true));
  const uint64_t z = a + 3 + 4095;
  bench.RunTo(z + 4);
  const auto done = bench.Events(EventKind::kSelectiveWalkDone, a);
  CHECK(done.size() == 1 && done[0].cycle == z, "reuse walk done in a + 4098");
  const auto walks = bench.Events(EventKind::kWalkStarted, k);
  CHECK(walks.size() == 1 && walks[0].cycle == z + 1, "drain in the cycle after the reuse walk");
  CHECK(bench.model_.epoch(0) == epoch + 2, "epoch step of the clean walk");
  bench.RunTo(z + 1 + 2049);
  CHECK(bench.model_.mode() == chj::kModeShared && !bench.model_.quiesce(), "shared mode after the drain");
}

// In the drain cycle and in the clean walk a reuse walks nothing
void TestReuseInDrain() {
  std::printf("reuse in the drain cycle and the clean walk of a flush\n");
  Bench bench;
  bench.Reset();
  bench.RunTo(100);
  bool error = true;
  WriteAt(bench, kAddrFlush, 0x1, &error);
  CHECK(!error && bench.model_.quiesce(), "kind 1 accepted in the reset walk");
  for (uint16_t asid = 1; asid <= 8; ++asid) bench.Step(bench.Start(0, 0x4000, asid));

  // The drain check passes in 2048; reuses accepted in 2048 and 2053 request no walk
  const uint64_t q = kWalkEnd;
  bench.RunTo(q - 1);
  bench.Step(bench.Start(0, 0x5000, 9));
  bench.RunTo(q + 4);
  bench.Step(bench.Start(0, 0x6000, 10));
  bench.Step();
  const auto walks = bench.Events(EventKind::kWalkStarted);
  CHECK(walks.size() == 1 && walks[0].cycle == q, "clean walk from the drain in %llu",
        walks.empty() ? 0ull : static_cast<unsigned long long>(walks[0].cycle));
  CHECK(bench.model_.iso().state().cid_asid[0][0] == 9 && bench.model_.iso().state().cid_asid[0][1] == 10 &&
            bench.model_.iso().state().victim[0] == 2 && bench.model_.context(0).cid == 1,
        "ASIDs 9 and 10 take context IDs 0 and 1");
  CHECK(bench.Events(EventKind::kSelectiveWalkRequested).empty() && !bench.model_.thread_walk(0),
        "no reuse walk in the drain cycle or the clean walk");
  bench.RunTo(q + 2060);
  CHECK(bench.model_.epoch(0) == 1 && !bench.model_.quiesce(), "one epoch step, flush done");
  const auto blocks = bench.Events(EventKind::kBlockPredicted);
  CHECK(!blocks.empty() && blocks[0].cycle == q + 2049 + 2 && blocks[0].event.pc == 0x6000,
        "first block after the clean walk");
}

// Restarts of a reuse walk step the epoch once, so 256 of them cannot wrap it
void TestRestartEpoch() {
  std::printf("256 restarts of a reuse walk step the epoch once\n");
  Bench bench;
  SetUpJalLoop(bench);
  for (uint16_t asid = 1; asid <= 7; ++asid) bench.Step(bench.Start(0, 0x8000, asid));
  bench.RunTo(bench.model_.cycle() + 6);
  const uint8_t epoch = bench.model_.epoch(0);
  const uint64_t a = bench.model_.cycle();
  for (uint16_t asid = 8; asid < 8 + 256; ++asid) {
    bench.Step(bench.Start(0, 0x2000, asid));
    bench.Step();
    bench.Step();
  }
  const uint64_t last = a + 3 * 255;
  const auto requests = bench.Events(EventKind::kSelectiveWalkRequested, a);
  CHECK(requests.size() == 256 && requests.back().cycle == last + 1, "256 reuse walk requests");
  bench.RunTo(last + 10);
  CHECK(bench.model_.epoch(0) == static_cast<uint8_t>(epoch + 1), "epoch %u after 256 restarts, %u before",
        bench.model_.epoch(0), epoch);
  const uint64_t z = last + 1 + 3 + 4095;
  bench.RunTo(z + 2);
  const auto done = bench.Events(EventKind::kSelectiveWalkDone, a);
  CHECK(done.size() == 1 && done[0].cycle == z, "one walk done after the last restart");

  // The next walk after the walker was idle steps the epoch again
  bool error = true;
  WriteAt(bench, kAddrFlush, 0x2, &error);
  bench.RunTo(bench.model_.cycle() + 2);
  CHECK(!error && bench.model_.epoch(0) == static_cast<uint8_t>(epoch + 2), "epoch step of the next walk");
}

// FLUSH kind 3 removes only the entries of its privilege level
void TestFlushPrivilege() {
  std::printf("flush kind 3 by privilege\n");
  Bench bench;
  SetUpJalLoop(bench);

  // Supervisor entries only: the user-mode loop entries stay
  bool error = true;
  const uint64_t a = WriteAt(bench, kAddrFlush, 0x13, &error);
  CHECK(!error, "kind 3 of privilege 1 accepted");
  bench.RunTo(a + 4099);
  CHECK(!bench.model_.thread_walk(0), "first walk done in a + 4098");
  CHECK(bench.model_.l0_entry(0).valid && bench.model_.btb_entry(0x200, 0).valid,
        "user entries kept by a supervisor flush");

  // User entries: both go, the L0 one at the end of w and the BTB one in step 0x200
  const uint64_t b = WriteAt(bench, kAddrFlush, 0x03, &error);
  CHECK(!error, "kind 3 of privilege 0 accepted");
  bench.RunTo(b + 3);
  CHECK(bench.model_.l0_entry(0).valid, "L0 entry until the end of w");
  bench.RunTo(b + 4);
  CHECK(!bench.model_.l0_entry(0).valid, "L0 entry removed");
  bench.RunTo(b + 3 + 1025);
  CHECK(bench.model_.btb_entry(0x200, 0).valid, "BTB entry until step 0x200 writes");
  bench.Step();
  CHECK(!bench.model_.btb_entry(0x200, 0).valid, "BTB entry removed");
}

// Inputs of the last reset cycle are discarded, and a redirect, retire record or snoop acts in
// the cycle after the one that presents it
void TestInputRegisters() {
  std::printf("input registers on the redirect, retire and snoop ports\n");
  for (const uint64_t presented : {kWalkEnd - 3, kWalkEnd - 2}) {
    Bench bench;
    bench.Reset();

    // Present a start, a mispredict, a block-end record and a snoop in the last reset cycle
    PortsIn in = bench.Start(0, 0x7000);
    in.rst_n = false;
    in.pd_redirect = bench.Mispredict(0, 0, 3, chj::kBrJal, true, 0x7100).ex_redirect;
    in.retire = bench.Retire(0, 0, 14, chj::kBrNone, false, 0, true).retire;
    in.snoop[0].valid = true;
    in.snoop[0].pc = 0x7002;
    in.snoop[0].size = 3;
    bench.model_.step(in);
    bench.Step();
    bench.Step();
    CHECK(!bench.model_.started(0), "start of the reset cycle discarded");

    // A start presented in cycle 2045 predicts in 2048 and is fetched from 2052, one in 2046 a cycle later
    bench.RunTo(presented);
    bench.Step(bench.Start(0, 0x5000));
    CHECK(!bench.model_.started(0), "start not applied in the cycle that presents it");
    bench.Step();
    CHECK(bench.model_.started(0) && bench.model_.pc(0) == 0x5000, "start applied in the next cycle");
    const uint64_t first = presented == kWalkEnd - 3 ? kWalkEnd : kWalkEnd + 1;
    bench.RunTo(first + 8);
    const auto blocks = bench.Events(EventKind::kBlockPredicted);
    CHECK(!blocks.empty() && blocks[0].cycle == first + 2, "start in %llu: first block in s2 in %llu",
          static_cast<unsigned long long>(presented),
          blocks.empty() ? 0ull : static_cast<unsigned long long>(blocks[0].cycle));
    CHECK(!bench.fetch_.empty() && bench.fetch_[0].cycle == first + 4, "start in %llu: first fetch in %llu",
          static_cast<unsigned long long>(presented),
          bench.fetch_.empty() ? 0ull : static_cast<unsigned long long>(bench.fetch_[0].cycle));
    CHECK(bench.Read(kAddrErr) == 0 && bench.Read(CounterAddr(0, chj::kCntSnoopsDropped)) == 0 &&
              bench.Read(CounterAddr(0, chj::kCntRedirStart)) == 1,
          "no input of the reset cycle acted");

    // A mispredict moves the tail at the end of the next cycle, a block-end record the head
    bench.Step(bench.Mispredict(0, 2, 5, chj::kBrJal, true, 0x5800));
    CHECK(bench.model_.tail(0) > 3, "tail kept in the cycle that presents the mispredict");
    bench.Step(bench.Retire(0, 0, 14, chj::kBrNone, false, 0, true));
    CHECK(bench.model_.tail(0) == 3 && bench.model_.head(0) == 0, "tail moved a cycle later, head kept");
    bench.Step();
    CHECK(bench.model_.head(0) == 1, "head moved a cycle after the record");

    // A snoop outside the queue is counted as dropped in the cycle after it is presented
    PortsIn snoop = bench.idle_;
    snoop.snoop[0].valid = true;
    snoop.snoop[0].fsn = 900;
    snoop.snoop[0].pc = 0x5002;
    snoop.snoop[0].size = 3;
    bench.Step(snoop);
    CHECK(bench.model_.counter(0, chj::kCntSnoopsDropped) == 0, "snoop not counted in its own cycle");
    bench.Step();
    CHECK(bench.model_.counter(0, chj::kCntSnoopsDropped) == 1, "snoop dropped in the next cycle");
  }
}

int main() {
  TestResetAndStream();
  TestInputRegisters();
  TestMispredictAndReplay();
  TestRedirectPairs();
  TestStartDuringModeChange();
  TestAllocationAndLoop();
  TestBlockWalk();
  TestL0Replacement();
  TestUpdateDrop();
  TestArbitration();
  TestErrors();
  TestModeChangeAndShared();
  TestVictimInFlight();
  TestVictimSharedFilters();
  TestTageAllocation();
  TestIttage();
  TestTargetPriority();
  TestCallReturn();
  TestReturnStackLimits();
  TestReplayBelowMispredict();
  TestApbWaitState();
  TestTwoCycleHold();
  TestMutualTwoCycleHold();
  TestRepairPushContext();
  TestHistoryClears();
  TestHistoryClearReuse();
  TestHistoryClearWrapped();
  TestFlushAll();
  TestFlushThread();
  TestFlushRefused();
  TestAsidReuse();
  TestPartitioned();
  TestSharedWalks();
  TestPartitionedIsolation();
  TestReuseRestart();
  TestReuseUnderQuiesce();
  TestReuseInDrain();
  TestRestartEpoch();
  TestFlushPrivilege();
  std::printf("%d checks, %d failed\n", checks, failures);
  return failures == 0 ? 0 : 1;
}
