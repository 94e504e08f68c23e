// Return-stack unit testbench

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include <verilated.h>

#include "Vtb_ras.h"
#include "ras_model.h"
#include "tb_main.h"

using namespace rasref;
using tbbits::drive;
using tbbits::sample;

namespace {

constexpr int kLiveLimit = 30;

struct Config {
  double p_s0 = 0.8;
  double p_override = 0.1;
  double p_retire = 0.5;     // per lane
  double p_mispredict = 0.02;
  double p_start = 0.002;
  double p_ctx_change = 0.1; // an execute redirect changes the context
  double p_both = 0.2;
  double w_call = 0.25, w_icall = 0.05, w_ret = 0.3;
  double p_extra_record = 0.3;
  double p_call_as_jump = 0.03;
  bool thread1 = true;
  bool scripted = false;
  int share = 32;
  int contexts = 2;          // distinct cids in use
};

struct Expect {
  int kind = 0;  // 0 none, 1 valid with pc, 2 no prediction
  uint64_t pc = 0;
};

struct BlockSpec {
  uint64_t window = 0;
  int start_slot = 0;
  int end_type = BR_NONE;
  int end_slot = 15;
  bool rvc = false;
  Expect expect;
};

struct PipeBlock {
  bool valid = false;
  int ctx = 0;
  uint64_t window = 0;
  int start_slot = 0;
  BlockPred pred;
  Expect expect;
};

struct FtqBlock {
  uint64_t window = 0;
  int start_slot = 0;
  int end_slot = 15;
  int end_type = BR_NONE;
  bool rvc = false;
  int ctx = 0;
  RasCkpt ckpt;
  bool extra_sent = false;
  int extra_slot = -1;
};

struct Covers {
  uint64_t pushes = 0, pops = 0, preds_queue = 0, preds_committed = 0, preds_invalid = 0, ctx_mismatch = 0;
  uint64_t repairs = 0, repair_push = 0, repair_pop = 0, starts_restore = 0, starts_keep = 0;
  uint64_t stale_restore = 0, retired_calls = 0, retired_rets = 0, both_lanes_same = 0, walks = 0;
  uint64_t max_live = 0, cvalid_full = 0, underflow = 0, expects = 0, lap_wraps = 0, top_cleared = 0;
  uint64_t pred_with_retire = 0;
  uint64_t call_as_jump = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, std::string test, uint64_t seed)
      : context_(context), top_(new Vtb_ras(context)), test_(std::move(test)), seed_(seed), rng_(seed) {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->eval();
    thread_ctx_[0] = make_ctx(0, 0, 0);
    thread_ctx_[1] = make_ctx(1, 0, 0);
  }
  ~Bench() { top_->final(); }

  Config cfg;
  ThreadRas ref[kThreads];
  Covers cov;
  uint64_t cycle = 0;
  uint64_t max_cycles = 200000;
  bool failed = false;
  std::string failure;
  std::deque<std::string> recent;
  std::deque<FtqBlock> ftq[kThreads];
  std::deque<BlockSpec> script[kThreads];
  int retire_budget[kThreads] = {0, 0};
  bool hold_grants = false;

  struct Forced {
    bool valid = false;
    bool start = false;
    int index = 0;
    int slot = 0;
    int br_type = BR_NONE;
    bool rvc = false;
    bool taken = false;
    bool ctx_change = false;
    int new_ctx = 0;
  } forced[kThreads];

  static int make_ctx(int tid, int priv, int cid) { return (tid << 5) | (priv << 3) | cid; }

