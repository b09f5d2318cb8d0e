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

}  // namespace

CoreModel::CoreModel(RefModel& ref, const CoreConfig& config, uint64_t seed)
    : ref_(ref), config_(config), rng_(seed) {}

void CoreModel::setProgram(const std::vector<ProgramOp>* program) {
  program_ = program;
  next_prog_ = 0;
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
  flushed_tags_.clear();
  next_prog_ = 0;
}

bool CoreModel::done() const {
  return program_ != nullptr && next_prog_ >= program_->size() && window_.empty() && junk_left_ == 0 &&
         !junk_flush_pending_;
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
  out << (inst.op.is_store ? "store" : "load") << " seq " << inst.op.seq << (inst.prog < 0 ? " (wrong path)" : "")
      << " size " << inst.op.size << (inst.op.is_unsigned ? "u" : "") << " va " << hex(inst.op.vaddr()) << " rob "
      << int(inst.rob) << " " << (inst.op.is_store ? "sq " + std::to_string(inst.sq) : "lq " + std::to_string(inst.lq));
  return out.str();
}

std::string CoreModel::oldestState() const {
  if (window_.empty()) {
    return "no op in flight";
  }
  const Inst& inst = window_.front();
  std::ostringstream out;
  out << "oldest op " << describe(inst) << ": address " << (inst.addr_issued ? "issued at " + std::to_string(inst.addr_cycle) : "not issued");
  if (inst.op.is_store) {
    out << ", data " << (inst.data_issued ? "issued at " + std::to_string(inst.data_cycle) : "not issued");
  }
  out << ", " << (inst.wb_done ? "written back at " + std::to_string(inst.wb_cycle) : "no writeback") << ", "
      << window_.size() << " ops in flight";
  return out.str();
}

