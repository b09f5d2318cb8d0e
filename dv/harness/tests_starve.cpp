// Progress of the oldest miss
#include <algorithm>
#include <cstdio>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "cluster_bench.h"
#include "cluster_common.h"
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

// A load covered in part by an older store waits until that store is written into the L1, behind
// every older drain. Each of the 24 SQ and 4 store buffer entries ahead may need one GetM with its
// dirty victim.
constexpr int64_t kStoreEntries = 28;
constexpr int64_t kOneDrainBound = kWaitBound + kStoreEntries * (kVictimHold + kMissTime);

// Interface bound on the oldest load behind a partly covering store, in cycles counted while this
// core has no request, grant, PutAck or snoop answer outstanding on the cluster port
constexpr int64_t kCountedBound = 1500;

struct CountedWait {
  size_t cursor = ~static_cast<size_t>(0);
  int64_t count = 0;
  int64_t longest = 0;
  int64_t longest_prog = -1;
};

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

// Loads and stores over the lines of one set, doublewords only or of every size. One load in
// eight has its address issued late, so that the younger misses behind it reach the MSHRs first.
std::vector<ProgramOp> setProgram(uint64_t seed, int count, bool doublewords) {
  GenConfig gen;
  if (doublewords) {
    gen.size_weights[0] = 0;
    gen.size_weights[1] = 0;
    gen.size_weights[2] = 0;
  }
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
                  const std::vector<size_t>& loads, int64_t bound, OldestWait& wait) {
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
    if (pass->wb_cycle < 0 && length > bound) {
      bench.fail("oldest load " + std::to_string(prog) + " to " + hexText(program[prog].vaddr()) +
                 " issued in " + std::to_string(pass->addr_cycle) + " and oldest since " +
                 std::to_string(wait.since) + " has not written back after " + std::to_string(length) +
                 " cycles, bound " + std::to_string(bound) + "; " + bench.core().oldestState());
      return;
    }
    if (pass->retire_cycle < 0) {
      return;
    }

    // Retired, so the next load is the oldest from this cycle
    if (length > 0) {
      ++wait.waited;
    }
    if (length > bound / 2) {
      ++wait.slow;
    }
    ++wait.cursor;
    wait.since = now;
  }
}

// Counts the cycles of the interface rule for the oldest load: it is the oldest unretired load, its
// address is issued and every older store has retired, and the cluster port of the core is idle
void countOldest(Bench& bench, const PortTracker& tracker, const std::vector<ProgramOp>& program,
                 const std::vector<size_t>& loads, const std::vector<int64_t>& older_store, const OldestWait& wait,
                 CountedWait& counted) {
  if (wait.cursor >= loads.size()) {
    return;
  }
  if (counted.cursor != wait.cursor) {
    counted.cursor = wait.cursor;
    counted.count = 0;
  }
  size_t prog = loads[wait.cursor];
  int64_t now = static_cast<int64_t>(bench.now());
  std::vector<const Pass*> passes = tracker.passes(prog);
  const Pass* pass = passes.empty() ? nullptr : passes.back();
  if (pass == nullptr || pass->flush_cycle >= 0 || pass->addr_cycle < 0 || pass->addr_cycle >= now ||
      pass->wb_cycle >= 0 || now <= wait.since) {
    return;
  }
  int64_t store = older_store[wait.cursor];
  if (store >= 0) {
    std::vector<const Pass*> store_passes = tracker.passes(static_cast<size_t>(store));
    if (store_passes.empty() || store_passes.back()->retire_cycle < 0 || store_passes.back()->retire_cycle >= now) {
      return;
    }
  }
  bool busy = bench.top().lsu_l2_req_valid_o || bench.l2().openGets(0, false) > 0 || bench.l2().putPending(0) ||
              bench.l2().openSnoops(0) > 0;
  if (busy) {
    return;
  }
  ++counted.count;
  if (counted.count > counted.longest) {
    counted.longest = counted.count;
    counted.longest_prog = static_cast<int64_t>(prog);
  }
  if (counted.count > kCountedBound) {
    bench.fail("oldest load " + std::to_string(prog) + " to " + hexText(program[prog].vaddr()) + " has waited " +
               std::to_string(counted.count) + " counted cycles with the cluster port idle, interface bound " +
               std::to_string(kCountedBound) + "; " + bench.core().oldestState());
  }
}

