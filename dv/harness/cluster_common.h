// Shared setup of the cluster tests
#pragma once

#include <cstdint>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "cluster_bench.h"

namespace rdl {

struct TestOptions;

// Interface figures: an unheld snoop's answer shows 6 cycles after its transfer, and no snoop waits
// more than 100 cycles at the head of the snoop buffer
constexpr uint64_t kSnoopLatency = 6;
constexpr uint64_t kSnoopHoldLimit = 100 + kSnoopLatency;

constexpr uint64_t kSharedBase = 0x80000000ull;
constexpr uint64_t kConflictBase = 0x80010000ull;

int setOf(uint64_t address);
bool chance(std::mt19937_64& rng, double probability);

// L2 with 1 to 4 cycles per message and no backpressure
L2Config quietL2();
// Backpressure on every channel and delays of 2 to 20 cycles
L2Config busyL2();
// Core model without random stalls, issuing in random order
CoreConfig quietCore();

// Sets the core and L2 models of every core and resets the cluster
void startCluster(ClusterBench& bench, const CoreConfig& core, const L2Config& l2);
// Starts on quiet cores and holds every snoop to the limit of the interface
void startQuiet(ClusterBench& bench, const L2Config& l2 = quietL2());

// Fails the test with "never reached" when a cover requirement is not met
bool reached(ClusterBench& bench, bool condition, const std::string& what);

// A phantom store to one doubleword, which snoops every holder of its line
uint16_t phantomStore(ClusterBench& bench, uint64_t address);

// Random loads and stores of 2, 4 and 8 bytes over a few lines
struct SharedMix {
  std::vector<uint64_t> lines;
  int doublewords = 4;
  double store_prob = 0.4;
  double dep_prob = 0.1;
};

std::vector<ProgramOp> sharedProgram(ClusterBench& bench, int core, const SharedMix& mix, int count,
                                     std::set<int>& sets);
// Four shared lines and ten lines of one set
SharedMix sharedLines();
std::vector<uint64_t> lineRange(uint64_t base, int count, uint64_t stride);

// Prints what every core and the L2 did
void summary(ClusterBench& bench);

// Stops flushes and wrong-path bursts, waits until the cluster is quiet and checks the given sets
bool settleAndCheck(ClusterBench& bench, const CoreConfig& core, const std::set<int>& sets);
// Runs one program per core, prints the summary, then settles the cluster and checks the sets
bool runAndCheck(ClusterBench& bench, const std::vector<std::vector<ProgramOp>>& programs, const CoreConfig& core,
                 const std::set<int>& sets);

// A core held in reset while the others run
bool testResetOneCore(ClusterBench& bench, const TestOptions& options);

}  // namespace rdl
