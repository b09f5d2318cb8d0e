// Transaction-level reference model
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "memory.h"
#include "ports.h"

namespace rdl {

// One memory operation in program order
struct ProgramOp {
  int64_t seq = 0;
  uint64_t pc = 0;
  bool is_store = false;
  int size = 8;  // bytes
  bool is_unsigned = false;
  uint64_t base = 0;
  int32_t offset = 0;
  uint64_t value = 0;  // store data, or the expected load value when has_value
  bool has_value = false;
  int64_t dep_base = -1;
  int64_t dep_data = -1;

  uint64_t vaddr() const { return base + static_cast<uint64_t>(static_cast<int64_t>(offset)); }
};

struct Fault {
  bool exception = false;
  uint8_t cause = 0;
  uint64_t tval = 0;
};

inline int sizeLog2(int size) {
  switch (size) {
    case 1:
      return 0;
    case 2:
      return 1;
    case 4:
      return 2;
    default:
      return 3;
  }
}

class RefModel {
 public:
  explicit RefModel(Memory memory) : memory_(std::move(memory)) {}

  Memory& memory() { return memory_; }
  const Memory& memory() const { return memory_; }

  // Exception of an access under the translation context
  static Fault fault(const ProgramOp& op, const XlateCtx& ctx) {
    Fault out;
    uint64_t va = op.vaddr();
    out.tval = va;
    // A load that crosses a doubleword is split; a store that crosses one still raises
    // address-misaligned in this release
    bool crosses = (va & 7) + static_cast<uint64_t>(op.size) > 8;
    if (crosses && op.is_store) {
      out.exception = true;
      out.cause = CAUSE_STORE_MISALIGNED;
      return out;
    }
    if (rangeFault(va, op.is_store, ctx, out)) {
      return out;
    }
    // The second part of a split load starts at the next doubleword and is checked on its own
    if (crosses) {
      uint64_t second = (va & ~static_cast<uint64_t>(7)) + 8;
      if (rangeFault(second, op.is_store, ctx, out)) {
        out.tval = second;
      }
    }
    return out;
  }

  // Bare physical range or canonical form of one address
  static bool rangeFault(uint64_t va, bool is_store, const XlateCtx& ctx, Fault& out) {
    if (ctx.mode == SATP_BARE) {
      if ((va >> 40) != 0) {
        out.exception = true;
        out.cause = is_store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
      }
      return out.exception;
    }
    int va_bits = ctx.mode == SATP_SV39 ? 39 : 48;
    int64_t upper = static_cast<int64_t>(va) >> (va_bits - 1);
    if (upper != 0 && upper != -1) {
      out.exception = true;
      out.cause = is_store ? CAUSE_STORE_PAGE : CAUSE_LOAD_PAGE;
    }
    return out.exception;
  }

  // Raw bytes of a load after older uncommitted stores, then extended
  uint64_t loadValue(const ProgramOp& load, const std::vector<const ProgramOp*>& older_stores) const {
    uint64_t va = load.vaddr();
    uint64_t raw = 0;
    for (int i = 0; i < load.size; ++i) {
      uint64_t addr = va + i;
      uint8_t byte = memory_.read(addr);
      for (const ProgramOp* store : older_stores) {
        uint64_t store_va = store->vaddr();
        if (addr >= store_va && addr < store_va + store->size) {
          byte = static_cast<uint8_t>(store->value >> (8 * (addr - store_va)));
        }
      }
      raw |= static_cast<uint64_t>(byte) << (8 * i);
    }
    return extend(raw, load.size, load.is_unsigned);
  }

  static uint64_t extend(uint64_t raw, int size, bool is_unsigned) {
    if (size == 8) {
      return raw;
    }
    int bits = size * 8;
    uint64_t mask = (1ull << bits) - 1;
    raw &= mask;
    if (!is_unsigned && ((raw >> (bits - 1)) & 1)) {
      raw |= ~mask;
    }
    return raw;
  }

  void commitStore(const ProgramOp& store) {
    uint64_t va = store.vaddr();
    for (int i = 0; i < store.size; ++i) {
      memory_.write(va + i, static_cast<uint8_t>(store.value >> (8 * i)));
    }
  }

 private:
  Memory memory_;
};

}  // namespace rdl
