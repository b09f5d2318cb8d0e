// Core model: dispatch, operand issue, writeback and retire
#include "core_model.h"

#include <algorithm>
#include <sstream>

namespace rdl {

namespace {

std::string hex(uint64_t value) {
  std::ostringstream out;
  out << "0x" << std::hex << value;
  return out.str();
}

const char* kindName(const ProgramOp& op) {
  static const char* const kNames[] = {"", "lr", "sc", "amo", "fence", "sfence.vma"};
  if (op.atomic == kPlain) {
    return op.is_store ? "store" : "load";
  }
  return kNames[op.atomic];
}

uint8_t opcodeOf(const ProgramOp& op) {
  switch (op.atomic) {
    case kLr:
      return MEM_LR;
    case kSc:
      return MEM_SC;
    case kAmo:
      return MEM_AMO;
    case kFence:
      return MEM_FENCE;
    case kSfence:
      return MEM_SFENCE;
    default:
      return op.is_store ? MEM_STORE : MEM_LOAD;
  }
}

// Four-wide core
constexpr int kWideWidth = 4;
constexpr int kWideMemWidth = 2;
constexpr size_t kWideWindow = 128;
constexpr uint64_t kNotReady = ~0ull;

uint64_t latencyOf(InsnClass cls) {
  switch (cls) {
    case kInsnMul:
      return 3;
    case kInsnDiv:
      return 20;
    default:
      return 1;
  }
}

}  // namespace

const char* stallName(int stall) {
  static const char* const kNames[kStallCount] = {
      "empty",       "flush",       "not_issued",  "operand", "issue",     "load_miss",   "load_wait",
      "ready_check", "ready_stale", "ready_other", "store",   "commit",    "bandwidth",   "retire_hold",
      "unexplained", "execute"};
  return stall >= 0 && stall < kStallCount ? kNames[stall] : "none";
}

CoreModel::CoreModel(RefModel& ref, const CoreConfig& config, uint64_t seed)
    : ref_(ref), config_(config), rng_(seed) {}

void CoreModel::setProgram(const std::vector<ProgramOp>* program, const std::vector<CoreInsn>* insns) {
  program_ = program;
  next_prog_ = 0;
  highest_prog_ = -1;
  insns_ = insns;
  insn_head_ = 0;
  insn_next_ = 0;
  if (insns == nullptr) {
    return;
  }

  // Link each source to its producer and each memory op to its instruction
  size_t count = insns->size();
  int64_t writer[32];
  std::fill(writer, writer + 32, -1);
  producer_[0].assign(count, -1);
  producer_[1].assign(count, -1);
  op_insn_.clear();
  ready_at_.assign(count, kNotReady);
  dispatch_at_.assign(count, 0);
  for (size_t i = 0; i < count; ++i) {
    const CoreInsn& insn = (*insns)[i];
    producer_[0][i] = insn.rs1 != 0 ? writer[insn.rs1] : -1;
    producer_[1][i] = insn.rs2 != 0 ? writer[insn.rs2] : -1;
    if (insn.rd != 0) {
      writer[insn.rd] = static_cast<int64_t>(i);
    }
    if (insn.cls == kInsnMem) {
      if (insn.op != static_cast<int64_t>(op_insn_.size())) {
        error(0, "instruction " + std::to_string(i) + " names memory op " + std::to_string(insn.op) + ", expected " +
                     std::to_string(op_insn_.size()));
      }
      op_insn_.push_back(static_cast<int64_t>(i));
    }
  }
  if (program == nullptr || op_insn_.size() != program->size()) {
    error(0, std::to_string(op_insn_.size()) + " memory instructions for a program of " +
                 std::to_string(program == nullptr ? 0 : program->size()) + " ops");
    insns_ = nullptr;
  }
}

void CoreModel::reset() {
  window_.clear();
  lq_tail_ = 0;
  sq_tail_ = 0;
  rob_next_ = 0;
  junk_left_ = 0;
  junk_flush_pending_ = false;
  predicted_mode_seen_ = false;
  last_flush_cycle_ = ~0ull;
  flush_request_ = -1;
  flushed_tags_.clear();
  next_prog_ = 0;
  retire_held_ = false;
  flush_since_dispatch_ = false;
  restart_pending_ = false;
  highest_prog_ = -1;
  last_store_known_ = 0;
  first_dispatch_since_reset_ = 0;
  insn_head_ = 0;
  insn_next_ = 0;
}

size_t CoreModel::committedCount() const {
  size_t count = 0;
  while (count < window_.size() && window_[count].committed) {
    ++count;
  }
  return count;
}

bool CoreModel::done() const {
  return program_ != nullptr && next_prog_ >= program_->size() && window_.empty() && junk_left_ == 0 &&
         !junk_flush_pending_ && (insns_ == nullptr || insn_head_ >= insns_->size());
}

void CoreModel::error(uint64_t now, const std::string& text) {
  std::ostringstream out;
  out << "cycle " << now << ": " << text;
  errors_.push_back(out.str());
}

bool CoreModel::chance(double probability) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability;
}

int CoreModel::randomInt(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }

std::string CoreModel::describe(const Inst& inst) const {
  std::ostringstream out;
  out << kindName(inst.op) << " seq " << inst.op.seq << (inst.prog < 0 ? " (wrong path)" : "");
  if (inst.op.hasAddr()) {
    out << " size " << inst.op.size << (inst.op.is_unsigned ? "u" : "") << " va " << hex(inst.op.vaddr());
  }
  out << " rob " << int(inst.rob);
  if (inst.op.takesLq()) {
    out << " lq " << int(inst.lq);
  }
  if (inst.op.takesSq()) {
    out << " sq " << int(inst.sq);
  }
  return out.str();
}

std::string CoreModel::oldestState() const {
  if (window_.empty()) {
    return "no op in flight";
  }
  const Inst& inst = window_.front();
  std::ostringstream out;
  out << "oldest op " << describe(inst) << ": address " << (inst.addr_issued ? "issued at " + std::to_string(inst.addr_cycle) : "not issued");
  if (inst.committed) {
    out << ", committed at " << inst.commit_cycle;
  }
  if (inst.op.hasData()) {
    out << ", data " << (inst.data_issued ? "issued at " + std::to_string(inst.data_cycle) : "not issued");
  }
  out << ", " << (inst.wb_done ? "written back at " + std::to_string(inst.wb_cycle) : "no writeback") << ", "
      << window_.size() << " ops in flight";
  return out.str();
}

