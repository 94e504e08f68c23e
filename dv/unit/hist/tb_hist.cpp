// History unit testbench

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>

#include <verilated.h>

#include "Vtb_hist.h"
#include "hist_model.h"
#include "tb_main.h"

using namespace histref;
using tbbits::drive;
using tbbits::sample;

namespace {

struct Config {
  double p_s0 = 0.8;         // a prediction slot is granted
  double p_l0_miss = 0.3;    // s0 prediction is the L0 miss default
  double p_override = 0.1;   // s2 overrides
  double p_retire = 0.4;     // head block of a thread retires
  double p_mispredict = 0.02;
  double p_start = 0.003;
  double p_both = 0.0;       // redirects of both threads in one cycle
  double p_clear = 0.2;      // a mispredict at an unmarked block is a context change
  double p_s0_overridden = 0.5;  // s0 of a thread beside its own override, which must win
  bool thread1 = true;
  int share = 32;
};

// Block in the prediction stages
struct PipeBlock {
  bool valid = false;
  bool squashed = false;
  int tid = 0;
  uint64_t window = 0;
  int start_slot = 0;
  BlockPred pred;
  int cslot[2] = {0, 0};
  HistCkpt ckpt;
  uint64_t gen = 0;  // clears of the thread before the checkpoint
};

// Block written into the FTQ
// A block from before the last clear of its thread carries the clear mark
struct FtqBlock {
  Ckpt ckpt;
  int start_slot = 0;
  int end_slot = 15;
  uint64_t gen = 0;
};

struct Covers {
  uint64_t s0 = 0, overrides = 0, repairs = 0, starts_restore = 0, starts_keep = 0, ptr_wraps = 0;
  uint64_t cond_below = 0, cond_at_or_above = 0, both_repair = 0, s0_with_other_repair = 0;
  uint64_t override_with_other_repair = 0, resets = 0, s0_overridden = 0;
  uint64_t by_type[8] = {};
  uint64_t taken_repairs = 0;
  uint64_t start_clears = 0, mispredict_clears = 0, marked_clears = 0, refilled_checks = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, std::string test, uint64_t seed)
      : context_(context), top_(new Vtb_hist(context)), test_(std::move(test)), seed_(seed), rng_(seed) {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->eval();
  }
  ~Bench() { top_->final(); }

  Config cfg;
  ThreadHist ref[kThreads];
  Covers cov;
  uint64_t cycle = 0;
  uint64_t max_cycles = 200000;
  bool failed = false;
  std::string failure;
  std::deque<std::string> recent;

  // Directed control: forced redirects for the next cycle
  struct Forced {
    bool valid = false;
    bool start = false;
    int index = 0;  // FTQ position of f
    int slot = 0;
    int br_type = BR_NONE;
    bool taken = false;
    bool rvc = false;
    uint64_t new_pc = 0;
    bool clear = false;
  } forced[kThreads];
  std::function<void()> after_step;

  std::deque<FtqBlock> ftq[kThreads];

