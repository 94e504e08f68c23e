// Correspondence unit testbench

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

#include "Vtb_corr.h"
#include "corr_model.h"
#include "tb_main.h"
#include "tb_bits.h"

using namespace corrref;
using tbbits::Bits;
using tbbits::drive;
using tbbits::Reader;
using tbbits::sample;
using tbbits::Writer;

namespace {

// Package struct widths
constexpr int kCtxW = 6;
constexpr int kRedirectW = 1 + 1 + 2 + 1 + 16 + 4 + 3 + 1 + 1 + kPcW + 1 + kCtxW;
constexpr int kCtrlW = 2 + 1 + 1 + 2 + 4;
constexpr int kSelW = 3 + 1 + 2 + 3;
constexpr int kWalkW = 1 + 1 + 1 + 1 + 1 + 2 + 11 + kSelW;
constexpr int kFlopW = 1 + kSelW;
constexpr int kGrantW = 8;
constexpr int kS1W = 1 + 1 + kCtxW + kPcW + 4;
constexpr int kRespW = 1 + 1 + 1 + 5 + kPcW + 3 + 4 + 1;
constexpr int kPushW = 1 + 1 + kCtxW + 16 + kPcW + 4;
constexpr int kResultW = 1 + kPcW + kPcW + 16;
constexpr int kCompleteW = 1 + 10 + kCtxW + 1 + kResultW;
constexpr int kChainW = 1 + 1 + kCtxW + kPcW + 16 + 1;
constexpr int kConfW = 1 + 5 + 6 + kCtxW + 1;
constexpr int kEvents = 40;
constexpr int kEventsW = 2 * kEvents;
// Event field positions from the LSB, in units of two bits
constexpr int kEvUsable = 17, kEvUsed = 18, kEvWait = 28;

struct Config {
  int mode = 1;
  bool thread1 = true;
  double p_grant = 0.8;
  double p_write_slot = 0.1;
  double p_retire = 0.45;  // per lane
  int share = 32;
  int sites = 6;            // per thread
  double p_same_block = 0.3;  // O and jalr in one block (a list walk)
  int max_fillers = 3;
  double p_early_end = 0.08;  // a block ends before its candidate jalr
  double p_launch = 0.9;
  int launch_delay_min = 2, launch_delay_max = 8;
  int chain_min = 1, chain_max = 20;
  double p_lookahead_chain = 0.3;
  double p_chain_result = 0.85;
  double p_conf = 0.3;  // per lane
  double p_correct = 0.85;
  double p_mispredict = 0.0, p_replay = 0.0, p_start = 0.0, p_ctx_change = 0.2;
  double p_both_redirect = 0.2;
  double p_ctrl_change = 0.0;
  double p_flush = 0.0;  // selective walk request per thread and cycle
  int flush_steps_max = 64;
  Ctrl ctrl;
  int contexts = 2;  // context IDs in use per thread
  bool plant = false;  // wraparound plant of one rarely visited site
};

struct Site {
  uint64_t opc = 0;
  uint64_t jpc = 0;
  bool same_block = false;
  bool rare = false;
};

struct BlockSpec {
  uint64_t start_pc = 0;
  int end_slot = 15;
  int jalr_slot = -1;
  int site = -1;
  bool planted = false;
};

struct Block {
  bool valid = false;
  int tid = 0;
  int ctx = 0;
  BlockSpec spec;
  bool marked = false;
  bool limit_marked = false;
};

struct FtqBlock {
  uint16_t fsn = 0;
  uint64_t serial = 0;
  uint64_t start_pc = 0;
  int end_slot = 15;
  int ctx = 0;
};

struct Chain {
  int state = 0;  // 0 free, 1 running, 2 aborted and still holding its entry
  int tid = 0;
  int ctx = 0;
  uint64_t opc = 0;
  uint16_t ofsn = 0;
  uint64_t serial = 0;
  bool lookahead = false;
  uint32_t jalr_hash = 0;
  int timer = 0;
  bool result = true;
};

struct Launch {
  uint64_t due = 0;
  int tid = 0;
  int ctx = 0;
  uint64_t opc = 0;
  uint16_t ofsn = 0;
  uint64_t serial = 0;
  int site = 0;
};

struct Covers {
  uint64_t checks = 0, hits = 0, simple_usable = 0, lookahead_usable = 0, both_usable = 0, used = 0;
  uint64_t usable_not_confident = 0, usable_pce_off = 0, lookahead_off_blocked = 0, own_push = 0;
  uint64_t fwd_complete = 0, fwd_push = 0, waits = 0, wait_end_chain = 0, wait_end_limit = 0;
  uint64_t wait_end_redirect = 0, marked_no_wait = 0, grant_clears_mark = 0, redirect_clears_mark = 0;
  uint64_t wait_same_cycle_grant = 0, used_across_quarter = 0, lookahead_across_wrap = 0, plants = 0;
  uint64_t plant_blocked = 0, scrubs = 0, wraps = 0, aborts = 0, write_slots = 0, resets = 0;
  uint64_t max_live_results = 0;
  uint64_t flushes = 0, hold_aborts = 0, walk_steps = 0, held_s2_checks = 0, overlapping_walks = 0;
  uint64_t wait_end_empty = 0, limit_mark_carried = 0, redirect_clears_limit = 0, tag_bit4_miss = 0;
  uint64_t marks_across_walk = 0;
  uint64_t cause[7] = {};
};

// Selective walk of one thread as the isolation control runs it
struct SelWalk {
  bool on = false;
  uint64_t a = 0;  // request cycle
  FlopClear sel;
  int steps = 0;
  int next_step = 0;
  bool wr_pending = false;
  uint64_t wr_cycle = 0;
  int wr_row = 0;
};

struct TestEntry;

class Bench {
 public:
  Bench(VerilatedContext* context, std::string test, uint64_t seed)
      : top_(new Vtb_corr(context)), test_(std::move(test)), seed_(seed), rng_(seed) {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->eval();
  }
  ~Bench() { top_->final(); }

  Config cfg;
  CorrModel ref;
  Covers cov;
  uint64_t cycle = 0;
  uint64_t max_cycles = 200000;
  bool failed = false;
  std::string failure;
  std::deque<std::string> recent;
  uint64_t pushes[kThreads] = {0, 0};
  bool hold_grants = false;
  bool hold_launches = false;

