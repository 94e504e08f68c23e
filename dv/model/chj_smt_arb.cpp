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
  second_pending_ = false;
  second_pending_next_ = false;
  second_tid_ = 0;
  second_tid_next_ = 0;
  held_.fill(false);
}

int SmtArb::credits(int tid) const {
  return static_cast<int>(std::bitset<32>(history_[tid]).count());
}

void SmtArb::EvaluatePredSlot(const PortsIn& in, CycleWires& wires, const PredPipe& pipe,
                              const Ftq& ftq, const Train& train, const ReturnStack& ras) {
  last_pred_winner_next_ = last_pred_winner_;
  last_cache_winner_next_ = last_cache_winner_;
  second_pending_next_ = false;
  held_.fill(false);
  std::array<bool, kThreads> considered{};
  std::array<bool, kThreads> pred_ok{};
  std::array<bool, kThreads> want{};
  std::array<bool, kThreads> write_request{};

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
  }

  // Find the threads close to their guarantee
  std::array<bool, kThreads> close{};
  for (int t = 0; t < kThreads; ++t) {
    close[t] = considered[t] && (pred_ok[t] || train.queue_size(t) > 0) &&
               credits(t) <= kTwoCycleHoldBound;
  }

  // Hold a two-cycle head update while the other thread is close, unless both hold each other
  std::array<bool, kThreads> blocked{};
  for (int t = 0; t < kThreads; ++t) {
    blocked[t] = considered[t] && train.write_two(t) && close[1 - t];
  }
  for (int t = 0; t < kThreads; ++t) {
    if (!considered[t]) continue;
    held_[t] = blocked[t] && !blocked[1 - t];
    write_request[t] = train.queue_size(t) > 0 && !wires.walk_active && !held_[t];
    want[t] = !held_[t] && (pred_ok[t] || write_request[t]);
  }

  // Pick the winner: urgency, then stall hint, then alternation
  int winner = -1;
  std::array<bool, kThreads> charged{};
  if (second_pending_) {
    // Give the second cycle of a two-cycle write slot without arbitration
    charged[second_tid_] = true;
    wires.grant.write_valid = true;
    wires.grant.write_tid = second_tid_;
  } else if (wires.walk_active) {
    charged = {true, true};
  } else if (want[0] && want[1]) {
    const bool urgent0 = credits(0) <= kUrgentBound;
    const bool urgent1 = credits(1) <= kUrgentBound;
    if (urgent0 != urgent1) {
      winner = urgent0 ? 0 : 1;
    } else if (in.icache_stall[0] != in.icache_stall[1]) {
      winner = in.icache_stall[0] ? 1 : 0;
    } else {
      winner = last_pred_winner_ == 0 ? 1 : 0;
    }
    last_pred_winner_next_ = static_cast<uint8_t>(winner);
  } else if (want[0]) {
    winner = 0;
  } else if (want[1]) {
    winner = 1;
  }

  if (winner >= 0) {
    charged[winner] = true;
    if (write_request[winner]) {
      wires.grant.write_valid = true;
      wires.grant.write_tid = static_cast<uint8_t>(winner);
      if (train.write_two(winner)) {
        wires.grant.write_first = true;
        second_pending_next_ = true;
        second_tid_next_ = static_cast<uint8_t>(winner);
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
  second_pending_ = second_pending_next_;
  second_tid_ = second_tid_next_;
}

}  // namespace chj