  bool bern(double p) { return p > 0 && std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  uint32_t uniform(uint32_t lo, uint32_t hi) { return std::uniform_int_distribution<uint32_t>(lo, hi)(rng_); }
  uint64_t rand64() { return rng_(); }

  bool fail(const std::string& why) {
    if (!failed) {
      failed = true;
      failure = "cycle " + std::to_string(cycle) + ": " + why;
    }
    return false;
  }

  void progress(const std::string& what) {
    printf("hist: %s seed %" PRIu64 " cycle %" PRIu64 ": %s\n", test_.c_str(), seed_, cycle, what.c_str());
    fflush(stdout);
  }

  bool check_widths() {
    top_->eval();
    if (top_->o_width_pred != kBlockPredW) return fail("block_pred_t width " + std::to_string(top_->o_width_pred));
    if (top_->o_width_hist != kHistCkptW) return fail("hist_ckpt_t width " + std::to_string(top_->o_width_hist));
    if (top_->o_width_repair != kRepairW) return fail("repair_t width " + std::to_string(top_->o_width_repair));
    return true;
  }

  // Random s0 or s2 prediction of a block starting at slot s, as the s2 walk can form it. Two
  // conditionals end the block at the second, and a conditional before an unconditional end is not
  // taken. The slots of the conditionals go to cslot.
  BlockPred random_pred(uint64_t window, int s, int cslot[2]) {
    BlockPred p;
    cslot[0] = int(uniform(0, 15));
    cslot[1] = int(uniform(0, 15));
    p.next_pc = ((window + 1) & kWindowMask) << 4;
    if (bern(cfg.p_l0_miss)) return p;
    int kind = int(uniform(0, 9));
    if (kind < 3) {
      // Fall through, at most one conditional, not taken
      p.hist_cnt = int(uniform(0, 1));
      if (p.hist_cnt) cslot[0] = int(uniform(uint32_t(s), 15));
      return p;
    }
    p.end_rvc = bern(0.4);
    if (kind < 7) {
      p.end_type = BR_COND;
      p.end_slot = int(uniform(uint32_t(s), 15));
      p.taken = bern(0.6);
      p.hist_cnt = p.end_slot > s && (!p.taken || bern(0.5)) ? 2 : 1;
      if (p.hist_cnt == 1) {
        // A single conditional ends the block only when taken
        p.taken = true;
        cslot[0] = p.end_slot;
        p.hist_dir = 1;
      } else {
        cslot[0] = int(uniform(uint32_t(s), uint32_t(p.end_slot - 1)));
        cslot[1] = p.end_slot;
        p.hist_dir = p.taken ? 2 : 0;
      }
      p.next_pc = p.taken ? (rand64() & kPcMask)
                          : (((window << 4) + uint64_t(p.end_slot) + (p.end_rvc ? 1 : 2)) & kPcMask);
      return p;
    }
    static const int types[] = {BR_JAL, BR_JALR, BR_CALL, BR_RET, BR_ICALL};
    p.end_type = types[uniform(0, 4)];
    p.end_slot = int(uniform(uint32_t(s), 15));
    p.taken = true;
    p.hist_cnt = p.end_slot > s ? int(uniform(0, 1)) : 0;
    if (p.hist_cnt) cslot[0] = int(uniform(uint32_t(s), uint32_t(p.end_slot - 1)));
    p.next_pc = rand64() & kPcMask;
    return p;
  }

  // Conditional fields of the checkpoint from the final prediction
  static void cond_fields(const BlockPred& p, const int cslot[2], Ckpt& c) {
    c.cond_cnt = p.hist_cnt;
    c.cond_dir = p.hist_dir;
    c.cond_slot[0] = cslot[0];
    c.cond_slot[1] = cslot[1];
  }

  void reset_state() {
    for (int t = 0; t < kThreads; t++) {
      ref[t].reset();
      ftq[t].clear();
      s1_[t] = PipeBlock();
      s2_[t] = PipeBlock();
      pending_[t] = Repair();
      recovering_[t] = false;
      gen_[t] = 0;
      refill_[t] = 0;
    }
  }

  // Hold reset for n cycles
  bool reset(int n) {
    for (int i = 0; i < n; i++) {
      top_->rst_n = 0;
      randomize_idle_inputs();
      clock();
      cycle++;
    }
    top_->rst_n = 1;
    reset_state();
    cov.resets++;
    return true;
  }

  // Noise on every input that is not valid this cycle
  void randomize_idle_inputs() {
    Bits b(kBlockPredW);
    b.randomize(rng_);
    drive(top_->i_s0_pred, b);
    drive(top_->i_override_pred, b);
    Bits h(kHistCkptW);
    h.randomize(rng_);
    drive(top_->i_override_ckpt, h);
    top_->i_s0_tid = rng_() & 1;
    top_->i_override_tid = rng_() & 1;
    top_->i_s0_valid = 0;
    top_->i_override_valid = 0;
    for (int t = 0; t < kThreads; t++) {
      Bits r(kRepairW);
      r.randomize(rng_);
      r.set(kRepairW - 1, 1, 0);
      drive(t == 0 ? top_->i_repair_0 : top_->i_repair_1, r);
    }
  }

  void clock() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
  }