void IssueRules::reset(uint8_t lq_tail) {
  lq_tail_ = lq_tail;
  std::fill(std::begin(lq_kind_), std::end(lq_kind_), kNoOp);
}

std::string IssueRules::observe(const CoreDrive& drive, bool dispatch_ready) {
  std::string broken;
  int used = 0;
  for (int slot = 0; slot < kAddrSlots; ++slot) {
    if (!drive.addr_valid[slot]) {
      continue;
    }
    ++used;
    ++addr_issues_[slot];
    const AddrIssue& addr = drive.addr[slot];
    if (slot != kLoadSlot || !broken.empty()) {
      continue;
    }
    if (addr.target != QUEUE_LQ) {
      broken = "address slot 2 carries SQ entry " + std::to_string(addr.index) + ", slot 2 takes plain loads only";
    } else if (lq_kind_[addr.index & 0x3f] != MEM_LOAD) {
      uint8_t kind = lq_kind_[addr.index & 0x3f];
      broken = "address slot 2 carries LQ entry " + std::to_string(addr.index) + " holding " +
               (kind == kNoOp ? std::string("no op") : "opcode " + std::to_string(kind)) +
               ", slot 2 takes plain loads only";
    }
  }
  ++cycles_with_addrs_[used];

  // Flushed entries hold no op
  if (drive.flush_valid) {
    for (uint8_t ptr = drive.flush.lq_index; ptr != lq_tail_; ptr = lqAdd(ptr, 1)) {
      lq_kind_[ptr & 0x3f] = kNoOp;
    }
    lq_tail_ = drive.flush.lq_index;
  }

  // Record the kind of each new LQ entry; stores hold none
  if (dispatch_ready) {
    for (int slot = 0; slot < kDispatchSlots; ++slot) {
      if (drive.dispatch_valid[slot] && drive.dispatch[slot].opcode.op != MEM_STORE) {
        lq_kind_[lq_tail_ & 0x3f] = drive.dispatch[slot].opcode.op;
        lq_tail_ = lqAdd(lq_tail_, 1);
      }
    }
  }
  return broken;
}

CoreDrive CoreModel::cycle(const CoreSample& sample, uint64_t now) {
  CoreDrive drive;
  drive.xlate = xlate_;

  if (sample.ptw_req_valid && (xlate_.priv == PRIV_MACHINE || xlate_.mode == SATP_BARE)) {
    error(now, "walker request without translation");
  }

  // Consume writebacks
  for (int slot = 0; slot < kWbSlots; ++slot) {
    if (sample.wb_valid[slot]) {
      writeback(sample.wb[slot], now);
    }
  }

  // Retire the oldest ops
  size_t retired = 0;
  if (wide()) {
    retireWide(sample, now, drive, retired, last_flush_cycle_ != ~0ull && now == last_flush_cycle_ + 1);
  } else {
    retire(sample, now, drive, retired, last_flush_cycle_ != ~0ull && now == last_flush_cycle_ + 1);
  }

  bool flushed = false;

  // Replay from a load named by the LSU; stale in the cycle after a flush
  bool status_stale = last_flush_cycle_ != ~0ull && now == last_flush_cycle_ + 1;
  if (sample.status.replay_valid && !status_stale) {
    size_t position = window_.size();
    for (size_t i = 0; i < window_.size(); ++i) {
      if (window_[i].op.takesLq() && window_[i].lq == sample.status.replay_index) {
        position = i;
        break;
      }
    }
    if (position < window_.size() && window_[position].op.commits()) {
      error(now, "replay names " + describe(window_[position]) + ", which commits and never replays");
    } else if (position < window_.size()) {
      if (window_[position].rob != sample.status.replay_rob_tag) {
        error(now, "replay rob tag " + std::to_string(sample.status.replay_rob_tag) + " does not match " +
                       describe(window_[position]));
      }
      int64_t resume = window_[position].prog >= 0 ? window_[position].prog : static_cast<int64_t>(next_prog_);
      // Count the replay by what the load wrote back
      const Inst& named = window_[position];
      ++(!named.wb_done ? stalls_.replays_unwritten
                        : named.wb_stale ? stalls_.replays_stale : stalls_.replays_matched);

      // Flush a wrong-path load with the older ops of its burst, because the flush that would have ended
      // the burst is dropped, and a burst op left behind would block retire and restart the program at 0
      if (named.prog < 0) {
        while (position > 0 && window_[position - 1].prog < 0) {
          --position;
        }
      }
      flushFrom(position, resume, now, drive);
      ++stats_.replays;
      flushed = true;
    } else {
      error(now, "replay names lq " + std::to_string(sample.status.replay_index) + ", which holds no live load");
    }
  }

  // Trap on the oldest op
  if (!flushed && !window_.empty()) {
    const Inst& oldest = window_.front();
    if (oldest.wb_done && oldest.wb.exception && oldest.wb_cycle < now) {
      int64_t resume = oldest.prog >= 0 ? oldest.prog + 1 : static_cast<int64_t>(next_prog_);
      if (oldest.prog >= 0) {
        ++stats_.traps;
      }
      flushFrom(0, resume, now, drive);
      flushed = true;
    }
  }

  // End of a wrong-path burst
  if (!flushed && junk_flush_pending_ && now >= junk_flush_cycle_) {
    for (size_t i = 0; i < window_.size(); ++i) {
      if (window_[i].prog < 0) {
        flushFrom(i, static_cast<int64_t>(next_prog_), now, drive);
        flushed = true;
        break;
      }
    }
    if (!flushed) {
      junk_flush_pending_ = false;
    }
  }

  // Flush asked for by a directed test
  if (!flushed && flush_request_ >= 0) {
    for (size_t i = committedCount(); i < window_.size(); ++i) {
      if (window_[i].prog == flush_request_) {
        flushFrom(i, flush_request_, now, drive);
        flushed = true;
        break;
      }
    }
    flush_request_ = -1;
  }

  // Branch-style flush of real ops, never of a committed one
  size_t first_open = committedCount();
  if (!flushed && !junk_flush_pending_ && junk_left_ == 0 && first_open < window_.size() &&
      chance(config_.flush_prob)) {
    size_t position = static_cast<size_t>(randomInt(static_cast<int>(first_open), static_cast<int>(window_.size()) - 1));
    flushFrom(position, window_[position].prog, now, drive);
    flushed = true;
  }

  // Ops dispatched with a flush are younger than it
  countDispatch(sample);
  if (wide()) {
    dispatchWide(sample, now, drive);
    executeWide(now);
  } else if (!flushed || chance(config_.dispatch_with_flush_prob)) {
    dispatch(sample, now, drive);
    if (flushed && (drive.dispatch_valid[0] || drive.dispatch_valid[1])) {
      ++stats_.flush_with_dispatch;
    }
  }
  if (!sample.dispatch_ready) {
    ++stats_.ready_low_cycles;
  }
  issue(now, drive);
  countCycle(sample, drive, now, flushed, status_stale);

  if (retired > 0) {
    last_progress_ = now;
    stats_.last_retire_cycle = now;
  }
  return drive;
}

