// FTQ unit testbench

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <set>
#include <string>

#include <verilated.h>

#include "Vtb_ftq.h"
#include "ftq_model.h"
#include "tb_main.h"

using namespace ftq;

namespace {

// Redirect target choices
enum Target : int { TGT_RANDOM = 0, TGT_HEAD, TGT_PRESENTED, TGT_ISSUE, TGT_LAST, TGT_REPLAY, TGT_COUNT };

struct Config {
  double p_ready = 0.8;
  double p_stall = 0.05;
  double p_write = 0.7;
  double p_retire = 0.5;
  double p_block_end = 0.5;
  double p_pd = 0.01;
  double p_ex = 0.01;
  double w_mispredict = 1.0;
  double w_replay = 0.3;
  double w_start = 0.05;
  double p_pair = 0.0;
  double p_bad = 0.0;
  double p_t1_single = 0.0;
  double p_replay_ahead = 0.0;
  double p_retire_unsent = 0.0;
  double p_burst = 0.0;
  double p_start_bad_pd = 0.0;
  double w_target[TGT_COUNT] = {1, 0, 0, 0, 0, 0};
};

Config quiet_config() {
  Config c;
  c.p_ready = 0;
  c.p_stall = 0;
  c.p_write = 0;
  c.p_retire = 0;
  c.p_pd = 0;
  c.p_ex = 0;
  return c;
}

Config drain_config() {
  Config c = quiet_config();
  c.p_ready = 1;
  c.p_retire = 1;
  c.p_block_end = 0.6;
  return c;
}

struct Proj {
  uint16_t head = 0;
  bool last_valid = false;
  uint32_t last_slot = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, std::string test, uint64_t seed)
      : context_(context), top_(new Vtb_ftq(context)), test_(std::move(test)), seed_(seed), rng_(seed) {
    static_assert(sizeof(top_->i_wr_meta) == sizeof(uint32_t) * kMetaWords, "meta_t width");
    static_assert(sizeof(top_->i_wr_ckpt) == sizeof(uint32_t) * kCkptWords, "ckpt_t width");
    top_->clk = 0;
    top_->rst_n = 0;
    top_->eval();
  }
  ~Bench() { top_->final(); }

  Config cfg;
  int mode = MODE_SINGLE;
  Model model;
  uint64_t cycle = 0;
  uint64_t max_cycles = 100000;
  bool failed = false;
  std::string failure;
  std::function<void(Inputs&)> hook;
  std::function<void(Inputs&)> every;

  const std::string& test() const { return test_; }
  uint64_t seed() const { return seed_; }

  bool bern(double p) { return p > 0 && std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  uint64_t rand64() { return rng_(); }
  uint32_t uniform(uint32_t lo, uint32_t hi) {
    return std::uniform_int_distribution<uint32_t>(lo, hi)(rng_);
  }
  bool active(int t) const { return mode == MODE_SHARED || t == 0; }
  uint16_t transferred_end(int t) const { return transferred_[t]; }

  // Run one clock cycle
  bool step(bool rst_n = true) {
    if (failed) return false;
    if (cycle >= max_cycles) return fail("cycle watchdog expired");
    Inputs in = generate(rst_n);
    if (every && rst_n) every(in);
    if (hook) {
      auto h = hook;
      hook = nullptr;
      h(in);
    }
    if (!rst_n) in.rst_n = false;

    // The isolation unit marks every start as a context change
    if (in.ex.valid && in.ex.kind == KIND_START) in.ex_ctx_change = true;

    Plan p = model.plan(in);

    // Drop the s2 write that a same-cycle redirect of its thread squashes, as the pipe does, and
    // the write in the next cycle, whose block the redirect squashed in s1
    if (in.rst_n && in.wr.valid && p.squashes_pipe(in, in.wr.tid)) in.wr.valid = false;
    if (in.rst_n && in.wr.valid && model.rep_cur[in.wr.tid].valid) in.wr.valid = false;

    // Cache-slot arbiter
    in.grant_valid = false;
    if (in.rst_n) {
      bool slot_free = !model.stage.valid || in.fetch_ready;
      bool eligible[kThreads];
      // Choose a block that a record of the same cycle frees only when no redirect of its thread comes too
      for (int t = 0; t < kThreads; t++) {
        eligible[t] = slot_free && model.cache_ready(t) && !in.stall[t] && (in.mode == MODE_SHARED || t == 0) &&
                      (model.inflight(t, model.th[t].issue, p.head_after[t]) || !p.moves_issue(in, t));
        // A replay younger than the pending one in the cycle that chooses the pending block is left open
        const ThreadState& s = model.th[t];
        if (p.winner[t] >= 0 && s.replay_pending && s.issue == s.replay_fsn) {
          const RedirectIn& r = p.winner[t] == SRC_PREDECODE ? in.pd : in.ex;
          if (r.kind == KIND_REPLAY && age(r.fsn, p.head_after[t]) > age(s.replay_fsn, p.head_after[t])) {
            eligible[t] = false;
          }
        }
      }
      if (eligible[0] && eligible[1]) {
        in.grant_valid = true;
        in.grant_tid = rr_last_ == 0 ? 1 : 0;
        rr_last_ = in.grant_tid;
      } else if (eligible[0] || eligible[1]) {
        in.grant_valid = true;
        in.grant_tid = eligible[0] ? 0 : 1;
      }
    }

    log_inputs(in);
    snapshot(in);
    drive(in);
    top_->clk = 0;
    top_->eval();
    if (context_->gotError()) return fail("design assertion failed");

    bool transfer = model.stage.valid && in.fetch_ready && in.rst_n;
    FetchReq transferred = model.stage.req;
    Expected e = model.step(in, p);
    if (!model.fault.empty()) return fail(model.fault);
    if (!compare(e)) return false;
    track_invariant(in, e);

    top_->clk = 1;
    top_->eval();
    if (context_->gotError()) return fail("design assertion failed at the clock edge ending this cycle");

    // Testbench view of what the cache has received
    if (!in.rst_n) {
      transferred_[0] = transferred_[1] = 0;
      passed_[0].clear();
      passed_[1].clear();
      rr_last_ = 1;
    } else {
      if (transfer) transferred_[transferred.tid] = uint16_t(transferred.fsn + 1);

      // A block that issue passed without sending counts as received, the core holds it already
      for (int t = 0; t < kThreads; t++) {
        if (model.passed[t]) passed_[t].insert(model.passed_fsn[t]);
      }

      // Blocks retired before they were sent count as received; the FSN distances here stay far
      // below 2^15, so the sign of the difference tells behind head from past tail
      for (int t = 0; t < kThreads; t++) {
        if (int16_t(uint16_t(transferred_[t] - model.th[t].head)) < 0) transferred_[t] = model.th[t].head;
      }

      // Squashed and replayed blocks go out again
      for (int t = 0; t < kThreads; t++) {
        if (p.winner[t] < 0) continue;
        const RedirectIn& r = p.winner[t] == SRC_PREDECODE ? in.pd : in.ex;
        uint16_t head = model.th[t].head;
        uint16_t limit = r.kind == KIND_MISPREDICT ? uint16_t(r.fsn + 1)
                         : r.kind == KIND_REPLAY   ? r.fsn
                                                   : head;
        if (age(limit, head) < age(transferred_[t], head)) transferred_[t] = limit;
        if (r.kind == KIND_REPLAY) {
          for (auto it = passed_[t].begin(); it != passed_[t].end();) {
            if (age(*it, head) >= age(r.fsn, head) && !(model.passed[t] && *it == model.passed_fsn[t])) {
              it = passed_[t].erase(it);
            } else {
              ++it;
            }
          }
        }
      }
      for (int t = 0; t < kThreads; t++) {
        for (auto it = passed_[t].begin(); it != passed_[t].end();) {
          if (!model.inflight(t, *it, model.th[t].head)) {
            it = passed_[t].erase(it);
          } else {
            ++it;
          }
        }
        while (passed_[t].count(transferred_[t])) transferred_[t]++;
      }
    }
    // A block that the rules say is never sent again
    if (forbid_valid && model.stage.valid && model.stage.req.tid == forbid_tid && model.stage.req.fsn == forbid_fsn &&
        !forbid_seen_) {
      forbid_seen_ = true;
      return fail("block " + std::to_string(forbid_fsn) + " of thread " + std::to_string(forbid_tid) +
                  " presented again after a mispredict below its pending replay");
    }
    cycle++;
    if (cycle % 50000 == 0) progress("running");
    return true;
  }

  // Fail when this block is presented
  bool forbid_valid = false;
  int forbid_tid = 0;
  uint16_t forbid_fsn = 0;

  bool run(uint64_t n) { return chj_tb::run_cycles(*this, n); }

  bool run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
    for (uint64_t i = 0; i < limit; i++) {
      if (done()) return true;
      if (!step()) return false;
    }
    if (done()) return true;
    return fail(std::string("watchdog: no ") + what + " within " + std::to_string(limit) + " cycles");
  }

  // Stop new work and retire everything in flight
  bool drain() {
    Config saved = cfg;
    cfg = drain_config();
    uint64_t last_progress = cycle;
    uint64_t marks = model.cov.transfers + model.cov.records;
    while (!model.empty() || model.stage.valid) {
      if (!step()) return false;
      uint64_t now = model.cov.transfers + model.cov.records;
      if (now != marks) {
        marks = now;
        last_progress = cycle;
      }
      if (cycle - last_progress > 2000) return fail("watchdog: drain made no progress for 2000 cycles");
    }
    cfg = quiet_config();
    if (!run(3)) return false;
    cfg = saved;
    return check_ledger();
  }

  bool switch_mode(int new_mode) {
    if (!model.empty()) return fail("testbench: mode switch with a non-empty FTQ");
    Config saved = cfg;
    cfg = quiet_config();
    if (!run(2)) return false;
    mode = new_mode;
    if (!run(2)) return false;
    cfg = saved;
    return true;
  }

  bool reset(int cycles) {
    discarded_ += live_blocks();
    for (const auto& tr : model.tr_cur) {
      if (tr.valid && tr.rec.block_end) discarded_++;
    }
    for (int i = 0; i < cycles; i++) {
      if (!step(false)) return false;
    }
    mode = MODE_SINGLE;
    for (int t = 0; t < kThreads; t++) dut_end_next_[t] = 0;
    return true;
  }

  bool fail(const std::string& why) {
    if (failed) return false;
    failed = true;
    char head[200];
    snprintf(head, sizeof head, "test %s seed %" PRIu64 " cycle %" PRIu64 ": ", test_.c_str(), seed_, cycle);
    failure = head + why;
    return false;
  }

  void progress(const char* what) const {
    const Covers& c = model.cov;
    printf("ftq: %s %s cycle %" PRIu64 " writes %" PRIu64 " transfers %" PRIu64 " retired %" PRIu64
           " squashed %" PRIu64 "\n",
           test_.c_str(), what, cycle, c.writes, c.transfers, c.retired_blocks, c.squashed_blocks);
    fflush(stdout);
  }

  std::string state_dump() const {
    std::string s = saved_state_;
    for (const auto& b : dump_blocks_) s += b;
    return s;
  }

  std::string recent_inputs() const {
    std::string s;
    for (const auto& line : input_log_) s += "  " + line + "\n";
    return s;
  }

  bool check_ledger() {
    uint64_t accounted = dut_retired_ + model.cov.squashed_blocks + discarded_ + live_blocks();
    if (model.cov.writes != accounted) {
      return fail("block ledger: " + std::to_string(model.cov.writes) + " written but " +
                  std::to_string(accounted) + " retired, squashed or in flight");
    }
    return true;
  }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vtb_ftq> top_;
  std::string test_;
  uint64_t seed_;
  std::mt19937_64 rng_;
  int rr_last_ = 1;
  uint16_t transferred_[kThreads] = {0, 0};
  std::set<uint16_t> passed_[kThreads];
  bool forbid_seen_ = false;
  uint16_t dut_end_next_[kThreads] = {0, 0};
  uint64_t dut_retired_ = 0;
  uint64_t discarded_ = 0;
  std::deque<std::string> input_log_;

  uint64_t live_blocks() const { return model.occupancy(0) + model.occupancy(1); }

  void random_words(Words& w, int bits) {
    for (auto& x : w) x = uint32_t(rand64());
    int spare = int(w.size()) * 32 - bits;
    if (spare > 0) w.back() &= (uint32_t(1) << (32 - spare)) - 1;
  }

  uint32_t random_priv() {
    static const uint32_t privs[3] = {0, 1, 3};
    return privs[uniform(0, 2)];
  }

  // Random block as s2 would write it
  WriteIn random_write(int t) {
    WriteIn w;
    w.valid = true;
    w.tid = t;
    w.start_pc = rand64() & kPcMask;
    uint32_t s = uint32_t(w.start_pc & 15);
    if (bern(0.3)) {
      w.pred.end_slot = 15;
      w.pred.end_rvc = 0;
      w.pred.end_type = BR_NONE;
      w.pred.taken = 0;
    } else {
      w.pred.end_slot = uniform(s, 15);
      w.pred.end_type = uniform(BR_COND, BR_ICALL);
      w.pred.end_rvc = uniform(0, 1);
      w.pred.taken = w.pred.end_type == BR_COND ? uniform(0, 1) : 1;
    }
    w.pred.next_pc = rand64() & kPcMask;
    w.pred.hist_cnt = uniform(0, 2);
    w.pred.hist_dir = uniform(0, 3);
    random_words(w.ckpt, kCkptBits);
    random_words(w.meta, kMetaBits);
    return w;
  }