  HistCkpt dut_hist(int t) {
    return unpack_hist(sample(t == 0 ? top_->o_hist_0 : top_->o_hist_1, kHistCkptW));
  }

  // Compare the design's state with the scoreboard and with folds from scratch
  bool compare() {
    for (int t = 0; t < kThreads; t++) {
      HistCkpt d = dut_hist(t);
      const HistCkpt& e = ref[t].reg;
      if (d.ptr != e.ptr || d.phr != e.phr) {
        return fail("thread " + std::to_string(t) + " o_hist expected " + e.str() + " seen " + d.str());
      }
      if (refill_[t] >= kGhrLen / 2) cov.refilled_checks++;
      for (int j = 0; j < kTables; j++) {
        Fold s = ref[t].scratch_fold(j);
        if (!(e.fold[j] == s)) {
          return fail("testbench: scoreboard fold of table " + std::to_string(j) +
                      " differs from the fold of its buffer (stimulus broke the buffer bound)");
        }
        if (!(d.fold[j] == s)) {
          char buf[160];
          snprintf(buf, sizeof buf, "thread %d table %d fold expected %03x/%03x/%03x from the history, seen %03x/%03x/%03x",
                   t, j + 1, s.idx, s.tag, s.tag2, d.fold[j].idx, d.fold[j].tag, d.fold[j].tag2);
          return fail(buf);
        }
      }
    }
    return true;
  }

