// Chojnice-BPU model SMT arbiter
#include <bitset>

#include "chj_units.h"

namespace chj {

void SmtArb::Reset() {
  history_.fill(0);
  history_next_.fill(0);
  last_pred_winner_ = 1;
  last_pred_winner_next_ = 1;
  last_cache_winner_ = 1;
  last_cache_winner_next_ = 1;
  second_.fill(Second{});
  second_next_.fill(Second{});
  held_.fill(false);
  want_.fill(false);
  requested_.fill(false);
  charged_.fill(false);
  stall_.fill(false);
  stall_next_.fill(false);
}

int SmtArb::credits(int tid) const {
  return static_cast<int>(std::bitset<32>(history_[tid]).count());
}

void SmtArb::EvaluatePredSlot(const PortsIn& in, CycleWires& wires, const PredPipe& pipe,
                              const Ftq& ftq, const Train& train, const ReturnStack& ras) {
  last_pred_winner_next_ = last_pred_winner_;
  last_cache_winner_next_ = last_cache_winner_;
  second_next_ = second_;
  held_.fill(false);
  requested_.fill(false);
  const bool part = wires.mode == kModePart;
  std::array<bool, kThreads> considered{};
  std::array<bool, kThreads> pred_ok{};
  std::array<bool, kThreads> want{};
  std::array<bool, kThreads> write_request{};
  std::array<bool, kThreads> walk_request{};
  std::array<bool, kThreads> queued{};

  // Find the threads that can predict
  for (int t = 0; t < kThreads; ++t) {
    considered[t] = wires.mode != kModeSingle || t == 0;
    if (!considered[t]) continue;
    const int share = wires.mode == kModeSingle ? kFtqDepth : kFtqShareSmt;
    const PredPipe::ThreadState& thread = pipe.thread(t);
    const bool gate = thread.started && wires.pred_enable[t] && !thread.recovering &&
                      !(wires.pce != nullptr && wires.pce->waiting[t]);
    const bool room = ftq.Occupancy(t) + pipe.Inflight(t) < share;
    const bool ras_room = ras.thread(t).LiveCount() + pipe.Inflight(t) <= kRasLiveLimit;
    if (gate && ras_room && !room) wires.Count(static_cast<uint8_t>(t), kCntFtqFull);
    pred_ok[t] = gate && room && ras_room;
    walk_request[t] = wires.walk_request[t];
    queued[t] = train.queue_size(t) > 0 && !wires.walk_active && !wires.hold[t];
  }

  // Find the threads close to their guarantee
  std::array<bool, kThreads> close{};
  for (int t = 0; t < kThreads; ++t) {
    close[t] = considered[t] && (pred_ok[t] || train.queue_size(t) > 0 || walk_request[t]) &&
               credits(t) <= kTwoCycleHoldBound;
  }

  // Hold a two-cycle request while the other thread is close. When both hold each other, only
  // the thread that would win a contest by the turn is released. Partitioned mode has no hold rule.
  std::array<bool, kThreads> blocked{};
  for (int t = 0; t < kThreads; ++t) {
    const bool two = walk_request[t] || (train.write_two(t) && !wires.hold[t]);
    blocked[t] = !part && considered[t] && two && close[1 - t];
  }
  const int turn = last_pred_winner_ == 0 ? 1 : 0;
  for (int t = 0; t < kThreads; ++t) {
    if (!considered[t]) continue;
    held_[t] = blocked[t] && (!blocked[1 - t] || t != turn);
    write_request[t] = queued[t] && !held_[t];
    want[t] = !held_[t] && (pred_ok[t] || write_request[t] || walk_request[t]);
    requested_[t] = pred_ok[t] || queued[t] || walk_request[t];
  }
  want_ = want;

  // Find a second cycle due in this cycle
  int second = -1;
  for (int t = 0; t < kThreads; ++t) {
    if (second_[t].valid && second_[t].due == wires.cycle) second = t;
  }

  int winner = -1;
  std::array<bool, kThreads> charged{};
  if (second >= 0) {
    // Give the second cycle of a two-cycle slot without arbitration
    charged[second] = true;
    second_next_[second] = Second{};
    if (second_[second].walk) {
      wires.grant.walk_valid = true;
      wires.grant.walk_tid = static_cast<uint8_t>(second);
    } else {
      wires.grant.write_valid = true;
      wires.grant.write_tid = static_cast<uint8_t>(second);
    }
  } else if (wires.walk_active) {
    charged = {true, true};
  } else if (part) {
    // Give the cycle to its owner
    const int owner = wires.cycle_tid & 1;
    if (walk_request[owner] || write_request[owner] || pred_ok[owner]) winner = owner;
  } else if (want[0] && want[1]) {
    // Pick the winner: urgency, then stall hint, then alternation
    const bool urgent0 = credits(0) <= kUrgentBound;
    const bool urgent1 = credits(1) <= kUrgentBound;
    if (urgent0 != urgent1) {
      winner = urgent0 ? 0 : 1;
    } else if (stall_[0] != stall_[1]) {
      winner = stall_[0] ? 1 : 0;
    } else {
      winner = turn;
    }
    last_pred_winner_next_ = static_cast<uint8_t>(winner);
  } else if (want[0]) {
    winner = 0;
  } else if (want[1]) {
    winner = 1;
  }

  if (winner >= 0) {
    charged[winner] = true;
    const uint64_t due = wires.cycle + (part ? 2 : 1);
    if (walk_request[winner]) {
      wires.grant.walk_valid = true;
      wires.grant.walk_tid = static_cast<uint8_t>(winner);
      wires.grant.walk_first = true;
      second_next_[winner] = Second{true, true, due};
    } else if (write_request[winner]) {
      wires.grant.write_valid = true;
      wires.grant.write_tid = static_cast<uint8_t>(winner);
      if (train.write_two(winner)) {
        wires.grant.write_first = true;
        second_next_[winner] = Second{true, false, due};
      }
    } else {
      wires.grant.pred_valid = true;
      wires.grant.pred_tid = static_cast<uint8_t>(winner);
      wires.Count(static_cast<uint8_t>(winner), kCntPredSlots);
    }
  }

  // Shift the slot owners into the credit windows
  for (int t = 0; t < kThreads; ++t) {
    history_next_[t] = (history_[t] << 1) | (charged[t] ? 1u : 0u);
  }
  charged_ = charged;

  // Register the stall hints for the choices of the next cycle
  stall_next_ = in.icache_stall;
}

int SmtArb::ChooseCache(const std::array<bool, kThreads>& ready) {
  if (ready[0] && ready[1]) {
    const int winner = last_cache_winner_ == 0 ? 1 : 0;
    last_cache_winner_next_ = static_cast<uint8_t>(winner);
    return winner;
  }
  if (ready[0]) return 0;
  if (ready[1]) return 1;
  return -1;
}

void SmtArb::Commit() {
  history_ = history_next_;
  last_pred_winner_ = last_pred_winner_next_;
  last_cache_winner_ = last_cache_winner_next_;
  second_ = second_next_;
  stall_ = stall_next_;
}

}  // namespace chj
