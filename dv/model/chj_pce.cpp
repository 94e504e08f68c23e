// Chojnice-BPU model pre-computation engine
#include "chj_units.h"

namespace chj {

void PrecomputeEngine::Reset() {
  chains_.fill(Chain{});
  chains_next_ = chains_;
  queues_.fill(Queue{});
  queues_next_ = queues_;
  stride_.fill(StrideEntry{});
  stride_next_ = stride_;
  p2_.fill(SnoopRec{});
  p2_next_ = p2_;
  response_ = Response{};
  response_next_ = Response{};
  read_ = LinkRead{};
  read_next_ = LinkRead{};
  stride_clear_.fill(false);
  stride_alloc_.fill(false);
}

bool PrecomputeEngine::Idle() const {
  for (const Chain& chain : chains_) {
    if (chain.Valid()) return false;
  }
  for (const Queue& queue : queues_) {
    if (queue.count != 0) return false;
  }
  for (const SnoopRec& snoop : p2_) {
    if (snoop.valid) return false;
  }
  return true;
}

int PrecomputeEngine::PresentedThread(uint8_t mode, uint8_t cycle_tid) const {
  if (mode == kModePart) return queues_[cycle_tid & 1].count > 0 ? cycle_tid & 1 : -1;
  const bool ready0 = queues_[0].count > 0;
  const bool ready1 = queues_[1].count > 0;
  if (ready0 && ready1) {
    return queues_[1].entry[0].push_cycle < queues_[0].entry[0].push_cycle ? 1 : 0;
  }
  if (ready0) return 0;
  if (ready1) return 1;
  return -1;
}

PclReqOut PrecomputeEngine::Presented(uint8_t mode, uint8_t cycle_tid) const {
  PclReqOut out;
  const int tid = PresentedThread(mode, cycle_tid);
  if (tid < 0) return out;
  const Request& request = queues_[tid].entry[0];
  out.valid = true;
  out.tag = request.tag;
  out.tid = request.tid;
  out.priv = request.priv;
  out.asid = request.asid;
  out.addr = request.addr;
  return out;
}

int PrecomputeEngine::ReadRequest(uint8_t mode, uint8_t cycle_tid) const {
  for (int i = 0; i < kChains; ++i) {
    const Chain& chain = chains_[i];
    if (mode == kModePart && chain.tid != (cycle_tid & 1)) continue;
    if (chain.Valid() && !chain.aborted && chain.need_read) return i;
  }
  return -1;
}

DepLink PrecomputeEngine::ChooseLink(const DepRow& row, uint16_t hash, const Context& ctx,
                                     bool lookahead, uint16_t ohash) {
  const uint8_t ptag = DepTag(hash);
  const auto eligible = [&](const DepLink& link) {
    return link.valid && link.ctx == ctx && link.ptag == ptag && link.conf >= kConfident &&
           !(lookahead && link.chash == ohash);
  };
  for (const DepLink& link : row) {
    if (eligible(link) && link.kind == kDepL2J) return link;
  }
  for (const DepLink& link : row) {
    if (eligible(link) && link.kind == kDepL2L) return link;
  }
  return DepLink{};
}

void PrecomputeEngine::Evaluate(const PortsIn& in, CycleWires& wires,
                                const DependencePredictor& dep, const Ftq& ftq, const IsoCtrl& iso,
                                const PceCtrl& ctrl) {
  chains_next_ = chains_;
  stride_next_ = stride_;
  p2_next_ = dep.launch();
  response_next_ = Response{};
  PceWires& out = *wires.pce;
  out.complete = PceComplete{};
  out.chain_end = 0;
  std::array<bool, kChains> ended{};
  std::array<bool, kChains> freed{};
  const bool part = wires.mode == kModePart;
  const uint8_t owner = wires.cycle_tid & 1;
  stride_alloc_.fill(false);
  stride_clear_.fill(false);

  // Find the chains that a redirect or the wraparound scrub of this cycle aborts
  std::array<bool, kChains> abort{};
  for (int i = 0; i < kChains; ++i) {
    const Chain& chain = chains_[i];
    if (!chain.Valid() || chain.aborted) continue;
    const Ftq::ThreadState& thread = ftq.thread(chain.tid);
    const int quarter = ScrubQuarter(thread.tail);
    abort[i] = RedirectDrops(wires.redirect[chain.tid], chain.ofsn, PcSlot(chain.opc), thread.head,
                             thread.tail, true) ||
               (quarter >= 0 && ((chain.ofsn >> 14) & 3) == quarter) || wires.hold[chain.tid];
  }

  // Transfer the presented request
  std::array<bool, kThreads> popped{};
  int transferred = -1;
  const int presented = PresentedThread(wires.mode, owner);
  if (presented >= 0 && in.pcl_req_ready) {
    popped[presented] = true;
    transferred = queues_[presented].entry[0].tag;
    Chain& next = chains_next_[transferred];
    next.phase = Phase::kLoad;
    next.outstanding = true;
  }

  // Register an arriving response, checking its tag against this cycle's state
  if (in.pcl_rsp_valid) {
    Response& response = response_next_;
    response.valid = true;
    response.tag = in.pcl_rsp_tag & 0xF;
    response.status = in.pcl_rsp_status & 1;
    response.data = in.pcl_rsp_data;
    response.outstanding = response.tag < kChains && chains_[response.tag].Valid() &&
                           chains_[response.tag].outstanding;
    if (response.outstanding) chains_next_[response.tag].outstanding = false;
  }

  // Handle the response of the previous cycle
  int response_completes = -1;
  int response_steps = -1;
  bool response_handled = false;
  if (response_.valid && !response_.outstanding) {
    wires.Flag(kErrPclTag);
    wires.Count(part ? (response_.tag >> 2) & 1 : 0, kCntPclRspDropped);
  } else if (response_.valid) {
    const int index = response_.tag;
    const Chain& chain = chains_[index];
    Chain& next = chains_next_[index];
    response_handled = true;
    if (chain.aborted) {
      freed[index] = true;
    } else if (response_.status != 0) {
      if (!abort[index]) wires.Count(chain.tid, kCntChainNoTrans);
      freed[index] = true;
      ended[index] = true;
    } else if (!chain.next_known) {
      next.phase = Phase::kHoldValue;
      next.value = response_.data;
    } else if (!chain.next.valid || (chain.next.kind == kDepL2L && chain.loads >= kChainLoads)) {
      freed[index] = true;
      ended[index] = true;
    } else if (chain.next.kind == kDepL2J && part && chain.tid != owner) {
      // Wait for an own cycle of the chain's thread to complete
      next.phase = Phase::kWaitComplete;
      next.value = response_.data;
      next.jalr_hash = chain.next.chash;
    } else if (chain.next.kind == kDepL2J) {
      response_completes = index;
    } else {
      response_steps = index;
      next.value = response_.data;
    }
  }

  // Decide on the link read granted in the previous cycle, unless its chain was freed or aborted
  // since the grant
  if (read_.valid) {
    const int index = read_.chain;
    const Chain& chain = chains_[index];
    if (chain.Valid() && !chain.aborted && !abort[index] && !freed[index]) {
      const DepLink choice =
          ChooseLink(read_.row, chain.read_hash, chain.ctx, chain.lookahead, chain.ohash);
      Chain& next = chains_next_[index];
      next.next_known = true;
      next.next = choice;
      if (choice.valid && !chain.lookahead && choice.chash == chain.ohash) next.lookahead = true;

      // Decide for a chain that already holds its value
      if (next.phase == Phase::kHoldValue) {
        if (!choice.valid || (choice.kind == kDepL2L && next.loads >= kChainLoads)) {
          freed[index] = true;
          ended[index] = true;
        } else if (choice.kind == kDepL2J) {
          next.phase = Phase::kWaitComplete;
          next.jalr_hash = choice.chash;
        } else {
          next.phase = Phase::kWantLoad;
          next.load_addr = next.value + SignExtend12(choice.offset);
          next.load_steps = true;
        }
      }
    }
  }

  // Give the shared read port to the lowest chain that needs it, unless learning is urgent. The
  // set is read as it is at the start of the cycle and used in the next one.
  read_next_ = LinkRead{};
  const int reader = dep.LearnUrgent(wires) ? -1 : ReadRequest(wires.mode, owner);
  if (reader >= 0) {
    const Chain& chain = chains_[reader];
    chains_next_[reader].need_read = false;
    read_next_.valid = true;
    read_next_.chain = reader;
    read_next_.row = dep.ReadSet(DepSet(chain.read_hash, chain.tid, wires.mode));
  }

  // Grant the address generators: the response first, then the chains in index order
  std::array<std::array<Request, kPclQueueDepth>, kThreads> pushes{};
  std::array<int, kThreads> push_count{};
  int generators = 0;
  const auto grant = [&](int index, uint64_t addr) {
    const Chain& chain = chains_[index];
    const uint8_t tid = chain.tid;
    if (generators >= kAddrGens || queues_[tid].count + push_count[tid] >= kPclQueueDepth) {
      return false;
    }
    if (part && tid != owner) return false;
    ++generators;
    Request& request = pushes[tid][push_count[tid]++];
    request.tag = static_cast<uint8_t>(index);
    request.tid = tid;
    request.priv = chain.ctx.priv;
    request.asid = chain.asid;
    request.addr = addr >> 3;
    request.push_cycle = wires.cycle;
    return true;
  };
  if (response_steps >= 0) {
    const Chain& chain = chains_[response_steps];
    Chain& next = chains_next_[response_steps];
    const uint64_t addr = response_.data + SignExtend12(chain.next.offset);
    if (grant(response_steps, addr)) {
      next.phase = Phase::kQueued;
      ++next.loads;
      next.need_read = true;
      next.read_hash = chain.next.chash;
      next.next_known = false;
      next.next = DepLink{};
    } else {
      next.phase = Phase::kWantLoad;
      next.load_addr = addr;
      next.load_steps = true;
    }
  }
  for (int i = 0; i < kChains; ++i) {
    const Chain& chain = chains_[i];
    if (chain.phase != Phase::kWantLoad || chain.aborted) continue;
    if (!grant(i, chain.load_addr)) continue;
    Chain& next = chains_next_[i];
    next.phase = Phase::kQueued;
    ++next.loads;
    if (chain.load_steps) {
      next.need_read = true;
      next.read_hash = chain.next.chash;
      next.next_known = false;
      next.next = DepLink{};
      next.load_steps = false;
    }
  }

  // Complete one chain: the response first, else the lowest waiting chain
  int completer = response_completes;
  uint64_t target = response_.data;
  uint16_t jalr_hash = 0;
  if (completer >= 0) {
    jalr_hash = chains_[completer].next.chash;
  } else {
    for (int i = 0; i < kChains && completer < 0; ++i) {
      const Chain& chain = chains_[i];
      if (part && chain.tid != owner) continue;
      if (chain.phase == Phase::kWaitComplete && !chain.aborted) {
        completer = i;
        target = chain.value;
        jalr_hash = chain.jalr_hash;
      }
    }
  }
  if (completer >= 0 && !abort[completer]) {
    const Chain& chain = chains_[completer];
    if (PceTargetOk(target)) {
      PceComplete& complete = out.complete;
      complete.valid = true;
      complete.jalr_hash = jalr_hash;
      complete.ctx = chain.ctx;
      complete.lookahead = chain.lookahead;
      complete.result.valid = true;
      complete.result.target = (target >> 1) & kPcMask;
      complete.result.opc = chain.opc;
      complete.result.ofsn = chain.ofsn;
      wires.Count(chain.tid, kCntChainCompleted);
    }
    freed[completer] = true;
    ended[completer] = true;
  }

  // Launch the chains of the P2 snoops into the entries free at the start of the cycle, in
  // partitioned mode into the four entries of the snoop's thread
  std::array<std::array<int, kChains>, kThreads> free_entries{};
  std::array<int, kThreads> free_count{};
  for (int i = 0; i < kChains; ++i) {
    if (chains_[i].Valid()) continue;
    const int pool = part ? i / (kChains / 2) : 0;
    free_entries[pool][free_count[pool]++] = i;
  }
  std::array<int, kThreads> next_free{};
  for (int lane = 0; lane < kSnoopLanes; ++lane) {
    const SnoopRec& snoop = p2_[lane];
    if (!snoop.valid || !ctrl.pce_en || wires.hold[snoop.tid]) continue;
    const Ftq::ThreadState& thread = ftq.thread(snoop.tid);
    if (RedirectDrops(wires.redirect[snoop.tid], snoop.fsn, PcSlot(snoop.pc), thread.head,
                      thread.tail, true)) {
      continue;
    }

    // List the candidates: confident links in way order, then the lookahead chain
    struct Candidate {
      bool lookahead_step = false;
      DepLink link;
      uint64_t addr = 0;
    };
    std::array<Candidate, kDepWays + 1> candidates{};
    int count = 0;
    for (const DepLink& link : snoop.links) {
      if (link.valid && link.conf >= kConfident) candidates[count++].link = link;
    }
    if (count == 0) continue;

    // Update the stride table
    const int stride_index = StrideIndex(snoop.hash, snoop.tid, wires.mode);
    StrideEntry& entry = stride_next_[stride_index];
    const uint8_t tag = StrideTag(snoop.hash);
    if (!entry.valid || entry.tag != tag || entry.ctx != snoop.ctx) {
      stride_alloc_[stride_index] = true;
      entry = StrideEntry{};
      entry.valid = true;
      entry.tag = tag;
      entry.ctx = snoop.ctx;
    } else {
      const int64_t delta = static_cast<int64_t>(snoop.addr - entry.addr);
      if (delta >= INT16_MIN && delta <= INT16_MAX) {
        if (delta == entry.stride) {
          if (entry.conf < kConfMax) ++entry.conf;
        } else {
          entry.stride = static_cast<int16_t>(delta);
          entry.conf = 0;
        }
      } else {
        entry.stride = 0;
        entry.conf = 0;
      }
    }
    entry.addr = snoop.addr;
    if (ctrl.lookahead_en && entry.conf >= kConfident) {
      const DepLink choice = ChooseLink(snoop.links, snoop.hash, snoop.ctx, true, snoop.hash);
      if (choice.valid) {
        Candidate& candidate = candidates[count++];
        candidate.lookahead_step = true;
        candidate.link = choice;
        candidate.addr = snoop.addr + static_cast<uint64_t>(static_cast<int64_t>(entry.stride));
      }
    }

    // Take the lowest free entries, two candidates per lane at most
    const int pool = part ? snoop.tid : 0;
    for (int c = 0; c < count; ++c) {
      if (c >= kLaunchPerLane || next_free[pool] >= free_count[pool]) {
        wires.Count(snoop.tid, kCntLaunchDropped);
        continue;
      }
      const int index = free_entries[pool][next_free[pool]++];
      const Candidate& candidate = candidates[c];
      Chain chain;
      chain.tid = snoop.tid;
      chain.ctx = snoop.ctx;
      chain.opc = snoop.pc;
      chain.ofsn = snoop.fsn;
      chain.ohash = snoop.hash;
      chain.asid = iso.state().cid_asid[snoop.tid][snoop.ctx.cid & 7];
      if (candidate.lookahead_step) {
        chain.phase = Phase::kWantLoad;
        chain.lookahead = true;
        chain.load_addr = candidate.addr;
        chain.next_known = true;
        chain.next = candidate.link;
      } else if (candidate.link.kind == kDepL2J) {
        chain.phase = Phase::kWaitComplete;
        chain.value = snoop.value;
        chain.jalr_hash = candidate.link.chash;
      } else {
        chain.phase = Phase::kWantLoad;
        chain.lookahead = candidate.link.chash == snoop.hash;
        chain.load_addr = snoop.value + SignExtend12(candidate.link.offset);
        chain.need_read = true;
        chain.read_hash = candidate.link.chash;
      }
      chains_next_[index] = chain;
      wires.Count(snoop.tid, kCntChainLaunched);
    }
  }

  // Abort: keep an entry only while its load is outstanding
  std::array<bool, kChains> dequeued{};
  for (int i = 0; i < kChains; ++i) {
    if (!abort[i]) continue;
    wires.Count(chains_[i].tid, kCntChainAborted);
    ended[i] = true;
    const bool answered = response_handled && response_.tag == i;
    const bool holds = transferred == i || (chains_[i].phase == Phase::kLoad && !answered);
    if (holds) {
      Chain& next = chains_next_[i];
      next.aborted = true;
      next.phase = Phase::kLoad;
      next.need_read = false;
      freed[i] = false;
    } else {
      freed[i] = true;
      dequeued[i] = true;
    }
  }
  for (int i = 0; i < kChains; ++i) {
    if (freed[i]) chains_next_[i] = Chain{};
  }

  // Drop the read of a chain freed or aborted in its grant cycle
  if (read_next_.valid && (freed[read_next_.chain] || abort[read_next_.chain])) {
    read_next_.valid = false;
  }

  // Pop, push and drop the requests of aborted chains
  for (int t = 0; t < kThreads; ++t) {
    Queue queue;
    for (int i = popped[t] ? 1 : 0; i < queues_[t].count; ++i) {
      if (!dequeued[queues_[t].entry[i].tag]) queue.entry[queue.count++] = queues_[t].entry[i];
    }
    for (int i = 0; i < push_count[t]; ++i) {
      if (!dequeued[pushes[t][i].tag]) queue.entry[queue.count++] = pushes[t][i];
    }
    queues_next_[t] = queue;
  }

  for (int i = 0; i < kChains; ++i) {
    if (ended[i]) out.chain_end = static_cast<uint8_t>(out.chain_end | (1u << i));
  }

  // Clear the stride table in the first cycle of a clean walk, and find the entries that a
  // selective walk removes
  if (wires.walk_clear) stride_next_.fill(StrideEntry{});
  for (const FlopClear& clear : wires.flop_clear) {
    if (!clear.valid) continue;
    for (int i = 0; i < kStrideEntries; ++i) {
      if (SelMatch(clear.sel, stride_[i].valid, stride_[i].ctx)) stride_clear_[i] = true;
    }
  }
}

void PrecomputeEngine::Commit() {
  chains_ = chains_next_;
  queues_ = queues_next_;
  stride_ = stride_next_;

  // Keep a removed entry out unless this cycle allocated it anew
  for (int i = 0; i < kStrideEntries; ++i) {
    if (stride_clear_[i] && !stride_alloc_[i]) stride_[i].valid = false;
  }
  stride_clear_.fill(false);
  stride_alloc_.fill(false);
  p2_ = p2_next_;
  response_ = response_next_;
  read_ = read_next_;
}

}  // namespace chj
