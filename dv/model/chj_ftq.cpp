// Chojnice-BPU model fetch target queue
#include <array>

#include "chj_units.h"

namespace chj {

namespace {

// Treat the unused execute kind as a mispredict
uint8_t ExecuteKind(uint8_t kind) {
  if (kind == kRedirStart || kind == kRedirReplay) return kind;
  return kRedirMispredict;
}

}  // namespace

void Ftq::Reset() {
  entries_.fill(Entry{});
  stale_.fill(false);
  stale_set_.fill(false);
  mark_set_.fill(false);
  threads_.fill(ThreadState{});
  threads_next_ = threads_;
  stages_.fill(FetchOut{});
  stages_next_.fill(FetchOut{});
  train_out_.fill(TrainRecord{});
  train_out_next_.fill(TrainRecord{});
  repair_.fill(Repair{});
  repair_next_.fill(Repair{});
  write_pending_ = false;
  truncations_.fill(Truncation{});
}

int Ftq::Index(int tid, uint16_t fsn, uint8_t mode) {
  if (mode == kModeSingle) return fsn % kFtqDepth;
  return (tid & 1) * kFtqShareSmt + fsn % kFtqShareSmt;
}

bool Ftq::Empty() const {
  for (const ThreadState& thread : threads_) {
    if (thread.head != thread.tail) return false;
  }
  return true;
}

void Ftq::EvaluateRetire(const PortsIn& in, CycleWires& wires) {
  threads_next_ = threads_;
  train_out_next_.fill(TrainRecord{});

  for (int lane = 0; lane < kRetireLanes; ++lane) {
    RetireIn rec = in.retire[lane];
    if (!rec.valid) continue;
    rec.tid &= 1;
    rec.slot &= 0xF;
    rec.type &= 0x7;
    rec.target &= kPcMask;
    const uint8_t tid = rec.tid;

    Event event;
    event.tid = tid;
    event.fsn = rec.fsn;
    event.slot = rec.slot;
    event.lane = static_cast<uint8_t>(lane);
    event.block_end = rec.block_end;
    event.kind = EventKind::kRetireDropped;

    // Drop thread 1 in single mode
    if (wires.mode == kModeSingle && tid == 1) {
      wires.Count(1, kCntInputsDropped);
      event.reason = DropReason::kSingleMode;
      wires.Log(event);
      continue;
    }

    // Check range, then order against the head after lane 0
    ThreadState& thread = threads_next_[tid];
    if (!FsnInFlight(rec.fsn, thread.head, threads_[tid].tail)) {
      wires.Flag(kErrRetireRange);
      wires.Count(tid, kCntErrors);
      event.reason = DropReason::kRange;
      wires.Log(event);
      continue;
    }
    if (rec.fsn != thread.head || (thread.retired_any && rec.slot <= thread.last_retired_slot)) {
      wires.Flag(kErrRetireOrder);
      wires.Count(tid, kCntErrors);
      event.reason = DropReason::kOrder;
      wires.Log(event);
      continue;
    }

    // Read the block metadata for training in the next cycle
    const Entry& entry = entries_[Index(tid, rec.fsn, wires.mode)];
    TrainRecord& record = train_out_next_[lane];
    record.valid = true;
    record.rec = rec;
    record.meta = entry.meta;
    record.start_slot = entry.start_slot;
    record.redirected = entry.redirected;
    record.redirect_slot = entry.redirect_slot;
    record.ras_push = rec.block_end && IsCall(entry.end_type);
    event.kind = EventKind::kRetireAccepted;
    wires.Log(event);

    if (rec.block_end) {
      if (thread.replay_valid && thread.replay_fsn == rec.fsn) thread.replay_valid = false;
      thread.head = static_cast<uint16_t>(thread.head + 1);
      thread.retired_any = false;
    } else {
      thread.retired_any = true;
      thread.last_retired_slot = rec.slot;
    }
  }

  for (int t = 0; t < kThreads; ++t) wires.head_after_retire[t] = threads_next_[t].head;
}

void Ftq::EvaluateRedirects(const PortsIn& in, CycleWires& wires, IsoCtrl& iso,
                            const PredPipe& pipe) {
  repair_next_.fill(Repair{});
  for (int t = 0; t < kThreads; ++t) {
    const uint16_t head = wires.head_after_retire[t];
    std::array<Redirect, 2> candidates{};
    std::array<const RedirectIn*, 2> inputs{&in.pd_redirect, &in.ex_redirect};

    // Check each source alone: mode filter, then the range of mispredicts and replays
    for (int source = kSourcePredecode; source <= kSourceExecute; ++source) {
      const RedirectIn& input = *inputs[source];
      if (!input.valid || (input.tid & 1) != t) continue;
      Redirect& redirect = candidates[source];
      redirect.tid = static_cast<uint8_t>(t);
      redirect.kind = source == kSourceExecute ? ExecuteKind(input.kind) : uint8_t{kRedirMispredict};
      redirect.source = static_cast<uint8_t>(source);
      redirect.fsn = input.fsn;
      redirect.slot = input.slot & 0xF;
      redirect.type = input.type & 0x7;
      redirect.rvc = input.rvc;
      redirect.taken = input.taken;
      redirect.new_pc = input.pc & kPcMask;

      Event event;
      event.kind = EventKind::kRedirectDropped;
      event.tid = static_cast<uint8_t>(t);
      event.source = redirect.source;
      event.redirect_kind = redirect.kind;
      event.fsn = redirect.fsn;
      event.slot = redirect.slot;
      event.pc = redirect.new_pc;
      if (wires.mode == kModeSingle && t == 1) {
        wires.Count(1, kCntInputsDropped);
        event.reason = DropReason::kSingleMode;
        wires.Log(event);
        continue;
      }
      if (redirect.kind != kRedirStart) {
        const Entry& entry = entries_[Index(t, redirect.fsn, wires.mode)];
        const bool in_flight = FsnInFlight(redirect.fsn, head, threads_[t].tail);
        if (!in_flight || redirect.slot < entry.start_slot || redirect.slot > entry.end_slot) {
          wires.Flag(kErrRedirectRange);
          wires.Count(static_cast<uint8_t>(t), kCntErrors);
          event.reason = DropReason::kRange;
          wires.Log(event);
          continue;
        }
      }
      redirect.valid = true;
    }

    // Pick one: a start, else the older (fsn, slot), ties to execute
    const Redirect& predecode = candidates[kSourcePredecode];
    const Redirect& execute = candidates[kSourceExecute];
    if (!predecode.valid && !execute.valid) continue;
    bool use_execute = execute.valid;
    if (predecode.valid && execute.valid && execute.kind != kRedirStart) {
      const uint16_t pd_age = FsnOffset(predecode.fsn, head);
      const uint16_t ex_age = FsnOffset(execute.fsn, head);
      use_execute = !(pd_age < ex_age || (pd_age == ex_age && predecode.slot < execute.slot));
    }
    if (predecode.valid && execute.valid) {
      const Redirect& loser = use_execute ? predecode : execute;
      Event event;
      event.kind = EventKind::kRedirectDropped;
      event.tid = static_cast<uint8_t>(t);
      event.source = loser.source;
      event.redirect_kind = loser.kind;
      event.fsn = loser.fsn;
      event.slot = loser.slot;
      event.pc = loser.new_pc;
      event.reason = DropReason::kOtherSourceWon;
      wires.Log(event);
    }
    Redirect redirect = use_execute ? execute : predecode;

    // Resolve the context. A replay keeps it and leaves the ASID map alone, and an ASID that
    // misses the map changes the context even when its new context ID equals the current one.
    const Context current = pipe.thread(t).ctx;
    if (redirect.source == kSourceExecute && redirect.kind != kRedirReplay) {
      const bool mapped = iso.MappedCid(t, in.ex_redirect.asid) >= 0;
      redirect.ctx.tid = static_cast<uint8_t>(t);
      redirect.ctx.priv = in.ex_redirect.priv & 3;
      redirect.ctx.cid = iso.LookupCid(t, in.ex_redirect.asid);
      iso.AcceptAsid(wires, t, in.ex_redirect.asid);
      redirect.ctx_change = redirect.ctx != current || redirect.kind == kRedirStart || !mapped;
    } else {
      redirect.ctx = current;
    }

    wires.redirect[t] = redirect;

    // Read the checkpoint for the repair in the next cycle
    Repair& repair = repair_next_[t];
    if (redirect.kind == kRedirMispredict) {
      const Entry& entry = entries_[Index(t, redirect.fsn, wires.mode)];
      repair.valid = true;
      // A clear presented in this cycle marks the blocks in flight for this cycle's redirect too
      const bool marking = repair_[t].valid && repair_[t].clear;
      repair.clear = redirect.ctx_change || entry.clear_mark || marking;
      repair.restore = true;
      repair.apply = true;
      repair.ckpt = entry.ckpt;
      repair.slot = redirect.slot;
      repair.type = redirect.type;
      repair.rvc = redirect.rvc;
      repair.taken = redirect.taken;
      repair.new_pc = redirect.new_pc;
    } else if (redirect.kind == kRedirStart) {
      repair.valid = true;
      repair.clear = true;
      repair.restore = head != threads_[t].tail;
      if (repair.restore) repair.ckpt = entries_[Index(t, head, wires.mode)].ckpt;
    }

    if (redirect.source == kSourcePredecode) {
      wires.Count(static_cast<uint8_t>(t), kCntRedirPredecode);
    } else if (redirect.kind == kRedirMispredict) {
      wires.Count(static_cast<uint8_t>(t), kCntRedirExecute);
    } else if (redirect.kind == kRedirReplay) {
      wires.Count(static_cast<uint8_t>(t), kCntRedirReplay);
    } else {
      wires.Count(static_cast<uint8_t>(t), kCntRedirStart);
    }
    Event event;
    event.kind = EventKind::kRedirectAccepted;
    event.tid = static_cast<uint8_t>(t);
    event.source = redirect.source;
    event.redirect_kind = redirect.kind;
    event.fsn = redirect.fsn;
    event.slot = redirect.slot;
    event.pc = redirect.new_pc;
    wires.Log(event);
  }
}

void Ftq::EvaluateIssue(const PortsIn& in, CycleWires& wires, SmtArb& arb) {
  const bool part = wires.mode == kModePart;
  const int port_stage = part ? wires.cycle_tid & 1 : 0;
  const FetchOut& port = stages_[port_stage];
  const bool handshake = port.valid && in.fetch_ready;
  if (handshake) {
    Event event;
    event.kind = EventKind::kFetchAccepted;
    event.tid = port.tid;
    event.fsn = port.fsn;
    event.pc = port.pc;
    wires.Log(event);
  }

  // Choose a thread for the cache slot, never one whose issue block is skipped
  const std::array<ThreadState, kThreads> after_retire = threads_next_;
  std::array<bool, kThreads> ready{};
  std::array<bool, kThreads> skipping{};
  for (int t = 0; t < kThreads; ++t) {
    const ThreadState& thread = threads_[t];
    const bool considered = wires.mode != kModeSingle || t == 0;
    skipping[t] = thread.replay_valid && thread.replay_skip && thread.replay_fsn == thread.issue &&
                  thread.issue != thread.tail;
    ready[t] = considered && thread.issue != thread.tail && !arb.stall_hint(t) && !skipping[t];
  }
  // Choose for the free stage, in partitioned mode only the thread that does not own the cycle
  int chosen = -1;
  if (part) {
    const int other = 1 - port_stage;
    if (ready[other] && !stages_[other].valid) chosen = other;
  } else {
    const bool stage_free = !stages_[0].valid || in.fetch_ready;
    if (stage_free) chosen = arb.ChooseCache(ready);
  }
  bool consumes_replay = false;
  FetchOut payload;
  if (chosen >= 0) {
    const ThreadState& thread = threads_[chosen];
    const Entry& entry = entries_[Index(chosen, thread.issue, wires.mode)];
    uint8_t start_slot = entry.start_slot;
    if (thread.replay_valid && thread.replay_fsn == thread.issue) {
      start_slot = thread.replay_slot;
      consumes_replay = true;
    }
    payload.valid = true;
    payload.tid = static_cast<uint8_t>(chosen);
    payload.fsn = thread.issue;
    payload.pc = WindowPc(PcWindow(entry.start_pc), start_slot);
    payload.len = ReqLength(start_slot, entry.end_slot, entry.end_rvc, entry.end_type);
    payload.taken = entry.taken;
    payload.end_slot = entry.end_slot;
    payload.end_type = entry.end_type;
    payload.next_pc = entry.next_pc;
    threads_next_[chosen].issue = static_cast<uint16_t>(thread.issue + 1);
  }

  // Write the s2 block
  write_pending_ = false;
  if (wires.ftq_write.valid) {
    const FtqWrite& write = wires.ftq_write;
    write_pending_ = true;
    write_index_ = Index(write.tid, write.fsn, wires.mode);
    write_entry_ = Entry{};
    write_entry_.start_pc = write.start_pc;
    write_entry_.pred = write.pred;
    write_entry_.meta = write.meta;
    write_entry_.start_slot = PcSlot(write.start_pc);
    write_entry_.end_slot = write.pred.end_slot;
    write_entry_.end_rvc = write.pred.end_rvc;
    write_entry_.end_type = write.pred.end_type;
    write_entry_.taken = write.pred.taken;
    write_entry_.next_pc = write.pred.next_pc;
    write_entry_.ckpt = write.ckpt;
    ThreadState& thread = threads_next_[write.tid];
    thread.tail = static_cast<uint16_t>(threads_[write.tid].tail + 1);
  }

  // Mark every entry of a walked thread's range stale, over the s2 write of the same cycle
  stale_set_.fill(false);
  for (int t = 0; t < kThreads; ++t) {
    if (!wires.queue_clear[t]) continue;
    const int base = wires.mode == kModeSingle ? 0 : t * kFtqShareSmt;
    const int size = wires.mode == kModeSingle ? kFtqDepth : kFtqShareSmt;
    for (int i = base; i < base + size; ++i) stale_set_[i] = true;
  }

  // Mark every block of a thread in flight in the cycle of its history clear
  mark_set_.fill(false);
  for (int t = 0; t < kThreads; ++t) {
    if (!repair_[t].valid || !repair_[t].clear) continue;
    for (uint16_t fsn = threads_[t].head; fsn != threads_[t].tail; ++fsn) {
      mark_set_[Index(t, fsn, wires.mode)] = true;
    }
  }

  // Keep issue at or after head when the core retires a block it was never sent
  for (int t = 0; t < kThreads; ++t) {
    ThreadState& thread = threads_next_[t];
    if (FsnOffset(thread.issue, thread.head) > FsnOffset(thread.tail, thread.head)) {
      thread.issue = thread.head;
    }
  }

  // Apply the accepted redirects to the pointers
  bool cancelled = false;
  std::array<bool, kThreads> withdrawn{};
  truncations_.fill(Truncation{});
  for (int t = 0; t < kThreads; ++t) {
    const Redirect& redirect = wires.redirect[t];
    if (!redirect.valid) continue;
    ThreadState& thread = threads_next_[t];
    const uint16_t head = wires.head_after_retire[t];
    const uint16_t fsn = redirect.fsn;
    const bool chosen_here = chosen == t;
    const int own_stage = part ? t : 0;
    const FetchOut& presented = stages_[own_stage];
    const bool presented_here = presented.valid && presented.tid == t;
    bool& withdraws = withdrawn[own_stage];

    if (redirect.kind == kRedirStart) {
      thread.tail = head;
      thread.issue = head;
      thread.replay_valid = false;
      thread.retired_any = false;
      cancelled = cancelled || chosen_here;
      withdraws = withdraws || presented_here;
    } else if (redirect.kind == kRedirMispredict) {
      const uint16_t next_fsn = static_cast<uint16_t>(fsn + 1);
      thread.tail = next_fsn;
      if (FsnOffset(thread.issue, head) > FsnOffset(next_fsn, head)) thread.issue = next_fsn;
      // Meet the pending replay as it stood before this cycle's choice
      const ThreadState& pending = after_retire[t];
      if (pending.replay_valid) {
        const bool after_f = FsnOffset(pending.replay_fsn, head) > FsnOffset(fsn, head);
        const bool past_k = pending.replay_fsn == fsn && pending.replay_slot > redirect.slot;
        if (after_f) {
          thread.replay_valid = false;
        } else if (past_k && threads_[t].issue == fsn) {
          // The core already holds f up to the replay slot, so f is not sent again
          thread.replay_valid = false;
          thread.issue = next_fsn;
          cancelled = cancelled || (chosen_here && payload.fsn == fsn);
        } else if (past_k) {
          thread.replay_skip = true;
        }
      }
      Truncation& truncation = truncations_[t];
      truncation.valid = true;
      truncation.index = Index(t, fsn, wires.mode);
      truncation.slot = redirect.slot;
      truncation.rvc = redirect.rvc;
      truncation.type = redirect.type;
      truncation.taken = redirect.taken;
      truncation.next_pc = redirect.new_pc;
      cancelled = cancelled || (chosen_here && FsnOffset(payload.fsn, head) > FsnOffset(fsn, head));
      withdraws = withdraws || (presented_here && FsnOffset(presented.fsn, head) > FsnOffset(fsn, head));
    } else {
      // A replay of a block that has not been sent yet leaves the issue pointer alone
      if (FsnOffset(thread.issue, head) > FsnOffset(fsn, head)) thread.issue = fsn;

      // Keep an older pending replay, because the core dropped everything after it
      const ThreadState& pending = after_retire[t];
      const uint16_t pending_age = FsnOffset(pending.replay_fsn, head);
      const uint16_t age = FsnOffset(fsn, head);
      const bool older = age < pending_age ||
                         (age == pending_age && redirect.slot < pending.replay_slot);
      if (!pending.replay_valid || older) {
        thread.replay_valid = true;
        thread.replay_skip = false;
        thread.replay_fsn = fsn;
        thread.replay_slot = redirect.slot;
      }
      cancelled = cancelled || (chosen_here && FsnOffset(payload.fsn, head) >= FsnOffset(fsn, head));
      withdraws = withdraws || (presented_here && FsnOffset(presented.fsn, head) >= FsnOffset(fsn, head));
    }
  }

  // End a pending replay whose block was chosen, and step issue over a skipped block
  if (chosen >= 0 && !cancelled && consumes_replay) {
    ThreadState& thread = threads_next_[chosen];
    if (thread.replay_valid && thread.replay_fsn == payload.fsn && !thread.replay_skip &&
        thread.replay_slot == threads_[chosen].replay_slot) {
      thread.replay_valid = false;
    }
  }
  for (int t = 0; t < kThreads; ++t) {
    ThreadState& thread = threads_next_[t];
    if (!skipping[t] || !thread.replay_valid || !thread.replay_skip) continue;
    if (thread.replay_fsn != threads_[t].issue || thread.issue != threads_[t].issue) continue;
    thread.issue = static_cast<uint16_t>(thread.issue + 1);
    thread.replay_valid = false;
  }

  // Load the output stages
  const int chosen_stage = part ? chosen : 0;
  for (int stage = 0; stage < kThreads; ++stage) {
    const FetchOut& current = stages_[stage];
    const bool transfer = handshake && stage == port_stage;
    Event event;
    if (chosen >= 0 && chosen_stage == stage && !cancelled) {
      stages_next_[stage] = payload;
      event.kind = EventKind::kFetchChosen;
      event.tid = payload.tid;
      event.fsn = payload.fsn;
      event.pc = payload.pc;
      wires.Log(event);
    } else if (transfer || withdrawn[stage]) {
      stages_next_[stage] = FetchOut{};
    } else {
      stages_next_[stage] = current;
    }
    if (withdrawn[stage] && !transfer) {
      event.kind = EventKind::kFetchWithdrawn;
      event.tid = current.tid;
      event.fsn = current.fsn;
      event.pc = current.pc;
      wires.Log(event);
    }
  }
}

void Ftq::Commit() {
  if (write_pending_) {
    entries_[write_index_] = write_entry_;
    stale_[write_index_] = false;
  }
  for (int i = 0; i < kFtqDepth; ++i) {
    if (stale_set_[i]) stale_[i] = true;
    if (mark_set_[i]) entries_[i].clear_mark = true;
  }
  stale_set_.fill(false);
  mark_set_.fill(false);
  for (const Truncation& truncation : truncations_) {
    if (!truncation.valid) continue;
    Entry& entry = entries_[truncation.index];
    entry.end_slot = truncation.slot;
    entry.end_rvc = truncation.rvc;
    entry.end_type = truncation.type;
    entry.taken = truncation.taken;
    entry.next_pc = truncation.next_pc;
    entry.redirected = true;
    entry.redirect_slot = truncation.slot;
  }
  write_pending_ = false;
  truncations_.fill(Truncation{});
  threads_ = threads_next_;
  stages_ = stages_next_;
  train_out_ = train_out_next_;
  repair_ = repair_next_;
}

}  // namespace chj
