// Reference translation and PMP
#include "xlate_model.h"

#include <algorithm>

namespace rdl {

namespace {

uint8_t pmpMode(uint8_t cfg) { return (cfg >> 3) & 3; }

uint8_t accessCause(Access type, bool page) {
  if (type == Access::kLoad) {
    return page ? CAUSE_LOAD_PAGE : CAUSE_LOAD_ACCESS;
  }
  return page ? CAUSE_STORE_PAGE : CAUSE_STORE_ACCESS;
}

}  // namespace

void PmpModel::reset() {
  for (int i = 0; i < kPmpEntries; ++i) {
    cfg_[i] = 0;
    addr_[i] = 0;
  }
}

bool PmpModel::owns(uint16_t addr) const {
  return addr == kCsrPmpCfg0 || addr == kCsrPmpCfg2 || (addr >= kCsrPmpAddr0 && addr < kCsrPmpAddr0 + kPmpEntries);
}

// With a granule of 8 bytes, bit 0 of pmpaddr reads as zero in OFF and TOR mode
uint64_t PmpModel::readAddr(int entry) const {
  uint64_t value = addr_[entry];
  if (pmpMode(cfg_[entry]) != 3) {
    value &= ~1ull;
  }
  return value;
}

uint64_t PmpModel::readCfg(uint16_t addr) const {
  int first = addr == kCsrPmpCfg0 ? 0 : 8;
  uint64_t value = 0;
  for (int i = 0; i < 8; ++i) {
    value |= static_cast<uint64_t>(cfg_[first + i]) << (8 * i);
  }
  return value;
}

bool PmpModel::addrLocked(int entry) const {
  if (locked(entry)) {
    return true;
  }
  return entry + 1 < kPmpEntries && locked(entry + 1) && pmpMode(cfg_[entry + 1]) == 1;
}

// Reserved bits 6:5 read as zero, NA4 is stored as OFF, and W without R is stored without W
void PmpModel::writeCfgByte(int entry, uint8_t value) {
  if (locked(entry)) {
    return;
  }
  value &= 0x9f;
  if (pmpMode(value) == 2) {
    value &= static_cast<uint8_t>(~0x18);
  }
  if ((value & kPmpW) != 0 && (value & kPmpR) == 0) {
    value &= static_cast<uint8_t>(~kPmpW);
  }
  cfg_[entry] = value;
}

uint64_t PmpModel::access(const CsrReq& req) {
  uint64_t old = 0;
  if (req.addr == kCsrPmpCfg0 || req.addr == kCsrPmpCfg2) {
    old = readCfg(req.addr);
    if (req.write) {
      int first = req.addr == kCsrPmpCfg0 ? 0 : 8;
      for (int i = 0; i < 8; ++i) {
        writeCfgByte(first + i, static_cast<uint8_t>(req.wdata >> (8 * i)));
      }
    }
  } else {
    int entry = req.addr - kCsrPmpAddr0;
    old = readAddr(entry);
    if (req.write && !addrLocked(entry)) {
      addr_[entry] = req.wdata & kPmpAddrMask;
    }
  }
  return old;
}

bool PmpModel::allows(uint64_t pa, int size, uint8_t priv, Access type) const {
  for (int i = 0; i < kPmpEntries; ++i) {
    uint8_t mode = pmpMode(cfg_[i]);
    uint64_t low = 0;
    uint64_t high = 0;
    if (mode == 1) {
      low = i == 0 ? 0 : (addr_[i - 1] & ~1ull) << 2;
      high = (addr_[i] & ~1ull) << 2;
    } else if (mode == 3) {
      uint64_t ones = 0;
      while (ones < 38 && ((addr_[i] >> ones) & 1)) {
        ++ones;
      }
      uint64_t bytes = 8ull << ones;
      low = (addr_[i] << 2) & ~(bytes - 1);
      high = low + bytes;
    } else {
      continue;
    }

    // The lowest entry that holds any byte decides, and it must hold every byte
    uint64_t last = pa + static_cast<uint64_t>(size) - 1;
    bool any = pa < high && last >= low;
    if (!any) {
      continue;
    }
    if (pa < low || last >= high) {
      return false;
    }
    if (priv == PRIV_MACHINE && !locked(i)) {
      return true;
    }
    bool read = (cfg_[i] & kPmpR) != 0;
    bool write = (cfg_[i] & kPmpW) != 0;
    return type == Access::kLoad ? read : read && write;
  }
  return priv == PRIV_MACHINE;
}

void XlateModel::setContext(const XlateCtx& ctx, uint64_t root_ppn) {
  ctx_ = ctx;
  root_ppn_ = root_ppn;
  cache_.clear();
}

PartOutcome XlateModel::part(uint64_t va, int size, Access type) const {
  PartOutcome out;
  if (!translates()) {
    if ((va >> kPaddrWidth) != 0) {
      out.fault = true;
      out.out_of_range = true;
      out.cause = accessCause(type, false);
      return out;
    }
    out.pa = va;
  } else {
    int va_bits = ctx_.mode == SATP_SV39 ? 39 : 48;
    int64_t upper = static_cast<int64_t>(va) >> (va_bits - 1);
    if (upper != 0 && upper != -1) {
      out.fault = true;
      out.out_of_range = true;
      out.page_fault = true;
      out.cause = accessCause(type, true);
      return out;
    }
    WalkResult walk =
        walkTables(memory_, root_ppn_, modeLevels(ctx_.mode), (va >> kPageShift) & ((1ull << 36) - 1), &pmp_);
    if (walk.access_fault || walk.page_fault) {
      out.fault = true;
      out.page_fault = walk.page_fault;
      out.cause = accessCause(type, walk.page_fault);
      return out;
    }

    // Leaf permissions
    uint64_t pte = walk.pte;
    bool user_page = (pte & kPteU) != 0;
    bool allowed = true;
    if (ctx_.priv == PRIV_USER && !user_page) {
      allowed = false;
    }
    if (ctx_.priv == PRIV_SUPERVISOR && user_page && !ctx_.sum) {
      allowed = false;
    }
    bool readable = (pte & kPteR) != 0 || (ctx_.mxr && (pte & kPteX) != 0);
    bool writable = (pte & kPteW) != 0;
    if (type == Access::kLoad && !readable) {
      allowed = false;
    }
    if (type != Access::kLoad && !((pte & kPteR) != 0 && writable)) {
      allowed = false;
    }
    if ((pte & kPteA) == 0 || (type != Access::kLoad && (pte & kPteD) == 0)) {
      allowed = false;
    }
    if (!allowed) {
      out.fault = true;
      out.page_fault = true;
      out.cause = accessCause(type, true);
      return out;
    }

    // Leaf beyond the physical address width
    uint64_t ppn = ptePpn(pte);
    if ((ppn >> (kPaddrWidth - kPageShift)) != 0) {
      out.fault = true;
      out.cause = accessCause(type, false);
      return out;
    }
    uint64_t page_mask = levelBytes(walk.level) - 1;
    out.pa = ((ppn << kPageShift) & ~page_mask) | (va & page_mask);
  }

  if (!pmp_.allows(out.pa, size, ctx_.priv, type)) {
    out.fault = true;
    out.cause = accessCause(type, false);
  }
  return out;
}

Fault XlateModel::access(uint64_t va, int size, Access type, bool atomic) const {
  Fault out;
  if (atomic && (va & static_cast<uint64_t>(size - 1)) != 0) {
    out.exception = true;
    out.cause = type == Access::kLoad ? CAUSE_LOAD_MISALIGNED : CAUSE_STORE_MISALIGNED;
    out.tval = va;
    return out;
  }
  uint64_t boundary = (va & ~7ull) + 8;
  int first = static_cast<int>(std::min<uint64_t>(static_cast<uint64_t>(size), boundary - va));
  PartOutcome low = part(va, first, type);
  if (low.fault) {
    out.exception = true;
    out.cause = low.cause;
    out.tval = va;
    if (low.out_of_range) {
      markOutOfRange(out, va, translates());
    }
    return out;
  }
  if (first < size) {
    PartOutcome high = part(boundary, size - first, type);
    if (high.fault) {
      out.exception = true;
      out.cause = high.cause;
      out.tval = boundary;
    }
  }
  return out;
}

// LR is checked as a load, SC and AMOs as store-class accesses, and fences never fault
Fault XlateModel::fault(const ProgramOp& op) const {
  if (op.atomic == kFence || op.atomic == kSfence) {
    return Fault();
  }
  Access type = Access::kLoad;
  if (op.atomic == kSc || op.atomic == kAmo) {
    type = Access::kAmo;
  } else if (op.atomic == kPlain && op.is_store) {
    type = Access::kStore;
  }
  return access(op.vaddr(), op.size, type, op.isAtomic());
}

uint64_t XlateModel::physical(uint64_t va) const {
  if (!translates()) {
    return va;
  }
  uint64_t page = va >> kPageShift;
  if (caching_) {
    auto it = cache_.find(page);
    if (it != cache_.end()) {
      return it->second | (va & (kPageBytes - 1));
    }
  }
  uint64_t pa = va;
  WalkResult walk = walkTables(memory_, root_ppn_, modeLevels(ctx_.mode), page & ((1ull << 36) - 1));
  if (!walk.page_fault && !walk.access_fault) {
    uint64_t page_mask = levelBytes(walk.level) - 1;
    pa = ((ptePpn(walk.pte) << kPageShift) & ~page_mask) | (va & page_mask);
  }
  if (caching_) {
    cache_[page] = pa & ~(kPageBytes - 1);
  }
  return pa;
}

}  // namespace rdl