  RetireIn random_record(int t, uint16_t fsn) {
    RetireIn r;
    r.valid = true;
    r.tid = t;
    r.fsn = fsn;
    r.slot = uniform(0, 15);
    r.type = uniform(BR_NONE, BR_ICALL);
    r.rvc = uniform(0, 1);
    r.taken = uniform(0, 1);
    r.target = rand64() & kPcMask;
    r.block_end = bern(0.5);
    return r;
  }

  // Garbage on every input while in reset
  Inputs garbage() {
    Inputs in;
    in.rst_n = false;
    in.mode = int(uniform(0, 1));
    in.wr = random_write(int(uniform(0, 1)));
    in.wr.valid = bern(0.5);
    in.pd.valid = bern(0.5);
    in.pd.tid = int(uniform(0, 1));
    in.pd.fsn = uint16_t(uniform(0, 3));
    in.pd.slot = uniform(0, 15);
    in.ex = in.pd;
    in.ex.valid = bern(0.5);
    in.ex.kind = uniform(0, 2);
    for (auto& r : in.ret) r = random_record(int(uniform(0, 1)), uint16_t(uniform(0, 3)));
    in.fetch_ready = bern(0.5);
    in.stall[0] = bern(0.5);
    in.stall[1] = bern(0.5);
    return in;
  }

  Inputs generate(bool rst_n) {
    if (!rst_n) return garbage();
    Inputs in;
    in.mode = mode;
    in.fetch_ready = bern(cfg.p_ready);
    for (int t = 0; t < kThreads; t++) in.stall[t] = bern(cfg.p_stall);
    Proj proj[kThreads];
    for (int t = 0; t < kThreads; t++) {
      proj[t].head = model.th[t].head;
      proj[t].last_valid = model.th[t].last_valid;
      proj[t].last_slot = model.th[t].last_slot;
    }
    for (int lane = 0; lane < kLanes; lane++) {
      if (bern(cfg.p_retire)) in.ret[lane] = gen_retire(proj);
    }
    if (cfg.p_pair > 0 && mode == MODE_SHARED && bern(cfg.p_pair)) {
      int a = int(uniform(0, 1));
      in.pd = gen_redirect(SRC_PREDECODE, proj, a);
      in.ex = gen_redirect(SRC_EXECUTE, proj, 1 - a);
    } else {
      if (bern(cfg.p_pd)) in.pd = gen_redirect(SRC_PREDECODE, proj, -1);
      if (bern(cfg.p_ex)) in.ex = gen_redirect(SRC_EXECUTE, proj, -1);
    }
    if (in.ex.valid && in.ex.kind == KIND_START && bern(cfg.p_start_bad_pd)) {
      in.pd = range_error_redirect(in.ex.tid, SRC_PREDECODE, proj[in.ex.tid]);
    }
    if (bern(cfg.p_burst)) four_drops(in, proj);
    in.ex_cid = uniform(0, 7);
    in.ex_ctx_change = in.ex.kind == KIND_START || bern(0.3);
    if (bern(cfg.p_write)) {
      int eligible[kThreads];
      int n = 0;
      for (int t = 0; t < kThreads; t++) {
        if (active(t) && model.occupancy(t) < uint32_t(share(mode, t))) eligible[n++] = t;
      }
      if (n > 0) in.wr = random_write(eligible[uniform(0, n - 1)]);
    }
    return in;
  }

  // Next record of a transferred head block, or an erroneous one
  RetireIn gen_retire(Proj* proj) {
    if (bern(cfg.p_bad)) return bad_retire(proj);
    if (mode == MODE_SINGLE && bern(cfg.p_t1_single)) return random_record(1, uint16_t(rand64()));
    // Sometimes retire blocks never sent, but never the presented one
    bool unsent = bern(cfg.p_retire_unsent);
    int cand[kThreads];
    int n = 0;
    for (int t = 0; t < kThreads; t++) {
      if (!active(t)) continue;
      uint16_t occ = age(model.th[t].tail, proj[t].head);
      uint16_t done = age(transferred_[t], proj[t].head);
      bool presented = model.stage.valid && model.stage.req.tid == t;
      if ((done > 0 && done <= occ) || (unsent && !presented && occ > 0)) cand[n++] = t;
    }
    RetireIn r;
    if (n == 0) return r;
    int t = cand[uniform(0, n - 1)];
    Proj& pj = proj[t];
    const Block& b = model.th[t].blocks.at(pj.head);
    uint32_t lo = pj.last_valid ? pj.last_slot + 1 : b.start_slot;
    uint32_t hi = b.end_slot;
    r.valid = true;
    r.tid = t;
    r.fsn = pj.head;
    if (lo > hi) {
      r.slot = std::min<uint32_t>(lo, 15);
      r.block_end = true;
    } else {
      r.slot = uniform(lo, hi);
      r.block_end = r.slot == hi || bern(cfg.p_block_end);
    }
    if (r.block_end && r.slot == b.end_slot) {
      r.type = b.end_type;
    } else if (r.block_end && bern(0.5)) {
      r.type = BR_NONE;
    } else {
      r.type = uniform(BR_COND, BR_ICALL);
    }
    r.rvc = uniform(0, 1);
    r.taken = r.type == BR_NONE ? 0 : (r.type == BR_COND ? uniform(0, 1) : 1);
    r.target = rand64() & kPcMask;
    if (r.block_end) {
      pj.head++;
      pj.last_valid = false;
    } else {
      pj.last_valid = true;
      pj.last_slot = r.slot;
    }
    return r;
  }

  RetireIn bad_retire(const Proj* proj) {
    int t = mode == MODE_SHARED ? int(uniform(0, 1)) : 0;
    const Proj& pj = proj[t];
    uint16_t occ = age(model.th[t].tail, pj.head);
    uint32_t pick = uniform(0, 2);
    RetireIn r = random_record(t, 0);
    if (pick == 1 && occ >= 2) {
      r.fsn = uint16_t(pj.head + uniform(1, occ - 1));
    } else if (pick == 2 && pj.last_valid) {
      r.fsn = pj.head;
      r.slot = uniform(0, pj.last_slot);
    } else if (bern(0.5)) {
      r.fsn = uint16_t(model.th[t].tail + uniform(0, 40));
    } else {
      r.fsn = uint16_t(pj.head - 1 - uniform(0, 40));
    }
    return r;
  }

  // Age of the issue pointer from the projected head, which a retire of the cycle may move past it
  uint16_t issue_age(int t, const Proj& pj) const {
    const ThreadState& s = model.th[t];
    uint16_t a = age(s.issue, pj.head);
    return a > age(s.tail, pj.head) ? 0 : a;
  }

  // FSN age from the projected head of a redirect target
  bool pick_target(int t, const Proj& pj, bool replay, uint16_t* fsn) {
    const ThreadState& s = model.th[t];
    uint16_t occ = age(s.tail, pj.head);
    if (occ == 0) return false;
    uint16_t limit = occ - 1;
    if (replay) {
      // A replay in the cycle that retires the pending block is left open
      if (s.replay_pending && !model.inflight(t, s.replay_fsn, pj.head)) return false;
      // Mostly blocks already chosen, sometimes blocks not sent yet
      uint16_t ia = issue_age(t, pj);
      if (bern(cfg.p_replay_ahead) && ia < limit) {
        *fsn = uint16_t(pj.head + uniform(ia + 1, limit));
        return true;
      }
      limit = std::min(limit, ia);
    }
    double total = 0;
    for (double w : cfg.w_target) total += w;
    double x = std::uniform_real_distribution<double>(0, total)(rng_);
    int kind = 0;
    while (kind < TGT_COUNT - 1 && x >= cfg.w_target[kind]) x -= cfg.w_target[kind++];
    uint16_t a = uint16_t(uniform(0, limit));
    if (kind == TGT_HEAD) {
      a = 0;
    } else if (kind == TGT_PRESENTED && model.stage.valid && model.stage.req.tid == t &&
               age(model.stage.req.fsn, pj.head) <= limit) {
      a = age(model.stage.req.fsn, pj.head);
    } else if (kind == TGT_ISSUE) {
      a = std::min(issue_age(t, pj), limit);
    } else if (kind == TGT_LAST) {
      a = limit;
    } else if (kind == TGT_REPLAY && s.replay_pending && model.inflight(t, s.replay_fsn, pj.head) &&
               age(s.replay_fsn, pj.head) <= limit) {
      a = age(s.replay_fsn, pj.head);
    }
    *fsn = uint16_t(pj.head + a);
    return true;
  }

  RedirectIn gen_redirect(uint32_t src, const Proj* proj, int forced_tid) {
    RedirectIn r;
    if (bern(cfg.p_bad)) return bad_redirect(src, proj);
    if (mode == MODE_SINGLE && bern(cfg.p_t1_single)) {
      r.valid = true;
      r.tid = 1;
      r.kind = src == SRC_PREDECODE ? uint32_t(KIND_MISPREDICT) : uniform(0, 2);
      r.fsn = uint16_t(rand64());
      r.slot = uniform(0, 15);
      r.pc = rand64() & kPcMask;
      return r;
    }
    uint32_t kind = KIND_MISPREDICT;
    if (src == SRC_EXECUTE) {
      double total = cfg.w_mispredict + cfg.w_replay + cfg.w_start;
      double x = std::uniform_real_distribution<double>(0, total)(rng_);
      kind = x < cfg.w_mispredict ? KIND_MISPREDICT : (x < cfg.w_mispredict + cfg.w_replay ? KIND_REPLAY : KIND_START);
    }
    int t = forced_tid;
    if (t < 0) t = mode == MODE_SHARED ? int(uniform(0, 1)) : 0;
    r.tid = t;
    r.kind = kind;
    r.type = uniform(BR_NONE, BR_ICALL);
    r.rvc = uniform(0, 1);
    r.taken = uniform(0, 1);
    r.pc = rand64() & kPcMask;
    r.priv = random_priv();
    r.asid = uniform(0, 0xffff);
    if (kind == KIND_START) {
      r.valid = true;
      r.fsn = uint16_t(rand64());
      r.slot = uniform(0, 15);
      return r;
    }
    const Proj& pj = proj[t];
    if (model.stage_freed(t, pj.head)) return RedirectIn();
    uint16_t f;
    if (!pick_target(t, pj, kind == KIND_REPLAY, &f)) return RedirectIn();
    const ThreadState& s = model.th[t];
    const Block& b = s.blocks.at(f);
    uint32_t lo = b.start_slot;
    if (f == pj.head && pj.last_valid) lo = std::max(lo, pj.last_slot + 1);
    if (lo > b.end_slot) return RedirectIn();
    r.valid = true;
    r.fsn = f;
    r.slot = uniform(lo, b.end_slot);
    return r;
  }

  RedirectIn bad_redirect(uint32_t src, const Proj* proj) {
    RedirectIn r;
    int t = mode == MODE_SHARED ? int(uniform(0, 1)) : 0;
    const Proj& pj = proj[t];
    const ThreadState& s = model.th[t];
    r.valid = true;
    r.tid = t;
    r.kind = src == SRC_PREDECODE ? uint32_t(KIND_MISPREDICT) : uniform(0, 1);
    r.type = uniform(BR_NONE, BR_ICALL);
    r.rvc = uniform(0, 1);
    r.taken = uniform(0, 1);
    r.pc = rand64() & kPcMask;
    r.priv = random_priv();
    r.asid = uniform(0, 0xffff);
    r.slot = uniform(0, 15);
    uint16_t occ = age(s.tail, pj.head);
    uint32_t pick = uniform(0, 3);
    if (pick == 0 && s.head != pj.head) {
      // Block freed by a retire record of the same cycle
      r.fsn = s.head;
      return r;
    }
    if (pick == 1 && occ > 0) {
      uint16_t f = uint16_t(pj.head + uniform(0, occ - 1));
      const Block& b = s.blocks.at(f);
      if (b.start_slot > 0) {
        r.fsn = f;
        r.slot = uniform(0, b.start_slot - 1);
        return r;
      }
      if (b.end_slot < 15) {
        r.fsn = f;
        r.slot = uniform(b.end_slot + 1, 15);
        return r;
      }
    }
    r.fsn = bern(0.5) ? uint16_t(s.tail + uniform(0, 40)) : uint16_t(pj.head - 1 - uniform(0, 40));
    return r;
  }

 public:
  // Redirect of thread t that fails its range check
  RedirectIn range_error_redirect(int t, uint32_t src, const Proj& pj) {
    const ThreadState& s = model.th[t];
    RedirectIn r;
    r.valid = true;
    r.tid = t;
    r.kind = src == SRC_PREDECODE ? uint32_t(KIND_MISPREDICT) : uniform(0, 1);
    r.type = uniform(BR_NONE, BR_ICALL);
    r.rvc = uniform(0, 1);
    r.taken = uniform(0, 1);
    r.pc = rand64() & kPcMask;
    r.priv = random_priv();
    r.asid = uniform(0, 0xffff);
    uint16_t occ = age(s.tail, pj.head);
    if (occ > 0 && bern(0.5)) {
      uint16_t f = uint16_t(pj.head + uniform(0, occ - 1));
      const Block& b = s.blocks.at(f);
      if (b.start_slot > 0 || b.end_slot < 15) {
        r.fsn = f;
        r.slot = b.start_slot > 0 && (b.end_slot == 15 || bern(0.5)) ? uniform(0, b.start_slot - 1)
                                                                      : uniform(b.end_slot + 1, 15);
        return r;
      }
    }
    r.fsn = bern(0.5) ? uint16_t(s.tail + uniform(0, 40)) : uint16_t(pj.head - 1 - uniform(0, 40));
    r.slot = uniform(0, 15);
    return r;
  }

