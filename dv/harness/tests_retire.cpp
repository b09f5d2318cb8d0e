// Retire check and predictor corner tests
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <sstream>

#include "port_rig.h"
#include "tests.h"

namespace rdl {

namespace {

std::string hex(uint64_t value) { return hexText(value); }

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
      int64_t store_wb = tracker.passes(1)[0]->wb_cycle;
      const Pass& first = *result.load_first;
      if (mismatch) {
        check(bench, first.replay_cycle <= store_wb + kCheckLatency, label,
              "replay named in cycle " + cycleText(first.replay_cycle) + ", store address written back in cycle " +
                  cycleText(store_wb) + ", expected within four cycles");
        std::printf("[%s] %s: store address written back in %ld and retired in %ld, replay named %ld cycles after "
                    "the writeback\n",
                    name, label.c_str(), static_cast<long>(store_wb), static_cast<long>(store_retire),
                    static_cast<long>(first.replay_cycle - store_wb));
      } else {
        check(bench, first.ready_cycle == store_wb + kCheckLatency, label,
              "ready_index passed the load in cycle " + cycleText(first.ready_cycle) +
                  ", store address written back in cycle " + cycleText(store_wb) + ", expected exactly four cycles later");
        std::printf("[%s] %s: store address written back in %ld and retired in %ld, load ready %ld and retired %ld "
                    "cycles after the writeback\n",
                    name, label.c_str(), static_cast<long>(store_wb), static_cast<long>(store_retire),
                    static_cast<long>(first.ready_cycle - store_wb), static_cast<long>(first.retire_cycle - store_wb));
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
