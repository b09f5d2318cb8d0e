// Retire check and predictor corner tests
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <sstream>

#include "tests.h"

namespace rdl {

namespace {

constexpr uint64_t kHotBase = 0x90000000ull;
constexpr uint64_t kColdBase = 0x98000000ull;
constexpr int kHotLines = 8;
constexpr int kColdSetsFirst = 16;
constexpr int kColdSets = 48;

constexpr uint16_t kCsrMdpctl = 0x7C0;
constexpr uint16_t kCsrMdpmon = 0x7C1;
constexpr uint64_t kModeBasic = 1;
constexpr uint64_t kModeAggressive = 2;
// Window of 64 cycles with a threshold of 0, which turns the port monitor off
constexpr uint64_t kMonitorOff = 0x40;

// Lower bound on the hold of a load released by the port monitor: 16 idle slots at two a cycle
// before the report, then the 4-cycle hit
constexpr int64_t kMonitorHoldMin = 12;

// Status latency after a store retires in cycle r: the check's bits are visible by r + 2 and the
// status port register shows them one cycle later
constexpr int64_t kStatusLatency = 3;

std::string hex(uint64_t value) {
  std::ostringstream out;
  out << "0x" << std::hex << value;
  return out.str();
}

// Predictor index rule of rdl_pkg::pc_mdp_index: PC[12:1] xor PC[24:13]
uint32_t mdpIndex(uint64_t pc) { return static_cast<uint32_t>(((pc >> 1) ^ (pc >> 13)) & 0xfff); }

// Another PC with the same predictor index
uint64_t aliasPc(uint64_t pc, uint64_t step) { return pc ^ ((step << 13) | (step << 1)); }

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

uint64_t hotLine(int n) { return kHotBase + static_cast<uint64_t>(n % kHotLines) * 64; }

// Cold lines avoid the sets of the hot lines, so they never evict them
uint64_t coldLine(int n) {
  return kColdBase + static_cast<uint64_t>(n / kColdSets) * 4096 +
         static_cast<uint64_t>(kColdSetsFirst + n % kColdSets) * 64;
}

ProgramOp memOp(uint64_t pc, bool is_store, uint64_t va, int size, uint64_t value = 0) {
  ProgramOp op;
  op.pc = pc;
  op.is_store = is_store;
  op.size = size;
  op.base = va;
  op.offset = 0;
  op.value = value;
  return op;
}

std::vector<ProgramOp> numbered(std::vector<ProgramOp> program) {
  for (size_t i = 0; i < program.size(); ++i) {
    program[i].seq = static_cast<int64_t>(i);
  }
  return program;
}

// Value in program order, leaving out the stores in skip
uint64_t modelLoad(const Memory& image, const std::vector<ProgramOp>& program, size_t load,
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
  int64_t ready_cycle = -1;
  int64_t replay_cycle = -1;
  int64_t retire_cycle = -1;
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

void PortTracker::tick() {
  Vrdl_top& top = bench_.top();
  int64_t cycle = static_cast<int64_t>(bench_.now());

  // Sample outputs
  bool dispatch_ready = top.lsu_core_dispatch_ready_o;
  bool wb_valid[2];
  Writeback wb[2];
  Bits wb_bits = fromPort(top.lsu_core_wb_o, 2 * Writeback::kWidth);
  for (int slot = 0; slot < 2; ++slot) {
    wb_valid[slot] = (top.lsu_core_wb_valid_o >> slot) & 1;
    wb[slot] = unpackWriteback(wb_bits.slice(slot * Writeback::kWidth, Writeback::kWidth));
  }
  RetireStatus status = unpackRetireStatus(fromPort(top.lsu_core_retire_status_o, RetireStatus::kWidth));

  bench_.tick();
  bool after_flush = cycle == last_flush_ + 1;

  // Record writebacks
  for (int slot = 0; slot < 2; ++slot) {
    if (!wb_valid[slot] || (after_flush && flushed_tags_.count(wb[slot].rob_tag) != 0)) {
      continue;
    }
    for (size_t index : live_) {
      Pass& pass = passes_[index];
      if (pass.rob == wb[slot].rob_tag && pass.wb_cycle < 0) {
        pass.wb_cycle = cycle;
        pass.wb_data = wb[slot].data;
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
      passes_.push_back(pass);
      live_.push_back(passes_.size() - 1);
    }
  }

  // Operand issue
  Bits addr_bits = fromPort(top.core_lsu_addr_i, 2 * AddrIssue::kWidth);
  for (int slot = 0; slot < 2; ++slot) {
    if (((top.core_lsu_addr_valid_i >> slot) & 1) == 0) {
      continue;
    }
    Bits slot_bits = addr_bits.slice(slot * AddrIssue::kWidth, AddrIssue::kWidth);
    Unpacker fields(slot_bits);
    bool is_store = fields.field(1) == QUEUE_SQ;
    Pass* pass = findLive(is_store, static_cast<uint8_t>(fields.field(kQueuePtrWidth)));
    if (pass != nullptr && pass->addr_cycle < 0) {
      pass->addr_cycle = cycle;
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
bool runTracked(Bench& bench, PortTracker& tracker, const std::vector<ProgramOp>& program, uint64_t max_cycles,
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
bool check(Bench& bench, bool condition, const std::string& label, const std::string& what) {
  if (!condition && !bench.failed()) {
    bench.fail(label + ": " + what);
  }
  return condition;
}

std::string cycleText(int64_t cycle) { return cycle < 0 ? "never" : std::to_string(cycle); }

void writeCsr(Bench& bench, uint16_t addr, uint64_t wdata) {
  CsrReq req;
  req.write = true;
  req.addr = addr;
  req.wdata = wdata;
  bench.queueCsr(req);
}

// Steady core whose loads may write back stale values until their replay
CoreConfig directedCore() {
  CoreConfig config = steadyCore();
  config.speculative_loads = true;
  return config;
}

// Fixed miss latency, so that a store address that waits on a miss is late by a known margin
L2Config slowMissL2(double shared) {
  L2Config config;
  config.min_delay = 30;
  config.max_delay = 30;
  config.grant_shared_prob = shared;
  return config;
}

bool setUp(Bench& bench, const char* name, uint64_t mode, double shared) {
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

bool warmLines(Bench& bench, PcPool& pcs, const std::vector<uint64_t>& lines) {
  // Static because the core model keeps a pointer to the program it last ran
  static std::vector<ProgramOp> warm;
  warm.clear();
  for (uint64_t line : lines) {
    warm.push_back(memOp(pcs.fresh(), false, line, 8));
  }
  warm = numbered(warm);
  return bench.runProgram(warm, 50000) && bench.idleFor(40);
}

bool finishRun(Bench& bench) {
  if (bench.failed() || !bench.idleFor(64) || !bench.checkTails()) {
    return false;
  }
  return bench.readBack(200000) && bench.sweepAndCompare(400000);
}

// Store bytes from an image, with the bytes in flip changed
uint64_t storeValue(const Memory& image, uint64_t va, int size, uint8_t flip_mask, std::mt19937_64& rng) {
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
bool checkSpeculativeRound(Bench& bench, const PortTracker& tracker, const std::vector<ProgramOp>& program,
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
  for (size_t store : stores) {
    std::vector<const Pass*> store_passes = tracker.passes(store);
    if (!check(bench, store_passes.size() == 1, label, "store dispatched " + std::to_string(store_passes.size()) +
                                                            " times, expected once")) {
      return false;
    }
    int64_t addr = store_passes.front()->addr_cycle;
    first_store_addr = first_store_addr < 0 ? addr : std::min(first_store_addr, addr);
    last_store_retire = std::max(last_store_retire, store_passes.front()->retire_cycle);
  }

  // The case is forced only if the load performed before every store address was issued
  std::set<size_t> unknown(stores.begin(), stores.end());
  uint64_t stale = modelLoad(image, program, load, unknown);
  uint64_t expected = modelLoad(image, program, load);
  check(bench, first.wb_cycle >= 0 && first.wb_cycle < first_store_addr, label,
        "load wrote back in cycle " + cycleText(first.wb_cycle) + ", not before the store address in cycle " +
            cycleText(first_store_addr) + ", so it did not perform by its color");
  check(bench, first.wb_data == stale, label,
        "speculative writeback " + hex(first.wb_data) + ", the L1 held " + hex(stale));

  // Replay or not, as the byte values decide
  result.replayed = first.replay_cycle >= 0;
  check(bench, result.replayed == expect_replay, label,
        std::string(expect_replay ? "no replay" : "replay in cycle " + cycleText(first.replay_cycle)) +
            " for a load that read " + hex(stale) + " where program order gives " + hex(expected));
  if (expect_replay) {
    check(bench, load_passes.size() == 2 && first.flush_cycle >= 0 && first.retire_cycle < 0, label,
          "replayed load was not flushed once and dispatched again");
    check(bench, first.ready_cycle < 0, label,
          "ready_index passed the load that needs a replay in cycle " + cycleText(first.ready_cycle));
    check(bench, first.replay_cycle > last_store_retire, label,
          "replay named in cycle " + cycleText(first.replay_cycle) + ", before the store retired in cycle " +
              cycleText(last_store_retire));
  } else {
    check(bench, load_passes.size() == 1 && tracker.flushes().empty(), label,
          "load dispatched " + std::to_string(load_passes.size()) + " times with " +
              std::to_string(tracker.flushes().size()) + " flushes, expected no flush");
  }

  // Retired value and the earliest retire of a load that was not ordered
  check(bench, last.retire_cycle >= 0, label, "load never retired");
  check(bench, last.wb_data == expected, label,
        "retired value " + hex(last.wb_data) + ", program order gives " + hex(expected));
  if (!expect_replay) {
    check(bench, last.retire_cycle >= last_store_retire + kStatusLatency, label,
          "load retired in cycle " + cycleText(last.retire_cycle) +
              ", less than three cycles after the store in cycle " + cycleText(last_store_retire));
  }
  return !bench.failed();
}

// One round: a miss M, the stores with addresses waiting on M, then the load
std::vector<ProgramOp> speculativeRound(PcPool& pcs, int cold, const std::vector<ProgramOp>& stores,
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
uint64_t modeForSeed(uint64_t seed) { return seed % 2 == 1 ? kModeBasic : kModeAggressive; }

std::vector<uint64_t> hotLines() {
  std::vector<uint64_t> lines;
  for (int i = 0; i < kHotLines; ++i) {
    lines.push_back(hotLine(i));
  }
  return lines;
}

}  // namespace

// Case 1: a store rewrites the bytes a speculative load read, with the same values
bool testRewriteMatch(Bench& bench, const TestOptions& options) {
  const char* name = "retire_rewrite_match";
  static const Shape kShapes[] = {{0, 8, 0, 8}, {0, 8, 2, 2}, {0, 4, 0, 8}, {4, 4, 0, 8},
                                  {2, 2, 0, 4}, {3, 1, 0, 8}, {6, 2, 6, 2}, {0, 2, 1, 1}};
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  if (!setUp(bench, name, modeForSeed(options.seed), 0.0) || !warmLines(bench, pcs, hotLines())) {
    return false;
  }
  constexpr int kRounds = 24;
  for (int round = 0; round < kRounds && !bench.failed(); ++round) {
    const Shape& shape = kShapes[round % 8];
    uint64_t dw = hotLine(static_cast<int>(rng() % kHotLines)) + (rng() % 8) * 8;
    Memory image = bench.ref().memory();
    uint64_t store_va = dw + static_cast<uint64_t>(shape.store_offset);
    ProgramOp store = memOp(pcs.fresh(), true, store_va, shape.store_size,
                            storeValue(image, store_va, shape.store_size, 0, rng));
    ProgramOp load = memOp(pcs.fresh(), false, dw + static_cast<uint64_t>(shape.load_offset), shape.load_size);
    load.is_unsigned = rng() % 2 == 0;
    std::vector<ProgramOp> program = speculativeRound(pcs, round, {store}, load);
    PortTracker tracker(bench, program);
    std::string label = "round " + std::to_string(round);
    if (!runTracked(bench, tracker, program, 20000)) {
      return false;
    }
    RoundResult result;
    if (!checkSpeculativeRound(bench, tracker, program, image, 2, {1}, false, label, result)) {
      return false;
    }
    std::printf("[%s] %s: store %dB at +%d, load %dB at +%d, load wrote back in %ld, store address %ld, "
                "store retired %ld, load retired %ld\n",
                name, label.c_str(), shape.store_size, shape.store_offset, shape.load_size, shape.load_offset,
                static_cast<long>(result.load_first->wb_cycle), static_cast<long>(tracker.passes(1)[0]->addr_cycle),
                static_cast<long>(tracker.passes(1)[0]->retire_cycle),
                static_cast<long>(result.load_last->retire_cycle));
    if (!bench.idleFor(16)) {
      return false;
    }
  }
  std::printf("[%s] %d rounds without a flush\n", name, kRounds);
  return finishRun(bench);
}

namespace {

// Case 2: two overlapping bytes, one equal and one different
bool partialMismatch(Bench& bench, const TestOptions& options, const char* name, bool strict_after_flush) {
  // Each shape overlaps on exactly two bytes; first overlapping byte offset within the store
  struct OverlapShape {
    Shape shape;
    int overlap_in_store;
  };
  static const OverlapShape kShapes[] = {{{2, 4, 0, 4}, 0}, {{2, 4, 4, 4}, 2}, {{0, 8, 3, 2}, 3},
                                         {{6, 2, 0, 8}, 0}, {{6, 2, 6, 2}, 0}, {{0, 4, 2, 2}, 2}};
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  if (!setUp(bench, name, modeForSeed(options.seed), 0.0) || !warmLines(bench, pcs, hotLines())) {
    return false;
  }
  constexpr int kRounds = 24;
  int after_flush = 0;
  for (int round = 0; round < kRounds && !bench.failed(); ++round) {
    const OverlapShape& entry = kShapes[round % 6];
    const Shape& shape = entry.shape;
    bool low_matches = (round / 6) % 2 == 0;
    uint64_t dw = hotLine(static_cast<int>(rng() % kHotLines)) + (rng() % 8) * 8;
    Memory image = bench.ref().memory();
    uint64_t store_va = dw + static_cast<uint64_t>(shape.store_offset);

    // Store bytes outside the overlap are changed too, the load does not read them
    uint8_t flip = static_cast<uint8_t>(((1u << shape.store_size) - 1) &
                                        ~(1u << (entry.overlap_in_store + (low_matches ? 0 : 1))));
    ProgramOp store = memOp(pcs.fresh(), true, store_va, shape.store_size,
                            storeValue(image, store_va, shape.store_size, flip, rng));
    ProgramOp load = memOp(pcs.fresh(), false, dw + static_cast<uint64_t>(shape.load_offset), shape.load_size);
    std::vector<ProgramOp> program = speculativeRound(pcs, round, {store}, load);
    PortTracker tracker(bench, program);
    tracker.setStrictAfterFlush(strict_after_flush);
    std::string label = "round " + std::to_string(round);
    if (!runTracked(bench, tracker, program, 20000)) {
      return false;
    }
    RoundResult result;
    if (!checkSpeculativeRound(bench, tracker, program, image, 2, {1}, true, label, result)) {
      return false;
    }
    after_flush += tracker.replayAfterFlush();
    check(bench, tracker.replays() == 1 && tracker.flushes().size() == 1, label,
          std::to_string(tracker.replays()) + " replays and " + std::to_string(tracker.flushes().size()) +
              " flushes, expected one of each");
    std::printf("[%s] %s: store %dB at +%d, load %dB at +%d, %s byte equal, stale %s, replay named in %ld, "
                "retired %s in %ld\n",
                name, label.c_str(), shape.store_size, shape.store_offset, shape.load_size, shape.load_offset,
                low_matches ? "low" : "high", hex(result.load_first->wb_data).c_str(),
                static_cast<long>(result.load_first->replay_cycle), hex(result.load_last->wb_data).c_str(),
                static_cast<long>(result.load_last->retire_cycle));
    if (bench.failed() || !bench.idleFor(16)) {
      return false;
    }
  }
  std::printf("[%s] replay_valid was high in the cycle after %d of %d replay flushes\n", name, after_flush, kRounds);
  return finishRun(bench);
}

}  // namespace

bool testPartialMismatch(Bench& bench, const TestOptions& options) {
  return partialMismatch(bench, options, "retire_partial_mismatch", false);
}

// The same replays, checked for replay_valid in the cycle after each replay flush
bool testReplayAfterFlush(Bench& bench, const TestOptions& options) {
  return partialMismatch(bench, options, "replay_low_after_flush", true);
}

// Case 3: two stores retire together and both write a byte of the load
bool testPairSameByte(Bench& bench, const TestOptions& options) {
  const char* name = "retire_pair_same_byte";
  // Bytes of the doubleword written by each store, and the ones each store changes
  struct PairCase {
    const char* what;
    Shape older;
    Shape younger;
    uint8_t older_flip;
    uint8_t younger_flip;
  };
  static const PairCase kCases[] = {
      {"older differs, younger equal", {4, 1, 0, 8}, {4, 1, 0, 8}, 0x1, 0x0},
      {"older equal, younger differs", {4, 1, 0, 8}, {4, 1, 0, 8}, 0x0, 0x1},
      {"both differ", {2, 2, 0, 4}, {2, 2, 0, 4}, 0x3, 0x3},
      {"older differs on two, younger equal on both", {2, 2, 2, 2}, {2, 2, 2, 2}, 0x3, 0x0},
      {"older differs on two, younger equal on one", {0, 4, 0, 4}, {1, 1, 0, 4}, 0x6, 0x0},
      {"older equal on two, younger differs on one", {6, 2, 4, 4}, {7, 1, 4, 4}, 0x0, 0x1},
  };
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  if (!setUp(bench, name, modeForSeed(options.seed), 0.0) || !warmLines(bench, pcs, hotLines())) {
    return false;
  }
  constexpr int kRounds = 24;
  int together = 0;
  int replays = 0;
  for (int round = 0; round < kRounds && !bench.failed(); ++round) {
    const PairCase& entry = kCases[round % 6];
    uint64_t dw = hotLine(static_cast<int>(rng() % kHotLines)) + (rng() % 8) * 8;
    Memory image = bench.ref().memory();
    uint64_t older_va = dw + static_cast<uint64_t>(entry.older.store_offset);
    uint64_t younger_va = dw + static_cast<uint64_t>(entry.younger.store_offset);
    ProgramOp older = memOp(pcs.fresh(), true, older_va, entry.older.store_size,
                            storeValue(image, older_va, entry.older.store_size, entry.older_flip, rng));
    ProgramOp younger = memOp(pcs.fresh(), true, younger_va, entry.younger.store_size,
                              storeValue(image, younger_va, entry.younger.store_size, entry.younger_flip, rng));
    ProgramOp load =
        memOp(pcs.fresh(), false, dw + static_cast<uint64_t>(entry.older.load_offset), entry.older.load_size);
    std::vector<ProgramOp> program = speculativeRound(pcs, round, {older, younger}, load);

    // Replay exactly when the bytes read differ from program order
    bool expect_replay = modelLoad(image, program, 3, {1, 2}) != modelLoad(image, program, 3);
    PortTracker tracker(bench, program);
    std::string label = "round " + std::to_string(round) + " (" + entry.what + ")";
    if (!runTracked(bench, tracker, program, 20000)) {
      return false;
    }
    RoundResult result;
    if (!checkSpeculativeRound(bench, tracker, program, image, 3, {1, 2}, expect_replay, label, result)) {
      return false;
    }
    check(bench, tracker.replays() == (expect_replay ? 1 : 0), label,
          std::to_string(tracker.replays()) + " replays, expected " + (expect_replay ? "one" : "none"));
    int64_t older_retire = tracker.passes(1)[0]->retire_cycle;
    int64_t younger_retire = tracker.passes(2)[0]->retire_cycle;
    together += older_retire == younger_retire ? 1 : 0;
    replays += result.replayed ? 1 : 0;
    std::printf("[%s] %s: stores retired in %ld and %ld, %s\n", name, label.c_str(), static_cast<long>(older_retire),
                static_cast<long>(younger_retire),
                result.replayed ? ("replay named in " + std::to_string(result.load_first->replay_cycle)).c_str()
                                : "no replay");
    if (!bench.idleFor(16)) {
      return false;
    }
  }
  std::printf("[%s] %d of %d store pairs retired in one cycle, %d replays\n", name, together, kRounds, replays);
  check(bench, together == kRounds, "pairs",
        "only " + std::to_string(together) + " of " + std::to_string(kRounds) +
            " store pairs retired in one cycle, so the paired check was not forced");
  return !bench.failed() && finishRun(bench);
}

// Case 5: a store retires and the load after it retires as early as the status allows
bool testStoreThenLoad(Bench& bench, const TestOptions& options) {
  const char* name = "retire_store_then_load";
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  if (!setUp(bench, name, modeForSeed(options.seed), 0.0) || !warmLines(bench, pcs, hotLines())) {
    return false;
  }
  constexpr int kRounds = 30;
  int ordered_next_cycle = 0;
  for (int round = 0; round < kRounds && !bench.failed(); ++round) {
    int kind = round % 3;
    uint64_t dw = hotLine(static_cast<int>(rng() % kHotLines)) + (rng() % 8) * 8;
    Memory image = bench.ref().memory();
    std::string label = "round " + std::to_string(round);
    if (kind < 2) {
      // Not ordered: the load performs before the store address, equal bytes or a mismatch
      bool mismatch = kind == 1;
      ProgramOp store = memOp(pcs.fresh(), true, dw, 4, storeValue(image, dw, 4, mismatch ? 0x2 : 0x0, rng));
      ProgramOp load = memOp(pcs.fresh(), false, dw, 8);
      std::vector<ProgramOp> program = speculativeRound(pcs, round, {store}, load);
      PortTracker tracker(bench, program);
      label += mismatch ? " (mismatch)" : " (equal bytes)";
      if (!runTracked(bench, tracker, program, 20000)) {
        return false;
      }
      RoundResult result;
      if (!checkSpeculativeRound(bench, tracker, program, image, 2, {1}, mismatch, label, result)) {
        return false;
      }
      int64_t store_retire = tracker.passes(1)[0]->retire_cycle;
      const Pass& first = *result.load_first;
      if (mismatch) {
        check(bench, first.replay_cycle <= store_retire + kStatusLatency, label,
              "replay named in cycle " + cycleText(first.replay_cycle) + ", store retired in cycle " +
                  cycleText(store_retire) + ", expected within three cycles");
        std::printf("[%s] %s: store retired in %ld, replay named %ld cycles later\n", name, label.c_str(),
                    static_cast<long>(store_retire), static_cast<long>(first.replay_cycle - store_retire));
      } else {
        check(bench, first.ready_cycle == store_retire + kStatusLatency, label,
              "ready_index passed the load in cycle " + cycleText(first.ready_cycle) + ", store retired in cycle " +
                  cycleText(store_retire) + ", expected exactly three cycles later");
        std::printf("[%s] %s: store retired in %ld, load ready %ld and retired %ld cycles later\n", name,
                    label.c_str(), static_cast<long>(store_retire),
                    static_cast<long>(first.ready_cycle - store_retire),
                    static_cast<long>(first.retire_cycle - store_retire));
      }
    } else {
      // Ordered: the store address is known before the load issues, and the store data comes late
      // Two dependent hits older than the store delay the load's issue past the store address
      std::vector<ProgramOp> program;
      program.push_back(memOp(pcs.fresh(), false, coldLine(round), 8));
      program.push_back(memOp(pcs.fresh(), false, hotLine(round + 1), 8));
      ProgramOp chain = memOp(pcs.fresh(), false, hotLine(round + 2) + 8, 8);
      chain.dep_base = 1;
      program.push_back(chain);
      ProgramOp store = memOp(pcs.fresh(), true, dw, 4, storeValue(image, dw, 4, 0xf, rng));
      store.dep_data = 0;
      program.push_back(store);
      ProgramOp load = memOp(pcs.fresh(), false, dw + 4, 4);
      load.dep_base = 2;
      program.push_back(load);
      program = numbered(program);
      PortTracker tracker(bench, program);
      label += " (ordered)";
      if (!runTracked(bench, tracker, program, 20000)) {
        return false;
      }
      const Pass& store_pass = *tracker.passes(3)[0];
      std::vector<const Pass*> load_passes = tracker.passes(4);
      uint64_t expected = modelLoad(image, program, 4);
      if (!check(bench, load_passes.size() == 1 && tracker.flushes().empty(), label,
                 "ordered load was flushed or dispatched again")) {
        return false;
      }
      const Pass& load_pass = *load_passes[0];
      check(bench, load_pass.addr_cycle > store_pass.addr_cycle + 4, label,
            "load issued in cycle " + cycleText(load_pass.addr_cycle) + ", store address in cycle " +
                cycleText(store_pass.addr_cycle) + ", so the load was not forced to be ordered");
      check(bench, load_pass.wb_cycle >= 0 && load_pass.wb_cycle < store_pass.retire_cycle, label,
            "ordered load wrote back in cycle " + cycleText(load_pass.wb_cycle) + ", not before the store retired");
      check(bench, load_pass.wb_data == expected, label,
            "value " + hex(load_pass.wb_data) + ", program order gives " + hex(expected));
      check(bench, load_pass.retire_cycle >= 0 && load_pass.retire_cycle <= store_pass.retire_cycle + 1, label,
            "ordered load retired in cycle " + cycleText(load_pass.retire_cycle) + ", store in cycle " +
                cycleText(store_pass.retire_cycle) + ", expected in the same or the next cycle");
      ordered_next_cycle += load_pass.retire_cycle == store_pass.retire_cycle + 1 ? 1 : 0;
      std::printf("[%s] %s: store retired in %ld, load %ld cycles later\n", name, label.c_str(),
                  static_cast<long>(store_pass.retire_cycle),
                  static_cast<long>(load_pass.retire_cycle - store_pass.retire_cycle));
    }
    if (bench.failed() || !bench.idleFor(16)) {
      return false;
    }
  }
  std::printf("[%s] %d ordered loads retired in the cycle after their store\n", name, ordered_next_cycle);
  return finishRun(bench);
}

namespace {

// A collision in aggressive mode, then loads on the load's index observed at global colors 2 and 0.
// With aliasing, the load and the store share one index.
bool collisionObserved(Bench& bench, const TestOptions& options, const char* name, bool aliasing) {
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  // Each index in a predictor word of its own, so that dispatch reads never hold back its updates
  uint64_t pc_high = pcs.withIndex(0x7e0);   // made 3 by a store in the first collision
  uint64_t pc_other = pcs.withIndex(0x5a0);  // the load of the first collision
  uint64_t pc_shared = pcs.withIndex(0x3c0); // the load of the observed collision
  uint64_t pc_store = aliasing ? pc_shared : pcs.withIndex(0x2a0);
  uint64_t a1 = hotLine(0);
  uint64_t a2 = hotLine(1) + 8;
  if (!setUp(bench, name, kModeAggressive, 1.0) || !warmLines(bench, pcs, hotLines())) {
    return false;
  }

  // Phase 1: a collision between different indexes writes 3 into the store's entry
  Memory image = bench.ref().memory();
  ProgramOp setter = memOp(pc_high, true, a1, 4, storeValue(image, a1, 4, 0xf, rng));
  ProgramOp victim = memOp(pc_other, false, a1, 8);
  std::vector<ProgramOp> first = speculativeRound(pcs, 0, {setter}, victim);
  {
    PortTracker tracker(bench, first);
    std::printf("[%s] training index %03x to 3 through a collision\n", name, mdpIndex(pc_high));
    if (!runTracked(bench, tracker, first, 20000)) {
      return false;
    }
    RoundResult result;
    if (!checkSpeculativeRound(bench, tracker, first, image, 2, {1}, true, "training collision", result) ||
        !bench.idleFor(40)) {
      return false;
    }
  }

  // Phase 2: M, then S and L on one index; L performs by color and S proves it wrong
  image = bench.ref().memory();
  enum : size_t { kMiss, kStore, kLoad, kHigh };
  std::vector<ProgramOp> program;
  program.push_back(memOp(pcs.fresh(), false, coldLine(1), 8));
  ProgramOp store = memOp(pc_store, true, a2, 4, storeValue(image, a2, 4, 0xf, rng));
  store.dep_base = kMiss;
  program.push_back(store);
  program.push_back(memOp(aliasPc(pc_shared, 1), false, a2, 8));
  // Held by its color 3 until the port monitor raises the global color
  program.push_back(memOp(aliasPc(pc_high, 1), false, hotLine(2), 8));
  // After the replay: three stores of color 3 take the global color from 3 down to 0
  std::vector<size_t> drops;
  int fillers = 0;
  auto drop = [&](uint64_t step, uint64_t va) {
    ProgramOp op = memOp(aliasPc(pc_high, step), true, va, 8, rng());
    op.dep_base = kLoad;
    drops.push_back(program.size());
    program.push_back(op);
  };
  auto fill = [&](int count) {
    for (int i = 0; i < count; ++i) {
      uint64_t va = hotLine(6 + (fillers / 8) % 2) + static_cast<uint64_t>(fillers % 8) * 8;
      program.push_back(memOp(pcs.fresh(), false, va, 8));
      ++fillers;
    }
  };
  drop(2, hotLine(3));
  fill(5);

  // Observed at global color 2: a load on the load's index, dispatched together with one of color 3
  size_t low_a_prog = program.size();
  program.push_back(memOp(aliasPc(pc_shared, 2), false, hotLine(4), 8));
  size_t high_b_prog = program.size();
  program.push_back(memOp(aliasPc(pc_high, 3), false, hotLine(5), 8));
  fill(8);
  drop(4, hotLine(3) + 8);
  drop(5, hotLine(3) + 16);
  fill(6);

  // Observed at global color 0
  size_t low_b_prog = program.size();
  program.push_back(memOp(aliasPc(pc_shared, 3), false, hotLine(4) + 8, 8));
  fill(1);
  program = numbered(program);
  std::printf("[%s] load index %03x, store index %03x, color 3 index %03x, %zu ops\n", name, mdpIndex(pc_shared),
              mdpIndex(pc_store), mdpIndex(pc_high), program.size());

  PortTracker tracker(bench, program);
  bool monitor_off = false;
  auto after_cycle = [&]() {
    // Stop the monitor once it has raised the global color, so it stays put from here on
    std::vector<const Pass*> held = tracker.passes(kHigh);
    if (!monitor_off && !held.empty() && held.front()->wb_cycle >= 0) {
      writeCsr(bench, kCsrMdpmon, kMonitorOff);
      monitor_off = true;
      std::printf("[%s] cycle %lu: color 3 load released, port monitor turned off\n", name,
                  static_cast<unsigned long>(bench.now()));
    }
  };
  if (!runTracked(bench, tracker, program, 50000, after_cycle)) {
    return false;
  }

  std::string label = aliasing ? "aliasing collision" : "collision";
  RoundResult result;
  if (!checkSpeculativeRound(bench, tracker, program, image, kLoad, {kStore}, true, label, result)) {
    return false;
  }
  check(bench, tracker.replays() == 1 && tracker.flushes().size() == 1, label,
        std::to_string(tracker.replays()) + " replays and " + std::to_string(tracker.flushes().size()) +
            " flushes, expected one of each");

  // First pass: the color 3 load is held until the monitor raises the global color
  const Pass& held = *tracker.passes(kHigh).front();
  int64_t store_addr = tracker.passes(kStore)[0]->addr_cycle;
  check(bench, held.wb_cycle >= 0 && held.wb_cycle < store_addr, label,
        "color 3 load wrote back in cycle " + cycleText(held.wb_cycle) + ", not before the store address in cycle " +
            cycleText(store_addr) + ", so the monitor never raised the global color");
  check(bench, held.wb_cycle - held.addr_cycle >= kMonitorHoldMin, label,
        "color 3 load wrote back " + std::to_string(held.wb_cycle - held.addr_cycle) +
            " cycles after its issue, so it was not held by its color");

  // Second pass, after the replay
  auto second = [&](size_t prog) -> const Pass* {
    std::vector<const Pass*> passes = tracker.passes(prog);
    return passes.size() == 2 ? passes[1] : nullptr;
  };
  const Pass* drop_pass = second(drops[0]);
  const Pass* low_a = second(low_a_prog);
  const Pass* high_b = second(high_b_prog);
  const Pass* low_b_pass = second(low_b_prog);
  if (!check(bench, drop_pass != nullptr && low_a != nullptr && high_b != nullptr && low_b_pass != nullptr, label,
             "ops after the replayed load were not dispatched exactly twice")) {
    return false;
  }
  int64_t unknown_until = drop_pass->addr_cycle;
  check(bench, low_a->dispatch_cycle == high_b->dispatch_cycle && low_a->addr_cycle == high_b->addr_cycle, label,
        "the observing load and the color 3 load were not dispatched and issued together");
  std::printf("[%s] second pass: store address in %ld, shared-index load at color 2 wrote back in %ld, "
              "color 3 load in %ld, shared-index load at color 0 in %ld, replayed load retired in %ld\n",
              name, static_cast<long>(unknown_until), static_cast<long>(low_a->wb_cycle),
              static_cast<long>(high_b->wb_cycle), static_cast<long>(low_b_pass->wb_cycle),
              static_cast<long>(result.load_last->retire_cycle));
  check(bench, high_b->wb_cycle > unknown_until, label,
        "color 3 load performed in cycle " + cycleText(high_b->wb_cycle) +
            " before the older store address in cycle " + cycleText(unknown_until) +
            ", so the global color was not below 3");
  check(bench, low_a->wb_cycle >= 0 && low_a->wb_cycle < unknown_until, label,
        "load on the shared index waited for the store address (wrote back in cycle " + cycleText(low_a->wb_cycle) +
            ", address in cycle " + cycleText(unknown_until) + "), so the entry holds 3" +
            (aliasing ? ", the store's color" : ""));
  check(bench, low_b_pass->wb_cycle > unknown_until, label,
        "load on the shared index performed at global color 0 in cycle " + cycleText(low_b_pass->wb_cycle) +
            ", so the entry holds 0 and the collision left no color");
  check(bench, low_a->dispatch_cycle < result.load_last->retire_cycle &&
                   low_b_pass->dispatch_cycle < result.load_last->retire_cycle,
        label, "observing loads dispatched after the replayed load retired and retrained the entry");
  if (bench.failed()) {
    return false;
  }
  return finishRun(bench);
}

}  // namespace

// Case 4: an aliasing load and store collide, and the load's color must stand in the shared entry
bool testAliasCollision(Bench& bench, const TestOptions& options) {
  return collisionObserved(bench, options, "mdp_alias_collision", true);
}

// The same with the store on its own index, which shows what the observing loads see
bool testCollisionObserved(Bench& bench, const TestOptions& options) {
  return collisionObserved(bench, options, "mdp_collision_observed", false);
}

}  // namespace rdl