  bool bern(double p) { return p > 0 && std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  uint32_t uniform(uint32_t lo, uint32_t hi) { return std::uniform_int_distribution<uint32_t>(lo, hi)(rng_); }
  uint64_t rand64() { return rng_(); }
  int thread_ctx(int t) const { return thread_ctx_[t]; }
  void set_thread_ctx(int t, int ctx) { thread_ctx_[t] = ctx; }

  bool fail(const std::string& why) {
    if (!failed) {
      failed = true;
      failure = "cycle " + std::to_string(cycle) + ": " + why;
    }
    return false;
  }

  void progress(const std::string& what) {
    printf("ras: %s seed %" PRIu64 " cycle %" PRIu64 ": %s\n", test_.c_str(), seed_, cycle, what.c_str());
    fflush(stdout);
  }

  bool check_widths() {
    top_->eval();
    if (top_->o_width_pred != kBlockPredW) return fail("block_pred_t width");
    if (top_->o_width_ckpt != kRasCkptW) return fail("ras_ckpt_t width");
    if (top_->o_width_repair != kRepairW) return fail("repair_t width");
    return true;
  }

  void reset_state() {
    for (int t = 0; t < kThreads; t++) {
      ref[t].reset();
      ftq[t].clear();
      s1_[t] = PipeBlock();
      s2_[t] = PipeBlock();
      pending_[t] = Repair();
      recovering_[t] = false;
      script[t].clear();
      retire_budget[t] = 0;
    }
    pending_recs_.clear();
    walk_row_ = -1;
  }

  bool reset(int n) {
    for (int i = 0; i < n; i++) {
      randomize_idle_inputs();
      top_->rst_n = 0;
      top_->clk = 0;
      top_->eval();
      top_->clk = 1;
      top_->eval();
      cycle++;
    }
    top_->rst_n = 1;
    reset_state();
    return true;
  }

  void randomize_idle_inputs() {
    top_->i_s2_valid = 0;
    top_->i_s2_tid = rng_() & 1;
    top_->i_s2_ctx = rng_() & 63;
    top_->i_s2_window = rng_() & kWindowMask;
    Bits p(kBlockPredW);
    p.randomize(rng_);
    drive(top_->i_s2_pred, p);
    for (int t = 0; t < kThreads; t++) {
      Bits r(kRepairW);
      r.randomize(rng_);
      r.set(kRepairW - 1, 1, 0);
      drive(t == 0 ? top_->i_repair_0 : top_->i_repair_1, r);
    }
    top_->i_thread_ctx_0 = thread_ctx_[0];
    top_->i_thread_ctx_1 = thread_ctx_[1];
    top_->i_tr_valid = 0;
    top_->i_tr_tid = rng_() & 3;
    top_->i_tr_slot = uint32_t(rng_());
    top_->i_tr_fsn = rng_();
    top_->i_tr_type = rng_() & 63;
    top_->i_tr_rvc = rng_() & 3;
    top_->i_tr_taken = rng_() & 3;
    top_->i_tr_block_end = rng_() & 3;
    top_->i_tr_ras_push = rng_() & 3;
    top_->i_tr_ctx = rng_() & 0xfff;
    fill(top_->i_tr_target);
    fill(top_->i_tr_start_pc);
    fill(top_->i_tr_fill);
    top_->i_walk_active = 0;
    top_->i_walk_row = rng_() & 2047;
  }

  template <std::size_t N>
  void fill(VlWide<N>& port) {
    for (std::size_t i = 0; i < N; i++) port[i] = uint32_t(rng_());
  }

  // Place field v of width w at lane l of a two-lane port
  template <typename P>
  static void set_lane(P& port, int lane, int width, uint64_t v) {
    Bits b = sample(port, 2 * width);
    b.set(lane * width, width, v);
    drive(port, b);
  }

  bool compare_state() {
    for (int t = 0; t < kThreads; t++) {
      RasCkpt d = unpack_ras(sample(t == 0 ? top_->o_ckpt_0 : top_->o_ckpt_1, kRasCkptW));
      if (d != ref[t].s) return fail("thread " + std::to_string(t) + " o_ckpt expected " + ref[t].s.str() + " seen " + d.str());
      uint32_t live = t == 0 ? top_->o_live_0 : top_->o_live_1;
      if (live != ref[t].live_count()) {
        return fail("thread " + std::to_string(t) + " o_live expected " + std::to_string(ref[t].live_count()) + " seen " +
                    std::to_string(live));
      }
    }
    return true;
  }

  BlockPred pred_of(const BlockSpec& b) {
    BlockPred p;
    p.end_type = b.end_type;
    p.end_slot = b.end_type == BR_NONE ? 15 : b.end_slot;
    p.end_rvc = b.end_type == BR_NONE ? false : b.rvc;
    p.taken = b.end_type != BR_NONE && b.end_type != BR_COND ? true : (b.end_type == BR_COND && bern(0.5));
    p.next_pc = rand64() & kPcMask;
    p.hist_cnt = int(rng_() % 3);
    p.hist_dir = int(rng_() & 3);
    return p;
  }

  BlockSpec random_block(int t) {
    BlockSpec b;
    b.window = next_window_[t];
    b.start_slot = next_slot_[t];
    double r = std::uniform_real_distribution<double>(0, 1)(rng_);
    if (r < cfg.w_call) {
      b.end_type = BR_CALL;
    } else if (r < cfg.w_call + cfg.w_icall) {
      b.end_type = BR_ICALL;
    } else if (r < cfg.w_call + cfg.w_icall + cfg.w_ret) {
      b.end_type = BR_RET;
    } else {
      static const int others[] = {BR_NONE, BR_COND, BR_JAL, BR_JALR};
      b.end_type = others[uniform(0, 3)];
    }
    b.end_slot = int(uniform(uint32_t(b.start_slot), 15));
    b.rvc = bern(0.4);
    return b;
  }

  // One clock cycle
  bool step() {
    if (failed) return false;
    if (cycle >= max_cycles) return fail("cycle watchdog expired");
    randomize_idle_inputs();
    top_->rst_n = 1;
    top_->clk = 0;
    top_->eval();
    if (!compare_state()) return false;

    CycleIn in[kThreads];
    std::string line = "c" + std::to_string(cycle);

    // Records accepted in the previous cycle
    std::vector<RetireRec> recs = pending_recs_;
    pending_recs_.clear();
    uint32_t tr_valid = 0, tr_tid = 0, tr_push = 0;
    for (size_t l = 0; l < recs.size(); l++) {
      const RetireRec& r = recs[l];
      tr_valid |= 1u << l;
      tr_tid |= uint32_t(r.tid) << l;
      tr_push |= uint32_t(r.ras_push) << l;
      set_lane(top_->i_tr_slot, int(l), 4, r.slot);
      set_lane(top_->i_tr_type, int(l), 3, r.br_type);
      set_lane(top_->i_tr_rvc, int(l), 1, r.rvc);
      set_lane(top_->i_tr_taken, int(l), 1, r.br_type != BR_NONE && r.br_type != BR_COND ? 1 : rng_() & 1);
      set_lane(top_->i_tr_block_end, int(l), 1, r.block_end);
      set_lane(top_->i_tr_ctx, int(l), kCtxW, r.ctx);
      set_lane(top_->i_tr_start_pc, int(l), kPcW, r.start_pc);
      for (int t = 0; t < kThreads; t++) in[t].rec[l] = r;
      if (is_call(r.br_type)) cov.retired_calls++;
      if (r.br_type == BR_RET) cov.retired_rets++;
      line += " rec" + std::to_string(r.tid) + ":" + br_name(r.br_type);
    }
    top_->i_tr_valid = tr_valid;
    top_->i_tr_tid = tr_tid;
    top_->i_tr_ras_push = tr_push;
    if (recs.size() == 2 && recs[0].tid == recs[1].tid) cov.both_lanes_same++;

    // Repairs of the previous cycle's redirects
    for (int t = 0; t < kThreads; t++) {
      in[t].repair = pending_[t];
      in[t].thread_ctx = thread_ctx_[t];
      pending_[t] = Repair();
      if (in[t].repair.valid) {
        drive(t == 0 ? top_->i_repair_0 : top_->i_repair_1, pack(in[t].repair));
        line += " repair" + std::to_string(t) + (in[t].repair.restore ? "R" : "") + (in[t].repair.apply ? "A" : "");
        if (in[t].repair.apply) line += std::string(":") + br_name(in[t].repair.br_type);
        if (in[t].repair.restore) line += " [" + in[t].repair.ckpt.ras.str() + "]";
      }
    }
    bool recovering_now[kThreads] = {recovering_[0], recovering_[1]};
    recovering_[0] = recovering_[1] = false;

    // Walker
    bool walk_first = false;
    if (walk_row_ >= 0) {
      top_->i_walk_active = 1;
      top_->i_walk_row = uint32_t(walk_row_);
      walk_first = walk_row_ == 0;
      walk_row_ = walk_row_ == 2047 ? -1 : walk_row_ + 1;
      if (walk_first) cov.walks++;
    }
    for (int t = 0; t < kThreads; t++) in[t].walk_first = walk_first;

    // Records accepted in this cycle, presented in the next
    for (int lane = 0; lane < 2; lane++) {
      int first = int(uniform(0, 1));
      for (int i = 0; i < kThreads; i++) {
        int t = (first + i) % kThreads;
        if (ftq[t].empty()) continue;
        if (cfg.scripted ? retire_budget[t] <= 0 : !bern(cfg.p_retire)) continue;
        FtqBlock& b = ftq[t].front();
        RetireRec r;
        r.valid = true;
        r.tid = t;
        r.ctx = b.ctx;
        r.start_pc = (b.window << 4) | uint64_t(b.start_slot);
        if (!b.extra_sent && b.extra_slot >= 0 && b.extra_slot < b.end_slot) {
          // A conditional or plain record inside the block
          r.br_type = bern(0.5) ? BR_COND : BR_NONE;
          r.slot = b.extra_slot;
          r.rvc = bern(0.5);
          b.extra_sent = true;
        } else {
          r.br_type = b.end_type;
          r.slot = b.end_slot;
          r.rvc = b.rvc;
          r.ras_push = is_call(b.end_type);
          r.block_end = true;
          // A predicted call that turns out to be a jump to the same target keeps its push
          if (r.ras_push && bern(cfg.p_call_as_jump)) {
            r.br_type = b.end_type == BR_CALL ? BR_JAL : BR_JALR;
            cov.call_as_jump++;
          }
          ftq[t].pop_front();
          if (cfg.scripted) retire_budget[t]--;
        }
        pending_recs_.push_back(r);
        break;
      }
    }

    // Redirects, after this cycle's records
    bool redirect[kThreads] = {false, false};
    int new_ctx[kThreads] = {thread_ctx_[0], thread_ctx_[1]};
    for (int t = 0; t < kThreads; t++) {
      if ((!cfg.thread1 && t == 1) || recovering_now[t]) continue;
      bool want = forced[t].valid;
      bool allow = !(t == 1 && redirect[0]) || bern(cfg.p_both);
      if (!want && (!allow || cfg.scripted)) continue;
      if (!want && bern(cfg.p_start)) {
        forced[t] = Forced();
        forced[t].valid = true;
        forced[t].start = true;
        forced[t].ctx_change = true;
        forced[t].new_ctx = random_ctx(t);
        want = true;
      }
      if (!want && !ftq[t].empty() && bern(cfg.p_mispredict)) {
        random_redirect(t);
        want = true;
      }
      if (!want) continue;
      redirect[t] = true;
      new_ctx[t] = take_redirect(t, line);
    }

    // s2: the block is written unless its thread is redirected
    int override_tid = -1;
    for (int t = 0; t < kThreads; t++) {
      PipeBlock& b = s2_[t];
      if (!b.valid || redirect[t]) continue;
      top_->i_s2_valid = 1;
      top_->i_s2_tid = t;
      top_->i_s2_ctx = b.ctx;
      top_->i_s2_window = b.window;
      drive(top_->i_s2_pred, pack(b.pred));
      in[t].s2_valid = true;
      in[t].s2_ctx = b.ctx;
      in[t].s2_window = b.window;
      in[t].s2_pred = b.pred;
      if (in[t].repair.valid) return fail("testbench: s2 block beside a repair of its thread");

      // Return-stack prediction of the state at the start of the cycle
      top_->eval();
      Prediction e = ref[t].predict(b.ctx);
      bool dv = top_->o_s2_pred_valid;
      uint64_t dpc = top_->o_s2_pred_pc;
      if (dv != e.valid || (e.valid && dpc != e.pc)) {
        char buf[200];
        snprintf(buf, sizeof buf, "thread %d o_s2_pred expected %s %010llx seen %s %010llx (%s, ctx %02x)", t,
                 e.valid ? "valid" : "invalid", (unsigned long long)e.pc, dv ? "valid" : "invalid",
                 (unsigned long long)dpc, e.from_queue ? "queue top" : e.read ? "committed" : "nothing read", b.ctx);
        return fail(buf);
      }
      if (b.pred.end_type == BR_RET) {
        if (e.valid && e.from_queue) cov.preds_queue++;
        if (e.valid && !e.from_queue) cov.preds_committed++;
        if (!e.valid) cov.preds_invalid++;
        if (!e.valid && e.read) cov.ctx_mismatch++;
        if (e.valid && !recs.empty()) cov.pred_with_retire++;
      }
      if (b.expect.kind != 0) {
        cov.expects++;
        bool ok = b.expect.kind == 1 ? (e.valid && e.pc == b.expect.pc) : !e.valid;
        if (!ok) {
          char buf[200];
          snprintf(buf, sizeof buf, "thread %d return predicted %s %010llx, the program returns to %010llx%s", t,
                   e.valid ? "valid" : "invalid", (unsigned long long)e.pc, (unsigned long long)b.expect.pc,
                   b.expect.kind == 2 ? " (no prediction expected)" : "");
          return fail(buf);
        }
      }
      if (is_call(b.pred.end_type)) cov.pushes++;
      if (b.pred.end_type == BR_RET) cov.pops++;
      line += " s2." + std::to_string(t) + ":" + br_name(b.pred.end_type);

      FtqBlock f;
      f.window = b.window;
      f.start_slot = b.start_slot;
      f.end_slot = b.pred.end_slot;
      f.end_type = b.pred.end_type;
      f.rvc = b.pred.end_rvc;
      f.ctx = b.ctx;
      f.ckpt = ref[t].s;
      f.extra_slot = bern(cfg.p_extra_record) ? int(uniform(uint32_t(b.start_slot), uint32_t(f.end_slot))) : -1;
      ftq[t].push_back(f);
      if (!cfg.scripted && bern(cfg.p_override)) {
        override_tid = t;
        s1_[t] = PipeBlock();
      }
    }

    // s0: grant a thread that may predict
    PipeBlock s0;
    int s0_tid = -1;
    if (!hold_grants && walk_row_ < 0 && !walk_first && (cfg.scripted || bern(cfg.p_s0))) {
      int first = int(uniform(0, 1));
      for (int i = 0; i < kThreads; i++) {
        int t = (first + i) % kThreads;
        if ((!cfg.thread1 && t == 1) || redirect[t] || recovering_now[t] || override_tid == t) continue;
        if (cfg.scripted && script[t].empty()) continue;
        int in_pipe = (s1_[t].valid ? 1 : 0) + (s2_[t].valid ? 1 : 0);
        if (int(ref[t].live_count()) + in_pipe > kLiveLimit) continue;
        int occupancy = int(ftq[t].size()) + (s1_[t].valid ? 1 : 0);
        if (occupancy >= cfg.share) continue;
        BlockSpec spec = cfg.scripted ? script[t].front() : random_block(t);
        if (cfg.scripted) script[t].pop_front();
        s0.valid = true;
        s0.ctx = thread_ctx_[t];
        s0.window = spec.window;
        s0.start_slot = spec.start_slot;
        s0.pred = pred_of(spec);
        s0.expect = spec.expect;
        s0_tid = t;
        break;
      }
    }

    // Clock the design
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    if (context_->gotError()) return fail("design assertion failed");

    // Scoreboard
    for (int t = 0; t < kThreads; t++) {
      bool was_valid = ref[t].s.top_valid;
      uint32_t old_alloc = ref[t].s.alloc;
      step_thread(t, in[t]);
      if (ref[t].live_count() > cov.max_live) cov.max_live = ref[t].live_count();
      if (ref[t].cvalid == 32) cov.cvalid_full++;
      if (ref[t].s.alloc < old_alloc && !in[t].repair.valid) cov.lap_wraps++;
      if (was_valid && !ref[t].s.top_valid && !in[t].s2_valid && !in[t].repair.valid) cov.top_cleared++;
    }

    // Pipeline and contexts
    for (int t = 0; t < kThreads; t++) {
      thread_ctx_[t] = new_ctx[t];
      if (redirect[t] || override_tid == t) {
        s1_[t] = PipeBlock();
        s2_[t] = PipeBlock();
        continue;
      }
      s2_[t] = s1_[t];
      s1_[t] = PipeBlock();
    }
    if (s0_tid >= 0) {
      s1_[s0_tid] = s0;
      next_window_[s0_tid] = s0.pred.next_pc >> 4;
      next_slot_[s0_tid] = int(s0.pred.next_pc & 15);
    }

    recent.push_back(line);
    if (recent.size() > 10) recent.pop_front();
    cycle++;
    return true;
  }

  void step_thread(int t, const CycleIn& in) {
    if (in.repair.valid && in.repair.restore && in.repair.ckpt.ras.top_valid) {
      // A restored top that retired pushes left behind
      ThreadRas probe = ref[t];
      for (int l = 0; l < 2; l++) {
        if (in.rec[l].valid && in.rec[l].tid == t) probe.retire(in.rec[l]);
      }
      probe.s = in.repair.ckpt.ras;
      if (!probe.live(in.repair.ckpt.ras.top)) cov.stale_restore++;
    }
    if (in.s2_valid && in.s2_pred.end_type == BR_RET && ref[t].s.depth == 0) cov.underflow++;
    rasref::step(ref[t], t, in);
  }

  bool run(uint64_t n) { return chj_tb::run_cycles(*this, n); }

  // Run until the scripts are used up and the pipelines are empty
  bool run_script(uint64_t limit = 5000) {
    for (uint64_t i = 0; i < limit; i++) {
      bool busy = false;
      for (int t = 0; t < kThreads; t++) busy |= !script[t].empty() || s1_[t].valid || s2_[t].valid;
      if (!busy) return true;
      if (!step()) return false;
    }
    return fail("watchdog: script not done");
  }

  bool retire_all(int t, uint64_t limit = 5000) {
    for (uint64_t i = 0; i < limit; i++) {
      retire_budget[t] = int(ftq[t].size());
      if (ftq[t].empty() && pending_recs_.empty()) {
        retire_budget[t] = 0;
        return step();
      }
      if (!step()) return false;
    }
    return fail("watchdog: retire not done");
  }

  bool retire_n(int t, int n) {
    retire_budget[t] = n;
    for (int i = 0; i < 5000 && retire_budget[t] > 0; i++) {
      if (ftq[t].empty()) return fail("testbench: nothing to retire");
      if (!step()) return false;
    }
    return step();
  }

  bool walk() {
    hold_grants = true;
    for (int t = 0; t < kThreads; t++) {
      if (!ftq[t].empty()) return fail("testbench: walk with blocks in flight");
    }
    walk_row_ = 0;
    for (int i = 0; i < 2048; i++) {
      if (!step()) return false;
    }
    hold_grants = false;
    return true;
  }

  int random_ctx(int t) {
    int cid = int(uniform(0, uint32_t(cfg.contexts - 1)));
    int priv = bern(0.2) ? 1 : 0;
    return make_ctx(t, priv, cid);
  }

  void random_redirect(int t) {
    Forced& f = forced[t];
    f = Forced();
    f.valid = true;
    f.index = int(uniform(0, uint32_t(ftq[t].size() - 1)));
    const FtqBlock& b = ftq[t][f.index];
    f.slot = int(uniform(uint32_t(b.start_slot), uint32_t(b.end_slot)));
    double r = std::uniform_real_distribution<double>(0, 1)(rng_);
    f.br_type = r < 0.3 ? BR_CALL : r < 0.4 ? BR_ICALL : r < 0.65 ? BR_RET : int(uniform(0, 3));
    f.rvc = bern(0.4);
    f.taken = f.br_type == BR_NONE ? false : f.br_type == BR_COND ? bern(0.5) : true;
    f.ctx_change = bern(cfg.p_ctx_change);
    if (f.ctx_change) f.new_ctx = random_ctx(t);
  }

  // Apply a redirect and schedule its repair; returns the thread's context after it
  int take_redirect(int t, std::string& line) {
    Forced f = forced[t];
    forced[t] = Forced();
    Repair r;
    r.valid = true;
    if (f.start) {
      r.restore = !ftq[t].empty();
      if (r.restore) {
        r.ckpt.ras = ftq[t].front().ckpt;
        r.ckpt.window = ftq[t].front().window;
      }
      ftq[t].clear();
      if (r.restore) {
        cov.starts_restore++;
      } else {
        cov.starts_keep++;
      }
      line += " start" + std::to_string(t);
    } else {
      FtqBlock& b = ftq[t][f.index];
      b.end_slot = f.slot;
      b.end_type = f.br_type;
      b.rvc = f.rvc;
      if (b.extra_slot >= f.slot) b.extra_slot = -1;
      r.restore = true;
      r.apply = true;
      r.ckpt.ras = b.ckpt;
      r.ckpt.window = b.window;
      r.slot = f.slot;
      r.br_type = f.br_type;
      r.rvc = f.rvc;
      r.taken = f.taken;
      ftq[t].resize(f.index + 1);
      cov.repairs++;
      if (is_call(f.br_type)) cov.repair_push++;
      if (f.br_type == BR_RET) cov.repair_pop++;
      line += " mis" + std::to_string(t) + "@" + std::to_string(f.slot) + ":" + br_name(f.br_type);
    }
    // Noise in the fields the return stack does not use
    r.new_pc = rand64() & kPcMask;
    r.ckpt.cond_cnt = int(rng_() & 3);
    r.ckpt.cond_dir = int(rng_() & 3);
    r.ckpt.hist.ptr = uint32_t(rng_() & 511);
    r.ckpt.hist.phr = rng_();
    if (!r.apply) {
      r.slot = int(rng_() & 15);
      r.br_type = int(rng_() % 7);
    }
    if (!r.restore) {
      r.ckpt.ras.top = uint32_t(rng_() & 63);
      r.ckpt.ras.alloc = uint32_t(rng_() & 63);
      r.ckpt.window = rng_() & kWindowMask;
    }
    pending_[t] = r;
    recovering_[t] = true;
    s1_[t] = PipeBlock();
    next_window_[t] = rand64() & kWindowMask;
    next_slot_[t] = int(rng_() & 15);
    return f.ctx_change ? f.new_ctx : thread_ctx_[t];
  }

  std::string recent_text() const {
    std::string s;
    for (const auto& l : recent) s += "  " + l + "\n";
    return s;
  }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vtb_ras> top_;
  std::string test_;
  uint64_t seed_;
  std::mt19937_64 rng_;
  PipeBlock s1_[kThreads], s2_[kThreads];
  Repair pending_[kThreads];
  bool recovering_[kThreads] = {false, false};
  std::vector<RetireRec> pending_recs_;
  int thread_ctx_[kThreads];
  int walk_row_ = -1;
  uint64_t next_window_[kThreads] = {0x4000, 0x9000};
  int next_slot_[kThreads] = {0, 0};
};

}  // namespace

