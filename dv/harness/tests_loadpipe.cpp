// Load pipe figures
#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "port_rig.h"
#include "tests.h"

namespace rdl {

namespace {

constexpr int64_t kHitLatency = 4;
constexpr int kBurstLoads = 30;
constexpr int64_t kBurstTarget = 14;

L2Config fastL2() {
  L2Config config;
  config.min_delay = 1;
  config.max_delay = 2;
  config.grant_shared_prob = 0.0;
  return config;
}

bool startHits(Bench& bench, PcPool& pcs, const char* name) {
  bench.core().setConfig(steadyCore());
  bench.l2().setConfig(fastL2());
  bench.reset(5);
  std::printf("[%s] warming %d lines\n", name, kHotLines);
  return warmLines(bench, pcs, hotLines());
}

// One hit on each doubleword of a line from every address slot, each alone in the LSU
bool testLoadToUse(Bench& bench, const TestOptions&) {
  PcPool pcs;
  if (!startHits(bench, pcs, "load_to_use")) {
    return false;
  }
  int64_t worst_all = 0;
  for (int slot = 0; slot < kAddrSlots && !bench.failed(); ++slot) {
    CoreConfig config = steadyCore();
    config.preferred_slot = slot;
    bench.core().setConfig(config);
    int64_t best = -1;
    int64_t worst = -1;
    for (int dw = 0; dw < 8 && !bench.failed(); ++dw) {
      std::vector<ProgramOp> program = numbered({memOp(pcs.fresh(), false, hotLine(0) + 8 * dw, 8)});
      PortTracker tracker(bench, program);
      if (!runTracked(bench, tracker, program, 20000) || !bench.idleFor(16)) {
        return false;
      }
      std::vector<const Pass*> passes = tracker.passes(0);
      std::string label = "slot " + std::to_string(slot) + " doubleword " + std::to_string(dw);
      if (!check(bench, passes.size() == 1 && passes.front()->addr_slot == slot, label,
                 "the load was not issued once on its slot, so nothing was measured")) {
        return false;
      }
      const Pass& pass = *passes.front();
      int64_t latency = pass.wb_cycle - pass.addr_cycle;
      check(bench, pass.wb_slot == slot, label,
            "hit written back on slot " + std::to_string(pass.wb_slot) + ", the pipe of its address slot is " +
                std::to_string(slot));
      best = best < 0 ? latency : std::min(best, latency);
      worst = std::max(worst, latency);
    }
    std::printf("[load_to_use] slot %d: hits took %ld to %ld cycles\n", slot, static_cast<long>(best),
                static_cast<long>(worst));
    std::printf("MEASURE load_to_use_slot%d %ld target %ld\n", slot, static_cast<long>(worst),
                static_cast<long>(kHitLatency));
    if (best != kHitLatency || worst != kHitLatency) {
      bench.fail("load-to-use of an L1 hit on slot " + std::to_string(slot) + " from " + std::to_string(best) +
                 " to " + std::to_string(worst) + " cycles, target 4");
    }
    worst_all = std::max(worst_all, worst);
  }
  std::printf("MEASURE load_to_use %ld target %ld\n", static_cast<long>(worst_all), static_cast<long>(kHitLatency));
  return !bench.failed();
}

// Thirty hits dispatched ahead of their operands, then issued three a cycle, each group of three in
// distinct banks
bool testLoadBurst(Bench& bench, const TestOptions&) {
  PcPool pcs;
  if (!startHits(bench, pcs, "load_burst")) {
    return false;
  }
  if (!bench.idleFor(40)) {
    return false;
  }
  std::vector<ProgramOp> program;
  for (int i = 0; i < kBurstLoads; ++i) {
    program.push_back(memOp(pcs.fresh(), false, hotLine(i / 8) + 8 * static_cast<uint64_t>(i % 8), 8));
  }
  program = numbered(program);

  // Dispatch every load with the operands held
  PortTracker tracker(bench, program);
  bench.noteTouched(program);
  bench.core().holdAddresses(true);
  bench.core().setProgram(&program);
  uint64_t start = bench.now();
  uint64_t dispatched = bench.core().stats().dispatched + kBurstLoads;
  while (bench.core().stats().dispatched < dispatched && !bench.failed() && bench.now() < start + 200) {
    tracker.tick();
  }
  for (int i = 0; i < 2 && !bench.failed(); ++i) {
    tracker.tick();
  }
  bench.core().holdAddresses(false);
  if (!check(bench, bench.core().stats().dispatched == dispatched, "load_burst",
             "the 30 loads did not all dispatch within 200 cycles")) {
    return false;
  }
  std::printf("[load_burst] 30 loads dispatched by cycle %lu, operands released\n",
              static_cast<unsigned long>(bench.now()));
  while (!bench.core().done() && !bench.failed() && bench.now() < start + 5000) {
    tracker.tick();
  }
  if (!check(bench, bench.core().done(), "load_burst", "the loads did not retire within 5000 cycles")) {
    return false;
  }

  // The stimulus holds only if every group of three went out together, group after group
  int64_t first_issue = -1;
  int64_t last_wb = -1;
  for (int i = 0; i < kBurstLoads; ++i) {
    std::vector<const Pass*> passes = tracker.passes(static_cast<size_t>(i));
    if (!check(bench, passes.size() == 1 && passes.front()->wb_cycle >= 0, "load_burst",
               "load " + std::to_string(i) + " was not dispatched once and written back")) {
      return false;
    }
    first_issue = first_issue < 0 ? passes.front()->addr_cycle : std::min(first_issue, passes.front()->addr_cycle);
    last_wb = std::max(last_wb, passes.front()->wb_cycle);
  }
  for (int i = 0; i < kBurstLoads; ++i) {
    const Pass& pass = *tracker.passes(static_cast<size_t>(i)).front();
    if (!check(bench, pass.addr_cycle == first_issue + i / 3, "load_burst",
               "load " + std::to_string(i) + " issued in cycle " + std::to_string(pass.addr_cycle) +
                   ", not with its group of three in cycle " + std::to_string(first_issue + i / 3))) {
      return false;
    }
  }
  int64_t span = last_wb - first_issue;
  std::printf("[load_burst] first operand issue in cycle %ld, last writeback in cycle %ld\n",
              static_cast<long>(first_issue), static_cast<long>(last_wb));
  std::printf("MEASURE load_burst %ld target %ld\n", static_cast<long>(span), static_cast<long>(kBurstTarget));
  if (span > kBurstTarget) {
    bench.fail("last of 30 bank-disjoint hits wrote back " + std::to_string(span) +
               " cycles after the first operand issue, target 14");
  }
  return !bench.failed() && bench.idleFor(64) && bench.readBack(50000);
}

}  // namespace

const std::vector<TestEntry>& loadPipeTests() {
  static const std::vector<TestEntry> tests = {
      {"load_to_use", testLoadToUse},
      {"load_burst", testLoadBurst},
  };
  return tests;
}

}  // namespace rdl