bool starveOldest(Bench& bench, const TestOptions& options, bool doublewords) {
  const char* name = doublewords ? "starve_oldest" : "starve_oldest_mixed";
  const int64_t bound = doublewords ? kWaitBound : kOneDrainBound;
  CoreConfig core;
  core.addr_delay_max = 6;
  bench.core().setConfig(core);
  bench.l2().setConfig(slowL2());
  bench.reset(5);

  // Static because the core model keeps a pointer to the program it last ran
  static std::vector<ProgramOp> program;
  program = setProgram(options.seed, 1200, doublewords);
  std::vector<size_t> loads;
  std::vector<int64_t> older_store;
  int64_t last_store = -1;
  for (size_t i = 0; i < program.size(); ++i) {
    if (!program[i].is_store) {
      loads.push_back(i);
      older_store.push_back(last_store);
    } else {
      last_store = static_cast<int64_t>(i);
    }
  }
  std::printf("[%s] %zu ops, %zu loads over %d lines of set 0, %s, grants %d to %d cycles, PutAcks %d to %d, "
              "bound on the oldest load %lld cycles\n",
              name, program.size(), loads.size(), kStarveLines, doublewords ? "doublewords" : "1 to 8 bytes", kGrantMin, kGrantMax, kPutAckMin, kPutAckMax,
              static_cast<long long>(bound));

  // Run with the oldest load followed every cycle
  PortTracker tracker(bench, program);
  OldestWait wait;
  CountedWait counted;
  wait.since = static_cast<int64_t>(bench.now());
  uint64_t next_report = bench.now() + 2000;
  bool ran = runTracked(bench, tracker, program, 200000, [&]() {
    if (!doublewords) {
      countOldest(bench, tracker, program, loads, older_store, wait, counted);
    }
    followOldest(bench, tracker, program, loads, bound, wait);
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
              static_cast<long long>(bound), static_cast<long long>(wait.waited),
              static_cast<long long>(wait.slow), static_cast<unsigned long long>(bench.l2().getCount()),
              static_cast<unsigned long long>(bench.l2().putCount()));
  std::printf("MEASURE top.%s.seed%llu.longest_oldest_wait %lld bound %lld\n", name,
              static_cast<unsigned long long>(options.seed), static_cast<long long>(wait.longest),
              static_cast<long long>(bound));
  if (!doublewords) {
    std::printf("MEASURE top.%s.seed%llu.oldest_counted_wait %lld bound %lld (load %lld)\n", name,
                static_cast<unsigned long long>(options.seed), static_cast<long long>(counted.longest),
                static_cast<long long>(kCountedBound), static_cast<long long>(counted.longest_prog));
  }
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


bool testStarveOldest(Bench& bench, const TestOptions& options) { return starveOldest(bench, options, true); }

bool testStarveOldestMixed(Bench& bench, const TestOptions& options) {
  return starveOldest(bench, options, false);
}

// Four lines of core 0 alone beside the ten shared lines of set 0, so that core 0 misses into the
// set while the other cores take its shared lines away with snoops
constexpr uint64_t kOwnBase = 0x80700000ull;
constexpr int kOwnLines = 4;

// Each Get of core 0 can wait at the L2 behind one request of every other core to its line, and
// each of those behind a held snoop and a miss. The slack covers the issue delay and the retire.
constexpr int64_t kClusterBound = kWaitBound + 3 * (static_cast<int64_t>(kSnoopHoldLimit) + kMissTime) + 64;

// With accesses of 2 and 4 bytes a load covered in part by an older store waits until that store
// is written into the L1, behind every older drain. Each of the 24 SQ and 4 store buffer entries
// ahead may need one GetM with its dirty victim, served like a miss of core 0.
constexpr int64_t kDrainBound =
    kClusterBound + 28 * (kVictimHold + kMissTime + 3 * (static_cast<int64_t>(kSnoopHoldLimit) + kMissTime));

// Core 0 is followed from its retires: a load retires soon after its writeback, and it becomes the
// oldest unretired load at the retire of the load before it, so the gap between two load retires
// holds its whole wait as the oldest.
bool starveCluster(ClusterBench& bench, const TestOptions& options, bool doublewords) {
  const char* name = bench.name().c_str();
  const int64_t bound = doublewords ? kClusterBound : kDrainBound;
  CoreConfig core;
  core.addr_delay_max = 6;
  bench.setCoreConfig(core);
  L2Config l2 = slowL2();
  l2.snoop_stall_prob = 0.2;
  l2.sresp_ready_prob = 0.7;
  bench.l2().setConfig(l2);
  bench.reset(5);

  // Programs over set 0
  std::set<int> sets;
  SharedMix shared = sharedLines();
  shared.lines.erase(shared.lines.begin(), shared.lines.begin() + 4);
  shared.doublewords = 8;
  shared.store_prob = 0.5;
  SharedMix own = shared;
  std::vector<uint64_t> private_lines = lineRange(kOwnBase, kOwnLines, 4096);
  own.lines.insert(own.lines.end(), private_lines.begin(), private_lines.end());
  std::vector<std::vector<ProgramOp>> programs(bench.cores());
  std::vector<const std::vector<ProgramOp>*> pointers;
  for (int index = 0; index < bench.cores(); ++index) {
    programs[index] = sharedProgram(bench, index, index == 0 ? own : shared, 1000, sets);
    pointers.push_back(&programs[index]);
  }

  // Widen every access to its doubleword, so that no load waits for a drain
  for (std::vector<ProgramOp>& program : programs) {
    for (ProgramOp& op : program) {
      if (doublewords) {
        uint64_t doubleword = op.vaddr() & ~7ull;
        op.size = 8;
        op.base = doubleword - static_cast<uint64_t>(static_cast<int64_t>(op.offset));
      }
    }
  }
  size_t own_loads = 0;
  for (const ProgramOp& op : programs[0]) {
    own_loads += op.is_store ? 0 : 1;
  }
  std::printf("[%s] %d cores over %zu shared lines of set %d, core 0 also over %d lines of its own, %s, "
              "bound on the oldest load of core 0 %lld cycles\n",
              name, bench.cores(), shared.lines.size(), setOf(shared.lines.front()), kOwnLines,
              doublewords ? "doublewords" : "2, 4 and 8 bytes", static_cast<long long>(bound));

  // Gap between two load retires of core 0, and the cycles of the interface count since the last retire
  int64_t last_retire = static_cast<int64_t>(bench.now());
  int64_t last_any_retire = last_retire;
  int64_t count = 0;
  int64_t longest_count = 0;
  int64_t longest_count_seq = -1;
  int snoops_open = 0;
  int64_t longest = 0;
  int64_t longest_seq = -1;
  size_t retired = 0;
  bench.setRetireHook([&](int index, const ProgramOp& op, uint64_t, uint64_t now) {
    if (index != 0) {
      return;
    }
    last_any_retire = static_cast<int64_t>(now);
    count = 0;
    if (op.is_store || op.commits()) {
      return;
    }
    int64_t gap = static_cast<int64_t>(now) - last_retire;
    if (gap > longest) {
      longest = gap;
      longest_seq = op.seq;
    }
    if (gap > bound) {
      bench.fail("core 0 load " + std::to_string(op.seq) + " to " + hexText(op.vaddr()) + " retired " +
                 std::to_string(gap) + " cycles after the load before it, bound " + std::to_string(bound));
    }
    last_retire = static_cast<int64_t>(now);
    ++retired;
    if (retired % 100 == 0) {
      std::printf("[%s] cycle %llu: %zu of %zu loads of core 0 retired, longest wait %lld cycles\n", name,
                  static_cast<unsigned long long>(now), retired, own_loads, static_cast<long long>(longest));
      std::fflush(stdout);
    }
  });

  // Check the bound while a load waits too, because a hung load stops every retire of core 0
  bool core_done = false;
  bench.setPortHook([&](int index, const L2Drive& drive, const L2Sample& sample) {
    if (index != 0 || bench.failed()) {
      return;
    }
    core_done = core_done || retired == own_loads;

    // Count the cycle when core 0 has ops in flight and nothing outstanding on its cluster port. Every
    // op that retires while a load is unretired is older than it, so the count restarts at each
    // retire of core 0, and it includes the address issue delay of the load, which the rule leaves out.
    if (drive.snoop_valid && sample.snoop_ready) {
      ++snoops_open;
    }
    if (sample.sresp_valid && drive.sresp_ready &&
        (sample.sresp.op == SRESP_SNOOP_ACK || (sample.sresp.op == SRESP_SNOOP_ACK_DATA && sample.sresp.beat == 1))) {
      --snoops_open;
    }
    bool busy = sample.req_valid || bench.l2().openGets(0, false) > 0 || bench.l2().putPending(0) || snoops_open > 0;
    if (!doublewords && !core_done && bench.core(0).inFlight() > 0 &&
        static_cast<int64_t>(bench.now()) > last_any_retire && !busy) {
      ++count;
      if (count > longest_count) {
        longest_count = count;
        longest_count_seq = static_cast<int64_t>(retired);
      }
      if (count > kCountedBound) {
        bench.fail("core 0 load " + std::to_string(retired) + " of " + std::to_string(own_loads) + " waited " +
                   std::to_string(count) + " counted cycles with the cluster port idle, interface bound " +
                   std::to_string(kCountedBound) + "; " + bench.core(0).oldestState());
      }
    }
    int64_t gap = static_cast<int64_t>(bench.now()) - last_retire;
    if (!core_done && gap > bound) {
      bench.fail("no load of core 0 retired for " + std::to_string(gap) + " cycles after load " +
                 std::to_string(retired) + " of " + std::to_string(own_loads) + ", bound " +
                 std::to_string(bound) + "; " + bench.core(0).oldestState());
    }
  });
  bool ok = bench.run(pointers, 3000000);
  bench.setRetireHook(nullptr);
  bench.setPortHook(nullptr);
  summary(bench);
  std::printf("[%s] longest wait of the oldest load of core 0 %lld cycles (load %lld), bound %lld, %llu snoops\n",
              name, static_cast<long long>(longest), static_cast<long long>(longest_seq),
              static_cast<long long>(bound), static_cast<unsigned long long>(bench.l2().snoopCount()));
  std::printf("MEASURE top.%s.seed%llu.longest_oldest_wait %lld bound %lld\n",
              doublewords ? "starve_cluster" : "starve_cluster_mixed", static_cast<unsigned long long>(options.seed), static_cast<long long>(longest),
              static_cast<long long>(bound));
  if (!doublewords) {
    std::printf("MEASURE top.starve_cluster_mixed.seed%llu.oldest_counted_wait %lld bound %lld (load %lld)\n",
                static_cast<unsigned long long>(options.seed), static_cast<long long>(longest_count),
                static_cast<long long>(kCountedBound), static_cast<long long>(longest_count_seq));
  }
  if (!ok) {
    return false;
  }
  if (retired != own_loads) {
    bench.fail(std::to_string(retired) + " of " + std::to_string(own_loads) + " loads of core 0 retired");
    return false;
  }
  if (!reached(bench, bench.l2().snoopCount() >= 200, "200 snoops")) {
    return false;
  }
  return bench.quiesce(64) && bench.sweepAndCheck(sets);
}

bool testStarveCluster(ClusterBench& bench, const TestOptions& options) { return starveCluster(bench, options, true); }

bool testStarveClusterMixed(ClusterBench& bench, const TestOptions& options) {
  return starveCluster(bench, options, false);
}

}  // namespace

const std::vector<TestEntry>& starveTests() {
  static const std::vector<TestEntry> tests = {
      {"starve_oldest", testStarveOldest},
      {"starve_oldest_mixed", testStarveOldestMixed},
  };
  return tests;
}

const std::vector<ClusterTestEntry>& starveClusterTests() {
  static const std::vector<ClusterTestEntry> tests = {
      {"starve_cluster", 4, testStarveCluster},
      {"starve_cluster_mixed", 4, testStarveClusterMixed},
  };
  return tests;
}

}  // namespace rdl