  // One clock cycle of stimulus, check and scoreboard update
  bool step() {
    if (failed) return false;
    if (cycle >= max_cycles) return fail("cycle watchdog expired");
    randomize_idle_inputs();
    top_->rst_n = 1;

    // Check the state at the start of the cycle
    top_->clk = 0;
    top_->eval();
    if (!compare()) return false;

    bool writer[kThreads] = {false, false};
    std::string line = "c" + std::to_string(cycle);

    // Repairs of the redirects of the previous cycle
    Repair present[kThreads];
    for (int t = 0; t < kThreads; t++) {
      present[t] = pending_[t];
      pending_[t] = Repair();
      if (present[t].valid) {
        Bits r = pack(present[t]);
        drive(t == 0 ? top_->i_repair_0 : top_->i_repair_1, r);
        writer[t] = true;
        line += " repair" + std::to_string(t) + (present[t].restore ? "R" : "") + (present[t].apply ? "A" : "") +
                (present[t].clear ? "C" : "") + "@" + std::to_string(present[t].slot) + ":" +
                br_name(present[t].br_type) + (present[t].taken ? "T" : "N");
      }
    }
    bool recovering_now[kThreads] = {recovering_[0], recovering_[1]};
    recovering_[0] = recovering_[1] = false;
    if (present[0].valid && present[1].valid) cov.both_repair++;

    // Retire the head blocks
    for (int t = 0; t < kThreads; t++) {
      if (!ftq[t].empty() && bern(cfg.p_retire)) ftq[t].pop_front();
    }

    // Redirects of this cycle, applied after retire
    bool redirect[kThreads] = {false, false};
    for (int t = 0; t < kThreads; t++) {
      if (!cfg.thread1 && t == 1) continue;
      if (recovering_now[t]) continue;
      bool want = forced[t].valid;
      bool allow = !(t == 1 && redirect[0]) || bern(cfg.p_both);
      if (!want && !allow) continue;
      if (!want && bern(cfg.p_start)) {
        forced[t].valid = true;
        forced[t].start = true;
        want = true;
      }
      if (!want && !ftq[t].empty() && bern(cfg.p_mispredict)) {
        random_redirect(t);
        want = true;
      }
      if (!want) continue;
      redirect[t] = true;
      take_redirect(t, line);
    }

    // s2: write or override, unless a redirect of the thread squashes the block
    int override_tid = -1;
    for (int t = 0; t < kThreads; t++) {
      PipeBlock& b = s2_[t];
      if (!b.valid || redirect[t]) continue;
      BlockPred final_pred = b.pred;
      if (bern(cfg.p_override)) {
        int cs[2];
        BlockPred p = random_pred(b.window, b.start_slot, cs);
        if (p != b.pred) {
          final_pred = p;
          b.cslot[0] = cs[0];
          b.cslot[1] = cs[1];
          override_tid = t;
          top_->i_override_valid = 1;
          top_->i_override_tid = t;
          drive(top_->i_override_ckpt, pack(b.ckpt));
          drive(top_->i_override_pred, pack(p));
          if (writer[t]) return fail("testbench: two writers");
          writer[t] = true;
          cov.overrides++;
          if (writer[1 - t]) cov.override_with_other_repair++;
          line += " ovr" + std::to_string(t);
        }
      }
      FtqBlock f;
      f.ckpt.window = b.window;
      f.ckpt.hist = b.ckpt;
      f.gen = b.gen;
      f.start_slot = b.start_slot;
      f.end_slot = final_pred.end_slot;
      cond_fields(final_pred, b.cslot, f.ckpt);
      f.ckpt.ras.top_valid = rng_() & 1;
      f.ckpt.ras.top = uint32_t(rng_() & 63);
      f.ckpt.ras.alloc = uint32_t(rng_() & 63);
      f.ckpt.ras.depth = uint32_t(rng_() & 63);
      ftq[t].push_back(f);
      if (override_tid == t) {
        s0_pred_override_[t] = final_pred;
        s1_[t] = PipeBlock();
      }
    }

    // s0: grant one thread that can predict
    PipeBlock s0;
    if (bern(cfg.p_s0)) {
      int first = int(uniform(0, 1));
      for (int i = 0; i < kThreads; i++) {
        int t = (first + i) % kThreads;
        if (!cfg.thread1 && t == 1) continue;
        bool overridden = override_tid == t && !present[t].valid;
        if (overridden && !bern(cfg.p_s0_overridden)) continue;
        if ((writer[t] && !overridden) || redirect[t] || recovering_now[t]) continue;
        int inflight = int(ftq[t].size()) + (s1_[t].valid ? 1 : 0);
        if (inflight >= cfg.share) continue;
        s0.valid = true;
        s0.tid = t;
        s0.window = next_window_[t];
        s0.start_slot = next_slot_[t];
        s0.pred = random_pred(s0.window, s0.start_slot, s0.cslot);
        s0.ckpt = ref[t].reg;
        s0.gen = gen_[t];
        top_->i_s0_valid = 1;
        top_->i_s0_tid = t;
        drive(top_->i_s0_pred, pack(s0.pred));
        writer[t] = true;
        cov.s0++;
        if (present[1 - t].valid) cov.s0_with_other_repair++;
        line += " s0." + std::to_string(t);
        if (overridden) {
          s0.squashed = true;
          cov.s0_overridden++;
          line += "squashed";
        }
        break;
      }
    }

    // Clock the design
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    if (context_->gotError()) return fail("design assertion failed");

    // Scoreboard: a repair, then an override, then the s0 block
    for (int t = 0; t < kThreads; t++) {
      uint32_t old_ptr = ref[t].reg.ptr;
      if (present[t].valid) {
        if (present[t].restore && !present[t].clear && pending_gen_[t] != gen_[t]) {
          return fail("testbench: restore of a checkpoint from before a clear");
        }
        int n = repair(ref[t], present[t]);
        if (present[t].clear) {
          gen_[t]++;
          refill_[t] = 0;
        } else if (present[t].apply) {
          cov.cond_below += n;
          cov.cond_at_or_above += present[t].ckpt.cond_cnt - n;
        }
      } else if (override_tid == t) {
        ref[t].restore(s2_[t].ckpt);
        ref[t].apply(s0_pred_override_[t]);
      } else if (s0.valid && s0.tid == t) {
        ref[t].apply(s0.pred);
      }
      // The pointer starts from 0 at a clear, so its furthest point shows how much was refilled
      refill_[t] = std::max<uint64_t>(refill_[t], ref[t].reg.ptr);
      if (ref[t].reg.ptr < old_ptr && !present[t].valid && override_tid != t) cov.ptr_wraps++;
    }

    // Advance the pipeline
    for (int t = 0; t < kThreads; t++) {
      if (redirect[t]) {
        s1_[t] = PipeBlock();
        s2_[t] = PipeBlock();
        continue;
      }
      s2_[t] = s1_[t];
      s1_[t] = PipeBlock();
      if (override_tid == t) {
        s2_[t] = PipeBlock();
        next_window_[t] = s0_pred_override_[t].next_pc >> 4;
        next_slot_[t] = int(s0_pred_override_[t].next_pc & 15);
      }
    }
    if (s0.valid && !s0.squashed) {
      s1_[s0.tid] = s0;
      if (override_tid != s0.tid) {
        next_window_[s0.tid] = s0.pred.next_pc >> 4;
        next_slot_[s0.tid] = int(s0.pred.next_pc & 15);
      }
    }

    recent.push_back(line);
    if (recent.size() > 8) recent.pop_front();
    cycle++;
    if (after_step) after_step();
    return true;
  }

