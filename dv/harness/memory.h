// Sparse byte memory
#pragma once

#include <cstdint>
#include <unordered_map>

namespace rdl {

// Bytes never written read as a fixed function of their address
class Memory {
 public:
  enum class Fill { kZero, kHash };

  explicit Memory(Fill fill = Fill::kHash) : fill_(fill) {}

  uint8_t read(uint64_t addr) const {
    auto it = bytes_.find(addr);
    if (it != bytes_.end()) {
      return it->second;
    }
    return background(addr);
  }

  void write(uint64_t addr, uint8_t value) { bytes_[addr] = value; }

  uint64_t readDouble(uint64_t addr) const {
    uint64_t value = 0;
    for (int i = 0; i < 8; ++i) {
      value |= static_cast<uint64_t>(read(addr + i)) << (8 * i);
    }
    return value;
  }

  void writeDouble(uint64_t addr, uint64_t value) {
    for (int i = 0; i < 8; ++i) {
      write(addr + i, static_cast<uint8_t>(value >> (8 * i)));
    }
  }

  uint8_t background(uint64_t addr) const {
    if (fill_ == Fill::kZero) {
      return 0;
    }
    uint64_t x = addr * 0x9E3779B97F4A7C15ull;
    x ^= x >> 29;
    x *= 0xBF58476D1CE4E5B9ull;
    x ^= x >> 32;
    return static_cast<uint8_t>(x);
  }

  const std::unordered_map<uint64_t, uint8_t>& written() const { return bytes_; }

 private:
  Fill fill_;
  std::unordered_map<uint64_t, uint8_t> bytes_;
};

}  // namespace rdl
