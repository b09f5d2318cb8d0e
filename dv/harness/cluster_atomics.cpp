// Cluster locks, spinning and reservations
#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "cluster_bench.h"
#include "cluster_common.h"
#include "tests.h"

namespace rdl {

namespace {

constexpr uint64_t kLockBase = 0x80040000ull;
constexpr uint64_t kSpinBase = 0x80050000ull;
constexpr uint64_t kFlushBase = 0x80060000ull;

// Worst case for one line to move from one core to another: request, snoop and grant messages of
// at most 4 cycles each on the quiet L2 model; from the interface, an unheld snoop answer of 6 cycles
// plus 2 for a fill on the line port and the drain, fill pin and LR holds once each (3, 16 and 64
// cycles); two grant beats; and a testbench allowance of 16 cycles for the fill, its GrantAck and
// the replay that uses it.
constexpr uint64_t kLineMove = 3 * 4 + 6 + 2 + 3 + 16 + 64 + 2 + 16;

// Dispatch, operand issue, commit and writeback of one atomic or fence on a line the core holds,
// on a core model without random delays
constexpr uint64_t kCommitted = 40;

// One pass through the lock: the lock line for the LR and again for the release, the counter and
// data lines for the loads and again for their stores, and one more lock move lost to a spinning
// LR. Six committed ops cover the LR, the SC, the release and three more that spin or fail.
constexpr uint64_t kLockRound = 7 * kLineMove + 6 * kCommitted;

// A quarter of the SCs have their data issued this many cycles or more after dispatch, past the LR
// hold, so that another core can take the lock line between LR and SC
constexpr int kScStallMin = 100;
constexpr int kScStallSpan = 60;
constexpr uint64_t kLockRoundStalled = kLockRound + kScStallMin + kScStallSpan;

// One amoadd moves its line once
constexpr uint64_t kAmoRound = kLineMove + kCommitted;

// A store that releases a lock while another core spins on LR: the storing core wins the line back
// (one move, the spinner's LR hold included), waits at most 8 cycles for a drain slot, then the
// spinner's next LR moves the line again and commits.
constexpr uint64_t kReleaseSeen = 2 * kLineMove + 2 * kCommitted + 8;

std::string where(int core) { return "core " + std::to_string(core) + " "; }

ProgramOp atomicOp(ClusterBench& bench, int core, AtomicKind kind, uint64_t address, int size, uint64_t value,
                   uint8_t amo = AMO_SWAP) {
  ProgramOp op = bench.load(core, address, size);
  op.atomic = kind;
  op.amo = amo;
  op.value = value;
  return op;
}

ProgramOp fenceOp(ClusterBench& bench, int core, uint8_t pred, uint8_t succ) {
  ProgramOp op = bench.load(core, 0);
  op.atomic = kFence;
  op.fence_pred = pred;
  op.fence_succ = succ;
  op.base = 0;
  op.offset = 0;
  return op;
}

void atomicSummary(ClusterBench& bench) {
  const auto& stats = bench.checker().stats();
  std::ostringstream out;
  out << "[" << bench.name() << "] cycle " << bench.now() << ":";
  for (int index = 0; index < bench.cores(); ++index) {
    const auto& core = bench.core(index).stats();
    out << " core " << index << " " << core.commits << " commits (" << core.lrs << " LR, " << core.amos << " AMO, "
        << core.sc_success << "/" << core.sc_fail << " SC ok/fail), " << core.flushes << " flushes;";
  }
  out << " " << bench.l2().snoopCount() << " snoops; " << stats.sc_open << " SC outcomes left open by the ports";
  std::printf("%s\n", out.str().c_str());
  std::fflush(stdout);
}

struct Retired {
  int core = 0;
  ProgramOp op;
  uint64_t value = 0;
  uint64_t now = 0;
};

// Lock-protected counter

struct Section {
  uint64_t count = 0;    // counter value read inside the lock
  uint16_t read = 0;     // data id read inside the lock
  uint16_t written = 0;  // data id stored inside the lock
  int core = 0;
};

struct LockThread {
  enum class Step { kLr, kSc, kCritical, kFinished };
  std::vector<ProgramOp> program;
  Step step = Step::kLr;
  int64_t waiting = -1;
  int64_t counter_seq = -1;
  uint64_t counter_value = 0;
  int done = 0;
  int spins = 0;
  int sc_failures = 0;
  uint64_t finish = 0;
};

// The bound holds on the quiet L2 and core only; the busy run adds backpressure, random stalls and
// branch-style flushes, and is held to the exact results and the watchdog
bool lockCounter(ClusterBench& bench, int cores, int increments, bool amo_release_only, bool busy = false) {
  const uint64_t lock = kLockBase;
  const uint64_t counter = kLockBase + 0x40;
  const uint64_t data = kLockBase + 0x80;
  const uint64_t total = static_cast<uint64_t>(cores) * static_cast<uint64_t>(increments);
  const uint64_t bound = total * kLockRoundStalled;
  if (busy) {
    CoreConfig core;
    core.flush_prob = 0.01;
    startCluster(bench, core, busyL2());
  } else {
    startQuiet(bench);
  }
  bench.checker().exclude(lock / kLineBytes);
  bench.checker().exclude(counter / kLineBytes);
  if (busy) {
    std::printf("[%s] %d cores, %d lock-protected increments each, with backpressure and flushes\n",
                bench.name().c_str(), cores, increments);
  } else {
    std::printf("[%s] %d cores, %d lock-protected increments each, every core done within %lu cycles "
                "(%lu increments of %lu cycles)\n",
                bench.name().c_str(), cores, increments, static_cast<unsigned long>(bound),
                static_cast<unsigned long>(total), static_cast<unsigned long>(kLockRoundStalled));
  }
  std::fflush(stdout);

  // Append the next ops of one core once the result they depend on has retired
  std::vector<LockThread> threads(bench.cores());
  std::vector<Section> sections;
  auto acquire = [&](int core) {
    LockThread& thread = threads[core];
    ProgramOp lr = atomicOp(bench, core, kLr, lock, 4, 0);
    lr.aq = true;
    thread.program.push_back(lr);
    thread.waiting = lr.seq;
    thread.step = LockThread::Step::kLr;
  };
  auto conditional = [&](int core) {
    LockThread& thread = threads[core];
    ProgramOp sc = atomicOp(bench, core, kSc, lock, 4, static_cast<uint64_t>(core + 1));
    if (bench.rng()() % 4 == 0) {
      sc.data_delay = kScStallMin + static_cast<int>(bench.rng()() % kScStallSpan);
    }
    thread.program.push_back(sc);
    thread.waiting = sc.seq;
    thread.step = LockThread::Step::kSc;
  };
  auto critical = [&](int core) {
    LockThread& thread = threads[core];
    ProgramOp count = bench.load(core, counter);
    ProgramOp read = bench.load(core, data);
    thread.counter_seq = count.seq;
    thread.program.push_back(count);
    thread.program.push_back(read);
    thread.waiting = read.seq;
    thread.step = LockThread::Step::kCritical;
  };
  auto release = [&](int core, uint64_t count, uint16_t read) {
    LockThread& thread = threads[core];
    ProgramOp write = bench.store(core, data);
    ProgramOp bump = bench.store(core, counter);
    bump.value = count + 1;
    thread.program.push_back(write);
    thread.program.push_back(bump);
    sections.push_back(Section{count, read, static_cast<uint16_t>(write.value), core});

    // Release with a fence and a store, or with amoswap.rl
    bool by_amo = amo_release_only || ((core + thread.done) % 2) != 0;
    if (by_amo) {
      ProgramOp swap = atomicOp(bench, core, kAmo, lock, 4, 0);
      swap.rl = true;
      thread.program.push_back(swap);
    } else {
      thread.program.push_back(fenceOp(bench, core, kFenceR | kFenceW, kFenceW));
      ProgramOp free = bench.store(core, lock, 4);
      free.value = 0;
      thread.program.push_back(free);
    }
    if (++thread.done < increments) {
      acquire(core);
    } else {
      thread.step = LockThread::Step::kFinished;
      thread.waiting = -1;
    }
  };

  std::deque<Retired> retired;
  bench.setRetireHook([&retired](int core, const ProgramOp& op, uint64_t value, uint64_t now) {
    retired.push_back(Retired{core, op, value, now});
  });
  uint64_t start = bench.now();
  for (int core = 0; core < cores; ++core) {
    acquire(core);
    bench.core(core).setProgram(&threads[core].program);
  }

  // Run until every core has finished, checking each result as it retires
  bool finished = false;
  while (!bench.failed() && !finished) {
    bench.tick();
    while (!retired.empty() && !bench.failed()) {
      Retired item = retired.front();
      retired.pop_front();
      LockThread& thread = threads[item.core];
      const ProgramOp& op = item.op;
      std::string who = where(item.core);
      if (op.seq == thread.counter_seq) {
        thread.counter_value = item.value;
      }
      if (op.atomic == kAmo && item.value != static_cast<uint64_t>(item.core + 1)) {
        bench.fail(who + "released a lock it held with amoswap.rl and read " + std::to_string(item.value) +
                   ", not its own " + std::to_string(item.core + 1));
      }
      if (op.seq != thread.waiting) {
        continue;
      }
      if (thread.step == LockThread::Step::kLr) {
        if (item.value > static_cast<uint64_t>(cores)) {
          bench.fail(who + "LR read " + std::to_string(item.value) + " from the lock, which no core writes");
        } else if (item.value != 0) {
          ++thread.spins;
          acquire(item.core);
        } else {
          conditional(item.core);
        }
      } else if (thread.step == LockThread::Step::kSc) {
        if (item.value != 0) {
          ++thread.sc_failures;
          acquire(item.core);
        } else {
          critical(item.core);
        }
      } else if (thread.step == LockThread::Step::kCritical) {
        release(item.core, thread.counter_value, static_cast<uint16_t>(item.value));
      }
    }

    // Progress bound of each core, up to the retire of its last release
    finished = true;
    for (int core = 0; core < cores; ++core) {
      LockThread& thread = threads[core];
      bool done = thread.step == LockThread::Step::kFinished && bench.core(core).done();
      if (done && thread.finish == 0) {
        thread.finish = bench.now();
      }
      finished = finished && done;
      if (!busy && !done && bench.now() - start > bound) {
        bench.fail(where(core) + "finished " + std::to_string(threads[core].done) + " of " +
                   std::to_string(increments) + " increments in the bound of " + std::to_string(bound) + " cycles");
      }
    }
  }
  bench.setRetireHook(nullptr);
  atomicSummary(bench);
  uint64_t longest = 0;
  for (int core = 0; core < cores; ++core) {
    longest = std::max(longest, threads[core].finish - start);
    std::printf("[%s] core %d: %d increments done at cycle %lu, %d spins on a held lock, %d SC failures\n",
                bench.name().c_str(), core, threads[core].done, static_cast<unsigned long>(threads[core].finish - start),
                threads[core].spins, threads[core].sc_failures);
  }
  if (!busy && !bench.failed()) {
    std::printf("MEASURE %s_core_cycles_max %lu target %lu\n", bench.name().c_str(),
                static_cast<unsigned long>(longest), static_cast<unsigned long>(bound));
  }

  // Contention: cores lost the lock to each other and snoops met the holds
  int sc_failures = 0;
  for (const LockThread& thread : threads) {
    sc_failures += thread.sc_failures;
  }
  uint64_t held = bench.checker().stats().held_snoops;
  std::printf("[%s] %d failed SCs, %lu snoops held past the unheld latency\n", bench.name().c_str(), sc_failures,
              static_cast<unsigned long>(held));
  std::fflush(stdout);
  if (bench.failed()) {
    return false;
  }

  // Mutual exclusion: the n-th section reads n and the data the section before it wrote
  std::sort(sections.begin(), sections.end(), [](const Section& a, const Section& b) { return a.count < b.count; });
  for (size_t n = 0; n < sections.size(); ++n) {
    uint16_t expected = n == 0 ? 0 : sections[n - 1].written;
    if (sections[n].count != n) {
      bench.fail("lock section " + std::to_string(n) + " of core " + std::to_string(sections[n].core) +
                 " read counter " + std::to_string(sections[n].count) + ", so two sections overlapped");
      return false;
    }
    if (sections[n].read != expected) {
      bench.fail("lock section " + std::to_string(n) + " of core " + std::to_string(sections[n].core) +
                 " read data " + std::to_string(sections[n].read) + ", the section before it wrote " +
                 std::to_string(expected));
      return false;
    }
  }
  if (sections.size() != total) {
    bench.fail(std::to_string(sections.size()) + " lock sections ran, expected " + std::to_string(total));
    return false;
  }
  CoreConfig calm = quietCore();
  bench.setCoreConfig(calm);
  if (!bench.quiesce(32) || !bench.sweepAndCheck({setOf(lock), setOf(counter), setOf(data)})) {
    return false;
  }
  uint64_t final_count = bench.l2().memory().readDouble(counter);
  uint64_t final_lock = bench.l2().memory().readDouble(lock) & 0xffffffffull;
  std::printf("[%s] final counter %lu, expected %lu; lock word %lu\n", bench.name().c_str(),
              static_cast<unsigned long>(final_count), static_cast<unsigned long>(total),
              static_cast<unsigned long>(final_lock));
  if (final_count != total || final_lock != 0) {
    bench.fail("memory ends with counter " + std::to_string(final_count) + " and lock " + std::to_string(final_lock) +
               ", expected " + std::to_string(total) + " and 0");
    return false;
  }
  return reached(bench, sc_failures > 0, "a failed SC") &&
         reached(bench, held > 0, "a snoop held past the unheld latency");
}

bool testLockLrSc(ClusterBench& bench, const TestOptions&) { return lockCounter(bench, 4, 6, false); }
bool testLockLrScTwo(ClusterBench& bench, const TestOptions&) { return lockCounter(bench, 2, 10, false); }
bool testLockAmoRelease(ClusterBench& bench, const TestOptions&) { return lockCounter(bench, 4, 6, true); }
bool testLockBusy(ClusterBench& bench, const TestOptions&) { return lockCounter(bench, 4, 8, false, true); }

// Counters incremented by amoadd on every core

bool testAmoAddCounter(ClusterBench& bench, const TestOptions&) {
  const int increments = 24;
  const uint64_t word = kLockBase + 0x100;
  const uint64_t wide = kLockBase + 0x148;
  const uint64_t total = static_cast<uint64_t>(bench.cores()) * increments;
  const uint64_t loads = static_cast<uint64_t>(bench.cores()) * (increments / 2);
  const uint64_t bound = total * 2 * kAmoRound + loads * kLineMove;
  startQuiet(bench);
  bench.checker().exclude(word / kLineBytes);
  bench.checker().exclude(wide / kLineBytes);
  std::printf("[%s] %d cores, %d amoadd.w and %d amoadd.d each, every core done within %lu cycles\n",
              bench.name().c_str(), bench.cores(), increments, increments, static_cast<unsigned long>(bound));
  std::fflush(stdout);

  // Each core adds 1 to the word and core + 1 to the doubleword, and reads the word now and then
  std::vector<std::vector<ProgramOp>> programs(bench.cores());
  std::vector<const std::vector<ProgramOp>*> pointers;
  uint64_t wide_total = 0;
  for (int core = 0; core < bench.cores(); ++core) {
    for (int i = 0; i < increments; ++i) {
      ProgramOp add = atomicOp(bench, core, kAmo, word, 4, 1, AMO_ADD);
      add.aq = (i % 3) == 1;
      add.rl = (i % 4) == 2;
      programs[core].push_back(add);
      programs[core].push_back(atomicOp(bench, core, kAmo, wide, 8, static_cast<uint64_t>(core + 1), AMO_ADD));
      wide_total += static_cast<uint64_t>(core + 1);
      if (i % 2 == 0) {
        programs[core].push_back(bench.load(core, word, 4));
      }
    }
    pointers.push_back(&programs[core]);
  }

  // Old values: each word value is taken exactly once, and one core never sees the word go back
  std::set<uint64_t> word_seen;
  std::set<uint64_t> wide_seen;
  std::vector<uint64_t> own_last(bench.cores(), 0);
  std::vector<bool> own_any(bench.cores(), false);
  std::vector<uint64_t> finish(bench.cores(), 0);
  uint64_t start = bench.now();
  bench.setRetireHook([&](int core, const ProgramOp& op, uint64_t value, uint64_t now) {
    finish[core] = now - start;
    uint64_t address = op.vaddr();
    if (op.atomic == kAmo && address == word) {
      if (!word_seen.insert(value).second) {
        bench.fail(where(core) + "amoadd.w read " + std::to_string(value) + ", which another amoadd.w also read");
      }
      if (own_any[core] && value <= own_last[core]) {
        bench.fail(where(core) + "amoadd.w read " + std::to_string(value) + " after its own earlier one read " +
                   std::to_string(own_last[core]));
      }
      own_last[core] = value;
      own_any[core] = true;
    } else if (op.atomic == kAmo && address == wide) {
      if (!wide_seen.insert(value).second) {
        bench.fail(where(core) + "amoadd.d read " + std::to_string(value) + ", which another amoadd.d also read");
      }
    } else if (op.atomic == kPlain && address == word && own_any[core] && value <= own_last[core]) {
      bench.fail(where(core) + "load of the counter read " + std::to_string(value) + ", older than its own amoadd.w " +
                 "that read " + std::to_string(own_last[core]));
    }
  });
  bool ok = bench.run(pointers, bound + 1);
  bench.setRetireHook(nullptr);
  atomicSummary(bench);
  if (!ok) {
    return false;
  }
  uint64_t longest = *std::max_element(finish.begin(), finish.end());
  std::printf("MEASURE %s_core_cycles_max %lu target %lu\n", bench.name().c_str(), static_cast<unsigned long>(longest),
              static_cast<unsigned long>(bound));
  std::fflush(stdout);
  if (word_seen.size() != total || *word_seen.rbegin() != total - 1) {
    bench.fail("amoadd.w read " + std::to_string(word_seen.size()) + " distinct values up to " +
               std::to_string(*word_seen.rbegin()) + ", expected 0 to " + std::to_string(total - 1));
    return false;
  }
  if (!bench.quiesce(32) || !bench.sweepAndCheck({setOf(word), setOf(wide)})) {
    return false;
  }
  uint64_t final_word = bench.l2().memory().readDouble(word) & 0xffffffffull;
  uint64_t final_wide = bench.l2().memory().readDouble(wide);
  std::printf("[%s] final word %lu, expected %lu; doubleword %lu, expected %lu\n", bench.name().c_str(),
              static_cast<unsigned long>(final_word), static_cast<unsigned long>(total),
              static_cast<unsigned long>(final_wide), static_cast<unsigned long>(wide_total));
  if (final_word != total || final_wide != wide_total) {
    bench.fail("memory ends with " + std::to_string(final_word) + " and " + std::to_string(final_wide) + ", expected " +
               std::to_string(total) + " and " + std::to_string(wide_total));
    return false;
  }
  return true;
}

// Core 0 spins on LR while core 1 releases the lock with a store

bool testLrSpinRelease(ClusterBench& bench, const TestOptions&) {
  const int rounds = 12;
  startQuiet(bench);
  std::mt19937_64& rng = bench.rng();
  std::printf("[%s] %d rounds, the release must reach the spinning LR within %lu cycles\n", bench.name().c_str(),
              rounds, static_cast<unsigned long>(kReleaseSeen));
  std::fflush(stdout);
  uint64_t worst = 0;
  for (int round = 0; round < rounds && !bench.failed(); ++round) {
    uint64_t lock = kSpinBase + static_cast<uint64_t>(round % 4) * 0x1040;
    bench.checker().exclude(lock / kLineBytes);

    // Core 1 takes the lock with a plain store
    std::vector<ProgramOp> take = {bench.store(1, lock, 4)};
    take[0].value = 2;
    std::vector<const std::vector<ProgramOp>*> programs(bench.cores(), nullptr);
    programs[1] = &take;
    if (!bench.run(programs, 20000) || !bench.quiesce(16)) {
      break;
    }

    // Core 0 spins; core 1 frees the lock after a random number of spins
    int spins_before = 1 + static_cast<int>(rng() % 6);
    std::vector<ProgramOp> spin;
    std::vector<ProgramOp> free = {bench.store(1, lock, 4)};
    free[0].value = 0;
    int spins = 0;
    bool released = false;
    uint64_t release_cycle = 0;
    uint64_t seen_cycle = 0;
    int64_t waiting = -1;
    auto next = [&]() {
      ProgramOp lr = atomicOp(bench, 0, kLr, lock, 4, 0);
      spin.push_back(lr);
      waiting = lr.seq;
    };
    std::deque<Retired> retired;
    bench.setRetireHook([&retired](int core, const ProgramOp& op, uint64_t value, uint64_t now) {
      retired.push_back(Retired{core, op, value, now});
    });
    next();
    bench.core(0).setProgram(&spin);
    static const std::vector<ProgramOp> idle;
    bench.core(1).setProgram(&idle);
    uint64_t limit = bench.now() + 40000;
    while (!bench.failed() && seen_cycle == 0) {
      bench.tick();
      while (!retired.empty()) {
        Retired item = retired.front();
        retired.pop_front();
        if (item.core == 1 && item.op.seq == free[0].seq) {
          released = true;
          release_cycle = item.now;
        }
        if (item.core != 0 || item.op.seq != waiting) {
          continue;
        }
        if (item.value == 0 && !released) {
          bench.fail("round " + std::to_string(round) + ": core 0 LR read a free lock before core 1 released it");
        } else if (item.value == 0) {
          seen_cycle = item.now;
        } else if (item.value != 2) {
          bench.fail("round " + std::to_string(round) + ": core 0 LR read " + std::to_string(item.value));
        } else {
          if (++spins == spins_before) {
            bench.core(1).setProgram(&free);
          }
          next();
        }
      }
      if (released && bench.now() > release_cycle + kReleaseSeen) {
        bench.fail("round " + std::to_string(round) + ": core 0 still read the lock held " +
                   std::to_string(kReleaseSeen) + " cycles after core 1 retired the release store");
      }
      if (bench.now() > limit) {
        bench.fail("round " + std::to_string(round) + ": the release was never retired");
      }
    }
    bench.setRetireHook(nullptr);
    if (bench.failed()) {
      break;
    }
    worst = std::max(worst, seen_cycle - release_cycle);
    std::printf("[%s] round %d: %d spins, release seen %lu cycles after it retired\n", bench.name().c_str(), round,
                spins, static_cast<unsigned long>(seen_cycle - release_cycle));
    std::fflush(stdout);
    if (!bench.quiesce(16)) {
      break;
    }
  }
  atomicSummary(bench);
  if (bench.failed()) {
    return false;
  }
  std::printf("MEASURE cluster_lr_spin_release_seen_max %lu target %lu\n", static_cast<unsigned long>(worst),
              static_cast<unsigned long>(kReleaseSeen));
  std::fflush(stdout);
  return bench.sweepAndCheck({setOf(kSpinBase), setOf(kSpinBase) + 1, setOf(kSpinBase) + 2, setOf(kSpinBase) + 3});
}

// An SC after a reservation lost to a snoop while the core flushes

bool testScAfterFlushSnoop(ClusterBench& bench, const TestOptions&) {
  enum Variant { kLateSc, kEarlySc, kNoSnoop };
  static const char* const kVariantNames[] = {"SC flushed and committed after the snoop",
                                              "SC committed while the snoop may be held", "flush without a snoop"};
  static const int kOffsets[] = {-1, 0, 1, 2, 3, 5, 8, 16};
  startQuiet(bench);
  int round = 0;
  int flushed_during_snoop = 0;
  int late_rounds = 0;
  std::set<int> sets;
  for (int variant = kLateSc; variant <= kNoSnoop && !bench.failed(); ++variant) {
    for (int offset : kOffsets) {
      if (bench.failed()) {
        break;
      }
      uint64_t line = kFlushBase + static_cast<uint64_t>(round % 16) * 0x40 + static_cast<uint64_t>(round / 16) * 0x1000;
      uint64_t address = line + 8 * static_cast<uint64_t>(round % 8);
      sets.insert(setOf(line));
      ++round;

      // LR, two loads to other sets, then the SC and a load of its address
      std::vector<ProgramOp> program;
      program.push_back(atomicOp(bench, 0, kLr, address, 8, 0));
      program.push_back(bench.load(0, line + 0x800));
      program.push_back(bench.load(0, line + 0xC00));
      ProgramOp sc = bench.store(0, address);
      sc.is_store = false;
      sc.atomic = kSc;
      sc.data_delay = variant == kEarlySc ? 70 : 150;
      program.push_back(sc);
      program.push_back(bench.load(0, address));

      // The early SC keeps its place and the flush takes the load behind it
      const int64_t flush_prog = variant == kEarlySc ? 4 : 3;
      sets.insert(setOf(line + 0x800));
      sets.insert(setOf(line + 0xC00));

      // Snoop once the LR has written back, and flush from the SC around the snoop's arrival
      uint64_t flush_cycle = ~0ull;
      uint64_t snoop_cycle = 0;
      uint16_t phantom = 0;
      uint64_t flushes = bench.core(0).stats().flushes;
      std::map<int64_t, uint64_t> values;
      bench.setRetireHook([&](int core, const ProgramOp& op, uint64_t value, uint64_t now) {
        values[op.seq] = value;
        if (core == 0 && op.seq == program[0].seq) {
          if (variant != kNoSnoop) {
            phantom = phantomStore(bench, address);
          }
          if (offset < 0 || variant == kNoSnoop) {
            flush_cycle = now + 1;
          }
        }
      });
      bench.setPortHook([&](int index, const L2Drive& drive, const L2Sample& sample) {
        if (index == 0 && drive.snoop_valid && sample.snoop_ready && drive.snoop.line_addr == line / kLineBytes) {
          snoop_cycle = bench.now();
          if (offset >= 0) {
            flush_cycle = bench.now() + static_cast<uint64_t>(offset);
          }
        }
        if (index == 0 && bench.now() == flush_cycle) {
          bench.core(0).flushAt(flush_prog);
        }
      });
      std::vector<const std::vector<ProgramOp>*> programs(bench.cores(), nullptr);
      programs[0] = &program;
      bool ok = bench.run(programs, 20000) && bench.quiesce(32);
      bench.setPortHook(nullptr);
      bench.setRetireHook(nullptr);
      if (!ok) {
        break;
      }
      bool flushed = bench.core(0).stats().flushes > flushes;
      uint64_t sc_result = values[sc.seq];
      uint64_t loaded = values[program[4].seq];
      std::printf("[%s] round %d, %s, flush %d cycles from the snoop: %s, SC %s, load read %lu\n",
                  bench.name().c_str(), round, kVariantNames[variant], offset, flushed ? "flushed" : "no flush",
                  sc_result == 0 ? "succeeded" : "failed", static_cast<unsigned long>(loaded & 0xffff));
      std::fflush(stdout);
      flushed_during_snoop += flushed && variant != kNoSnoop && snoop_cycle != 0 ? 1 : 0;

      // Expected outcomes from the reservation rules; the early case is left to the checker
      if (variant == kLateSc) {
        ++late_rounds;
        if (sc_result != 1) {
          bench.fail("round " + std::to_string(round) + ": the SC succeeded although the snoop took the reserved line "
                     "before it was committed");
        } else if (loaded != ClusterChecker::storeValue(phantom)) {
          bench.fail("round " + std::to_string(round) + ": the load after the failed SC did not read the snooping store");
        }
      } else if (variant == kNoSnoop && sc_result != 0) {
        bench.fail("round " + std::to_string(round) + ": the SC failed after a flush alone, which keeps the reservation");
      } else if (variant == kNoSnoop && loaded != sc.value) {
        bench.fail("round " + std::to_string(round) + ": the load after the SC did not read its value");
      }
      if (!flushed && !bench.failed()) {
        bench.fail("round " + std::to_string(round) + ": the directed flush did not take place");
      }
    }
  }
  atomicSummary(bench);
  if (bench.failed() || !reached(bench, flushed_during_snoop >= 8, "8 flushes while the snoop was in flight")) {
    return false;
  }
  std::printf("[%s] %d rounds, %d with the reservation lost before the SC\n", bench.name().c_str(), round, late_rounds);
  return bench.sweepAndCheck(sets);
}

}  // namespace

const std::vector<ClusterTestEntry>& clusterAtomicTestList() {
  static const std::vector<ClusterTestEntry> list = {
      {"cluster_lock_lrsc", 4, testLockLrSc},
      {"cluster_lock_lrsc_2", 4, testLockLrScTwo},
      {"cluster_lock_amo_release", 4, testLockAmoRelease},
      {"cluster_lock_busy", 4, testLockBusy},
      {"cluster_amoadd_counter", 4, testAmoAddCounter},
      {"cluster_lr_spin_release", 2, testLrSpinRelease},
      {"cluster_sc_after_flush_snoop", 1, testScAfterFlushSnoop},
  };
  return list;
}

}  // namespace rdl