void CoreModel::writeback(const Writeback& wb, uint64_t now) {
  last_progress_ = now;

  // A discarded op may still write back in the cycle after its flush, even if its tag was reused
  if (now == last_flush_cycle_ + 1 && flushed_tags_.count(wb.rob_tag) != 0) {
    return;
  }
  size_t position = window_.size();
  for (size_t i = 0; i < window_.size(); ++i) {
    if (window_[i].rob == wb.rob_tag) {
      position = i;
      break;
    }
  }
  if (position == window_.size()) {
    error(now, "writeback for rob tag " + std::to_string(wb.rob_tag) + ", which names no live op");
    return;
  }

  Inst& inst = window_[position];
  if (inst.op.commits()) {
    atomicWriteback(inst, wb, now);
    return;
  }
  if (!inst.addr_issued || inst.addr_cycle >= now) {
    error(now, "writeback before the address was issued: " + describe(inst));
    return;
  }
  if (inst.wb_done) {
    error(now, "second writeback for " + describe(inst));
    return;
  }
  inst.wb_done = true;
  inst.wb = wb;
  inst.wb_cycle = now;
  if (wide() && inst.prog >= 0) {
    ready_at_[static_cast<size_t>(op_insn_[static_cast<size_t>(inst.prog)])] = now + 1;
  }

  // Barriers: nothing younger than an SFENCE.VMA is translated, and no load younger than a FENCE
  // with W before and R after performs, until the barrier has written back. FENCE.TSO does not
  // order W before R.
  for (size_t i = 0; i < position; ++i) {
    const Inst& older = window_[i];
    if (older.wb_done) {
      continue;
    }
    bool store_load = older.op.atomic == kFence && !older.op.fence_tso && (older.op.fence_pred & kFenceW) != 0 &&
                      (older.op.fence_succ & kFenceR) != 0;
    if (older.op.atomic == kSfence || (store_load && !inst.op.is_store && !wb.exception)) {
      error(now, describe(inst) + " wrote back before the older " + describe(older));
      return;
    }
  }

  // Exceptions
  if (inst.fault.exception != wb.exception) {
    error(now, describe(inst) + ": expected " +
                   (inst.fault.exception ? "exception cause " + std::to_string(inst.fault.cause) : "no exception") +
                   ", seen " + (wb.exception ? "exception cause " + std::to_string(wb.cause) : "no exception"));
    return;
  }
  if (wb.exception) {
    if (wb.cause != inst.fault.cause || !tvalAllowed(inst, wb.data)) {
      error(now, describe(inst) + ": expected cause " + std::to_string(inst.fault.cause) + " tval " +
                     tvalText(inst) + ", seen cause " + std::to_string(wb.cause) + " tval " + hex(wb.data));
    }
    return;
  }

  if (inst.op.is_store) {
    if (wb.data != 0) {
      error(now, describe(inst) + ": store writeback data " + hex(wb.data) + ", expected 0");
    }
    return;
  }

  // Count loads that went ahead of an older store address
  for (size_t i = 0; i < position; ++i) {
    const Inst& older = window_[i];
    if (older.op.atomic == kPlain && older.op.is_store && (!older.wb_done || older.wb_cycle >= now)) {
      ++stalls_.early_loads;
      break;
    }
  }

  latencies_.push_back(now - inst.addr_cycle);
  stats_.load_to_use_min = std::min(stats_.load_to_use_min, now - inst.addr_cycle);
  stats_.load_to_use_max = std::max(stats_.load_to_use_max, now - inst.addr_cycle);

  if (!config_.check_wb_value) {
    return;
  }
  // Ops after a faulting op are discarded before they retire
  for (size_t i = 0; i < position; ++i) {
    if (window_[i].fault.exception) {
      return;
    }
  }
  for (size_t i = 0; i < position; ++i) {
    if (window_[i].op.isAtomic() && !window_[i].wb_done) {
      ++stats_.loads_after_atomic;
      break;
    }
  }
  uint64_t expected = 0;
  if (!expectedLoad(position, expected)) {
    ++stats_.unchecked_writebacks;
    return;
  }
  ++stats_.wb_checked;
  if (expected != ref_.loadValue(inst.op, {})) {
    ++stats_.forwarded_loads;
  }
  if (writeback_observer_) {
    writeback_observer_(inst.op, wb.data, expected, now);
  }
  if (wb.data != expected && (config_.speculative_loads || predicted_mode_seen_)) {
    inst.wb_stale = true;
    ++stats_.stale_writebacks;
  } else if (wb.data != expected) {
    error(now, describe(inst) + ": writeback data " + hex(wb.data) + ", expected " + hex(expected));
  } else if (inst.prog >= 0 && inst.op.has_value && wb.data != inst.op.value) {
    error(now, describe(inst) + ": writeback data " + hex(wb.data) + " matches the model but the trace has " +
                   hex(inst.op.value));
  }
}

// Byte after every older op in flight, youngest writer first. Committed AMOs and resolved SCs are in
// the image already; an SC whose outcome is still open leaves the byte open.
uint8_t CoreModel::bytePast(uint64_t addr, size_t position, bool& open) const {
  uint64_t pa = ref_.physical(addr);
  for (size_t i = position; i-- > 0;) {
    const Inst& inst = window_[i];
    const ProgramOp& op = inst.op;
    uint64_t va = op.vaddr();
    if (!op.writes() || inst.fault.exception) {
      continue;
    }
    int lane = ref_.laneOf(va, op.size, addr, pa);
    if (lane < 0) {
      continue;
    }
    if (op.atomic == kPlain) {
      return static_cast<uint8_t>(op.value >> (8 * lane));
    }
    if (op.atomic == kAmo && !inst.committed) {
      uint64_t old_raw = 0;
      for (int n = 0; n < op.size; ++n) {
        old_raw |= static_cast<uint64_t>(bytePast(va + static_cast<uint64_t>(n), i, open)) << (8 * n);
      }
      return static_cast<uint8_t>(RefModel::amoResult(op.amo, op.size, old_raw, op.value) >> (8 * lane));
    }
    if (op.atomic == kSc && !inst.wb_done) {
      open = true;
      break;
    }
  }
  return ref_.memory().read(pa);
}