namespace {

bool need(Bench& b, uint64_t value, const char* what) {
  if (value > 0) return true;
  return b.fail(std::string("cover point not reached: ") + what);
}

// Program helpers for the directed tests: windows of the caller, callee and leaf
struct Program {
  Bench& b;
  int t;
  explicit Program(Bench& bench, int tid) : b(bench), t(tid) {}

  void block(uint64_t window, int start, int type, int end, bool rvc, Expect e = Expect()) {
    BlockSpec s;
    s.window = window;
    s.start_slot = start;
    s.end_type = type;
    s.end_slot = end;
    s.rvc = rvc;
    s.expect = e;
    b.script[t].push_back(s);
  }
  // A call block, returns its return address
  uint64_t call(uint64_t window, int slot, bool rvc = false, int type = BR_CALL) {
    block(window, 0, type, slot, rvc);
    return return_address(window, slot, rvc);
  }
  void ret(uint64_t window, int slot, uint64_t expect_pc) {
    Expect e;
    e.kind = 1;
    e.pc = expect_pc;
    block(window, 0, BR_RET, slot, true, e);
  }
  void ret_none(uint64_t window, int slot) {
    Expect e;
    e.kind = 2;
    block(window, 0, BR_RET, slot, true, e);
  }
  void plain(uint64_t window) { block(window, 0, BR_NONE, 15, false); }
};

void directed(Bench& b) {
  b.cfg.scripted = true;
  b.cfg.p_override = 0;
  b.cfg.p_call_as_jump = 0;
}

// Design-review row 2: a call's push retires while it is the top, then a leaf is called n times
bool row2_leaf_loop(Bench& b, int leaf_calls, int t) {
  Program p(b, t);
  uint64_t ra_a = p.call(0x1000 + t, 3);
  if (!b.run_script() || !b.retire_all(t)) return false;
  for (int i = 0; i < leaf_calls; i++) {
    uint64_t ra_leaf = p.call(0x2000, 6, i & 1);
    p.ret(0x3000, 2, ra_leaf);
    if (!b.run_script()) return false;
    if (i % 3 == 2 && !b.retire_all(t)) return false;
  }
  p.ret(0x2000, 12, ra_a);
  if (!b.run_script() || !b.retire_all(t)) return false;
  return true;
}

bool test_row2_leaf(Bench& b) {
  directed(b);
  b.progress("call retired as top, 40 leaf calls, return");
  if (!row2_leaf_loop(b, 40, 0)) return false;
  b.progress("the same with 70 leaf calls, past the lap of the queue pointers");
  if (!row2_leaf_loop(b, 70, 0)) return false;
  b.progress("the same on thread 1");
  if (!row2_leaf_loop(b, 40, 1)) return false;
  return need(b, b.cov.preds_committed, "return predicted from the committed stack") &&
         need(b, b.cov.top_cleared, "top cleared when its push retired");
}

// Design-review row 2 with a mispredict pending: the checkpoint's top was left behind by retired
// pushes
bool test_row2_repair(Bench& b) {
  directed(b);
  b.cfg.share = 64;
  const int t = 0;
  Program p(b, t);
  for (int variant = 0; variant < 4; variant++) {
    b.progress("checkpoint top left behind, variant " + std::to_string(variant));
    // Block B in the callee keeps a checkpoint whose top is A's entry, then A retires
    uint64_t ra_a = p.call(0x1100, 5);
    p.plain(0x2100);
    if (!b.run_script() || !b.retire_n(t, 1)) return false;
    int leaves = variant == 3 ? 28 : 12 + 4 * variant;
    for (int i = 0; i < leaves; i++) {
      uint64_t ra_leaf = p.call(0x2200, 4);
      p.ret(0x3200, 1, ra_leaf);
    }
    if (!b.run_script()) return false;
    if (b.ftq[t].empty()) return b.fail("testbench: block B not in flight");
    // Mispredict at (B, k)
    auto& f = b.forced[t];
    f = Bench::Forced();
    f.valid = true;
    f.index = 0;
    f.slot = 7;
    f.br_type = variant == 1 ? BR_CALL : variant == 2 ? BR_ICALL : BR_NONE;
    f.taken = variant == 1 || variant == 2;
    f.rvc = variant == 2;
    if (!b.run(2)) return false;
    if (variant == 1 || variant == 2) {
      uint64_t ra_b = return_address(0x2100, 7, variant == 2);
      p.ret(0x3300, 3, ra_b);
    }
    p.ret(0x2100, 14, ra_a);
    if (!b.run_script() || !b.retire_all(t)) return false;
  }
  return need(b, b.cov.stale_restore, "restored checkpoint top that is no longer live") &&
         need(b, b.cov.repair_push, "repair with a push at k");
}

// Design-review row 4: a call block in s2 and its callee's return in the next cycle
bool test_back_to_back(Bench& b) {
  directed(b);
  for (int t = 0; t < kThreads; t++) {
    Program p(b, t);
    for (int i = 0; i < 200; i++) {
      uint64_t ra = p.call(0x5000 + uint64_t(i % 7), int(i % 16), i & 1, (i % 5) == 0 ? BR_ICALL : BR_CALL);
      p.ret(0x6000, int(i % 9), ra);
      if (i % 4 == 3) {
        if (!b.run_script()) return false;
        b.retire_budget[t] = int(b.ftq[t].size());
      }
    }
    if (!b.run_script() || !b.retire_all(t)) return false;
  }
  b.progress("back-to-back call and return blocks on both threads");
  return need(b, b.cov.preds_queue, "return predicted from the queue");
}

// Recursion 40 deep, then 40 returns: the innermost 32 are predicted, the outer 8 are not
bool test_deep_recursion(Bench& b) {
  directed(b);
  const int t = 0;
  Program p(b, t);
  for (int round = 0; round < 3; round++) {
    std::vector<uint64_t> ras;
    uint64_t outer = p.call(0x7000, 2);
    for (int d = 0; d < 40; d++) {
      ras.push_back(p.call(0x7100, 9, d & 1));
      if (!b.run_script()) return false;
      if (d % 4 == 3 || round == 1) {
        if (!b.retire_all(t)) return false;
      }
    }
    if (!b.retire_all(t)) return false;
    for (int d = 39; d >= 0; d--) {
      if (d >= 8) {
        p.ret(0x7200, 4, ras[d]);
      } else {
        p.ret_none(0x7200, 4);
      }
      if (!b.run_script()) return false;
      // Round 2 leaves up to 24 returns unretired
      if ((round != 2 || d % 24 == 0) && !b.retire_all(t)) return false;
    }
    (void)outer;
    // The outermost frame was pushed first and was overwritten too
    p.ret_none(0x7000, 8);
    if (!b.run_script() || !b.retire_all(t)) return false;
    b.progress("recursion round " + std::to_string(round) + " done");
  }
  return need(b, b.cov.cvalid_full, "committed stack full");
}

// Returns on an empty stack, then calls again
bool test_underflow(Bench& b) {
  directed(b);
  const int t = 1;
  Program p(b, t);
  for (int i = 0; i < 5; i++) p.ret_none(0x8000 + uint64_t(i), 3);
  if (!b.run_script() || !b.retire_all(t)) return false;
  uint64_t ra = p.call(0x8100, 1);
  p.ret(0x8200, 5, ra);
  p.ret_none(0x8300, 6);
  if (!b.run_script() || !b.retire_all(t)) return false;
  b.progress("returns below the bottom of the stack");
  return need(b, b.cov.underflow, "return at depth 0");
}

// Fill the queue to the live limit with calls that do not retire
bool test_overflow(Bench& b) {
  directed(b);
  const int t = 0;
  Program p(b, t);
  std::vector<uint64_t> ras;
  for (int i = 0; i < 45; i++) ras.push_back(p.call(0x9000 + uint64_t(i), 3));
  for (int i = 0; i < 200 && !b.script[t].empty(); i++) {
    if (!b.step()) return false;
  }
  b.progress("queue held at " + std::to_string(b.ref[t].live_count()) + " live entries");
  if (b.ref[t].live_count() > 32) return b.fail("more than 32 live entries");
  if (b.script[t].empty()) return b.fail("testbench: the live limit did not stop prediction");
  if (!b.retire_all(t)) return false;
  if (!b.run_script()) return false;
  if (!b.retire_all(t)) return false;
  for (int i = 44; i >= 13; i--) {
    p.ret(0xa000, 2, ras[i]);
    if (i % 16 == 0 && (!b.run_script() || !b.retire_all(t))) return false;
  }
  p.ret_none(0xa000, 2);
  if (!b.run_script() || !b.retire_all(t)) return false;
  return need(b, b.cov.max_live >= 30 ? 1 : 0, "30 live entries");
}

// A clean walk drops the committed stack
bool test_walk(Bench& b) {
  directed(b);
  Program p0(b, 0), p1(b, 1);
  uint64_t a = p0.call(0xb000, 4);
  uint64_t c = p1.call(0xb100, 5);
  if (!b.run_script() || !b.retire_all(0) || !b.retire_all(1)) return false;
  b.progress("clean walk with both stacks holding entries");
  if (!b.walk()) return false;
  p0.ret_none(0xb200, 1);
  p1.ret_none(0xb300, 1);
  if (!b.run_script() || !b.retire_all(0) || !b.retire_all(1)) return false;
  uint64_t d = p0.call(0xb400, 6);
  p0.ret(0xb500, 2, d);
  if (!b.run_script() || !b.retire_all(0)) return false;
  (void)a;
  (void)c;
  return need(b, b.cov.walks, "clean walk");
}

// A return in another context makes no prediction
bool test_context(Bench& b) {
  directed(b);
  const int t = 0;
  Program p(b, t);
  p.call(0xc000, 2);
  if (!b.run_script()) return false;
  b.set_thread_ctx(t, Bench::make_ctx(t, 0, 3));
  p.ret_none(0xc100, 9);
  if (!b.run_script() || !b.retire_all(t)) return false;
  b.set_thread_ctx(t, Bench::make_ctx(t, 0, 0));
  uint64_t ra = p.call(0xc200, 2);
  if (!b.run_script() || !b.retire_all(t)) return false;
  b.set_thread_ctx(t, Bench::make_ctx(t, 1, 0));
  p.ret_none(0xc300, 4);
  if (!b.run_script() || !b.retire_all(t)) return false;
  b.set_thread_ctx(t, Bench::make_ctx(t, 0, 0));
  uint64_t ra2 = p.call(0xc400, 2);
  p.ret(0xc500, 4, ra2);
  if (!b.run_script() || !b.retire_all(t)) return false;
  (void)ra;
  b.progress("returns in another context");
  return need(b, b.cov.ctx_mismatch, "entry of another context");
}

bool test_random(Bench& b) {
  b.progress("random calls, returns and redirects on both threads");
  if (!b.run(60000)) return false;
  return need(b, b.cov.repair_push, "repair push") && need(b, b.cov.repair_pop, "repair pop") &&
         need(b, b.cov.preds_queue, "queue prediction") && need(b, b.cov.preds_committed, "committed prediction") &&
         need(b, b.cov.starts_restore, "start restore") && need(b, b.cov.starts_keep, "start keep") &&
         need(b, b.cov.both_lanes_same, "two records of one thread") &&
         need(b, b.cov.pred_with_retire, "prediction beside a retire") &&
         need(b, b.cov.call_as_jump, "pushed call retired as a jump");
}

bool test_random_deep(Bench& b) {
  b.cfg.w_call = 0.45;
  b.cfg.w_ret = 0.15;
  b.cfg.p_mispredict = 0.03;
  b.cfg.p_retire = 0.7;
  b.progress("call-heavy random traffic");
  if (!b.run(60000)) return false;
  b.cfg.w_call = 0.15;
  b.cfg.w_ret = 0.45;
  b.progress("return-heavy random traffic");
  if (!b.run(60000)) return false;
  b.cfg.w_call = 0.8;
  b.cfg.w_ret = 0.1;
  b.cfg.p_retire = 0.04;
  b.cfg.thread1 = false;
  b.cfg.share = 64;
  b.cfg.p_mispredict = 0.01;
  b.progress("slow retire, queue at the live limit");
  if (!b.run(40000)) return false;
  return need(b, b.cov.max_live >= 30 ? 1 : 0, "30 live entries") &&
         need(b, b.cov.cvalid_full, "committed stack full") && need(b, b.cov.lap_wraps, "allocation pointer lap") &&
         need(b, b.cov.underflow, "return at depth 0") && need(b, b.cov.stale_restore, "stale checkpoint top");
}

bool test_random_walks(Bench& b) {
  for (int i = 0; i < 6; i++) {
    if (!b.run(8000)) return false;
    // Drain and walk
    b.hold_grants = true;
    double p = b.cfg.p_mispredict;
    double s = b.cfg.p_start;
    b.cfg.p_mispredict = 0;
    b.cfg.p_start = 0;
    if (!b.run(8)) return false;
    for (int t = 0; t < kThreads; t++) {
      if (!b.retire_all(t)) return false;
    }
    b.progress("clean walk " + std::to_string(i));
    if (!b.walk()) return false;
    b.cfg.p_mispredict = p;
    b.cfg.p_start = s;
  }
  return need(b, b.cov.walks, "clean walk");
}

bool test_reset_mid(Bench& b) {
  for (int i = 0; i < 5; i++) {
    if (!b.run(4000 + 700 * i)) return false;
    b.progress("reset in mid-traffic");
    b.reset(1 + i);
  }
  return b.run(4000);
}

bool test_random_init(Bench& b) { return b.run(30000); }

bool test_soak(Bench& b) {
  for (int phase = 0; phase < 8; phase++) {
    b.cfg.p_s0 = 0.5 + 0.06 * phase;
    b.cfg.p_override = 0.04 * (phase % 4);
    b.cfg.p_mispredict = 0.01 * (1 + phase % 5);
    b.cfg.p_start = 0.001 * (phase % 3);
    b.cfg.p_retire = 0.3 + 0.08 * phase;
    b.cfg.w_call = 0.15 + 0.05 * (phase % 5);
    b.cfg.w_ret = 0.45 - 0.05 * (phase % 5);
    b.cfg.contexts = 1 + phase % 3;
    b.progress("phase " + std::to_string(phase));
    if (!b.run(40000)) return false;
    if (phase == 5) b.reset(2);
  }
  return true;
}

struct TestEntry {
  const char* name;
  bool (*run)(Bench&);
  uint64_t max_cycles;
};

const TestEntry kTests[] = {
    {"row2_leaf", test_row2_leaf, 20000},       {"row2_repair", test_row2_repair, 20000},
    {"back_to_back", test_back_to_back, 20000}, {"deep_recursion", test_deep_recursion, 40000},
    {"underflow", test_underflow, 5000},        {"overflow", test_overflow, 5000},
    {"walk", test_walk, 10000},                 {"context", test_context, 5000},
    {"random", test_random, 70000},             {"random_deep", test_random_deep, 170000},
    {"random_walks", test_random_walks, 80000}, {"reset_mid", test_reset_mid, 40000},
    {"random_init", test_random_init, 40000},   {"soak", test_soak, 400000},
};

}  // namespace