  bool run(uint64_t n) { return chj_tb::run_cycles(*this, n); }

  // Choose a mispredict of thread t at a random in-flight block and slot
  void random_redirect(int t) {
    Forced& f = forced[t];
    f.valid = true;
    f.start = false;
    f.index = int(uniform(0, uint32_t(ftq[t].size() - 1)));
    const FtqBlock& b = ftq[t][f.index];
    f.slot = int(uniform(uint32_t(b.start_slot), uint32_t(b.end_slot)));
    f.br_type = int(uniform(0, 6));
    f.rvc = bern(0.4);
    f.taken = f.br_type == BR_NONE ? false : f.br_type == BR_COND ? bern(0.5) : true;
    f.new_pc = rand64() & kPcMask;
    f.clear = b.gen != gen_[t] || bern(cfg.p_clear);
  }

  // Apply a redirect of thread t and schedule its repair for the next cycle
  void take_redirect(int t, std::string& line) {
    Forced f = forced[t];
    forced[t] = Forced();
    Repair r;
    r.valid = true;
    if (f.start) {
      r.clear = true;
      cov.start_clears++;
      r.restore = !ftq[t].empty();
      if (r.restore) r.ckpt = ftq[t].front().ckpt;
      ftq[t].clear();
      if (r.restore) {
        cov.starts_restore++;
      } else {
        cov.starts_keep++;
      }
      r.new_pc = f.new_pc;
      line += " start" + std::to_string(t);
    } else {
      FtqBlock& b = ftq[t][f.index];
      b.end_slot = f.slot;
      r.restore = true;
      r.apply = true;
      r.ckpt = b.ckpt;
      r.clear = f.clear;
      pending_gen_[t] = b.gen;
      if (f.clear) cov.mispredict_clears++;
      if (b.gen != gen_[t]) cov.marked_clears++;
      r.slot = f.slot;
      r.br_type = f.br_type;
      r.rvc = f.rvc;
      r.taken = f.taken;
      r.new_pc = f.new_pc;
      ftq[t].resize(f.index + 1);
      cov.repairs++;
      cov.by_type[f.br_type]++;
      if (f.taken) cov.taken_repairs++;
      line += " mis" + std::to_string(t);
    }
    // Noise in the fields a start does not use
    if (!r.apply) {
      r.slot = int(rng_() & 15);
      r.br_type = int(rng_() % 7);
      r.rvc = rng_() & 1;
      r.taken = rng_() & 1;
    }
    if (!r.restore) {
      r.ckpt.hist.ptr = uint32_t(rng_() & 511);
      r.ckpt.hist.phr = rng_();
    }
    pending_[t] = r;
    recovering_[t] = true;
    s1_[t] = PipeBlock();
    next_window_[t] = f.new_pc >> 4;
    next_slot_[t] = int(f.new_pc & 15);
  }