  // Retire record of thread t for an FSN that is not in flight
  RetireIn range_error_retire(int t, const Proj& pj) {
    RetireIn r = random_record(t, 0);
    r.fsn = bern(0.5) ? uint16_t(model.th[t].tail + uniform(0, 40)) : uint16_t(pj.head - 1 - uniform(0, 40));
    return r;
  }

  // Four dropped inputs in one cycle: all of thread 1 in single-thread mode, or four errors of one thread
  void four_drops(Inputs& in, const Proj* proj, int kind = -1) {
    if (kind < 0) kind = mode == MODE_SINGLE && bern(0.5) ? 0 : 1;
    if (kind == 0) {
      RedirectIn r;
      r.valid = true;
      r.tid = 1;
      r.fsn = uint16_t(rand64());
      r.slot = uniform(0, 15);
      r.pc = rand64() & kPcMask;
      in.pd = r;
      in.ex = r;
      in.ex.kind = uniform(0, 2);
      in.ret[0] = random_record(1, uint16_t(rand64()));
      in.ret[1] = random_record(1, uint16_t(rand64()));
      return;
    }
    int t = mode == MODE_SHARED ? int(uniform(0, 1)) : 0;
    Proj pj;
    if (proj) pj = proj[t];
    pj.head = model.th[t].head;
    in.ret[0] = range_error_retire(t, pj);
    in.ret[1] = range_error_retire(t, pj);
    in.pd = range_error_redirect(t, SRC_PREDECODE, pj);
    in.ex = range_error_redirect(t, SRC_EXECUTE, pj);
  }

  // Block with a low start slot and a high end slot, so that slots can be picked on both sides
  WriteIn wide_write(int t) {
    WriteIn w = random_write(t);
    w.start_pc = (w.start_pc & ~uint64_t(15)) | uniform(0, 3);
    w.pred.end_slot = uniform(11, 15);
    w.pred.end_type = uniform(BR_COND, BR_ICALL);
    w.pred.end_rvc = uniform(0, 1);
    w.pred.taken = w.pred.end_type == BR_COND ? uniform(0, 1) : 1;
    return w;
  }

 private:
  void drive(const Inputs& in) {
    Vtb_ftq& d = *top_;
    d.rst_n = in.rst_n;
    d.i_mode = uint8_t(in.mode);
    d.i_wr_valid = in.wr.valid;
    d.i_wr_tid = uint8_t(in.wr.tid);
    d.i_wr_start_pc = in.wr.start_pc;
    d.i_wr_end_slot = uint8_t(in.wr.pred.end_slot);
    d.i_wr_end_rvc = uint8_t(in.wr.pred.end_rvc);
    d.i_wr_end_type = uint8_t(in.wr.pred.end_type);
    d.i_wr_taken = uint8_t(in.wr.pred.taken);
    d.i_wr_next_pc = in.wr.pred.next_pc;
    d.i_wr_hist_cnt = uint8_t(in.wr.pred.hist_cnt);
    d.i_wr_hist_dir = uint8_t(in.wr.pred.hist_dir);
    for (int i = 0; i < kCkptWords; i++) d.i_wr_ckpt[i] = in.wr.ckpt[i];
    for (int i = 0; i < kMetaWords; i++) d.i_wr_meta[i] = in.wr.meta[i];

    d.i_pd_valid = in.pd.valid;
    d.i_pd_tid = uint8_t(in.pd.tid);
    d.i_pd_fsn = in.pd.fsn;
    d.i_pd_slot = uint8_t(in.pd.slot);
    d.i_pd_type = uint8_t(in.pd.type);
    d.i_pd_rvc = uint8_t(in.pd.rvc);
    d.i_pd_taken = uint8_t(in.pd.taken);
    d.i_pd_pc = in.pd.pc;

    d.i_ex_valid = in.ex.valid;
    d.i_ex_kind = uint8_t(in.ex.kind);
    d.i_ex_tid = uint8_t(in.ex.tid);
    d.i_ex_fsn = in.ex.fsn;
    d.i_ex_slot = uint8_t(in.ex.slot);
    d.i_ex_type = uint8_t(in.ex.type);
    d.i_ex_rvc = uint8_t(in.ex.rvc);
    d.i_ex_taken = uint8_t(in.ex.taken);
    d.i_ex_pc = in.ex.pc;
    d.i_ex_priv = uint8_t(in.ex.priv);
    d.i_ex_asid = uint16_t(in.ex.asid);
    d.i_ex_cid = uint8_t(in.ex_cid);
    d.i_ex_ctx_change = in.ex_ctx_change;

    d.i_ret0_valid = in.ret[0].valid;
    d.i_ret0_tid = uint8_t(in.ret[0].tid);
    d.i_ret0_fsn = in.ret[0].fsn;
    d.i_ret0_slot = uint8_t(in.ret[0].slot);
    d.i_ret0_type = uint8_t(in.ret[0].type);
    d.i_ret0_rvc = uint8_t(in.ret[0].rvc);
    d.i_ret0_taken = uint8_t(in.ret[0].taken);
    d.i_ret0_target = in.ret[0].target;
    d.i_ret0_block_end = in.ret[0].block_end;

    d.i_ret1_valid = in.ret[1].valid;
    d.i_ret1_tid = uint8_t(in.ret[1].tid);
    d.i_ret1_fsn = in.ret[1].fsn;
    d.i_ret1_slot = uint8_t(in.ret[1].slot);
    d.i_ret1_type = uint8_t(in.ret[1].type);
    d.i_ret1_rvc = uint8_t(in.ret[1].rvc);
    d.i_ret1_taken = uint8_t(in.ret[1].taken);
    d.i_ret1_target = in.ret[1].target;
    d.i_ret1_block_end = in.ret[1].block_end;

    d.i_cache_grant_valid = in.grant_valid;
    d.i_cache_grant_tid = uint8_t(in.grant_tid);
    d.i_fetch_ready = in.fetch_ready;
  }

  template <typename W>
  static bool meta_equal(const W& seen, const Words& expected) {
    for (int i = 0; i < kMetaWords; i++) {
      if (seen[i] != expected[i]) return false;
    }
    return true;
  }

  static std::string hex(uint64_t v) {
    char buf[24];
    snprintf(buf, sizeof buf, "0x%" PRIx64, v);
    return buf;
  }

  bool mismatch(const std::string& port, const std::string& expected, const std::string& seen) {
    return fail(port + " expected " + expected + " seen " + seen);
  }

  bool check(const char* port, uint64_t expected, uint64_t seen) {
    if (expected == seen) return true;
    return mismatch(port, hex(expected), hex(seen));
  }

  FetchReq seen_req() const {
    FetchReq r;
    r.tid = top_->o_fetch_tid;
    r.fsn = top_->o_fetch_fsn;
    r.pc = top_->o_fetch_pc;
    r.len = top_->o_fetch_len;
    r.taken = top_->o_fetch_taken;
    r.end_slot = top_->o_fetch_end_slot;
    r.end_type = top_->o_fetch_end_type;
    r.next_pc = top_->o_fetch_next_pc;
    return r;
  }

  bool compare_redirect(const char* name, const RedirectOut& e, bool valid, int tid, uint32_t kind,
                        uint32_t src, uint16_t fsn, uint32_t slot, uint32_t type, uint32_t rvc,
                        uint32_t taken, uint64_t pc, bool ctx_change, uint32_t ctx) {
    std::string n = name;
    if (!check((n + ".valid").c_str(), e.valid, valid)) return false;
    if (!e.valid) return true;
    bool ok = check((n + ".tid").c_str(), e.tid, tid) && check((n + ".kind").c_str(), e.kind, kind) &&
              check((n + ".src").c_str(), e.src, src);
    if (!ok) return false;
    if (e.kind != KIND_START) {
      ok = check((n + ".fsn").c_str(), e.fsn, fsn) && check((n + ".slot").c_str(), e.slot, slot);
      if (!ok) return false;
    }
    if (e.kind == KIND_MISPREDICT) {
      ok = check((n + ".br_type").c_str(), e.type, type) && check((n + ".rvc").c_str(), e.rvc, rvc) &&
           check((n + ".taken").c_str(), e.taken, taken);
      if (!ok) return false;
    }
    if (e.kind != KIND_REPLAY && !check((n + ".new_pc").c_str(), e.pc, pc)) return false;
    if (!check((n + ".ctx_change").c_str(), e.ctx_change, ctx_change)) return false;
    if (e.src == SRC_EXECUTE && !check((n + ".ctx").c_str(), e.ctx, ctx)) return false;
    return true;
  }

  template <typename W>
  bool compare_train(int lane, const TrainRec& e, bool valid, int tid, uint16_t fsn, uint32_t slot,
                     uint32_t type, uint32_t rvc, uint32_t taken, uint64_t target, bool block_end,
                     const W& meta, uint32_t start_slot, bool redirected, uint32_t redirect_slot, bool ras_push) {
    std::string n = "o_train_rec[" + std::to_string(lane) + "]";
    if (!check((n + ".valid").c_str(), e.valid, valid)) return false;
    if (!e.valid) return true;
    const RetireIn& r = e.rec;
    bool ok = check((n + ".rec.tid").c_str(), r.tid, tid) && check((n + ".rec.fsn").c_str(), r.fsn, fsn) &&
              check((n + ".rec.slot").c_str(), r.slot, slot) &&
              check((n + ".rec.br_type").c_str(), r.type, type) &&
              check((n + ".rec.rvc").c_str(), r.rvc, rvc) && check((n + ".rec.taken").c_str(), r.taken, taken) &&
              check((n + ".rec.target").c_str(), r.target, target) &&
              check((n + ".rec.block_end").c_str(), r.block_end, block_end) &&
              check((n + ".start_slot").c_str(), e.start_slot, start_slot);
    if (!ok) return false;
    if (!meta_equal(meta, e.meta)) return mismatch(n + ".meta", "the metadata written for this FSN", "other bits");
    bool primary = e.redirected == redirected && e.redirect_slot == redirect_slot;
    bool alt = e.alt_valid && e.alt_redirected == redirected && e.alt_redirect_slot == redirect_slot;
    if (!primary && !alt) {
      std::string exp = "{" + std::to_string(e.redirected) + ", " + std::to_string(e.redirect_slot) + "}";
      if (e.alt_valid) exp += " or {" + std::to_string(e.alt_redirected) + ", " + std::to_string(e.alt_redirect_slot) + "}";
      return mismatch(n + ".{redirected, redirect_slot}", exp,
                      "{" + std::to_string(redirected) + ", " + std::to_string(redirect_slot) + "}");
    }
    return check((n + ".ras_push").c_str(), e.ras_push, ras_push);
  }

  template <typename W>
  bool compare_repair(int t, const Repair& e, bool valid, bool restore, bool apply, bool clear, const W& ckpt,
                      uint32_t slot, uint32_t type, uint32_t rvc, uint32_t taken, uint64_t pc) {
    std::string n = "o_repair[" + std::to_string(t) + "]";
    if (!check((n + ".valid").c_str(), e.valid, valid)) return false;
    if (!e.valid) return true;
    if (!check((n + ".restore").c_str(), e.restore, restore) || !check((n + ".apply").c_str(), e.apply, apply) ||
        !check((n + ".clear").c_str(), e.clear, clear))
      return false;
    if (e.restore) {
      for (int i = 0; i < kCkptWords; i++) {
        if (ckpt[i] != e.ckpt[i]) {
          char buf[80];
          snprintf(buf, sizeof buf, " (word %d expected 0x%08x seen 0x%08x)", i, e.ckpt[i], uint32_t(ckpt[i]));
          return mismatch(n + ".ckpt", "the checkpoint written with the restored block", std::string("other bits") + buf);
        }
      }
    }
    if (!e.apply) return true;
    return check((n + ".slot").c_str(), e.slot, slot) && check((n + ".br_type").c_str(), e.type, type) &&
           check((n + ".rvc").c_str(), e.rvc, rvc) && check((n + ".taken").c_str(), e.taken, taken) &&
           check((n + ".new_pc").c_str(), e.pc, pc);
  }