CoreDrive CoreModel::cycle(const CoreSample& sample, uint64_t now) {
  CoreDrive drive;

  if (sample.ptw_req_valid) {
    error(now, "walker request in Bare mode");
  }

  // Consume writebacks
  for (int slot = 0; slot < 2; ++slot) {
    if (sample.wb_valid[slot]) {
      writeback(sample.wb[slot], now);
    }
  }

  // Retire the oldest ops
  size_t retired = 0;
  retire(sample, now, drive, retired, last_flush_cycle_ != ~0ull && now == last_flush_cycle_ + 1);

  bool flushed = false;

  // Replay from a load named by the LSU; stale in the cycle after a flush
  bool status_stale = last_flush_cycle_ != ~0ull && now == last_flush_cycle_ + 1;
  if (sample.status.replay_valid && !status_stale) {
    size_t position = window_.size();
    for (size_t i = 0; i < window_.size(); ++i) {
      if (!window_[i].op.is_store && window_[i].lq == sample.status.replay_index) {
        position = i;
        break;
      }
    }
    if (position < window_.size()) {
      if (window_[position].rob != sample.status.replay_rob_tag) {
        error(now, "replay rob tag " + std::to_string(sample.status.replay_rob_tag) + " does not match " +
                       describe(window_[position]));
      }
      int64_t resume = window_[position].prog >= 0 ? window_[position].prog : static_cast<int64_t>(next_prog_);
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

  // Branch-style flush of real ops
  if (!flushed && !junk_flush_pending_ && junk_left_ == 0 && !window_.empty() && chance(config_.flush_prob)) {
    size_t position = static_cast<size_t>(randomInt(0, static_cast<int>(window_.size()) - 1));
    flushFrom(position, window_[position].prog, now, drive);
    flushed = true;
  }

  // Ops dispatched with a flush are younger than it
  if (!flushed || chance(config_.dispatch_with_flush_prob)) {
    dispatch(sample, now, drive);
    if (flushed && (drive.dispatch_valid[0] || drive.dispatch_valid[1])) {
      ++stats_.flush_with_dispatch;
    }
  }
  if (!sample.dispatch_ready) {
    ++stats_.ready_low_cycles;
  }
  issue(now, drive);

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

  // Exceptions
  if (inst.fault.exception != wb.exception) {
    error(now, describe(inst) + ": expected " +
                   (inst.fault.exception ? "exception cause " + std::to_string(inst.fault.cause) : "no exception") +
                   ", seen " + (wb.exception ? "exception cause " + std::to_string(wb.cause) : "no exception"));
    return;
  }
  if (wb.exception) {
    if (wb.cause != inst.fault.cause || wb.data != inst.fault.tval) {
      error(now, describe(inst) + ": expected cause " + std::to_string(inst.fault.cause) + " tval " +
                     hex(inst.fault.tval) + ", seen cause " + std::to_string(wb.cause) + " tval " + hex(wb.data));
    }
    return;
  }

  if (inst.op.is_store) {
    if (wb.data != 0) {
      error(now, describe(inst) + ": store writeback data " + hex(wb.data) + ", expected 0");
    }
    return;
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
  uint64_t expected = expectedLoad(position);
  ++stats_.wb_checked;
  if (expected != ref_.loadValue(inst.op, {})) {
    ++stats_.forwarded_loads;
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

uint64_t CoreModel::expectedLoad(size_t position) const {
  std::vector<const ProgramOp*> stores;
  for (size_t i = 0; i < position; ++i) {
    if (window_[i].op.is_store && !window_[i].fault.exception) {
      stores.push_back(&window_[i].op);
    }
  }
  return ref_.loadValue(window_[position].op, stores);
}

void CoreModel::retire(const CoreSample& sample, uint64_t now, CoreDrive& drive, size_t& retired, bool status_stale) {
  if (chance(config_.retire_stall_prob)) {
    return;
  }
  for (int slot = 0; slot < 2 && !window_.empty(); ++slot) {
    Inst& inst = window_.front();
    if (inst.prog < 0 || !inst.wb_done || inst.wb_cycle >= now || inst.wb.exception) {
      break;
    }
    RetireOp op;
    if (inst.op.is_store) {
      if (!inst.data_issued || inst.data_cycle >= now) {
        break;
      }
      ref_.commitStore(inst.op);
      op.sq_valid = true;
      op.sq_index = inst.sq;
      ++stats_.stores_retired;
    } else {
      if (status_stale || !lqOlder(inst.lq, sample.status.ready_index)) {
        break;
      }
      uint64_t expected = ref_.loadValue(inst.op, {});
      if (inst.wb.data != expected) {
        error(now, "retired " + describe(inst) + ": value " + hex(inst.wb.data) + ", program order gives " +
                       hex(expected) + (inst.wb_stale ? " (stale writeback not replayed)" : ""));
      } else if (inst.op.has_value && inst.wb.data != inst.op.value) {
        error(now, "retired " + describe(inst) + ": value " + hex(inst.wb.data) + ", the trace has " +
                       hex(inst.op.value));
      }
      op.lq_valid = true;
      op.lq_index = inst.lq;
      ++stats_.loads_retired;
    }
    drive.retire_valid[slot] = true;
    drive.retire[slot] = op;
    window_.pop_front();
    ++retired;
  }
}

void CoreModel::flushFrom(size_t position, int64_t resume_prog, uint64_t now, CoreDrive& drive) {
  uint8_t lq = lq_tail_;
  uint8_t sq = sq_tail_;
  bool lq_found = false;
  bool sq_found = false;
  flushed_tags_.clear();
  for (size_t i = position; i < window_.size(); ++i) {
    const Inst& inst = window_[i];
    if (inst.op.is_store && !sq_found) {
      sq = inst.sq;
      sq_found = true;
    }
    if (!inst.op.is_store && !lq_found) {
      lq = inst.lq;
      lq_found = true;
    }
    flushed_tags_.insert(inst.rob);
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
  ++stats_.flushes;
}

void CoreModel::dispatch(const CoreSample& sample, uint64_t now, CoreDrive& drive) {
  if (!sample.dispatch_ready) {
    return;
  }

  // Ready promises room for two more ops
  int loads = 0;
  int stores = 0;
  for (const Inst& inst : window_) {
    (inst.op.is_store ? stores : loads)++;
  }
  if (loads + 2 > kLqDepth || stores + 2 > kSqDepth) {
    error(now, "dispatch ready with " + std::to_string(loads) + " loads and " + std::to_string(stores) +
                   " stores in flight");
    return;
  }
  if (chance(config_.dispatch_stall_prob)) {
    return;
  }

  int count = chance(config_.single_dispatch_prob) ? 1 : 2;
  int first_slot = (count == 1 && chance(0.5)) ? 1 : 0;
  for (int n = 0; n < count; ++n) {
    Inst inst;
    if (junk_left_ == 0 && !junk_flush_pending_ && junk_source_ && next_prog_ < program_->size() &&
        chance(config_.wrong_path_prob)) {
      junk_left_ = randomInt(1, config_.wrong_path_max);
    }
    if (junk_left_ > 0) {
      inst.prog = -1;
      inst.op = junk_source_();
      ++stats_.wrong_path_ops;
      if (--junk_left_ == 0) {
        junk_flush_pending_ = true;
        junk_flush_cycle_ = now + static_cast<uint64_t>(randomInt(1, 25));
      }
    } else if (!junk_flush_pending_ && program_ != nullptr && next_prog_ < program_->size()) {
      inst.prog = static_cast<int64_t>(next_prog_);
      inst.op = (*program_)[next_prog_];
      ++next_prog_;
    } else {
      break;
    }
    inst.fault = RefModel::fault(inst.op, drive.xlate);
    if (inst.fault.exception && inst.prog >= 0 && !config_.allow_faults) {
      error(now, "program op faults unexpectedly: " + describe(inst));
    }
    inst.rob = rob_next_;
    rob_next_ = static_cast<uint8_t>((rob_next_ + 1) % kRobTags);
    if (inst.op.is_store) {
      inst.sq = sq_tail_;
      sq_tail_ = sqAdd(sq_tail_, 1);
    } else {
      inst.lq = lq_tail_;
      lq_tail_ = lqAdd(lq_tail_, 1);
    }
    inst.dispatch_cycle = now;
    inst.addr_earliest = now + 1 + static_cast<uint64_t>(randomInt(0, config_.addr_delay_max));
    int data_delay = chance(config_.data_late_prob) ? config_.data_late_delay : randomInt(0, config_.data_delay_max);
    inst.data_earliest = now + 1 + static_cast<uint64_t>(data_delay);

    int slot = first_slot + n;
    DispatchOp& op = drive.dispatch[slot];
    op.rob_tag = inst.rob;
    op.pc = inst.op.pc;
    op.opcode.op = inst.op.is_store ? MEM_STORE : MEM_LOAD;
    op.opcode.size = static_cast<uint8_t>(sizeLog2(inst.op.size));
    op.opcode.is_unsigned = inst.op.is_unsigned;
    drive.dispatch_valid[slot] = true;

    if (stats_.dispatched == 0) {
      stats_.first_dispatch_cycle = now;
    }
    ++stats_.dispatched;
    last_progress_ = now;
    window_.push_back(inst);
  }
}

bool CoreModel::operandReady(const Inst& inst, int64_t dep, uint64_t now) const {
  if (dep < 0 || inst.prog < 0) {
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
    if (!inst.addr_issued && inst.addr_earliest <= now && operandReady(inst, inst.op.dep_base, now) &&
        !chance(config_.issue_skip_prob)) {
      addr_ready.push_back(i);
    }
    if (inst.op.is_store && !inst.data_issued && inst.data_earliest <= now &&
        operandReady(inst, inst.op.dep_data, now) && !chance(config_.issue_skip_prob)) {
      data_ready.push_back(i);
    }
  }
  if (!config_.oldest_first) {
    std::shuffle(addr_ready.begin(), addr_ready.end(), rng_);
    std::shuffle(data_ready.begin(), data_ready.end(), rng_);
  }

  // Address slots
  size_t count = std::min<size_t>(2, addr_ready.size());
  bool swap = !config_.oldest_first && chance(0.5);
  for (size_t n = 0; n < count; ++n) {
    Inst& inst = window_[addr_ready[n]];
    int slot = static_cast<int>(swap ? 1 - n : n);
    if (count == 1 && !config_.oldest_first) {
      slot = randomInt(0, 1);
    }
    AddrIssue& addr = drive.addr[slot];
    addr.target = inst.op.is_store ? QUEUE_SQ : QUEUE_LQ;
    addr.index = inst.op.is_store ? inst.sq : inst.lq;
    addr.base = inst.op.base;
    addr.offset = static_cast<uint16_t>(inst.op.offset & 0xfff);
    drive.addr_valid[slot] = true;
    inst.addr_issued = true;
    inst.addr_cycle = now;
  }

  // Store-data slot
  if (!data_ready.empty()) {
    Inst& inst = window_[data_ready.front()];
    drive.data_valid = true;
    drive.data.index = inst.sq;
    drive.data.data = inst.op.value;
    inst.data_issued = true;
    inst.data_cycle = now;
  }
}

}  // namespace rdl
