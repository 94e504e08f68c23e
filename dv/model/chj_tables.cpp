// Chojnice-BPU model prediction tables
#include <algorithm>

#include "chj_units.h"

namespace chj {

void L0Btb::Reset() {
  entries_.fill(Entry{});
  pointer_ = 0;
  pointer_next_ = 0;
  thread_pointer_.fill(0);
  thread_pointer_next_.fill(0);
  write_pending_ = false;
  clear_pending_ = false;
  flop_clear_.fill(false);
}

L0Btb::Lookup L0Btb::Find(uint64_t pc, const Context& ctx, uint8_t tid, uint8_t mode) const {
  Lookup result;
  const uint16_t tag = L0Tag(pc);
  const int first = mode == kModePart ? (tid & 1) * (kL0Entries / 2) : 0;
  const int last = mode == kModePart ? first + kL0Entries / 2 : kL0Entries;
  for (int i = first; i < last; ++i) {
    const Entry& entry = entries_[i];
    if (entry.valid && entry.ctx == ctx && entry.tag == tag) {
      result.hit = true;
      result.idx = static_cast<uint8_t>(i);
      result.pred = entry.pred;
      break;
    }
  }
  return result;
}

void L0Btb::Write(const L0Write& write) {
  pointer_next_ = pointer_;
  thread_pointer_next_ = thread_pointer_;
  write_pending_ = true;
  write_entry_.valid = true;
  write_entry_.ctx = write.ctx;
  write_entry_.tag = L0Tag(write.pc);
  write_entry_.pred = write.pred;
  if (write.hit) {
    write_index_ = write.idx;
    return;
  }

  // Allocate the lowest free entry of the thread's half in partitioned mode
  if (write.mode == kModePart) {
    const int base = (write.tid & 1) * (kL0Entries / 2);
    for (int i = base; i < base + kL0Entries / 2; ++i) {
      if (!entries_[i].valid) {
        write_index_ = static_cast<uint8_t>(i);
        return;
      }
    }
    uint8_t& pointer = thread_pointer_next_[write.tid & 1];
    write_index_ = static_cast<uint8_t>(base + thread_pointer_[write.tid & 1]);
    pointer = static_cast<uint8_t>((thread_pointer_[write.tid & 1] + 1) % (kL0Entries / 2));
    return;
  }

  // Allocate the lowest free entry, else the round-robin victim
  for (int i = 0; i < kL0Entries; ++i) {
    if (!entries_[i].valid) {
      write_index_ = static_cast<uint8_t>(i);
      return;
    }
  }
  write_index_ = pointer_;
  pointer_next_ = static_cast<uint8_t>((pointer_ + 1) % kL0Entries);
}

void L0Btb::ClearMatching(const FlushSel& sel) {
  for (int i = 0; i < kL0Entries; ++i) {
    if (SelMatch(sel, entries_[i].valid, entries_[i].ctx)) flop_clear_[i] = true;
  }
}

void L0Btb::Commit() {
  // Remove the walked entries first, so that a write of the same cycle lands after them
  for (int i = 0; i < kL0Entries; ++i) {
    if (flop_clear_[i]) entries_[i].valid = false;
  }
  flop_clear_.fill(false);
  if (clear_pending_) {
    entries_.fill(Entry{});
    pointer_ = 0;
    thread_pointer_.fill(0);
  } else if (write_pending_) {
    entries_[write_index_] = write_entry_;
    pointer_ = pointer_next_;
    thread_pointer_ = thread_pointer_next_;
  }
  write_pending_ = false;
  clear_pending_ = false;
}

void Btb::Reset() {
  for (Row& row : rows_) row.fill(BtbEntry{});
  write_pending_ = false;
}

BtbResponse Btb::Respond(const Row& row, uint64_t pc, const Context& ctx) {
  BtbResponse response;
  const uint32_t tag = BtbTag(pc);
  const uint8_t start_slot = PcSlot(pc);

  // Summarize every way
  for (int w = 0; w < kBtbWays; ++w) {
    const BtbEntry& entry = row[w];
    BtbWayMeta& way = response.ways[w];
    way.valid = entry.valid;
    way.hit = entry.valid && entry.tag == tag && entry.ctx == ctx;
    way.slot = entry.slot;
    way.rvc = entry.rvc;
    way.type = entry.type;
  }

  // Sort hits at or after the start slot, lowest way first on a tie
  std::array<BtbHit, kBtbWays> sorted{};
  int count = 0;
  for (int w = 0; w < kBtbWays; ++w) {
    const BtbEntry& entry = row[w];
    if (!response.ways[w].hit || entry.slot < start_slot) continue;
    BtbHit hit;
    hit.valid = true;
    hit.way = static_cast<uint8_t>(w);
    hit.slot = entry.slot;
    hit.rvc = entry.rvc;
    hit.type = entry.type;
    hit.target = entry.target;
    sorted[count++] = hit;
  }
  std::stable_sort(sorted.begin(), sorted.begin() + count,
                   [](const BtbHit& a, const BtbHit& b) { return a.slot < b.slot; });

  // Drop duplicate slots and pack to the front
  int packed = 0;
  for (int i = 0; i < count; ++i) {
    if (packed > 0 && response.hits[packed - 1].slot == sorted[i].slot) continue;
    response.hits[packed++] = sorted[i];
  }
  return response;
}

void Btb::Write(const BtbWrite& write) {
  write_pending_ = true;
  write_ = write;
}

void Btb::Commit() {
  if (write_pending_) {
    Row& row = rows_[write_.set % kBtbSets];
    for (int w = 0; w < kBtbWays; ++w) {
      if ((write_.way_mask >> w) & 1) row[w] = write_.data[w];
    }
  }
  write_pending_ = false;
}

void Bimodal::Reset() {
  rows_.fill(BimRow{});
  write_pending_ = false;
}

uint8_t Bimodal::Counter(const BimRow& row, const Context& ctx, int slot) {
  if (row.valid && row.ctx == ctx) return row.ctr[slot];
  return kBimCounterReset;
}

void Bimodal::Write(const BimWrite& write) {
  write_pending_ = write.we;
  write_ = write;
}

void Bimodal::Commit() {
  if (write_pending_) rows_[write_.idx % kBimRows] = write_.row;
  write_pending_ = false;
}

}  // namespace chj
