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
constexpr uint16_t kAddrCtrl = 0x004;
constexpr uint16_t kAddrStatus = 0x008;
constexpr uint16_t kAddrErr = 0x010;
constexpr uint16_t kAddrCounterCtrl = 0x014;
constexpr uint16_t CounterAddr(int tid, int index) {
  return static_cast<uint16_t>((tid ? 0x180 : 0x100) + 4 * index);
}

// Start thread 0 in cycle 0 and stream fall-through blocks
void TestResetAndStream() {
  std::printf("reset, walk and fall-through stream\n");
  Bench bench;
  bench.Reset();
  const uint64_t start_pc = 0x1002;  // window 0x100, slot 2
  CHECK(bench.model_.cycle() == 0, "cycle after reset");
  bench.Step(bench.Start(0, start_pc));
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
    bench.Step(in);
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
  bench.RunTo(redirect_cycle);
  const uint16_t tail_before = bench.model_.tail(0);
  CHECK(tail_before == 10, "tail before %u", tail_before);
  const size_t fetched_before = bench.fetch_.size();

  bench.Step(bench.Mispredict(0, 2, 5, chj::kBrCond, true, target));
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
  const uint64_t replay_cycle = bench.model_.cycle();
  bench.Step(bench.Replay(0, 2, 3));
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
  bench.RunTo(first);

  // Redirect block 0 at the jal, retire it in the next cycle
  bench.Step(bench.Mispredict(0, 0, 4, chj::kBrJal, true, loop_pc));
  bench.Step(bench.Retire(0, 0, 4, chj::kBrJal, true, loop_pc, true));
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
  bench.RunTo(second);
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
  const uint64_t stale = bench.model_.cycle();
  bench.Step(bench.Retire(0, 2, 15, chj::kBrNone, false, 0, true));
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
  const uint64_t again = cond.model_.cycle();
  cond.Step(cond.Mispredict(0, 1, 6, chj::kBrCond, true, cond_pc));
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
  const uint64_t not_taken = cond.model_.cycle();
  cond.Step(cond.Retire(0, 2, 6, chj::kBrCond, false, 0, false));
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
  const uint64_t taken_again = cond.model_.cycle();
  cond.Step(cond.Retire(0, 3, 6, chj::kBrCond, true, cond_pc, true));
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
  CHECK(bench.Apb(true, 0x00C, 1).pslverr, "flush not built");
  CHECK(bench.Apb(true, kAddrCtrl, 0x2).pslverr, "mode 2");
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
  bench.Step(in);
  CHECK(bench.model_.head(0) == 1 && bench.model_.tail(0) == 1 && bench.model_.issue(0) == 1,
        "start squash");
  const uint64_t restart = bench.model_.cycle();
  bench.RunTo(restart + 8);
  const auto restarted = bench.Events(EventKind::kBlockPredicted, restart);
  CHECK(!restarted.empty() && restarted[0].event.fsn == 1 && restarted[0].event.pc == 0x30000,
        "restart takes the oldest squashed FSN");
}

}  // namespace

int main() {
  TestResetAndStream();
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
  std::printf("%d checks, %d failed\n", checks, failures);
  return failures == 0 ? 0 : 1;
}
