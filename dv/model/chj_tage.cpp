// Chojnice-BPU model TAGE tagged tables and ITTAGE
#include <algorithm>

#include "chj_units.h"

namespace chj {

void TageTagged::Reset() {
  std::fill(rows_.begin(), rows_.end(), TageEntry{});
  use_alt_.fill(kUseAltReset);
  use_alt_next_ = use_alt_;
  use_alt_reset_ = false;
  use_alt_clear_.fill(false);
  write_pending_ = false;
  walk_row_ = -1;
}

uint16_t TageTagged::Index(uint64_t pc, const TageFold& fold, uint8_t tid, uint8_t mode) {
  uint16_t index = static_cast<uint16_t>(((pc & 0x3FFu) ^ ((pc >> 10) & 0x3FFu) ^ fold.idx) & 0x3FFu);
  if (mode == kModePart) index = static_cast<uint16_t>((index & 0x1FFu) | ((tid & 1u) << 9));
  return index;
}

// Bit 11 is bit 9 of the index hash, which the partitioned index replaces by the thread
uint16_t TageTagged::Tag(uint64_t pc, const TageFold& fold) {
  const uint32_t hash = static_cast<uint32_t>(((pc & 0x3FFu) ^ ((pc >> 10) & 0x3FFu) ^ fold.idx) & 0x3FFu);
  const uint32_t low = static_cast<uint32_t>(((pc & 0x7FFu) ^ fold.tag ^ (static_cast<uint32_t>(fold.tag2) << 2)) &
                                             0x7FFu);
  return static_cast<uint16_t>((((hash >> 9) & 1u) << 11) | low);
}

TageTagged::Read TageTagged::Lookup(uint64_t pc, uint8_t tid, uint8_t mode,
                                    const HistCkpt& hist) const {
  Read read;
  for (int j = 0; j < kTageTables; ++j) {
    read.idx[j] = Index(pc, hist.fold[j], tid, mode);
    read.tag[j] = Tag(pc, hist.fold[j]);
    for (int i = 0; i < kBranchSlots; ++i) read.entry[i][j] = entry(j, i, read.idx[j]);
  }
  return read;
}

TageTagged::Response TageTagged::Respond(const Read& read, const Context& ctx,
                                         const BimRow& bim_row, uint8_t use_alt) {
  Response response;
  response.meta.idx = read.idx;
  response.meta.tag = read.tag;
  for (int i = 0; i < kBranchSlots; ++i) {
    // Find the provider and the alternate, longest history first
    int provider = -1;
    int alternate = -1;
    for (int j = kTageTables - 1; j >= 0; --j) {
      const TageEntry& entry = read.entry[i][j];
      if (!entry.valid || entry.tag != read.tag[j] || entry.ctx != ctx) continue;
      if (provider < 0) {
        provider = j;
      } else if (alternate < 0) {
        alternate = j;
      }
    }
    const bool bim_dir = ((Bimodal::Counter(bim_row, ctx, i) >> 1) & 1) != 0;
    const bool alt_dir = alternate >= 0 ? ((read.entry[i][alternate].ctr >> 2) & 1) != 0 : bim_dir;
    TageSlotMeta& meta = response.meta.slot[i];
    meta.alt_dir = alt_dir;
    if (provider < 0) {
      response.dir[i] = bim_dir;
      continue;
    }

    // Take the alternate for a weak provider when the counter says so
    const TageEntry& entry = read.entry[i][provider];
    meta.provider_valid = true;
    meta.provider = static_cast<uint8_t>(provider);
    meta.provider_ctr = entry.ctr;
    meta.provider_u = entry.u;
    const bool weak = (entry.ctr == 3 || entry.ctr == 4) && entry.u == 0;
    const bool provider_dir = ((entry.ctr >> 2) & 1) != 0;
    response.dir[i] = weak && (use_alt & 8) != 0 ? alt_dir : provider_dir;
  }
  return response;
}

void TageTagged::StepUseAlt(const Context& ctx, bool up) {
  uint8_t& counter = use_alt_next_[ctx.Packed()];
  if (up && counter < 15) ++counter;
  if (!up && counter > 0) --counter;
}

void TageTagged::ResetUseAlt(const FlushSel& sel) {
  for (int packed = 0; packed < kContexts; ++packed) {
    Context ctx;
    ctx.tid = static_cast<uint8_t>((packed >> 5) & 1);
    ctx.priv = static_cast<uint8_t>((packed >> 3) & 3);
    ctx.cid = static_cast<uint8_t>(packed & 7);
    if (SelMatch(sel, true, ctx)) use_alt_clear_[packed] = true;
  }
}

void TageTagged::Write(const TageWrite& write) {
  write_pending_ = true;
  write_ = write;
}

void TageTagged::WalkRow(int row) {
  if (row < kTageRows) walk_row_ = row;
}

void TageTagged::Commit() {
  if (walk_row_ >= 0) {
    for (int j = 0; j < kTageTables; ++j) {
      for (int i = 0; i < kBranchSlots; ++i) rows_[Position(j, i, walk_row_)] = TageEntry{};
    }
  }
  if (write_pending_) {
    for (int i = 0; i < kBranchSlots; ++i) {
      for (int j = 0; j < kTageTables; ++j) {
        if (write_.we[i][j]) rows_[Position(j, i, write_.idx[j])] = write_.data[i][j];
      }
    }
  }
  if (use_alt_reset_) use_alt_next_.fill(kUseAltReset);
  for (int packed = 0; packed < kContexts; ++packed) {
    if (use_alt_clear_[packed]) use_alt_next_[packed] = kUseAltReset;
  }
  use_alt_ = use_alt_next_;
  use_alt_reset_ = false;
  use_alt_clear_.fill(false);
  write_pending_ = false;
  walk_row_ = -1;
}

void Ittage::Reset() {
  for (auto& table : ctrl_) table.fill(IttageCtrl{});
  for (auto& table : target_) table.fill(0);
  write_pending_ = false;
  walk_row_ = -1;
}

uint32_t Ittage::PathFold(uint64_t phr, int width, int bits) {
  uint32_t fold = 0;
  for (int base = 0; base < bits; base += width) {
    const int chunk = bits - base < width ? bits - base : width;
    fold ^= static_cast<uint32_t>((phr >> base) & ((uint64_t{1} << chunk) - 1));
  }
  return fold;
}

uint16_t Ittage::Index(uint64_t pc, uint64_t phr, int table, uint8_t tid, uint8_t mode) {
  const int bits = 8 << table;
  uint16_t index =
      static_cast<uint16_t>(((pc & 0xFFu) ^ ((pc >> 8) & 0xFFu) ^ PathFold(phr, 8, bits)) & 0xFFu);
  if (mode == kModePart) index = static_cast<uint16_t>((index & 0x7Fu) | ((tid & 1u) << 7));
  return index;
}

// Bit 9 is bit 7 of the index hash, which the partitioned index replaces by the thread
uint16_t Ittage::Tag(uint64_t pc, uint64_t phr, int table) {
  const int bits = 8 << table;
  const uint32_t hash = static_cast<uint32_t>(((pc & 0xFFu) ^ ((pc >> 8) & 0xFFu) ^ PathFold(phr, 8, bits)) & 0xFFu);
  const uint32_t low = static_cast<uint32_t>((((pc >> 8) & 0x1FFu) ^ PathFold(phr, 9, bits)) & 0x1FFu);
  return static_cast<uint16_t>((((hash >> 7) & 1u) << 9) | low);
}

Ittage::Read Ittage::Lookup(uint64_t pc, uint8_t tid, uint8_t mode, uint64_t phr) const {
  Read read;
  for (int j = 0; j < kIttageTables; ++j) {
    read.idx[j] = Index(pc, phr, j, tid, mode);
    read.tag[j] = Tag(pc, phr, j);
    read.ctrl[j] = ctrl_[j][read.idx[j]];
    read.target[j] = target_[j][read.idx[j]];
  }
  return read;
}

Ittage::Response Ittage::Respond(const Read& read, const Context& ctx) {
  Response response;
  response.meta.idx = read.idx;
  response.meta.tag = read.tag;
  for (int j = kIttageTables - 1; j >= 0; --j) {
    const IttageCtrl& ctrl = read.ctrl[j];
    if (!ctrl.valid || ctrl.tag != read.tag[j] || ctrl.ctx != ctx) continue;
    response.target = read.target[j] & kPcMask;
    response.meta.provider_valid = true;
    response.meta.provider = static_cast<uint8_t>(j);
    response.meta.provider_conf = ctrl.conf;
    response.meta.provider_u = ctrl.u;
    break;
  }
  return response;
}

void Ittage::Write(const IttageWrite& write) {
  write_pending_ = true;
  write_ = write;
}

void Ittage::WalkRow(int row) {
  if (row < kIttageRows) walk_row_ = row;
}

void Ittage::Commit() {
  if (walk_row_ >= 0) {
    for (int j = 0; j < kIttageTables; ++j) {
      ctrl_[j][walk_row_] = IttageCtrl{};
      target_[j][walk_row_] = 0;
    }
  }
  if (write_pending_) {
    for (int j = 0; j < kIttageTables; ++j) {
      const int row = write_.idx[j] % kIttageRows;
      if (write_.ctrl_we[j]) ctrl_[j][row] = write_.ctrl[j];
      if (write_.target_we[j]) target_[j][row] = write_.target & kPcMask;
    }
  }
  write_pending_ = false;
  walk_row_ = -1;
}

}  // namespace chj
