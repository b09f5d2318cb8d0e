// Reference translation and PMP
#pragma once

#include <cstdint>
#include <unordered_map>

#include "memory.h"
#include "ports.h"
#include "ref_model.h"
#include "walker_model.h"

namespace rdl {

enum class Access { kLoad, kStore, kAmo };

constexpr int kPmpEntries = 16;
constexpr uint16_t kCsrPmpCfg0 = 0x3A0;
constexpr uint16_t kCsrPmpCfg2 = 0x3A2;
constexpr uint16_t kCsrPmpAddr0 = 0x3B0;

// pmpcfg fields
constexpr uint8_t kPmpR = 1u << 0;
constexpr uint8_t kPmpW = 1u << 1;
constexpr uint8_t kPmpX = 1u << 2;
constexpr uint8_t kPmpOff = 0u << 3;
constexpr uint8_t kPmpTor = 1u << 3;
constexpr uint8_t kPmpNapot = 3u << 3;
constexpr uint8_t kPmpL = 1u << 7;

// pmpaddr holds physical address bits 39:2
constexpr uint64_t kPmpAddrMask = (1ull << (kPaddrWidth - 2)) - 1;

// The LSU's 16 PMP entries with an 8-byte granule, as seen through the CSR port
class PmpModel {
 public:
  void reset();
  bool owns(uint16_t addr) const;
  // Returns the value before the access and applies a write
  uint64_t access(const CsrReq& req);
  uint64_t readAddr(int entry) const;
  uint64_t readCfg(uint16_t addr) const;

  // An access of size bytes at pa, which never crosses an 8-byte granule
  bool allows(uint64_t pa, int size, uint8_t priv, Access type) const;

  uint8_t cfg(int entry) const { return cfg_[entry]; }
  bool locked(int entry) const { return (cfg_[entry] & kPmpL) != 0; }

 private:
  bool addrLocked(int entry) const;
  void writeCfgByte(int entry, uint8_t value);

  uint8_t cfg_[kPmpEntries] = {};
  uint64_t addr_[kPmpEntries] = {};
};

struct PartOutcome {
  bool fault = false;
  uint8_t cause = 0;
  uint64_t pa = 0;
  bool page_fault = false;
  bool out_of_range = false;
};

// Translation context, page tables and PMP seen by the reference model
class XlateModel {
 public:
  explicit XlateModel(const Memory& memory) : memory_(memory) {}

  void setContext(const XlateCtx& ctx, uint64_t root_ppn);
  const XlateCtx& context() const { return ctx_; }
  uint64_t rootPpn() const { return root_ppn_; }
  bool translates() const { return ctx_.priv != PRIV_MACHINE && ctx_.mode != SATP_BARE; }
  PmpModel& pmp() { return pmp_; }
  const PmpModel& pmp() const { return pmp_; }

  // Translations are cached per page; a test that rewrites live PTEs turns the cache off
  void setCaching(bool caching) {
    caching_ = caching;
    cache_.clear();
  }

  // One part of an access, inside one doubleword
  PartOutcome part(uint64_t va, int size, Access type) const;

  // Whole access: alignment of atomics, the split at the 8-byte boundary, tval of the faulting part
  Fault access(uint64_t va, int size, Access type, bool atomic) const;
  Fault fault(const ProgramOp& op) const;

  // Physical address of a byte through the current tables, without permission checks
  uint64_t physical(uint64_t va) const;

 private:
  const Memory& memory_;
  XlateCtx ctx_;
  uint64_t root_ppn_ = 0;
  PmpModel pmp_;
  bool caching_ = true;
  mutable std::unordered_map<uint64_t, uint64_t> cache_;
};

}  // namespace rdl