  std::string recent_text() const {
    std::string s;
    for (const auto& l : recent) s += "  " + l + "\n";
    return s;
  }

  uint64_t gen(int t) const { return gen_[t]; }
  const std::string& test() const { return test_; }
  uint64_t seed() const { return seed_; }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vtb_hist> top_;
  std::string test_;
  uint64_t seed_;
  std::mt19937_64 rng_;
  PipeBlock s1_[kThreads], s2_[kThreads];
  BlockPred s0_pred_override_[kThreads];
  Repair pending_[kThreads];
  uint64_t pending_gen_[kThreads] = {0, 0};
  bool recovering_[kThreads] = {false, false};
  uint64_t gen_[kThreads] = {0, 0};
  uint64_t refill_[kThreads] = {0, 0};
  uint64_t next_window_[kThreads] = {0x100, 0x2000};
  int next_slot_[kThreads] = {0, 0};
};

bool need(Bench& b, uint64_t value, const char* what) {
  if (value > 0) return true;
  return b.fail(std::string("cover point not reached: ") + what);
}

// Tests

bool test_fold_stream(Bench& b) {
  b.cfg.p_mispredict = 0;
  b.cfg.p_start = 0;
  b.cfg.p_override = 0;
  b.cfg.thread1 = false;
  b.progress("thread 0 alone, s0 updates only");
  if (!b.run(3000)) return false;
  b.cfg.thread1 = true;
  b.progress("both threads, s0 updates only");
  if (!b.run(3000)) return false;
  return need(b, b.cov.ptr_wraps, "pointer wrap");
}

bool test_override(Bench& b) {
  b.cfg.p_mispredict = 0;
  b.cfg.p_start = 0;
  b.cfg.p_override = 0.4;
  b.progress("overrides of both threads");
  if (!b.run(20000)) return false;
  return need(b, b.cov.overrides, "override") &&
         need(b, b.cov.s0_overridden, "s0 update beside an override of its thread");
}

bool test_repair(Bench& b) {
  b.cfg.p_mispredict = 0.08;
  b.cfg.p_start = 0.005;
  b.cfg.p_override = 0.1;
  b.cfg.p_both = 0.5;
  b.progress("dense mispredicts of every branch type");
  if (!b.run(60000)) return false;
  for (int t = 0; t < 7; t++) {
    if (!need(b, b.cov.by_type[t], (std::string("repair with type ") + br_name(t)).c_str())) return false;
  }
  return need(b, b.cov.cond_below, "conditional below k applied") &&
         need(b, b.cov.cond_at_or_above, "conditional at or above k dropped") &&
         need(b, b.cov.both_repair, "repairs of both threads in one cycle") &&
         need(b, b.cov.override_with_other_repair, "override beside the other thread's repair") &&
         need(b, b.cov.s0_with_other_repair, "s0 update beside the other thread's repair");
}

bool test_start(Bench& b) {
  b.cfg.p_mispredict = 0.01;
  b.cfg.p_start = 0.03;
  b.cfg.p_retire = 0.6;
  b.progress("starts with and without blocks in flight");
  if (!b.run(40000)) return false;
  return need(b, b.cov.starts_restore, "start with a block in flight") &&
         need(b, b.cov.starts_keep, "start with nothing in flight");
}

