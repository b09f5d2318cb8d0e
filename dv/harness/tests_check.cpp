// Store check ahead of retire
#include <algorithm>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "port_rig.h"
#include "tests.h"

namespace rdl {

namespace {

// A replay is spurious when the load had written back the program-order value
bool checkReplays(Bench& bench, const PortTracker& tracker, const std::vector<ProgramOp>& program,
                  const Memory& image, size_t load, const std::string& label) {
  uint64_t expected = modelLoad(image, program, load);
  for (const Pass* pass : tracker.passes(load)) {
    if (pass->replay_cycle >= 0 && pass->wb_cycle >= 0 && pass->wb_data == expected) {
      check(bench, false, label,
            "replay named in cycle " + cycleText(pass->replay_cycle) + " for a load that wrote back " +
                hexText(pass->wb_data) + ", the program-order value");
    }
  }
  return !bench.failed();
}

// Retired value of the last dispatch of a load
bool checkRetired(Bench& bench, const PortTracker& tracker, const std::vector<ProgramOp>& program,
                  const Memory& image, size_t load, const std::string& label) {
  std::vector<const Pass*> passes = tracker.passes(load);
  if (!check(bench, !passes.empty() && passes.back()->retire_cycle >= 0, label, "load never retired")) {
    return false;
  }
  uint64_t expected = modelLoad(image, program, load);
  return check(bench, passes.back()->wb_data == expected, label,
               "retired value " + hexText(passes.back()->wb_data) + ", program order gives " + hexText(expected));
}

void selectMode(Bench& bench, uint64_t mode) {
  writeCsr(bench, kCsrMdpctl, mode);
  for (int i = 0; i < 6; ++i) {
    bench.tick();
  }
}

const char* modeName(uint64_t mode) { return mode == kModeBasic ? "basic" : "aggressive"; }

}  // namespace

// Store address and a younger aliasing load issued at cycle offsets -3 to +3, store data present
bool testCheckIssueOffsets(Bench& bench, const TestOptions& options) {
  const char* name = "check_issue_offsets";
  static const Shape kShapes[] = {{0, 8, 0, 8}, {4, 4, 0, 8}, {2, 2, 2, 2}, {0, 8, 5, 1}};
  constexpr int kStoreDelay = 8;
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  if (!setUp(bench, name, kModeBasic, 0.0) || !warmLines(bench, pcs, hotLines())) {
    return false;
  }
  int replays = 0;
  int rounds = 0;
  for (uint64_t mode : {kModeBasic, kModeAggressive}) {
    if (mode != kModeBasic) {
      selectMode(bench, mode);
      std::printf("[%s] predictor mode %lu\n", name, static_cast<unsigned long>(mode));
    }
    for (int offset = -3; offset <= 3 && !bench.failed(); ++offset) {
      int mode_replays = 0;
      for (const Shape& shape : kShapes) {
        uint64_t dw = hotLine(static_cast<int>(rng() % kHotLines)) + (rng() % 8) * 8;
        Memory image = bench.ref().memory();
        uint64_t store_va = dw + static_cast<uint64_t>(shape.store_offset);
        uint8_t flip = static_cast<uint8_t>((1u << shape.store_size) - 1);
        ProgramOp store = memOp(pcs.fresh(), true, store_va, shape.store_size,
                                storeValue(image, store_va, shape.store_size, flip, rng));
        store.addr_delay = kStoreDelay;
        store.data_delay = 1;
        ProgramOp load = memOp(pcs.fresh(), false, dw + static_cast<uint64_t>(shape.load_offset), shape.load_size);
        load.addr_delay = kStoreDelay + offset;
        std::vector<ProgramOp> program = numbered({store, load});
        std::string label = std::string(modeName(mode)) + " offset " + std::to_string(offset) + " store " +
                            std::to_string(shape.store_size) + "B load " + std::to_string(shape.load_size) + "B";
        PortTracker tracker(bench, program);
        if (!runTracked(bench, tracker, program, 20000)) {
          return false;
        }
        const Pass& store_pass = *tracker.passes(0).front();
        const Pass& load_pass = *tracker.passes(1).front();
        if (!check(bench, store_pass.dispatch_cycle == load_pass.dispatch_cycle &&
                              load_pass.addr_cycle - store_pass.addr_cycle == offset,
                   label,
                   "never reached: load address issued " +
                       std::to_string(load_pass.addr_cycle - store_pass.addr_cycle) +
                       " cycles after the store address, dispatch in " + cycleText(store_pass.dispatch_cycle) +
                       " and " + cycleText(load_pass.dispatch_cycle))) {
          return false;
        }
        if (!checkReplays(bench, tracker, program, image, 1, label) ||
            !checkRetired(bench, tracker, program, image, 1, label)) {
          return false;
        }
        check(bench, tracker.passes(1).size() <= 2, label, "load replayed more than once");
        mode_replays += load_pass.replay_cycle >= 0 ? 1 : 0;
        ++rounds;
        if (bench.failed() || !bench.idleFor(16)) {
          return false;
        }
      }
      replays += mode_replays;
      std::printf("[%s] %s mode, load issued %+d cycles from the store address: %d of %zu loads replayed\n", name,
                  modeName(mode), offset, mode_replays, sizeof(kShapes) / sizeof(kShapes[0]));
    }
  }
  std::printf("[%s] %d rounds, %d replays\n", name, rounds, replays);
  return finishRun(bench);
}

// S1, L, S2 to one doubleword: S2 is younger than L and only S1 may decide L's replay
bool testCheckStoreLoadStore(Bench& bench, const TestOptions& options) {
  const char* name = "check_store_load_store";
  struct Case {
    const char* what;
    uint8_t older_flip;
    uint8_t younger_flip;
  };
  static const Case kCases[] = {
      {"older differs, younger rewrites the value read", 0xff, 0x00},
      {"older equal, younger differs", 0x00, 0xff},
      {"both differ", 0xff, 0xff},
      {"older differs on one byte, younger equal", 0x10, 0x00},
  };
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  if (!setUp(bench, name, modeForSeed(options.seed), 0.0) || !warmLines(bench, pcs, hotLines())) {
    return false;
  }
  constexpr int kRounds = 24;
  int replays = 0;
  for (int round = 0; round < kRounds && !bench.failed(); ++round) {
    const Case& entry = kCases[round % 4];
    bool wide = (round / 4) % 2 == 0;
    int size = wide ? 8 : 4;
    uint64_t dw = hotLine(static_cast<int>(rng() % kHotLines)) + (rng() % 8) * 8 + (wide ? 0 : 4);
    Memory image = bench.ref().memory();
    uint8_t mask = static_cast<uint8_t>((1u << size) - 1);
    ProgramOp older = memOp(pcs.fresh(), true, dw, size, storeValue(image, dw, size, entry.older_flip & mask, rng));
    ProgramOp load = memOp(pcs.fresh(), false, dw, size);
    ProgramOp younger =
        memOp(pcs.fresh(), true, dw, size, storeValue(image, dw, size, entry.younger_flip & mask, rng));
    younger.data_delay = 1;
    std::vector<ProgramOp> program = speculativeRound(pcs, round, {older}, load);
    program.push_back(younger);
    program = numbered(program);

    // L reads the L1 value; only the older store is in its program order
    bool expect_replay = modelLoad(image, program, 2, {1}) != modelLoad(image, program, 2);
    std::string label = "round " + std::to_string(round) + " (" + entry.what + ", " + std::to_string(size) + "B)";
    PortTracker tracker(bench, program);
    if (!runTracked(bench, tracker, program, 20000)) {
      return false;
    }
    RoundResult result;
    if (!checkSpeculativeRound(bench, tracker, program, image, 2, {1}, expect_replay, label, result)) {
      return false;
    }
    const Pass& younger_pass = *tracker.passes(3).front();
    check(bench, younger_pass.addr_cycle >= 0 && younger_pass.addr_cycle < tracker.passes(1).front()->addr_cycle,
          label, "never reached: the younger store address was not known before the older one");
    check(bench, tracker.replays() == (expect_replay ? 1 : 0), label,
          std::to_string(tracker.replays()) + " replays, expected " + (expect_replay ? "one" : "none"));
    replays += result.replayed ? 1 : 0;
    std::printf("[%s] %s: %s\n", name, label.c_str(),
                result.replayed ? ("replay named in " + std::to_string(result.load_first->replay_cycle)).c_str()
                                : "no replay");
    if (bench.failed() || !bench.idleFor(16)) {
      return false;
    }
  }
  std::printf("[%s] %d rounds, %d replays\n", name, kRounds, replays);
  return finishRun(bench);
}

// A load performed and then a younger store to its bytes is checked while the load is unretired
bool testCheckOlderLoad(Bench& bench, const TestOptions& options) {
  const char* name = "check_older_load";
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  if (!setUp(bench, name, modeForSeed(options.seed), 0.0) || !warmLines(bench, pcs, hotLines())) {
    return false;
  }
  constexpr int kRounds = 20;
  for (int round = 0; round < kRounds && !bench.failed(); ++round) {
    uint64_t dw = hotLine(static_cast<int>(rng() % kHotLines)) + (rng() % 8) * 8;
    Memory image = bench.ref().memory();
    int store_size = round % 2 == 0 ? 8 : 2;
    uint64_t store_va = dw + (store_size == 8 ? 0 : 2 * (rng() % 4));
    std::vector<ProgramOp> program;
    program.push_back(memOp(pcs.fresh(), false, coldLine(round), 8));
    program.push_back(memOp(pcs.fresh(), false, dw, 8));
    ProgramOp store = memOp(pcs.fresh(), true, store_va, store_size, storeValue(image, store_va, store_size, 0xff, rng));
    store.data_delay = 1;
    program.push_back(store);
    if (round % 4 == 3) {
      ProgramOp second = memOp(pcs.fresh(), true, dw, 8, storeValue(image, dw, 8, 0xff, rng));
      second.data_delay = 1;
      program.push_back(second);
    }
    program = numbered(program);
    std::string label = "round " + std::to_string(round);
    PortTracker tracker(bench, program);
    if (!runTracked(bench, tracker, program, 20000)) {
      return false;
    }
    const Pass& load = *tracker.passes(1).front();
    const Pass& store_pass = *tracker.passes(2).front();
    int64_t miss_retire = tracker.passes(0).front()->retire_cycle;
    check(bench, load.wb_cycle >= 0 && store_pass.addr_cycle >= 0 && store_pass.addr_cycle + 8 < miss_retire, label,
          "never reached: the store address was issued in cycle " + cycleText(store_pass.addr_cycle) +
              ", too close to the retire of the older miss in " + cycleText(miss_retire));
    check(bench, tracker.flushes().empty() && tracker.replays() == 0, label,
          std::to_string(tracker.replays()) + " replays and " + std::to_string(tracker.flushes().size()) +
              " flushes for a load older than the store");
    if (!checkRetired(bench, tracker, program, image, 1, label)) {
      return false;
    }
    if (round % 5 == 0) {
      std::printf("[%s] %s: load wrote back in %ld, store address %ld, miss retired %ld, load retired %ld\n", name,
                  label.c_str(), static_cast<long>(load.wb_cycle), static_cast<long>(store_pass.addr_cycle),
                  static_cast<long>(miss_retire), static_cast<long>(load.retire_cycle));
    }
    if (bench.failed() || !bench.idleFor(16)) {
      return false;
    }
  }
  std::printf("[%s] %d rounds without a replay\n", name, kRounds);
  return finishRun(bench);
}

// Flushes at every cycle from a store's address issue on, around the cycle of its check
bool testCheckFlush(Bench& bench, const TestOptions& options) {
  const char* name = "check_flush";
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  if (!setUp(bench, name, modeForSeed(options.seed), 0.0) || !warmLines(bench, pcs, hotLines())) {
    return false;
  }
  constexpr int kLatest = 12;
  int rounds = 0;
  int replays = 0;
  int directed = 0;
  for (int from_store = 0; from_store < 2 && !bench.failed(); ++from_store) {
    for (int delay = 1; delay <= kLatest && !bench.failed(); ++delay) {
      uint64_t dw = hotLine(static_cast<int>(rng() % kHotLines)) + (rng() % 8) * 8;
      Memory image = bench.ref().memory();
      // The older miss keeps every op unretired past the latest flush
      ProgramOp store = memOp(pcs.fresh(), true, dw, 8, storeValue(image, dw, 8, 0xff, rng));
      store.addr_delay = 10;
      store.data_delay = 1;
      ProgramOp load = memOp(pcs.fresh(), false, dw, 8);
      load.addr_delay = 1;
      ProgramOp narrow = memOp(pcs.fresh(), false, dw + 4, 4);
      narrow.addr_delay = 1;
      std::vector<ProgramOp> program =
          numbered({memOp(pcs.fresh(), false, coldLine(64 + rounds), 8), store, load, narrow});
      size_t target = from_store ? 1 : 2;
      std::string label = std::string(from_store ? "flush from the store" : "flush from the load") + ", " +
                          std::to_string(delay) + " cycles after the store address";
      PortTracker tracker(bench, program);
      bool asked = false;
      auto after_cycle = [&]() {
        std::vector<const Pass*> store_passes = tracker.passes(1);
        if (!asked && !store_passes.empty() && store_passes.front()->addr_cycle >= 0 &&
            static_cast<int64_t>(bench.now()) == store_passes.front()->addr_cycle + delay) {
          bench.core().flushAt(static_cast<int64_t>(target));
          asked = true;
        }
      };
      if (!runTracked(bench, tracker, program, 20000, after_cycle)) {
        return false;
      }
      // A replay named before the flush cycle takes the flush's place
      int64_t store_addr = tracker.passes(1).front()->addr_cycle;
      const std::vector<int64_t>& flushes = tracker.flushes();
      bool flushed = std::find(flushes.begin(), flushes.end(), store_addr + delay) != flushes.end();
      directed += flushed ? 1 : 0;
      for (size_t load_prog : {size_t{2}, size_t{3}}) {
        if (!checkReplays(bench, tracker, program, image, load_prog, label) ||
            !checkRetired(bench, tracker, program, image, load_prog, label)) {
          return false;
        }
      }
      replays += tracker.replays();
      ++rounds;
      if (delay % 4 == 0) {
        std::printf("[%s] %s: %s, %d replays, %zu flushes\n", name, label.c_str(),
                    flushed ? "flushed" : "replay came first", tracker.replays(), tracker.flushes().size());
      }
      if (bench.failed() || !bench.idleFor(16)) {
        return false;
      }
    }
  }
  std::printf("[%s] %d rounds, %d flushed in the chosen cycle, %d replays\n", name, rounds, directed, replays);
  return check(bench, directed >= rounds / 2, name, "never reached: half of the flushes in their chosen cycle") &&
         finishRun(bench);
}

// A store checked long before its retire, and the load after it retired in the same or the next cycle
bool testCheckRetireNext(Bench& bench, const TestOptions& options) {
  const char* name = "check_retire_next";
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  if (!setUp(bench, name, modeForSeed(options.seed), 0.0) || !warmLines(bench, pcs, hotLines())) {
    return false;
  }
  constexpr int kRounds = 20;
  int next_cycle = 0;
  int same_cycle = 0;
  for (int round = 0; round < kRounds && !bench.failed(); ++round) {
    bool mismatch = round % 4 == 3;
    uint64_t dw = hotLine(static_cast<int>(rng() % kHotLines)) + (rng() % 8) * 8;
    Memory image = bench.ref().memory();
    int store_size = round % 2 == 0 ? 8 : 4;
    ProgramOp store =
        memOp(pcs.fresh(), true, dw, store_size, storeValue(image, dw, store_size, mismatch ? 0x3 : 0x0, rng));
    store.addr_delay = 10;
    store.data_delay = 1;
    ProgramOp load = memOp(pcs.fresh(), false, dw, 8);
    load.addr_delay = 1;
    std::vector<ProgramOp> program = {memOp(pcs.fresh(), false, coldLine(round), 8), store, load};
    program = numbered(program);
    std::string label = "round " + std::to_string(round) + (mismatch ? " (mismatch)" : " (equal bytes)");
    PortTracker tracker(bench, program);
    if (!runTracked(bench, tracker, program, 20000)) {
      return false;
    }
    const Pass& store_pass = *tracker.passes(1).front();
    const Pass& first = *tracker.passes(2).front();
    const Pass& last = *tracker.passes(2).back();
    if (!check(bench, first.wb_cycle >= 0 && first.wb_cycle < store_pass.addr_cycle, label,
               "never reached: load wrote back in cycle " + cycleText(first.wb_cycle) +
                   ", not before the store address in " + cycleText(store_pass.addr_cycle))) {
      return false;
    }
    if (!checkReplays(bench, tracker, program, image, 2, label) ||
        !checkRetired(bench, tracker, program, image, 2, label)) {
      return false;
    }
    int64_t gap = last.retire_cycle - store_pass.retire_cycle;
    if (mismatch) {
      check(bench, first.replay_cycle >= 0 && tracker.passes(2).size() == 2, label,
            "load that read a different byte was not replayed once");
    } else {
      check(bench, tracker.flushes().empty(), label, "flush for a load that read the stored bytes");
      check(bench, gap >= 0 && gap <= 1, label,
            "load retired " + std::to_string(gap) + " cycles after the store, which retired in cycle " +
                cycleText(store_pass.retire_cycle) + " with its address issued in " +
                cycleText(store_pass.addr_cycle));
      next_cycle += gap == 1 ? 1 : 0;
      same_cycle += gap == 0 ? 1 : 0;
    }
    if (round % 4 == 0 || bench.failed()) {
      std::printf("[%s] %s: store address %ld, store retired %ld, load retired %ld\n", name, label.c_str(),
                  static_cast<long>(store_pass.addr_cycle), static_cast<long>(store_pass.retire_cycle),
                  static_cast<long>(last.retire_cycle));
    }
    if (bench.failed() || !bench.idleFor(16)) {
      return false;
    }
  }
  std::printf("[%s] clean loads retired with their store: %d in the same cycle, %d in the next\n", name,
              same_cycle, next_cycle);
  return finishRun(bench);
}

// Random traffic in a predicted mode where stores are checked long before older loads retire
bool testCheckRandom(Bench& bench, const TestOptions& options) {
  const char* name = "check_random";
  uint64_t mode = modeForSeed(options.seed);
  bench.reset(5);
  selectMode(bench, mode);
  CoreConfig core;
  core.speculative_loads = true;
  core.retire_stall_prob = 0.3;
  core.flush_prob = 0.01;
  bench.core().setConfig(core);
  bench.l2().setConfig(L2Config());
  GenConfig gen;
  gen.lines = {kHotBase, kHotBase + 64};
  std::vector<uint64_t> far = {kColdBase + 0x10000, kColdBase + 0x20040, kColdBase + 0x30080, kColdBase + 0x400c0};
  gen.lines.insert(gen.lines.end(), far.begin(), far.end());
  gen.dw_per_line = 2;
  gen.store_prob = 0.45;
  gen.dep_prob = 0.4;
  std::vector<ProgramOp> program = Generator(gen, options.seed).program(3000);
  std::printf("[%s] %s mode, 3000 ops over %zu lines, slow retire\n", name, modeName(mode), gen.lines.size());
  bool ok = bench.runProgram(program, 1000000);
  const auto& stats = bench.core().stats();
  std::printf("[%s] %lu replays, %lu stale writebacks replayed, %lu flushes, %lu loads retired\n", name,
              static_cast<unsigned long>(stats.replays), static_cast<unsigned long>(stats.stale_writebacks),
              static_cast<unsigned long>(stats.flushes), static_cast<unsigned long>(stats.loads_retired));
  CoreConfig calm = core;
  calm.flush_prob = 0.0;
  bench.core().setConfig(calm);
  if (!ok || !finishRun(bench)) {
    return false;
  }
  return check(bench, stats.stale_writebacks > 0, "check_random", "never reached: a stale writeback replayed");
}

}  // namespace rdl