bool CoreModel::expectedLoad(size_t position, uint64_t& value) const {
  const ProgramOp& load = window_[position].op;
  bool open = false;
  uint64_t raw = 0;
  for (int i = 0; i < load.size; ++i) {
    raw |= static_cast<uint64_t>(bytePast(load.vaddr() + static_cast<uint64_t>(i), position, open)) << (8 * i);
  }
  value = RefModel::extend(raw, load.size, load.is_unsigned);
  return !open;
}

void CoreModel::commit(Inst& inst, uint64_t now, RetireOp& op) {
  op.lq_valid = inst.op.takesLq();
  op.lq_index = inst.lq;
  op.sq_valid = inst.op.takesSq();
  op.sq_index = inst.sq;
  inst.committed = true;
  inst.commit_cycle = now;
  if (inst.op.atomic == kLr || inst.op.atomic == kAmo) {
    inst.commit_value = ref_.performAtomic(inst.op);
  }
  ++stats_.commits;
  stats_.amos += inst.op.atomic == kAmo ? 1 : 0;
  stats_.lrs += inst.op.atomic == kLr ? 1 : 0;
  stats_.fences += inst.op.atomic == kFence || inst.op.atomic == kSfence ? 1 : 0;
  if (commit_observer_) {
    commit_observer_(inst.op, now);
  }
}

void CoreModel::atomicWriteback(Inst& inst, const Writeback& wb, uint64_t now) {
  if (inst.wb_done) {
    error(now, "second writeback for " + describe(inst));
    return;
  }
  if (inst.op.hasAddr() && (!inst.addr_issued || inst.addr_cycle >= now)) {
    error(now, "writeback before the address was issued: " + describe(inst));
    return;
  }
  inst.wb_done = true;
  inst.wb = wb;
  inst.wb_cycle = now;
  if (wide() && inst.prog >= 0) {
    ready_at_[static_cast<size_t>(op_insn_[static_cast<size_t>(inst.prog)])] = now + 1;
  }

  // Faults come before the commit, and a committed op never faults
  if (wb.exception) {
    if (inst.committed) {
      error(now, describe(inst) + ": exception cause " + std::to_string(wb.cause) + " after its commit");
    } else if (!inst.fault.exception) {
      error(now, describe(inst) + ": expected no exception, seen exception cause " + std::to_string(wb.cause));
    } else if (wb.cause != inst.fault.cause || !tvalAllowed(inst, wb.data)) {
      error(now, describe(inst) + ": expected cause " + std::to_string(inst.fault.cause) + " tval " +
                     tvalText(inst) + ", seen cause " + std::to_string(wb.cause) + " tval " + hex(wb.data));
    }
    return;
  }
  if (inst.fault.exception) {
    error(now, describe(inst) + ": expected exception cause " + std::to_string(inst.fault.cause) +
                   ", seen a writeback without one");
    return;
  }
  if (!inst.committed) {
    error(now, describe(inst) + ": writeback before its commit");
    return;
  }
  stats_.commit_wait_max = std::max(stats_.commit_wait_max, now - inst.commit_cycle);

  // Value written back; in the cluster only the SC result code is checked here
  if (!config_.check_retire_value) {
    if (inst.op.atomic == kSc && wb.data > 1) {
      error(now, describe(inst) + ": SC writeback data " + hex(wb.data) + ", expected 0 or 1");
    } else if (inst.op.atomic == kSc) {
      ++(wb.data == 0 ? stats_.sc_success : stats_.sc_fail);
    } else if ((inst.op.atomic == kFence || inst.op.atomic == kSfence) && wb.data != 0) {
      error(now, describe(inst) + ": writeback data " + hex(wb.data) + ", expected 0");
    }
    return;
  }
  switch (inst.op.atomic) {
    case kLr:
    case kAmo:
      if (inst.op.atomic == kLr) {
        ref_.noteLrWriteback();
      }
      if (wb.data != inst.commit_value) {
        error(now, describe(inst) + ": writeback data " + hex(wb.data) + ", the old value in program order is " +
                       hex(inst.commit_value));
      } else if ((inst.op.atomic == kLr && inst.op.has_value && wb.data != inst.op.value) ||
                 (inst.op.has_trace_rd && wb.data != inst.op.trace_rd)) {
        error(now, describe(inst) + ": writeback data " + hex(wb.data) + " matches the model but not the trace");
      }
      break;
    case kSc: {
      ScRule rule = ref_.scRule(inst.op);
      bool success = wb.data == 0;
      if (wb.data > 1) {
        error(now, describe(inst) + ": SC writeback data " + hex(wb.data) + ", expected 0 or 1");
      } else if (rule == ScRule::kMustFail && success) {
        error(now, describe(inst) + ": SC succeeded without a reservation of its address");
      } else if (rule == ScRule::kMustSucceed && !success) {
        error(now, describe(inst) + ": SC failed with a reservation of its address and no possible eviction");
      }
      if (inst.op.has_trace_sc && success == inst.op.trace_sc_fail) {
        error(now, describe(inst) + ": SC " + (success ? "succeeded" : "failed") + ", the trace has the other outcome");
      }
      ref_.performSc(inst.op, success);
      ++(success ? stats_.sc_success : stats_.sc_fail);
      break;
    }
    default:
      if (wb.data != 0) {
        error(now, describe(inst) + ": writeback data " + hex(wb.data) + ", expected 0");
      }
      break;
  }
}

void CoreModel::retire(const CoreSample& sample, uint64_t now, CoreDrive& drive, size_t& retired, bool status_stale) {
  retire_held_ = chance(config_.retire_stall_prob);
  if (retire_held_) {
    return;
  }
  int slot = 0;
  while (slot < 2 && !window_.empty()) {
    RetireResult result = retireFront(sample, now, drive, slot, status_stale);
    if (result == kRetireBlocked) {
      break;
    }
    ++retired;
    if (result == kRetireCommitted) {
      break;
    }
    slot += result == kRetireDone ? 1 : 0;
  }
}