// Design-review row 5: an indirect jump or jal at k of a redirect takes its path bits
bool test_path_repair(Bench& b) {
  b.cfg.p_mispredict = 0;
  b.cfg.p_start = 0;
  b.cfg.p_retire = 0.1;
  b.cfg.thread1 = false;
  int checked = 0;
  static const int types[] = {BR_JALR, BR_JAL, BR_ICALL, BR_RET, BR_CALL, BR_COND};
  for (int round = 0; round < 60; round++) {
    b.cfg.p_retire = 0.1;
    if (!b.run(12)) return false;
    b.cfg.p_retire = 0;
    if (b.ftq[0].empty()) continue;
    int index = int(b.uniform(0, uint32_t(b.ftq[0].size() - 1)));
    const FtqBlock& f = b.ftq[0][index];
    Ckpt c = f.ckpt;
    auto& r = b.forced[0];
    r.valid = true;
    r.start = false;
    r.index = index;
    r.slot = int(b.uniform(uint32_t(f.start_slot), uint32_t(f.end_slot)));
    r.br_type = types[round % 6];
    r.taken = true;
    r.rvc = round & 1;
    r.new_pc = b.rand64() & kPcMask;
    r.clear = false;
    int k = r.slot;
    uint64_t new_pc = r.new_pc;
    // Redirect cycle, then the repair cycle
    if (!b.run(2)) return false;
    // Path history from the checkpoint: one shift with k[1:0] ^ new_pc[1:0]
    uint64_t want = (c.hist.phr << 2) | ((uint64_t(k) ^ new_pc) & 3);
    if (b.ref[0].reg.phr != want) return b.fail("scoreboard path history after the repair");
    checked++;
  }
  b.progress("path history repaired after " + std::to_string(checked) + " taken redirects");
  return need(b, uint64_t(checked), "path repair");
}

bool test_two_threads(Bench& b) {
  b.cfg.p_mispredict = 0.05;
  b.cfg.p_both = 1.0;
  b.cfg.p_override = 0.2;
  b.progress("both threads with redirects in one cycle");
  if (!b.run(40000)) return false;
  return need(b, b.cov.both_repair, "repairs of both threads in one cycle");
}

bool test_reset_mid(Bench& b) {
  b.cfg.p_mispredict = 0.04;
  b.cfg.p_start = 0.005;
  for (int i = 0; i < 5; i++) {
    if (!b.run(3000 + 500 * i)) return false;
    b.progress("reset in mid-traffic");
    b.reset(1 + i);
  }
  return b.run(3000);
}

bool test_random_init(Bench& b) {
  b.cfg.p_mispredict = 0.04;
  return b.run(20000);
}

bool test_soak(Bench& b) {
  for (int phase = 0; phase < 6; phase++) {
    b.cfg.p_s0 = 0.5 + 0.1 * phase;
    b.cfg.p_override = 0.05 * (phase % 4);
    b.cfg.p_mispredict = 0.01 * (1 + phase);
    b.cfg.p_start = 0.001 * phase;
    b.cfg.p_both = 0.3;
    b.cfg.p_retire = 0.2 + 0.1 * phase;
    // The first phases run without context changes, long enough for the pointer to wrap
    b.cfg.p_clear = phase < 3 ? 0 : 0.2;
    b.progress("phase " + std::to_string(phase));
    if (!b.run(50000)) return false;
    if (phase == 3) b.reset(2);
  }
  return true;
}