  bool compare(const Expected& e) {
    Vtb_ftq& d = *top_;
    if (e.reset) {
      return check("o_fetch_valid (in reset)", 0, d.o_fetch_valid) &&
             check("o_redirect_pd.valid (in reset)", 0, d.o_rpd_valid) &&
             check("o_redirect_ex.valid (in reset)", 0, d.o_rex_valid) && check("o_err (in reset)", 0, d.o_err) &&
             check("o_events[0] (in reset)", 0, d.o_events_0) && check("o_events[1] (in reset)", 0, d.o_events_1) &&
             check("o_events high bits (in reset)", 0, d.o_events_high);
    }
    bool ok = check("o_tail_fsn[0]", e.tail[0], d.o_tail_fsn_0) && check("o_tail_fsn[1]", e.tail[1], d.o_tail_fsn_1) &&
              check("o_occupancy[0]", e.occupancy[0], d.o_occupancy_0) &&
              check("o_occupancy[1]", e.occupancy[1], d.o_occupancy_1) && check("o_empty", e.empty, d.o_empty) &&
              check("o_cache_ready[0]", e.cache_ready[0], d.o_cache_ready & 1) &&
              check("o_cache_ready[1]", e.cache_ready[1], (d.o_cache_ready >> 1) & 1) &&
              check("o_fetch_slot_free", e.slot_free, d.o_fetch_slot_free) &&
              check("o_fetch_valid", e.fetch_valid, d.o_fetch_valid);
    if (!ok) return false;

    // Fetch request payload
    if (e.fetch_valid) {
      FetchReq seen = seen_req();
      if (seen != e.req) return mismatch("o_fetch_req", e.req.str(), seen.str());
    }

    // Accepted redirects
    ok = compare_redirect("o_redirect_pd", e.pd, d.o_rpd_valid, d.o_rpd_tid, d.o_rpd_kind, d.o_rpd_src, d.o_rpd_fsn,
                          d.o_rpd_slot, d.o_rpd_type, d.o_rpd_rvc, d.o_rpd_taken, d.o_rpd_pc, d.o_rpd_ctx_change,
                          d.o_rpd_ctx) &&
         compare_redirect("o_redirect_ex", e.ex, d.o_rex_valid, d.o_rex_tid, d.o_rex_kind, d.o_rex_src, d.o_rex_fsn,
                          d.o_rex_slot, d.o_rex_type, d.o_rex_rvc, d.o_rex_taken, d.o_rex_pc, d.o_rex_ctx_change,
                          d.o_rex_ctx);
    if (!ok) return false;

    // Training records
    ok = compare_train(0, e.tr[0], d.o_tr0_valid, d.o_tr0_tid, d.o_tr0_fsn, d.o_tr0_slot, d.o_tr0_type, d.o_tr0_rvc,
                       d.o_tr0_taken, d.o_tr0_target, d.o_tr0_block_end, d.o_tr0_meta, d.o_tr0_start_slot,
                       d.o_tr0_redirected, d.o_tr0_redirect_slot, d.o_tr0_ras_push) &&
         compare_train(1, e.tr[1], d.o_tr1_valid, d.o_tr1_tid, d.o_tr1_fsn, d.o_tr1_slot, d.o_tr1_type, d.o_tr1_rvc,
                       d.o_tr1_taken, d.o_tr1_target, d.o_tr1_block_end, d.o_tr1_meta, d.o_tr1_start_slot,
                       d.o_tr1_redirected, d.o_tr1_redirect_slot, d.o_tr1_ras_push);
    if (!ok) return false;

    // Repairs of both threads
    ok = compare_repair(0, e.rep[0], d.o_rep0_valid, d.o_rep0_restore, d.o_rep0_apply, d.o_rep0_clear, d.o_rep0_ckpt,
                        d.o_rep0_slot, d.o_rep0_type, d.o_rep0_rvc, d.o_rep0_taken, d.o_rep0_pc) &&
         compare_repair(1, e.rep[1], d.o_rep1_valid, d.o_rep1_restore, d.o_rep1_apply, d.o_rep1_clear, d.o_rep1_ckpt,
                        d.o_rep1_slot, d.o_rep1_type, d.o_rep1_rvc, d.o_rep1_taken, d.o_rep1_pc);
    if (!ok) return false;

    // Errors
    if (!check("o_err", e.err_must, d.o_err)) return false;

    // Events, every field of both threads
    for (int t = 0; t < kThreads; t++) {
      uint64_t ev = t == 0 ? d.o_events_0 : d.o_events_1;
      for (int i = 0; i < kEvents; i++) {
        int v = int((ev >> (2 * i)) & 3);
        if (v < e.ev_lo[t][i] || v > e.ev_hi[t][i]) {
          std::string exp = std::to_string(e.ev_lo[t][i]);
          if (e.ev_hi[t][i] != e.ev_lo[t][i]) exp += ".." + std::to_string(e.ev_hi[t][i]);
          return mismatch("o_events[" + std::to_string(t) + "] counter " + std::to_string(i), exp, std::to_string(v));
        }
      }
      if ((ev >> (2 * kEvents)) != 0) return mismatch("o_events[" + std::to_string(t) + "] upper bits", "0", hex(ev));
    }
    if (d.o_events_high != 0) return mismatch("o_events high bits", "0", hex(d.o_events_high));
    return true;
  }

  // Block-end records seen on the design's outputs come in FSN order per thread
  void track_invariant(const Inputs& in, const Expected&) {
    if (!in.rst_n) return;
    const Vtb_ftq& d = *top_;
    struct Seen {
      bool valid;
      int tid;
      uint16_t fsn;
      bool block_end;
    } seen[kLanes] = {{bool(d.o_tr0_valid), d.o_tr0_tid, d.o_tr0_fsn, bool(d.o_tr0_block_end)},
                      {bool(d.o_tr1_valid), d.o_tr1_tid, d.o_tr1_fsn, bool(d.o_tr1_block_end)}};
    for (const auto& s : seen) {
      if (!s.valid || !s.block_end) continue;
      if (s.fsn != dut_end_next_[s.tid]) {
        fail("retire order: thread " + std::to_string(s.tid) + " freed FSN " + std::to_string(s.fsn) +
             " but the oldest block is " + std::to_string(dut_end_next_[s.tid]));
        return;
      }
      dut_end_next_[s.tid]++;
      dut_retired_++;
    }
  }

  // Blocks named by the inputs of the cycle, for the failure report
  std::vector<std::string> dump_blocks_;
  std::string saved_state_;
  void snapshot(const Inputs& in) {
    dump_blocks_.clear();
    saved_state_.clear();
    char line[200];
    for (int t = 0; t < kThreads; t++) {
      const ThreadState& th = model.th[t];
      snprintf(line, sizeof line,
               "  model before the cycle: thread %d head %u issue %u tail %u last %s%u replay %s%u/%u sent up to %u\n",
               t, th.head, th.issue, th.tail, th.last_valid ? "" : "none ", th.last_slot,
               th.replay_pending ? "" : "none ", th.replay_fsn, th.replay_slot, transferred_[t]);
      saved_state_ += line;
    }
    if (model.stage.valid) saved_state_ += "  presented " + model.stage.req.str() + "\n";
    auto add = [&](int t, uint16_t fsn) {
      auto it = model.th[t].blocks.find(fsn);
      if (it == model.th[t].blocks.end()) return;
      const Block& b = it->second;
      char buf[200];
      snprintf(buf, sizeof buf, "  block T%d fsn %u: start slot %u end slot %u end type %u redirected %d/%u\n", t, fsn,
               b.start_slot, b.end_slot, b.end_type, b.redirected, b.redirect_slot);
      dump_blocks_.push_back(buf);
    };
    if (in.pd.valid) add(in.pd.tid, in.pd.fsn);
    if (in.ex.valid) add(in.ex.tid, in.ex.fsn);
    for (const auto& r : in.ret) {
      if (r.valid) add(r.tid, r.fsn);
    }
  }

  void log_inputs(const Inputs& in) {
    char buf[512];
    int n = snprintf(buf, sizeof buf, "cycle %" PRIu64 ":%s mode %d", cycle, in.rst_n ? "" : " reset", in.mode);
    auto add = [&](const char* fmt, auto... args) {
      if (n < int(sizeof buf)) n += snprintf(buf + n, sizeof buf - n, fmt, args...);
    };
    if (in.wr.valid) add(" wr(T%d start_pc 0x%" PRIx64 ")", in.wr.tid, in.wr.start_pc);
    if (in.pd.valid) add(" pd(T%d fsn %u slot %u)", in.pd.tid, in.pd.fsn, in.pd.slot);
    if (in.ex.valid) add(" ex(%s T%d fsn %u slot %u)", in.ex.kind == 0 ? "mispredict" : in.ex.kind == 1 ? "replay" : "start",
                         in.ex.tid, in.ex.fsn, in.ex.slot);
    for (int lane = 0; lane < kLanes; lane++) {
      const RetireIn& r = in.ret[lane];
      if (r.valid) add(" ret%d(T%d fsn %u slot %u%s)", lane, r.tid, r.fsn, r.slot, r.block_end ? " end" : "");
    }
    if (in.grant_valid) add(" grant(T%d)", in.grant_tid);
    if (in.fetch_ready) add(" ready");
    input_log_.push_back(buf);
    if (input_log_.size() > 6) input_log_.pop_front();
  }
};

// Quiet inputs of one cycle
void clear_inputs(Inputs& in) {
  in.wr.valid = false;
  in.pd.valid = false;
  in.ex.valid = false;
  in.ret[0].valid = false;
  in.ret[1].valid = false;
}

RedirectIn start_redirect(Bench& b, int tid) {
  RedirectIn r;
  r.valid = true;
  r.tid = tid;
  r.kind = KIND_START;
  r.fsn = uint16_t(b.rand64());
  r.slot = b.uniform(0, 15);
  r.type = b.uniform(0, 6);
  r.pc = b.rand64() & kPcMask;
  r.priv = 3;
  r.asid = b.uniform(0, 0xffff);
  return r;
}

// Record of the head block of thread t as the next in order
RetireIn head_record(Bench& b, int t, bool block_end) {
  const ThreadState& s = b.model.th[t];
  const Block& blk = s.blocks.at(s.head);
  RetireIn r;
  r.valid = true;
  r.tid = t;
  r.fsn = s.head;
  uint32_t lo = s.last_valid ? s.last_slot + 1 : blk.start_slot;
  r.slot = std::min<uint32_t>(std::max(lo, blk.end_slot), 15);
  r.type = blk.end_type;
  r.taken = blk.taken;
  r.block_end = block_end;
  r.target = blk.next_pc;
  return r;
}

Config traffic_config() {
  Config c;
  c.p_pd = 0.02;
  c.p_ex = 0.02;
  return c;
}

bool all_full(Bench& b) {
  for (int t = 0; t < kThreads; t++) {
    if (b.active(t) && b.model.occupancy(t) != uint32_t(share(b.mode, t))) return false;
  }
  return true;
}

bool all_transferred(Bench& b) {
  for (int t = 0; t < kThreads; t++) {
    if (b.transferred_end(t) != b.model.th[t].tail) return false;
  }
  return !b.model.stage.valid;
}

bool require(Bench& b, const char* what, uint64_t count) {
  if (count > 0) return true;
  return b.fail(std::string("cover point not reached: ") + what);
}

// Tests

bool test_basic(Bench& b) {
  if (!b.reset(2)) return false;
  b.cfg = traffic_config();
  b.progress("single-thread traffic");
  if (!b.run(4000) || !b.drain()) return false;
  if (!b.switch_mode(MODE_SHARED)) return false;
  b.progress("shared traffic");
  if (!b.run(4000) || !b.drain()) return false;
  return require(b, "retired blocks", b.model.cov.retired_blocks) &&
         require(b, "mispredict redirects", b.model.cov.redirects[KIND_MISPREDICT][SRC_PREDECODE]);
}

bool test_full_and_empty(Bench& b) {
  if (!b.reset(2)) return false;
  for (int round = 0; round < 6; round++) {
    int m = (round / 2) % 2 == 0 ? MODE_SINGLE : MODE_SHARED;
    if (b.mode != m && !b.switch_mode(m)) return false;

    // Move the FSN counters off the share boundary
    b.cfg = traffic_config();
    if (!b.run(200 + 37 * round) || !b.drain()) return false;

    b.progress(m == MODE_SINGLE ? "fill single-thread share" : "fill both shared shares");
    b.cfg = quiet_config();
    b.cfg.p_write = 1;
    if (round % 2 == 1) {
      b.cfg.p_ready = 1;
      b.cfg.p_stall = 1;
    }
    if (!b.run_until([&] { return all_full(b); }, 300, "full share")) return false;
    if (!b.run(40)) return false;
    if (!all_full(b)) return b.fail("share did not stay full with the cache stalled");

    b.progress("drain");
    if (!b.drain()) return false;
    if (!b.model.empty()) return b.fail("FTQ not empty after drain");
  }
  return require(b, "thread 0 at its share", b.model.cov.full_cycles[0]) &&
         require(b, "thread 1 at its share", b.model.cov.full_cycles[1]);
}

bool test_squash(Bench& b) {
  if (!b.reset(2)) return false;
  for (int m = 0; m < 2; m++) {
    if (b.mode != m && !b.switch_mode(m)) return false;
    b.progress(m == MODE_SINGLE ? "single-thread mispredicts" : "shared mispredicts");
    b.cfg = Config();
    b.cfg.p_ready = 0.6;
    b.cfg.p_write = 0.8;
    b.cfg.p_retire = 0.6;
    b.cfg.p_pd = 0.15;
    b.cfg.p_ex = 0.15;
    b.cfg.w_replay = 0;
    b.cfg.w_start = 0;
    for (double& w : b.cfg.w_target) w = 1;
    if (!b.run(8000) || !b.drain()) return false;
  }
  const Covers& c = b.model.cov;
  return require(b, "predecode mispredict", c.redirects[KIND_MISPREDICT][SRC_PREDECODE]) &&
         require(b, "execute mispredict", c.redirects[KIND_MISPREDICT][SRC_EXECUTE]) &&
         require(b, "mispredict at the head", c.head_mispredict) &&
         require(b, "mispredict at the presented block", c.presented_mispredict) &&
         require(b, "presented block withdrawn", c.withdrawn) && require(b, "choice cancelled", c.cancelled) &&
         require(b, "losing redirect", c.lost_redirects) && require(b, "truncated block sent", c.truncated_sent);
}

// Replay of the head block with the share full and the cache stalled
bool replay_at_full_share(Bench& b) {
  b.cfg = quiet_config();
  b.cfg.p_ready = 1;
  b.cfg.p_write = 1;
  if (!b.run_until([&] { return all_full(b) && all_transferred(b); }, 400, "full share with every block sent"))
    return false;
  b.cfg.p_ready = 0;
  for (int t = 0; t < kThreads; t++) {
    if (!b.active(t)) continue;
    b.hook = [&b, t](Inputs& in) {
      clear_inputs(in);
      const ThreadState& s = b.model.th[t];
      const Block& blk = s.blocks.at(s.head);
      in.ex.valid = true;
      in.ex.tid = t;
      in.ex.kind = KIND_REPLAY;
      in.ex.fsn = s.head;
      in.ex.slot = b.uniform(blk.start_slot, blk.end_slot);
      in.ex.priv = 1;
    };
    if (!b.step()) return false;
  }
  if (!b.run(30)) return false;
  return b.drain();
}

