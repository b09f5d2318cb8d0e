// Progress of the oldest miss
#include <algorithm>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "port_rig.h"
#include "tests.h"

namespace rdl {

namespace {

// Twelve lines of cache set 0, four more than the ways
constexpr uint64_t kStarveBase = 0x80600000ull;
constexpr int kStarveLines = 12;

// Cache and cluster port figures
constexpr int64_t kMshrs = 8;
constexpr int64_t kVictimEntries = 2;
constexpr int64_t kPinCycles = 16;

// Slow L2
constexpr int kGrantMin = 20;
constexpr int kGrantMax = 60;
constexpr int kPutAckMin = 40;
constexpr int kPutAckMax = 200;
constexpr double kReqReady = 0.8;

// A victim entry is held from its eviction through both PutM beats to the PutAck. The slack
// covers the eviction read and PutM beats refused at a request ready of 0.8.
constexpr int64_t kVictimHold = kPutAckMax + 16;

// A Get leaves, its grant comes and both beats fill the line, which is then written and settles
constexpr int64_t kMissTime = kGrantMax + 24;

// Every MSHR ahead of the oldest load evicts a dirty line through the two victim entries, then the
// oldest load evicts its own, misses and replays while its fill is pinned
constexpr int64_t kWaitBound =
    (kMshrs / kVictimEntries + 1) * kVictimHold + 2 * kMissTime + kPinCycles + 32;

struct OldestWait {
  size_t cursor = 0;
  int64_t since = 0;
  int64_t longest = 0;
  int64_t longest_prog = -1;
  int64_t waited = 0;
  int64_t slow = 0;
};

L2Config slowL2() {
  L2Config config;
  config.req_ready_prob = kReqReady;
  config.min_delay = kGrantMin;
  config.max_delay = kGrantMax;
  config.grant_shared_prob = 0.3;
  config.grants_before_put_acks = true;
  config.put_ack_min_delay = kPutAckMin;
  config.put_ack_max_delay = kPutAckMax;
  return config;
}

// Loads and stores drawn over the lines of one set. Every eighth load has its address issued
// late, so that the younger misses behind it reach the MSHRs first.
std::vector<ProgramOp> setProgram(uint64_t seed, int count) {
  GenConfig gen;
  gen.lines = spreadLines(kStarveBase, kStarveLines, 4096);
  gen.store_prob = 0.5;
  gen.dep_prob = 0.1;
  Generator generator(gen, seed);
  std::vector<ProgramOp> program = generator.program(count);
  std::mt19937_64 rng(seed ^ 0x57a7e);
  for (ProgramOp& op : program) {
    if (!op.is_store && rng() % 8 == 0) {
      op.addr_delay = 30 + static_cast<int>(rng() % 30);
    }
  }
  return program;
}

// Follows the oldest unretired load and fails when it waits past the bound. The wait starts when
// the load is both the oldest unretired load and issued, and ends at its writeback.
void followOldest(Bench& bench, const PortTracker& tracker, const std::vector<ProgramOp>& program,
                  const std::vector<size_t>& loads, OldestWait& wait) {
  int64_t now = static_cast<int64_t>(bench.now());
  while (wait.cursor < loads.size()) {
    size_t prog = loads[wait.cursor];
    std::vector<const Pass*> passes = tracker.passes(prog);
    const Pass* pass = passes.empty() ? nullptr : passes.back();
    if (pass == nullptr || pass->flush_cycle >= 0 || pass->addr_cycle < 0) {
      return;
    }
    int64_t start = std::max(pass->addr_cycle, wait.since);
    int64_t end = pass->wb_cycle >= 0 ? pass->wb_cycle : now;
    int64_t length = std::max<int64_t>(0, end - start);
    if (length > wait.longest) {
      wait.longest = length;
      wait.longest_prog = static_cast<int64_t>(prog);
    }
    if (pass->wb_cycle < 0 && length > kWaitBound) {
      bench.fail("oldest load " + std::to_string(prog) + " to " + hexText(program[prog].vaddr()) +
                 " issued in " + std::to_string(pass->addr_cycle) + " and oldest since " +
                 std::to_string(wait.since) + " has not written back after " + std::to_string(length) +
                 " cycles, bound " + std::to_string(kWaitBound) + "; " + bench.core().oldestState());
      return;
    }
    if (pass->retire_cycle < 0) {
      return;
    }

    // Retired, so the next load is the oldest from this cycle
    if (length > 0) {
      ++wait.waited;
    }
    if (length > kWaitBound / 2) {
      ++wait.slow;
    }
    ++wait.cursor;
    wait.since = now;
  }
}

bool testStarveOldest(Bench& bench, const TestOptions& options) {
  const char* name = "starve_oldest";
  CoreConfig core;
  core.addr_delay_max = 6;
  bench.core().setConfig(core);
  bench.l2().setConfig(slowL2());
  bench.reset(5);

  // Static because the core model keeps a pointer to the program it last ran
  static std::vector<ProgramOp> program;
  program = setProgram(options.seed, 1200);
  std::vector<size_t> loads;
  for (size_t i = 0; i < program.size(); ++i) {
    if (!program[i].is_store) {
      loads.push_back(i);
    }
  }
  std::printf("[%s] %zu ops, %zu loads over %d lines of set 0, grants %d to %d cycles, PutAcks %d to %d, "
              "bound on the oldest load %lld cycles\n",
              name, program.size(), loads.size(), kStarveLines, kGrantMin, kGrantMax, kPutAckMin, kPutAckMax,
              static_cast<long long>(kWaitBound));

  // Run with the oldest load followed every cycle
  PortTracker tracker(bench, program);
  OldestWait wait;
  wait.since = static_cast<int64_t>(bench.now());
  uint64_t next_report = bench.now() + 2000;
  bool ran = runTracked(bench, tracker, program, 200000, [&]() {
    followOldest(bench, tracker, program, loads, wait);
    if (bench.now() >= next_report) {
      next_report += 2000;
      std::printf("[%s] cycle %llu: %zu of %zu loads retired, longest wait %lld cycles, %llu gets, %llu puts\n",
                  name, static_cast<unsigned long long>(bench.now()), wait.cursor, loads.size(),
                  static_cast<long long>(wait.longest), static_cast<unsigned long long>(bench.l2().getCount()),
                  static_cast<unsigned long long>(bench.l2().putCount()));
      std::fflush(stdout);
    }
  });
  std::printf("[%s] longest wait of the oldest load %lld cycles (load %lld), bound %lld, %lld loads waited as "
              "oldest, %lld past half the bound, %llu gets, %llu puts\n",
              name, static_cast<long long>(wait.longest), static_cast<long long>(wait.longest_prog),
              static_cast<long long>(kWaitBound), static_cast<long long>(wait.waited),
              static_cast<long long>(wait.slow), static_cast<unsigned long long>(bench.l2().getCount()),
              static_cast<unsigned long long>(bench.l2().putCount()));
  std::printf("MEASURE top.%s.longest_oldest_wait %lld\n", name, static_cast<long long>(wait.longest));
  if (!ran) {
    return false;
  }

  // The run must have met the case it exists for
  if (!check(bench, wait.cursor == loads.size(), name, "not every load was followed to its retire") ||
      !check(bench, wait.waited >= static_cast<int64_t>(loads.size()) / 4, name,
             "never reached: a quarter of the loads waited as the oldest") ||
      !check(bench, bench.l2().putCount() >= 100, name, "never reached: 100 dirty evictions")) {
    return false;
  }
  return finishRun(bench);
}

}  // namespace

const std::vector<TestEntry>& starveTests() {
  static const std::vector<TestEntry> tests = {
      {"starve_oldest", testStarveOldest},
  };
  return tests;
}

}  // namespace rdl
