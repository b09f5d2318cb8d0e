// Port structures of rdl_top
#pragma once

#include <array>
#include <cstdint>

#include "bits.h"

namespace rdl {

// Widths from rdl_pkg
constexpr int kXlen = 64;
constexpr int kRobTagWidth = 7;
constexpr int kOffsetWidth = 12;
constexpr int kCauseWidth = 4;
constexpr int kQueuePtrWidth = 6;
constexpr int kLqIndexWidth = 5;
constexpr int kSqIndexWidth = 5;
constexpr int kLqDepth = 32;
constexpr int kSqDepth = 24;
constexpr int kCsrAddrWidth = 12;
constexpr int kLineAddrWidth = 34;
constexpr int kBeatWidth = 256;
constexpr int kBeatBytes = 32;
constexpr int kLineBytes = 64;
constexpr int kTxnIdWidth = 4;
constexpr int kAsidWidth = 16;
constexpr int kVpnWidth = 36;
constexpr int kRobTags = 1 << kRobTagWidth;
constexpr int kTxnVictimBase = 8;

// Operand issue and writeback slots; slot 2 feeds the load pipe and takes plain loads only
constexpr int kAddrSlots = 3;
constexpr int kWbSlots = 3;
constexpr int kLoadSlot = 2;
constexpr int kDispatchSlots = 2;
constexpr int kRetireSlots = 2;

// Opcode fields
enum MemOp : uint8_t { MEM_LOAD = 0, MEM_STORE = 1, MEM_LR = 2, MEM_SC = 3, MEM_AMO = 4, MEM_FENCE = 5, MEM_SFENCE = 6 };

enum Cause : uint8_t {
  CAUSE_LOAD_MISALIGNED = 4,
  CAUSE_LOAD_ACCESS = 5,
  CAUSE_STORE_MISALIGNED = 6,
  CAUSE_STORE_ACCESS = 7,
  CAUSE_LOAD_PAGE = 13,
  CAUSE_STORE_PAGE = 15
};

enum Queue : uint8_t { QUEUE_LQ = 0, QUEUE_SQ = 1 };

enum ReqOp : uint8_t { REQ_GET_S = 0, REQ_GET_M = 1, REQ_PUT_M = 2 };
enum RespOp : uint8_t { RESP_GRANT_S = 0, RESP_GRANT_E = 1, RESP_GRANT_M = 2, RESP_GRANT_M_CLEAN = 3, RESP_PUT_ACK = 4 };
enum SnoopOp : uint8_t { SNOOP_INV = 0, SNOOP_SHARED = 1 };
enum SrespOp : uint8_t { SRESP_SNOOP_ACK = 0, SRESP_SNOOP_ACK_DATA = 1, SRESP_GRANT_ACK = 2 };

enum Priv : uint8_t { PRIV_USER = 0, PRIV_SUPERVISOR = 1, PRIV_MACHINE = 3 };
enum SatpMode : uint8_t { SATP_BARE = 0, SATP_SV39 = 8, SATP_SV48 = 9 };

struct MemOpcode {
  uint8_t op = MEM_LOAD;
  uint8_t size = 3;  // log2 of bytes
  bool is_unsigned = false;
  uint8_t amo = 0;
  bool aq = false;
  bool rl = false;
  uint8_t fence_pred = 0;
  uint8_t fence_succ = 0;
  static constexpr int kWidth = 3 + 2 + 1 + 4 + 1 + 1 + 4 + 4;
};

struct DispatchOp {
  uint8_t rob_tag = 0;
  uint64_t pc = 0;
  MemOpcode opcode;
  static constexpr int kWidth = kRobTagWidth + kXlen + MemOpcode::kWidth;
};

struct AddrIssue {
  uint8_t target = QUEUE_LQ;
  uint8_t index = 0;  // queue pointer with wrap bit
  uint64_t base = 0;
  uint16_t offset = 0;  // 12-bit two's complement
  static constexpr int kWidth = 1 + kQueuePtrWidth + kXlen + kOffsetWidth;
};

struct DataIssue {
  uint8_t index = 0;
  uint64_t data = 0;
  static constexpr int kWidth = 6 + kXlen;
};

struct Writeback {
  uint8_t rob_tag = 0;
  bool exception = false;
  uint8_t cause = 0;
  uint64_t data = 0;
  static constexpr int kWidth = kRobTagWidth + 1 + kCauseWidth + kXlen;
};

struct RetireOp {
  bool lq_valid = false;
  uint8_t lq_index = 0;
  bool sq_valid = false;
  uint8_t sq_index = 0;
  static constexpr int kWidth = 1 + 6 + 1 + 6;
};

struct RetireStatus {
  uint8_t ready_index = 0;
  bool replay_valid = false;
  uint8_t replay_index = 0;
  uint8_t replay_rob_tag = 0;
  static constexpr int kWidth = 6 + 1 + 6 + kRobTagWidth;
};

struct Flush {
  uint8_t lq_index = 0;
  uint8_t sq_index = 0;
  static constexpr int kWidth = 12;
};

struct XlateCtx {
  uint8_t priv = PRIV_MACHINE;
  uint8_t mode = SATP_BARE;
  uint16_t asid = 0;
  bool sum = false;
  bool mxr = false;
  static constexpr int kWidth = 2 + 4 + kAsidWidth + 1 + 1;
};

struct CsrReq {
  bool write = false;
  uint16_t addr = 0;
  uint64_t wdata = 0;
  static constexpr int kWidth = 1 + kCsrAddrWidth + kXlen;
};

struct CsrResp {
  bool error = false;
  uint64_t rdata = 0;
  static constexpr int kWidth = 1 + kXlen;
};

struct WalkReq {
  uint64_t vpn = 0;
  bool is_store = false;
  static constexpr int kWidth = kVpnWidth + 1;
};

struct WalkResp {
  uint64_t pte = 0;
  uint8_t level = 0;
  bool page_fault = false;
  bool access_fault = false;
  static constexpr int kWidth = kXlen + 2 + 1 + 1;
};

using Beat = std::array<uint8_t, kBeatBytes>;

struct ClusterReq {
  uint8_t op = 0;
  bool holds_shared = false;
  uint8_t txn_id = 0;
  uint64_t line_addr = 0;
  uint8_t beat = 0;
  Beat data{};
  static constexpr int kWidth = 2 + 1 + kTxnIdWidth + kLineAddrWidth + 1 + kBeatWidth;
};

struct ClusterResp {
  uint8_t op = 0;
  uint8_t txn_id = 0;
  uint8_t beat = 0;
  Beat data{};
  static constexpr int kWidth = 3 + kTxnIdWidth + 1 + kBeatWidth;
};

struct ClusterSnoop {
  uint8_t op = 0;
  uint64_t line_addr = 0;
  static constexpr int kWidth = 1 + kLineAddrWidth;
};

struct ClusterSresp {
  uint8_t op = 0;
  uint8_t txn_id = 0;
  uint64_t line_addr = 0;
  uint8_t beat = 0;
  Beat data{};
  static constexpr int kWidth = 2 + kTxnIdWidth + kLineAddrWidth + 1 + kBeatWidth;
};

// Struct packing
Bits pack(const MemOpcode& value);
Bits pack(const DispatchOp& value);
Bits pack(const AddrIssue& value);
Bits pack(const DataIssue& value);
Bits pack(const RetireOp& value);
Bits pack(const Flush& value);
Bits pack(const XlateCtx& value);
Bits pack(const CsrReq& value);
Bits pack(const WalkResp& value);
Bits pack(const ClusterResp& value);
Bits pack(const ClusterSnoop& value);

Writeback unpackWriteback(const Bits& bits);
RetireStatus unpackRetireStatus(const Bits& bits);
CsrResp unpackCsrResp(const Bits& bits);
WalkReq unpackWalkReq(const Bits& bits);
ClusterReq unpackClusterReq(const Bits& bits);
ClusterSresp unpackClusterSresp(const Bits& bits);
MemOpcode unpackMemOpcode(const Bits& bits);
DispatchOp unpackDispatchOp(const Bits& bits);

// Packed arrays: element i sits at bits [i*W +: W]
template <typename T>
Bits packArray(const T* values, int count) {
  Bits out(T::kWidth * count);
  for (int i = 0; i < count; ++i) {
    out.setBits(i * T::kWidth, pack(values[i]));
  }
  return out;
}

// Valid bits of a slot array, slot n at bit n
template <int N>
uint32_t validMask(const bool (&valid)[N]) {
  uint32_t mask = 0;
  for (int i = 0; i < N; ++i) {
    mask |= valid[i] ? 1u << i : 0u;
  }
  return mask;
}

// Queue pointer helpers
inline uint8_t ptrWrap(uint8_t ptr, int width) { return (ptr >> width) & 1; }
inline uint8_t ptrIndex(uint8_t ptr, int width) { return ptr & ((1 << width) - 1); }

inline uint8_t ptrAdd(uint8_t ptr, int count, int depth, int width) {
  int index = ptrIndex(ptr, width) + count;
  uint8_t wrap = ptrWrap(ptr, width);
  while (index >= depth) {
    index -= depth;
    wrap ^= 1;
  }
  return static_cast<uint8_t>((wrap << width) | index);
}

// Equal indices with different wraps are a full queue apart, so the first is older
inline bool ptrOlder(uint8_t a, uint8_t b, int width) {
  if (ptrWrap(a, width) == ptrWrap(b, width)) {
    return ptrIndex(a, width) < ptrIndex(b, width);
  }
  return ptrIndex(a, width) >= ptrIndex(b, width);
}

inline uint8_t lqAdd(uint8_t ptr, int count) { return ptrAdd(ptr, count, kLqDepth, kLqIndexWidth); }
inline uint8_t sqAdd(uint8_t ptr, int count) { return ptrAdd(ptr, count, kSqDepth, kSqIndexWidth); }
inline bool lqOlder(uint8_t a, uint8_t b) { return ptrOlder(a, b, kLqIndexWidth); }
inline bool sqOlder(uint8_t a, uint8_t b) { return ptrOlder(a, b, kSqIndexWidth); }

}  // namespace rdl
