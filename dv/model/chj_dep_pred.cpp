// Chojnice-BPU model dependence predictor
#include "chj_units.h"

namespace chj {

bool RedirectDrops(const Redirect& redirect, uint16_t fsn, uint8_t slot, uint16_t head,
                   uint16_t tail, bool context_change_drops_all) {
  if (!redirect.valid) return false;
  if (context_change_drops_all && (redirect.kind == kRedirStart || redirect.ctx_change)) {
    return true;
  }
  if (!FsnInFlight(fsn, head, tail)) return false;
  if (redirect.kind == kRedirStart) return true;
  const uint16_t age = FsnOffset(fsn, head);
  const uint16_t redirect_age = FsnOffset(redirect.fsn, head);
  if (age != redirect_age) return age > redirect_age;
  if (redirect.kind == kRedirReplay) return (slot & 0xF) >= redirect.slot;
  return (slot & 0xF) > redirect.slot;
}

void DependencePredictor::Reset() {
  windows_.fill(Window{});
  windows_next_ = windows_;
  for (DepRow& row : table_) row.fill(DepLink{});
  table_write_ = false;
  table_write_alloc_ = -1;
  flop_clear_ = {};
  queues_.fill(LearnQueue{});
  queues_next_ = queues_;
  last_learn_ = 1;
  last_learn_next_ = 1;
  p1_.fill(SnoopRec{});
  p1_next_ = p1_;
  pending_ = PendingRequests{};
  pending_next_ = pending_;
  launch_.fill(SnoopRec{});
  clear_ = false;
}

bool DependencePredictor::Idle() const {
  for (const SnoopRec& snoop : p1_) {
    if (snoop.valid) return false;
  }
  return true;
}

int DependencePredictor::FindProducer(const Window& window, const Context& ctx, uint64_t value) {
  for (int age = 1; age <= kProducerWindow; ++age) {
    const int slot = (window.next - age + kProducerWindow) % kProducerWindow;
    const WindowEntry& entry = window.entry[slot];
    if (entry.valid && entry.ctx == ctx && entry.value == value) return slot;
  }
  return -1;
}

void DependencePredictor::Insert(Window& window, const SnoopRec& snoop, const DepRow& row) {
  WindowEntry& entry = window.entry[window.next];
  entry.valid = true;
  entry.ctx = snoop.ctx;
  entry.hash = snoop.hash;
  entry.value = snoop.value;

  // Keep the saturated links of the load's own launch read. Storing them at the insert gives
  // every later lookup what the P2 write and its bypass give, and the one lookup before the data
  // (lane 1 of the same cycle) is filtered in P2, when the data arrive.
  for (int w = 0; w < kDepWays; ++w) {
    const DepLink& link = row[w];
    SaturatedLink& saturated = entry.saturated[w];
    saturated = SaturatedLink{};
    if (!link.valid || link.ctx != snoop.ctx || link.ptag != DepTag(snoop.hash) || link.conf != kConfMax) continue;
    saturated.valid = true;
    saturated.kind = link.kind;
    saturated.chash = link.chash;
    saturated.offset = link.offset;
  }
  window.next = (window.next + 1) % kProducerWindow;
}

bool DependencePredictor::Filtered(const WindowEntry& producer, const LearnReq& request) {
  for (const SaturatedLink& link : producer.saturated) {
    if (link.valid && link.kind == request.kind && link.chash == request.chash &&
        link.offset == (request.offset & 0xFFF)) {
      return true;
    }
  }
  return false;
}

bool DependencePredictor::LearnUrgent(const CycleWires& wires) const {
  const auto urgent = [&](int t) { return queues_[t].count >= kLearnUrgent && !wires.hold[t]; };
  if (wires.mode == kModePart) return urgent(wires.cycle_tid & 1);
  return urgent(0) || urgent(1);
}

void DependencePredictor::Learn(CycleWires& wires, uint8_t tid, const LearnReq& request) {
  const int set = DepSet(request.phash, tid, wires.mode);
  DepRow row = table_[set];
  const uint8_t ptag = DepTag(request.phash);

  // Strengthen a matching link
  for (DepLink& link : row) {
    if (link.valid && link.kind == request.kind && link.ctx == request.ctx && link.ptag == ptag &&
        link.chash == request.chash && link.offset == request.offset) {
      if (link.conf < kConfMax) ++link.conf;
      table_write_ = true;
      table_write_set_ = set;
      table_write_row_ = row;
      return;
    }
  }

  // Allocate an invalid way, else a way with conf 0, else age the set
  int victim = -1;
  for (int w = 0; w < kDepWays && victim < 0; ++w) {
    if (!row[w].valid) victim = w;
  }
  for (int w = 0; w < kDepWays && victim < 0; ++w) {
    if (row[w].conf == 0) victim = w;
  }
  if (victim >= 0) {
    table_write_alloc_ = victim;
    DepLink& link = row[victim];
    link.valid = true;
    link.kind = request.kind;
    link.ctx = request.ctx;
    link.ptag = ptag;
    link.chash = request.chash;
    link.offset = request.offset & 0xFFF;
    link.conf = 1;
  } else {
    for (DepLink& link : row) {
      if (link.conf > 0) --link.conf;
    }
  }
  table_write_ = true;
  table_write_set_ = set;
  table_write_row_ = row;
}

void DependencePredictor::Evaluate(const PortsIn& in, CycleWires& wires, const Ftq& ftq,
                                   bool port_taken) {
  windows_next_ = windows_;
  queues_next_ = queues_;
  last_learn_next_ = last_learn_;
  p1_next_.fill(SnoopRec{});
  launch_.fill(SnoopRec{});
  table_write_ = false;
  table_write_alloc_ = -1;
  clear_ = wires.walk_clear;
  flop_clear_ = wires.flop_clear;
  hold_ = wires.hold;
  const bool part = wires.mode == kModePart;

  // P0: check each snoop against the queue and the redirects of this cycle
  for (int lane = 0; lane < kSnoopLanes; ++lane) {
    const SnoopIn& snoop = in.snoop[lane];
    if (!snoop.valid) continue;
    const uint8_t tid = snoop.tid & 1;
    if (wires.mode == kModeSingle && tid == 1) {
      wires.Count(1, kCntInputsDropped);
      continue;
    }
    if (wires.hold[tid]) continue;
    const Ftq::ThreadState& thread = ftq.thread(tid);
    if (!FsnInFlight(snoop.fsn, thread.head, thread.tail)) {
      wires.Count(tid, kCntSnoopsDropped);
      continue;
    }
    if (ftq.stale(Ftq::Index(tid, snoop.fsn, wires.mode))) continue;
    if (RedirectDrops(wires.redirect[tid], snoop.fsn, PcSlot(snoop.pc), thread.head, thread.tail,
                      true)) {
      continue;
    }
    if ((snoop.size & 3) != 3) continue;
    SnoopRec& rec = p1_next_[lane];
    rec.valid = true;
    rec.tid = tid;
    rec.ctx = ftq.entry(Ftq::Index(tid, snoop.fsn, wires.mode)).meta.ctx;
    rec.fsn = snoop.fsn;
    rec.pc = snoop.pc & kPcMask;
    rec.hash = DepHash(rec.pc);
    rec.addr = snoop.addr;
    rec.imm = snoop.imm & 0xFFF;
    rec.base = snoop.addr - SignExtend12(snoop.imm);
    rec.value = snoop.value;
  }

  // Take last cycle's learning requests in push order: filter, drop at a full queue (a pop of
  // this cycle making no room) or push. A held thread takes nothing. A lane 1 request of lane
  // 0's load has the flags of that load's launch read, whose data arrive in this cycle.
  std::array<int, kThreads> pushed{};
  std::array<bool, kSnoopLanes + kRetireLanes> accepted{};
  for (int i = 0; i < pending_.count; ++i) {
    const PendingRequest& pending = pending_.entry[i];
    const uint8_t tid = pending.tid;
    if (wires.hold[tid]) continue;
    Event event;
    event.kind = EventKind::kLearnRequest;
    event.tid = tid;
    event.lane = static_cast<uint8_t>(i);
    event.forwarded = pending.forwarded;
    if (Filtered(pending.producer, pending.request)) {
      wires.Count(tid, kCntLearnFiltered);
      event.reason = DropReason::kFiltered;
    } else if (queues_[tid].count + pushed[tid] >= kLearnQueueDepth) {
      wires.Count(tid, kCntLearnDropped);
      event.reason = DropReason::kQueueFull;
    } else {
      ++pushed[tid];
      accepted[i] = true;
    }
    wires.Log(event);
  }

  // Gather this cycle's learning requests in push order, each with its producer's window entry
  pending_next_ = PendingRequests{};

  // P1: launch read, window lookup and insert
  std::array<int, kThreads> inserted{-1, -1};
  for (int lane = 0; lane < kSnoopLanes; ++lane) {
    const SnoopRec& snoop = p1_[lane];
    if (!snoop.valid || wires.hold[snoop.tid]) continue;
    const Ftq::ThreadState& thread = ftq.thread(snoop.tid);
    if (RedirectDrops(wires.redirect[snoop.tid], snoop.fsn, PcSlot(snoop.pc), thread.head,
                      thread.tail, true)) {
      continue;
    }
    SnoopRec& rec = launch_[lane];
    rec = snoop;
    const uint8_t ptag = DepTag(snoop.hash);
    const DepRow& row = table_[DepSet(snoop.hash, snoop.tid, wires.mode)];
    for (int w = 0; w < kDepWays; ++w) {
      const DepLink& link = row[w];
      if (link.valid && link.ptag == ptag && link.ctx == snoop.ctx) rec.links[w] = link;
    }

    Window& window = windows_next_[snoop.tid];
    if ((snoop.addr & 7) == 0) {
      const int producer = FindProducer(window, snoop.ctx, snoop.base);
      if (producer >= 0) {
        PendingRequest& push = pending_next_.entry[pending_next_.count++];
        push.tid = snoop.tid;
        push.producer = window.entry[producer];
        push.request.kind = kDepL2L;
        push.request.ctx = snoop.ctx;
        push.request.phash = window.entry[producer].hash;
        push.request.chash = snoop.hash;
        push.request.offset = snoop.imm;
        push.forwarded = producer == inserted[snoop.tid];
      }
    }
    inserted[snoop.tid] = window.next;
    Insert(window, snoop, row);
  }

  // Training stage: load-to-jalr lookups on the window at the start of the cycle
  if (wires.pce != nullptr) {
    for (int lane = 0; lane < kRetireLanes; ++lane) {
      const TrainRecord& record = ftq.train_out()[lane];
      if (!record.valid || !wires.pce->trains[lane] || !IsIndirectJump(record.rec.type)) continue;
      const uint8_t tid = record.rec.tid & 1;
      if (wires.hold[tid]) continue;
      const Context& ctx = record.meta.ctx;
      const int producer = FindProducer(windows_[tid], ctx, PcToVa(record.rec.target));
      if (producer < 0) continue;
      const uint64_t jalr_pc = WindowPc(PcWindow(record.meta.start_pc), record.rec.slot);
      PendingRequest& push = pending_next_.entry[pending_next_.count++];
      push.tid = tid;
      push.producer = windows_[tid].entry[producer];
      push.request.kind = kDepL2J;
      push.request.ctx = ctx;
      push.request.phash = windows_[tid].entry[producer].hash;
      push.request.chash = DepHash(jalr_pc);
      push.request.offset = 0;
    }
  }

  // Learn on the shared port when it is urgent or no chain reads
  const bool urgent = LearnUrgent(wires);
  const bool port_free = urgent || !port_taken;
  int learner = -1;
  if (part) {
    const int owner = wires.cycle_tid & 1;
    if (port_free && queues_[owner].count > 0 && !wires.hold[owner]) learner = owner;
  } else if (port_free) {
    const bool ready0 = queues_[0].count > 0 && !wires.hold[0];
    const bool ready1 = queues_[1].count > 0 && !wires.hold[1];
    if (ready0 && ready1) {
      learner = last_learn_ == 0 ? 1 : 0;
    } else if (ready0) {
      learner = 0;
    } else if (ready1) {
      learner = 1;
    }
  }
  if (learner >= 0) {
    Learn(wires, static_cast<uint8_t>(learner), queues_[learner].entry[0]);
    LearnQueue& queue = queues_next_[learner];
    for (int i = 1; i < queue.count; ++i) queue.entry[i - 1] = queue.entry[i];
    --queue.count;
    last_learn_next_ = static_cast<uint8_t>(learner);
  }
  for (int i = 0; i < pending_.count; ++i) {
    if (!accepted[i]) continue;
    LearnQueue& queue = queues_next_[pending_.entry[i].tid];
    queue.entry[queue.count++] = pending_.entry[i].request;
  }
}

void DependencePredictor::Commit() {
  // Find the links that a selective walk removes, on the table at the start of the cycle
  std::array<std::array<bool, kDepWays>, kDepSets> removed{};
  for (const FlopClear& clear : flop_clear_) {
    if (!clear.valid) continue;
    for (int set = 0; set < kDepSets; ++set) {
      for (int w = 0; w < kDepWays; ++w) {
        const DepLink& link = table_[set][w];
        if (SelMatch(clear.sel, link.valid, link.ctx)) removed[set][w] = true;
      }
    }
  }

  windows_ = windows_next_;
  queues_ = queues_next_;
  last_learn_ = last_learn_next_;
  p1_ = p1_next_;
  pending_ = pending_next_;
  if (table_write_) table_[table_write_set_] = table_write_row_;

  // Keep a removed link out unless this cycle's learning allocated its way anew
  for (int set = 0; set < kDepSets; ++set) {
    for (int w = 0; w < kDepWays; ++w) {
      const bool allocated = table_write_ && table_write_set_ == set && table_write_alloc_ == w;
      if (removed[set][w] && !allocated) table_[set][w].valid = false;
    }
  }
  for (int t = 0; t < kThreads; ++t) {
    const FlopClear& clear = flop_clear_[t];
    if (!clear.valid) continue;
    for (WindowEntry& entry : windows_[t].entry) {
      if (SelMatch(clear.sel, entry.valid, entry.ctx)) entry.valid = false;
    }
    queues_[t] = LearnQueue{};
  }

  // Empty a held thread's learning queue in every cycle of its walk
  for (int t = 0; t < kThreads; ++t) {
    if (hold_[t]) queues_[t] = LearnQueue{};
  }
  hold_ = {};
  flop_clear_ = {};
  table_write_ = false;
  if (clear_) {
    windows_.fill(Window{});
    for (DepRow& row : table_) row.fill(DepLink{});
    queues_.fill(LearnQueue{});
    pending_ = PendingRequests{};
  }
  clear_ = false;
}

}  // namespace chj
