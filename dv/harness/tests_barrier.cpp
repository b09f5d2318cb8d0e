// Barriers dispatched beside younger operations
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "port_rig.h"
#include "tests.h"

namespace rdl {

namespace {

constexpr uint64_t kBarrierBase = 0xA8000000ull;

struct BarrierKind {
  const char* name;
  AtomicKind atomic;
  uint8_t pred;
  uint8_t succ;
  bool tso;
};

const BarrierKind kBarrierKinds[] = {
    {"fence rw,rw", kFence, kFenceR | kFenceW, kFenceR | kFenceW, false},
    {"fence w,r", kFence, kFenceW, kFenceR, false},
    {"sfence.vma", kSfence, 0, 0, false},
    {"fence.tso", kFence, kFenceR | kFenceW, kFenceR | kFenceW, true},
    {"fence r,r", kFence, kFenceR, kFenceR, false},
};

ProgramOp barrierOp(uint64_t pc, const BarrierKind& kind, uint64_t va, std::mt19937_64& rng) {
  ProgramOp op = memOp(pc, false, kind.atomic == kSfence ? va : 0, 8, kind.atomic == kSfence ? rng() & 0xffff : 0);
  op.atomic = kind.atomic;
  if (kind.atomic == kSfence) {
    op.fence_pred = static_cast<uint8_t>(rng() % 4);
  } else {
    op.fence_pred = kind.pred;
    op.fence_succ = kind.succ;
    op.fence_tso = kind.tso;
  }
  return op;
}

// The core model checks at each writeback that no load younger than a FENCE with W before and R
// after, and nothing younger than an SFENCE.VMA, writes back ahead of the barrier. Each round
// dispatches the barrier and a younger load as one pair, and issues the younger operands in the
// first cycle the interface allows, so they reach the address pipes in the cycle after the
// barrier took its entry.
bool testBarrierPair(Bench& bench, const TestOptions& options) {
  const char* name = "barrier_pair";
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  uint64_t mode = options.seed % 3;
  CoreConfig core;
  core.dispatch_stall_prob = 0.0;
  core.single_dispatch_prob = 0.0;
  core.speculative_loads = mode != 0;
  bench.core().setConfig(core);
  bench.reset(5);
  writeCsr(bench, kCsrMdpctl, mode);
  for (int i = 0; i < 8; ++i) {
    bench.tick();
  }
  if (mode != 0) {
    bench.core().notePredictedMode();
  }
  std::printf("[%s] predictor mode %llu\n", name, static_cast<unsigned long long>(mode));

  // Static because the core model keeps a pointer to the program it last ran
  static std::vector<ProgramOp> program;
  constexpr int kRounds = 40;
  int reached = 0;
  int reached_store = 0;
  for (int round = 0; round < kRounds; ++round) {
    const BarrierKind& kind = kBarrierKinds[round % 5];
    uint64_t line = kBarrierBase + static_cast<uint64_t>(round % 4) * 64;
    uint64_t a = line + 8 * (rng() % 8);
    uint64_t b = line + 8 * (rng() % 8);

    // An older store and load, then the barrier paired with a younger load, then a store and a
    // load behind it, each younger operand issued in the cycle after its dispatch
    program.clear();
    program.push_back(memOp(pcs.fresh(), true, a, 8, rng()));
    program.push_back(memOp(pcs.fresh(), false, b, 8));
    program.push_back(barrierOp(pcs.fresh(), kind, a, rng));
    program.push_back(memOp(pcs.fresh(), false, a, 8));
    program.push_back(memOp(pcs.fresh(), true, b, 4, rng()));
    program.push_back(memOp(pcs.fresh(), false, b, 8));
    for (size_t i = 3; i < program.size(); ++i) {
      program[i].addr_delay = 1;
    }
    program = numbered(program);

    PortTracker tracker(bench, program);
    std::string label = "round " + std::to_string(round);
    if (!runTracked(bench, tracker, program, 20000)) {
      return false;
    }

    // Count the rounds in which the younger load met the barrier in its first cycle
    const Pass* barrier = tracker.passes(2).front();
    const Pass* load = tracker.passes(3).front();
    const Pass* store = tracker.passes(4).front();
    bool paired = barrier->dispatch_cycle == load->dispatch_cycle &&
                  load->addr_cycle == load->dispatch_cycle + 1;
    bool store_next = store->dispatch_cycle == barrier->dispatch_cycle + 1 &&
                      store->addr_cycle == store->dispatch_cycle + 1;
    reached += paired ? 1 : 0;
    reached_store += store_next ? 1 : 0;
    std::printf("[%s] %s: %s dispatched in %ld, younger load dispatched in %ld, issued in %ld, "
                "barrier committed in %ld, load wrote back in %ld\n",
                name, label.c_str(), kind.name, static_cast<long>(barrier->dispatch_cycle),
                static_cast<long>(load->dispatch_cycle), static_cast<long>(load->addr_cycle),
                static_cast<long>(barrier->retire_cycle), static_cast<long>(load->wb_cycle));
    if (bench.failed() || !bench.idleFor(16)) {
      return false;
    }
  }
  std::printf("[%s] %d of %d rounds paired the barrier with a load issued at once, %d issued the next store "
              "at once\n",
              name, reached, kRounds, reached_store);
  if (!finishRun(bench)) {
    return false;
  }
  return check(bench, reached >= kRounds / 2 && reached_store >= kRounds / 2, name,
               "never reached: a barrier paired with a younger operation issued at once in half of the rounds");
}

}  // namespace

const std::vector<TestEntry>& barrierTests() {
  static const std::vector<TestEntry> tests = {
      {"barrier_pair", testBarrierPair},
  };
  return tests;
}

}  // namespace rdl