bool test_replay(Bench& b) {
  if (!b.reset(2)) return false;
  for (int m = 0; m < 2; m++) {
    if (b.mode != m && !b.switch_mode(m)) return false;
    b.progress(m == MODE_SINGLE ? "single-thread replays" : "shared replays");
    b.cfg = Config();
    b.cfg.p_ready = 0.7;
    b.cfg.p_pd = 0.05;
    b.cfg.p_ex = 0.15;
    b.cfg.w_mispredict = 0.5;
    b.cfg.w_replay = 1;
    b.cfg.w_start = 0;
    for (double& w : b.cfg.w_target) w = 1;
    if (!b.run(8000) || !b.drain()) return false;
    b.progress("replay at a full share with the cache stalled");
    for (int i = 0; i < 3; i++) {
      if (!replay_at_full_share(b)) return false;
    }
  }
  const Covers& c = b.model.cov;
  return require(b, "replay", c.redirects[KIND_REPLAY][SRC_EXECUTE]) &&
         require(b, "block sent from its replay slot", c.replay_slot_sent) &&
         require(b, "presented block withdrawn by a replay", c.withdrawn) &&
         require(b, "choice cancelled", c.cancelled);
}

bool test_start_any_state(Bench& b) {
  // Start in the first cycle after reset
  if (!b.reset(3)) return false;
  b.progress("start in the first cycle after reset");
  b.hook = [&b](Inputs& in) { in.ex = start_redirect(b, 0); };
  b.cfg = traffic_config();
  if (!b.step() || !b.run(500) || !b.drain()) return false;

  for (int m = 0; m < 2; m++) {
    if (b.mode != m && !b.switch_mode(m)) return false;

    // Start with an empty FTQ
    b.progress("start with an empty FTQ");
    for (int t = 0; t < kThreads; t++) {
      if (!b.active(t)) continue;
      b.cfg = quiet_config();
      b.hook = [&b, t](Inputs& in) { in.ex = start_redirect(b, t); };
      if (!b.run(3)) return false;
    }

    // Start with a full FTQ and the cache stalled
    b.progress("start with a full FTQ");
    b.cfg = quiet_config();
    b.cfg.p_write = 1;
    if (!b.run_until([&] { return all_full(b); }, 300, "full share")) return false;
    for (int t = 0; t < kThreads; t++) {
      if (!b.active(t)) continue;
      b.hook = [&b, t](Inputs& in) {
        in.wr.valid = false;
        in.ex = start_redirect(b, t);
      };
      if (!b.step()) return false;
      if (b.model.occupancy(t) != 0) return b.fail("start did not empty its thread's share");
    }
    if (!b.run(10) || !b.drain()) return false;

    // Start in the cycle of a block-end record, with a losing predecode redirect
    b.progress("start with a block-end record");
    for (int i = 0; i < 40; i++) {
      b.cfg = quiet_config();
      b.cfg.p_ready = 1;
      b.cfg.p_write = 1;
      int t = b.active(1) ? int(b.uniform(0, 1)) : 0;
      if (!b.run_until([&] { return age(b.transferred_end(t), b.model.th[t].head) >= 3; }, 200, "sent blocks"))
        return false;
      b.hook = [&b, t, i](Inputs& in) {
        const ThreadState& s = b.model.th[t];
        in.ret[0] = head_record(b, t, true);
        in.ret[1].valid = false;
        if (i % 2 == 1) {
          in.ret[1] = in.ret[0];
          in.ret[1].fsn = uint16_t(s.head + 1);
          in.ret[1].slot = s.blocks.at(uint16_t(s.head + 1)).start_slot;
          in.ret[1].block_end = i % 4 == 1;
        }
        in.ex = start_redirect(b, t);
        in.pd.valid = i % 3 == 0;
        in.pd.tid = t;
        in.pd.fsn = uint16_t(s.head + 2);
        in.pd.slot = s.blocks.at(uint16_t(s.head + 2)).start_slot;
        in.pd.pc = b.rand64() & kPcMask;
        in.wr = WriteIn();
      };
      if (!b.step() || !b.run(b.uniform(0, 4)) || !b.drain()) return false;
    }

    // Random starts mixed with traffic
    b.progress("random starts");
    b.cfg = traffic_config();
    b.cfg.p_ex = 0.08;
    b.cfg.w_start = 1;
    if (!b.run(4000) || !b.drain()) return false;
  }
  const Covers& c = b.model.cov;
  return require(b, "start redirect", c.redirects[KIND_START][SRC_EXECUTE]) &&
         require(b, "start with a block-end record", c.start_with_block_end) &&
         require(b, "presented block withdrawn by a start", c.withdrawn);
}

bool test_two_retires_two_redirects(Bench& b) {
  if (!b.reset(2) || !b.switch_mode(MODE_SHARED)) return false;
  b.progress("two lanes and two redirects per cycle");
  b.cfg = Config();
  b.cfg.p_ready = 0.9;
  b.cfg.p_write = 1;
  b.cfg.p_retire = 1;
  b.cfg.p_block_end = 0.8;
  b.cfg.p_pd = 0.2;
  b.cfg.p_ex = 0.2;
  b.cfg.p_pair = 0.3;
  b.cfg.w_replay = 0.4;
  b.cfg.w_start = 0.02;
  for (double& w : b.cfg.w_target) w = 1;
  if (!b.run(15000) || !b.drain()) return false;
  const Covers& c = b.model.cov;
  return require(b, "redirects of both threads in one cycle", c.two_threads_redirect) &&
         require(b, "two block ends in one cycle", c.two_block_ends) &&
         require(b, "losing redirect of one thread", c.lost_redirects);
}

bool test_mode_switch(Bench& b) {
  if (!b.reset(2)) return false;
  for (int i = 0; i < 12; i++) {
    int m = i % 2 == 0 ? MODE_SHARED : MODE_SINGLE;
    if (!b.switch_mode(m)) return false;
    b.progress(m == MODE_SINGLE ? "single-thread phase" : "shared phase");
    b.cfg = traffic_config();
    b.cfg.p_ex = 0.04;
    b.cfg.w_replay = 0.5;
    b.cfg.w_start = 0.1;
    b.cfg.p_ready = 0.5 + 0.04 * i;
    if (!b.run(1500 + 100 * i) || !b.drain()) return false;
  }
  return true;
}

// Two redirects of one thread, one of them out of range
bool pair_with_range_error(Bench& b, int variant) {
  b.cfg = quiet_config();
  b.cfg.p_ready = 1;
  b.cfg.p_write = 1;
  if (!b.run_until([&] { return age(b.transferred_end(0), b.model.th[0].head) >= 6; }, 300, "sent blocks"))
    return false;
  const ThreadState& s = b.model.th[0];
  uint16_t bad = s.head;
  while (bad != uint16_t(s.tail - 1) && s.blocks.at(bad).start_slot == 0) bad++;
  if (bad == uint16_t(s.tail - 1)) return b.drain();
  uint16_t good = uint16_t(s.tail - 1);
  b.hook = [&b, variant, bad, good](Inputs& in) {
    clear_inputs(in);
    const ThreadState& st = b.model.th[0];
    RedirectIn older;
    older.valid = true;
    older.kind = KIND_MISPREDICT;
    older.pc = b.rand64() & kPcMask;
    RedirectIn younger = older;
    if (variant == 2) {
      older.fsn = bad;
      older.slot = st.blocks.at(bad).start_slot;
      younger.fsn = uint16_t(st.tail + 3);
      younger.slot = 0;
    } else {
      older.fsn = bad;
      older.slot = st.blocks.at(bad).start_slot - 1;
      younger.fsn = good;
      younger.slot = st.blocks.at(good).start_slot;
    }
    in.pd = variant == 1 ? younger : older;
    in.ex = variant == 1 ? older : younger;
  };
  if (!b.step()) return false;
  return b.drain();
}

bool test_errors(Bench& b) {
  if (!b.reset(2)) return false;
  b.progress("two redirects of one thread, one out of range");
  for (int i = 0; i < 6; i++) {
    if (!pair_with_range_error(b, i % 3)) return false;
  }
  for (int m = 0; m < 2; m++) {
    if (b.mode != m && !b.switch_mode(m)) return false;
    b.progress(m == MODE_SINGLE ? "single-thread errors and thread 1 inputs" : "shared errors");
    b.cfg = traffic_config();
    b.cfg.p_pd = 0.1;
    b.cfg.p_ex = 0.1;
    b.cfg.p_bad = 0.3;
    b.cfg.p_t1_single = m == MODE_SINGLE ? 0.15 : 0;
    if (!b.run(6000) || !b.drain()) return false;

    // Redirect at a block freed by a record of the same cycle
    b.progress("redirect at a block freed in the same cycle");
    for (int i = 0; i < 10; i++) {
      b.cfg = quiet_config();
      b.cfg.p_ready = 1;
      b.cfg.p_write = 1;
      int t = b.active(1) ? i % 2 : 0;
      if (!b.run_until([&] { return age(b.transferred_end(t), b.model.th[t].head) >= 2; }, 200, "sent blocks"))
        return false;
      b.hook = [&b, t, i](Inputs& in) {
        const ThreadState& s = b.model.th[t];
        in.ret[0] = head_record(b, t, true);
        RedirectIn& r = i % 2 == 0 ? in.pd : in.ex;
        r.valid = true;
        r.tid = t;
        r.kind = i % 4 == 1 ? KIND_REPLAY : KIND_MISPREDICT;
        r.fsn = s.head;
        r.slot = s.blocks.at(s.head).start_slot;
      };
      if (!b.step()) return false;
    }
    if (!b.drain()) return false;
  }
  const Covers& c = b.model.cov;
  return require(b, "redirect_range", c.redirect_range) && require(b, "retire_range", c.retire_range) &&
         require(b, "retire_order", c.retire_order) && require(b, "thread 1 input dropped", c.inputs_dropped);
}

// Every input in the first cycle after reset
void first_cycle_access(Bench& b, Inputs& in, int variant) {
  in.pd.valid = true;
  in.pd.tid = variant == 0 ? 0 : 1;
  in.pd.fsn = uint16_t(b.uniform(0, 3));
  in.pd.slot = b.uniform(0, 15);
  in.pd.pc = b.rand64() & kPcMask;
  if (variant == 0) {
    in.ex = start_redirect(b, 0);
  } else {
    in.ex.valid = true;
    in.ex.tid = 0;
    in.ex.kind = KIND_REPLAY;
    in.ex.fsn = 0;
    in.ex.slot = b.uniform(0, 15);
  }
  in.ex_ctx_change = variant == 0;
  in.ret[0].valid = true;
  in.ret[0].tid = 0;
  in.ret[0].fsn = uint16_t(b.uniform(0, 2));
  in.ret[0].slot = b.uniform(0, 15);
  in.ret[0].block_end = true;
  in.ret[1] = in.ret[0];
  in.ret[1].tid = variant == 0 ? 1 : 0;
  in.wr.valid = true;
  in.wr.tid = 0;
  in.wr.start_pc = b.rand64() & kPcMask;
  in.wr.pred.end_slot = 15;
  in.fetch_ready = true;
  in.stall[0] = b.bern(0.5);
  in.stall[1] = b.bern(0.5);
}

bool test_reset_mid(Bench& b) {
  if (!b.reset(2)) return false;
  for (int i = 0; i < 16; i++) {
    int m = i % 3 == 2 ? MODE_SINGLE : MODE_SHARED;
    if (m != b.mode && !b.switch_mode(m)) return false;
    b.cfg = traffic_config();
    b.cfg.p_ex = 0.04;
    b.cfg.w_replay = 0.5;
    b.cfg.p_ready = 0.7;
    if (!b.run(b.uniform(100, 1500))) return false;
    b.progress("reset in mid-traffic");
    if (!b.reset(int(b.uniform(1, 3)))) return false;
    b.hook = [&b, i](Inputs& in) { first_cycle_access(b, in, i % 2); };
    if (!b.step()) return false;
    b.cfg = traffic_config();
    if (!b.run(b.uniform(50, 300)) || !b.drain()) return false;
  }
  return true;
}

bool test_random_init(Bench& b) {
  b.progress("reset from a random initial state");
  if (!b.reset(1)) return false;
  b.hook = [&b](Inputs& in) { first_cycle_access(b, in, 1); };
  b.cfg = traffic_config();
  if (!b.step() || !b.run(3000) || !b.drain()) return false;
  if (!b.switch_mode(MODE_SHARED) || !b.run(3000) || !b.drain()) return false;
  return true;
}

// Settled corners

Proj current_proj(const Bench& b, int t) {
  Proj pj;
  pj.head = b.model.th[t].head;
  pj.last_valid = b.model.th[t].last_valid;
  pj.last_slot = b.model.th[t].last_slot;
  return pj;
}

RedirectIn redirect_at(Bench& b, int t, uint32_t kind, uint16_t fsn, uint32_t slot) {
  RedirectIn r;
  r.valid = true;
  r.tid = t;
  r.kind = kind;
  r.fsn = fsn;
  r.slot = slot;
  r.type = b.uniform(BR_NONE, BR_ICALL);
  r.rvc = b.uniform(0, 1);
  r.taken = b.uniform(0, 1);
  r.pc = b.rand64() & kPcMask;
  r.priv = 1;
  r.asid = 7;
  return r;
}

// Present a mispredict at (fsn, slot) on the predecode or the execute port
void drive_mispredict(Bench& b, Inputs& in, int t, uint16_t fsn, uint32_t slot, bool predecode) {
  RedirectIn r = redirect_at(b, t, KIND_MISPREDICT, fsn, slot);
  if (predecode) {
    in.pd = r;
  } else {
    in.ex = r;
  }
}

