// Functional coverage of the top-level harness
#include "chj_func_cov.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>

#include "chj_model.h"
#include "chj_model_types.h"
#include "chj_reg_map.h"

namespace chj {
namespace {

const char* ModeName(uint8_t mode) {
  return mode == kModeSingle ? "single" : (mode == kModeShared ? "shared" : "part");
}

const char* KindName(uint8_t source, uint8_t kind) {
  if (source == kSourcePredecode) return "pd_mispredict";
  return kind == kRedirReplay ? "ex_replay" : (kind == kRedirStart ? "ex_start" : "ex_mispredict");
}

constexpr int kCntLaunched = 13;
constexpr int kCntCompleted = 14;
constexpr int kCntAborted = 15;
constexpr int kCntNoTrans = 16;
constexpr int kCntRspDropped = 26;
constexpr int kCntPredSlotsIndex = 27;

constexpr const char* kSquashKinds[] = {"override", "wait"};
constexpr const char* kAgeUnits[] = {"ftq", "p0", "p1", "launch", "chain", "pbt", "pot"};

// Positions that can outlive their block's retire, so that a redirect can meet them out of flight
bool LongLived(const std::string& unit) { return unit == "chain" || unit == "pbt" || unit == "pot"; }

}  // namespace

FuncCoverage::FuncCoverage() {
  // Name every bin, so that an unhit bin prints as 0
  for (uint8_t mode : {kModeSingle, kModeShared, kModePart}) {
    for (int tid = 0; tid < kThreads; ++tid) {
      for (const char* kind : {"pd_mispredict", "ex_mispredict", "ex_replay", "ex_start"}) {
        bins_[std::string("redirect.") + kind + ".t" + std::to_string(tid) + "." + ModeName(mode)] = 0;
      }
    }
    for (int kind = 1; kind <= 4; ++kind) bins_["flush.kind" + std::to_string(kind) + "." + ModeName(mode)] = 0;
  }
  for (int slot = 0; slot < 16; ++slot) bins_["mispredict.slot" + std::to_string(slot)] = 0;
  for (int type = 0; type <= 6; ++type) bins_["mispredict.type" + std::to_string(type)] = 0;
  for (const char* field : {"taken", "end_slot", "end_rvc", "end_type", "next_pc", "hist_cnt", "hist_dir"}) {
    bins_[std::string("override.field.") + field] = 0;
  }
  bins_["override.l0_hit"] = bins_["override.l0_miss"] = 0;
  for (uint8_t from : {kModeSingle, kModeShared, kModePart}) {
    for (uint8_t to : {kModeSingle, kModeShared, kModePart}) {
      if (from != to) bins_[std::string("mode_change.") + ModeName(from) + "_to_" + ModeName(to) + ".traffic"] = 0;
    }
  }
  for (int kind = 1; kind <= 4; ++kind) {
    bins_["flush.during_walk.kind" + std::to_string(kind)] = 0;
    bins_["flush.during_mode_change.kind" + std::to_string(kind)] = 0;
  }
  for (const char* chain : {"launch", "completion", "no_translation", "unknown_tag", "reset_with_loads_outstanding",
                            "abort.mispredict", "abort.replay", "abort.start", "abort.walk", "abort.other"}) {
    bins_[std::string("chain.") + chain] = 0;
  }
  for (const char* wait : {"result_in_time", "limit_reached", "squashed"}) bins_[std::string("wait.") + wait] = 0;
  bins_["fsn_wrap.live_pbt_result"] = bins_["fsn_wrap.live_pot_instance"] = 0;
  for (const char* ras : {"committed_overflow", "committed_underflow", "live_limit", "repair_top_below_bottom"}) {
    bins_[std::string("ras.") + ras] = 0;
  }
  for (int table = 1; table <= kTageTables; ++table) bins_["tage.provider.T" + std::to_string(table)] = 0;
  bins_["tage.no_provider"] = bins_["tage.alternate_used"] = 0;
  for (int table = 1; table <= kIttageTables; ++table) bins_["ittage.provider.T" + std::to_string(table)] = 0;
  bins_["ittage.no_provider"] = 0;
  for (int tid = 0; tid < kThreads; ++tid) bins_["credit.floor15.t" + std::to_string(tid)] = 0;
  NameControlBins();
  NameSquashBins();
  NamePathBins();
}

// An override or wait of thread T in cycle c, in shared or partitioned mode, and what meets it.
// The other thread cannot override or wait in c, because s2 holds one block, and in partitioned
// mode it is never granted in c, because c has the parity of T's own grant in c-2. A wait
// never leaves T's share full, because it writes nothing and its grant counted it in the share.
// A wait in the two quiesce cycles after a mode request is too rare to aim at.
void FuncCoverage::NameSquashBins() {
  for (const char* kind : kSquashKinds) {
    const std::string base = std::string("squash.") + kind;
    for (const char* mode : {"shared", "part"}) {
      for (const char* with : {"", ".own_s0", ".other_repair"}) bins_[base + "." + mode + with] = 0;
    }
    bins_[base + ".shared.other_s0"] = 0;
    for (const char* source : {"pd", "ex"}) {
      for (const char* when : {"own_redirect_next", "other_redirect", "other_redirect_next"}) {
        bins_[base + "." + when + "." + source] = 0;
      }
    }
    for (const char* next : kSquashKinds) bins_[base + ".other_next." + next] = 0;
    for (const char* with : {"other_share_full", "first_after.shared_to_part", "first_after.part_to_shared"}) {
      bins_[base + "." + with] = 0;
    }
  }
  bins_["squash.override.own_share_full"] = bins_["squash.override.quiesce"] = 0;
  for (const char* mode : {"shared", "part"}) {
    for (const char* with : {"", ".own_s0"}) bins_[std::string("squash.pce_override.") + mode + with] = 0;
  }
  bins_["squash.override.two_bits.own_s0"] = 0;
}

void FuncCoverage::NameControlBins() {
  for (const char* kind : {"pd_mispredict", "ex_mispredict", "ex_replay"}) {
    for (const char* cause : {"fsn", "slot"}) bins_[std::string("redirect.range.") + kind + "." + cause] = 0;
  }
  for (const char* winner : {"pd", "ex", "ex_start"}) bins_[std::string("redirect.two.") + winner + "_wins"] = 0;
  bins_["replay.past_presented"] = 0;
  bins_["retire.two_block_ends.one_thread"] = bins_["retire.two_block_ends.two_threads"] = 0;
  for (int tid = 0; tid < kThreads; ++tid) bins_["ftq.full_stalled.t" + std::to_string(tid)] = 0;
  for (const char* way : {"urgent", "stall", "turn"}) bins_[std::string("arb.contest.") + way] = 0;
  bins_["cache.contest"] = 0;
  for (const char* kind : {"one_cycle", "two_cycle", "two_cycle_part", "btb", "btb_invalidate", "bim", "tage",
                           "ittage"}) {
    bins_[std::string("train.write.") + kind] = 0;
  }
  bins_["train.queue_full"] = bins_["train.update_dropped"] = 0;
  for (const char* state : {"clean_walk", "selective_walk", "quiesce"}) bins_[std::string("start.during_") + state] = 0;
  for (const char* cause : {"unaligned", "unmapped", "counter_write", "read_only", "ctrl_mode3", "ctrl_quiesce",
                            "flush_kind", "flush_quiesce", "flush_init", "flush_thread1_single", "flush_walking",
                            "flush_priv2"}) {
    bins_[std::string("pslverr.") + cause] = 0;
  }
}

void FuncCoverage::Observe(const PortsIn& in, const PortsOut& out, const BpuModel& model, uint8_t mode) {
  // Count a reset with pre-computation loads outstanding, then start over
  if (!in.rst_n) {
    if (!was_reset_ && outstanding_ != 0) Bin("chain.reset_with_loads_outstanding");
    const auto bins = bins_;
    *this = FuncCoverage();
    bins_ = bins;
    return;
  }
  was_reset_ = false;
  ObserveSquash(model, mode);
  ObservePaths(in, model, mode);
  ObserveControl(in, out, model, mode);
  if (in.pcl_rsp_valid && ((outstanding_ >> (in.pcl_rsp_tag & 15)) & 1)) {
    outstanding_ = static_cast<uint16_t>(outstanding_ & ~(1u << (in.pcl_rsp_tag & 15)));
  }
  if (out.pcl_req.valid && in.pcl_req_ready) outstanding_ = static_cast<uint16_t>(outstanding_ | (1u << (out.pcl_req.tag & 15)));

  redirect_kind_before_ = redirect_kind_;
  redirect_kind_ = {-1, -1};
  for (const Event& e : model.events()) {
    const int tid = e.tid & 1;
    switch (e.kind) {
      case EventKind::kRedirectAccepted: {
        Bin(std::string("redirect.") + KindName(e.source, e.redirect_kind) + ".t" + std::to_string(tid) + "." +
            ModeName(mode));
        redirect_kind_[tid] = e.source == kSourcePredecode ? kRedirMispredict : e.redirect_kind;
        if (e.source == kSourcePredecode || e.redirect_kind == kRedirMispredict) {
          const RedirectIn& r = e.source == kSourcePredecode ? pd_presented_ : ex_presented_;
          Bin("mispredict.slot" + std::to_string(e.slot & 15));
          Bin("mispredict.type" + std::to_string(r.type & 7));
        }
        break;
      }
      case EventKind::kOverride: {
        Bin(e.l0_hit ? "override.l0_hit" : "override.l0_miss");
        const BlockPred& a = e.pred;
        const BlockPred& b = e.s0_pred;
        if (a.taken != b.taken) Bin("override.field.taken");
        if (a.end_slot != b.end_slot) Bin("override.field.end_slot");
        if (a.end_rvc != b.end_rvc) Bin("override.field.end_rvc");
        if (a.end_type != b.end_type) Bin("override.field.end_type");
        if (a.next_pc != b.next_pc) Bin("override.field.next_pc");
        if (a.hist_cnt != b.hist_cnt) Bin("override.field.hist_cnt");
        if (a.hist_dir != b.hist_dir) Bin("override.field.hist_dir");
        break;
      }
      case EventKind::kBlockPredicted: {
        // Provider and alternate use of each predicted conditional, ITTAGE provider of a jalr
        const Ftq::Entry& entry = model.ftq_entry(tid, e.fsn);
        for (int i = 0; i < kBranchSlots && i < e.pred.hist_cnt; ++i) {
          const TageSlotMeta& slot = entry.meta.tage.slot[i];
          if (!slot.provider_valid) {
            Bin("tage.no_provider");
            continue;
          }
          Bin("tage.provider.T" + std::to_string(slot.provider + 1));
          const bool provider_dir = ((slot.provider_ctr >> 2) & 1) != 0;
          if (entry.meta.cond_dir[i] != provider_dir) Bin("tage.alternate_used");
        }
        if (e.pred.end_type == kBrJalr || e.pred.end_type == kBrIcall) {
          const IttageMeta& it = entry.meta.ittage;
          Bin(it.provider_valid ? "ittage.provider.T" + std::to_string(it.provider + 1) : "ittage.no_provider");
        }
        break;
      }
      case EventKind::kFlushAccepted: {
        const int kind = e.sel.kind & 7;
        Bin("flush.kind" + std::to_string(kind) + "." + ModeName(mode));
        if (walk_[0] || walk_[1] || walk_busy_) Bin("flush.during_walk.kind" + std::to_string(kind));
        break;
      }
      default:
        break;
    }
  }

  // A FLUSH refused in the quiesce of a mode change, decided in the first access cycle
  if (in.psel && in.penable && in.pwrite && in.paddr == kRegFlush && out.pready && out.pslverr && quiesce_before_ &&
      model.mode_pending()) {
    const uint32_t kind = GetField(in.pwdata, CHJ_BPU_FLUSH_KIND_MASK, CHJ_BPU_FLUSH_KIND_SHIFT);
    if (kind >= 1 && kind <= 4) Bin("flush.during_mode_change.kind" + std::to_string(kind));
  }

  // Mode changes, with traffic in flight when the quiesce began
  if (model.quiesce() && !quiesce_) traffic_at_quiesce_ = !model.ftq_empty();
  if (model.mode() != mode) {
    Bin(std::string("mode_change.") + ModeName(mode) + "_to_" + ModeName(model.mode()) +
        (traffic_at_quiesce_ ? ".traffic" : ".idle"));
  }

  for (int t = 0; t < kThreads; ++t) {
    // Chain events from the counters, the abort cause from the redirects and walks around it
    std::array<uint32_t, 32> now{};
    for (int i : {kCntLaunched, kCntCompleted, kCntAborted, kCntNoTrans, kCntRspDropped}) {
      now[i] = model.counter(t, i);
    }
    auto rose = [&](int i) { return now[i] > counters_[t][i] ? now[i] - counters_[t][i] : 0u; };
    Bin("chain.launch", rose(kCntLaunched));
    Bin("chain.completion", rose(kCntCompleted));
    Bin("chain.no_translation", rose(kCntNoTrans));
    Bin("chain.unknown_tag", rose(kCntRspDropped));
    if (const uint32_t aborted = rose(kCntAborted)) {
      const int kind = redirect_kind_[t] >= 0 ? redirect_kind_[t] : redirect_kind_before_[t];
      if (kind == kRedirMispredict) {
        Bin("chain.abort.mispredict", aborted);
      } else if (kind == kRedirReplay) {
        Bin("chain.abort.replay", aborted);
      } else if (kind == kRedirStart) {
        Bin("chain.abort.start", aborted);
      } else if (walk_[t] || model.thread_walk(t)) {
        Bin("chain.abort.walk", aborted);
      } else {
        Bin("chain.abort.other", aborted);
      }
    }
    counters_[t] = now;

    // Waits in s2: ended by a redirect of the thread, by the limit, or by a result
    const bool waiting = model.correspondence().waiting(t);
    if (waiting) ++wait_cycles_[t];
    if (waiting_[t] && !waiting) {
      if (redirect_kind_[t] >= 0 || redirect_kind_before_[t] >= 0) {
        Bin("wait.squashed");
      } else if (wait_cycles_[t] >= model.registers().state().wait_limit) {
        Bin("wait.limit_reached");
      } else {
        Bin("wait.result_in_time");
      }
    }
    if (!waiting) wait_cycles_[t] = 0;
    waiting_[t] = waiting;

    // FSN wraparound of the tail with live PBT results and POT instances of the thread
    const uint16_t tail = model.tail(t);
    if (tail < tail_[t] && tail_[t] - tail > 0x8000) {
      bool result = false;
      bool instance = false;
      for (int i = 0; i < kPbtEntries; ++i) {
        const PbtEntry& p = model.correspondence().pbt(i);
        result = result || (p.valid && (p.ctx.tid & 1) == t && (p.simple.valid || p.lookahead.valid));
      }
      for (int i = 0; i < kPotEntries; ++i) {
        const PotEntry& p = model.correspondence().pot(i);
        if (!p.valid || (p.ctx.tid & 1) != t) continue;
        for (const PotInstance& inst : p.inst) instance = instance || inst.valid;
      }
      if (result) Bin("fsn_wrap.live_pbt_result");
      if (instance) Bin("fsn_wrap.live_pot_instance");
    }
    tail_[t] = tail;

    // Return stacks: committed overflow and underflow, the live limit, a repair whose top is no
    // longer live
    const ReturnStack::Thread& ras = model.ras(t);
    if (ras.cdepth == static_cast<uint8_t>((cdepth_[t] + 1) & 63) && cvalid_[t] == kRasDepth) {
      Bin("ras.committed_overflow");
    }
    if (ras.cdepth == static_cast<uint8_t>((cdepth_[t] - 1) & 63) && cvalid_[t] == 0) Bin("ras.committed_underflow");
    if (ras.LiveCount() >= kRasLiveLimit) Bin("ras.live_limit");
    const int before = redirect_kind_before_[t];
    if ((before == kRedirMispredict || before == kRedirStart) && !ras.ptr.top_valid && ras.ptr.depth != 0) {
      Bin("ras.repair_top_below_bottom");
    }
    cdepth_[t] = ras.cdepth;
    cvalid_[t] = ras.cvalid;
    walk_[t] = model.thread_walk(t);
  }
  quiesce_before_ = quiesce_;
  quiesce_ = model.quiesce();
  walk_busy_ = model.walk_busy();
  pd_presented_ = in.pd_redirect;
  ex_presented_ = in.ex_redirect;
}

void FuncCoverage::ObserveSquash(const BpuModel& model, uint8_t mode) {
  // Find the redirects, the s2 write and the override of the cycle
  std::array<const char*, kThreads> redirect{};
  std::array<bool, kThreads> written{};
  int override_tid = -1;
  const Event* override_event = nullptr;
  for (const Event& e : model.events()) {
    const int tid = e.tid & 1;
    if (e.kind == EventKind::kRedirectAccepted && (e.source == kSourcePredecode || e.redirect_kind != kRedirReplay)) {
      redirect[tid] = e.source == kSourcePredecode ? "pd" : "ex";
    } else if (e.kind == EventKind::kBlockPredicted) {
      written[tid] = true;
    } else if (e.kind == EventKind::kOverride) {
      override_tid = tid;
      override_event = &e;
    }
  }

  // An s2 block that no redirect squashed and that was not written waited, because a wait is
  // the only other squash of s2
  SquashSeen now;
  const SquashStart& start = squash_start_;
  if (override_tid >= 0) {
    now.kind = kSquashKinds[0];
    now.tid = override_tid;
  } else if (start.s2_valid && !redirect[start.s2_tid] && !written[start.s2_tid]) {
    now.kind = kSquashKinds[1];
    now.tid = start.s2_tid;
  }

  // Count the cycle after a squash
  if (squash_before_.kind != nullptr) {
    const std::string base = std::string("squash.") + squash_before_.kind;
    const int own = squash_before_.tid;
    if (redirect[own] != nullptr) Bin(base + ".own_redirect_next." + redirect[own]);
    if (redirect[own ^ 1] != nullptr) Bin(base + ".other_redirect_next." + redirect[own ^ 1]);
    if (now.kind != nullptr && now.tid != own) Bin(base + ".other_next." + now.kind);
  }
  squash_before_ = SquashSeen();

  // Read the grants from the pred_slots counters, so a cycle with the counters frozen shows none
  std::array<bool, kThreads> granted{};
  for (int t = 0; t < kThreads; ++t) granted[t] = model.counter(t, kCntPredSlotsIndex) > start.pred_slots[t];
  auto offset = [](uint16_t fsn, uint16_t head) { return static_cast<uint16_t>(fsn - head); };
  const bool smt = mode == kModeShared || mode == kModePart;
  if (now.kind != nullptr && smt) {
    const int own = now.tid;
    const int other = own ^ 1;
    const std::string base = std::string("squash.") + now.kind;
    const std::string with_mode = base + "." + ModeName(mode);
    Bin(with_mode);
    if (granted[own]) Bin(with_mode + ".own_s0");
    if (granted[other]) Bin(with_mode + ".other_s0");
    if (start.repair[other]) Bin(with_mode + ".other_repair");
    if (redirect[other] != nullptr) Bin(base + ".other_redirect." + redirect[other]);
    if (offset(model.tail(own), model.head(own)) == kFtqShareSmt) Bin(base + ".own_share_full");
    if (start.share_full[other]) Bin(base + ".other_share_full");
    if (start.quiesce) Bin(base + ".quiesce");
    const int index = now.kind == kSquashKinds[0] ? 0 : 1;
    if (first_after_change_[index] && last_change_ != nullptr) Bin(base + ".first_after." + last_change_);
    first_after_change_[index] = false;
    if (override_event != nullptr) {
      const Ftq::Entry& entry = model.ftq_entry(own, override_event->fsn);
      if (entry.meta.pce.used && override_event->pred.next_pc != override_event->s0_pred.next_pc) {
        Bin(std::string("squash.pce_override.") + ModeName(mode));
        if (granted[own]) Bin(std::string("squash.pce_override.") + ModeName(mode) + ".own_s0");
      }
      if (override_event->pred.hist_cnt == 2 && granted[own]) Bin("squash.override.two_bits.own_s0");
    }
    squash_before_ = now;
  }

  // Note a change between shared and partitioned mode for the first squash after it
  const uint8_t next_mode = model.mode();
  if (next_mode != mode) {
    last_change_ = nullptr;
    if (mode == kModeShared && next_mode == kModePart) last_change_ = "shared_to_part";
    if (mode == kModePart && next_mode == kModeShared) last_change_ = "part_to_shared";
    first_after_change_ = {true, true};
  }

  // Keep the state at the start of the next cycle
  SquashStart& next = squash_start_;
  next.s2_valid = model.pipe().s2().valid;
  next.s2_tid = model.pipe().s2().tid & 1;
  next.quiesce = model.quiesce();
  for (int t = 0; t < kThreads; ++t) {
    next.repair[t] = model.ftq().repair(t).valid;
    next.share_full[t] = smt && offset(model.tail(t), model.head(t)) == kFtqShareSmt;
    next.pred_slots[t] = model.counter(t, kCntPredSlotsIndex);
  }
}

void FuncCoverage::ObserveControl(const PortsIn& in, const PortsOut& out, const BpuModel& model, uint8_t mode) {
  auto offset = [](uint16_t fsn, uint16_t head) { return static_cast<uint16_t>(fsn - head); };

  // Redirects out of range, contests of two redirects, replays past the presented block, starts,
  // block ends, training writes and dropped updates
  int block_ends = 0;
  int block_end_tid = -1;
  bool two_threads = false;
  std::array<int, kThreads> accepted_kind{{-1, -1}};
  for (const Event& e : model.events()) {
    if (e.kind == EventKind::kRedirectAccepted) accepted_kind[e.tid & 1] = e.redirect_kind;
  }
  for (const Event& e : model.events()) {
    const int tid = e.tid & 1;
    const ThreadStart& start = start_[tid];
    switch (e.kind) {
      case EventKind::kRedirectDropped:
        if (e.reason == DropReason::kRange) {
          const uint16_t head = model.head(tid);
          const bool in_flight = offset(e.fsn, head) < offset(start.tail, head);
          Bin(std::string("redirect.range.") + KindName(e.source, e.redirect_kind) + (in_flight ? ".slot" : ".fsn"));
        } else if (e.reason == DropReason::kOtherSourceWon) {
          if (e.source == kSourceExecute) {
            Bin("redirect.two.pd_wins");
          } else {
            Bin(accepted_kind[tid] == kRedirStart ? "redirect.two.ex_start_wins" : "redirect.two.ex_wins");
          }
        }
        break;
      case EventKind::kRedirectAccepted:
        if (e.redirect_kind == kRedirReplay) {
          const FetchOut& stage = stage_start_[mode == kModePart ? tid : 0];
          if (stage.valid && (stage.tid & 1) == tid &&
              offset(stage.fsn, start.head) >= offset(e.fsn, start.head)) {
            Bin("replay.past_presented");
          }
        } else if (e.redirect_kind == kRedirStart && e.source == kSourceExecute) {
          if (clean_walk_) Bin("start.during_clean_walk");
          if (start.walk) Bin("start.during_selective_walk");
          if (quiesce_) Bin("start.during_quiesce");
        }
        break;
      case EventKind::kRetireAccepted:
        if (e.block_end) {
          two_threads = two_threads || (block_end_tid >= 0 && block_end_tid != tid);
          block_end_tid = tid;
          ++block_ends;
        }
        break;
      case EventKind::kTrainingWrite:
        if (start.queue_count > 0) {
          const UpdateEntry& entry = start.queue_head;
          if (entry.TwoCycle()) {
            Bin(mode == kModePart ? "train.write.two_cycle_part" : "train.write.two_cycle");
          } else {
            Bin("train.write.one_cycle");
          }
          if (entry.btb.way_mask != 0) Bin("train.write.btb");
          for (int way = 0; way < kBtbWays; ++way) {
            if (((entry.btb.way_mask >> way) & 1) && !entry.btb.data[way].valid) {
              Bin("train.write.btb_invalidate");
              break;
            }
          }
          if (entry.bim.we) Bin("train.write.bim");
          if (entry.tage.Any() || entry.tage_alloc[0].valid || entry.tage_alloc[1].valid) Bin("train.write.tage");
          if (entry.ittage.Any() || entry.ittage_alloc.valid) Bin("train.write.ittage");
        }
        break;
      case EventKind::kUpdateDropped:
        Bin("train.update_dropped");
        break;
      default:
        break;
    }
  }
  if (block_ends == 2) Bin(two_threads ? "retire.two_block_ends.two_threads" : "retire.two_block_ends.one_thread");

  // Full share with the thread's stall hint registered
  for (int t = 0; t < kThreads; ++t) {
    const ThreadStart& start = start_[t];
    const int share = mode == kModeSingle ? (t == 0 ? kFtqDepth : 0) : kFtqShareSmt;
    if (share != 0 && offset(start.tail, start.head) == share && start.stall) Bin("ftq.full_stalled.t" + std::to_string(t));
    if (model.update_queue_size(t) == kUpdateQueueDepth) Bin("train.queue_full");
  }

  // Contested prediction slots by the rule that decided them, contested cache slots
  const SmtArb& arb = model.arbiter();
  if (mode != kModePart && mode != kModeSingle && !clean_walk_ && !second_due_ && arb.wanted(0) && arb.wanted(1)) {
    const bool urgent0 = start_[0].credits <= kUrgentBound;
    const bool urgent1 = start_[1].credits <= kUrgentBound;
    if (urgent0 != urgent1) {
      Bin("arb.contest.urgent");
    } else if (start_[0].stall != start_[1].stall) {
      Bin("arb.contest.stall");
    } else {
      Bin("arb.contest.turn");
    }
  }
  if (mode == kModeShared) {
    const FetchOut& stage = stage_start_[0];
    bool both_ready = !stage.valid || in.fetch_ready;
    for (const ThreadStart& start : start_) both_ready = both_ready && start.issue != start.tail && !start.stall;
    bool chosen = false;
    for (const Event& e : model.events()) chosen = chosen || e.kind == EventKind::kFetchChosen;
    if (both_ready && chosen) Bin("cache.contest");
  }

  // PSLVERR by cause, decided in the first access cycle and seen in the next
  if (out.pready && out.pslverr && apb_cause_ != nullptr) Bin(std::string("pslverr.") + apb_cause_);
  const bool access = in.psel && in.penable;
  const bool first = access && !apb_first_;
  apb_cause_ = first ? PslverrCause(in, mode) : nullptr;
  apb_first_ = first;

  // Keep the state at the start of the next cycle
  for (int t = 0; t < kThreads; ++t) {
    ThreadStart& start = start_[t];
    start.head = model.head(t);
    start.issue = model.issue(t);
    start.tail = model.tail(t);
    start.stall = arb.stall_hint(t);
    start.credits = model.credits(t);
    start.walk = model.thread_walk(t);
    start.queue_count = model.update_queue_size(t);
    if (start.queue_count > 0) start.queue_head = model.train().thread(t).queue[0];
    stage_start_[t] = model.ftq().stage(t);
  }
  second_due_ = arb.second_pending();
  clean_walk_ = model.walk_busy();
  init_done_ = model.init_done();
  mode_req_ = model.registers().state().mode_req;
}

// Cause of a refused access, in the order of the interface document's tables
const char* FuncCoverage::PslverrCause(const PortsIn& in, uint8_t mode) const {
  const uint16_t addr = in.paddr & 0xFFF;
  if ((addr & 3) != 0) return "unaligned";
  const bool counter = addr >= kRegCntT0 && addr < kRegCntT1 + 4 * kRegCntWindow;
  if (addr > kRegCntCtrl && !counter) return "unmapped";
  if (!in.pwrite) return nullptr;
  if (counter) return "counter_write";
  if (addr == kRegId || addr == kRegStatus) return "read_only";
  if (addr == kRegCtrl) {
    const uint8_t mode_req =
        (in.pstrb & 1)
            ? static_cast<uint8_t>(GetField(in.pwdata, CHJ_BPU_CTRL_MODE_REQ_MASK, CHJ_BPU_CTRL_MODE_REQ_SHIFT))
            : mode_req_;
    if (mode_req == 3) return "ctrl_mode3";
    if (quiesce_ && mode_req != mode_req_) return "ctrl_quiesce";
    return nullptr;
  }
  if (addr != kRegFlush) return nullptr;
  const uint32_t data = (in.pstrb & 1) ? in.pwdata : 0;
  const uint32_t kind = GetField(data, CHJ_BPU_FLUSH_KIND_MASK, CHJ_BPU_FLUSH_KIND_SHIFT);
  const int tid = static_cast<int>(GetField(data, CHJ_BPU_FLUSH_THREAD_MASK, CHJ_BPU_FLUSH_THREAD_SHIFT));
  const uint32_t priv = GetField(data, CHJ_BPU_FLUSH_PRIV_MASK, CHJ_BPU_FLUSH_PRIV_SHIFT);
  if (kind == 0 || kind > 4) return "flush_kind";
  if (quiesce_) return "flush_quiesce";
  if (kind == 1) return nullptr;
  if (!init_done_) return "flush_init";
  if (tid == 1 && mode == kModeSingle) return "flush_thread1_single";
  if (start_[tid].walk) return "flush_walking";
  if (kind == 3 && priv == 2) return "flush_priv2";
  return nullptr;
}

// Bins of the paths that are rewritten without a change of behaviour: the FSN age rule of a
// squash in every structure, the engine's grants, the learning requests of one cycle, the
// training records of one cycle, the BTB ends, the lowest-index allocations and the hold
void FuncCoverage::NamePathBins() {
  for (const char* unit : kAgeUnits) {
    for (const char* side : {"drop", "keep", "out"}) {
      if (std::string(side) == "out" && !LongLived(unit)) continue;
      for (uint8_t mode : {kModeSingle, kModeShared, kModePart}) {
        bins_[std::string("squash_wrap.") + unit + "." + side + "." + ModeName(mode)] = 0;
      }
    }
    for (const char* side : {"drop", "keep"}) bins_[std::string("squash_edge.") + unit + "." + side] = 0;
  }
  for (uint8_t mode : {kModeSingle, kModeShared, kModePart}) {
    bins_[std::string("pce.grant.two.") + ModeName(mode)] = 0;
    bins_[std::string("pce.grant.skip.") + ModeName(mode)] = 0;
    for (const char* set : {"same_set", "diff_set"}) {
      bins_[std::string("train.two_blocks.") + set + "." + ModeName(mode)] = 0;
    }
  }
  for (const char* grant : {"two_threads", "response_and_chain", "third_waits"}) {
    bins_[std::string("pce.grant.") + grant] = 0;
  }
  for (const char* pair : {"two_snoop", "both_sources", "two_retire"}) {
    for (const char* set : {"same_set", "diff_set"}) bins_[std::string("learn.") + pair + "." + set] = 0;
  }
  for (const char* learn : {"request.snoop", "request.retire", "both_sources.two_threads", "mixed.filtered_pushed",
                            "mixed.dropped_pushed"}) {
    bins_[std::string("learn.") + learn] = 0;
  }
  bins_["train.two_blocks.two_threads"] = 0;
  for (const char* alt : {"same_ctx", "diff_ctx", "opposite", "at_bound"}) {
    bins_[std::string("tage.use_alt.two_lanes.") + alt] = 0;
  }
  for (const char* ends : {"jalr_first.two", "jalr_first.three", "jalr_later", "jalr_after_cond", "jalr_tie",
                           "jalr_below_start", "jalr_first.pbt_live", "other_jalr_live.later",
                           "other_jalr_live.below_start"}) {
    bins_[std::string("btb.ends.") + ends] = 0;
  }
  for (const char* alloc : {"l0.last", "l0.last.part_t0", "l0.last.part_t1", "l0.first.part_t1", "chain.last",
                            "chain.gap", "chain.three", "pot.last", "pot.last.part_t0", "pot.last.part_t1"}) {
    bins_[std::string("prio.") + alloc] = 0;
  }
  for (int tid = 0; tid < kThreads; ++tid) {
    const std::string hold = "arb.hold.t" + std::to_string(tid);
    bins_[hold] = 0;
    for (const char* when : {"start", "end"}) {
      for (const char* edge : {"stall_rise", "stall_fall"}) bins_[hold + "." + when + "." + edge] = 0;
    }
    const std::string two = "arb.two_cycle.t" + std::to_string(tid);
    for (const char* when : {"first", "second"}) {
      for (const char* edge : {"stall_rise", "stall_fall"}) {
        for (const char* whose : {"own", "other"}) bins_[two + "." + when + "." + edge + "." + whose] = 0;
      }
    }
  }
}

void FuncCoverage::ObservePaths(const PortsIn& in, const BpuModel& model, uint8_t mode) {
  if (path_.valid) {
    ObserveWrap(model, mode);
    ObserveEngine(model, mode);
    ObserveLearning(model, mode);
    ObserveTraining(mode);
    ObserveAllocation(model, mode);
    ObserveHold(model, mode);
  }
  ObserveEnds(model, mode);
  KeepPathState(in, model);
}

// A redirect of T and a live position of T on the other side of the 16-bit wrap from it, both
// in flight, so that a compare of the raw FSNs gives the other answer than the offsets from head
void FuncCoverage::ObserveWrap(const BpuModel& model, uint8_t mode) {
  for (const Event& e : model.events()) {
    if (e.kind != EventKind::kRedirectAccepted) continue;
    const uint8_t kind = e.source == kSourcePredecode ? static_cast<uint8_t>(kRedirMispredict) : e.redirect_kind;
    if (kind == kRedirStart) continue;
    const int tid = e.tid & 1;
    const uint16_t head = path_.head[tid];
    const uint16_t tail = path_.tail[tid];
    const uint16_t fsn = e.fsn;
    if (!FsnInFlight(fsn, head, tail)) continue;
    const bool context_change = model.pipe().thread(tid).ctx != path_.ctx[tid];
    const bool wrapped = tail < head;
    const std::string suffix = std::string(".") + ModeName(mode);

    // Classify one position against the redirect
    auto position = [&](const char* unit, uint16_t at, uint8_t slot) {
      if (!FsnInFlight(at, head, tail)) {
        if (wrapped && LongLived(unit)) Bin(std::string("squash_wrap.") + unit + ".out" + suffix);
        return;
      }
      if ((at < head) == (fsn < head)) return;
      const uint16_t age = FsnOffset(at, head);
      const uint16_t redirect_age = FsnOffset(fsn, head);
      const bool drop = age > redirect_age || (age == redirect_age && (kind == kRedirReplay ? slot >= e.slot : slot > e.slot));
      Bin(std::string("squash_wrap.") + unit + (drop ? ".drop" : ".keep") + suffix);
      if (fsn == 0xFFFF && at == 0x0000) Bin(std::string("squash_edge.") + unit + ".drop");
      if (fsn == 0x0000 && at == 0xFFFF) Bin(std::string("squash_edge.") + unit + ".keep");
    };

    // Walk the blocks in flight, the snoops, chains, results and instances of the thread
    if (wrapped && tail != 0 && fsn >= head) Bin("squash_wrap.ftq.drop" + suffix);
    if (fsn < head) Bin("squash_wrap.ftq.keep" + suffix);
    if (fsn == 0xFFFF && FsnInFlight(0x0000, head, tail)) Bin("squash_edge.ftq.drop");
    if (fsn == 0x0000 && FsnInFlight(0xFFFF, head, tail)) Bin("squash_edge.ftq.keep");
    if (!context_change) {
      for (const SnoopIn& snoop : path_.p0) {
        if (snoop.valid && (snoop.tid & 1) == tid && !(mode == kModeSingle && tid == 1)) {
          position("p0", snoop.fsn, PcSlot(snoop.pc));
        }
      }
      for (const SnoopRec& rec : path_.p1) {
        if (rec.valid && rec.tid == tid) position("p1", rec.fsn, PcSlot(rec.pc));
      }
      for (const SnoopRec& rec : path_.p2) {
        if (rec.valid && rec.tid == tid) position("launch", rec.fsn, PcSlot(rec.pc));
      }
      for (const PrecomputeEngine::Chain& chain : path_.chains) {
        if (chain.Valid() && !chain.aborted && chain.tid == tid) position("chain", chain.ofsn, PcSlot(chain.opc));
      }
    }
    for (const PbtEntry& entry : path_.pbt) {
      if (!entry.valid || (entry.ctx.tid & 1) != tid) continue;
      for (const PbtResult* result : {&entry.simple, &entry.lookahead}) {
        if (result->valid) position("pbt", result->ofsn, PcSlot(result->opc));
      }
    }
    if (kind == kRedirReplay) continue;
    for (const PotEntry& entry : path_.pot) {
      if (!entry.valid || (entry.ctx.tid & 1) != tid) continue;
      for (const PotInstance& inst : entry.inst) {
        if (inst.valid) position("pot", inst.fsn, PcSlot(entry.opc));
      }
    }
  }
}

// Address generator grants, found from the chains that took a load in this cycle
void FuncCoverage::ObserveEngine(const BpuModel& model, uint8_t mode) {
  std::array<bool, kChains> granted{};
  std::array<bool, kChains> wanted{};
  int grants = 0;
  int candidates = 0;
  bool response_step = false;
  bool chain_step = false;
  std::array<bool, kThreads> threads{};
  for (int i = 0; i < kChains; ++i) {
    const PrecomputeEngine::Chain& before = path_.chains[i];
    const PrecomputeEngine::Chain& after = model.pce().chain(i);
    wanted[i] = before.phase == PrecomputeEngine::Phase::kWantLoad && !before.aborted;
    granted[i] = before.Valid() && after.Valid() && after.ofsn == before.ofsn && after.opc == before.opc &&
                 after.loads == before.loads + 1;
    if (wanted[i]) ++candidates;
    if (!granted[i]) continue;
    ++grants;
    threads[before.tid & 1] = true;
    if (wanted[i]) {
      chain_step = true;
    } else {
      response_step = true;
      ++candidates;
    }
  }
  if (grants == 2) Bin(std::string("pce.grant.two.") + ModeName(mode));
  if (threads[0] && threads[1]) Bin("pce.grant.two_threads");
  if (response_step && chain_step) Bin("pce.grant.response_and_chain");
  if (grants == 2 && candidates >= 3) Bin("pce.grant.third_waits");
  for (int i = 0; i < kChains; ++i) {
    if (!wanted[i] || granted[i]) continue;
    bool later = false;
    for (int j = i + 1; j < kChains; ++j) later = later || granted[j];
    if (later && grants < kAddrGens) {
      Bin(std::string("pce.grant.skip.") + ModeName(mode));
      break;
    }
  }
}

// Learning requests of the snoop lanes and the retire lanes taken in one cycle
void FuncCoverage::ObserveLearning(const BpuModel& model, uint8_t mode) {
  const DependencePredictor::PendingRequests& pending = path_.pending;
  auto set_of = [&](int i) {
    const DependencePredictor::PendingRequest& request = pending.entry[i];
    return DepSet(request.request.phash, request.tid, mode);
  };
  for (int i = 0; i < pending.count; ++i) {
    Bin(pending.entry[i].request.kind == kDepL2L ? "learn.request.snoop" : "learn.request.retire");
    for (int j = i + 1; j < pending.count; ++j) {
      const bool snoop_i = pending.entry[i].request.kind == kDepL2L;
      const bool snoop_j = pending.entry[j].request.kind == kDepL2L;
      const char* pair = snoop_i != snoop_j ? "both_sources" : (snoop_i ? "two_snoop" : "two_retire");
      Bin(std::string("learn.") + pair + (set_of(i) == set_of(j) ? ".same_set" : ".diff_set"));
      if (snoop_i != snoop_j && pending.entry[i].tid != pending.entry[j].tid) Bin("learn.both_sources.two_threads");
    }
  }
  int pushed = 0;
  int filtered = 0;
  int dropped = 0;
  for (const Event& e : model.events()) {
    if (e.kind != EventKind::kLearnRequest) continue;
    if (e.reason == DropReason::kFiltered) {
      ++filtered;
    } else if (e.reason == DropReason::kQueueFull) {
      ++dropped;
    } else {
      ++pushed;
    }
  }
  if (pushed > 0 && filtered > 0) Bin("learn.mixed.filtered_pushed");
  if (pushed > 0 && dropped > 0) Bin("learn.mixed.dropped_pushed");
}

// Records of two blocks in one training cycle, and two use-alternate steps in one cycle
void FuncCoverage::ObserveTraining(uint8_t mode) {
  const std::array<TrainRecord, kRetireLanes>& records = path_.train;
  if (records[0].valid && records[1].valid) {
    const TrainRecord& a = records[0];
    const TrainRecord& b = records[1];
    const bool other_block = (a.rec.tid & 1) != (b.rec.tid & 1) || a.rec.fsn != b.rec.fsn;
    if (other_block) {
      const bool same = BtbSet(a.meta.start_pc, a.rec.tid & 1, mode) == BtbSet(b.meta.start_pc, b.rec.tid & 1, mode);
      Bin(std::string("train.two_blocks.") + (same ? "same_set." : "diff_set.") + ModeName(mode));
      if ((a.rec.tid & 1) != (b.rec.tid & 1)) Bin("train.two_blocks.two_threads");
    }
  }

  // Find the weak providers that differ from the alternate
  std::array<int, kRetireLanes> step{};
  for (int lane = 0; lane < kRetireLanes; ++lane) {
    const TrainRecord& record = records[lane];
    if (!record.valid || record.rec.type != kBrCond) continue;
    for (int i = 0; i < kBranchSlots; ++i) {
      if (!record.meta.cond_valid[i] || record.meta.cond_slot[i] != record.rec.slot) continue;
      const TageSlotMeta& slot = record.meta.tage.slot[i];
      if (!slot.provider_valid) continue;
      const bool provider_dir = ((slot.provider_ctr >> 2) & 1) != 0;
      const bool weak = (slot.provider_ctr == 3 || slot.provider_ctr == 4) && slot.provider_u == 0;
      if (weak && provider_dir != slot.alt_dir) step[lane] = slot.alt_dir == record.rec.taken ? 1 : -1;
    }
  }
  if (step[0] != 0 && step[1] != 0) {
    const bool same = records[0].meta.ctx == records[1].meta.ctx;
    Bin(std::string("tage.use_alt.two_lanes.") + (same ? "same_ctx" : "diff_ctx"));
    // Opposite steps from 0 or 15 end apart by one when the lanes are taken in the other order
    if (same && step[0] != step[1]) {
      Bin("tage.use_alt.two_lanes.opposite");
      if (path_.use_alt[0] == 0 || path_.use_alt[0] == 15) Bin("tage.use_alt.two_lanes.at_bound");
    }
  }
}

// Several unconditional ends in the block that enters s2, with the jalr candidate
void FuncCoverage::ObserveEnds(const BpuModel& model, uint8_t mode) {
  const PredPipe::Stage& stage = model.pipe().s2();
  if (!stage.valid) return;
  const uint8_t start = PcSlot(stage.pc);
  int ends = 0;
  int first_end = -1;
  int later_jalr = -1;
  bool cond_before = false;
  for (const BtbHit& hit : stage.btb.hits) {
    if (!hit.valid || hit.type == kBrNone || hit.type == 7) continue;
    if (!IsUnconditional(hit.type)) {
      if (first_end < 0) cond_before = true;
      continue;
    }
    if (first_end < 0) {
      first_end = hit.slot;
      if (!IsIndirectJump(hit.type)) first_end += 16;
    } else if (IsIndirectJump(hit.type) && later_jalr < 0) {
      later_jalr = hit.slot;
    }
    ++ends;
  }
  auto live = [&](int slot) {
    const uint16_t hash = DepHash(WindowPc(PcWindow(stage.pc), static_cast<unsigned>(slot)));
    const PbtEntry& entry = model.correspondence().pbt(PbtIndex(hash, stage.tid & 1, mode));
    return entry.valid && entry.tag == PbtTag(hash) && entry.ctx == stage.ctx &&
           (entry.simple.valid || entry.lookahead.valid);
  };
  const bool jalr_first = first_end >= 0 && first_end < 16;
  if (jalr_first && ends >= 2) {
    Bin(ends >= 3 ? "btb.ends.jalr_first.three" : "btb.ends.jalr_first.two");
    if (live(first_end)) Bin("btb.ends.jalr_first.pbt_live");
  }
  if (jalr_first && cond_before) Bin("btb.ends.jalr_after_cond");
  if (!jalr_first && later_jalr >= 0) Bin("btb.ends.jalr_later");

  // A candidate jalr with another jalr hit whose PBT entry holds a result, so that a candidate
  // taken from the wrong hit would use that result
  if (jalr_first && later_jalr >= 0 && live(later_jalr)) Bin("btb.ends.other_jalr_live.later");
  bool jalr_ends = false;
  for (int a = 0; a < kBtbWays; ++a) {
    const BtbWayMeta& way = stage.btb.ways[a];
    if (!way.hit) continue;
    jalr_ends = jalr_ends || (IsIndirectJump(way.type) && way.slot < start && ends > 0);
    if (jalr_first && IsIndirectJump(way.type) && way.slot < start && live(way.slot)) {
      Bin("btb.ends.other_jalr_live.below_start");
    }
    for (int b = a + 1; b < kBtbWays; ++b) {
      const BtbWayMeta& other = stage.btb.ways[b];
      if (other.hit && other.slot == way.slot && way.slot >= start &&
          (IsIndirectJump(way.type) || IsIndirectJump(other.type))) {
        Bin("btb.ends.jalr_tie");
      }
    }
  }
  if (jalr_ends) Bin("btb.ends.jalr_below_start");
}

// Lowest-index allocations at the last index of a range, launches past a busy entry
void FuncCoverage::ObserveAllocation(const BpuModel& model, uint8_t mode) {
  const bool part = mode == kModePart;
  const int l0_half = kL0Entries / 2;
  for (int i = 0; i < kL0Entries; ++i) {
    if (path_.l0_valid[i] || !model.l0_entry(i).valid) continue;
    const int low = part ? (i / l0_half) * l0_half : 0;
    const int high = part ? low + l0_half - 1 : kL0Entries - 1;
    bool others = true;
    for (int j = low; j < i; ++j) others = others && path_.l0_valid[j];
    if (!others) continue;
    if (i == high) Bin(part ? (low == 0 ? "prio.l0.last.part_t0" : "prio.l0.last.part_t1") : "prio.l0.last");
    if (part && i == l0_half) Bin("prio.l0.first.part_t1");
  }

  int launched = 0;
  int lowest = -1;
  int highest = -1;
  for (int i = 0; i < kChains; ++i) {
    if (path_.chains[i].Valid() || !model.pce().chain(i).Valid()) continue;
    ++launched;
    if (lowest < 0) lowest = i;
    highest = i;
    if (i == kChains - 1) Bin("prio.chain.last");
  }
  if (launched >= 3) Bin("prio.chain.three");
  for (int i = lowest + 1; launched >= 2 && i < highest; ++i) {
    if (path_.chains[i].Valid()) {
      Bin("prio.chain.gap");
      break;
    }
  }

  const int pot_half = kPotEntries / 2;
  for (int i = 0; i < kPotEntries; ++i) {
    if (path_.pot[i].valid || !model.correspondence().pot(i).valid) continue;
    const int low = part ? (i / pot_half) * pot_half : 0;
    const int high = part ? low + pot_half - 1 : kPotEntries - 1;
    bool others = true;
    for (int j = low; j < i; ++j) others = others && path_.pot[j].valid;
    if (others && i == high) Bin(part ? (low == 0 ? "prio.pot.last.part_t0" : "prio.pot.last.part_t1") : "prio.pot.last");
  }
}

// Stall hint edges at the start and end of a held stretch, and in both cycles of a two-cycle slot
void FuncCoverage::ObserveHold(const BpuModel& model, uint8_t mode) {
  (void)mode;
  const SmtArb& arb = model.arbiter();
  for (int t = 0; t < kThreads; ++t) {
    const std::string hold = "arb.hold.t" + std::to_string(t);
    const bool held = arb.held(t);
    if (held) Bin(hold);
    const char* when = held && !path_.held[t] ? "start" : (!held && path_.held[t] ? "end" : nullptr);
    const std::string two = "arb.two_cycle.t" + std::to_string(t);
    const char* cycle = !path_.second[t] && arb.second_due(t) ? "first" : (path_.second[t] && !arb.second_due(t) ? "second" : nullptr);
    for (int s = 0; s < kThreads; ++s) {
      if (path_.stall[s] == path_.stall_before[s]) continue;
      const char* edge = path_.stall[s] ? "stall_rise" : "stall_fall";
      if (when != nullptr) Bin(hold + "." + when + "." + edge);
      if (cycle != nullptr) Bin(two + "." + cycle + "." + edge + (s == t ? ".own" : ".other"));
    }
  }
}

void FuncCoverage::KeepPathState(const PortsIn& in, const BpuModel& model) {
  path_.valid = true;
  for (int t = 0; t < kThreads; ++t) {
    path_.head[t] = model.head(t);
    path_.tail[t] = model.tail(t);
    path_.ctx[t] = model.pipe().thread(t).ctx;
  }
  path_.p0 = in.snoop;
  path_.p1 = model.dependence().p1();
  path_.p2 = model.pce().p2();
  for (int i = 0; i < kChains; ++i) path_.chains[i] = model.pce().chain(i);
  for (int i = 0; i < kPbtEntries; ++i) path_.pbt[i] = model.correspondence().pbt(i);
  for (int i = 0; i < kPotEntries; ++i) path_.pot[i] = model.correspondence().pot(i);
  path_.pending = model.dependence().pending();
  path_.train = model.ftq().train_out();
  for (int lane = 0; lane < kRetireLanes; ++lane) path_.use_alt[lane] = model.use_alt(path_.train[lane].meta.ctx);
  for (int i = 0; i < kL0Entries; ++i) path_.l0_valid[i] = model.l0_entry(i).valid;
  const SmtArb& arb = model.arbiter();
  for (int t = 0; t < kThreads; ++t) {
    path_.stall_before[t] = path_.stall[t];
    path_.stall[t] = arb.stall_hint(t);
    path_.held[t] = arb.held(t);
    path_.second[t] = arb.second_due(t);
  }
}

void FuncCoverage::CountFloor(int tid, uint64_t windows_at_15) { Bin("credit.floor15.t" + std::to_string(tid), windows_at_15); }

void FuncCoverage::Print() const {
  for (const auto& [name, count] : bins_) std::printf("fcov: %s %" PRIu64 "\n", name.c_str(), count);
}

}  // namespace chj