// Program order over every instruction, four a cycle, memory ops through the two retire slots
void CoreModel::retireWide(const CoreSample& sample, uint64_t now, CoreDrive& drive, size_t& retired,
                           bool status_stale) {
  wide_retired_ = 0;
  retire_held_ = chance(config_.retire_stall_prob);
  if (retire_held_) {
    return;
  }
  int slot = 0;
  while (wide_retired_ < static_cast<size_t>(kWideWidth) && insn_head_ < insn_next_) {
    const CoreInsn& insn = (*insns_)[insn_head_];
    if (insn.cls != kInsnMem) {
      if (ready_at_[insn_head_] > now) {
        break;
      }
      ++insn_head_;
      ++wide_retired_;
      continue;
    }
    if (window_.empty() || window_.front().prog != insn.op) {
      error(now, "instruction " + std::to_string(insn_head_) + " is memory op " + std::to_string(insn.op) +
                     ", which is not the oldest op in flight");
      break;
    }
    if (slot == kWideMemWidth && !window_.front().committed) {
      break;
    }
    RetireResult result = retireFront(sample, now, drive, slot, status_stale);
    if (result == kRetireBlocked || result == kRetireCommitted) {
      retired += result == kRetireCommitted ? 1 : 0;
      break;
    }
    ++retired;
    ++insn_head_;
    ++wide_retired_;
    slot += result == kRetireDone ? 1 : 0;
  }
  stalls_.insns_retired += wide_retired_;
  ++stalls_.insn_retire[wide_retired_];
  if (wide_retired_ > 0) {
    last_progress_ = now;
  }
}

CoreModel::RetireResult CoreModel::retireFront(const CoreSample& sample, uint64_t now, CoreDrive& drive, int slot,
                                               bool status_stale) {
  Inst& inst = window_.front();

  // A committed op leaves with its writeback, and nothing younger retires before it
  if (inst.committed) {
    if (!inst.wb_done || inst.wb_cycle >= now) {
      return kRetireBlocked;
    }
    if (retire_observer_) {
      retire_observer_(inst.op, inst.wb.data, inst.wb_cycle, now);
    }
    window_.pop_front();
    return kRetireLeft;
  }
  if (inst.prog < 0) {
    return kRetireBlocked;
  }

  // Commit once its entry counts as ready and its operands are in
  if (inst.op.commits()) {
    if (inst.wb_done || status_stale || !lqOlder(inst.lq, sample.status.ready_index) ||
        (inst.op.hasAddr() && (!inst.addr_issued || inst.addr_cycle >= now)) ||
        (inst.op.hasData() && (!inst.data_issued || inst.data_cycle >= now))) {
      return kRetireBlocked;
    }
    RetireOp op;
    commit(inst, now, op);
    drive.retire_valid[slot] = true;
    drive.retire[slot] = op;
    return kRetireCommitted;
  }
  if (!inst.wb_done || inst.wb_cycle >= now || inst.wb.exception) {
    return kRetireBlocked;
  }
  RetireOp op;
  if (inst.op.is_store) {
    if (!inst.data_issued || inst.data_cycle >= now) {
      return kRetireBlocked;
    }
    ref_.commitStore(inst.op);
    // Note when younger loads may first see this store's check
    last_store_known_ = std::max(last_store_known_, std::max(inst.wb_cycle, inst.data_cycle));
    for (Inst& younger : window_) {
      younger.store_known = std::max(younger.store_known, last_store_known_);
    }
    op.sq_valid = true;
    op.sq_index = inst.sq;
    ++stats_.stores_retired;
  } else {
    if (status_stale || !lqOlder(inst.lq, sample.status.ready_index)) {
      return kRetireBlocked;
    }
    uint64_t expected = ref_.loadValue(inst.op, {});
    bool check = config_.check_retire_value;
    if (check && inst.wb.data != expected) {
      error(now, "retired " + describe(inst) + ": value " + hex(inst.wb.data) + ", program order gives " +
                     hex(expected) + (inst.wb_stale ? " (stale writeback not replayed)" : ""));
    } else if (check && inst.op.has_value && inst.wb.data != inst.op.value) {
      error(now, "retired " + describe(inst) + ": value " + hex(inst.wb.data) + ", the trace has " +
                     hex(inst.op.value));
    } else if (check && inst.op.has_value) {
      ++stats_.trace_checked;
    }
    op.lq_valid = true;
    op.lq_index = inst.lq;
    ++stats_.loads_retired;
  }
  drive.retire_valid[slot] = true;
  drive.retire[slot] = op;
  if (retire_observer_) {
    retire_observer_(inst.op, inst.wb.data, inst.wb_cycle, now);
  }
  window_.pop_front();
  return kRetireDone;
}

void CoreModel::flushFrom(size_t position, int64_t resume_prog, uint64_t now, CoreDrive& drive) {
  uint8_t lq = lq_tail_;
  uint8_t sq = sq_tail_;
  bool lq_found = false;
  bool sq_found = false;
  flushed_tags_.clear();
  if (position < committedCount()) {
    error(now, "core model flushed a committed op");
  }
  for (size_t i = position; i < window_.size(); ++i) {
    const Inst& inst = window_[i];
    if (inst.op.takesSq() && !sq_found) {
      sq = inst.sq;
      sq_found = true;
    }
    if (inst.op.takesLq() && !lq_found) {
      lq = inst.lq;
      lq_found = true;
    }
    flushed_tags_.insert(inst.rob);
  }
  // The four-wide core restarts at the flushed op's instruction, with what is younger
  if (wide() && position < window_.size()) {
    int64_t prog = window_[position].prog;
    if (prog < 0 || resume_prog != prog) {
      error(now, "the four-wide core model restarts only at the op it flushes, " + describe(window_[position]));
    } else {
      insn_next_ = static_cast<size_t>(op_insn_[static_cast<size_t>(prog)]);
    }
  }
  drive.flush_valid = true;
  drive.flush.lq_index = lq;
  drive.flush.sq_index = sq;
  lq_tail_ = lq;
  sq_tail_ = sq;
  if (position < window_.size()) {
    rob_next_ = window_[position].rob;
  }
  window_.erase(window_.begin() + static_cast<long>(position), window_.end());
  next_prog_ = static_cast<size_t>(std::max<int64_t>(0, resume_prog));
  junk_left_ = 0;
  junk_flush_pending_ = false;
  last_flush_cycle_ = now;
  flush_since_dispatch_ = true;
  restart_pending_ = true;
  ++stats_.flushes;
}