// Send the first blocks of thread t, then hold t away from the cache while more are written
bool fill_unsent(Bench& b, int t, uint16_t sent, uint16_t unsent) {
  b.cfg = quiet_config();
  b.cfg.p_ready = 1;
  b.every = [&b, t, sent](Inputs& in) {
    in.stall[1 - t] = true;
    if (age(b.model.th[t].tail, b.model.th[t].head) < sent) in.wr = b.wide_write(t);
  };
  if (!b.run_until([&] { return age(b.transferred_end(t), b.model.th[t].head) >= sent && !b.model.stage.valid; },
                   300, "blocks sent"))
    return false;
  uint16_t total = uint16_t(sent + unsent);
  b.every = [&b, t, total](Inputs& in) {
    in.stall[0] = true;
    in.stall[1] = true;
    if (b.model.occupancy(t) < total) in.wr = b.wide_write(t);
  };
  if (!b.run_until([&] { return b.model.occupancy(t) >= total && !b.model.stage.valid; }, 300, "blocks written"))
    return false;
  b.every = [](Inputs& in) {
    in.stall[0] = true;
    in.stall[1] = true;
  };
  return true;
}

// Let thread t send until block fsn has gone out, then retire everything
bool release_and_drain(Bench& b, int t, uint16_t fsn) {
  b.every = nullptr;
  b.cfg = quiet_config();
  b.cfg.p_ready = 1;
  if (b.model.inflight(t, fsn, b.model.th[t].head)) {
    uint16_t target = uint16_t(fsn + 1);
    if (!b.run_until([&] { return age(b.transferred_end(t), b.model.th[t].head) >= age(target, b.model.th[t].head); },
                     300, "block sent"))
      return false;
  }
  return b.drain();
}

// A replay at a block that has not been sent leaves issue alone, and the block later goes out from the replay slot
bool corner_replay_ahead(Bench& b, int t, int variant) {
  if (!fill_unsent(b, t, 2, 8)) return false;
  const ThreadState& s = b.model.th[t];
  uint16_t f = uint16_t(s.issue + 1 + variant % 3);
  const Block& blk = s.blocks.at(f);
  uint32_t k = b.uniform(blk.start_slot + 1, blk.end_slot);
  bool choose = variant % 2 == 1;
  b.hook = [&b, t, f, k, choose](Inputs& in) {
    clear_inputs(in);
    in.ex = redirect_at(b, t, KIND_REPLAY, f, k);
    in.stall[t] = !choose;
  };
  if (!b.step()) return false;
  return release_and_drain(b, t, f);
}

// A mispredict of the thread of a pending replay cancels the replay when the replay lies after it
bool corner_mispredict_after_replay(Bench& b, int t, int variant) {
  if (!fill_unsent(b, t, 6, 2)) return false;
  const ThreadState& s = b.model.th[t];
  uint16_t f = uint16_t(s.head + 2);
  const Block& blk = s.blocks.at(f);
  uint32_t k = b.uniform(blk.start_slot + 1, blk.end_slot);
  b.hook = [&b, t, f, k](Inputs& in) {
    clear_inputs(in);
    in.ex = redirect_at(b, t, KIND_REPLAY, f, k);
  };
  if (!b.step()) return false;
  uint16_t mf = f;
  uint32_t mk = 0;
  switch (variant % 4) {
    case 0:
      mk = b.uniform(blk.start_slot, k - 1);
      break;
    case 1:
      mk = b.uniform(k, blk.end_slot);
      break;
    case 2:
      mf = uint16_t(f - 1);
      mk = s.blocks.at(mf).end_slot;
      break;
    default:
      mf = uint16_t(f + 1);
      mk = s.blocks.at(mf).start_slot;
      break;
  }
  bool predecode = variant / 4 % 2 == 1;
  b.hook = [&b, t, mf, mk, predecode](Inputs& in) {
    clear_inputs(in);
    drive_mispredict(b, in, t, mf, mk, predecode);
  };
  if (!b.step()) return false;
  return release_and_drain(b, t, mf);
}

// A mispredict at (f, k) below a pending replay (f, k') cancels the replay and f is not sent again.
// With issue at f, issue passes f at once, also when the arbiter chooses f in the same cycle. With
// issue before f, f is skipped when issue reaches it, unless a later replay at (f, j) replaces the skip.
bool corner_mispredict_below_replay(Bench& b, int t, int variant) {
  int shape = variant / 2 % 4;
  bool predecode = variant % 2 == 1;
  bool issue_at_f = shape < 2;
  if (!fill_unsent(b, t, issue_at_f ? 5 : 2, issue_at_f ? 3 : 8)) return false;
  const ThreadState& s = b.model.th[t];
  uint16_t f = issue_at_f ? uint16_t(s.head + 2) : uint16_t(s.issue + 2);
  Block blk = s.blocks.at(f);
  if (blk.end_slot < blk.start_slot + 2) return b.fail("testbench: block too short for the case");
  uint32_t k_replay = b.uniform(blk.start_slot + 2, blk.end_slot);
  uint32_t k = b.uniform(blk.start_slot + 1, k_replay - 1);
  b.hook = [&b, t, f, k_replay](Inputs& in) {
    clear_inputs(in);
    in.ex = redirect_at(b, t, KIND_REPLAY, f, k_replay);
  };
  if (!b.step()) return false;
  if (!s.replay_pending || s.replay_fsn != f) return b.fail("testbench: replay not pending");
  if (issue_at_f != (s.issue == f)) return b.fail("testbench: issue not where the case needs it");

  // The mispredict, with the arbiter free to choose f in the same cycle for shape 1
  bool choose = shape == 1;
  b.hook = [&b, t, f, k, predecode, choose](Inputs& in) {
    clear_inputs(in);
    if (choose) in.stall[t] = false;
    drive_mispredict(b, in, t, f, k, predecode);
  };
  uint64_t chosen_before = b.model.cov.replay_cancel_chosen;
  if (!b.step()) return false;
  if (choose && b.model.cov.replay_cancel_chosen == chosen_before) return b.fail("testbench: f not chosen with the mispredict");
  if (choose && b.model.stage.valid) return b.fail("a block is presented after the cancelled choice");
  if (issue_at_f && (s.replay_pending || s.issue != uint16_t(f + 1))) return b.fail("issue did not pass f");
  if (!issue_at_f && !(s.replay_pending && s.replay_skip)) return b.fail("testbench: no skip of f");

  // Shape 3: a later replay at (f, j) with j at or below k is older and replaces the skip
  if (shape == 3) {
    uint32_t j = b.uniform(blk.start_slot, k);
    b.hook = [&b, t, f, j](Inputs& in) {
      clear_inputs(in);
      in.ex = redirect_at(b, t, KIND_REPLAY, f, j);
    };
    if (!b.step()) return false;
    if (!s.replay_pending || s.replay_skip || s.replay_slot != j) return b.fail("replay did not replace the skip");
    return release_and_drain(b, t, f);
  }
  b.forbid_valid = true;
  b.forbid_tid = t;
  b.forbid_fsn = f;
  bool ok = release_and_drain(b, t, f);
  b.forbid_valid = false;
  return ok;
}

// A replay at or after a pending replay leaves it in force
bool corner_younger_replay(Bench& b, int t, int variant) {
  if (!fill_unsent(b, t, 5, 3)) return false;
  const ThreadState& s = b.model.th[t];
  uint16_t f = uint16_t(s.head + 1);
  const Block& blk = s.blocks.at(f);
  uint32_t k = b.uniform(blk.start_slot, blk.end_slot);
  b.hook = [&b, t, f, k](Inputs& in) {
    clear_inputs(in);
    in.ex = redirect_at(b, t, KIND_REPLAY, f, k);
  };
  if (!b.step()) return false;
  uint16_t g = variant % 2 == 0 ? f : uint16_t(f + 1 + variant / 2 % 2);
  const Block& gb = s.blocks.at(g);
  uint32_t j = g == f ? b.uniform(k, blk.end_slot) : b.uniform(gb.start_slot, gb.end_slot);
  uint64_t kept = b.model.cov.replay_younger_kept;
  b.hook = [&b, t, g, j](Inputs& in) {
    clear_inputs(in);
    in.ex = redirect_at(b, t, KIND_REPLAY, g, j);
  };
  if (!b.step()) return false;
  if (b.model.cov.replay_younger_kept == kept || s.replay_fsn != f || s.replay_slot != k) {
    return b.fail("a younger replay replaced the pending one");
  }
  return release_and_drain(b, t, uint16_t(f + 2));
}

// A block chosen in the cycle of its truncation goes out with its old end, and later sends carry the new one
bool corner_choice_truncated(Bench& b, int t, int variant) {
  if (!fill_unsent(b, t, 1, 4)) return false;
  const ThreadState& s = b.model.th[t];
  uint16_t f = s.issue;
  const Block& blk = s.blocks.at(f);
  uint32_t k = b.uniform(blk.start_slot, blk.end_slot);
  bool predecode = variant % 2 == 1;
  b.hook = [&b, t, f, k, predecode](Inputs& in) {
    clear_inputs(in);
    in.stall[t] = false;
    drive_mispredict(b, in, t, f, k, predecode);
  };
  if (!b.step()) return false;
  if (!b.model.stage.valid || b.model.stage.req.fsn != f) return b.fail("testbench: block not chosen with its truncation");
  b.every = nullptr;
  b.cfg = quiet_config();
  b.cfg.p_ready = 1;
  if (!b.run_until([&] { return !b.model.stage.valid; }, 10, "transfer")) return false;

  // Send the truncated block again
  uint32_t start = b.model.th[t].blocks.at(f).start_slot;
  b.hook = [&b, t, f, start](Inputs& in) {
    clear_inputs(in);
    in.ex = redirect_at(b, t, KIND_REPLAY, f, start);
  };
  if (!b.step()) return false;
  return release_and_drain(b, t, f);
}

// A block chosen in the cycle after its truncation goes out with the truncated end
bool corner_choice_after_truncation(Bench& b, int t, int variant) {
  if (!fill_unsent(b, t, 1 + variant / 2 % 2, 4)) return false;
  const ThreadState& s = b.model.th[t];
  uint16_t f = s.issue;
  const Block& blk = s.blocks.at(f);
  uint32_t k = b.uniform(blk.start_slot, blk.end_slot);
  bool predecode = variant % 2 == 1;
  b.hook = [&b, t, f, k, predecode](Inputs& in) {
    clear_inputs(in);
    drive_mispredict(b, in, t, f, k, predecode);
  };
  if (!b.step()) return false;
  if (b.model.stage.valid) return b.fail("testbench: block chosen in the cycle of its truncation");

  // Offer the cache slot in the next cycle
  b.hook = [t](Inputs& in) {
    clear_inputs(in);
    in.stall[t] = false;
  };
  if (!b.step()) return false;
  const FetchReq& req = b.model.stage.req;
  if (!b.model.stage.valid || req.fsn != f || req.end_slot != k) {
    return b.fail("testbench: block not chosen in the cycle after its truncation");
  }
  b.model.cov.choice_after_truncation++;
  b.every = nullptr;
  b.cfg = quiet_config();
  b.cfg.p_ready = 1;
  if (!b.run_until([&] { return !b.model.stage.valid; }, 10, "transfer")) return false;
  return b.drain();
}

// A start beats a predecode redirect of its thread that is out of range, which still raises its error
bool corner_start_bad_pd(Bench& b, int t, int variant) {
  b.cfg = quiet_config();
  b.cfg.p_ready = 1;
  b.cfg.p_write = 1;
  if (!b.run_until([&] { return age(b.transferred_end(t), b.model.th[t].head) >= 3; }, 300, "sent blocks"))
    return false;
  b.hook = [&b, t, variant](Inputs& in) {
    clear_inputs(in);
    Proj pj = current_proj(b, t);
    in.ex = start_redirect(b, t);
    if (variant % 3 == 2) {
      // A block freed by a record of the same cycle is out of range
      in.ret[0] = head_record(b, t, true);
      in.pd = redirect_at(b, t, KIND_MISPREDICT, pj.head, b.model.th[t].blocks.at(pj.head).start_slot);
    } else {
      in.pd = b.range_error_redirect(t, SRC_PREDECODE, pj);
    }
    if (variant % 3 == 1 && b.active(1 - t)) {
      in.ret[1] = b.range_error_retire(1 - t, current_proj(b, 1 - t));
    }
  };
  if (!b.step()) return false;
  return b.drain();
}

// Retiring blocks never sent pulls issue along with head, also under a redirect of the same cycle
bool corner_retire_unsent(Bench& b, int t, int variant) {
  uint16_t sent = variant % 2 == 0 ? 0 : 2;
  if (!fill_unsent(b, t, sent, 8)) return false;
  int rounds = sent == 0 ? 1 : 2;
  for (int round = 0; round < rounds; round++) {
    bool last = round == rounds - 1;
    int redirect = last ? variant % 4 : 0;
    b.hook = [&b, t, redirect, last](Inputs& in) {
      clear_inputs(in);
      const ThreadState& s = b.model.th[t];
      uint16_t h = s.head;
      in.ret[0] = head_record(b, t, true);
      in.ret[1] = in.ret[0];
      in.ret[1].fsn = uint16_t(h + 1);
      in.ret[1].slot = s.blocks.at(uint16_t(h + 1)).end_slot;
      in.ret[1].type = BR_NONE;
      in.ret[1].taken = 0;
      uint16_t f = uint16_t(h + 3);
      const Block& blk = s.blocks.at(f);
      if (redirect == 1) in.ex = redirect_at(b, t, KIND_MISPREDICT, f, blk.end_slot);
      if (redirect == 2) in.ex = redirect_at(b, t, KIND_REPLAY, f, blk.start_slot);
      if (redirect == 3) in.pd = redirect_at(b, t, KIND_MISPREDICT, f, blk.start_slot);
      // Offer the cache slot in the last round; the arbiter must not choose a block retired in it
      in.stall[t] = !last;
    };
    if (!b.step()) return false;
  }
  if (!b.run(2)) return false;
  return release_and_drain(b, t, b.model.th[t].head);
}

