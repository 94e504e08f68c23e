// Packed-struct fields to and from Verilated ports
#pragma once

#include <cstdint>
#include <cstring>
#include <random>
#include <vector>

#include <verilated.h>

namespace tbbits {

// Bit vector of a packed struct, bit 0 is the LSB
class Bits {
 public:
  explicit Bits(int width = 0) : width_(width), words_((width + 31) / 32 + 1, 0) {}

  int width() const { return width_; }

  void set(int lsb, int width, uint64_t value) {
    for (int i = 0; i < width; i++) {
      int b = lsb + i;
      uint32_t mask = 1u << (b % 32);
      if ((value >> i) & 1) {
        words_[b / 32] |= mask;
      } else {
        words_[b / 32] &= ~mask;
      }
    }
  }

  uint64_t get(int lsb, int width) const {
    uint64_t v = 0;
    for (int i = 0; i < width; i++) {
      int b = lsb + i;
      if ((words_[b / 32] >> (b % 32)) & 1) v |= uint64_t(1) << i;
    }
    return v;
  }

  void randomize(std::mt19937_64& rng) {
    for (auto& w : words_) w = uint32_t(rng());
    int spare = int(words_.size()) * 32 - width_;
    if (spare > 0) set(width_, spare, 0);
  }

  uint32_t word(int i) const { return words_[i]; }
  void set_word(int i, uint32_t v) { words_[i] = v; }
  int words() const { return (width_ + 31) / 32; }

 private:
  int width_;
  std::vector<uint32_t> words_;
};

// Field writer and reader in declaration order, first field at the MSB
class Writer {
 public:
  Writer(Bits& bits, int msb_plus_one) : bits_(bits), pos_(msb_plus_one) {}
  void put(int width, uint64_t value) {
    pos_ -= width;
    bits_.set(pos_, width, value);
  }
  int pos() const { return pos_; }

 private:
  Bits& bits_;
  int pos_;
};

class Reader {
 public:
  Reader(const Bits& bits, int msb_plus_one) : bits_(bits), pos_(msb_plus_one) {}
  uint64_t take(int width) {
    pos_ -= width;
    return bits_.get(pos_, width);
  }
  int pos() const { return pos_; }

 private:
  const Bits& bits_;
  int pos_;
};

// Port access for every Verilator port representation
inline void drive(CData& port, const Bits& b) { port = CData(b.get(0, 8)); }
inline void drive(SData& port, const Bits& b) { port = SData(b.get(0, 16)); }
inline void drive(IData& port, const Bits& b) { port = IData(b.get(0, 32)); }
inline void drive(QData& port, const Bits& b) { port = QData(b.get(0, 64)); }
template <std::size_t N>
void drive(VlWide<N>& port, const Bits& b) {
  for (std::size_t i = 0; i < N; i++) port[i] = b.word(int(i));
}

inline Bits sample(const CData& port, int width) {
  Bits b(width);
  b.set(0, width, port);
  return b;
}
inline Bits sample(const SData& port, int width) {
  Bits b(width);
  b.set(0, width, port);
  return b;
}
inline Bits sample(const IData& port, int width) {
  Bits b(width);
  b.set(0, width, port);
  return b;
}
inline Bits sample(const QData& port, int width) {
  Bits b(width);
  b.set(0, width, port);
  return b;
}
template <std::size_t N>
Bits sample(const VlWide<N>& port, int width) {
  Bits b(width);
  for (std::size_t i = 0; i < N; i++) b.set_word(int(i), port[i]);
  return b;
}

}  // namespace tbbits
