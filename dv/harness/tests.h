// Top-level tests
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "bench.h"
#include "program.h"

namespace rdl {

struct TestOptions {
  uint64_t seed = 1;
  bool stop_on_assert = true;
  bool clean_upgrades = false;
  uint64_t status_grace = 1;
  uint64_t log_from = 1;
  uint64_t log_to = 0;
  int address_slots = kAddrSlots;
  // Part of a litmus mix to run, from its first shape; a count of 0 runs to the last shape
  int shape_first = 0;
  int shape_count = 0;
};

struct TestEntry {
  const char* name;
  bool (*run)(Bench& bench, const TestOptions& options);
};

const std::vector<TestEntry>& testList();

// Core without random stalls, shared by the directed tests
CoreConfig steadyCore();

// Retire check and predictor corner tests (tests_retire.cpp)
bool testRewriteMatch(Bench& bench, const TestOptions& options);
bool testPartialMismatch(Bench& bench, const TestOptions& options);
bool testReplayAfterFlush(Bench& bench, const TestOptions& options);
bool testPairSameByte(Bench& bench, const TestOptions& options);
bool testStoreThenLoad(Bench& bench, const TestOptions& options);
bool testAliasCollision(Bench& bench, const TestOptions& options);
bool testCollisionObserved(Bench& bench, const TestOptions& options);

// Store check ahead of retire (tests_check.cpp)
bool testCheckIssueOffsets(Bench& bench, const TestOptions& options);
bool testCheckStoreLoadStore(Bench& bench, const TestOptions& options);
bool testCheckOlderLoad(Bench& bench, const TestOptions& options);
bool testCheckFlush(Bench& bench, const TestOptions& options);
bool testCheckRetireNext(Bench& bench, const TestOptions& options);
bool testCheckRandom(Bench& bench, const TestOptions& options);

// Atomics and fences (tests_atomic.cpp)
bool testAtomicModel(Bench& bench, const TestOptions& options);
bool testAtomicAmoOps(Bench& bench, const TestOptions& options);
bool testAtomicLrSc(Bench& bench, const TestOptions& options);
bool testAtomicThenLoad(Bench& bench, const TestOptions& options);
bool testAtomicInFlight(Bench& bench, const TestOptions& options);
bool testAtomicFence(Bench& bench, const TestOptions& options);
bool testAtomicMisaligned(Bench& bench, const TestOptions& options);
bool testAtomicRandom(Bench& bench, const TestOptions& options);
bool testCommitNoTrain(Bench& bench, const TestOptions& options);

bool runKernel(Bench& bench, const Trace& trace, uint64_t mode, bool load_pipe = true);
bool checkKernelRetired(Bench& bench, const Trace& trace);
bool reportCore(Bench& bench, const std::string& prefix, uint64_t cycles, const Trace& trace);

// Stall counters of the core model as MEASURE lines; fails the bench when they do not add up
bool reportStalls(Bench& bench, const std::string& prefix, uint64_t cycles);

// What each reset met in flight at the ports, and the dispatch after it (tests_reset.cpp)
struct ResetCover {
  int resets = 0;
  int with_ops = 0;
  int with_misses = 0;
  int with_store_buffer = 0;
  int dispatched = 0;
  int first_cycle = 0;
  // Runs on, for at most `limit` cycles, until ops are in flight and a Get (a GetM when asked) waits
  // for its grant, so that the next reset meets them
  void aim(Bench& bench, bool getm, uint64_t limit);
  // Before a reset in mid-traffic
  void before(Bench& bench);
  // Before the next reset or at the end, once the core has dispatched since the last reset
  void after(Bench& bench);
  // Fails with "never reached" unless every reset met ops in flight, one a miss and one a store
  // buffer entry, and every dispatch after a reset came in the first cycle with ready high
  bool check(Bench& bench, const char* name, bool in_flight, bool first_dispatch);
};

// Ticks until every injected snoop from `first` on has its answer, for at most 200 cycles
void waitForAnswers(Bench& bench, size_t first);

// Stall accounting and reset tests (tests_perf.cpp, tests_reset.cpp)
const std::vector<TestEntry>& perfTests();
const std::vector<TestEntry>& wideTests();
const std::vector<TestEntry>& resetTests();

// Translation, PMP and misaligned access tests (tests_xlate.cpp, tests_misalign.cpp)
const std::vector<TestEntry>& xlateTests();
const std::vector<TestEntry>& misalignTests();
const std::vector<TestEntry>& barrierTests();

// tval of out-of-range accesses whose operands waited in their entries (tests_tval.cpp)
const std::vector<TestEntry>& tvalTests();

// Upgrade behind a held request when a SNOOP_INV takes its S copy (tests_upgrade_inv.cpp)
const std::vector<TestEntry>& upgradeInvTests();

// Progress of the oldest miss, on one core and in the cluster (tests_starve.cpp)
struct ClusterTestEntry;
const std::vector<TestEntry>& starveTests();
const std::vector<ClusterTestEntry>& starveClusterTests();

// Store buffer drains against snoops, evictions, split stores, flushes and resets (tests_drain.cpp)
const std::vector<TestEntry>& drainTests();

// Load pipe figures (tests_loadpipe.cpp)
const std::vector<TestEntry>& loadPipeTests();
const std::vector<ClusterTestEntry>& drainClusterTests();

// Load pipe (tests_pipe2.cpp, tests_pipe2_cluster.cpp)
const std::vector<TestEntry>& pipe2Tests();
const std::vector<ClusterTestEntry>& pipe2ClusterTests();

}  // namespace rdl
