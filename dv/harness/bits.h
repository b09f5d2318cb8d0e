// Packed bit vectors
#pragma once

#include <verilated.h>

#include <cstdint>
#include <cstring>
#include <vector>

// Little-endian word vector, bit 0 = least significant bit of the port
class Bits {
 public:
  explicit Bits(int width = 0) : width_(width), words_((width + 31) / 32 + 1, 0) {}

  int width() const { return width_; }

  void set(int lsb, int width, uint64_t value) {
    for (int i = 0; i < width; ++i) {
      setBit(lsb + i, (value >> i) & 1);
    }
  }

  uint64_t get(int lsb, int width) const {
    uint64_t value = 0;
    for (int i = 0; i < width; ++i) {
      value |= static_cast<uint64_t>(getBit(lsb + i)) << i;
    }
    return value;
  }

  void setBits(int lsb, const Bits& other) {
    for (int i = 0; i < other.width(); ++i) {
      setBit(lsb + i, other.getBit(i));
    }
  }

  Bits slice(int lsb, int width) const {
    Bits out(width);
    for (int i = 0; i < width; ++i) {
      out.setBit(i, getBit(lsb + i));
    }
    return out;
  }

  void setBit(int bit, bool value) {
    uint32_t mask = 1u << (bit % 32);
    if (value) {
      words_[bit / 32] |= mask;
    } else {
      words_[bit / 32] &= ~mask;
    }
  }

  bool getBit(int bit) const { return (words_[bit / 32] >> (bit % 32)) & 1; }

  const uint32_t* words() const { return words_.data(); }
  uint32_t* words() { return words_.data(); }

 private:
  int width_;
  std::vector<uint32_t> words_;
};

// Builds a packed struct from its fields, first field = most significant
class Packer {
 public:
  explicit Packer(int width) : bits_(width), next_(width) {}

  Packer& field(int width, uint64_t value) {
    next_ -= width;
    bits_.set(next_, width, value);
    return *this;
  }

  Packer& field(const Bits& value) {
    next_ -= value.width();
    bits_.setBits(next_, value);
    return *this;
  }

  const Bits& bits() const { return bits_; }
  bool complete() const { return next_ == 0; }

 private:
  Bits bits_;
  int next_;
};

// Reads a packed struct field by field, first field = most significant
class Unpacker {
 public:
  explicit Unpacker(const Bits& bits) : bits_(bits), next_(bits.width()) {}

  uint64_t field(int width) {
    next_ -= width;
    return bits_.get(next_, width);
  }

  Bits wide(int width) {
    next_ -= width;
    return bits_.slice(next_, width);
  }

  bool complete() const { return next_ == 0; }

 private:
  const Bits& bits_;
  int next_;
};

// Port copies for each Verilator storage type
inline void toPort(CData& port, const Bits& bits) { port = static_cast<CData>(bits.get(0, bits.width())); }
inline void toPort(SData& port, const Bits& bits) { port = static_cast<SData>(bits.get(0, bits.width())); }
inline void toPort(IData& port, const Bits& bits) { port = static_cast<IData>(bits.get(0, bits.width())); }
inline void toPort(QData& port, const Bits& bits) { port = bits.get(0, bits.width()); }
template <std::size_t N>
inline void toPort(VlWide<N>& port, const Bits& bits) {
  for (std::size_t i = 0; i < N; ++i) {
    port[i] = 0;
  }
  for (int i = 0; i < bits.width(); ++i) {
    if (bits.getBit(i)) {
      port[i / 32] |= 1u << (i % 32);
    }
  }
}

inline Bits fromPort(CData port, int width) {
  Bits bits(width);
  bits.set(0, width, port);
  return bits;
}
inline Bits fromPort(SData port, int width) {
  Bits bits(width);
  bits.set(0, width, port);
  return bits;
}
inline Bits fromPort(IData port, int width) {
  Bits bits(width);
  bits.set(0, width, port);
  return bits;
}
inline Bits fromPort(QData port, int width) {
  Bits bits(width);
  bits.set(0, width, port);
  return bits;
}
template <std::size_t N>
inline Bits fromPort(const VlWide<N>& port, int width) {
  Bits bits(width);
  for (int i = 0; i < width; ++i) {
    bits.setBit(i, (port[i / 32] >> (i % 32)) & 1);
  }
  return bits;
}