int main(int argc, char** argv) {
  auto run = [](Bench& bench, const TestEntry& entry) {
    return bench.check_widths() && bench.reset(3) && entry.run(bench) && !bench.failed;
  };
  auto report = [](Bench& bench, const TestEntry& entry, uint64_t seed, bool ok) {
    const Covers& c = bench.cov;
    printf("ras: %s seed %" PRIu64 " cycles %" PRIu64 " pushes %" PRIu64 " pops %" PRIu64
           " predictions queue/committed/none %" PRIu64 "/%" PRIu64 "/%" PRIu64 " context misses %" PRIu64
           " repairs %" PRIu64 " (push %" PRIu64 ", pop %" PRIu64 ") starts %" PRIu64 "/%" PRIu64
           " stale tops %" PRIu64 " retired calls/returns %" PRIu64 "/%" PRIu64 " max live %" PRIu64
           " underflows %" PRIu64 " walks %" PRIu64 " program checks %" PRIu64 "\n",
           entry.name, seed, bench.cycle, c.pushes, c.pops, c.preds_queue, c.preds_committed, c.preds_invalid,
           c.ctx_mismatch, c.repairs, c.repair_push, c.repair_pop, c.starts_restore, c.starts_keep, c.stale_restore,
           c.retired_calls, c.retired_rets, c.max_live, c.underflow, c.walks, c.expects);
    return ok;
  };
  auto dump = [](Bench& bench) { printf("ras: last cycles\n%s", bench.recent_text().c_str()); };
  return chj_tb::run_test<Bench>("ras", kTests, argc, argv, run, report, dump);
}
