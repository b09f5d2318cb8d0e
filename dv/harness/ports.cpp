// Port structure packing
#include "ports.h"

#include <stdexcept>

namespace rdl {

namespace {

void packBeat(Packer& packer, const Beat& data) {
  Bits bits(kBeatWidth);
  for (int i = 0; i < kBeatBytes; ++i) {
    bits.set(i * 8, 8, data[i]);
  }
  packer.field(bits);
}

Beat unpackBeat(Unpacker& unpacker) {
  Bits bits = unpacker.wide(kBeatWidth);
  Beat data{};
  for (int i = 0; i < kBeatBytes; ++i) {
    data[i] = static_cast<uint8_t>(bits.get(i * 8, 8));
  }
  return data;
}

const Bits& finish(const Packer& packer) {
  if (!packer.complete()) {
    throw std::logic_error("packed struct width mismatch");
  }
  return packer.bits();
}

void finish(const Unpacker& unpacker) {
  if (!unpacker.complete()) {
    throw std::logic_error("unpacked struct width mismatch");
  }
}

}  // namespace

Bits pack(const MemOpcode& value) {
  Packer packer(MemOpcode::kWidth);
  packer.field(3, value.op)
      .field(2, value.size)
      .field(1, value.is_unsigned)
      .field(4, value.amo)
      .field(1, value.aq)
      .field(1, value.rl)
      .field(4, value.fence_pred)
      .field(4, value.fence_succ);
  return finish(packer);
}

MemOpcode unpackMemOpcode(const Bits& bits) {
  Unpacker unpacker(bits);
  MemOpcode value;
  value.op = unpacker.field(3);
  value.size = unpacker.field(2);
  value.is_unsigned = unpacker.field(1);
  value.amo = unpacker.field(4);
  value.aq = unpacker.field(1);
  value.rl = unpacker.field(1);
  value.fence_pred = unpacker.field(4);
  value.fence_succ = unpacker.field(4);
  finish(unpacker);
  return value;
}

Bits pack(const DispatchOp& value) {
  Packer packer(DispatchOp::kWidth);
  packer.field(kRobTagWidth, value.rob_tag).field(kXlen, value.pc).field(pack(value.opcode));
  return finish(packer);
}

DispatchOp unpackDispatchOp(const Bits& bits) {
  Unpacker unpacker(bits);
  DispatchOp value;
  value.rob_tag = unpacker.field(kRobTagWidth);
  value.pc = unpacker.field(kXlen);
  value.opcode = unpackMemOpcode(unpacker.wide(MemOpcode::kWidth));
  finish(unpacker);
  return value;
}

Bits pack(const AddrIssue& value) {
  Packer packer(AddrIssue::kWidth);
  packer.field(1, value.target)
      .field(kQueuePtrWidth, value.index)
      .field(kXlen, value.base)
      .field(kOffsetWidth, value.offset);
  return finish(packer);
}

Bits pack(const DataIssue& value) {
  Packer packer(DataIssue::kWidth);
  packer.field(6, value.index).field(kXlen, value.data);
  return finish(packer);
}

Bits pack(const RetireOp& value) {
  Packer packer(RetireOp::kWidth);
  packer.field(1, value.lq_valid).field(6, value.lq_index).field(1, value.sq_valid).field(6, value.sq_index);
  return finish(packer);
}

Bits pack(const Flush& value) {
  Packer packer(Flush::kWidth);
  packer.field(6, value.lq_index).field(6, value.sq_index);
  return finish(packer);
}

Bits pack(const XlateCtx& value) {
  Packer packer(XlateCtx::kWidth);
  packer.field(2, value.priv).field(4, value.mode).field(kAsidWidth, value.asid).field(1, value.sum).field(1, value.mxr);
  return finish(packer);
}

Bits pack(const CsrReq& value) {
  Packer packer(CsrReq::kWidth);
  packer.field(1, value.write).field(kCsrAddrWidth, value.addr).field(kXlen, value.wdata);
  return finish(packer);
}

Bits pack(const WalkResp& value) {
  Packer packer(WalkResp::kWidth);
  packer.field(kXlen, value.pte).field(2, value.level).field(1, value.page_fault).field(1, value.access_fault);
  return finish(packer);
}

Bits pack(const ClusterResp& value) {
  Packer packer(ClusterResp::kWidth);
  packer.field(3, value.op).field(kTxnIdWidth, value.txn_id).field(1, value.beat);
  packBeat(packer, value.data);
  return finish(packer);
}

Bits pack(const ClusterSnoop& value) {
  Packer packer(ClusterSnoop::kWidth);
  packer.field(1, value.op).field(kLineAddrWidth, value.line_addr);
  return finish(packer);
}

Writeback unpackWriteback(const Bits& bits) {
  Unpacker unpacker(bits);
  Writeback value;
  value.rob_tag = unpacker.field(kRobTagWidth);
  value.exception = unpacker.field(1);
  value.cause = unpacker.field(kCauseWidth);
  value.data = unpacker.field(kXlen);
  finish(unpacker);
  return value;
}

RetireStatus unpackRetireStatus(const Bits& bits) {
  Unpacker unpacker(bits);
  RetireStatus value;
  value.ready_index = unpacker.field(6);
  value.replay_valid = unpacker.field(1);
  value.replay_index = unpacker.field(6);
  value.replay_rob_tag = unpacker.field(kRobTagWidth);
  finish(unpacker);
  return value;
}

CsrResp unpackCsrResp(const Bits& bits) {
  Unpacker unpacker(bits);
  CsrResp value;
  value.error = unpacker.field(1);
  value.rdata = unpacker.field(kXlen);
  finish(unpacker);
  return value;
}

WalkReq unpackWalkReq(const Bits& bits) {
  Unpacker unpacker(bits);
  WalkReq value;
  value.vpn = unpacker.field(kVpnWidth);
  value.is_store = unpacker.field(1);
  finish(unpacker);
  return value;
}

ClusterReq unpackClusterReq(const Bits& bits) {
  Unpacker unpacker(bits);
  ClusterReq value;
  value.op = unpacker.field(2);
  value.holds_shared = unpacker.field(1);
  value.txn_id = unpacker.field(kTxnIdWidth);
  value.line_addr = unpacker.field(kLineAddrWidth);
  value.beat = unpacker.field(1);
  value.data = unpackBeat(unpacker);
  finish(unpacker);
  return value;
}

ClusterSresp unpackClusterSresp(const Bits& bits) {
  Unpacker unpacker(bits);
  ClusterSresp value;
  value.op = unpacker.field(2);
  value.txn_id = unpacker.field(kTxnIdWidth);
  value.line_addr = unpacker.field(kLineAddrWidth);
  value.beat = unpacker.field(1);
  value.data = unpackBeat(unpacker);
  finish(unpacker);
  return value;
}

}  // namespace rdl