// Four dropped inputs of one kind in one cycle add 3
bool corner_four_drops(Bench& b, int kind) {
  b.cfg = quiet_config();
  b.cfg.p_ready = 1;
  b.cfg.p_write = 1;
  if (!b.run(12)) return false;
  b.hook = [&b, kind](Inputs& in) {
    clear_inputs(in);
    b.four_drops(in, nullptr, kind);
  };
  if (!b.step()) return false;
  return b.drain();
}

bool test_corners(Bench& b) {
  if (!b.reset(2)) return false;
  for (int m = 0; m < 2; m++) {
    if (b.mode != m && !b.switch_mode(m)) return false;
    for (int t = 0; t < kThreads; t++) {
      if (!b.active(t)) continue;
      b.progress("replay of a block not yet sent");
      for (int v = 0; v < 6; v++) {
        if (!corner_replay_ahead(b, t, v)) return false;
      }
      b.progress("mispredict after a pending replay");
      for (int v = 0; v < 16; v++) {
        if (!corner_mispredict_after_replay(b, t, v)) return false;
      }
      b.progress("mispredict below a pending replay slot");
      for (int v = 0; v < 8; v++) {
        if (!corner_mispredict_below_replay(b, t, v)) return false;
      }
      b.progress("replay at or after a pending replay");
      for (int v = 0; v < 4; v++) {
        if (!corner_younger_replay(b, t, v)) return false;
      }
      b.progress("choice of a block in the cycle of its truncation");
      for (int v = 0; v < 4; v++) {
        if (!corner_choice_truncated(b, t, v)) return false;
      }
      b.progress("choice of a block in the cycle after its truncation");
      for (int v = 0; v < 4; v++) {
        if (!corner_choice_after_truncation(b, t, v)) return false;
      }
      b.progress("start with an out-of-range predecode redirect");
      for (int v = 0; v < 6; v++) {
        if (!corner_start_bad_pd(b, t, v)) return false;
      }
      b.progress("retire of blocks never sent");
      for (int v = 0; v < 8; v++) {
        if (!corner_retire_unsent(b, t, v)) return false;
      }
    }
    b.progress("four drops in one cycle");
    for (int v = 0; v < 4; v++) {
      if (!corner_four_drops(b, m == MODE_SINGLE ? v % 2 : 1)) return false;
    }

    // Random traffic with every corner enabled
    b.progress("random traffic over the corners");
    b.cfg = traffic_config();
    b.cfg.p_ready = 0.6;
    b.cfg.p_stall = 0.2;
    b.cfg.p_retire = 0.6;
    b.cfg.p_pd = 0.08;
    b.cfg.p_ex = 0.15;
    b.cfg.w_replay = 1;
    b.cfg.w_start = 0.05;
    b.cfg.p_pair = 0.1;
    b.cfg.p_replay_ahead = 0.4;
    b.cfg.p_retire_unsent = 0.2;
    b.cfg.p_burst = 0.01;
    b.cfg.p_start_bad_pd = 0.5;
    b.cfg.p_bad = 0.02;
    b.cfg.p_t1_single = m == MODE_SINGLE ? 0.02 : 0;
    for (double& w : b.cfg.w_target) w = 1;
    if (!b.run(10000) || !b.drain()) return false;
  }
  const Covers& c = b.model.cov;
  return require(b, "replay of a block not yet sent", c.replay_ahead) &&
         require(b, "replay ahead of a choice that stands", c.replay_ahead_chosen) &&
         require(b, "block sent from a replay slot set before its first send", c.replay_ahead_sent) &&
         require(b, "mispredict cancels a pending replay later in its block", c.replay_cancel_same) &&
         require(b, "mispredict cancels a pending replay of a younger block", c.replay_cancel_younger) &&
         require(b, "mispredict at or after a pending replay in its block keeps it", c.replay_kept_same) &&
         require(b, "mispredict before a pending replay keeps it", c.replay_kept) &&
         require(b, "mispredict below a pending replay with issue at f", c.replay_cancel_no_resend) &&
         require(b, "choice of f cancelled by a mispredict below its pending replay", c.replay_cancel_chosen) &&
         require(b, "skip of f set", c.skip_set) &&
         require(b, "issue stepped past a skipped block", c.skip_stepped) &&
         require(b, "skip replaced by an older replay", c.skip_replaced) &&
         require(b, "replay at or after a pending replay", c.replay_younger_kept) &&
         require(b, "replay in the cycle that chooses its pending block", c.replay_choice_cancelled) &&
         require(b, "block chosen in the cycle of its truncation", c.choice_truncated) &&
         require(b, "block chosen in the cycle after its truncation", c.choice_after_truncation) &&
         require(b, "truncated block sent again", c.truncated_sent) &&
         require(b, "start beats an out-of-range predecode redirect", c.start_bad_pd) &&
         require(b, "block retired before it was sent", c.retire_unsent) &&
         require(b, "retire past issue with a redirect of the same cycle", c.retire_unsent_redirect) &&
         require(b, "block chosen in the cycle of its retirement", c.chosen_retired) &&
         require(b, "four errors in one cycle", c.errors_saturated) &&
         require(b, "four thread 1 inputs dropped in one cycle", c.dropped_saturated);
}

// Repairs and the push flag

// Write n blocks of thread t with end types of one group and send them all
bool fill_sent(Bench& b, int t, uint16_t n, int call_group) {
  b.cfg = quiet_config();
  b.cfg.p_ready = 1;
  b.every = [&b, t, n, call_group](Inputs& in) {
    if (b.model.occupancy(t) >= n) return;
    in.wr = b.wide_write(t);
    if (call_group == 1) {
      in.wr.pred.end_type = b.uniform(0, 1) ? BR_CALL : BR_ICALL;
    } else if (call_group == 0) {
      static const uint32_t others[4] = {BR_COND, BR_JAL, BR_JALR, BR_RET};
      in.wr.pred.end_type = others[b.uniform(0, 3)];
    }
    in.wr.pred.taken = in.wr.pred.end_type == BR_COND ? b.uniform(0, 1) : 1;
  };
  bool ok = b.run_until(
      [&] {
        return b.model.occupancy(t) >= n && b.transferred_end(t) == b.model.th[t].tail && !b.model.stage.valid;
      },
      400, "blocks written and sent");
  b.every = nullptr;
  return ok;
}

// Block-end record of block fsn of thread t, the first record of that block
RetireIn block_end_record(Bench& b, int t, uint16_t fsn) {
  const Block& blk = b.model.th[t].blocks.at(fsn);
  RetireIn r;
  r.valid = true;
  r.tid = t;
  r.fsn = fsn;
  r.slot = blk.end_slot;
  r.type = blk.end_type;
  r.rvc = blk.end_rvc;
  r.taken = blk.taken;
  r.target = blk.next_pc;
  r.block_end = true;
  return r;
}

Repair mispredict_repair(const Block& blk, const RedirectIn& r, bool ctx_change) {
  Repair p;
  p.valid = true;
  p.restore = true;
  p.apply = true;
  p.clear = blk.hist_mark || ctx_change;
  p.ckpt = blk.ckpt;
  p.slot = r.slot;
  p.type = r.type;
  p.rvc = r.rvc;
  p.taken = r.taken;
  p.pc = r.pc;
  return p;
}

// Check the scoreboard's repair for the next cycle against the value worked out for the case
bool expect_repair(Bench& b, int t, const Repair& want, const char* what) {
  const Repair& got = b.model.rep_cur[t];
  bool same = got.valid == want.valid;
  if (same && want.valid) {
    same = got.restore == want.restore && got.apply == want.apply && got.clear == want.clear &&
           (!want.restore || got.ckpt == want.ckpt);
    if (same && want.apply) {
      same = got.slot == want.slot && got.type == want.type && got.rvc == want.rvc && got.taken == want.taken &&
             got.pc == want.pc;
    }
  }
  if (same) return true;
  return b.fail(std::string("testbench: scoreboard repair of thread ") + std::to_string(t) + " differs from the " +
                what + " case");
}

// Start of thread t in the cycle of one or two block-end records of t. The repair restores the
// block that is head after the records, or nothing when they free every block.
bool repair_start_with_records(Bench& b, int t, int ends, bool free_all, int variant, bool wrap = false) {
  if (!b.drain()) return false;

  // Move head so that the restored block is the first past a multiple of 32
  while (wrap && uint16_t(b.model.th[t].head + ends) % 32 != 0) {
    if (!fill_sent(b, t, 1, -1) || !b.drain()) return false;
  }
  uint16_t n = free_all ? uint16_t(ends) : uint16_t(ends + 1 + b.uniform(0, 3));
  if (!fill_sent(b, t, n, -1)) return false;
  const ThreadState& s = b.model.th[t];
  uint16_t h = s.head;
  Repair want;
  want.valid = true;
  want.clear = true;
  want.restore = !free_all;
  if (want.restore) want.ckpt = s.blocks.at(uint16_t(h + ends)).ckpt;
  b.hook = [&b, t, ends, free_all, variant, h](Inputs& in) {
    clear_inputs(in);
    const Block& head = b.model.th[t].blocks.at(h);
    if (ends == 2) {
      in.ret[0] = block_end_record(b, t, h);
      in.ret[1] = block_end_record(b, t, uint16_t(h + 1));
    } else if (variant % 3 == 0) {
      in.ret[0] = block_end_record(b, t, h);
    } else if (variant % 3 == 1) {
      // Lane 0 empty or another thread's record, lane 1 the block end
      in.ret[1] = block_end_record(b, t, h);
      if (b.active(1 - t) && b.model.occupancy(1 - t) > 0) in.ret[0] = head_record(b, 1 - t, false);
    } else {
      // A record inside the head block, then its block end
      in.ret[0] = block_end_record(b, t, h);
      in.ret[0].block_end = false;
      in.ret[0].slot = head.start_slot;
      in.ret[0].type = BR_COND;
      in.ret[0].taken = 0;
      in.ret[1] = block_end_record(b, t, h);
    }
    in.ex = start_redirect(b, t);
    // A predecode mispredict of the same thread loses to the start
    if (!free_all && variant % 2 == 1) {
      uint16_t f = uint16_t(h + ends);
      in.pd = redirect_at(b, t, KIND_MISPREDICT, f, b.model.th[t].blocks.at(f).start_slot);
    }
  };
  if (!b.step()) return false;
  if (b.model.occupancy(t) != 0) return b.fail("testbench: start left blocks in flight");
  if (!expect_repair(b, t, want, "start with block-end records")) return false;
  b.cfg = quiet_config();
  if (!b.run(2)) return false;
  return b.drain();
}

// Mispredict that truncates a call block to another end type, or another block to a call at k.
// The repair restores the block's checkpoint, and its block-end record later carries the push
// flag of the truncated end.
bool repair_truncate(Bench& b, int t, bool to_call, int variant) {
  if (!b.drain()) return false;
  uint16_t n = uint16_t(3 + b.uniform(0, 2));
  if (!fill_sent(b, t, n, to_call ? 0 : 1)) return false;
  const ThreadState& s = b.model.th[t];
  uint16_t h = s.head;
  uint16_t f = uint16_t(h + variant % 3);
  const Block& blk = s.blocks.at(f);
  RedirectIn r = redirect_at(b, t, KIND_MISPREDICT, f, b.uniform(blk.start_slot, blk.end_slot));
  if (to_call) {
    r.type = variant % 2 ? BR_CALL : BR_ICALL;
    r.taken = 1;
  } else {
    static const uint32_t others[5] = {BR_NONE, BR_COND, BR_JAL, BR_JALR, BR_RET};
    r.type = others[b.uniform(0, 4)];
    r.taken = r.type == BR_NONE ? 0 : r.type == BR_COND ? b.uniform(0, 1) : 1;
  }
  bool predecode = variant / 2 % 2 == 1;
  bool ctx_change = !predecode && variant % 2 == 1;
  Repair want = mispredict_repair(blk, r, ctx_change);
  b.hook = [r, predecode, ctx_change](Inputs& in) {
    clear_inputs(in);
    in.ex_ctx_change = ctx_change;
    if (predecode) {
      in.pd = r;
    } else {
      in.ex = r;
    }
  };
  if (!b.step()) return false;
  if (!expect_repair(b, t, want, to_call ? "truncation to a call" : "truncation of a call")) return false;

  // Retire up to f, one block end per cycle
  for (uint16_t x = h; x != uint16_t(f + 1); x++) {
    b.hook = [&b, t, x](Inputs& in) {
      clear_inputs(in);
      in.ret[0] = block_end_record(b, t, x);
    };
    if (!b.step()) return false;
  }
  const TrainRec& tr = b.model.tr_cur[0];
  if (!tr.valid || tr.rec.fsn != f || tr.ras_push != to_call) {
    return b.fail("testbench: scoreboard push flag of the truncated block differs from the case");
  }
  b.cfg = quiet_config();
  if (!b.run(2)) return false;
  return b.drain();
}