// Ready promises room for two more ops
bool CoreModel::roomChecked(const CoreSample& sample, uint64_t now) {
  int loads = 0;
  int stores = 0;
  for (const Inst& inst : window_) {
    loads += inst.op.takesLq() ? 1 : 0;
    stores += inst.op.takesSq() ? 1 : 0;
  }
  if (sample.dispatch_ready && (loads + 2 > kLqDepth || stores + 2 > kSqDepth)) {
    error(now, "dispatch ready with " + std::to_string(loads) + " loads and " + std::to_string(stores) +
                   " stores in flight");
    return false;
  }
  return sample.dispatch_ready;
}

void CoreModel::dispatch(const CoreSample& sample, uint64_t now, CoreDrive& drive) {
  if (!roomChecked(sample, now)) {
    return;
  }
  bool first = config_.dispatch_first_ready && first_dispatch_since_reset_ == 0;
  if (!first && chance(config_.dispatch_stall_prob)) {
    return;
  }

  int count = chance(config_.single_dispatch_prob) ? 1 : 2;
  int first_slot = (count == 1 && chance(0.5)) ? 1 : 0;
  for (int n = 0; n < count; ++n) {
    if (junk_left_ == 0 && !junk_flush_pending_ && junk_source_ && next_prog_ < program_->size() &&
        chance(config_.wrong_path_prob)) {
      junk_left_ = randomInt(1, config_.wrong_path_max);
    }
    bool junk = junk_left_ > 0;
    if (!junk && (junk_flush_pending_ || program_ == nullptr || next_prog_ >= program_->size())) {
      break;
    }
    dispatchOp(now, first_slot + n, drive);
  }
}

// In program order, up to four instructions a cycle into the 128-entry window, at most two of them memory ops
void CoreModel::dispatchWide(const CoreSample& sample, uint64_t now, CoreDrive& drive) {
  bool ready = roomChecked(sample, now);
  int slots = 0;
  int memory = 0;
  while (slots < kWideWidth && insn_next_ < insns_->size()) {
    if (insn_next_ - insn_head_ >= kWideWindow) {
      ++stalls_.window_full;
      break;
    }
    const CoreInsn& insn = (*insns_)[insn_next_];
    if (insn.cls == kInsnMem) {
      if (!ready || memory == kWideMemWidth) {
        ++(!ready ? stalls_.mem_ready_low : stalls_.mem_pair);
        break;
      }
      if (static_cast<int64_t>(next_prog_) != insn.op) {
        error(now, "instruction " + std::to_string(insn_next_) + " is memory op " + std::to_string(insn.op) +
                       ", the next op to dispatch is " + std::to_string(next_prog_));
        return;
      }
      dispatchOp(now, memory, drive);
      ++memory;
    }
    ready_at_[insn_next_] = kNotReady;
    dispatch_at_[insn_next_] = now;
    flush_since_dispatch_ = false;
    ++insn_next_;
    ++slots;
  }
  if (slots > 0) {
    last_progress_ = now;
  }
}

// Result of each instruction other than a memory op, once its sources are ready
void CoreModel::executeWide(uint64_t now) {
  for (size_t i = insn_head_; i < insn_next_; ++i) {
    const CoreInsn& insn = (*insns_)[i];
    if (insn.cls == kInsnMem || ready_at_[i] != kNotReady || dispatch_at_[i] >= now) {
      continue;
    }
    if (sourceReady(i, 0, now) && sourceReady(i, 1, now)) {
      ready_at_[i] = now + latencyOf(insn.cls);
    }
  }
}

bool CoreModel::sourceReady(size_t insn, int source, uint64_t now) const {
  int64_t producer = producer_[source][insn];
  return producer < static_cast<int64_t>(insn_head_) || ready_at_[static_cast<size_t>(producer)] <= now;
}

// One op from the program, or from the wrong path while a burst is open
void CoreModel::dispatchOp(uint64_t now, int slot, CoreDrive& drive) {
  Inst inst;
  if (junk_left_ > 0) {
    inst.prog = -1;
    inst.op = junk_source_();
    ++stats_.wrong_path_ops;
    if (--junk_left_ == 0) {
      junk_flush_pending_ = true;
      junk_flush_cycle_ = now + static_cast<uint64_t>(randomInt(1, 25));
    }
  } else {
    inst.prog = static_cast<int64_t>(next_prog_);
    inst.op = (*program_)[next_prog_];
    ++next_prog_;
  }
  inst.fault = faultOf(inst.op);
  if (inst.fault.exception && inst.prog >= 0 && !config_.allow_faults) {
    error(now, "program op faults unexpectedly: " + describe(inst));
  }
  inst.rob = rob_next_;
  rob_next_ = static_cast<uint8_t>((rob_next_ + 1) % kRobTags);
  if (inst.op.takesLq()) {
    inst.lq = lq_tail_;
    lq_tail_ = lqAdd(lq_tail_, 1);
  }
  if (inst.op.takesSq()) {
    inst.sq = sq_tail_;
    sq_tail_ = sqAdd(sq_tail_, 1);
  }
  inst.dispatch_cycle = now;
  // Mark the op a flush restarts from, and ops fetched again
  inst.store_known = last_store_known_;
  if (restart_pending_) {
    inst.restart = true;
    restart_pending_ = false;
  }
  if (inst.prog >= 0 && inst.prog <= highest_prog_) {
    ++stalls_.refetched_ops;
  }
  highest_prog_ = std::max(highest_prog_, inst.prog);
  flush_since_dispatch_ = false;
  inst.addr_earliest = now + 1 + static_cast<uint64_t>(randomInt(0, config_.addr_delay_max));
  int data_delay = chance(config_.data_late_prob) ? config_.data_late_delay : randomInt(0, config_.data_delay_max);
  inst.data_earliest = now + 1 + static_cast<uint64_t>(data_delay);
  if (inst.op.addr_delay >= 0) {
    inst.addr_earliest = now + static_cast<uint64_t>(std::max(1, inst.op.addr_delay));
  }
  if (inst.op.data_delay >= 0) {
    inst.data_earliest = now + static_cast<uint64_t>(std::max(1, inst.op.data_delay));
  }

  DispatchOp& op = drive.dispatch[slot];
  op.rob_tag = inst.rob;
  op.pc = inst.op.pc;
  op.opcode.op = opcodeOf(inst.op);
  op.opcode.size = static_cast<uint8_t>(sizeLog2(inst.op.size));
  op.opcode.is_unsigned = inst.op.is_unsigned;
  op.opcode.amo = inst.op.atomic == kAmo ? inst.op.amo : (inst.op.fence_tso ? 1 : 0);
  op.opcode.aq = inst.op.aq;
  op.opcode.rl = inst.op.rl;
  op.opcode.fence_pred = inst.op.fence_pred;
  op.opcode.fence_succ = inst.op.fence_succ;
  drive.dispatch_valid[slot] = true;

  if (stats_.dispatched == 0) {
    stats_.first_dispatch_cycle = now;
  }
  if (first_dispatch_since_reset_ == 0) {
    first_dispatch_since_reset_ = now;
  }
  ++stats_.dispatched;
  last_progress_ = now;
  window_.push_back(inst);
}

