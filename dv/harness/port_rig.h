// Port tracking for directed top-level tests
#pragma once

#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "tests.h"

namespace rdl {

constexpr uint64_t kHotBase = 0x90000000ull;
constexpr uint64_t kColdBase = 0x98000000ull;
constexpr int kHotLines = 8;
constexpr int kColdSetsFirst = 16;
constexpr int kColdSets = 48;

constexpr uint16_t kCsrMdpctl = 0x7C0;
constexpr uint16_t kCsrMdpmon = 0x7C1;
constexpr uint16_t kCsrLsuctl = 0x7C2;
constexpr uint64_t kModeBasic = 1;
constexpr uint64_t kModeAggressive = 2;
// Window of 64 cycles with a threshold of 0, which turns the port monitor off
constexpr uint64_t kMonitorOff = 0x40;

// Lower bound on the hold of a load released by the port monitor: 16 idle slots at two a cycle
// before the report, then the 4-cycle hit
constexpr int64_t kMonitorHoldMin = 12;

// Status latency after a store's address writeback in cycle w, with its data present: the store is
// checked from w + 2, and the status port shows the check no later than two cycles after it
constexpr int64_t kCheckEarliest = 2;
constexpr int64_t kCheckLatency = 4;


inline std::string hexText(uint64_t value) {
  std::ostringstream out;
  out << "0x" << std::hex << value;
  return out.str();
}

// Predictor index rule of rdl_pkg::pc_mdp_index: PC[12:1] xor PC[24:13]
inline uint32_t mdpIndex(uint64_t pc) { return static_cast<uint32_t>(((pc >> 1) ^ (pc >> 13)) & 0xfff); }

// Another PC with the same predictor index
inline uint64_t aliasPc(uint64_t pc, uint64_t step) { return pc ^ ((step << 13) | (step << 1)); }

// PCs whose predictor entries no other op of the test touches
class PcPool {
 public:
  PcPool() {
    // Read-back and eviction loads of the bench
    used_.insert(mdpIndex(0x1000));
    used_.insert(mdpIndex(0x2000));
  }

  uint64_t fresh() {
    while (used_.count(mdpIndex(next_)) != 0) {
      next_ += 4;
    }
    used_.insert(mdpIndex(next_));
    uint64_t pc = next_;
    next_ += 4;
    return pc;
  }

  // PC[24:13] is zero here, so the index is PC[12:1]
  uint64_t withIndex(uint32_t index) {
    used_.insert(index);
    return kIndexedBase + static_cast<uint64_t>(index) * 2;
  }

 private:
  static constexpr uint64_t kIndexedBase = 0x50000000ull;
  uint64_t next_ = 0x40000000ull;
  std::set<uint32_t> used_;
};

inline uint64_t hotLine(int n) { return kHotBase + static_cast<uint64_t>(n % kHotLines) * 64; }

// Cold lines avoid the sets of the hot lines, so they never evict them
inline uint64_t coldLine(int n) {
  return kColdBase + static_cast<uint64_t>(n / kColdSets) * 4096 +
         static_cast<uint64_t>(kColdSetsFirst + n % kColdSets) * 64;
}

inline ProgramOp memOp(uint64_t pc, bool is_store, uint64_t va, int size, uint64_t value = 0) {
  ProgramOp op;
  op.pc = pc;
  op.is_store = is_store;
  op.size = size;
  op.base = va;
  op.offset = 0;
  op.value = value;
  return op;
}

inline std::vector<ProgramOp> numbered(std::vector<ProgramOp> program) {
  for (size_t i = 0; i < program.size(); ++i) {
    program[i].seq = static_cast<int64_t>(i);
  }
  return program;
}

// Value in program order, leaving out the stores in skip
inline uint64_t modelLoad(const Memory& image, const std::vector<ProgramOp>& program, size_t load,
                   const std::set<size_t>& skip = {}) {
  RefModel model(image);
  std::vector<const ProgramOp*> stores;
  for (size_t i = 0; i < load; ++i) {
    if (program[i].is_store && skip.count(i) == 0) {
      stores.push_back(&program[i]);
    }
  }
  return model.loadValue(program[load], stores);
}

// Events of one dispatch of one op, in cycles (-1 when it did not happen)
struct Pass {
  int prog = -1;
  bool is_store = false;
  uint8_t ptr = 0;
  uint8_t rob = 0;
  int64_t dispatch_cycle = -1;
  int64_t addr_cycle = -1;
  int64_t data_cycle = -1;
  int64_t wb_cycle = -1;
  uint64_t wb_data = 0;
  int addr_slot = -1;
  int wb_slot = -1;
  int64_t ready_cycle = -1;
  int64_t replay_cycle = -1;
  int64_t retire_cycle = -1;
  int retire_slot = -1;
  int64_t flush_cycle = -1;
};

// Follows every op of a program through the core ports. Outputs are read before the edge and the
// inputs after it, because the bench leaves the values it applied for the edge.
class PortTracker {
 public:
  PortTracker(Bench& bench, const std::vector<ProgramOp>& program)
      : bench_(bench), lq_tail_(bench.core().lqTail()), sq_tail_(bench.core().sqTail()) {
    for (size_t i = 0; i < program.size(); ++i) {
      prog_by_pc_[program[i].pc] = static_cast<int>(i);
    }
  }