// Redirects of both threads in one cycle, the predecode one of thread a a mispredict and the
// execute one of the other thread a mispredict, start or replay, with or without block ends
bool repair_both_threads(Bench& b, int variant) {
  if (!b.drain()) return false;
  int a = variant % 2;
  uint32_t kind = uint32_t(variant / 2 % 3);
  bool records = variant / 6 % 2 == 1;
  for (int t = 0; t < kThreads; t++) {
    if (!fill_sent(b, t, uint16_t(3 + b.uniform(0, 3)), -1)) return false;
  }
  uint16_t h[kThreads] = {b.model.th[0].head, b.model.th[1].head};
  uint16_t first = records ? 1 : 0;
  uint16_t fa = uint16_t(h[a] + first + b.uniform(0, 1));
  uint16_t fb = uint16_t(h[1 - a] + first + b.uniform(0, 1));
  const Block& ba = b.model.th[a].blocks.at(fa);
  const Block& bb = b.model.th[1 - a].blocks.at(fb);
  RedirectIn pd = redirect_at(b, a, KIND_MISPREDICT, fa, b.uniform(ba.start_slot, ba.end_slot));
  RedirectIn ex = kind == KIND_START ? start_redirect(b, 1 - a)
                                     : redirect_at(b, 1 - a, kind, fb, b.uniform(bb.start_slot, bb.end_slot));
  // The context change of the execute redirect clears only a mispredict or a start
  bool ctx_change = variant / 12 % 2 == 1;
  Repair want[kThreads];
  want[a] = mispredict_repair(ba, pd, false);
  if (kind == KIND_MISPREDICT) {
    want[1 - a] = mispredict_repair(bb, ex, ctx_change);
  } else if (kind == KIND_START) {
    want[1 - a].valid = true;
    want[1 - a].clear = true;
    want[1 - a].restore = true;
    want[1 - a].ckpt = b.model.th[1 - a].blocks.at(uint16_t(h[1 - a] + first)).ckpt;
  }
  b.hook = [&b, pd, ex, records, h, ctx_change](Inputs& in) {
    clear_inputs(in);
    in.pd = pd;
    in.ex = ex;
    in.ex_ctx_change = ctx_change;
    if (records) {
      in.ret[0] = block_end_record(b, 0, h[0]);
      in.ret[1] = block_end_record(b, 1, h[1]);
    }
  };
  if (!b.step()) return false;
  for (int t = 0; t < kThreads; t++) {
    if (!expect_repair(b, t, want[t], "two-thread redirect")) return false;
  }
  b.cfg = quiet_config();
  if (!b.run(2)) return false;
  return b.drain();
}

// One mispredict of thread t at fsn on the predecode or execute port, beside an optional
// mispredict of the other thread at ofsn on the other port, and the clear bits that the case
// expects of the two repairs
bool clear_step(Bench& b, int t, uint16_t fsn, bool predecode, bool ctx_change, bool want_clear, int ofsn,
                bool want_other_clear, const char* what) {
  int u = 1 - t;
  const Block& blk = b.model.th[t].blocks.at(fsn);
  RedirectIn r = redirect_at(b, t, KIND_MISPREDICT, fsn, b.uniform(blk.start_slot, blk.end_slot));
  Repair want = mispredict_repair(blk, r, ctx_change);
  want.clear = want_clear;
  RedirectIn o;
  Repair want_other;
  if (ofsn >= 0) {
    const Block& oblk = b.model.th[u].blocks.at(uint16_t(ofsn));
    o = redirect_at(b, u, KIND_MISPREDICT, uint16_t(ofsn), b.uniform(oblk.start_slot, oblk.end_slot));
    want_other = mispredict_repair(oblk, o, false);
    want_other.clear = want_other_clear;
  }
  b.hook = [r, o, predecode, ctx_change](Inputs& in) {
    clear_inputs(in);
    in.ex_ctx_change = ctx_change;
    (predecode ? in.pd : in.ex) = r;
    if (o.valid) (predecode ? in.ex : in.pd) = o;
  };
  if (!b.step()) return false;
  return expect_repair(b, t, want, what) && (ofsn < 0 || expect_repair(b, u, want_other, what));
}

// An execute context change at h+3 clears thread t's histories and marks its blocks h to h+3. A
// mispredict at a marked block clears, also in the cycle that presents the first clear, while one
// at a block written later restores, and the other thread's blocks carry no mark.
bool clear_marks(Bench& b, int t, int variant) {
  if (!b.drain()) return false;
  int u = 1 - t;
  bool other = b.active(u);
  bool predecode = variant % 2 == 1;
  if (!fill_sent(b, t, 6, -1)) return false;
  if (other && !fill_sent(b, u, 2, -1)) return false;
  uint16_t h = b.model.th[t].head;
  int oh = other ? int(b.model.th[u].head) : -1;
  int oh_late = other ? int(uint16_t(oh + 1)) : -1;

  // Clear, then mispredicts at marked blocks in the next two cycles
  if (!clear_step(b, t, uint16_t(h + 3), false, true, true, -1, false, "execute context change")) return false;
  if (!clear_step(b, t, uint16_t(h + 1), predecode, false, true, oh_late, false, "marked block in the clear cycle"))
    return false;
  if (!clear_step(b, t, h, !predecode, false, true, oh, false, "marked block after the clear")) return false;

  // Blocks written after the clear restore, and the marked head clears again
  if (!fill_sent(b, t, 4, -1)) return false;
  if (!clear_step(b, t, uint16_t(h + 2), predecode, false, false, -1, false, "block written after the clear"))
    return false;
  if (!clear_step(b, t, h, !predecode, false, true, -1, false, "marked head after a restore")) return false;
  b.cfg = quiet_config();
  if (!b.run(2)) return false;
  return b.drain();
}

bool test_repair(Bench& b) {
  if (!b.reset(2)) return false;
  for (int m = 0; m < 2; m++) {
    if (b.mode != m && !b.switch_mode(m)) return false;
    for (int t = 0; t < kThreads; t++) {
      if (!b.active(t)) continue;
      b.progress("start with one and two block-end records");
      for (int v = 0; v < 6; v++) {
        for (int ends = 1; ends <= 2; ends++) {
          if (!repair_start_with_records(b, t, ends, false, v)) return false;
          if (!repair_start_with_records(b, t, ends, true, v)) return false;
        }
      }
      b.progress("start restoring a block past a multiple of 32");
      for (int ends = 1; ends <= 2; ends++) {
        if (!repair_start_with_records(b, t, ends, false, ends, true)) return false;
      }
      b.progress("mispredict that truncates a call and one that truncates to a call");
      for (int v = 0; v < 6; v++) {
        if (!repair_truncate(b, t, false, v) || !repair_truncate(b, t, true, v)) return false;
      }
    }
    b.progress("history clear marks");
    for (int t = 0; t < kThreads; t++) {
      if (!b.active(t)) continue;
      for (int v = 0; v < 4; v++) {
        if (!clear_marks(b, t, v)) return false;
      }
    }
    if (m == MODE_SHARED) {
      b.progress("redirects of both threads in one cycle");
      for (int v = 0; v < 24; v++) {
        if (!repair_both_threads(b, v)) return false;
      }
    }

    // Random mispredicts and starts with block-end bursts
    b.progress("random repairs");
    b.cfg = traffic_config();
    b.cfg.p_retire = 0.9;
    b.cfg.p_block_end = 0.8;
    b.cfg.p_pd = 0.05;
    b.cfg.p_ex = 0.1;
    b.cfg.w_start = 0.5;
    b.cfg.p_pair = m == MODE_SHARED ? 0.2 : 0;
    for (double& w : b.cfg.w_target) w = 1;
    if (!b.run(6000) || !b.drain()) return false;
  }
  const Covers& c = b.model.cov;
  return require(b, "mispredict repair", c.repair_mispredict) &&
         require(b, "start restoring the head after one block end", c.start_restore[1]) &&
         require(b, "start restoring the head after two block ends", c.start_restore[2]) &&
         require(b, "start with nothing in flight", c.start_no_restore) &&
         require(b, "start after records that free every block", c.start_freed_all) &&
         require(b, "start restoring a block past a multiple of 32", c.start_restore_wrap) &&
         require(b, "repairs of both threads in one cycle", c.two_thread_repairs) &&
         require(b, "block end with the push flag", c.ras_push_records) &&
         require(b, "call block truncated to another end type retired", c.retired_call_to_noncall) &&
         require(b, "block truncated to a call retired", c.retired_noncall_to_call) &&
         require(b, "history clear by a start", c.clear_start) &&
         require(b, "history clear by an execute context change", c.clear_ctx_change) &&
         require(b, "history clear at a marked block", c.clear_marked) &&
         require(b, "history clear at a block marked in the same cycle", c.clear_marked_same_cycle) &&
         require(b, "restore of an unmarked block after a clear", c.restore_unmarked_after_clear);
}

bool test_soak(Bench& b) {
  if (!b.reset(2)) return false;
  const uint64_t total = 800000;
  auto wrapped = [&] { return b.model.cov.wraps[0] > 0 && b.model.cov.wraps[1] > 0; };
  while (b.cycle < total || !wrapped()) {
    Config c;
    c.p_ready = 0.3 + 0.7 * b.uniform(0, 100) / 100.0;
    c.p_stall = 0.1 * b.uniform(0, 100) / 100.0;
    c.p_write = 0.4 + 0.6 * b.uniform(0, 100) / 100.0;
    c.p_retire = 0.2 + 0.8 * b.uniform(0, 100) / 100.0;
    c.p_block_end = 0.3 + 0.7 * b.uniform(0, 100) / 100.0;
    c.p_pd = 0.05 * b.uniform(0, 100) / 100.0;
    c.p_ex = 0.05 * b.uniform(0, 100) / 100.0;
    c.w_replay = 0.5 * b.uniform(0, 100) / 100.0;
    c.w_start = 0.05 * b.uniform(0, 100) / 100.0;
    c.p_pair = 0.1 * b.uniform(0, 100) / 100.0;
    c.p_bad = 0.02 * b.uniform(0, 100) / 100.0;
    c.p_t1_single = 0.01;
    c.p_replay_ahead = 0.4 * b.uniform(0, 100) / 100.0;
    c.p_retire_unsent = 0.1 * b.uniform(0, 100) / 100.0;
    c.p_burst = 0.002 * b.uniform(0, 100) / 100.0;
    c.p_start_bad_pd = 0.5 * b.uniform(0, 100) / 100.0;
    for (double& w : c.w_target) w = b.uniform(0, 4);
    c.w_target[TGT_RANDOM] += 1;
    b.cfg = c;
    if (!b.run(b.uniform(2000, 12000))) return false;

    // Reset only once both threads have wrapped their FSN counters
    uint32_t event = b.uniform(0, 9);
    if (event == 0 && wrapped()) {
      if (!b.reset(int(b.uniform(1, 3)))) return false;
    } else if (event <= 3) {
      if (!b.drain() || !b.switch_mode(b.mode == MODE_SINGLE ? MODE_SHARED : MODE_SINGLE)) return false;
    }
  }
  return b.drain();
}

struct TestEntry {
  const char* name;
  bool (*run)(Bench&);
  uint64_t max_cycles;
};

const TestEntry kTests[] = {
    {"basic", test_basic, 20000},
    {"full_and_empty", test_full_and_empty, 40000},
    {"squash", test_squash, 40000},
    {"replay", test_replay, 40000},
    {"start_any_state", test_start_any_state, 60000},
    {"two_retires_two_redirects", test_two_retires_two_redirects, 40000},
    {"mode_switch", test_mode_switch, 60000},
    {"errors", test_errors, 40000},
    {"reset_mid", test_reset_mid, 80000},
    {"random_init", test_random_init, 20000},
    {"corners", test_corners, 200000},
    {"repair", test_repair, 120000},
    {"soak", test_soak, 2000000},
};

}  // namespace

int main(int argc, char** argv) {
  auto run = [](Bench& bench, const TestEntry& entry) {
    return entry.run(bench) && !bench.failed && bench.check_ledger();
  };
  auto report = [](Bench& bench, const TestEntry& entry, uint64_t seed, bool ok) {
    const Covers& c = bench.model.cov;
    printf("ftq: %s seed %" PRIu64 " cycles %" PRIu64 " writes %" PRIu64 " transfers %" PRIu64 " retired %" PRIu64
           " squashed %" PRIu64 " redirects %" PRIu64 "/%" PRIu64 "/%" PRIu64 "/%" PRIu64
           " (pd, ex, replay, start) errors %" PRIu64 "/%" PRIu64 "/%" PRIu64
           " withdrawn %" PRIu64 " cancelled %" PRIu64 " FSN wraps %" PRIu64 "/%" PRIu64
           " corners %" PRIu64 "/%" PRIu64 "/%" PRIu64 "/%" PRIu64 "/%" PRIu64 "/%" PRIu64 "/%" PRIu64
           " (replay ahead, replay cancelled, truncated choice, choice after truncation, start over bad predecode,"
           " retire unsent, four drops)"
           " either-valued train records %" PRIu64 "\n",
           entry.name, seed, bench.cycle, c.writes, c.transfers, c.retired_blocks, c.squashed_blocks,
           c.redirects[KIND_MISPREDICT][SRC_PREDECODE], c.redirects[KIND_MISPREDICT][SRC_EXECUTE],
           c.redirects[KIND_REPLAY][SRC_EXECUTE], c.redirects[KIND_START][SRC_EXECUTE], c.redirect_range,
           c.retire_range, c.retire_order, c.withdrawn, c.cancelled, c.wraps[0], c.wraps[1], c.replay_ahead,
           c.replay_cancel_same + c.replay_cancel_younger, c.choice_truncated, c.choice_after_truncation,
           c.start_bad_pd, c.retire_unsent, c.errors_saturated + c.dropped_saturated, c.ambiguous_train);
    return ok;
  };
  auto dump = [](Bench& bench) {
    printf("ftq: last inputs\n%s", bench.recent_inputs().c_str());
    printf("%s", bench.state_dump().c_str());
  };
  return chj_tb::run_test<Bench>("ftq", kTests, argc, argv, run, report, dump);
}