bool CoreModel::operandReady(const Inst& inst, bool data, uint64_t now) const {
  if (inst.prog < 0) {
    return true;
  }
  if (wide()) {
    return sourceReady(static_cast<size_t>(op_insn_[static_cast<size_t>(inst.prog)]), data ? 1 : 0, now);
  }
  int64_t dep = data ? inst.op.dep_data : inst.op.dep_base;
  if (dep < 0) {
    return true;
  }
  for (const Inst& other : window_) {
    if (other.prog == dep) {
      return other.wb_done && other.wb_cycle < now;
    }
  }
  return true;
}

void CoreModel::issue(uint64_t now, CoreDrive& drive) {
  std::vector<size_t> addr_ready;
  std::vector<size_t> data_ready;
  for (size_t i = 0; i < window_.size(); ++i) {
    const Inst& inst = window_[i];
    bool addr_exact = inst.op.addr_delay >= 0;
    bool data_exact = inst.op.data_delay >= 0;
    if (!hold_addresses_ && inst.op.hasAddr() && !inst.addr_issued && inst.addr_earliest <= now &&
        operandReady(inst, false, now) && (addr_exact || !chance(config_.issue_skip_prob))) {
      addr_ready.push_back(i);
    }
    if (inst.op.hasData() && !inst.data_issued && inst.data_earliest <= now &&
        operandReady(inst, true, now) && (data_exact || !chance(config_.issue_skip_prob))) {
      data_ready.push_back(i);
    }
  }
  if (!config_.oldest_first) {
    std::shuffle(addr_ready.begin(), addr_ready.end(), rng_);
    std::shuffle(data_ready.begin(), data_ready.end(), rng_);
  }

  // Address slots. Slot 2 takes plain loads only. The steady core fills slots 0 and 1 by age
  // and gives slot 2 to the next load, as a scheduler would once both other pipes are busy.
  size_t count = 0;
  bool taken[kAddrSlots] = {};
  int open_slots = std::min({config_.address_slots, slot_limit_, kAddrSlots});
  for (size_t ready : addr_ready) {
    if (static_cast<int>(count) == open_slots) {
      break;
    }
    Inst& inst = window_[ready];
    bool plain_load = inst.op.atomic == kPlain && !inst.op.is_store;
    std::vector<int> free_slots;
    for (int slot = 0; slot < open_slots; ++slot) {
      if (!taken[slot] && (slot != kLoadSlot || plain_load)) {
        free_slots.push_back(slot);
      }
    }
    if (free_slots.empty()) {
      continue;
    }
    int slot = free_slots.front();
    int preferred = config_.preferred_slot;
    if (preferred >= 0 && std::find(free_slots.begin(), free_slots.end(), preferred) != free_slots.end()) {
      slot = preferred;
    } else if (!config_.oldest_first) {
      bool load_first = plain_load && !taken[kLoadSlot] && open_slots > kLoadSlot && chance(config_.load_slot_prob);
      slot = load_first ? kLoadSlot : free_slots[static_cast<size_t>(randomInt(0, static_cast<int>(free_slots.size()) - 1))];
    }
    taken[slot] = true;
    AddrIssue& addr = drive.addr[slot];
    addr.target = inst.op.takesLq() ? QUEUE_LQ : QUEUE_SQ;
    addr.index = inst.op.takesLq() ? inst.lq : inst.sq;
    addr.base = inst.op.base;
    addr.offset = static_cast<uint16_t>(inst.op.offset & 0xfff);
    drive.addr_valid[slot] = true;
    inst.addr_issued = true;
    inst.addr_cycle = now;
    inst.kept_in_entry = keptInEntry(ready, slot, now);
    ++count;
  }

  ++stalls_.addr_slots[count];

  // Store-data slot
  stalls_.data_slots += data_ready.empty() ? 0 : 1;
  if (!data_ready.empty()) {
    Inst& inst = window_[data_ready.front()];
    drive.data_valid = true;
    drive.data.index = inst.sq;
    drive.data.data = inst.op.value;
    inst.data_issued = true;
    inst.data_cycle = now;
  }
}

// Whether the interface keeps an operand issued now in its entry. Only the cases the core can see
// for certain count: an older SFENCE.VMA that has not written back, a committed FENCE with W before
// R ahead of a load, and slot 2 while the load pipe is off for the issue cycle and the next. In every
// other case the operand may or may not wait.
bool CoreModel::keptInEntry(size_t position, int slot, uint64_t now) const {
  const ProgramOp& op = window_[position].op;
  bool plain_load = op.atomic == kPlain && !op.is_store;
  if (slot == kLoadSlot && load_pipe_probe_ && !load_pipe_probe_(now) && !load_pipe_probe_(now + 1)) {
    return true;
  }
  for (size_t i = 0; i < position; ++i) {
    const Inst& older = window_[i];
    if (older.wb_done) {
      continue;
    }
    bool store_load = older.op.atomic == kFence && !older.op.fence_tso && (older.op.fence_pred & kFenceW) != 0 &&
                      (older.op.fence_succ & kFenceR) != 0;
    if (older.op.atomic == kSfence || (older.committed && store_load && plain_load)) {
      return true;
    }
  }
  return false;
}

// An out-of-range fault reports the kept tval when its operand waited in its entry and the exact VA
// when it did not. Where the core cannot tell, either is accepted.
bool CoreModel::tvalAllowed(const Inst& inst, uint64_t tval) const {
  if (!inst.fault.out_of_range) {
    return tval == inst.fault.tval;
  }
  if (config_.range_tval_by_test) {
    return true;
  }
  bool kept = tval == inst.fault.kept_tval;
  return inst.kept_in_entry ? kept : kept || tval == inst.fault.tval;
}

std::string CoreModel::tvalText(const Inst& inst) const {
  if (!inst.fault.out_of_range || inst.fault.kept_tval == inst.fault.tval) {
    return hex(inst.fault.tval);
  }
  if (inst.kept_in_entry) {
    return hex(inst.fault.kept_tval) + " (operand kept in its entry)";
  }
  return hex(inst.fault.tval) + " or " + hex(inst.fault.kept_tval);
}