  bool bern(double p) { return p > 0 && std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  uint32_t uniform(uint32_t lo, uint32_t hi) { return std::uniform_int_distribution<uint32_t>(lo, hi)(rng_); }

  bool fail(const std::string& why) {
    if (!failed) {
      failed = true;
      failure = "cycle " + std::to_string(cycle) + ": " + why;
    }
    return false;
  }

  void progress(const std::string& what) {
    printf("corr: %s seed %" PRIu64 " cycle %" PRIu64 ": %s\n", test_.c_str(), seed_, cycle, what.c_str());
    fflush(stdout);
  }

  std::string recent_text() const {
    std::string s;
    for (const auto& l : recent) s += "  " + l + "\n";
    return s;
  }

  bool check_widths() {
    top_->eval();
    struct {
      int seen, want;
      const char* name;
    } w[] = {{top_->o_width_redirect, kRedirectW, "redirect_t"}, {top_->o_width_walk, kWalkW, "walk_t"},
             {top_->o_width_s1, kS1W, "pce_s1_req_t"},         {top_->o_width_resp, kRespW, "pce_s2_resp_t"},
             {top_->o_width_push, kPushW, "pce_s2_push_t"},    {top_->o_width_complete, kCompleteW, "pce_complete_t"},
             {top_->o_width_chain, kChainW, "chain_info_t"},   {top_->o_width_conf, kConfW, "pbt_conf_upd_t"},
             {top_->o_width_events, kEventsW, "events_t"},     {top_->o_width_flop_clear, kFlopW, "flop_clear_t"},
             {top_->o_width_grant, kGrantW, "slot_grant_t"}};
    for (const auto& x : w) {
      if (x.seen != x.want) return fail(std::string("width of ") + x.name + " is " + std::to_string(x.seen));
    }
    return true;
  }

  // Program of each thread
  void build_program() {
    for (int t = 0; t < kThreads; t++) {
      sites_[t].clear();
      uint64_t base = (uint64_t(0x40000 + t * 0x1000 + uniform(0, 0x3ff) * 4)) << 4;
      for (int i = 0; i < cfg.sites; i++) {
        Site s;
        uint64_t w = (base >> 4) + uint64_t(i) * 7 + 3;
        s.same_block = bern(cfg.p_same_block);
        if (i < 2 && cfg.p_same_block > 0) s.same_block = i == 0;
        int os = int(uniform(0, 12));
        s.opc = (w << 4) | uint64_t(os);
        if (s.same_block) {
          s.jpc = (w << 4) | uint64_t(uniform(uint32_t(os + 1), 15));
        } else {
          s.jpc = ((w + 1 + uniform(0, 2)) << 4) | uint64_t(uniform(0, 15));
        }
        sites_[t].push_back(s);
      }
      // Give two jalrs one partitioned PBT index and tags that differ in H[4] only
      if (cfg.mode == 2 && cfg.sites >= 4) {
        Site twin = sites_[t][2];
        twin.opc ^= 0x10;
        twin.jpc ^= 0x10;
        sites_[t][3] = twin;
      }
      if (cfg.plant && t == 0) {
        Site s;
        uint64_t w = (base >> 4) + 0x900;
        s.opc = (w << 4) | 3;
        s.rare = true;
        for (uint64_t k = 5;; k++) {
          s.jpc = ((w + k) << 4) | 9;
          bool distinct = true;
          for (const Site& o : sites_[t]) distinct &= (dep_hash(o.jpc) & 31) != (dep_hash(s.jpc) & 31);
          if (distinct) break;
        }
        plant_site_ = int(sites_[t].size());
        sites_[t].push_back(s);
      }
    }
  }

  void reset_state() {
    ref.reset();
    for (int t = 0; t < kThreads; t++) {
      ftq_[t].clear();
      head_[t] = tail_[t] = 0;
      program_[t].clear();
      ctx_[t] = (t << 5) | (int(uniform(0, 1)) << 3) | int(uniform(0, uint32_t(cfg.contexts - 1)));
      recovering_[t] = false;
      started_[t] = true;
    }
    for (auto& b : stage_) b = Block();
    for (auto& c : chains_) c = Chain();
    launches_.clear();
    prev_req_ = S1Req();
    prev_complete_ = Complete();
    prev_push_ = Push();
    walk_row_ = -1;
    for (auto& w : sel_walk_) w = SelWalk();
    parity_ = 0;
  }

  void reset(int n) {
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
    cov.resets++;
  }

  void start_walk() { walk_row_ = 0; }
  bool walk_running() const { return walk_row_ >= 0; }

  bool drained() const {
    for (int t = 0; t < kThreads; t++) {
      if (!ftq_[t].empty()) return false;
    }
    for (const auto& b : stage_) {
      if (b.valid) return false;
    }
    for (const auto& c : chains_) {
      if (c.state != 0) return false;
    }
    for (const auto& w : sel_walk_) {
      if (w.on) return false;
    }
    return launches_.empty() && !ref.waiting[0] && !ref.waiting[1];
  }

  template <std::size_t N>
  void fill(VlWide<N>& port) {
    for (std::size_t i = 0; i < N; i++) port[i] = uint32_t(rng_());
  }
  void fill(QData& port) { port = rng_(); }
  void fill(IData& port) { port = uint32_t(rng_()); }
  void fill(SData& port) { port = uint16_t(rng_()); }

  // Inputs that are not valid carry random bits
  void randomize_idle_inputs() {
    Bits b(kRedirectW);
    b.randomize(rng_);
    b.set(kRedirectW - 1, 1, 0);
    drive(top_->i_redirect_pd, b);
    b.randomize(rng_);
    b.set(kRedirectW - 1, 1, 0);
    drive(top_->i_redirect_ex, b);
    Bits w(kWalkW);
    w.randomize(rng_);
    w.set(kWalkW - 1, 1, 0);
    drive(top_->i_walk, w);
    Bits fc(kThreads * kFlopW);
    fc.randomize(rng_);
    for (int t = 0; t < kThreads; t++) fc.set(t * kFlopW + kFlopW - 1, 1, 0);
    drive(top_->i_flop_clear, fc);
    top_->i_walk_hold = 0;
    top_->i_cycle_tid = uint8_t(rng_() & 1);
    Bits s1(kS1W);
    s1.randomize(rng_);
    s1.set(kS1W - 1, 1, 0);
    drive(top_->i_s1_req, s1);
    Bits p(kPushW);
    p.randomize(rng_);
    p.set(kPushW - 1, 1, 0);
    drive(top_->i_s2_push, p);
    top_->i_s2_wait = 0;
    Bits g(kGrantW);
    drive(top_->i_grant, g);
    Bits c(kCompleteW);
    c.randomize(rng_);
    c.set(kCompleteW - 1, 1, 0);
    drive(top_->i_complete, c);
    Bits ci(kChains * kChainW);
    ci.randomize(rng_);
    for (int i = 0; i < kChains; i++) ci.set(i * kChainW + kChainW - 1, 1, 0);
    drive(top_->i_chain_info, ci);
    top_->i_chain_end = 0;
    Bits u(kLanes * kConfW);
    u.randomize(rng_);
    for (int l = 0; l < kLanes; l++) u.set(l * kConfW + kConfW - 1, 1, 0);
    drive(top_->i_conf_upd, u);
    top_->i_head_fsn = uint32_t(rng_());
    top_->i_tail_fsn = uint32_t(rng_());
    top_->i_mode = uint8_t(cfg.mode);
  }

  static Bits pack_redirect(const Redirect& r) {
    Bits b(kRedirectW);
    Writer w(b, kRedirectW);
    w.put(1, r.valid);
    w.put(1, r.tid);
    w.put(2, r.kind);
    w.put(1, r.src_execute);
    w.put(16, r.fsn);
    w.put(4, r.slot);
    w.put(3, r.br_type);
    w.put(1, r.rvc);
    w.put(1, r.taken);
    w.put(kPcW, r.new_pc);
    w.put(1, r.ctx_change);
    w.put(kCtxW, r.ctx);
    return b;
  }

  static void put_result(Writer& w, const Result& r) {
    w.put(1, r.valid);
    w.put(kPcW, r.target);
    w.put(kPcW, r.opc);
    w.put(16, r.ofsn);
  }

  // Block generation
  BlockSpec filler_block(int t) {
    BlockSpec b;
    uint64_t w = 0x90000 + uint64_t(t) * 0x100 + uniform(0, 31) * 3;
    int s = int(uniform(0, 15));
    b.start_pc = (w << 4) | uint64_t(s);
    b.end_slot = int(uniform(uint32_t(s), 15));
    if (bern(0.2)) b.jalr_slot = b.end_slot;
    return b;
  }

  BlockSpec o_block(int t, int site_index) {
    const Site& st = sites_[t][site_index];
    BlockSpec b;
    int os = slot_of(st.opc);
    int s = int(uniform(0, uint32_t(os)));
    b.start_pc = ((window_of(st.opc)) << 4) | uint64_t(s);
    b.site = site_index;
    if (st.same_block) {
      b.jalr_slot = slot_of(st.jpc);
      b.end_slot = b.jalr_slot;
      if (bern(cfg.p_early_end)) b.end_slot = int(uniform(uint32_t(os), uint32_t(b.jalr_slot - 1)));
    } else {
      b.end_slot = int(uniform(uint32_t(os), 15));
      // An O block that ends before its O
      if (os > s && bern(cfg.p_early_end)) b.end_slot = int(uniform(uint32_t(s), uint32_t(os - 1)));
    }
    return b;
  }

  BlockSpec j_block(int t, int site_index) {
    const Site& st = sites_[t][site_index];
    BlockSpec b;
    int js = slot_of(st.jpc);
    int s = int(uniform(0, uint32_t(js)));
    b.start_pc = (window_of(st.jpc) << 4) | uint64_t(s);
    b.jalr_slot = js;
    b.end_slot = js;
    if (js > s && bern(cfg.p_early_end)) b.end_slot = int(uniform(uint32_t(s), uint32_t(js - 1)));
    b.site = site_index;
    return b;
  }

  void refill_program(int t) {
    int regular = int(sites_[t].size()) - (cfg.plant && t == 0 ? 1 : 0);
    int si = int(uniform(0, uint32_t(regular - 1)));
    program_[t].push_back(o_block(t, si));
    int fill = int(uniform(0, uint32_t(cfg.max_fillers)));
    for (int i = 0; i < fill; i++) program_[t].push_back(filler_block(t));
    if (!sites_[t][si].same_block) program_[t].push_back(j_block(t, si));
  }

  BlockSpec next_block(int t, uint16_t fsn_at_s2) {
    if (cfg.plant && t == 0 && plant_site_ >= 0) {
      // Place the rare site at the same FSN once per lap
      if (fsn_at_s2 == plant_fsn_ && pushes[0] > 1000 && !plant_pending_) {
        plant_pending_ = true;
        BlockSpec o = o_block(t, plant_site_);
        o.end_slot = 15;
        o.start_pc = (window_of(sites_[t][plant_site_].opc) << 4);
        o.planted = true;
        BlockSpec j = j_block(t, plant_site_);
        j.end_slot = j.jalr_slot;
        j.planted = true;
        program_[t].push_front(j);
        return o;
      }
    }
    if (program_[t].empty()) refill_program(t);
    BlockSpec b = program_[t].front();
    program_[t].pop_front();
    return b;
  }

  // Sites whose O lies in a block
  void o_sites_in(int t, uint64_t start_pc, int end_slot, std::vector<int>* out) const {
    for (int i = 0; i < int(sites_[t].size()); i++) {
      const Site& s = sites_[t][i];
      int os = slot_of(s.opc);
      if (window_of(s.opc) == window_of(start_pc) && os >= slot_of(start_pc) && os <= end_slot) out->push_back(i);
    }
  }

  int random_ctx(int t) {
    return (t << 5) | (int(bern(0.5)) << 3) | int(uniform(0, uint32_t(cfg.contexts - 1)));
  }

  void set_ctrl(const Ctrl& c) { cfg.ctrl = c; }

  Ctrl random_ctrl() {
    Ctrl c;
    c.pce_en = bern(0.8);
    c.lookahead_en = bern(0.7);
    c.threshold = int(uniform(0, 3));
    c.wait_limit = bern(0.2) ? 0 : int(uniform(1, 15));
    return c;
  }

  // One clock cycle
  bool step() {
    if (failed) return false;
    if (cycle >= max_cycles) return fail("cycle watchdog expired");
    randomize_idle_inputs();
    top_->rst_n = 1;
    if (bern(cfg.p_ctrl_change)) cfg.ctrl = random_ctrl();
    const Ctrl ctrl = cfg.ctrl;
    Bits cb(kCtrlW);
    {
      Writer w(cb, kCtrlW);
      w.put(2, uint64_t(cfg.mode));
      w.put(1, ctrl.pce_en);
      w.put(1, ctrl.lookahead_en);
      w.put(2, uint64_t(ctrl.threshold));
      w.put(4, uint64_t(ctrl.wait_limit));
    }
    drive(top_->i_ctrl, cb);

    const bool mark_now[kThreads] = {ref.nowait[0], ref.nowait[1]};
    const bool limit_now[kThreads] = {ref.limit_mark[0], ref.limit_mark[1]};
    CorrModel::Inputs in;
    in.mode = cfg.mode;
    in.ctrl = ctrl;
    in.cycle = cycle;
    std::string line = "c" + std::to_string(cycle);

    // Cycle owner of partitioned mode, counted from the first cycle after reset
    const int owner = parity_;
    const bool part = cfg.mode == 2;
    top_->i_cycle_tid = uint8_t(owner);

    // Request selective walks
    for (int t = 0; t < kThreads; t++) {
      SelWalk& sw = sel_walk_[t];
      if (sw.on || walk_running() || hold_grants || (t == 1 && !cfg.thread1) || !bern(cfg.p_flush)) continue;
      sw = SelWalk();
      sw.on = true;
      sw.a = cycle;
      sw.sel.tid = t;
      sw.sel.kind = int(uniform(2, 4));
      sw.sel.priv = bern(0.5) ? ctx_priv(ctx_[t]) : int(uniform(0, 1));
      sw.sel.cid = bern(0.5) ? ctx_cid(ctx_[t]) : int(uniform(0, uint32_t(cfg.contexts - 1)));
      sw.steps = int(uniform(1, uint32_t(cfg.flush_steps_max)));
      cov.flushes++;
      if (sel_walk_[1 - t].on) cov.overlapping_walks++;
      line += " flush" + std::to_string(t) + "k" + std::to_string(sw.sel.kind);
    }

    // Hold from a+1 to the end of the walk, flop clear in a+3
    bool held[kThreads] = {false, false};
    {
      Bits fc = sample(top_->i_flop_clear, kThreads * kFlopW);
      uint8_t hold_bits = 0;
      for (int t = 0; t < kThreads; t++) {
        const SelWalk& sw = sel_walk_[t];
        held[t] = sw.on && cycle > sw.a;
        if (held[t]) hold_bits |= uint8_t(1u << t);
        if (!sw.on || cycle != sw.a + 3) continue;
        FlopClear f = sw.sel;
        f.valid = true;
        Bits one(kFlopW);
        Writer w(one, kFlopW);
        w.put(1, 1);
        w.put(3, uint64_t(f.kind));
        w.put(1, uint64_t(f.tid));
        w.put(2, uint64_t(f.priv));
        w.put(3, uint64_t(f.cid));
        fc.set(t * kFlopW, kFlopW, one.get(0, kFlopW));
        in.flop_clear[t] = f;
        line += " clear" + std::to_string(t);
      }
      drive(top_->i_flop_clear, fc);
      top_->i_walk_hold = hold_bits;
    }

    // Pointers at the start of the cycle
    uint16_t head0[kThreads] = {head_[0], head_[1]};
    uint16_t tail0[kThreads] = {tail_[0], tail_[1]};
    top_->i_head_fsn = uint32_t(head_[0]) | (uint32_t(head_[1]) << 16);
    top_->i_tail_fsn = uint32_t(tail_[0]) | (uint32_t(tail_[1]) << 16);
    for (int t = 0; t < kThreads; t++) {
      in.head[t] = head_[t];
      in.tail[t] = tail_[t];
    }

    // Chain table as at the start of the cycle
    ChainInfo info[kChains];
    {
      Bits ci = sample(top_->i_chain_info, kChains * kChainW);
      for (int i = 0; i < kChains; i++) {
        const Chain& c = chains_[i];
        if (c.state != 1) continue;
        info[i].valid = true;
        info[i].tid = c.tid;
        info[i].ctx = c.ctx;
        info[i].opc = c.opc;
        info[i].ofsn = c.ofsn;
        info[i].lookahead = c.lookahead;
        Bits one(kChainW);
        Writer w(one, kChainW);
        w.put(1, 1);
        w.put(1, uint64_t(c.tid));
        w.put(kCtxW, uint64_t(c.ctx));
        w.put(kPcW, c.opc);
        w.put(16, c.ofsn);
        w.put(1, c.lookahead);
        ci.set(i * kChainW, kChainW, one.get(0, kChainW));
      }
      drive(top_->i_chain_info, ci);
    }

    // Retire at most two blocks, their pointers move at the end of the cycle
    int retired[kThreads] = {0, 0};
    for (int l = 0; l < kLanes; l++) {
      // Blocks of thread 1 left from a shared phase still retire
      int t = int(uniform(0, cfg.thread1 || !ftq_[1].empty() ? 1 : 0));
      if (ftq_[t].size() > size_t(retired[t]) && bern(cfg.p_retire)) retired[t]++;
    }

    // Redirects
    Redirect red[kThreads];
    bool sets_pc[kThreads] = {false, false};
    for (int t = 0; t < kThreads; t++) {
      if (t == 1 && !cfg.thread1) continue;
      if (t == 1 && red[0].valid && !bern(cfg.p_both_redirect)) continue;
      if (walk_running()) continue;
      Redirect r;
      r.tid = t;
      int avail = int(ftq_[t].size()) - retired[t];
      double x = std::uniform_real_distribution<double>(0, 1)(rng_);
      if (x < cfg.p_start) {
        r.valid = true;
        r.kind = kStart;
        r.src_execute = true;
      } else if (avail > 0 && x < cfg.p_start + cfg.p_mispredict) {
        r.valid = true;
        r.kind = kMispredict;
        r.src_execute = bern(0.5);
      } else if (avail > 0 && x < cfg.p_start + cfg.p_mispredict + cfg.p_replay) {
        r.valid = true;
        r.kind = kReplay;
        r.src_execute = true;
      }
      if (!r.valid) continue;
      if (r.kind != kStart) {
        // Younger blocks are redirected more often
        int pos = retired[t] + int(uniform(0, uint32_t(avail - 1)));
        if (bern(0.5)) pos = int(ftq_[t].size()) - 1 - int(uniform(0, uint32_t(std::min(avail - 1, 3))));
        const FtqBlock& fb = ftq_[t][size_t(pos)];
        r.fsn = fb.fsn;
        r.slot = int(uniform(uint32_t(slot_of(fb.start_pc)), uint32_t(fb.end_slot)));
      } else {
        r.fsn = uint16_t(rng_());
        r.slot = int(uniform(0, 15));
      }
      r.br_type = int(uniform(0, 6));
      r.rvc = bern(0.5);
      r.taken = bern(0.5);
      r.new_pc = rng_() & kPcMask;
      r.ctx_change = r.kind != kReplay && r.src_execute && bern(cfg.p_ctx_change);
      r.ctx = r.ctx_change ? random_ctx(t) : ctx_[t];
      if (!r.src_execute) {
        r.ctx_change = false;
        r.ctx = ctx_[t];
      }
      red[t] = r;
      sets_pc[t] = r.kind != kReplay;
    }
    // Place the redirects on the two ports
    {
      int pd_used = -1;
      for (int t = 0; t < kThreads; t++) {
        if (!red[t].valid) continue;
        bool on_pd = !red[t].src_execute && pd_used < 0;
        if (!on_pd && ((t == 1 && red[0].valid && red[0].src_execute))) {
          // Both on execute is impossible, move this one to predecode as a mispredict
          red[t].src_execute = false;
          red[t].kind = red[t].kind == kStart ? kStart : kMispredict;
          if (red[t].kind == kStart) {
            red[t].valid = false;
            sets_pc[t] = false;
            continue;
          }
          red[t].ctx_change = false;
          red[t].ctx = ctx_[t];
          sets_pc[t] = true;
          on_pd = true;
        }
        if (on_pd) {
          red[t].src_execute = false;
          drive(top_->i_redirect_pd, pack_redirect(red[t]));
          in.redirect[0] = red[t];
          pd_used = t;
        } else {
          drive(top_->i_redirect_ex, pack_redirect(red[t]));
          in.redirect[1] = red[t];
        }
        static const char* kinds[] = {"mispredict", "replay", "start"};
        line += " " + std::string(kinds[red[t].kind]) + std::to_string(t) + "@" + std::to_string(red[t].fsn) + "." +
                std::to_string(red[t].slot) + (red[t].ctx_change ? "ctx" : "");
      }
    }

    // Chains that a redirect aborts
    uint8_t abort_mask = 0;
    for (const Redirect& r : in.redirect) {
      if (!r.valid) continue;
      for (int i = 0; i < kChains; i++) {
        Chain& c = chains_[i];
        if (c.state != 1 || c.tid != r.tid) continue;
        bool drop = r.kind == kStart || r.ctx_change ||
                    CorrModel::drops(r, c.ofsn, slot_of(c.opc), head0[r.tid], tail0[r.tid]);
        if (drop) abort_mask |= uint8_t(1u << i);
      }
    }
    // A held thread's chains are aborted in every cycle of the hold
    for (int i = 0; i < kChains; i++) {
      const Chain& c = chains_[i];
      if (c.state != 1 || !held[c.tid]) continue;
      if (!(abort_mask >> i & 1)) cov.hold_aborts++;
      abort_mask |= uint8_t(1u << i);
    }

    // s2: the block is written, waits, or is squashed
    const Block s2 = stage_[2];
    Resp resp;
    bool s2_live = s2.valid && !sets_pc[s2.tid];
    bool s2_checked = false;
    bool wait_now = false;
    uint64_t serial = next_serial_;
    if (s2.valid && prev_req_.valid) {
      resp = ref.check(prev_req_, tail0[s2.tid], serial, ctrl, info, cfg.mode, s2.limit_marked);
      s2_checked = true;
    }
    if (s2_live) {
      bool candidate = s2.spec.jalr_slot >= 0 && s2.spec.end_slot == s2.spec.jalr_slot;
      if (candidate && resp.wait_req && !s2.marked) {
        wait_now = true;
      } else if (candidate && resp.wait_req && s2.marked) {
        cov.marked_no_wait++;
      }
    }

    // Compare the s2 check with the scoreboard
    top_->eval();
    if (s2_checked) {
      if (held[prev_req_.tid]) cov.held_s2_checks++;
      Bits rb = sample(top_->o_s2_resp, kRespW);
      Reader r(rb, kRespW);
      bool usable = r.take(1), used = r.take(1), look = r.take(1);
      int idx = int(r.take(5));
      uint64_t target = r.take(kPcW);
      int cause = int(r.take(3));
      int end_slot = int(r.take(4));
      bool wait_req = r.take(1);
      char buf[500];
      snprintf(buf, sizeof buf,
               "s2 check t%d fsn %u start %09" PRIx64 " jalr slot %d wait-limit mark %d: expected usable %d used %d "
               "lookahead %d idx %d target %09" PRIx64 " cause %d end slot %d wait %d, seen %d %d %d %d %09" PRIx64
               " %d %d %d",
               prev_req_.tid, tail0[prev_req_.tid], prev_req_.start_pc, prev_req_.jalr_slot, s2.limit_marked,
               resp.usable, resp.used, resp.lookahead, resp.pbt_idx, resp.target, resp.cause, resp.end_slot,
               resp.wait_req, usable, used, look, idx, target, cause, end_slot, wait_req);
      bool wait_free = red[prev_req_.tid].valid;
      auto detail = [&]() {
        std::string d = std::string(buf);
        uint64_t jalr = ((window_of(prev_req_.start_pc) << 4) | uint64_t(prev_req_.jalr_slot)) & kPcMask;
        uint32_t h = dep_hash(jalr);
        const PbtEntry& e = ref.pbt[pbt_index(h, prev_req_.tid, cfg.mode)];
        char x[600];
        snprintf(x, sizeof x,
                 "\n  ctx %d jalr %09" PRIx64 " hash %03x, PBT entry valid %d tag %d ctx %d conf %d simple %d opc %09" PRIx64
                 " ofsn %u lookahead %d opc %09" PRIx64 " ofsn %u; ctrl pce_en %d lookahead_en %d threshold %d limit %d",
                 prev_req_.ctx, jalr, h, e.valid, e.tag, e.ctx, e.conf, e.simple.valid, e.simple.opc, e.simple.ofsn,
                 e.lookahead.valid, e.lookahead.opc, e.lookahead.ofsn, ctrl.pce_en, ctrl.lookahead_en, ctrl.threshold,
                 ctrl.wait_limit);
        d += x;
        for (const Result* res : {&e.simple, &e.lookahead}) {
          int p = ref.find_pot(res->opc, prev_req_.ctx);
          if (p < 0) continue;
          d += "\n  POT " + std::to_string(p) + " of opc " + std::to_string(res->opc) + ":";
          for (const Instance& i : ref.pot[p].inst) d += i.valid ? " " + std::to_string(i.fsn) : " -";
        }
        for (int i = 0; i < kChains; i++) {
          if (!info[i].valid) continue;
          snprintf(x, sizeof x, "\n  chain %d tid %d ctx %d opc %09" PRIx64 " ofsn %u lookahead %d", i, info[i].tid,
                   info[i].ctx, info[i].opc, info[i].ofsn, info[i].lookahead);
          d += x;
        }
        return d;
      };
      if (usable != resp.usable || used != resp.used || look != resp.lookahead || idx != resp.pbt_idx ||
          target != resp.target || cause != resp.cause || end_slot != resp.end_slot ||
          (!wait_free && wait_req != resp.wait_req)) {
        return fail(detail());
      }
      // The used target comes straight from the result flop of its kind
      if (used) {
        Bits tb = sample(top_->o_s2_targets, 2 * kPcW);
        uint64_t flop = tb.get(look ? kPcW : 0, kPcW);
        if (flop != target) {
          snprintf(buf, sizeof buf, "o_s2_targets[%d] is %09" PRIx64 ", o_s2_resp.target %09" PRIx64, int(look), flop,
                   target);
          return fail(buf);
        }
      }
      cov.checks++;
      if (s2_live) cov.cause[resp.cause]++;
      if (s2_live && s2.limit_marked) cov.limit_mark_carried++;
      if (resp.hit) cov.hits++;
      {
        uint64_t jalr = ((window_of(prev_req_.start_pc) << 4) | uint64_t(prev_req_.jalr_slot)) & kPcMask;
        uint32_t h = dep_hash(jalr);
        const PbtEntry& e = ref.pbt[pbt_index(h, prev_req_.tid, cfg.mode)];
        if (!resp.hit && e.valid && e.ctx == prev_req_.ctx && (e.tag ^ pbt_tag(h)) == 1) cov.tag_bit4_miss++;
      }
      if (resp.simple_usable) cov.simple_usable++;
      if (resp.lookahead_usable) cov.lookahead_usable++;
      if (resp.simple_usable && resp.lookahead_usable) cov.both_usable++;
      if (resp.used) cov.used++;
      if (resp.usable && !resp.confident) cov.usable_not_confident++;
      if (resp.usable && resp.confident && !ctrl.pce_en) cov.usable_pce_off++;
      if (resp.own_push) cov.own_push++;
      if (resp.usable && prev_complete_.valid && prev_complete_.result.serial == resp.result_serial) {
        cov.fwd_complete++;
      }
      if (resp.hit && prev_push_.valid &&
          (resp.simple_head_serial == prev_push_.serial || resp.lookahead_second_serial == prev_push_.serial)) {
        cov.fwd_push++;
      }
      if (resp.usable && resp.result_serial != resp.list_serial) {
        return fail("scoreboard: a usable result names another O instance than the instance list (" +
                    std::to_string(resp.result_serial) + " against " + std::to_string(resp.list_serial) + ")");
      }
      if (resp.used && ((tail0[prev_req_.tid] >> 14) & 3) != ((resp.result_ofsn >> 14) & 3)) cov.used_across_quarter++;
      if (resp.lookahead && resp.usable && resp.result_ofsn > tail0[prev_req_.tid]) cov.lookahead_across_wrap++;
      if (!ctrl.lookahead_en && resp.hit) {
        Ctrl on = ctrl;
        on.lookahead_en = true;
        if (ref.check(prev_req_, tail0[s2.tid], serial, on, info, cfg.mode, s2.limit_marked).lookahead_usable) cov.lookahead_off_blocked++;
      }
      if (s2.spec.planted && s2.spec.jalr_slot >= 0 && plant_pending_ && pushes[0] > 65536) {
        // The old lap's result of the rare site is scrubbed, so nothing is usable
        if (resp.usable) return fail("scoreboard: rare site usable across the lap");
        uint32_t h = dep_hash(sites_[0][size_t(plant_site_)].jpc);
        const PbtEntry& e = ref.pbt[pbt_index(h, 0, cfg.mode)];
        if (e.valid && e.tag == pbt_tag(h) && !e.simple.valid) cov.plant_blocked++;
        printf("corr: rare site checked again at FSN %u, PBT entry valid %d tag %d/%d simple %d ofsn %u\n", tail0[0], e.valid,
               e.tag, pbt_tag(h), e.simple.valid, e.simple.ofsn);
      }
    }

    // Wait squash of s2, or the FTQ write
    Push push;
    if (wait_now) {
      top_->i_s2_wait = 1;
      in.s2_wait = true;
      in.s2_tid = s2.tid;
      in.s2_resp = resp;
      cov.waits++;
      line += " wait" + std::to_string(s2.tid);
    } else if (s2_live) {
      push.valid = true;
      push.tid = s2.tid;
      push.ctx = s2.ctx;
      push.fsn = tail0[s2.tid];
      push.start_pc = s2.spec.start_pc;
      push.end_slot = s2.spec.end_slot;
      push.serial = next_serial_++;
      Bits pb(kPushW);
      Writer w(pb, kPushW);
      w.put(1, 1);
      w.put(1, uint64_t(push.tid));
      w.put(kCtxW, uint64_t(push.ctx));
      w.put(16, push.fsn);
      w.put(kPcW, push.start_pc);
      w.put(4, uint64_t(push.end_slot));
      drive(top_->i_s2_push, pb);
      in.push = push;
      line += " push" + std::to_string(push.tid) + ":" + std::to_string(push.fsn);
    }

    // s1 request of the block in s1
    S1Req req;
    const Block s1 = stage_[1];
    if (s1.valid && s1.spec.jalr_slot >= 0) {
      req.valid = true;
      req.tid = s1.tid;
      req.ctx = s1.ctx;
      req.start_pc = s1.spec.start_pc;
      req.jalr_slot = s1.spec.jalr_slot;
      Bits sb(kS1W);
      Writer w(sb, kS1W);
      w.put(1, 1);
      w.put(1, uint64_t(req.tid));
      w.put(kCtxW, uint64_t(req.ctx));
      w.put(kPcW, req.start_pc);
      w.put(4, uint64_t(req.jalr_slot));
      drive(top_->i_s1_req, sb);
    }

    // Selective walk step of the cycle, the write two cycles after the read in partitioned mode
    int step_tid = -1;
    bool step_rd = false;
    int step_row = 0;
    bool walk_done[kThreads] = {false, false};
    if (!walk_running()) {
      for (int t = 0; t < kThreads && step_tid < 0; t++) {
        SelWalk& sw = sel_walk_[t];
        if (sw.on && sw.wr_pending && sw.wr_cycle == cycle) {
          step_tid = t;
          step_row = sw.wr_row;
          sw.wr_pending = false;
          walk_done[t] = ++sw.next_step == sw.steps;
        }
      }
      int first = int(uniform(0, 1));
      for (int i = 0; i < kThreads && step_tid < 0; i++) {
        int t = part ? owner : (first + i) % kThreads;
        SelWalk& sw = sel_walk_[t];
        if (!sw.on || sw.wr_pending || cycle < sw.a + 3 || sw.next_step >= sw.steps) continue;
        if (!part && !bern(0.7)) continue;
        step_tid = t;
        step_rd = true;
        step_row = sw.next_step;
        sw.wr_pending = true;
        sw.wr_cycle = cycle + (part ? 2 : 1);
        sw.wr_row = step_row;
      }
      if (step_tid >= 0) cov.walk_steps++;
    }

    // Grant of the cycle
    int grant = -1;
    if (!hold_grants && !walk_running() && step_tid < 0 && bern(cfg.p_grant)) {
      int first = int(uniform(0, cfg.thread1 ? 1 : 0));
      for (int i = 0; i < kThreads && grant < 0; i++) {
        int t = (first + i) % kThreads;
        if (t == 1 && !cfg.thread1) continue;
        if (held[t] || (part && t != owner)) continue;
        if (!started_[t] || recovering_[t] || ref.waiting[t]) continue;
        int in_pipe = int(stage_[1].valid && stage_[1].tid == t) + int(stage_[2].valid && stage_[2].tid == t);
        if (int(ftq_[t].size()) + in_pipe >= cfg.share) continue;
        grant = t;
      }
    }
    Bits gb(kGrantW);
    int write_tid = part ? owner : int(rng_() & 1);
    if (step_tid >= 0) {
      gb.set(2, 1, 1);
      gb.set(1, 1, uint64_t(step_tid));
      gb.set(0, 1, step_rd);
    } else if (grant >= 0) {
      gb.set(7, 1, 1);
      gb.set(6, 1, uint64_t(grant));
      in.grant = true;
      in.grant_tid = grant;
      if (ref.nowait[grant]) cov.grant_clears_mark++;
      if (wait_now && s2.tid == grant) cov.wait_same_cycle_grant++;
    } else if (!walk_running() && !held[write_tid] && bern(cfg.p_write_slot)) {
      gb.set(6, 1, rng_() & 1);
      gb.set(5, 1, 1);
      gb.set(4, 1, uint64_t(write_tid));
      gb.set(3, 1, rng_() & 1);
      cov.write_slots++;
    }
    drive(top_->i_grant, gb);

    // Completions, ends and aborts of chains
    uint8_t chain_end = abort_mask;
    Complete comp;
    for (int i = 0; i < kChains; i++) {
      Chain& c = chains_[i];
      if (c.state != 1 || (abort_mask >> i & 1)) continue;
      if (c.timer > 0 || (part && c.tid != owner)) continue;
      if (c.result && !comp.valid) {
        comp.valid = true;
        comp.jalr_hash = c.jalr_hash;
        comp.ctx = c.ctx;
        comp.lookahead = c.lookahead;
        comp.result.valid = true;
        comp.result.target = rng_() & kPcMask;
        comp.result.opc = c.opc;
        comp.result.ofsn = c.ofsn;
        comp.result.serial = c.serial;
        chain_end |= uint8_t(1u << i);
        line += " complete" + std::to_string(i) + (c.lookahead ? "L" : "S") + ":" + std::to_string(c.ofsn);
      } else if (!c.result) {
        chain_end |= uint8_t(1u << i);
      }
    }
    // Scrub of this cycle's write aborts the chains of its quarter
    if (push.valid && (push.fsn & 0x3FFF) == 0x3FFF) {
      int q = (uint16_t(push.fsn + 1) >> 14) & 3;
      for (int i = 0; i < kChains; i++) {
        const Chain& c = chains_[i];
        if (c.state == 1 && c.tid == push.tid && ((c.ofsn >> 14) & 3) == q) {
          chain_end |= uint8_t(1u << i);
          abort_mask |= uint8_t(1u << i);
          if (comp.valid && comp.result.serial == c.serial) comp = Complete();
        }
      }
    }
    if (comp.valid) {
      Bits b(kCompleteW);
      Writer w(b, kCompleteW);
      w.put(1, 1);
      w.put(10, comp.jalr_hash);
      w.put(kCtxW, uint64_t(comp.ctx));
      w.put(1, comp.lookahead);
      put_result(w, comp.result);
      drive(top_->i_complete, b);
    }
    top_->i_chain_end = chain_end;
    in.complete = comp;
    in.chain_end = chain_end;

    // Confidence updates of the training stage
    {
      Bits u = sample(top_->i_conf_upd, kLanes * kConfW);
      for (int l = 0; l < kLanes; l++) {
        int t = int(uniform(0, cfg.thread1 ? 1 : 0));
        if (!bern(cfg.p_conf) || sites_[t].empty() || held[t]) continue;
        const Site& s = sites_[t][uniform(0, uint32_t(sites_[t].size() - 1))];
        uint32_t h = dep_hash(s.jpc);
        ConfUpd c;
        c.valid = true;
        c.idx = pbt_index(h, t, cfg.mode);
        c.tag = pbt_tag(h);
        c.ctx = bern(0.9) ? ctx_[t] : random_ctx(t);
        c.correct = bern(cfg.p_correct);
        Bits one(kConfW);
        Writer w(one, kConfW);
        w.put(1, 1);
        w.put(5, uint64_t(c.idx));
        w.put(6, uint64_t(c.tag));
        w.put(kCtxW, uint64_t(c.ctx));
        w.put(1, c.correct);
        u.set(l * kConfW, kConfW, one.get(0, kConfW));
        in.conf[l] = c;
      }
      drive(top_->i_conf_upd, u);
    }

    // Walker
    if (walk_row_ >= 0) {
      Bits w(kWalkW);
      Writer wr(w, kWalkW);
      wr.put(1, 1);
      wr.put(1, 1);
      wr.put(1, 0);
      wr.put(1, 0);
      wr.put(1, 0);
      wr.put(2, uint64_t(cfg.mode));
      wr.put(11, uint64_t(walk_row_));
      wr.put(kSelW, 0);
      drive(top_->i_walk, w);
      in.walk_first = walk_row_ == 0;
      walk_row_ = walk_row_ == 2047 ? -1 : walk_row_ + 1;
    } else if (step_tid >= 0) {
      // A selective step reaches only the RAM arrays, so the unit must ignore it
      const FlopClear& f = sel_walk_[step_tid].sel;
      Bits w(kWalkW);
      Writer wr(w, kWalkW);
      wr.put(1, 1);
      wr.put(1, 0);
      wr.put(1, step_rd);
      wr.put(1, !step_rd);
      wr.put(1, part && !step_rd);
      wr.put(2, uint64_t(cfg.mode));
      wr.put(11, uint64_t(step_row));
      wr.put(3, uint64_t(f.kind));
      wr.put(1, uint64_t(f.tid));
      wr.put(2, uint64_t(f.priv));
      wr.put(3, uint64_t(f.cid));
      drive(top_->i_walk, w);
    }

    // Outputs of the cycle
    top_->eval();
    for (int t = 0; t < kThreads; t++) {
      bool nw = (top_->o_nowait >> t) & 1;
      bool wt = (top_->o_waiting >> t) & 1;
      if (nw != ref.nowait[t]) return fail("o_nowait[" + std::to_string(t) + "] expected " + std::to_string(ref.nowait[t]));
      if (wt != ref.waiting[t]) {
        return fail("o_waiting[" + std::to_string(t) + "] expected " + std::to_string(ref.waiting[t]));
      }
      bool sv = (top_->o_scrub_valid >> t) & 1;
      bool want = (tail0[t] & 0x3FFF) == 0x3FFF;
      if (sv != want) return fail("o_scrub_valid[" + std::to_string(t) + "] expected " + std::to_string(want));
      if (want) {
        int q = (top_->o_scrub_quarter >> (2 * t)) & 3;
        int wq = (uint16_t(tail0[t] + 1) >> 14) & 3;
        if (q != wq) return fail("o_scrub_quarter[" + std::to_string(t) + "] expected " + std::to_string(wq));
        cov.scrubs++;
      }
      Bits ev = sample(top_->o_events, kThreads * kEventsW);
      for (int e = 0; e < kEvents; e++) {
        int v = int(ev.get(t * kEventsW + 2 * e, 2));
        int w = 0;
        bool counts = push.valid && push.tid == t && s2.spec.jalr_slot >= 0 && s2.spec.end_slot == s2.spec.jalr_slot;
        if (e == kEvUsable) w = counts && s2_checked && resp.usable;
        if (e == kEvUsed) w = counts && s2_checked && resp.used;
        if (e == kEvWait) w = wait_now && s2.tid == t;
        if (v != w) {
          return fail("event " + std::to_string(e) + " of thread " + std::to_string(t) + " expected " +
                      std::to_string(w) + " seen " + std::to_string(v));
        }
      }
    }

    // Clock edge
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();

    // Wait end causes, for the cover points
    for (int t = 0; t < kThreads; t++) {
      if (!ref.waiting[t]) continue;
      if (ref.mask[t] == 0) cov.wait_end_empty++;
      else if (chain_end & ref.mask[t]) cov.wait_end_chain++;
      else if (sets_pc[t]) cov.wait_end_redirect++;
      else if (cycle == ref.wait_end[t]) cov.wait_end_limit++;
      if (sets_pc[t] && ref.nowait[t]) cov.redirect_clears_mark++;
    }
    for (int t = 0; t < kThreads; t++) {
      if (sets_pc[t] && ref.limit_mark[t]) cov.redirect_clears_limit++;
    }
    ref.step(in);
    parity_ ^= 1;
    for (int t = 0; t < kThreads; t++) {
      if (walk_done[t]) sel_walk_[t].on = false;
    }
    cov.max_live_results = std::max(cov.max_live_results, uint64_t(ref.live_results()));

    // Testbench state after the edge: pipeline
    Block next0;
    if (grant >= 0) {
      next0.valid = true;
      next0.tid = grant;
      next0.ctx = ctx_[grant];
      next0.marked = mark_now[grant];
      next0.limit_marked = limit_now[grant];
      uint16_t at_s2 = uint16_t(tail_[grant] + int(push.valid && push.tid == grant) +
                                int(stage_[1].valid && stage_[1].tid == grant));
      next0.spec = next_block(grant, at_s2);
    }
    Block old_s1 = stage_[1];
    Block old_s2 = stage_[2];
    stage_[2] = old_s1;
    stage_[1] = next0;
    for (int t = 0; t < kThreads; t++) {
      bool kill = sets_pc[t] || (wait_now && old_s2.tid == t);
      if (!kill) continue;
      // Return the waiting block and the blocks behind it to the program
      if (wait_now && old_s2.tid == t) {
        std::vector<BlockSpec> back;
        back.push_back(old_s2.spec);
        if (old_s1.valid && old_s1.tid == t) back.push_back(old_s1.spec);
        if (next0.valid && next0.tid == t) back.push_back(next0.spec);
        for (auto it = back.rbegin(); it != back.rend(); ++it) program_[t].push_front(*it);
      } else {
        program_[t].clear();
        if (plant_pending_ && t == 0) plant_pending_ = false;
      }
      for (int i = 1; i < 3; i++) {
        if (stage_[i].valid && stage_[i].tid == t) stage_[i] = Block();
      }
    }
    prev_req_ = req;
    if (!stage_[2].valid) prev_req_ = S1Req();
    prev_complete_ = comp;
    prev_push_ = push;

    // FTQ pointers
    for (int t = 0; t < kThreads; t++) {
      for (int i = 0; i < retired[t]; i++) {
        ftq_[t].pop_front();
        head_[t]++;
      }
      recovering_[t] = false;
    }
    if (push.valid) {
      FtqBlock fb;
      fb.fsn = push.fsn;
      fb.serial = push.serial;
      fb.start_pc = push.start_pc;
      fb.end_slot = push.end_slot;
      fb.ctx = push.ctx;
      ftq_[push.tid].push_back(fb);
      tail_[push.tid]++;
      pushes[push.tid]++;
      if (push.fsn == 0xFFFF) cov.wraps++;
      if (s2.spec.planted && s2.spec.jalr_slot < 0) {
        cov.plants++;
        plant_serial_ = push.serial;
      }
      if (s2.spec.planted && s2.spec.jalr_slot >= 0) plant_pending_ = false;
      // Launch chains for the O loads of the block
      std::vector<int> os;
      o_sites_in(push.tid, push.start_pc, push.end_slot, &os);
      for (int si : os) {
        if (hold_launches || held[push.tid] || (!sites_[push.tid][si].rare && !bern(cfg.p_launch))) continue;
        // The rare site launches once per lap only in its first lap
        if (sites_[push.tid][si].rare && pushes[0] > 60000) continue;
        Launch l;
        l.due = cycle + uniform(uint32_t(cfg.launch_delay_min), uint32_t(cfg.launch_delay_max));
        l.tid = push.tid;
        l.ctx = push.ctx;
        l.opc = sites_[push.tid][si].opc;
        l.ofsn = push.fsn;
        l.serial = push.serial;
        l.site = si;
        launches_.push_back(l);
      }
    }
    for (int t = 0; t < kThreads; t++) {
      const Redirect& r = red[t];
      if (!r.valid) continue;
      // Pending launches of squashed loads go away, replayed loads launch again
      std::vector<Launch> keep;
      for (const Launch& l : launches_) {
        if (l.tid == t && (r.kind == kStart || r.ctx_change ||
                           CorrModel::drops(r, l.ofsn, slot_of(l.opc), head0[t], tail0[t]))) {
          continue;
        }
        keep.push_back(l);
      }
      launches_ = keep;
      if (r.kind == kMispredict) {
        while (!ftq_[t].empty() && ftq_[t].back().fsn != r.fsn) {
          ftq_[t].pop_back();
        }
        if (!ftq_[t].empty()) ftq_[t].back().end_slot = r.slot;
        tail_[t] = uint16_t(r.fsn + 1);
        recovering_[t] = true;
      } else if (r.kind == kStart) {
        ftq_[t].clear();
        tail_[t] = head_[t];
        recovering_[t] = true;
      } else {
        for (const FtqBlock& fb : ftq_[t]) {
          std::vector<int> os;
          o_sites_in(t, fb.start_pc, fb.end_slot, &os);
          for (int si : os) {
            Launch l;
            l.tid = t;
            l.ctx = fb.ctx;
            l.opc = sites_[t][si].opc;
            l.ofsn = fb.fsn;
            l.serial = fb.serial;
            l.site = si;
            l.due = cycle + uniform(3, 12);
            if (CorrModel::drops(r, l.ofsn, slot_of(l.opc), head0[t], tail0[t]) && bern(cfg.p_launch)) {
              launches_.push_back(l);
            }
          }
        }
      }
      if (r.ctx_change || r.kind == kStart) ctx_[t] = r.ctx;
    }

    // Chains
    for (int i = 0; i < kChains; i++) {
      Chain& c = chains_[i];
      if (chain_end >> i & 1) {
        if (abort_mask >> i & 1) {
          cov.aborts++;
          c.state = bern(0.5) ? 2 : 0;
          c.timer = int(uniform(1, 6));
        } else {
          c.state = 0;
        }
        continue;
      }
      if (c.state == 1 && c.timer > 0) c.timer--;
      if (c.state == 2 && --c.timer <= 0) c.state = 0;
    }
    // A held thread launches nothing
    std::vector<Launch> waiting;
    for (const Launch& l : launches_) {
      if (held[l.tid]) continue;
      if (l.due > cycle) {
        waiting.push_back(l);
        continue;
      }
      int free = -1;
      for (int i = 0; i < kChains && free < 0; i++) {
        if (chains_[i].state == 0 && !(chain_end >> i & 1)) free = i;
      }
      if (free < 0) continue;
      const Site& s = sites_[l.tid][l.site];
      Chain& c = chains_[free];
      c.state = 1;
      c.tid = l.tid;
      c.ctx = l.ctx;
      c.opc = l.opc;
      c.ofsn = l.ofsn;
      c.serial = l.serial;
      c.lookahead = s.same_block ? bern(0.9) : bern(cfg.p_lookahead_chain);
      c.jalr_hash = dep_hash(s.jpc);
      c.timer = int(uniform(uint32_t(cfg.chain_min), uint32_t(cfg.chain_max)));
      c.result = bern(cfg.p_chain_result);
      if (s.rare) {
        c.lookahead = false;
        c.result = true;
      }
    }
    launches_ = waiting;

    recent.push_back(line);
    if (recent.size() > 24) recent.pop_front();
    cycle++;
    return true;
  }

  bool run(uint64_t n) { return chj_tb::run_cycles(*this, n); }

  // Stop new work, let the FTQ and the chains drain, then run a clean walk
  bool quiesce_and_walk() {
    hold_grants = true;
    hold_launches = true;
    double p_m = cfg.p_mispredict, p_r = cfg.p_replay, p_s = cfg.p_start, p_ret = cfg.p_retire;
    cfg.p_mispredict = cfg.p_replay = cfg.p_start = 0;
    cfg.p_retire = 0.9;
    uint64_t limit = cycle + 5000;
    while (!drained()) {
      if (cycle > limit) return fail("testbench: no drain before the walk");
      if (!run(1)) return false;
    }
    for (int t = 0; t < kThreads; t++) cov.marks_across_walk += int(ref.nowait[t]) + int(ref.limit_mark[t]);
    start_walk();
    if (!run(2048 + 4)) return false;
    hold_grants = false;
    hold_launches = false;
    cfg.p_mispredict = p_m;
    cfg.p_replay = p_r;
    cfg.p_start = p_s;
    cfg.p_retire = p_ret;
    for (int t = 0; t < kThreads; t++) program_[t].clear();
    return true;
  }

  std::vector<Site> sites_[kThreads];
  int plant_site_ = -1;
  uint16_t plant_fsn_ = 0x1234;
  bool plant_pending_ = false;
  uint64_t plant_serial_ = 0;

 private:
  std::unique_ptr<Vtb_corr> top_;
  std::string test_;
  uint64_t seed_;
  std::mt19937_64 rng_;

  std::deque<FtqBlock> ftq_[kThreads];
  uint16_t head_[kThreads] = {0, 0};
  uint16_t tail_[kThreads] = {0, 0};
  std::deque<BlockSpec> program_[kThreads];
  int ctx_[kThreads] = {0, 32};
  bool recovering_[kThreads] = {false, false};
  bool started_[kThreads] = {true, true};
  Block stage_[3];
  Chain chains_[kChains];
  std::vector<Launch> launches_;
  S1Req prev_req_;
  Complete prev_complete_;
  Push prev_push_;
  uint64_t next_serial_ = 1;
  int walk_row_ = -1;
  SelWalk sel_walk_[kThreads];
  int parity_ = 0;
};

// Tests
struct TestEntry {
  const char* name;
  uint64_t max_cycles;
  std::function<bool(Bench&)> run;
  std::vector<std::string> covers;
};

uint64_t cover_value(const Covers& c, const std::string& name) {
#define COVER(x) \
  if (name == #x) return c.x;
  COVER(checks) COVER(hits) COVER(simple_usable) COVER(lookahead_usable) COVER(both_usable) COVER(used)
  COVER(usable_not_confident) COVER(usable_pce_off) COVER(lookahead_off_blocked) COVER(own_push)
  COVER(fwd_complete) COVER(fwd_push) COVER(waits) COVER(wait_end_chain) COVER(wait_end_limit)
  COVER(wait_end_redirect) COVER(marked_no_wait) COVER(grant_clears_mark) COVER(redirect_clears_mark)
  COVER(wait_same_cycle_grant) COVER(used_across_quarter) COVER(lookahead_across_wrap) COVER(plants)
  COVER(plant_blocked) COVER(scrubs) COVER(wraps) COVER(aborts) COVER(write_slots) COVER(resets)
  COVER(flushes) COVER(hold_aborts) COVER(walk_steps) COVER(held_s2_checks) COVER(overlapping_walks)
  COVER(wait_end_empty) COVER(limit_mark_carried) COVER(redirect_clears_limit) COVER(tag_bit4_miss)
  COVER(marks_across_walk)
  if (name == "cause_wrong") return c.cause[kCauseWrong];
  if (name == "cause_low_conf") return c.cause[kCauseLowConf];
  if (name == "cause_wait_limit") return c.cause[kCauseWaitLimit];
  if (name == "cause_no_entry") return c.cause[kCauseNoEntry];
  if (name == "cause_no_result") return c.cause[kCauseNoResult];
  if (name == "cause_fsn") return c.cause[kCauseFsn];
#undef COVER
  return ~uint64_t(0);
}

uint64_t stat_value(const Stats& s, const std::string& name) {
#define STAT(x) \
  if (name == #x) return s.x;
  STAT(mispredict_results) STAT(mispredict_instances) STAT(replay_results) STAT(start_results)
  STAT(start_instances) STAT(scrub_results) STAT(scrub_instances) STAT(pot_evictions) STAT(pbt_resets)
  STAT(conf_saturate) STAT(reset_beats_conf) STAT(alloc_beats_push) STAT(walk_clears)
  STAT(flop_clears) STAT(cleared_pbt) STAT(cleared_pot) STAT(kept_pbt) STAT(kept_pot)
  STAT(limit_marks) STAT(empty_waits) STAT(wait_chain_gone) STAT(empty_at_limit)
#undef STAT
  return ~uint64_t(0);
}

Ctrl ctrl_of(bool pce_en, bool lookahead_en, int threshold, int wait_limit) {
  Ctrl c;
  c.pce_en = pce_en;
  c.lookahead_en = lookahead_en;
  c.threshold = threshold;
  c.wait_limit = wait_limit;
  return c;
}

const TestEntry kTests[] = {
    {"basic", 60000,
     [](Bench& b) {
       b.cfg.ctrl = ctrl_of(true, true, 1, 0);
       b.build_program();
       b.progress("both threads, no redirects, no waiting");
       return b.run(40000);
     },
     {"checks", "simple_usable", "lookahead_usable", "used", "own_push", "usable_not_confident", "cause_wrong",
      "cause_low_conf", "cause_no_entry", "cause_fsn"}},
    {"forward", 60000,
     [](Bench& b) {
       b.cfg.p_grant = 1.0;
       b.cfg.thread1 = false;
       b.cfg.mode = 0;
       b.cfg.share = 64;
       b.cfg.max_fillers = 0;
       b.cfg.p_same_block = 0.2;
       b.cfg.launch_delay_min = 1;
       b.cfg.launch_delay_max = 2;
       b.cfg.chain_min = 0;
       b.cfg.chain_max = 2;
       b.cfg.p_retire = 0.6;
       b.cfg.ctrl = ctrl_of(true, true, 0, 0);
       b.build_program();
       b.progress("one thread at one block per cycle, results one cycle before their check");
       return b.run(40000);
     },
     {"fwd_complete", "fwd_push", "own_push", "used"}},
    {"lookahead", 60000,
     [](Bench& b) {
       b.cfg.p_same_block = 0.8;
       b.cfg.p_ctrl_change = 0.002;
       b.cfg.ctrl = ctrl_of(true, true, 0, 4);
       b.build_program();
       b.progress("list walks with lookahead chains, lookahead_en toggled");
       return b.run(40000);
     },
     {"lookahead_usable", "both_usable", "lookahead_off_blocked", "own_push", "cause_no_result"}},
    {"threshold", 60000,
     [](Bench& b) {
       b.cfg.p_conf = 0.6;
       b.cfg.p_correct = 0.6;
       b.cfg.p_ctrl_change = 0.003;
       b.build_program();
       b.progress("confidence training and every threshold, pce_en toggled");
       return b.run(40000);
     },
     {"used", "usable_not_confident", "usable_pce_off"}},
    {"wait", 80000,
     [](Bench& b) {
       b.cfg.chain_min = 3;
       b.cfg.chain_max = 40;
       b.cfg.max_fillers = 1;
       b.cfg.p_conf = 0.5;
       b.cfg.p_correct = 0.95;
       b.cfg.p_mispredict = 0.01;
       b.cfg.p_ctrl_change = 0.001;
       b.cfg.ctrl = ctrl_of(true, true, 1, 6);
       b.build_program();
       b.progress("slow chains, confident jalrs wait for them");
       return b.run(60000);
     },
     {"waits", "wait_end_chain", "wait_end_limit", "wait_end_redirect", "marked_no_wait", "grant_clears_mark",
      "wait_same_cycle_grant", "wait_end_empty", "wait_chain_gone", "limit_marks", "limit_mark_carried",
      "cause_wait_limit"}},
    {"squash", 80000,
     [](Bench& b) {
       b.cfg.p_mispredict = 0.03;
       b.cfg.p_replay = 0.02;
       b.cfg.p_start = 0.004;
       b.cfg.chain_max = 30;
       b.cfg.ctrl = ctrl_of(true, true, 1, 5);
       b.build_program();
       b.progress("mispredicts, replays and starts with live results and chains");
       return b.run(60000);
     },
     {"aborts", "used", "waits"}},
    {"evict", 60000,
     [](Bench& b) {
       b.cfg.sites = 24;
       b.cfg.ctrl = ctrl_of(true, true, 0, 3);
       b.build_program();
       b.progress("more O loads than POT entries");
       return b.run(40000);
     },
     {"used"}},
    {"wrap", 400000,
     [](Bench& b) {
       b.cfg.mode = 0;
       b.cfg.thread1 = false;
       b.cfg.share = 64;
       b.cfg.p_grant = 0.97;
       b.cfg.p_retire = 0.65;
       b.cfg.plant = true;
       b.cfg.p_mispredict = 0.0005;
       b.cfg.ctrl = ctrl_of(true, true, 0, 0);
       b.build_program();
       b.progress("thread 0 past two laps of its FSN, one site revisited at the same FSN");
       while (b.pushes[0] < 140000) {
         if (!b.run(10000)) return false;
         b.progress("blocks written " + std::to_string(b.pushes[0]));
       }
       return true;
     },
     {"wraps", "scrubs", "used_across_quarter", "lookahead_across_wrap", "plants", "plant_blocked"}},
    {"walk", 80000,
     [](Bench& b) {
       b.cfg.p_mispredict = 0.01;
       b.cfg.p_flush = 0.001;
       b.cfg.ctrl = ctrl_of(true, true, 0, 4);
       b.build_program();
       for (int i = 0; i < 3; i++) {
         b.progress("traffic before walk " + std::to_string(i));
         if (!b.run(8000)) return false;
         if (!b.quiesce_and_walk()) return false;
       }
       return b.run(8000);
     },
     {"used", "flop_clears", "cleared_pbt", "cleared_pot"}},
    {"reset_mid", 80000,
     [](Bench& b) {
       b.cfg.p_mispredict = 0.02;
       b.cfg.p_replay = 0.01;
       b.cfg.ctrl = ctrl_of(true, true, 0, 4);
       b.build_program();
       for (int i = 0; i < 5; i++) {
         if (!b.run(6000 + i * 137)) return false;
         b.progress("reset in mid-traffic");
         b.reset(1 + i);
       }
       return b.run(6000);
     },
     {"used", "resets"}},
    {"random_init", 60000,
     [](Bench& b) {
       b.cfg.p_mispredict = 0.02;
       b.cfg.p_ctrl_change = 0.001;
       b.cfg.ctrl = ctrl_of(true, true, 1, 4);
       b.build_program();
       return b.run(30000);
     },
     {"used"}},
    {"soak", 700000,
     [](Bench& b) {
       b.build_program();
       for (int phase = 0; phase < 12; phase++) {
         b.cfg.mode = phase % 4 == 3 ? 0 : 1;
         b.cfg.thread1 = b.cfg.mode == 1;
         b.cfg.share = b.cfg.mode == 1 ? 32 : 64;
         b.cfg.p_mispredict = 0.005 * (phase % 5);
         b.cfg.p_replay = 0.004 * (phase % 3);
         b.cfg.p_start = 0.0005 * (phase % 2);
         b.cfg.chain_max = 5 + 10 * (phase % 4);
         b.cfg.p_ctrl_change = 0.0005;
         b.cfg.sites = 4 + 6 * (phase % 4);
         b.cfg.p_flush = phase % 3 == 1 ? 0.0005 : 0.0;
         b.build_program();
         b.progress("phase " + std::to_string(phase));
         if (!b.quiesce_and_walk()) return false;
         if (!b.run(45000)) return false;
       }
       return true;
     },
     {"used", "waits", "aborts", "lookahead_usable", "flop_clears", "empty_at_limit", "marks_across_walk"}},
    {"flush", 400000,
     [](Bench& b) {
       b.cfg.p_mispredict = 0.005;
       b.cfg.p_replay = 0.003;
       b.cfg.chain_max = 30;
       b.cfg.contexts = 3;
       b.cfg.p_ctx_change = 0.3;
       b.cfg.ctrl = ctrl_of(true, true, 0, 5);
       for (int phase = 0; phase < 6; phase++) {
         b.cfg.mode = phase % 2 == 0 ? 2 : 1;
         b.cfg.p_flush = 0.002 * (1 + phase % 3);
         b.cfg.flush_steps_max = phase < 3 ? 16 : 400;
         b.cfg.sites = phase % 2 == 0 ? 10 : 20;
         b.build_program();
         b.progress(std::string(b.cfg.mode == 2 ? "partitioned" : "shared") + " phase " + std::to_string(phase) +
                    " with selective walks of both threads");
         if (!b.quiesce_and_walk()) return false;
         if (!b.run(40000)) return false;
       }
       return true;
     },
     {"used", "waits", "flushes", "overlapping_walks", "hold_aborts", "held_s2_checks", "walk_steps",
      "flop_clears", "cleared_pbt", "cleared_pot", "kept_pbt", "kept_pot", "pot_evictions", "tag_bit4_miss"}},
};

}  // namespace

int main(int argc, char** argv) {
  // An access on every input in the first cycle after reset
  auto run = [](Bench& bench, const TestEntry& entry) {
    if (!bench.check_widths()) return false;
    bench.reset(3);
    return entry.run(bench) && !bench.failed;
  };
  auto report = [](Bench& bench, const TestEntry& entry, uint64_t seed, bool ok) {
    // Check the cover points
    std::string missing;
    for (const auto& c : entry.covers) {
      uint64_t v = cover_value(bench.cov, c);
      if (v == ~uint64_t(0)) v = stat_value(bench.ref.stats, c);
      if (v == 0) missing += " " + c;
    }
    const Covers& c = bench.cov;
    const Stats& s = bench.ref.stats;
    printf("corr: %s seed %" PRIu64 " cycles %" PRIu64 " checks %" PRIu64 " hits %" PRIu64
           " usable simple/lookahead/both %" PRIu64 "/%" PRIu64 "/%" PRIu64 " used %" PRIu64
           " own push %" PRIu64 " forwarded completion/push %" PRIu64 "/%" PRIu64 " waits %" PRIu64
           " (end by chain %" PRIu64 ", limit %" PRIu64 ", redirect %" PRIu64 ") marked %" PRIu64 "\n",
           entry.name, seed, bench.cycle, c.checks, c.hits, c.simple_usable, c.lookahead_usable, c.both_usable, c.used,
           c.own_push, c.fwd_complete, c.fwd_push, c.waits, c.wait_end_chain, c.wait_end_limit, c.wait_end_redirect,
           c.marked_no_wait);
    printf("corr: %s squashed results mispredict/replay/start %" PRIu64 "/%" PRIu64 "/%" PRIu64
           " instances mispredict/start %" PRIu64 "/%" PRIu64 " scrubbed results/instances %" PRIu64 "/%" PRIu64
           " scrubs %" PRIu64 " wraps %" PRIu64 " plants %" PRIu64 "/%" PRIu64 " POT evictions %" PRIu64
           " PBT resets %" PRIu64 " reset over confidence %" PRIu64 " allocation over push %" PRIu64
           " aborts %" PRIu64 " max live results %" PRIu64 "\n",
           entry.name, s.mispredict_results, s.replay_results, s.start_results, s.mispredict_instances,
           s.start_instances, s.scrub_results, s.scrub_instances, c.scrubs, c.wraps, c.plants, c.plant_blocked,
           s.pot_evictions, s.pbt_resets, s.reset_beats_conf, s.alloc_beats_push, c.aborts, c.max_live_results);
    printf("corr: %s selective walks %" PRIu64 " (overlapping %" PRIu64 ", steps %" PRIu64 ") flop clears %" PRIu64
           " cleared PBT/POT %" PRIu64 "/%" PRIu64 " kept outside the selection %" PRIu64 "/%" PRIu64
           " chains aborted by a hold %" PRIu64 " held checks %" PRIu64 "\n",
           entry.name, c.flushes, c.overlapping_walks, c.walk_steps, s.flop_clears, s.cleared_pbt, s.cleared_pot,
           s.kept_pbt, s.kept_pot, c.hold_aborts, c.held_s2_checks);
    printf("corr: %s causes of written checks wrong/low conf/wait limit/no entry/no result/FSN %" PRIu64 "/%" PRIu64
           "/%" PRIu64 "/%" PRIu64 "/%" PRIu64 "/%" PRIu64 " waits with an empty mask %" PRIu64
           " waits losing a chain in the squash cycle %" PRIu64 " wait-limit marks set/carried/cleared by a redirect %"
           PRIu64 "/%" PRIu64 "/%" PRIu64 " tag misses on H[4] only %" PRIu64 " empty mask at the limit %" PRIu64 " marks kept over a clean walk %" PRIu64 "\n",
           entry.name, c.cause[kCauseWrong], c.cause[kCauseLowConf], c.cause[kCauseWaitLimit], c.cause[kCauseNoEntry],
           c.cause[kCauseNoResult], c.cause[kCauseFsn], c.wait_end_empty, s.wait_chain_gone, s.limit_marks,
           c.limit_mark_carried, c.redirect_clears_limit, c.tag_bit4_miss, s.empty_at_limit, c.marks_across_walk);
    if (ok && !missing.empty()) ok = bench.fail("cover points not reached:" + missing);
    return ok;
  };
  auto dump = [](Bench& bench) { printf("corr: last cycles\n%s", bench.recent_text().c_str()); };
  return chj_tb::run_test<Bench>("corr", kTests, argc, argv, run, report, dump);
}
