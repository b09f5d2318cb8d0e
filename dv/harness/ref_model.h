// Transaction-level reference model
#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "memory.h"
#include "ports.h"

namespace rdl {

// Ops that commit at retire and write back after it
enum AtomicKind : uint8_t { kPlain = 0, kLr, kSc, kAmo, kFence, kSfence };

// AMO functions, as amo_op_e
enum AmoOp : uint8_t {
  AMO_SWAP = 0,
  AMO_ADD = 1,
  AMO_XOR = 2,
  AMO_AND = 3,
  AMO_OR = 4,
  AMO_MIN = 5,
  AMO_MAX = 6,
  AMO_MINU = 7,
  AMO_MAXU = 8
};

// Fence set bits, as fence_pred and fence_succ
constexpr uint8_t kFenceW = 1;
constexpr uint8_t kFenceR = 2;
constexpr uint8_t kFenceO = 4;
constexpr uint8_t kFenceI = 8;

// One memory operation in program order
struct ProgramOp {
  int64_t seq = 0;
  uint64_t pc = 0;
  bool is_store = false;  // plain store; atomics, fences and SFENCE.VMA use atomic instead
  AtomicKind atomic = kPlain;
  uint8_t amo = AMO_SWAP;
  bool aq = false;
  bool rl = false;
  uint8_t fence_pred = 0;  // FENCE sets, or the SFENCE.VMA rs1 and rs2 flags
  uint8_t fence_succ = 0;
  bool fence_tso = false;
  int size = 8;  // bytes
  bool is_unsigned = false;
  uint64_t base = 0;
  int32_t offset = 0;
  uint64_t value = 0;  // store data, or the expected load value when has_value
  bool has_value = false;
  int64_t dep_base = -1;
  int64_t dep_data = -1;
  // Trace outcome of an atomic: rd of an AMO, and whether an SC failed
  bool has_trace_rd = false;
  uint64_t trace_rd = 0;
  bool has_trace_sc = false;
  bool trace_sc_fail = false;
  // Directed timing: operands issued exactly this many cycles after dispatch when not negative
  int addr_delay = -1;
  int data_delay = -1;

  uint64_t vaddr() const { return base + static_cast<uint64_t>(static_cast<int64_t>(offset)); }
  bool commits() const { return atomic != kPlain; }
  bool isAtomic() const { return atomic == kLr || atomic == kSc || atomic == kAmo; }
  bool takesLq() const { return atomic != kPlain || !is_store; }
  bool takesSq() const { return atomic == kPlain ? is_store : atomic != kFence; }
  bool hasAddr() const { return atomic != kFence; }
  bool hasData() const { return atomic == kPlain ? is_store : (atomic == kSc || atomic == kAmo || atomic == kSfence); }
  // Writes memory in program order when it commits (an SC only when it succeeds)
  bool writes() const { return atomic == kPlain ? is_store : (atomic == kSc || atomic == kAmo); }
  // Reads memory and writes back a value
  bool reads() const { return atomic == kPlain ? !is_store : (atomic == kLr || atomic == kAmo); }
  // Store-class exception causes: stores, SC and AMOs
  bool storeCause() const { return atomic == kPlain ? is_store : (atomic == kSc || atomic == kAmo); }
};

// Outcome an SC may have under the reservation rules
enum class ScRule { kMustFail, kMustSucceed, kEither };

struct Fault {
  bool exception = false;
  uint8_t cause = 0;
  uint64_t tval = 0;
  // An address out of range, and the tval reported instead when the operand waited in its entry
  bool out_of_range = false;
  uint64_t kept_tval = 0;
};

// An entry keeps VA bits 47:0 of a waiting operand. An access whose address is out of range reports
// those bits with 63:48 set to the inverse of bit 47 when translated and to ones when not, so that
// the value stays out of range. A part 1 that leaves the range behind an in-range part 0 reports
// its exact VA.
inline uint64_t keptTval(uint64_t access_va, bool translated) {
  constexpr uint64_t kKeptMask = (1ull << 48) - 1;
  bool ones = !translated || ((access_va >> 47) & 1) == 0;
  return (access_va & kKeptMask) | (ones ? ~kKeptMask : 0);
}

// Marks a fault as out of range, with its kept tval
inline void markOutOfRange(Fault& fault, uint64_t access_va, bool translated) {
  fault.out_of_range = true;
  fault.kept_tval = keptTval(access_va, translated);
}

// Physical address of one byte, for a test that translates
using Translator = std::function<uint64_t(uint64_t)>;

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

  void setTranslator(Translator translator) { translator_ = std::move(translator); }
  const Translator& translator() const { return translator_; }
  uint64_t physical(uint64_t va) const { return translator_ ? translator_(va) : va; }

  // Byte lane of an access of size bytes at va that holds the byte at addr (physical pa), or -1
  int laneOf(uint64_t va, int size, uint64_t addr, uint64_t pa) const {
    if (!translator_) {
      return addr >= va && addr < va + static_cast<uint64_t>(size) ? static_cast<int>(addr - va) : -1;
    }
    for (int lane = 0; lane < size; ++lane) {
      if (physical(va + static_cast<uint64_t>(lane)) == pa) {
        return lane;
      }
    }
    return -1;
  }

