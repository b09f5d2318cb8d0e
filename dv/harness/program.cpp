// Op streams: random generator and kernel traces
#include "program.h"

#include <fstream>
#include <set>
#include <sstream>

namespace rdl {

ProgramOp Generator::next(int64_t seq) {
  ProgramOp op;
  op.seq = seq;
  op.pc = 0x80001000ull + static_cast<uint64_t>(seq) * 4;
  op.is_store = chance(config_.store_prob);

  // Size by weight
  int total = 0;
  for (int weight : config_.size_weights) {
    total += weight;
  }
  int draw = static_cast<int>(pick(static_cast<uint64_t>(total)));
  int log2 = 0;
  while (draw >= config_.size_weights[log2]) {
    draw -= config_.size_weights[log2];
    ++log2;
  }
  op.size = 1 << log2;
  op.is_unsigned = !op.is_store && op.size < 8 && chance(0.5);

  // Address: naturally aligned unless a fault is wanted
  uint64_t line = config_.lines[pick(config_.lines.size())];
  uint64_t dw = pick(static_cast<uint64_t>(config_.dw_per_line));
  uint64_t within = pick(static_cast<uint64_t>(8 / op.size)) * static_cast<uint64_t>(op.size);
  uint64_t va = line + dw * 8 + within;
  if (chance(config_.misaligned_prob)) {
    if (op.size == 1) {
      op.size = 2;
    }
    uint64_t last_start = 8 - static_cast<uint64_t>(op.size);
    va = line + dw * 8 + last_start + 1 + pick(static_cast<uint64_t>(op.size) - 1);
  } else if (chance(config_.access_fault_prob)) {
    static const uint64_t kHigh[] = {0x0000010000000000ull, 0x0000800000000000ull, 0xffffffff80000000ull,
                                     0x8000000000000000ull};
    va = kHigh[pick(4)] + (va & 0xfff);
  }

  // Atomics are naturally aligned unless a fault is wanted, and most SCs pair with the last LR
  if (config_.atomic_prob > 0.0 && chance(config_.atomic_prob)) {
    static const AtomicKind kKinds[] = {kLr, kSc, kAmo, kAmo};
    op.atomic = kKinds[pick(4)];
    op.is_store = false;
    op.is_unsigned = false;
    op.size = chance(0.5) ? 8 : 4;
    op.amo = static_cast<uint8_t>(pick(9));
    op.aq = chance(0.3);
    op.rl = chance(0.3);
    va = line + dw * 8 + (op.size == 4 ? 4 * pick(2) : 0);
    if (op.atomic == kSc && lr_seen_ && chance(config_.sc_pair_prob)) {
      va = lr_va_;
      op.size = lr_size_;
    }
    if (chance(config_.misaligned_prob)) {
      va += static_cast<uint64_t>(1 + pick(static_cast<uint64_t>(op.size) - 1));
    }
    if (op.atomic == kLr) {
      lr_seen_ = true;
      lr_va_ = va;
      lr_size_ = op.size;
    }
  } else if (config_.fence_prob > 0.0 && chance(config_.fence_prob)) {
    op.atomic = chance(0.8) ? kFence : kSfence;
    op.is_store = false;
    op.is_unsigned = false;
    op.size = 8;
    if (op.atomic == kFence) {
      op.fence_tso = chance(0.2);
      op.fence_pred = op.fence_tso ? (kFenceR | kFenceW) : static_cast<uint8_t>(1 + pick(15));
      op.fence_succ = op.fence_tso ? (kFenceR | kFenceW) : static_cast<uint8_t>(1 + pick(15));
    } else {
      op.fence_pred = static_cast<uint8_t>(pick(4));
    }
  }

  op.offset = op.atomic == kSfence ? 0 : static_cast<int32_t>(pick(4096)) - 2048;
  op.base = va - static_cast<uint64_t>(static_cast<int64_t>(op.offset));
  op.value = rng_();

  // Dependencies on recent loads
  if (!recent_loads_.empty() && chance(config_.dep_prob)) {
    op.dep_base = recent_loads_[pick(recent_loads_.size())];
  }
  if (op.atomic == kFence) {
    op.dep_base = -1;
  }
  if (op.hasData() && !recent_loads_.empty() && chance(config_.dep_prob)) {
    op.dep_data = recent_loads_[pick(recent_loads_.size())];
  }
  if (op.reads() || op.atomic == kSc) {
    recent_loads_.push_back(seq);
    if (recent_loads_.size() > 8) {
      recent_loads_.erase(recent_loads_.begin());
    }
  }
  return op;
}

std::vector<ProgramOp> Generator::program(int count) {
  std::vector<ProgramOp> ops;
  recent_loads_.clear();
  lr_seen_ = false;
  for (int i = 0; i < count; ++i) {
    ops.push_back(next(i));
  }
  return ops;
}

std::vector<uint64_t> spreadLines(uint64_t base, int count, uint64_t stride) {
  std::vector<uint64_t> lines;
  for (int i = 0; i < count; ++i) {
    lines.push_back(base + static_cast<uint64_t>(i) * stride);
  }
  return lines;
}

const char* insnClassName(int cls) {
  static const char* const kNames[kInsnClassCount] = {"alu", "branch", "mul", "div", "mem", "system"};
  return cls >= 0 && cls < kInsnClassCount ? kNames[cls] : "none";
}

std::string readTrace(const std::string& path, Trace& trace) {
  std::ifstream in(path);
  if (!in) {
    return "cannot open " + path;
  }
  std::string line;
  int number = 0;
  bool ended = false;
  bool mem_insn_open = false;
  std::set<size_t> amo_operands;
  while (std::getline(in, line)) {
    ++number;

    // Atomic outcomes ride in comments after their op
    if (line.rfind("# amo ", 0) == 0 || line.rfind("# sc_fail ", 0) == 0 || line.rfind("# fence.tso ", 0) == 0) {
      std::istringstream fields(line.substr(2));
      std::string tag;
      size_t seq = 0;
      fields >> tag >> seq;
      if (!fields || seq >= trace.ops.size()) {
        return path + ":" + std::to_string(number) + ": bad " + tag + " comment";
      }
      ProgramOp& op = trace.ops[seq];
      if (tag == "sc_fail" || tag == "fence.tso") {
        if (op.atomic != (tag == "sc_fail" ? kSc : kFence)) {
          return path + ":" + std::to_string(number) + ": " + tag + " comment names another kind of op";
        }
        op.trace_sc_fail = tag == "sc_fail";
        op.fence_tso = tag == "fence.tso";
        continue;
      }
      std::string operand;
      fields >> operand;
      if (op.atomic != kAmo || operand.rfind("rs2=", 0) != 0) {
        return path + ":" + std::to_string(number) + ": amo comment does not follow an AMO";
      }
      op.value = std::stoull(operand.substr(4), nullptr, 16);
      amo_operands.insert(seq);
      continue;
    }
    if (line.empty() || line[0] == '#') {
      continue;
    }
    std::istringstream fields(line);
    std::string record;
    fields >> record;
    std::string where = path + ":" + std::to_string(number) + ": ";
    if (ended) {
      return where + "record after end";
    }
    if (mem_insn_open && record != "op") {
      return where + "mem instruction without its op record";
    }
    if (record == "insn") {
      std::string pc, cls;
      int rd = -1, rs1 = -1, rs2 = -1;
      fields >> pc >> cls >> rd >> rs1 >> rs2;
      if (!fields || rd < 0 || rd > 31 || rs1 < 0 || rs1 > 31 || rs2 < 0 || rs2 > 31) {
        return where + "bad insn record";
      }
      CoreInsn insn;
      insn.pc = std::stoull(pc, nullptr, 16);
      insn.rd = static_cast<uint8_t>(rd);
      insn.rs1 = static_cast<uint8_t>(rs1);
      insn.rs2 = static_cast<uint8_t>(rs2);
      int found = kInsnClassCount;
      for (int n = 0; n < kInsnClassCount; ++n) {
        found = cls == insnClassName(n) ? n : found;
      }
      if (found == kInsnClassCount) {
        return where + "instruction class " + cls + " has no latency in the core model";
      }
      insn.cls = static_cast<InsnClass>(found);
      mem_insn_open = insn.cls == kInsnMem;
      if (mem_insn_open) {
        insn.op = static_cast<int64_t>(trace.ops.size());
      }
      trace.insns.push_back(insn);
    } else if (record == "mem") {
      std::string addr_text;
      std::string bytes_text;
      fields >> addr_text >> bytes_text;
      if (!fields || bytes_text.size() != 16) {
        return where + "bad mem record";
      }
      trace.memory.writeDouble(std::stoull(addr_text, nullptr, 16), std::stoull(bytes_text, nullptr, 16));
    } else if (record == "op") {
      std::string pc, kind, vaddr, base, value;
      int64_t seq = 0, dep_base = 0, dep_data = 0;
      int size = 0, is_unsigned = 0, offset = 0;
      fields >> seq >> pc >> kind >> size >> is_unsigned >> vaddr >> base >> offset >> value >> dep_base >> dep_data;
      if (!fields) {
        return where + "bad op record";
      }
      static const char* const kAmoKinds[] = {"amo_swap", "amo_add", "amo_xor", "amo_and", "amo_or",
                                              "amo_min",  "amo_max", "amo_minu", "amo_maxu"};
      if (seq != static_cast<int64_t>(trace.ops.size())) {
        return where + "seq out of order";
      }
      bool paired = mem_insn_open && trace.insns.back().pc == std::stoull(pc, nullptr, 16);
      if (!trace.insns.empty() && !paired) {
        return where + "op record without a mem instruction of its pc before it";
      }
      mem_insn_open = false;
      ProgramOp op;
      op.seq = seq;
      op.pc = std::stoull(pc, nullptr, 16);
      op.is_store = kind == "st";
      op.size = size;
      op.is_unsigned = is_unsigned != 0;
      op.base = std::stoull(base, nullptr, 16);
      op.offset = offset;
      op.value = std::stoull(value, nullptr, 16);
      op.dep_base = dep_base;
      op.dep_data = dep_data;
      if (kind == "lr") {
        op.atomic = kLr;
      } else if (kind == "sc") {
        op.atomic = kSc;
        op.has_trace_sc = true;
      } else if (kind == "fence") {
        // The value field holds the sets, predecessor in the high digit
        op.atomic = kFence;
        op.fence_pred = static_cast<uint8_t>((op.value >> 4) & 0xf);
        op.fence_succ = static_cast<uint8_t>(op.value & 0xf);
        op.size = 8;
        op.dep_base = -1;
      } else if (kind.rfind("amo_", 0) == 0) {
        op.atomic = kAmo;
        for (uint8_t amo = 0; amo < 9; ++amo) {
          if (kind == kAmoKinds[amo]) {
            op.amo = amo;
          }
        }
        if (kind != kAmoKinds[op.amo]) {
          return where + "unknown op kind " + kind;
        }
        op.has_trace_rd = true;
        op.trace_rd = op.value;
      } else if (kind != "ld" && kind != "st") {
        return where + "unknown op kind " + kind;
      }
      op.has_value = op.atomic == kPlain ? !op.is_store : op.atomic == kLr;
      if (op.hasAddr() && op.vaddr() != std::stoull(vaddr, nullptr, 16)) {
        return where + "base + offset differs from vaddr";
      }
      if (op.hasAddr() && size != 1 && size != 2 && size != 4 && size != 8) {
        return where + "bad size";
      }
      if (op.atomic == kPlain ? !op.is_store : op.atomic == kLr) {
        ++trace.loads;
      }
      trace.ops.push_back(op);
    } else if (record == "end") {
      size_t count = 0;
      size_t insns = 0;
      fields >> count;
      if (count != trace.ops.size()) {
        return where + "end count differs from the op records";
      }
      if (fields >> insns ? insns != trace.insns.size() : !trace.insns.empty()) {
        return where + "end count differs from the insn records";
      }
      ended = true;
    } else {
      return where + "unknown record " + record;
    }
  }
  if (!ended) {
    return path + ": no end record";
  }
  size_t mem_insns = 0;
  for (const CoreInsn& insn : trace.insns) {
    mem_insns += insn.cls == kInsnMem ? 1 : 0;
  }
  if (!trace.insns.empty() && mem_insns != trace.ops.size()) {
    return path + ": " + std::to_string(mem_insns) + " mem instructions for " + std::to_string(trace.ops.size()) +
           " op records";
  }
  for (const ProgramOp& op : trace.ops) {
    if (op.atomic == kAmo && amo_operands.count(static_cast<size_t>(op.seq)) == 0) {
      return path + ": AMO " + std::to_string(op.seq) + " has no amo comment with its operand";
    }
  }
  return "";
}

}  // namespace rdl