// Stall of an operand that has not been issued
int CoreModel::operandStall(const Inst& inst, bool data, uint64_t now) const {
  return operandReady(inst, data, now) ? kStallNotIssued : kStallOperand;
}

// Reason the op cannot retire at the end of this cycle, or kStallNone
int CoreModel::stallOf(const Inst& inst, const CoreSample& sample, uint64_t now, bool status_stale) const {
  const ProgramOp& op = inst.op;
  bool written = inst.wb_done && inst.wb_cycle < now;
  if (inst.committed) {
    return written ? kStallNone : kStallCommit;
  }
  if (inst.prog < 0 || (inst.wb_done && inst.wb.exception)) {
    return kStallFlush;
  }

  // Operands
  bool restarting = inst.restart && !written;
  if (op.hasAddr() && !inst.addr_issued) {
    return restarting ? kStallFlush : operandStall(inst, false, now);
  }
  if (op.hasAddr() && inst.addr_cycle >= now) {
    return restarting ? kStallFlush : kStallIssue;
  }
  bool data_missing = op.hasData() && !inst.data_issued;
  bool data_now = op.hasData() && inst.data_issued && inst.data_cycle >= now;

  // Commits: atomics, fences and SFENCE.VMA
  if (op.commits()) {
    if (data_missing) {
      return restarting ? kStallFlush : operandStall(inst, true, now);
    }
    if (data_now) {
      return restarting ? kStallFlush : kStallIssue;
    }
    if (status_stale) {
      return kStallFlush;
    }
    return lqOlder(inst.lq, sample.status.ready_index) ? kStallNone : kStallReadyOther;
  }

  // Writeback
  if (!written) {
    if (restarting) {
      return kStallFlush;
    }
    if (op.is_store) {
      return kStallStore;
    }
    bool missing = miss_probe_ && miss_probe_((ref_.physical(op.vaddr()) >> 6) & ((1ull << 34) - 1));
    return missing ? kStallLoadMiss : kStallLoadWait;
  }
  if (op.is_store) {
    if (data_missing) {
      return operandStall(inst, true, now);
    }
    return data_now ? kStallIssue : kStallNone;
  }

  // Load retire status
  if (status_stale) {
    return kStallFlush;
  }
  if (lqOlder(inst.lq, sample.status.ready_index)) {
    return kStallNone;
  }
  if (inst.wb_stale) {
    return kStallReadyStale;
  }
  return now <= inst.store_known + 4 ? kStallReadyCheck : kStallReadyOther;
}

void CoreModel::countCycle(const CoreSample& sample, const CoreDrive& drive, uint64_t now, bool flushed,
                           bool status_stale) {
  ++stalls_.cycles;
  int used = (drive.retire_valid[0] ? 1 : 0) + (drive.retire_valid[1] ? 1 : 0);
  ++stalls_.retired[used];
  int written = 0;
  for (int slot = 0; slot < kWbSlots; ++slot) {
    written += sample.wb_valid[slot] ? 1 : 0;
  }
  ++stalls_.wb_slots[written];

  // Ops held by operands
  for (const Inst& inst : window_) {
    bool address_held = inst.op.hasAddr() && !inst.addr_issued && !operandReady(inst, false, now);
    bool data_held = inst.op.hasData() && !inst.data_issued && !operandReady(inst, true, now);
    stalls_.operand_waits += address_held || data_held ? 1 : 0;
    bool address_done = inst.wb_done && inst.wb_cycle < now && !inst.wb.exception;
    stalls_.data_waits += inst.op.is_store && address_done && !inst.data_issued ? 1 : 0;
  }

  // Classify by the oldest op left after this cycle's retire, unless both retire slots were used
  int stall = kStallEmpty;
  bool wide_empty = wide() && insn_head_ == insn_next_;
  bool wide_head = wide() && !wide_empty && (*insns_)[insn_head_].cls != kInsnMem;
  if (flushed) {
    stall = kStallFlush;
  } else if (used == 2 || (wide() && wide_retired_ == static_cast<size_t>(kWideWidth))) {
    stall = kStallBandwidth;
  } else if (wide_empty) {
    stall = flush_since_dispatch_ ? kStallFlush : kStallEmpty;
  } else if (wide_head) {
    // The oldest instruction waits for a source or for its latency
    stall = ready_at_[insn_head_] > now ? kStallExecute : retire_held_ ? kStallRetireHold : kStallUnexplained;
  } else if (window_.empty()) {
    stall = flush_since_dispatch_ ? kStallFlush : kStallEmpty;
  } else {
    stall = stallOf(window_.front(), sample, now, status_stale);
    if (stall == kStallNone) {
      stall = retire_held_ ? kStallRetireHold : kStallUnexplained;
    }
  }
  ++stalls_.oldest[stall];
}

// Dispatch ready low while the core has an op to send
// The LSU sees a dispatch or a retire two cycles after the core does, through the port registers, so its
// own count can trail the core model by two dispatches; fewer than 6 free entries counts as near full.
constexpr int kNearFull = 6;

void CoreModel::countDispatch(const CoreSample& sample) {
  bool wanted = program_ != nullptr && !junk_flush_pending_ && (next_prog_ < program_->size() || junk_left_ > 0);
  // The four-wide core wants a dispatch slot of the LSU when a memory op is among its next four instructions
  if (wide()) {
    wanted = false;
    for (size_t i = insn_next_; i < insns_->size() && i < insn_next_ + kWideWidth && !wanted; ++i) {
      wanted = (*insns_)[i].cls == kInsnMem;
    }
  }
  if (!wanted) {
    return;
  }
  ++stalls_.dispatch_wanted;
  if (sample.dispatch_ready) {
    return;
  }
  int loads = 0;
  int stores = 0;
  for (const Inst& inst : window_) {
    loads += inst.op.takesLq() ? 1 : 0;
    stores += inst.op.takesSq() ? 1 : 0;
  }
  if (loads + 2 > kLqDepth) {
    ++stalls_.dispatch_lq_full;
  } else if (stores + 2 > kSqDepth) {
    ++stalls_.dispatch_sq_full;
  } else if (loads + kNearFull > kLqDepth) {
    ++stalls_.dispatch_lq_near;
  } else if (stores + kNearFull > kSqDepth) {
    ++stalls_.dispatch_sq_near;
  } else {
    ++stalls_.dispatch_other;
  }
}

}  // namespace rdl
