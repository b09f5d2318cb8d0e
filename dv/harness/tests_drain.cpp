// Store buffer drain tests
#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "cluster_bench.h"
#include "cluster_common.h"
#include "tests.h"
#include "xlate_env.h"

namespace rdl {

namespace {

constexpr uint64_t kDrainBase = 0x80800000ull;
constexpr uint64_t kSplitBase = 0x81000000ull;
constexpr uint64_t kResetBase = 0x81800000ull;
constexpr uint64_t kWalkFrames = 0x82000000ull;
constexpr uint64_t kWalkVa = 0x0000000010000000ull;
constexpr uint16_t kWalkAsid = 5;
constexpr int kWalkPages = 48;

// Cluster regions: snooped lines, lines whose set is filled for an eviction, and blocked heads
constexpr uint64_t kSnoopLines = 0x80100000ull;
constexpr uint64_t kVictimLines = 0x80400000ull;
constexpr uint64_t kHeadLines = 0x80800000ull;
constexpr uint64_t kContested = 0x80040000ull;

// The snoop sweep covers these offsets from the retire of the store. The eviction sweep steps the
// store's data, and so its retire, from 28 cycles down to 1, with the miss at a fixed time, in two
// passes with two miss times.
constexpr int kSnoopWindow = 16;
constexpr int kEvictDelays = 28;
constexpr int kMissDelay = 22;

// A split store steps its data from 35 cycles down to 8 instead. It retires no earlier than 7 cycles
// after dispatch, so the shortest delays would repeat one round, and the later retire lets the misses
// also leave in the first cycles after it, before and during the head's lookup.
constexpr int kSplitDataLater = 7;

std::string hex(uint64_t value) {
  std::ostringstream out;
  out << "0x" << std::hex << value;
  return out.str();
}

// Ranges of a set of offsets, such as "-2..9 12"
std::string ranges(const std::set<int>& values) {
  std::ostringstream out;
  auto it = values.begin();
  while (it != values.end()) {
    int first = *it;
    int last = first;
    ++it;
    while (it != values.end() && *it == last + 1) {
      last = *it;
      ++it;
    }
    out << (out.tellp() > 0 ? " " : "") << first;
    if (last != first) {
      out << ".." << last;
    }
  }
  return values.empty() ? std::string("none") : out.str();
}

bool covers(const std::set<int>& values, int from, int to) {
  for (int value = from; value <= to; ++value) {
    if (values.count(value) == 0) {
      return false;
    }
  }
  return true;
}

ProgramOp memOp(int64_t seq, bool is_store, uint64_t va, int size, uint64_t value = 0) {
  ProgramOp op;
  op.seq = seq;
  op.pc = 0x80009000ull + static_cast<uint64_t>(seq % 256) * 4;
  op.is_store = is_store;
  op.size = size;
  op.offset = static_cast<int32_t>(seq % 32) * 8 - 128;
  op.base = va - static_cast<uint64_t>(static_cast<int64_t>(op.offset));
  op.value = value;
  return op;
}

// Store to each line so the core holds it in M, then let the drains finish
bool ownLines(Bench& bench, std::mt19937_64& rng, uint64_t base, int count, std::vector<uint64_t>& lines) {
  lines = spreadLines(base, count, 64);
  std::vector<ProgramOp> warm;
  for (size_t i = 0; i < lines.size(); ++i) {
    warm.push_back(memOp(static_cast<int64_t>(i), true, lines[i], 8, rng()));
  }
  return bench.runProgram(warm, 20000) && bench.idleFor(16);
}

bool reachedBench(Bench& bench, bool condition, const std::string& what) {
  if (!condition && !bench.failed()) {
    bench.fail("never reached: " + what);
  }
  return !bench.failed();
}

L2Config fastL2() {
  L2Config l2;
  l2.grant_shared_prob = 0.0;
  l2.min_delay = 1;
  l2.max_delay = 3;
  return l2;
}

// Resets on a steady core and a fast L2 that grants E
void startSteady(Bench& bench) {
  bench.core().setConfig(steadyCore());
  bench.l2().setConfig(fastL2());
  bench.reset(5);
}

bool finishBench(Bench& bench) {
  return !bench.failed() && bench.idleFor(64) && bench.checkTails() && bench.readBack(400000) &&
         bench.sweepAndCompare(400000);
}

// Runs a program with an action before every cycle, until the core is done
bool runStepped(Bench& bench, const std::vector<ProgramOp>& program, uint64_t limit,
                const std::function<void()>& step) {
  bench.noteTouched(program);
  bench.core().setProgram(&program);
  uint64_t start = bench.now();
  while (!bench.core().done() && !bench.failed()) {
    step();
    bench.tick();
    if (bench.now() - start > limit) {
      bench.fail("cycle limit of " + std::to_string(limit) + " reached");
    }
  }
  return !bench.failed();
}

// Case 31: bank-disjoint hits, one op in three a one-word store to a different line than the last store
bool testOpsPerCycleNewLine(Bench& bench, const TestOptions&) {
  std::vector<uint64_t> load_lines = spreadLines(kDrainBase, 4, 64);
  std::vector<uint64_t> store_lines = spreadLines(kDrainBase + 0x400, 24, 64);
  bench.core().setConfig(steadyCore());
  L2Config l2 = fastL2();
  l2.max_delay = 2;
  bench.l2().setConfig(l2);
  bench.reset(5);

  // Own every line in M
  std::vector<ProgramOp> warm;
  int64_t seq = 0;
  std::vector<uint64_t> lines = load_lines;
  lines.insert(lines.end(), store_lines.begin(), store_lines.end());
  for (uint64_t line : lines) {
    warm.push_back(memOp(seq, true, line, 8, static_cast<uint64_t>(seq) + 1));
    ++seq;
  }
  if (!bench.runProgram(warm, 20000) || !bench.idleFor(64)) {
    return false;
  }

  // Op i uses bank i % 8, so two ops of a cycle never share a bank
  constexpr int kOps = 10000;
  std::vector<ProgramOp> program;
  int stores = 0;
  for (int i = 0; i < kOps; ++i) {
    uint64_t bank = static_cast<uint64_t>(i % 8) * 8;
    bool is_store = i % 3 == 2;
    uint64_t line = is_store ? store_lines[static_cast<size_t>(stores++) % store_lines.size()]
                             : load_lines[static_cast<size_t>(i / 8) % load_lines.size()];
    ProgramOp op = memOp(i, is_store, line + bank, is_store ? 4 : 8, (0x10001ull * static_cast<uint64_t>(i)) & 0xffffffffull);
    op.pc = 0x80006000ull + static_cast<uint64_t>(i % 64) * 4;
    program.push_back(op);
  }
  bench.core().clearStats();
  bench.core().clearStalls();
  uint64_t start = bench.now();
  if (!bench.runProgram(program, 400000)) {
    return false;
  }
  if (!reportStalls(bench, "drain_ops_per_cycle_new_line", bench.now() - start)) {
    return false;
  }
  const auto& stats = bench.core().stats();
  uint64_t cycles = stats.last_retire_cycle - stats.first_dispatch_cycle + 1;
  double rate = static_cast<double>(kOps) / static_cast<double>(cycles);
  std::printf("[drain_ops_per_cycle_new_line] %d ops, %lu one-word stores over %zu lines, cycles %lu to %lu\n", kOps,
              static_cast<unsigned long>(stats.stores_retired), store_lines.size(),
              static_cast<unsigned long>(stats.first_dispatch_cycle), static_cast<unsigned long>(stats.last_retire_cycle));
  std::printf("MEASURE drain_ops_per_cycle_new_line %.3f target 1.9\n", rate);
  std::fflush(stdout);
  if (rate < 1.9) {
    bench.fail("memory ops per cycle " + std::to_string(rate) +
               " with a one-word store to a new line every third op, target 1.9");
    return false;
  }
  return finishBench(bench);
}

// Case 30: split stores whose two lines are both resident, then loads of both lines
bool testSplitStoreResident(Bench& bench, const TestOptions& options) {
  startSteady(bench);
  std::mt19937_64 rng(options.seed);
  struct Shape {
    int offset;
    int size;
  };
  static const Shape kShapes[] = {{0x3C, 8}, {0x39, 8}, {0x3F, 2}, {0x3E, 4}, {0x3D, 4}, {0x3B, 8}, {0x3A, 8}, {0x3F, 8}};
  const int rounds = 32;
  int resident[2] = {0, 0};
  for (int round = 0; round < rounds && !bench.failed(); ++round) {
    bool page = round % 2 == 1;
    uint64_t region = kSplitBase + static_cast<uint64_t>(round) * 0x2000;
    uint64_t first = page ? region + 0xFC0 : region + 0x400 + static_cast<uint64_t>(round % 16) * 0x80;
    uint64_t second = first + 64;
    const Shape& shape = kShapes[round % 8];

    // Put a different number of lines in each set ahead of the pair, so the parts tend to get different ways
    std::vector<ProgramOp> warm;
    int64_t seq = 0;
    for (int i = 0; i < round % 8; ++i) {
      warm.push_back(memOp(seq++, false, kSplitBase + 0x200000 + static_cast<uint64_t>(i) * 0x1000 + (first & 0xFC0), 8));
    }
    for (int i = 0; i < (round * 3 + 1) % 8; ++i) {
      warm.push_back(memOp(seq++, false, kSplitBase + 0x200000 + static_cast<uint64_t>(i) * 0x1000 + (second & 0xFC0), 8));
    }
    bool owned = (round / 2) % 2 == 0;
    warm.push_back(memOp(seq++, owned, first, 8, rng()));
    warm.push_back(memOp(seq++, owned, second, 8, rng()));
    if (!bench.runProgram(warm, 50000) || !bench.idleFor(16)) {
      return false;
    }

    // The split store, loads that meet it in flight, then loads of every doubleword after its drain
    uint64_t gets = bench.l2().getCount();
    std::vector<ProgramOp> program;
    seq = 0;
    program.push_back(memOp(seq++, true, first + static_cast<uint64_t>(shape.offset), shape.size, rng()));
    program.push_back(memOp(seq++, false, first + 56, 8));
    program.push_back(memOp(seq++, false, second, 8));
    program.push_back(memOp(seq++, false, first + static_cast<uint64_t>(shape.offset), shape.size));
    for (int dw = 0; dw < 16; ++dw) {
      ProgramOp load = memOp(seq++, false, (dw < 8 ? first : second) + static_cast<uint64_t>(dw % 8) * 8, 8);
      load.addr_delay = 40 + dw;
      program.push_back(load);
    }
    if (!bench.runProgram(program, 50000) || !bench.idleFor(16)) {
      return false;
    }
    bool hit = bench.l2().getCount() == gets;
    resident[page ? 1 : 0] += hit ? 1 : 0;
    std::printf("[drain_split_store_resident] round %d: %s-crossing store of %d bytes at %s, lines in %s, %s\n", round,
                page ? "page" : "line", shape.size, hex(first + static_cast<uint64_t>(shape.offset)).c_str(),
                owned ? "M" : "E", hit ? "both hit" : "a part missed");
  }
  std::printf("[drain_split_store_resident] %d line-crossing and %d page-crossing stores with both lines resident\n",
              resident[0], resident[1]);
  if (!reachedBench(bench, resident[0] >= 12 && resident[1] >= 12,
                    "twelve line-crossing and twelve page-crossing stores with both lines resident")) {
    return false;
  }
  return finishBench(bench);
}

// Case 30: random misaligned stores and loads around line and page boundaries
bool testSplitStoreRandom(Bench& bench, const TestOptions& options) {
  CoreConfig core;
  core.flush_prob = 0.003;
  bench.core().setConfig(core);
  L2Config l2;
  l2.min_delay = 1;
  l2.max_delay = 12;
  bench.l2().setConfig(l2);
  bench.reset(5);
  std::mt19937_64 rng(options.seed);

  // Pairs of lines around a page end and inside a page, and ten lines of one set for evictions
  std::vector<uint64_t> pairs;
  for (int i = 0; i < 4; ++i) {
    pairs.push_back(kSplitBase + 0x400000 + static_cast<uint64_t>(i) * 0x3000 + 0xFC0);
    pairs.push_back(kSplitBase + 0x500000 + static_cast<uint64_t>(i) * 0x3000 + 0x340);
  }
  std::vector<uint64_t> conflict = spreadLines(kSplitBase + 0x600000 + 0xFC0, 10, 4096);
  static const int kSizes[] = {2, 4, 8, 8};
  int line_splits = 0;
  int page_splits = 0;
  std::vector<ProgramOp> program;
  for (int i = 0; i < 3000; ++i) {
    bool is_store = rng() % 2 == 0;
    int size = kSizes[rng() % 4];
    uint64_t address;
    if (rng() % 6 == 0) {
      address = conflict[rng() % conflict.size()] + (rng() % 8) * 8;
      size = 8;
    } else {
      uint64_t first = pairs[rng() % pairs.size()];
      if (rng() % 2 == 0) {
        address = first + 64 - 1 - rng() % static_cast<uint64_t>(size - 1 + 1);
      } else {
        address = first + rng() % (128 - static_cast<uint64_t>(size));
      }
    }
    ProgramOp op = memOp(i, is_store, address, size, rng());
    if (is_store && address / 64 != (address + static_cast<uint64_t>(size) - 1) / 64) {
      ++line_splits;
      page_splits += address / 4096 != (address + static_cast<uint64_t>(size) - 1) / 4096 ? 1 : 0;
    }
    program.push_back(op);
  }
  std::printf("[drain_split_store_random] 3000 ops, %d line-crossing stores, %d of them across a page\n", line_splits,
              page_splits);
  if (!bench.runProgram(program, 1000000)) {
    return false;
  }
  std::printf("[drain_split_store_random] %lu loads and %lu stores retired, %lu flushes, %lu gets, %lu puts\n",
              static_cast<unsigned long>(bench.core().stats().loads_retired),
              static_cast<unsigned long>(bench.core().stats().stores_retired),
              static_cast<unsigned long>(bench.core().stats().flushes),
              static_cast<unsigned long>(bench.l2().getCount()), static_cast<unsigned long>(bench.l2().putCount()));
  if (!reachedBench(bench, line_splits >= 200 && page_splits >= 80 && bench.l2().putCount() >= 20,
                    "200 line-crossing stores, 80 across a page, and 20 dirty evictions")) {
    return false;
  }
  CoreConfig calm = core;
  calm.flush_prob = 0.0;
  bench.core().setConfig(calm);
  return finishBench(bench);
}

// A second store to a line retires from 0 to 20 cycles after the first, so it meets every drain start offset
bool testCoalesceOffsets(Bench& bench, const TestOptions& options) {
  startSteady(bench);
  std::mt19937_64 rng(options.seed);
  std::vector<uint64_t> lines;
  if (!ownLines(bench, rng, kDrainBase + 0x10000, 8, lines)) {
    return false;
  }

  std::set<int> offsets;
  for (int pass = 0; pass < 3 && !bench.failed(); ++pass) {
    for (int delay = 0; delay <= 22 && !bench.failed(); ++delay) {
      uint64_t line = lines[static_cast<size_t>(delay) % lines.size()];
      uint64_t first_dw = static_cast<uint64_t>(rng() % 4) * 8;

      // Pass 0 overlaps the first store, pass 1 writes another doubleword, pass 2 a third store follows
      std::vector<ProgramOp> program;
      program.push_back(memOp(0, true, line + first_dw, 8, rng()));
      uint64_t second = pass == 0 ? line + first_dw + 2 * (rng() % 4) : line + 32 + first_dw;
      ProgramOp store = memOp(1, true, second, pass == 0 ? 2 : 4, rng());
      store.data_delay = delay;
      program.push_back(store);
      if (pass == 2) {
        ProgramOp third = memOp(2, true, line + first_dw + 4, 4, rng());
        third.data_delay = delay + 1;
        program.push_back(third);
      }
      int64_t seq = static_cast<int64_t>(program.size());
      program.push_back(memOp(seq++, false, line + first_dw, 8));
      for (int dw = 0; dw < 8; ++dw) {
        ProgramOp load = memOp(seq++, false, line + static_cast<uint64_t>(dw) * 8, 8);
        load.addr_delay = delay + 30 + dw;
        program.push_back(load);
      }
      uint64_t retire[2] = {0, 0};
      bench.core().setRetireObserver([&](const ProgramOp& op, uint64_t, uint64_t, uint64_t now) {
        if (op.is_store && op.seq < 2) {
          retire[op.seq] = now;
        }
      });
      bool ok = bench.runProgram(program, 20000) && bench.idleFor(8);
      bench.core().setRetireObserver(nullptr);
      if (!ok) {
        return false;
      }
      offsets.insert(static_cast<int>(retire[1] - retire[0]));
    }
  }
  std::printf("[drain_coalesce_offsets] second store retired at offsets %s from the first\n", ranges(offsets).c_str());
  std::fflush(stdout);
  if (!reachedBench(bench, covers(offsets, 0, 16), "a second store at every retire offset from 0 to 16")) {
    return false;
  }
  return finishBench(bench);
}

// A branch-style flush of younger ops from 1 to 16 cycles after committed stores retire
bool testFlushMidDrain(Bench& bench, const TestOptions& options) {
  startSteady(bench);
  std::mt19937_64 rng(options.seed);
  std::vector<uint64_t> lines;
  if (!ownLines(bench, rng, kDrainBase + 0x20000, 8, lines)) {
    return false;
  }

  std::set<int> offsets;
  std::vector<std::vector<ProgramOp>> programs(2 * kSnoopWindow);
  for (int round = 0; round < 2 * kSnoopWindow && !bench.failed(); ++round) {
    int offset = 1 + round % kSnoopWindow;
    uint64_t first = lines[static_cast<size_t>(round) % lines.size()];
    uint64_t second = lines[static_cast<size_t>(round + 3) % lines.size()];

    // Two stores commit, a younger store whose data comes late and younger loads are flushed
    std::vector<ProgramOp>& program = programs[round];
    program.push_back(memOp(0, true, first + (rng() % 8) * 8, 8, rng()));
    program.push_back(memOp(1, true, second + (rng() % 4) * 2, 2, rng()));
    ProgramOp late = memOp(2, true, first + (rng() % 8) * 8, 4, rng());
    late.data_delay = 40;
    program.push_back(late);
    program.push_back(memOp(3, false, first, 8));
    program.push_back(memOp(4, false, second, 8));
    program.push_back(memOp(5, false, first + 56, 8));
    uint64_t retired = 0;
    bool asked = false;
    bench.core().setRetireObserver([&](const ProgramOp& op, uint64_t, uint64_t, uint64_t now) {
      if (op.seq == 1) {
        retired = now;
      }
    });
    bool ok = runStepped(bench, program, 20000, [&]() {
      if (!asked && retired != 0 && bench.now() == retired + static_cast<uint64_t>(offset)) {
        bench.core().flushAt(2);
        asked = true;
      }
    });
    bench.core().setRetireObserver(nullptr);
    if (!ok || !bench.idleFor(8)) {
      return false;
    }
    if (asked && bench.core().lastFlushCycle() == retired + static_cast<uint64_t>(offset)) {
      offsets.insert(offset);
    }
  }
  std::printf("[drain_flush_mid_drain] flushes at offsets %s from the retire of the younger committed store\n",
              ranges(offsets).c_str());
  std::fflush(stdout);
  if (!reachedBench(bench, covers(offsets, 1, kSnoopWindow), "a flush at every offset from 1 to 16")) {
    return false;
  }
  return finishBench(bench);
}

// Wait for the injected snoops from `first` on, each must be one SnpAck beat for a line reset left absent
bool snoopsAfterReset(Bench& bench, const char* name, size_t first, uint64_t reset_end) {
  waitForAnswers(bench, first);
  for (size_t n = first; n < bench.injected().size() && !bench.failed(); ++n) {
    const InjectedSnoop& record = bench.injected()[n];
    if (!record.answered) {
      bench.fail(std::string("snoop offered from the first cycle after reset got no answer"));
    } else if (n == first && record.accepted_cycle != reset_end + 1) {
      bench.fail("snoop offered from the first cycle after reset was taken at cycle " +
                 std::to_string(record.accepted_cycle) + ", expected " + std::to_string(reset_end + 1));
    } else if (record.answer.op != SRESP_SNOOP_ACK || record.beats != 1) {
      bench.fail("snoop after reset answered with op " + std::to_string(record.answer.op) + " in " +
                 std::to_string(record.beats) + " beats, expected one SnpAck beat");
    }
  }
  if (!bench.failed()) {
    std::printf("[%s] snoop from the first cycle after reset taken at cycle %lu\n", name,
                static_cast<unsigned long>(bench.injected()[first].accepted_cycle));
  }
  return !bench.failed();
}

// A read of rdl_mdpctl in the first cycle after reset; the sweep is running and the mode is conservative
bool csrAfterReset(Bench& bench, uint64_t reset_end) {
  CsrReq read;
  read.addr = 0x7C0;
  bench.queueCsr(read);
  for (int i = 0; i < 4; ++i) {
    bench.tick();
  }
  const std::vector<CsrRecord>& log = bench.csrLog();
  if (log.empty() || log[0].cycle != reset_end || !log[0].answered || log[0].resp.rdata != 0x100) {
    bench.fail("rdl_mdpctl read in the first cycle after reset was not answered with 0x100");
  }
  return !bench.failed();
}

// Resets from 1 to 16 cycles after stores retire, each followed by a snoop, a CSR read and a dispatch at once
bool testResetMidDrain(Bench& bench, const TestOptions& options) {
  CoreConfig core = steadyCore();
  core.dispatch_first_ready = true;
  bench.core().setConfig(core);
  bench.l2().setConfig(fastL2());
  bench.setResetNoise(true);
  bench.reset(5);
  std::mt19937_64 rng(options.seed);
  ResetCover cover;
  std::set<int> offsets;
  std::vector<std::vector<ProgramOp>> programs(kSnoopWindow);
  for (int round = 0; round < kSnoopWindow && !bench.failed(); ++round) {
    uint64_t region = kResetBase + static_cast<uint64_t>(round) * 0x1000;
    std::vector<uint64_t> lines;
    if (!ownLines(bench, rng, region, 4, lines)) {
      return false;
    }
    cover.after(bench);

    // Hit stores to the owned lines, and a store and a load to lines that miss slowly. In odd rounds the
    // missing store goes first, so the hit stores wait behind a head that asks for its line.
    std::vector<ProgramOp>& program = programs[round];
    uint64_t far_store = region + 0x800000;
    uint64_t far_load = region + 0x900000;
    bench.l2().setLineDelay(far_store / kLineBytes, 80);
    bench.l2().setLineDelay(far_load / kLineBytes, 80);
    int64_t seq = 0;
    bool blocked = round % 2 == 1;
    if (blocked) {
      program.push_back(memOp(seq++, true, far_store, 8, rng()));
    }
    int64_t first_hit = seq;
    for (int i = 0; i < 4; ++i) {
      program.push_back(memOp(seq++, true, lines[static_cast<size_t>(i)] + (rng() % 8) * 8, 4 << (rng() % 2), rng()));
    }
    if (!blocked) {
      program.push_back(memOp(seq++, true, far_store, 8, rng()));
    }
    program.push_back(memOp(seq++, false, far_load, 8));
    for (int i = 0; i < 8; ++i) {
      program.push_back(memOp(seq++, false, lines[static_cast<size_t>(i % 4)] + 8, 8));
    }
    uint64_t retired = 0;
    bench.core().setRetireObserver([&](const ProgramOp& op, uint64_t, uint64_t, uint64_t now) {
      if (op.seq == first_hit) {
        retired = now;
      }
    });
    bench.noteTouched(program);
    bench.core().setProgram(&program);
    uint64_t start = bench.now();
    uint64_t offset = 1 + static_cast<uint64_t>(round);
    while (!bench.failed() && (retired == 0 || bench.now() < retired + offset) && bench.now() < start + 2000) {
      bench.tick();
    }
    bench.core().setRetireObserver(nullptr);
    if (bench.failed()) {
      return false;
    }
    if (retired != 0 && bench.now() == retired + offset) {
      offsets.insert(static_cast<int>(offset));
    }
    cover.before(bench);
    bench.reset(1 + round % 4);
    uint64_t reset_end = bench.now();

    // A snoop and a CSR read from the first cycle, then loads and a store dispatched as soon as ready rises
    ClusterSnoop snoop;
    snoop.op = round % 2 == 0 ? SNOOP_INV : SNOOP_SHARED;
    snoop.line_addr = lines[0] / kLineBytes;
    size_t first = bench.injected().size();
    bench.injectSnoop(snoop);
    if (!csrAfterReset(bench, reset_end) || !snoopsAfterReset(bench, "drain_reset_mid_drain", first, reset_end)) {
      return false;
    }
    std::vector<ProgramOp> after;
    for (size_t i = 0; i < lines.size(); ++i) {
      after.push_back(memOp(static_cast<int64_t>(2 * i), false, lines[i] + (rng() % 8) * 8, 8));
      after.push_back(memOp(static_cast<int64_t>(2 * i + 1), true, lines[i] + (rng() % 8) * 8, 8, rng()));
    }
    if (!bench.runProgram(after, 20000) || !bench.idleFor(16)) {
      return false;
    }
  }
  cover.after(bench);
  std::printf("[drain_reset_mid_drain] resets at offsets %s from the first store retire\n", ranges(offsets).c_str());
  std::fflush(stdout);
  if (!reachedBench(bench, covers(offsets, 1, kSnoopWindow), "a reset at every offset from 1 to 16") ||
      !cover.check(bench, "drain_reset_mid_drain", true, true)) {
    return false;
  }
  return finishBench(bench);
}

// Resets in translated traffic with a walk, misses, a store buffer miss and a snoop in flight
bool testResetWalkInFlight(Bench& bench, const TestOptions& options) {
  std::mt19937_64 rng(options.seed);
  XlateEnv env(bench, options.seed);
  env.space(kWalkAsid, SATP_SV39);
  uint64_t rw = kPteR | kPteW | kPteA | kPteD;
  for (int page = 0; page < kWalkPages; ++page) {
    env.map(Mapping{kWalkVa + static_cast<uint64_t>(page) * kPageBytes,
                    (kWalkFrames >> kPageShift) + static_cast<uint64_t>(page) * 3, 0, rw, kWalkAsid});
  }
  env.attach();
  WalkerConfig walker;
  walker.req_ready_prob = 1.0;
  walker.min_latency = 40;
  walker.max_latency = 90;
  env.walker().setConfig(walker);
  CoreConfig core = steadyCore();
  core.oldest_first = false;
  core.dispatch_first_ready = true;
  bench.core().setConfig(core);
  L2Config l2 = fastL2();
  l2.min_delay = 20;
  l2.max_delay = 60;
  bench.l2().setConfig(l2);
  bench.setWatchdog(20000);
  bench.setResetNoise(true);
  bench.reset(5);
  for (int i = 0; i < 200 && bench.firstReadyCycle() == 0; ++i) {
    bench.tick();
  }
  uint64_t root = env.space(kWalkAsid, SATP_SV39).rootPpn();
  if (!env.openPmp() || !env.enter(PRIV_SUPERVISOR, SATP_SV39, kWalkAsid, false, false)) {
    return false;
  }

  ResetCover cover;
  const int rounds = 6;
  int with_walk = 0;
  int with_snoop = 0;
  int walked_again = 0;
  std::vector<std::vector<ProgramOp>> programs(rounds);
  for (int round = 0; round < rounds && !bench.failed(); ++round) {
    // Random traffic over every page, so the DTLB misses often
    std::vector<ProgramOp>& program = programs[round];
    for (int i = 0; i < 600; ++i) {
      uint64_t page = kWalkVa + (rng() % kWalkPages) * kPageBytes;
      uint64_t va = page + (rng() % 4) * 0x400 + (rng() % 8) * 8;
      program.push_back(memOp(i, rng() % 5 < 2, va, 8, rng()));
    }
    bench.noteTouched(program);
    bench.core().setProgram(&program);

    // Run until a walk, a Get and ops are in flight (a GetM in odd rounds), noting the page of the last walk
    uint64_t walk_vpn = ~0ull;
    bool getm = round % 2 == 1;
    uint64_t stop = bench.now() + 150 + rng() % 200;
    uint64_t limit = stop + 4000;
    while (!bench.failed() && bench.now() < limit && !bench.core().done()) {
      if (bench.top().lsu_ptw_req_valid_o) {
        walk_vpn = unpackWalkReq(fromPort(bench.top().lsu_ptw_req_o, WalkReq::kWidth)).vpn;
      }
      if (bench.now() >= stop && env.walker().busy() && bench.l2().openGets(0, getm) > 0 &&
          bench.core().inFlight() > 0) {
        break;
      }
      bench.tick();
    }

    // A snoop to a line of the traffic, taken and not yet answered at the reset
    ClusterSnoop snoop;
    snoop.op = SNOOP_SHARED;
    snoop.line_addr = (kWalkFrames + (rng() % kWalkPages) * 3 * kPageBytes) / kLineBytes;
    size_t index = bench.injected().size();
    bench.injectSnoop(snoop);
    for (int i = 0; i < 3; ++i) {
      bench.tick();
    }
    bool snoop_open = bench.injected().size() > index && bench.injected()[index].accepted &&
                      !bench.injected()[index].answered;
    bool walk_open = env.walker().busy();
    with_walk += walk_open ? 1 : 0;
    with_snoop += snoop_open ? 1 : 0;
    std::printf("[drain_reset_walk_in_flight] round %d: reset with %s, snoop %s\n", round,
                walk_open ? "a walk in flight" : "no walk", snoop_open ? "open" : "not open");
    cover.before(bench);
    bench.reset(1 + round % 4);
    uint64_t reset_end = bench.now();
    if (!csrAfterReset(bench, reset_end)) {
      return false;
    }

    // PMP and the context again, written while the predictor sweep holds dispatch
    if (!env.openPmp()) {
      return false;
    }
    XlateCtx ctx;
    ctx.priv = PRIV_SUPERVISOR;
    ctx.mode = SATP_SV39;
    ctx.asid = kWalkAsid;
    bench.core().setContext(ctx);
    env.model().setContext(ctx, root);
    env.walker().setRoot(root, SATP_SV39);
    if (bench.firstReadyCycle() != 0) {
      bench.fail("dispatch ready rose before the context was set after reset");
      return false;
    }

    // The first access goes to the page of the walk that reset cut off
    if (walk_vpn == ~0ull) {
      walk_vpn = kWalkVa >> kPageShift;
    }
    uint64_t walks = env.walker().walksOf(walk_vpn);
    std::vector<ProgramOp> after;
    after.push_back(memOp(0, false, (walk_vpn << kPageShift) + 0x88, 8));
    after.push_back(memOp(1, true, (walk_vpn << kPageShift) + 0x90, 8, rng()));
    after.push_back(memOp(2, false, (walk_vpn << kPageShift) + 0x90, 8));
    for (int i = 3; i < 40; ++i) {
      uint64_t page = kWalkVa + (rng() % kWalkPages) * kPageBytes;
      after.push_back(memOp(i, rng() % 3 == 0, page + (rng() % 64) * 8, 8, rng()));
    }
    if (!bench.runProgram(after, 100000) || !bench.idleFor(16)) {
      return false;
    }
    cover.after(bench);
    bool again = env.walker().walksOf(walk_vpn) > walks;
    walked_again += again ? 1 : 0;
    if (!again) {
      bench.fail("the page " + hex(walk_vpn << kPageShift) + " was used after reset without a new walk");
      return false;
    }
  }
  std::printf("[drain_reset_walk_in_flight] %d resets: %d with a walk in flight, %d with a snoop open, %d pages "
              "walked again after reset\n",
              rounds, with_walk, with_snoop, walked_again);
  std::fflush(stdout);
  if (!reachedBench(bench, with_walk == rounds, "a walk in flight at every reset") ||
      !reachedBench(bench, with_snoop >= 1, "a snoop taken and not answered at a reset") ||
      !cover.check(bench, "drain_reset_walk_in_flight", true, true)) {
    return false;
  }
  if (!env.leave()) {
    return false;
  }
  return finishBench(bench);
}

// Cluster sweeps: a store to line L on core 0, and a disturbance of L at a chosen offset from its retire

enum class Path { kHead, kBehind, kCoalesce, kSplit };
enum class Disturb { kSnoopShared, kSnoopInv, kEvict };

const char* pathName(Path path) {
  switch (path) {
    case Path::kHead:
      return "head";
    case Path::kBehind:
      return "behind a waiting head";
    case Path::kCoalesce:
      return "coalescing";
    default:
      return "split";
  }
}

const char* disturbName(Disturb disturb) {
  switch (disturb) {
    case Disturb::kSnoopShared:
      return "SnpShared";
    case Disturb::kSnoopInv:
      return "SnpInv";
    default:
      return "eviction";
  }
}

struct SweepStats {
  std::set<int> shown[2];     // snoop offsets shown in their own cycle, by kind
  int before[2] = {0, 0};     // answers or loads without the store, by kind
  int after[2] = {0, 0};      // answers or loads with the store
  std::set<int> get_offsets;  // eviction: cycles from the retire to the Get of the missing line
  int evicted_late = 0;       // eviction rounds that evicted L at least 20 cycles after the retire
  int evicted_early = 0;
  int control_evicted = 0;    // control rounds, with a load of L in place of S, that evicted L
  std::set<int> sets;
};

struct SweepRound {
  Path path = Path::kHead;
  Disturb disturb = Disturb::kSnoopShared;
  int offset = 0;
  bool clean = false;    // L held in E rather than M
  bool control = false;  // a load of L instead of S, to show where the misses aim
  int pass = 0;
  int index = 0;
};

bool runCores(ClusterBench& bench, const std::vector<const std::vector<ProgramOp>*>& programs,
              const std::vector<uint64_t>& delays = {}) {
  return bench.run(programs, 200000, delays);
}

// A store leaves the core model at its retire and asks for its line later, so wait for the L2 to
// list core 0 as the owner before the next step
bool warmOne(ClusterBench& bench, const ProgramOp& op) {
  std::vector<ProgramOp> program = {op};
  std::vector<const std::vector<ProgramOp>*> programs(bench.cores(), nullptr);
  programs[0] = &program;
  if (!runCores(bench, programs)) {
    return false;
  }
  uint64_t line = op.vaddr() / kLineBytes;
  for (int i = 0; i < 2000 && !bench.l2().owns(0, line) && !bench.failed(); ++i) {
    bench.tick();
  }
  if (!bench.l2().owns(0, line)) {
    bench.fail("core 0 did not take line " + hex(line * kLineBytes) + " in E or M");
  }
  return !bench.failed() && bench.quiesce(4);
}

// Halfword of a store id at a byte offset into a little-endian value
uint16_t halfAt(uint64_t value, uint64_t byte) { return static_cast<uint16_t>(value >> (8 * byte)); }

bool sweepRound(ClusterBench& bench, const SweepRound& round, SweepStats& stats) {
  std::mt19937_64& rng = bench.rng();
  bool evict = round.disturb == Disturb::kEvict;
  bool split = round.path == Path::kSplit;
  int kind = round.disturb == Disturb::kSnoopShared ? 0 : 1;

  // Fresh lines: eviction rounds each take empty sets, snoop rounds new tags in the upper sets
  uint64_t line;
  if (evict) {
    int set = split ? 2 * round.index : round.index;
    line = kVictimLines + static_cast<uint64_t>(set) * 64;
  } else {
    int set = 32 + (split ? 2 * (round.index % 15) : round.index % 30);
    line = kSnoopLines + static_cast<uint64_t>(round.index) * 0x1000 + static_cast<uint64_t>(set) * 64;
  }
  stats.sets.insert(setOf(line));
  if (split) {
    stats.sets.insert(setOf(line + 64));
  }
  uint64_t head = kHeadLines + static_cast<uint64_t>(round.index) * 0x1000 + 63 * 64;

  // Own L (and the next line for a split store), then fill the rest of an eviction set in order
  bool ok = true;
  if (round.clean) {
    ok = warmOne(bench, bench.load(0, line));
  } else {
    ok = warmOne(bench, bench.store(0, line + 8 * (rng() % 8)));
  }
  if (ok && split) {
    ok = warmOne(bench, bench.store(0, line + 64 + 8 * (rng() % 8)));
  }
  std::vector<uint64_t> fillers;
  if (evict) {
    for (int i = 1; i < 8 && ok; ++i) {
      fillers.push_back(line + static_cast<uint64_t>(i) * 0x40000);
      ok = warmOne(bench, bench.load(0, fillers.back()));
    }
  }
  if (!ok) {
    return false;
  }

  // The program of core 0: a blocked head first where the path wants one, then the store S
  std::vector<ProgramOp> program;
  if (round.path == Path::kBehind || round.path == Path::kCoalesce) {
    bench.l2().setLineDelay(head / kLineBytes, 60);
    program.push_back(bench.store(0, head));
    stats.sets.insert(setOf(head));
  }
  uint64_t dw = static_cast<uint64_t>(rng() % 8);
  if (round.path == Path::kCoalesce) {
    program.push_back(bench.store(0, line + ((dw + 4) % 8) * 8));
  }
  ProgramOp store = split ? bench.store(0, line + 0x3C, 8) : bench.store(0, line + dw * 8, round.path == Path::kCoalesce ? 4 : 8);
  if (round.control) {
    store = bench.load(0, line + dw * 8);
  }
  uint64_t store_byte = store.vaddr() - line;
  uint16_t store_id = static_cast<uint16_t>(store.value);
  int64_t store_seq = store.seq;
  if (evict) {
    store.data_delay = kEvictDelays - round.offset + (split ? kSplitDataLater : 0);
  }
  program.push_back(store);

  // An eviction touches the other ways in fill order after S, so the next miss picks L's way
  uint64_t missing = line + 0x200000;
  if (evict) {
    for (size_t i = 0; i < fillers.size(); ++i) {
      ProgramOp touch = bench.load(0, fillers[i]);
      touch.addr_delay = 3 + static_cast<int>(i);
      program.push_back(touch);
    }
    ProgramOp miss = bench.load(0, missing);
    miss.addr_delay = kMissDelay + 2 * round.pass;
    program.push_back(miss);
  }
  ProgramOp check = bench.load(0, line + (store_byte & ~7ull));
  check.addr_delay = 90;
  program.push_back(check);
  if (split) {
    ProgramOp next = bench.load(0, line + 64);
    next.addr_delay = 91;
    program.push_back(next);
  }

  // The snoop is queued ahead of S and held until its offset
  std::vector<ProgramOp> reader;
  if (!evict && round.disturb == Disturb::kSnoopShared) {
    reader.push_back(bench.load(1, line + (store_byte & ~7ull)));
  } else if (!evict) {
    phantomStore(bench, line + ((store_byte / 8 + 2) % 8) * 8);
  }
  uint64_t retired = 0;
  uint64_t release = ~0ull;
  uint64_t shown = 0;
  uint64_t get_cycle = 0;
  bool evicted = false;
  int outcome = 0;
  uint64_t start = bench.now();
  bench.setRetireHook([&](int core, const ProgramOp& op, uint64_t value, uint64_t now) {
    if (core == 0 && op.seq == store_seq) {
      retired = now;
      release = now + static_cast<uint64_t>(round.offset);
    }
    if (core == 1 && !reader.empty() && op.seq == reader[0].seq) {
      uint64_t byte = store_byte - (store_byte & ~7ull);
      outcome = halfAt(value, byte) == store_id ? 2 : 1;
    }
  });
  bench.setDriveHook([&](std::vector<L2Drive>& drives) {
    if (evict || !drives[0].snoop_valid || drives[0].snoop.line_addr != line / kLineBytes) {
      return;
    }
    if (release == ~0ull && bench.now() > start + 3000) {
      release = bench.now();
    }
    if (bench.now() < release) {
      drives[0].snoop_valid = false;
    } else if (shown == 0) {
      shown = bench.now();
    }
  });
  bench.setPortHook([&](int core, const L2Drive& drive, const L2Sample& sample) {
    if (core != 0) {
      return;
    }
    if (sample.req_valid && drive.req_ready && sample.req.line_addr == missing / kLineBytes && get_cycle == 0) {
      get_cycle = bench.now();
    }
    if (evict && sample.req_valid && drive.req_ready && sample.req.op == REQ_PUT_M &&
        sample.req.line_addr == line / kLineBytes) {
      evicted = true;
    }
    if (!evict && kind == 1 && outcome == 0 && sample.sresp_valid && drive.sresp_ready &&
        sample.sresp.op != SRESP_GRANT_ACK && sample.sresp.line_addr == line / kLineBytes) {
      if (sample.sresp.op == SRESP_SNOOP_ACK) {
        outcome = 1;
      } else if (static_cast<uint64_t>(sample.sresp.beat) == store_byte / 32) {
        const Beat& data = sample.sresp.data;
        uint64_t at = store_byte % 32;
        uint16_t half = static_cast<uint16_t>(data[at] | (data[at + 1] << 8));
        outcome = half == store_id ? 2 : 1;
      }
    }
  });
  std::vector<const std::vector<ProgramOp>*> programs(bench.cores(), nullptr);
  programs[0] = &program;
  std::vector<uint64_t> delays(bench.cores(), 0);
  if (!reader.empty()) {
    programs[1] = &reader;
    delays[0] = 30;
  }
  ok = runCores(bench, programs, delays) && bench.quiesce(16);
  bench.setRetireHook(nullptr);
  bench.setDriveHook(nullptr);
  bench.setPortHook(nullptr);
  if (!ok) {
    return false;
  }

  // Note what the round reached
  std::ostringstream note;
  note << "[" << bench.name() << "] " << pathName(round.path) << ", " << disturbName(round.disturb) << ", "
       << (round.clean ? "E" : "M");
  if (evict && round.control) {
    stats.control_evicted += evicted ? 1 : 0;
    note << ": control round with a load of L, " << (evicted ? "L evicted" : "another way evicted");
  } else if (evict) {
    int offset = static_cast<int>(static_cast<int64_t>(get_cycle) - static_cast<int64_t>(retired));
    if (retired != 0 && get_cycle != 0) {
      stats.get_offsets.insert(offset);
      if (evicted && offset >= 20) {
        ++stats.evicted_late;
      } else if (evicted) {
        ++stats.evicted_early;
      }
    }
    note << ": miss sent " << offset << " cycles after the retire, " << (evicted ? "L evicted" : "another way evicted");
  } else {
    bool exact = retired != 0 && shown == retired + static_cast<uint64_t>(round.offset);
    if (exact) {
      stats.shown[kind].insert(round.offset);
    }
    stats.before[kind] += outcome == 1 ? 1 : 0;
    stats.after[kind] += outcome == 2 ? 1 : 0;
    note << ": snoop shown " << static_cast<int64_t>(shown - retired) << " cycles after the retire ("
         << (exact ? "on time" : "late") << "), "
         << (outcome == 2 ? "store seen" : outcome == 1 ? "store not seen" : "no outcome");
  }
  std::printf("%s\n", note.str().c_str());
  std::fflush(stdout);
  return !bench.failed();
}

// Runs the snoop sweep (both kinds, offsets 0 to 15, in E and M when asked) and the eviction sweep
bool sweepTest(ClusterBench& bench, Path path, bool snoops, bool both_states, bool evictions) {
  L2Config l2 = quietL2();
  l2.grant_shared_prob = 0.0;
  bench.l2().setConfig(l2);

  // Keep the sweep on address slots 0 and 1, because its delays spread the misses over the first
  // 20 cycles after the retire with the issue timing of two slots only
  CoreConfig core = quietCore();
  core.address_slots = 2;
  bench.setCoreConfig(core);
  bench.reset(5);
  SweepStats stats;
  int index = 0;
  if (evictions) {
    // A split store takes two sets a round, so it runs one pass
    int passes = path == Path::kSplit ? 1 : 2;
    for (int step = -2; step < passes * kEvictDelays && !bench.failed(); ++step) {
      SweepRound round;
      round.path = path;
      round.disturb = Disturb::kEvict;
      round.control = step < 0;
      round.offset = std::max(step, 0) % kEvictDelays;
      round.pass = std::max(step, 0) / kEvictDelays;
      round.index = index++;
      if (!sweepRound(bench, round, stats)) {
        return false;
      }
    }
  }
  index = 0;
  if (snoops) {
    for (int state = 0; state < (both_states ? 2 : 1); ++state) {
      for (int kind = 0; kind < 2; ++kind) {
        for (int offset = 0; offset < kSnoopWindow && !bench.failed(); ++offset) {
          SweepRound round;
          round.path = path;
          round.disturb = kind == 0 ? Disturb::kSnoopShared : Disturb::kSnoopInv;
          round.offset = offset;
          round.clean = state == 1;
          round.index = index++;
          if (!sweepRound(bench, round, stats)) {
            return false;
          }
        }
      }
    }
  }
  summary(bench);

  // Report and check the cover
  std::string name = bench.name();
  if (snoops) {
    for (int kind = 0; kind < 2; ++kind) {
      std::printf("[%s] %s shown at offsets %s from the retire; %d outcomes without the store, %d with it\n",
                  name.c_str(), kind == 0 ? "SnpShared" : "SnpInv", ranges(stats.shown[kind]).c_str(),
                  stats.before[kind], stats.after[kind]);
    }
  }
  if (evictions) {
    std::printf("[%s] misses sent at offsets %s from the retire; L evicted in %d rounds at 20 cycles or later and %d "
                "earlier, and in %d of 2 control rounds\n",
                name.c_str(), ranges(stats.get_offsets).c_str(), stats.evicted_late, stats.evicted_early,
                stats.control_evicted);
  }
  std::fflush(stdout);
  // At the head the sweep must cross the store's write into the line. Behind a waiting head the
  // store is not written before the snoop, so most snoops must find it still waiting.
  bool waits = path == Path::kBehind || path == Path::kCoalesce;
  for (int kind = 0; kind < 2 && snoops; ++kind) {
    const char* what = kind == 0 ? "SnpShared" : "SnpInv";
    bool outcomes = waits ? stats.before[kind] >= kSnoopWindow / 2 : stats.before[kind] > 0 && stats.after[kind] > 0;
    if (!reached(bench, covers(stats.shown[kind], 0, kSnoopWindow - 1),
                 std::string(what) + " shown at every offset from 0 to 15 after the retire") ||
        !reached(bench, outcomes,
                 std::string(what) + (waits ? " answered without the store in half of the rounds"
                                            : " answered both without and with the store in the line"))) {
      return false;
    }
  }

  // The misses must spread over the first 20 cycles after the retire, and a control round must evict
  // L to show that the touches aim the victim choice at its way
  int near = 0;
  for (int offset : stats.get_offsets) {
    near += offset <= 20 ? 1 : 0;
  }
  bool spread = near >= 12 && !stats.get_offsets.empty() && *stats.get_offsets.rbegin() >= 20;
  if (evictions && (!reached(bench, spread, "misses in L's set at 12 offsets up to 20 cycles after the retire, "
                                            "and one later") ||
                    !reached(bench, stats.control_evicted > 0,
                             "a control miss that evicts L, so the touches aim the victim choice at its way"))) {
    return false;
  }
  if (!bench.quiesce(32)) {
    return false;
  }
  return bench.sweepAndCheck(stats.sets);
}

// Case 28: snoops to the head's line around its drain start, in E and in M
bool testHeadSnoop(ClusterBench& bench, const TestOptions&) { return sweepTest(bench, Path::kHead, true, true, false); }

// Case 28: a miss in the head's set whose victim choice points at the head's way
bool testHeadVictim(ClusterBench& bench, const TestOptions&) { return sweepTest(bench, Path::kHead, false, false, true); }

// Case 29: the store moves from the SQ into an entry behind a head that waits for its line
bool testWayBehind(ClusterBench& bench, const TestOptions&) { return sweepTest(bench, Path::kBehind, true, false, true); }

// Case 29: the store coalesces into an entry behind a waiting head
bool testWayCoalesce(ClusterBench& bench, const TestOptions&) {
  return sweepTest(bench, Path::kCoalesce, true, false, true);
}

// Case 29 and 30: a split store records no way, so each of its entries takes a lookup at the head
bool testWayLookup(ClusterBench& bench, const TestOptions&) { return sweepTest(bench, Path::kSplit, true, false, true); }

// Four cores store to a few adjacent lines, some stores across two of them
bool testContestedRandom(ClusterBench& bench, const TestOptions&) {
  CoreConfig core;
  core.flush_prob = 0.005;
  bench.setCoreConfig(core);
  bench.l2().setConfig(busyL2());
  bench.reset(5);
  std::mt19937_64& rng = bench.rng();
  std::vector<uint64_t> lines = lineRange(kContested, 4, 64);
  std::vector<uint64_t> conflict = lineRange(kContested + 0x10000 + 0x80, 9, 4096);
  std::set<int> sets;
  for (uint64_t line : lines) {
    sets.insert(setOf(line));
  }
  sets.insert(setOf(conflict[0]));
  std::vector<std::vector<ProgramOp>> programs(bench.cores());
  int splits = 0;
  for (int index = 0; index < bench.cores(); ++index) {
    for (int i = 0; i < 1200; ++i) {
      bool is_store = chance(rng, 0.65);
      int size = 2 << (rng() % 3);
      uint64_t address;
      if (chance(rng, 0.15)) {
        address = conflict[rng() % conflict.size()] + (rng() % 8) * 8;
        size = 8;
      } else if (is_store && chance(rng, 0.15)) {
        size = rng() % 2 == 0 ? 8 : 4;
        address = lines[rng() % 3] + 64 - 2 * (1 + rng() % static_cast<uint64_t>(size / 2 - 1));
        ++splits;
      } else {
        address = lines[rng() % lines.size()] + (rng() % 8) * 8 + (rng() % (8 / static_cast<uint64_t>(size))) * size;
      }
      programs[index].push_back(is_store ? bench.store(index, address, size) : bench.load(index, address, size));
    }
  }
  std::printf("[%s] %d cores, 1200 ops each, %d stores across two contested lines\n", bench.name().c_str(),
              bench.cores(), splits);
  std::fflush(stdout);
  if (!runAndCheck(bench, programs, core, sets)) {
    return false;
  }
  const auto& stats = bench.checker().stats();
  std::printf("[%s] %lu snoops, %lu with data, %lu held, at most %lu writable copies of a line\n",
              bench.name().c_str(), static_cast<unsigned long>(bench.l2().snoopCount()),
              static_cast<unsigned long>(bench.l2().snoopDataCount()), static_cast<unsigned long>(stats.held_snoops),
              static_cast<unsigned long>(stats.max_writers_seen));
  return reached(bench, bench.l2().snoopCount() >= 300 && bench.l2().snoopDataCount() >= 100 && splits >= 200,
                 "300 snoops, 100 with data, and 200 stores across two contested lines");
}

}  // namespace

const std::vector<TestEntry>& drainTests() {
  static const std::vector<TestEntry> tests = {
      {"drain_ops_per_cycle_new_line", testOpsPerCycleNewLine},
      {"drain_split_store_resident", testSplitStoreResident},
      {"drain_split_store_random", testSplitStoreRandom},
      {"drain_coalesce_offsets", testCoalesceOffsets},
      {"drain_flush_mid_drain", testFlushMidDrain},
      {"drain_reset_mid_drain", testResetMidDrain},
      {"drain_reset_walk_in_flight", testResetWalkInFlight},
  };
  return tests;
}

const std::vector<ClusterTestEntry>& drainClusterTests() {
  static const std::vector<ClusterTestEntry> tests = {
      {"drain_head_snoop", 2, testHeadSnoop},
      {"drain_head_victim", 2, testHeadVictim},
      {"drain_way_behind", 2, testWayBehind},
      {"drain_way_coalesce", 2, testWayCoalesce},
      {"drain_way_lookup", 2, testWayLookup},
      {"drain_contested_random", 4, testContestedRandom},
  };
  return tests;
}

}  // namespace rdl
