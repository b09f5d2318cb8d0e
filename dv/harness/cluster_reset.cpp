// Reset of one core in cluster traffic
#include <algorithm>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "cluster_common.h"
#include "tests.h"

namespace rdl {

namespace {

constexpr uint64_t kResetPrivateBase = 0x80800000ull;
constexpr uint64_t kOtherPrivateBase = 0x81000000ull;
constexpr uint64_t kResetColdBase = 0x82000800ull;
constexpr int kChunkOps = 400;
constexpr int kResetRounds = 6;
constexpr int kEvictLines = 16;
constexpr int kReadOps = 300;

// Dispatch ready rises in the 66th cycle after reset at the earliest
constexpr uint64_t kSweepCycles = 65;

// What a reset of the core found in flight, from its ports and the L2 model
struct ResetRecord {
  uint64_t cycle = 0;
  int length = 0;
  size_t ops = 0;
  size_t gets = 0;
  size_t snoops = 0;
  size_t responses = 0;
  uint64_t ready_cycle = 0;
  uint64_t dispatch_cycle = 0;
  uint64_t others_retired = 0;
};

// Build one round: stores to a line of its own, a fence, loads that evict the line, then reads
std::vector<ProgramOp> resetRound(ClusterBench& bench, int core, int round, const SharedMix& shared,
                                  std::set<int>& sets, uint64_t& written, size_t& write_ops) {
  std::mt19937_64& rng = bench.rng();
  std::vector<ProgramOp> program;
  written = kResetPrivateBase + static_cast<uint64_t>(round) * 64;
  sets.insert(setOf(written));
  for (int i = 0; i < 4; ++i) {
    program.push_back(bench.store(core, written + static_cast<uint64_t>(rng() % 8) * 8));
  }
  ProgramOp fence = bench.load(core, 0);
  fence.atomic = kFence;
  fence.fence_pred = kFenceR | kFenceW;
  fence.fence_succ = kFenceR | kFenceW;
  fence.base = 0;
  fence.offset = 0;
  program.push_back(fence);
  for (int way = 1; way <= kEvictLines; ++way) {
    program.push_back(bench.load(core, written + static_cast<uint64_t>(way) * 4096));
  }
  write_ops = program.size();

  // Read the shared lines and 24 lines in two sets that no core writes, which keep missing
  SharedMix reads = shared;
  std::vector<uint64_t> cold = lineRange(kResetColdBase, 12, 4096);
  std::vector<uint64_t> cold_next = lineRange(kResetColdBase + 64, 12, 4096);
  reads.lines.insert(reads.lines.end(), cold.begin(), cold.end());
  reads.lines.insert(reads.lines.end(), cold_next.begin(), cold_next.end());
  reads.store_prob = 0.0;
  reads.dep_prob = 0.2;
  std::vector<ProgramOp> tail = sharedProgram(bench, core, reads, kReadOps, sets);
  for (ProgramOp& op : tail) {
    op.dep_base = op.dep_base >= 0 ? op.dep_base + static_cast<int64_t>(write_ops) : -1;
  }
  program.insert(program.end(), tail.begin(), tail.end());
  return program;
}

}  // namespace

bool testResetOneCore(ClusterBench& bench, const TestOptions& options) {
  const int target = static_cast<int>(options.seed % static_cast<uint64_t>(bench.cores()));
  CoreConfig core;
  core.flush_prob = 0.005;
  core.dispatch_first_ready = true;
  bench.setCoreConfig(core);
  L2Config l2 = quietL2();
  l2.grant_shared_prob = 0.5;
  bench.l2().setConfig(l2);
  bench.reset(5);
  std::mt19937_64& rng = bench.rng();

  // Keep the other cores on doublewords of four shared lines and, twice as often, of lines of their own,
  // adding ops until the last reset is over. Retire is in order, so a partly covered load behind a drain,
  // or a set that many lines share, would stop a core for hundreds of cycles and hide whether it keeps
  // running through a reset.
  std::vector<uint64_t> shared_lines = lineRange(kSharedBase, 4, 64);
  SharedMix shared;
  shared.lines = shared_lines;
  std::set<int> sets;
  std::vector<uint64_t> retired(bench.cores(), 0);
  std::vector<std::vector<ProgramOp>> others(bench.cores());
  auto topUp = [&]() {
    for (int index = 0; index < bench.cores(); ++index) {
      if (index == target || others[index].size() > retired[index] + kChunkOps / 2) {
        continue;
      }
      uint64_t own = kOtherPrivateBase + static_cast<uint64_t>(index) * 0x100000ull;
      for (int i = 0; i < kChunkOps; ++i) {
        bool is_store = chance(rng, 0.4);
        if (chance(rng, 2.0 / 3.0)) {
          uint64_t address = own + (rng() % 14) * 64 + (rng() % 8) * 8;
          sets.insert(setOf(address));
          others[index].push_back(is_store ? bench.store(index, address) : bench.load(index, address));
          continue;
        }
        uint64_t address = shared_lines[rng() % shared_lines.size()] + (rng() % 4) * 8;
        sets.insert(setOf(address));
        others[index].push_back(is_store ? bench.store(index, address) : bench.load(index, address));
      }
    }
  };
  topUp();
  for (int index = 0; index < bench.cores(); ++index) {
    if (index != target) {
      bench.core(index).setProgram(&others[index]);
    }
  }
  std::vector<std::vector<ProgramOp>> rounds(kResetRounds + 1);
  std::vector<uint64_t> written(kResetRounds + 1);
  std::vector<size_t> write_ops(kResetRounds + 1);
  for (int round = 0; round <= kResetRounds; ++round) {
    rounds[round] = resetRound(bench, target, round, shared, sets, written[round], write_ops[round]);
  }
  std::printf("[%s] core %d is reset %d times while the other cores run; it stores only to lines it has "
              "written back\n",
              bench.name().c_str(), target, kResetRounds);
  std::fflush(stdout);

  size_t round_retired = 0;
  bench.setRetireHook([&](int index, const ProgramOp&, uint64_t, uint64_t) {
    ++retired[index];
    round_retired += index == target ? 1 : 0;
  });
  auto othersRetired = [&]() {
    uint64_t sum = 0;
    for (int index = 0; index < bench.cores(); ++index) {
      sum += index == target ? 0 : retired[index];
    }
    return sum;
  };

  std::vector<ResetRecord> records;
  bench.core(target).setProgram(&rounds[0]);
  for (int round = 0; round < kResetRounds && !bench.failed(); ++round) {
    // Reset once the private line has left with PutM, aiming at a snoop or a miss in flight
    size_t earliest = write_ops[round] + 20 + rng() % 150;
    bool want_snoop = round % 2 == 0;
    uint64_t line = written[round] / kLineBytes;
    uint64_t limit = bench.now() + 200000;
    while (!bench.failed()) {
      bench.tick();
      topUp();
      bool clean = !bench.l2().owns(target, line) && !bench.l2().putPending(target);
      bool aimed = want_snoop ? bench.l2().openSnoops(target) > 0 : bench.l2().openGets(target, false) > 0;
      bool late = round_retired + 80 >= rounds[round].size();
      bool busy = bench.core(target).inFlight() > 0;
      if (round_retired >= earliest && clean && busy && (aimed || late)) {
        break;
      }
      if (bench.now() > limit || bench.core(target).done()) {
        bench.fail("round " + std::to_string(round) + ": line " + std::to_string(written[round]) +
                   " was not written back before the reads ended");
      }
    }
    if (bench.failed()) {
      break;
    }

    ResetRecord record;
    record.cycle = bench.now();
    record.length = 1 + static_cast<int>(rng() % 4);
    record.ops = bench.core(target).inFlight();
    record.gets = bench.l2().openGets(target, false);
    record.snoops = bench.l2().openSnoops(target);
    record.responses = bench.l2().queuedResponses(target);
    uint64_t others_before = othersRetired();
    uint64_t dropped = bench.l2().droppedSnoopCount();
    bench.resetCore(target, record.length);
    bench.core(target).setProgram(&rounds[round + 1]);
    round_retired = 0;

    // Wait for dispatch ready and the access in its first cycle
    uint64_t wait_limit = bench.now() + 400;
    while (!bench.failed() && record.dispatch_cycle == 0 && bench.now() < wait_limit) {
      bench.tick();
      topUp();
      if (!bench.inReset(target) && record.ready_cycle == 0 && bench.coreSample(target).dispatch_ready) {
        record.ready_cycle = bench.now() - 1;
      }
      record.dispatch_cycle = bench.core(target).firstDispatchSinceReset();
    }
    record.others_retired = othersRetired() - others_before;
    uint64_t end = bench.resetEnd(target);
    std::printf("[%s] round %d: reset of %d cycles at cycle %lu with %zu ops, %zu Gets without grant, %zu snoops "
                "(%lu dropped) and %zu responses in flight; ready at %lu, first dispatch at %lu; other cores "
                "retired %lu ops meanwhile\n",
                bench.name().c_str(), round, record.length, static_cast<unsigned long>(record.cycle), record.ops,
                record.gets, record.snoops, static_cast<unsigned long>(bench.l2().droppedSnoopCount() - dropped),
                record.responses, static_cast<unsigned long>(record.ready_cycle),
                static_cast<unsigned long>(record.dispatch_cycle), static_cast<unsigned long>(record.others_retired));
    std::fflush(stdout);
    if (bench.failed()) {
      break;
    }
    if (record.ready_cycle == 0 || record.ready_cycle < end + kSweepCycles) {
      bench.fail("round " + std::to_string(round) + ": dispatch ready " +
                 (record.ready_cycle == 0 ? std::string("never rose") : "rose at cycle " +
                                                                          std::to_string(record.ready_cycle)) +
                 " after the reset that ended at cycle " + std::to_string(end) + ", expected from cycle " +
                 std::to_string(end + kSweepCycles));
      break;
    }
    records.push_back(record);
  }

  // Let every core finish, then evict every line and check memory
  bool ok = !bench.failed();
  while (ok && !bench.failed()) {
    bool done = true;
    for (int index = 0; index < bench.cores(); ++index) {
      done = done && bench.core(index).done();
    }
    if (done) {
      break;
    }
    bench.tick();
  }
  bench.setRetireHook(nullptr);
  summary(bench);
  if (bench.failed()) {
    return false;
  }
  if (!settleAndCheck(bench, core, sets)) {
    return false;
  }

  // Check what each reset met and the first access after it
  size_t with_gets = 0;
  size_t with_snoops = 0;
  bool all_busy = true;
  bool all_first = true;
  bool all_others = true;
  for (const ResetRecord& record : records) {
    with_gets += record.gets > 0 ? 1 : 0;
    with_snoops += record.snoops > 0 ? 1 : 0;
    all_busy = all_busy && record.ops > 0;
    all_first = all_first && record.dispatch_cycle == record.ready_cycle;
    all_others = all_others && record.others_retired > 0;
  }
  std::printf("[%s] %zu resets, %zu with a Get in flight, %zu with a snoop in flight\n", bench.name().c_str(),
              records.size(), with_gets, with_snoops);
  return reached(bench, records.size() == kResetRounds, std::to_string(kResetRounds) + " resets") &&
         reached(bench, all_busy, "ops in flight at every reset") &&
         reached(bench, with_gets > 0, "a reset with a Get of the reset core in flight") &&
         reached(bench, with_snoops > 0, "a reset with a snoop to the reset core in flight") &&
         reached(bench, all_first, "a dispatch in the first cycle with dispatch ready high after every reset") &&
         reached(bench, all_others, "other cores retiring ops during every reset");
}

}  // namespace rdl
