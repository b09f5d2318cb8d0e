// Stall counters and the tests of their accounting
#include <cstdio>
#include <sstream>

#include "tests.h"

namespace rdl {

namespace {

constexpr uint64_t kPerfBase = 0x80000000ull;

std::string pairs(const char* const* names, const uint64_t* counts, int size) {
  std::ostringstream out;
  for (int i = 0; i < size; ++i) {
    out << " " << names[i] << " " << counts[i];
  }
  return out.str();
}

}  // namespace

bool reportStalls(Bench& bench, const std::string& prefix, uint64_t cycles) {
  const StallCounters& stalls = bench.core().stalls();

  // Oldest-op classes, which add up to the cycle count
  std::ostringstream oldest;
  for (int stall = 0; stall < kStallCount; ++stall) {
    oldest << " " << stallName(stall) << " " << stalls.oldest[stall];
  }
  std::printf("MEASURE %s_retire_stalls cycles %lu%s\n", prefix.c_str(), static_cast<unsigned long>(cycles),
              oldest.str().c_str());

  // Dispatch, pipe slots and replays
  static const char* const kDispatch[] = {"wanted", "lq_full", "sq_full", "lq_near_full", "sq_near_full", "other"};
  const uint64_t dispatch[] = {stalls.dispatch_wanted,  stalls.dispatch_lq_full, stalls.dispatch_sq_full,
                               stalls.dispatch_lq_near, stalls.dispatch_sq_near, stalls.dispatch_other};
  std::printf("MEASURE %s_dispatch_stalls%s\n", prefix.c_str(), pairs(kDispatch, dispatch, 6).c_str());
  static const char* const kSlots[] = {"addr_0", "addr_1", "addr_2", "addr_3", "data_1", "wb_0", "wb_1",
                                       "wb_2", "wb_3", "retire_0", "retire_1", "retire_2"};
  const uint64_t slots[] = {stalls.addr_slots[0], stalls.addr_slots[1], stalls.addr_slots[2], stalls.addr_slots[3],
                            stalls.data_slots,    stalls.wb_slots[0],   stalls.wb_slots[1],   stalls.wb_slots[2],
                            stalls.wb_slots[3],   stalls.retired[0],    stalls.retired[1],    stalls.retired[2]};
  std::printf("MEASURE %s_slots%s\n", prefix.c_str(), pairs(kSlots, slots, 12).c_str());
  static const char* const kReplays[] = {"replays", "stale", "matched", "unwritten", "refetched_ops",
                                         "early_loads"};
  const uint64_t replays[] = {bench.core().stats().replays, stalls.replays_stale, stalls.replays_matched,
                              stalls.replays_unwritten, stalls.refetched_ops, stalls.early_loads};
  std::printf("MEASURE %s_replays%s\n", prefix.c_str(), pairs(kReplays, replays, 6).c_str());
  static const char* const kWaits[] = {"operand_waits", "data_waits"};
  const uint64_t waits[] = {stalls.operand_waits, stalls.data_waits};
  std::printf("MEASURE %s_waits%s\n", prefix.c_str(), pairs(kWaits, waits, 2).c_str());
  std::fflush(stdout);

  // Check the accounting
  if (stalls.cycles != cycles || stalls.oldestSum() != cycles) {
    bench.fail(prefix + ": stall classes add up to " + std::to_string(stalls.oldestSum()) + " over " +
               std::to_string(stalls.cycles) + " counted cycles, the run took " + std::to_string(cycles));
  } else if (stalls.oldest[kStallUnexplained] != 0) {
    bench.fail(prefix + ": " + std::to_string(stalls.oldest[kStallUnexplained]) +
               " cycles in which the oldest op met every retire rule and a retire slot was free");
  } else if (stalls.retired[0] + stalls.retired[1] + stalls.retired[2] != cycles ||
             stalls.wb_slots[0] + stalls.wb_slots[1] + stalls.wb_slots[2] + stalls.wb_slots[3] != cycles ||
             stalls.addr_slots[0] + stalls.addr_slots[1] + stalls.addr_slots[2] + stalls.addr_slots[3] != cycles) {
    bench.fail(prefix + ": a slot histogram does not add up to the cycle count");
  } else if (stalls.replays_stale + stalls.replays_matched + stalls.replays_unwritten !=
             bench.core().stats().replays) {
    bench.fail(prefix + ": replay causes do not add up to the replays");
  }
  return !bench.failed();
}

namespace {

// Random traffic with every kind of core stall, flush and replay, counted from reset to the end
bool testStallAccounting(Bench& bench, const TestOptions& options) {
  uint64_t mode = options.seed % 3;
  CoreConfig core;
  core.flush_prob = 0.01;
  core.wrong_path_prob = 0.03;
  core.data_late_prob = 0.2;
  core.speculative_loads = mode != 0;
  bench.core().setConfig(core);
  bench.reset(5);
  CsrReq req;
  req.write = true;
  req.addr = 0x7C0;
  req.wdata = mode;
  bench.queueCsr(req);

  // Small lines for forwarding and replays, a set of 20 lines for misses
  GenConfig gen;
  gen.lines = spreadLines(kPerfBase, 4, 64);
  std::vector<uint64_t> conflict = spreadLines(kPerfBase + 0x300000, 20, 4096);
  gen.lines.insert(gen.lines.end(), conflict.begin(), conflict.end());
  gen.dw_per_line = 4;
  gen.store_prob = 0.45;
  gen.dep_prob = 0.4;
  Generator generator(gen, options.seed);
  std::vector<ProgramOp> program = generator.program(4000);
  auto junk = std::make_shared<Generator>(gen, options.seed ^ 0x77);
  bench.core().setJunkSource([junk]() { return junk->next(-1); });

  bench.core().clearStalls();
  uint64_t start = bench.now();
  std::printf("[stall_accounting] mode %lu, 4000 ops\n", static_cast<unsigned long>(mode));
  if (!bench.runProgram(program, 1000000)) {
    return false;
  }
  uint64_t cycles = bench.now() - start;
  bench.core().setJunkSource(nullptr);
  if (!reportStalls(bench, "stall_accounting", cycles)) {
    return false;
  }

  // The run must reach the classes it exists for
  const StallCounters& stalls = bench.core().stalls();
  const int needed[] = {kStallFlush, kStallNotIssued, kStallIssue, kStallLoadMiss,
                        kStallLoadWait, kStallReadyOther, kStallStore, kStallBandwidth, kStallRetireHold};
  for (int stall : needed) {
    if (stalls.oldest[stall] == 0) {
      bench.fail(std::string("never reached: a cycle of class ") + stallName(stall));
      return false;
    }
  }
  if (stalls.operand_waits == 0 || stalls.data_waits == 0) {
    bench.fail("never reached: an op held by its operand, and a store waiting for its data");
    return false;
  }
  const auto& stats = bench.core().stats();
  uint64_t retired_ops = stalls.retired[1] + 2 * stalls.retired[2];
  if (retired_ops != stats.loads_retired + stats.stores_retired + stats.commits) {
    bench.fail("retire slots used " + std::to_string(retired_ops) + ", ops retired " +
               std::to_string(stats.loads_retired + stats.stores_retired + stats.commits));
    return false;
  }
  CoreConfig calm = core;
  calm.flush_prob = 0.0;
  calm.wrong_path_prob = 0.0;
  bench.core().setConfig(calm);
  return bench.idleFor(64) && bench.readBack(400000);
}

// Reset with a steady core and a fast L2 that grants E, then store once to every line to own it in M
bool ownLinesInM(Bench& bench, const std::vector<uint64_t>& lines, bool numbered) {
  bench.core().setConfig(steadyCore());
  L2Config l2;
  l2.grant_shared_prob = 0.0;
  l2.min_delay = 1;
  l2.max_delay = 2;
  bench.l2().setConfig(l2);
  bench.reset(5);
  std::vector<ProgramOp> warm;
  for (size_t i = 0; i < lines.size(); ++i) {
    ProgramOp op;
    op.seq = static_cast<int64_t>(i);
    op.pc = 0x80004000ull;
    op.is_store = true;
    op.base = lines[i];
    op.value = numbered ? i : 0;
    warm.push_back(op);
  }
  return bench.runProgram(warm, 20000) && bench.idleFor(64);
}

// One op of a hit stream, with its PC cycling through 64 instructions
ProgramOp streamOp(int seq, uint64_t pc_base, bool is_store, uint64_t address, uint64_t value) {
  ProgramOp op;
  op.seq = seq;
  op.pc = pc_base + static_cast<uint64_t>(seq % 64) * 4;
  op.is_store = is_store;
  op.base = address;
  op.value = value;
  return op;
}

// Runs a stream from cleared stall counters and reports them, giving its cycles or 0 on a failure
uint64_t runStream(Bench& bench, const std::vector<ProgramOp>& program, uint64_t limit, const std::string& prefix) {
  bench.core().clearStalls();
  uint64_t start = bench.now();
  if (!bench.runProgram(program, limit)) {
    return 0;
  }
  uint64_t cycles = bench.now() - start;
  return reportStalls(bench, prefix, cycles) ? cycles : 0;
}

// Store streams of hits, to show how fast committed stores leave the store queue
bool testStoreStreams(Bench& bench, const TestOptions&) {
  std::vector<uint64_t> lines = spreadLines(kPerfBase + 0x40000, 8, 64);
  if (!ownLinesInM(bench, lines, true)) {
    return false;
  }

  // Each pattern gives the line of op i, and whether it is a store
  struct Pattern {
    const char* name;
    int lines;
    int store_every;  // 1: stores only, 3: two loads and a store
    bool loads_only;
  };
  const Pattern patterns[] = {
      {"loads", 4, 1, true},          {"stores_one_line", 1, 1, false},  {"stores_two_lines", 2, 1, false},
      {"stores_eight_lines", 8, 1, false}, {"mix_one_line", 1, 3, false}, {"mix_two_lines", 2, 3, false},
  };
  constexpr int kOps = 1200;
  for (const Pattern& pattern : patterns) {
    std::vector<ProgramOp> program;
    int stores = 0;
    for (int i = 0; i < kOps; ++i) {
      bool is_store = !pattern.loads_only && i % pattern.store_every == 0;
      int index = is_store ? stores++ : i;
      uint64_t line = lines[static_cast<size_t>(index % pattern.lines)];
      uint64_t dword = static_cast<uint64_t>((index / pattern.lines) % 8);
      if (pattern.loads_only) {
        line = lines[static_cast<size_t>((i / 8) % pattern.lines)];
        dword = static_cast<uint64_t>(i % 8);
      }
      program.push_back(streamOp(i, 0x80005000ull, is_store, line + dword * 8, 0x1000ull * static_cast<uint64_t>(i) + 7));
    }
    std::string prefix = std::string("store_streams_") + pattern.name;
    uint64_t cycles = runStream(bench, program, 200000, prefix);
    if (cycles == 0) {
      return false;
    }
    std::printf("MEASURE %s_ops_per_cycle %.3f\n", prefix.c_str(), static_cast<double>(kOps) / cycles);
    if (!bench.idleFor(64)) {
      return false;
    }
  }
  return bench.readBack(100000);
}

// The 1.9 ops per cycle of bank-disjoint hits, with one op in three a store
bool testOpsPerCycleMixed(Bench& bench, const TestOptions&) {
  std::vector<uint64_t> lines = spreadLines(kPerfBase + 0x48000, 4, 64);
  if (!ownLinesInM(bench, lines, false)) {
    return false;
  }

  // Consecutive ops walk the banks of one line, then move to the next line
  constexpr int kOps = 10000;
  std::vector<ProgramOp> program;
  for (int i = 0; i < kOps; ++i) {
    uint64_t address = lines[static_cast<size_t>((i / 8) % lines.size())] + static_cast<uint64_t>(i % 8) * 8;
    program.push_back(streamOp(i, 0x80006000ull, i % 3 == 2, address, 0x10001ull * static_cast<uint64_t>(i)));
  }
  bench.core().clearStats();
  if (runStream(bench, program, 400000, "ops_per_cycle_mixed") == 0) {
    return false;
  }
  const auto& stats = bench.core().stats();
  uint64_t cycles = stats.last_retire_cycle - stats.first_dispatch_cycle + 1;
  double rate = static_cast<double>(kOps) / static_cast<double>(cycles);
  std::printf("[ops_per_cycle_mixed] %d ops, %lu stores, from cycle %lu to %lu\n", kOps,
              static_cast<unsigned long>(stats.stores_retired), static_cast<unsigned long>(stats.first_dispatch_cycle),
              static_cast<unsigned long>(stats.last_retire_cycle));
  const IssueRules& rules = bench.issueRules();
  std::printf("[ops_per_cycle_mixed] addresses on slots 0, 1 and 2: %lu, %lu, %lu\n",
              static_cast<unsigned long>(rules.addrIssues(0)), static_cast<unsigned long>(rules.addrIssues(1)),
              static_cast<unsigned long>(rules.addrIssues(2)));
  std::printf("MEASURE ops_per_cycle_mixed %.3f target 1.9\n", rate);
  if (rate < 1.9) {
    bench.fail("memory ops per cycle " + std::to_string(rate) + " with one store in three, target 1.9");
    return false;
  }
  return bench.idleFor(64) && bench.readBack(100000);
}

}  // namespace

const std::vector<TestEntry>& perfTests() {
  static const std::vector<TestEntry> tests = {
      {"stall_accounting", testStallAccounting},
      {"store_streams", testStoreStreams},
      {"ops_per_cycle_mixed", testOpsPerCycleMixed},
  };
  return tests;
}

}  // namespace rdl