  // Exception of an access under the translation context
  // Fences and SFENCE.VMA never fault, atomics must be naturally aligned
  static Fault fault(const ProgramOp& op, const XlateCtx& ctx) {
    Fault out;
    if (op.atomic == kFence || op.atomic == kSfence) {
      return out;
    }
    uint64_t va = op.vaddr();
    out.tval = va;
    bool store = op.storeCause();
    // A load or store that crosses a doubleword is split, and atomics must be naturally aligned
    bool crosses = (va & 7) + static_cast<uint64_t>(op.size) > 8;
    bool misaligned = op.isAtomic() && (va & static_cast<uint64_t>(op.size - 1)) != 0;
    if (misaligned) {
      out.exception = true;
      out.cause = store ? CAUSE_STORE_MISALIGNED : CAUSE_LOAD_MISALIGNED;
      return out;
    }
    bool translated = ctx.mode != SATP_BARE;
    if (rangeFault(va, store, ctx, out)) {
      markOutOfRange(out, va, translated);
      return out;
    }
    // The second part of a split access starts at the next doubleword and is checked on its own
    if (crosses && !op.isAtomic()) {
      uint64_t second = (va & ~static_cast<uint64_t>(7)) + 8;
      if (rangeFault(second, store, ctx, out)) {
        out.tval = second;
        markOutOfRange(out, va, translated);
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
      uint64_t pa = physical(addr);
      uint8_t byte = memory_.read(pa);
      for (const ProgramOp* store : older_stores) {
        int lane = laneOf(store->vaddr(), store->size, addr, pa);
        if (lane >= 0) {
          byte = static_cast<uint8_t>(store->value >> (8 * lane));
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
      memory_.write(physical(va + i), static_cast<uint8_t>(store.value >> (8 * i)));
    }
  }

  uint64_t readRaw(uint64_t va, int size) const {
    uint64_t raw = 0;
    for (int i = 0; i < size; ++i) {
      raw |= static_cast<uint64_t>(memory_.read(physical(va + i))) << (8 * i);
    }
    return raw;
  }

  // Value an AMO writes, from the old memory bytes and its operand, both of its size
  static uint64_t amoResult(uint8_t amo, int size, uint64_t old_raw, uint64_t operand) {
    uint64_t mask = size == 8 ? ~0ull : (1ull << (8 * size)) - 1;
    uint64_t a = old_raw & mask;
    uint64_t b = operand & mask;
    int64_t sa = static_cast<int64_t>(extend(a, size, false));
    int64_t sb = static_cast<int64_t>(extend(b, size, false));
    uint64_t out = 0;
    switch (amo) {
      case AMO_SWAP:
        out = b;
        break;
      case AMO_ADD:
        out = a + b;
        break;
      case AMO_XOR:
        out = a ^ b;
        break;
      case AMO_AND:
        out = a & b;
        break;
      case AMO_OR:
        out = a | b;
        break;
      case AMO_MIN:
        out = sa < sb ? a : b;
        break;
      case AMO_MAX:
        out = sa > sb ? a : b;
        break;
      case AMO_MINU:
        out = a < b ? a : b;
        break;
      case AMO_MAXU:
        out = a > b ? a : b;
        break;
      default:
        out = a;
        break;
    }
    return out & mask;
  }

  // LR and AMOs perform at commit and give rd, the old value sign-extended
  uint64_t performAtomic(const ProgramOp& op) {
    uint64_t va = op.vaddr();
    uint64_t old_raw = readRaw(va, op.size);
    if (op.atomic == kLr) {
      reservation_valid_ = true;
      reservation_certain_ = true;
      reservation_va_ = physical(va);
      lr_written_back_ = false;
    } else if (op.atomic == kAmo) {
      ProgramOp write = op;
      write.value = amoResult(op.amo, op.size, old_raw, op.value);
      commitStore(write);
    }
    return extend(old_raw, op.size, false);
  }

  // The reservation granule is the line, and a possible eviction makes the reservation uncertain
  ScRule scRule(const ProgramOp& op) const {
    if (!reservation_valid_ || (physical(op.vaddr()) >> 6) != (reservation_va_ >> 6)) {
      return ScRule::kMustFail;
    }
    return reservation_certain_ ? ScRule::kMustSucceed : ScRule::kEither;
  }

  // An SC clears the reservation whatever its outcome
  void performSc(const ProgramOp& op, bool success) {
    if (success) {
      commitStore(op);
    }
    reservation_valid_ = false;
  }

  // Cluster requests after an LR. A Get for another line of the reserved line's set may evict it. A
  // PutM of the reserved line, or a Get for it without a shared copy, shows that it was evicted,
  // which clears the reservation once the LR has written back and may have cleared it before.
  void noteLineRequest(uint8_t op, bool holds_shared, uint64_t line_addr) {
    if (!reservation_valid_) {
      return;
    }
    uint64_t reserved = reservation_va_ >> 6;
    if (line_addr == reserved && (op == REQ_PUT_M || !holds_shared)) {
      if (lr_written_back_) {
        reservation_valid_ = false;
      } else {
        reservation_certain_ = false;
      }
    } else if (line_addr != reserved && (line_addr % 64) == (reserved % 64)) {
      reservation_certain_ = false;
    }
  }

  void noteLrWriteback() { lr_written_back_ = true; }

  bool reservationValid() const { return reservation_valid_; }

 private:
  Memory memory_;
  Translator translator_;
  bool reservation_valid_ = false;
  bool reservation_certain_ = false;
  uint64_t reservation_va_ = 0;
  bool lr_written_back_ = false;
};

}  // namespace rdl