// Both kinds of clear empty the whole buffer, so no bit of the old context reaches a fold. The fold
// check against the buffer runs until every window has been refilled from the cleared state.
bool test_clear(Bench& b) {
  b.cfg.p_mispredict = 0;
  b.cfg.p_start = 0;
  b.cfg.p_override = 0.1;
  b.cfg.p_retire = 0.3;
  for (int round = 0; round < 16; round++) {
    bool start = round % 2 == 0;
    int t = (round / 2) % 2;

    // Fill the buffer past the longest window
    if (!b.run(1600)) return false;
    if (std::count(b.ref[t].buf, b.ref[t].buf + kGhrLen, 1) == 0) {
      return b.fail("testbench: buffer of thread " + std::to_string(t) + " empty before the clear");
    }
    if (b.ftq[t].empty()) start = true;

    // Force the clear and wait for its repair
    b.cfg.p_retire = 0;
    auto& f = b.forced[t];
    f = Bench::Forced();
    if (start) {
      f.valid = true;
      f.start = true;
    } else {
      b.random_redirect(t);
      f.clear = true;
    }
    uint64_t clears = b.cov.start_clears + b.cov.mispredict_clears;
    if (!b.run(2)) return false;
    b.cfg.p_retire = 0.3;
    if (b.cov.start_clears + b.cov.mispredict_clears != clears + 1) {
      return b.fail("testbench: forced clear not taken");
    }
    if (b.dut_hist(t) != HistCkpt()) {
      return b.fail("thread " + std::to_string(t) + " history not cleared by a " +
                    (start ? "start: " : "mispredict: ") + b.dut_hist(t).str());
    }
    b.progress("thread " + std::to_string(t) + " cleared by a " + (start ? "start" : "mispredict"));

    // A mispredict at a block from before the clear clears again
    if (!start && !b.ftq[t].empty() && b.ftq[t].front().gen != b.gen(t)) {
      b.cfg.p_retire = 0;
      b.random_redirect(t);
      if (!b.forced[t].clear) return b.fail("testbench: marked block not cleared");
      if (!b.run(2)) return false;
      b.cfg.p_retire = 0.3;
    }
  }
  if (!b.run(1600)) return false;
  return need(b, b.cov.refilled_checks, "fold check after a window refilled from a clear") &&
         need(b, b.cov.start_clears, "clear by a start") &&
         need(b, b.cov.mispredict_clears, "clear by a mispredict") &&
         need(b, b.cov.marked_clears, "clear by a mispredict at a marked block");
}

struct TestEntry {
  const char* name;
  bool (*run)(Bench&);
  uint64_t max_cycles;
};

const TestEntry kTests[] = {
    {"fold_stream", test_fold_stream, 10000},  {"override", test_override, 30000},
    {"repair", test_repair, 80000},            {"start", test_start, 50000},
    {"path_repair", test_path_repair, 5000},   {"two_threads", test_two_threads, 50000},
    {"reset_mid", test_reset_mid, 30000},      {"random_init", test_random_init, 30000},
    {"soak", test_soak, 400000},               {"clear", test_clear, 40000},
};

}  // namespace

int main(int argc, char** argv) {
  auto run = [](Bench& bench, const TestEntry& entry) {
    return bench.check_widths() && bench.reset(3) && entry.run(bench) && !bench.failed;
  };
  auto report = [](Bench& bench, const TestEntry& entry, uint64_t seed, bool ok) {
    const Covers& c = bench.cov;
    printf("hist: %s seed %" PRIu64 " cycles %" PRIu64 " s0 %" PRIu64 " overrides %" PRIu64 " mispredict repairs %" PRIu64
           " (taken %" PRIu64 ") starts %" PRIu64 "/%" PRIu64 " (restore, keep) conditionals below/at k %" PRIu64
           "/%" PRIu64 " both repairs %" PRIu64 " s0 beside own override %" PRIu64 " pointer wraps %" PRIu64
           " resets %" PRIu64 " clears %" PRIu64 "/%" PRIu64 " (start, mispredict) at marked blocks %" PRIu64
           "\n",
           entry.name, seed, bench.cycle, c.s0, c.overrides, c.repairs, c.taken_repairs, c.starts_restore,
           c.starts_keep, c.cond_below, c.cond_at_or_above, c.both_repair, c.s0_overridden, c.ptr_wraps,
           c.resets, c.start_clears, c.mispredict_clears, c.marked_clears);
    return ok;
  };
  auto dump = [](Bench& bench) { printf("hist: last cycles\n%s", bench.recent_text().c_str()); };
  return chj_tb::run_test<Bench>("hist", kTests, argc, argv, run, report, dump);
}