  void tick();

  std::vector<const Pass*> passes(size_t prog) const {
    std::vector<const Pass*> out;
    for (const Pass& pass : passes_) {
      if (pass.prog == static_cast<int>(prog)) {
        out.push_back(&pass);
      }
    }
    return out;
  }

  const std::vector<int64_t>& flushes() const { return flushes_; }
  int replays() const { return replays_; }
  int replayAfterFlush() const { return replay_after_flush_; }
  // The interface keeps replay_valid low in the cycle after a flush
  void setStrictAfterFlush(bool strict) { strict_after_flush_ = strict; }

 private:
  Pass* findLive(bool is_store, uint8_t ptr) {
    for (size_t index : live_) {
      if (passes_[index].is_store == is_store && passes_[index].ptr == ptr) {
        return &passes_[index];
      }
    }
    return nullptr;
  }

  Bench& bench_;
  std::map<uint64_t, int> prog_by_pc_;
  std::vector<Pass> passes_;
  std::deque<size_t> live_;
  uint8_t lq_tail_;
  uint8_t sq_tail_;
  int64_t last_flush_ = -10;
  std::set<uint8_t> flushed_tags_;
  std::vector<int64_t> flushes_;
  int replays_ = 0;
  int replay_after_flush_ = 0;
  bool strict_after_flush_ = false;
};

inline void PortTracker::tick() {
  Vrdl_top& top = bench_.top();
  int64_t cycle = static_cast<int64_t>(bench_.now());

  // Sample outputs
  bool dispatch_ready = top.lsu_core_dispatch_ready_o;
  bool wb_valid[kWbSlots];
  Writeback wb[kWbSlots];
  Bits wb_bits = fromPort(top.lsu_core_wb_o, kWbSlots * Writeback::kWidth);
  for (int slot = 0; slot < kWbSlots; ++slot) {
    wb_valid[slot] = (top.lsu_core_wb_valid_o >> slot) & 1;
    wb[slot] = unpackWriteback(wb_bits.slice(slot * Writeback::kWidth, Writeback::kWidth));
  }
  RetireStatus status = unpackRetireStatus(fromPort(top.lsu_core_retire_status_o, RetireStatus::kWidth));

  bench_.tick();
  bool after_flush = cycle == last_flush_ + 1;

  // Record writebacks
  for (int slot = 0; slot < kWbSlots; ++slot) {
    if (!wb_valid[slot] || (after_flush && flushed_tags_.count(wb[slot].rob_tag) != 0)) {
      continue;
    }
    for (size_t index : live_) {
      Pass& pass = passes_[index];
      if (pass.rob == wb[slot].rob_tag && pass.wb_cycle < 0) {
        pass.wb_cycle = cycle;
        pass.wb_data = wb[slot].data;
        pass.wb_slot = slot;
        break;
      }
    }
  }

  // Record status, which is stale in the cycle after a flush
  if (after_flush && status.replay_valid) {
    ++replay_after_flush_;
    if (strict_after_flush_) {
      bench_.fail("replay_valid high in the cycle after the flush in cycle " + std::to_string(last_flush_) +
                  ", naming lq " + std::to_string(status.replay_index));
    }
  }
  if (!after_flush) {
    for (size_t index : live_) {
      Pass& pass = passes_[index];
      if (!pass.is_store && pass.ready_cycle < 0 && lqOlder(pass.ptr, status.ready_index)) {
        pass.ready_cycle = cycle;
      }
    }
    if (status.replay_valid) {
      Pass* pass = findLive(false, status.replay_index);
      if (pass != nullptr && pass->replay_cycle < 0) {
        pass->replay_cycle = cycle;
        ++replays_;
      }
    }
  }

  // Retire from the front
  Bits retire_bits = fromPort(top.core_lsu_retire_i, 2 * RetireOp::kWidth);
  for (int slot = 0; slot < 2; ++slot) {
    if (((top.core_lsu_retire_valid_i >> slot) & 1) == 0 || live_.empty()) {
      continue;
    }
    Bits slot_bits = retire_bits.slice(slot * RetireOp::kWidth, RetireOp::kWidth);
    Unpacker fields(slot_bits);
    bool lq_valid = fields.field(1) != 0;
    uint8_t lq_index = static_cast<uint8_t>(fields.field(kQueuePtrWidth));
    fields.field(1);
    uint8_t sq_index = static_cast<uint8_t>(fields.field(kQueuePtrWidth));
    Pass& pass = passes_[live_.front()];
    if (pass.ptr != (lq_valid ? lq_index : sq_index)) {
      bench_.fail("port tracker lost the retire order");
    }
    pass.retire_cycle = cycle;
    pass.retire_slot = slot;
    live_.pop_front();
  }

  // Flush from the first op at or after the flush pointers
  if (top.core_lsu_flush_valid_i) {
    Bits flush_bits = fromPort(top.core_lsu_flush_i, Flush::kWidth);
    Unpacker fields(flush_bits);
    uint8_t lq = static_cast<uint8_t>(fields.field(kQueuePtrWidth));
    uint8_t sq = static_cast<uint8_t>(fields.field(kQueuePtrWidth));
    flushed_tags_.clear();
    size_t first = live_.size();
    for (size_t i = 0; i < live_.size(); ++i) {
      const Pass& pass = passes_[live_[i]];
      if (pass.ptr == (pass.is_store ? sq : lq)) {
        first = i;
        break;
      }
    }
    for (size_t i = first; i < live_.size(); ++i) {
      passes_[live_[i]].flush_cycle = cycle;
      flushed_tags_.insert(passes_[live_[i]].rob);
    }
    live_.erase(live_.begin() + static_cast<long>(first), live_.end());
    lq_tail_ = lq;
    sq_tail_ = sq;
    last_flush_ = cycle;
    flushes_.push_back(cycle);
  }

  // Dispatch takes entries from the tails
  if (dispatch_ready) {
    Bits dispatch_bits = fromPort(top.core_lsu_dispatch_op_i, 2 * DispatchOp::kWidth);
    for (int slot = 0; slot < 2; ++slot) {
      if (((top.core_lsu_dispatch_valid_i >> slot) & 1) == 0) {
        continue;
      }
      DispatchOp op = unpackDispatchOp(dispatch_bits.slice(slot * DispatchOp::kWidth, DispatchOp::kWidth));
      Pass pass;
      auto found = prog_by_pc_.find(op.pc);
      pass.prog = found == prog_by_pc_.end() ? -1 : found->second;
      pass.is_store = op.opcode.op == MEM_STORE;
      pass.rob = op.rob_tag;
      pass.dispatch_cycle = cycle;
      if (pass.is_store) {
        pass.ptr = sq_tail_;
        sq_tail_ = sqAdd(sq_tail_, 1);
      } else {
        pass.ptr = lq_tail_;
        lq_tail_ = lqAdd(lq_tail_, 1);
      }

      // Atomics and SFENCE.VMA also hold an SQ entry, named by the LQ one here
      if (op.opcode.op != MEM_STORE && op.opcode.op != MEM_LOAD && op.opcode.op != MEM_FENCE) {
        sq_tail_ = sqAdd(sq_tail_, 1);
      }
      passes_.push_back(pass);
      live_.push_back(passes_.size() - 1);
    }
  }

  // Operand issue
  Bits addr_bits = fromPort(top.core_lsu_addr_i, kAddrSlots * AddrIssue::kWidth);
  for (int slot = 0; slot < kAddrSlots; ++slot) {
    if (((top.core_lsu_addr_valid_i >> slot) & 1) == 0) {
      continue;
    }
    Bits slot_bits = addr_bits.slice(slot * AddrIssue::kWidth, AddrIssue::kWidth);
    Unpacker fields(slot_bits);
    bool is_store = fields.field(1) == QUEUE_SQ;
    Pass* pass = findLive(is_store, static_cast<uint8_t>(fields.field(kQueuePtrWidth)));
    if (pass != nullptr && pass->addr_cycle < 0) {
      pass->addr_cycle = cycle;
      pass->addr_slot = slot;
    }
  }
  if (top.core_lsu_data_valid_i) {
    Bits data_bits = fromPort(top.core_lsu_data_i, DataIssue::kWidth);
    Unpacker fields(data_bits);
    Pass* pass = findLive(true, static_cast<uint8_t>(fields.field(kQueuePtrWidth)));
    if (pass != nullptr && pass->data_cycle < 0) {
      pass->data_cycle = cycle;
    }
  }
}

// Runs a program to its end with every cycle tracked
inline bool runTracked(Bench& bench, PortTracker& tracker, const std::vector<ProgramOp>& program, uint64_t max_cycles,
                const std::function<void()>& after_cycle = nullptr) {
  bench.noteTouched(program);
  bench.core().setProgram(&program);
  uint64_t start = bench.now();
  while (!bench.core().done() && !bench.failed()) {
    tracker.tick();
    if (after_cycle) {
      after_cycle();
    }
    if (bench.now() - start > max_cycles) {
      bench.fail("cycle limit of " + std::to_string(max_cycles) + " reached");
    }
  }
  return !bench.failed();
}

// Fails the test with a round label
inline bool check(Bench& bench, bool condition, const std::string& label, const std::string& what) {
  if (!condition && !bench.failed()) {
    bench.fail(label + ": " + what);
  }
  return condition;
}

inline std::string cycleText(int64_t cycle) { return cycle < 0 ? "never" : std::to_string(cycle); }

inline void writeCsr(Bench& bench, uint16_t addr, uint64_t wdata) {
  CsrReq req;
  req.write = true;
  req.addr = addr;
  req.wdata = wdata;
  bench.queueCsr(req);
}

// Turns the load pipe on or off; the setting holds for loads entering the pipes from the second
// cycle after the request
inline void writeLsuctl(Bench& bench, bool load_pipe) { writeCsr(bench, kCsrLsuctl, load_pipe ? 1 : 0); }

// Steady core whose loads may write back stale values until their replay
inline CoreConfig directedCore() {
  CoreConfig config = steadyCore();
  config.speculative_loads = true;
  return config;
}

// Fixed miss latency, so that a store address that waits on a miss is late by a known margin
inline L2Config slowMissL2(double shared) {
  L2Config config;
  config.min_delay = 30;
  config.max_delay = 30;
  config.grant_shared_prob = shared;
  return config;
}

inline bool setUp(Bench& bench, const char* name, uint64_t mode, double shared) {
  bench.core().setConfig(directedCore());
  bench.l2().setConfig(slowMissL2(shared));
  bench.reset(5);
  writeCsr(bench, kCsrMdpctl, mode);
  for (int i = 0; i < 8; ++i) {
    bench.tick();
  }
  std::printf("[%s] predictor mode %lu\n", name, static_cast<unsigned long>(mode));
  return !bench.failed();
}

inline bool warmLines(Bench& bench, PcPool& pcs, const std::vector<uint64_t>& lines) {
  // Static because the core model keeps a pointer to the program it last ran
  static std::vector<ProgramOp> warm;
  warm.clear();
  for (uint64_t line : lines) {
    warm.push_back(memOp(pcs.fresh(), false, line, 8));
  }
  warm = numbered(warm);
  return bench.runProgram(warm, 50000) && bench.idleFor(40);
}

inline bool finishRun(Bench& bench) {
  if (bench.failed() || !bench.idleFor(64) || !bench.checkTails()) {
    return false;
  }
  return bench.readBack(200000) && bench.sweepAndCompare(400000);
}

// Store bytes from an image, with the bytes in flip changed
inline uint64_t storeValue(const Memory& image, uint64_t va, int size, uint8_t flip_mask, std::mt19937_64& rng) {
  uint64_t value = 0;
  for (int i = 0; i < size; ++i) {
    uint8_t byte = image.read(va + static_cast<uint64_t>(i));
    if ((flip_mask >> i) & 1) {
      byte ^= static_cast<uint8_t>(1 + rng() % 255);
    }
    value |= static_cast<uint64_t>(byte) << (8 * i);
  }
  return value;
}

// Offsets and sizes within one doubleword
struct Shape {
  int store_offset;
  int store_size;
  int load_offset;
  int load_size;
};

// First and last dispatch of the round's load
struct RoundResult {
  const Pass* load_first = nullptr;
  const Pass* load_last = nullptr;
  bool replayed = false;
};

// Checks shared by the rounds whose load performs before the store addresses are known
inline bool checkSpeculativeRound(Bench& bench, const PortTracker& tracker, const std::vector<ProgramOp>& program,
                           const Memory& image, size_t load, const std::vector<size_t>& stores, bool expect_replay,
                           const std::string& label, RoundResult& result) {
  std::vector<const Pass*> load_passes = tracker.passes(load);
  if (!check(bench, !load_passes.empty(), label, "load never dispatched")) {
    return false;
  }
  const Pass& first = *load_passes.front();
  const Pass& last = *load_passes.back();
  result.load_first = &first;
  result.load_last = &last;
  int64_t first_store_addr = -1;
  int64_t last_store_retire = -1;
  int64_t last_store_wb = -1;
  for (size_t store : stores) {
    std::vector<const Pass*> store_passes = tracker.passes(store);
    if (!check(bench, store_passes.size() == 1, label, "store dispatched " + std::to_string(store_passes.size()) +
                                                            " times, expected once")) {
      return false;
    }
    int64_t addr = store_passes.front()->addr_cycle;
    first_store_addr = first_store_addr < 0 ? addr : std::min(first_store_addr, addr);
    last_store_retire = std::max(last_store_retire, store_passes.front()->retire_cycle);
    last_store_wb = std::max(last_store_wb, store_passes.front()->wb_cycle);
  }

  // The case is forced only if the load performed before every store address was issued
  std::set<size_t> unknown(stores.begin(), stores.end());
  uint64_t stale = modelLoad(image, program, load, unknown);
  uint64_t expected = modelLoad(image, program, load);
  check(bench, first.wb_cycle >= 0 && first.wb_cycle < first_store_addr, label,
        "load wrote back in cycle " + cycleText(first.wb_cycle) + ", not before the store address in cycle " +
            cycleText(first_store_addr) + ", so it did not perform by its color");
  check(bench, first.wb_data == stale, label,
        "speculative writeback " + hexText(first.wb_data) + ", the L1 held " + hexText(stale));

  // Replay or not, as the byte values decide
  result.replayed = first.replay_cycle >= 0;
  check(bench, result.replayed == expect_replay, label,
        std::string(expect_replay ? "no replay" : "replay in cycle " + cycleText(first.replay_cycle)) +
            " for a load that read " + hexText(stale) + " where program order gives " + hexText(expected));
  if (expect_replay) {
    check(bench, load_passes.size() == 2 && first.flush_cycle >= 0 && first.retire_cycle < 0, label,
          "replayed load was not flushed once and dispatched again");
    check(bench, first.ready_cycle < 0, label,
          "ready_index passed the load that needs a replay in cycle " + cycleText(first.ready_cycle));
    check(bench, first.replay_cycle >= last_store_wb + kCheckEarliest, label,
          "replay named in cycle " + cycleText(first.replay_cycle) +
              ", before the store could be checked (address written back in cycle " + cycleText(last_store_wb) + ")");
  } else {
    check(bench, load_passes.size() == 1 && tracker.flushes().empty(), label,
          "load dispatched " + std::to_string(load_passes.size()) + " times with " +
              std::to_string(tracker.flushes().size()) + " flushes, expected no flush");
  }

  // Retired value and the earliest retire of a load that was not ordered
  check(bench, last.retire_cycle >= 0, label, "load never retired");
  check(bench, last.wb_data == expected, label,
        "retired value " + hexText(last.wb_data) + ", program order gives " + hexText(expected));
  if (!expect_replay) {
    check(bench, last.retire_cycle >= last_store_wb + kCheckLatency, label,
          "load retired in cycle " + cycleText(last.retire_cycle) +
              ", less than four cycles after the store address writeback in cycle " + cycleText(last_store_wb));
  }
  return !bench.failed();
}

// One round: a miss M, the stores with addresses waiting on M, then the load
inline std::vector<ProgramOp> speculativeRound(PcPool& pcs, int cold, const std::vector<ProgramOp>& stores,
                                        const ProgramOp& load) {
  std::vector<ProgramOp> program;
  program.push_back(memOp(pcs.fresh(), false, coldLine(cold), 8));
  for (ProgramOp store : stores) {
    store.dep_base = 0;
    program.push_back(store);
  }
  program.push_back(load);
  return numbered(program);
}

// Odd seeds run in basic mode and even seeds in aggressive mode
inline uint64_t modeForSeed(uint64_t seed) { return seed % 2 == 1 ? kModeBasic : kModeAggressive; }

inline std::vector<uint64_t> hotLines() {
  std::vector<uint64_t> lines;
  for (int i = 0; i < kHotLines; ++i) {
    lines.push_back(hotLine(i));
  }
  return lines;
}

}  // namespace rdl
