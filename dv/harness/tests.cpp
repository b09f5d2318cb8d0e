// Top-level tests
#include "tests.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <sstream>

#include "program.h"

namespace rdl {

namespace {

constexpr uint64_t kDataBase = 0x80000000ull;
constexpr uint64_t kReadyAfterSweep = 40;

std::string hex(uint64_t value) {
  std::ostringstream out;
  out << "0x" << std::hex << value;
  return out.str();
}

ProgramOp makeOp(int64_t seq, bool is_store, uint64_t va, int size, uint64_t value = 0, bool is_unsigned = false) {
  ProgramOp op;
  op.seq = seq;
  op.pc = 0x80002000ull + static_cast<uint64_t>(seq) * 4;
  op.is_store = is_store;
  op.size = size;
  op.is_unsigned = is_unsigned;
  op.offset = static_cast<int32_t>(seq % 64) * 8 - 256;
  op.base = va - static_cast<uint64_t>(static_cast<int64_t>(op.offset));
  op.value = value;
  return op;
}

std::vector<ProgramOp> loadsOf(const std::vector<uint64_t>& addresses) {
  std::vector<ProgramOp> program;
  for (size_t i = 0; i < addresses.size(); ++i) {
    program.push_back(makeOp(static_cast<int64_t>(i), false, addresses[i], 8));
  }
  return program;
}

}  // namespace

// Core without random stalls, for timing measurements
CoreConfig steadyCore() {
  CoreConfig config;
  config.dispatch_stall_prob = 0.0;
  config.single_dispatch_prob = 0.0;
  config.addr_delay_max = 0;
  config.data_delay_max = 0;
  config.data_late_prob = 0.0;
  config.issue_skip_prob = 0.0;
  config.oldest_first = true;
  config.retire_stall_prob = 0.0;
  return config;
}

namespace {

L2Config quickL2() {
  L2Config config;
  config.min_delay = 1;
  config.max_delay = 2;
  return config;
}

L2Config heavyBackpressure() {
  L2Config config;
  config.req_ready_prob = 0.3;
  config.resp_stall_prob = 0.6;
  config.sresp_ready_prob = 0.3;
  config.min_delay = 4;
  config.max_delay = 40;
  return config;
}

bool finish(Bench& bench, bool sweep) {
  if (bench.failed() || !bench.idleFor(64) || !bench.checkTails()) {
    return false;
  }
  if (!bench.readBack(400000)) {
    return false;
  }
  if (sweep && !bench.sweepAndCompare(400000)) {
    return false;
  }
  return !bench.failed();
}

void report(Bench& bench, const char* name) {
  const auto& stats = bench.core().stats();
  std::printf(
      "[%s] seen: %lu loads served by in-flight stores, %lu upgrades (%lu without data), %lu cycles with dispatch "
      "ready low, %lu flushes with a dispatch\n",
      name, static_cast<unsigned long>(stats.forwarded_loads), static_cast<unsigned long>(bench.l2().upgradeCount()),
      static_cast<unsigned long>(bench.l2().cleanGrantCount()), static_cast<unsigned long>(stats.ready_low_cycles),
      static_cast<unsigned long>(stats.flush_with_dispatch));
  std::printf(
      "[%s] cycle %lu: %lu loads and %lu stores retired, %lu flushes, %lu traps, %lu wrong-path ops, "
      "%lu writebacks checked, %lu gets, %lu puts, %lu txn_id reuses before GrantAck\n",
      name, static_cast<unsigned long>(bench.now()), static_cast<unsigned long>(stats.loads_retired),
      static_cast<unsigned long>(stats.stores_retired), static_cast<unsigned long>(stats.flushes),
      static_cast<unsigned long>(stats.traps), static_cast<unsigned long>(stats.wrong_path_ops),
      static_cast<unsigned long>(stats.wb_checked), static_cast<unsigned long>(bench.l2().getCount()),
      static_cast<unsigned long>(bench.l2().putCount()), static_cast<unsigned long>(bench.l2().earlyReuseCount()));
  std::fflush(stdout);
}

// A test fails when the case it exists for never happened
bool reached(Bench& bench, bool condition, const std::string& what) {
  if (!condition && !bench.failed()) {
    bench.fail("never reached: " + what);
  }
  return !bench.failed();
}

// Random mix, then read back and optionally evict everything
bool randomRun(Bench& bench, const char* name, const GenConfig& gen, const CoreConfig& core, const L2Config& l2,
               int count, uint64_t seed, bool sweep) {
  bench.core().setConfig(core);
  bench.l2().setConfig(l2);
  Generator generator(gen, seed);
  std::vector<ProgramOp> program = generator.program(count);
  // Wrong-path ops go mostly to the small lines, where real loads will look for them
  GenConfig junk_config = gen;
  if (gen.lines.size() > 4) {
    junk_config.lines.resize(4);
    junk_config.dw_per_line = 4;
    junk_config.store_prob = 0.6;
  }
  junk_config.misaligned_prob = 0.0;
  junk_config.access_fault_prob = 0.0;
  auto junk = std::make_shared<Generator>(junk_config, seed ^ 0x5a5a);
  bench.core().setJunkSource([junk]() { return junk->next(-1); });
  bench.reset(5);
  bench.setCsrTraffic(0.01);
  std::printf("[%s] running %d ops over %zu lines\n", name, count, gen.lines.size());
  bool ok = bench.runProgram(program, 2000000);
  report(bench, name);
  bench.core().setJunkSource(nullptr);
  bench.setCsrTraffic(0.0);
  CoreConfig calm = core;
  calm.flush_prob = 0.0;
  calm.wrong_path_prob = 0.0;
  bench.core().setConfig(calm);
  return ok && finish(bench, sweep);
}

GenConfig smallFootprint() {
  GenConfig gen;
  gen.lines = spreadLines(kDataBase, 4, 64);
  gen.dw_per_line = 4;
  return gen;
}

GenConfig largeFootprint() {
  GenConfig gen;
  gen.lines = spreadLines(kDataBase + 0x100000, 4096, 64);
  std::vector<uint64_t> conflict = spreadLines(kDataBase + 0x200000, 24, 4096);
  gen.lines.insert(gen.lines.end(), conflict.begin(), conflict.end());
  return gen;
}

GenConfig conflictFootprint() {
  GenConfig gen;
  gen.lines = spreadLines(kDataBase + 0x300000, 20, 4096);
  std::vector<uint64_t> second = spreadLines(kDataBase + 0x300040, 20, 4096);
  gen.lines.insert(gen.lines.end(), second.begin(), second.end());
  return gen;
}

// Directed tests

// Check when dispatch ready rises after reset
// It may rise from the 66th cycle after reset (reset_end + 65). No latest cycle is given for it, so the
// limit of 40 cycles after the last cycle of the sweep is the test's own.
bool readyAfterReset(Bench& bench, uint64_t reset_end) {
  uint64_t earliest = reset_end + CsrModel::kSweepCycles + 1;
  uint64_t latest = reset_end + CsrModel::kSweepCycles - 1 + kReadyAfterSweep;
  uint64_t ready = bench.firstReadyCycle();
  if (ready == 0 || ready > latest) {
    bench.fail("dispatch ready did not rise by cycle " + std::to_string(latest) + ", " +
               std::to_string(kReadyAfterSweep) + " cycles after the end of the reset sweep");
  } else if (ready < earliest) {
    bench.fail("dispatch ready rose at cycle " + std::to_string(ready) + ", before the 66th cycle after reset (" +
               std::to_string(earliest) + ")");
  } else {
    std::printf("[reset_outputs] dispatch ready first high at cycle %lu, cycle %lu after reset\n",
                static_cast<unsigned long>(ready), static_cast<unsigned long>(ready - reset_end + 1));
  }
  return !bench.failed();
}

bool testResetOutputs(Bench& bench, const TestOptions&) {
  bench.setStrictResetOutputs(true);
  bench.reset(5);
  uint64_t reset_end = bench.now();

  // Wait out the sweep after reset and the slack after it
  while (bench.now() < reset_end + CsrModel::kSweepCycles + kReadyAfterSweep && !bench.failed()) {
    bench.tick();
  }
  if (bench.failed() || !readyAfterReset(bench, reset_end) || !bench.checkTails()) {
    return false;
  }

  // Reset again while idle, then a short program
  bench.reset(3);
  reset_end = bench.now();
  std::vector<ProgramOp> program = {makeOp(0, true, kDataBase, 8, 0x1122334455667788ull),
                                    makeOp(1, false, kDataBase, 8)};
  return bench.runProgram(program, 20000) && readyAfterReset(bench, reset_end) && finish(bench, false);
}

bool testFirstCycleAccess(Bench& bench, const TestOptions&) {
  CoreConfig core = steadyCore();
  bench.core().setConfig(core);
  std::vector<ProgramOp> program = {makeOp(0, false, kDataBase + 0x40, 8), makeOp(1, true, kDataBase + 0x48, 4, 0xabcd1234),
                                    makeOp(2, false, kDataBase + 0x48, 4), makeOp(3, false, kDataBase + 0x48, 2, 0, true)};
  bench.reset(4);
  bool ok = bench.runProgram(program, 20000);
  if (ok && bench.core().stats().first_dispatch_cycle != bench.firstReadyCycle()) {
    bench.fail("first dispatch at cycle " + std::to_string(bench.core().stats().first_dispatch_cycle) +
               ", ready first high at " + std::to_string(bench.firstReadyCycle()));
  }
  std::printf("[first_cycle_access] first dispatch in cycle %lu, the first cycle with ready high\n",
              static_cast<unsigned long>(bench.firstReadyCycle()));
  return ok && finish(bench, false);
}

bool testCsr(Bench& bench, const TestOptions& options) {
  std::vector<CsrReq> steps;
  auto add = [&steps](bool write, uint16_t addr, uint64_t wdata) {
    CsrReq req;
    req.write = write;
    req.addr = addr;
    req.wdata = wdata;
    steps.push_back(req);
  };
  add(false, 0x7C0, 0);
  add(false, 0x7C1, 0);
  add(true, 0x7C0, 1);
  add(false, 0x7C0, 0);
  add(true, 0x7C0, 3);
  add(false, 0x7C0, 0);
  add(true, 0x7C0, 2);
  add(true, 0x7C0, 0);
  // Clear the predictor, keeping the mode with a mode field of 3, then watch bit 8
  add(true, 0x7C0, 0x103);
  add(false, 0x7C0, 0);
  add(false, 0x7C0, 0);
  add(true, 0x7C0, 0x101);
  add(false, 0x7C0, 0);
  add(true, 0x7C1, (40ull << 16) | 200);
  add(false, 0x7C1, 0);
  for (uint16_t addr : {0x3A0, 0x3A2, 0x3B0, 0x3B7, 0x3BF}) {
    add(true, addr, 0xffffffffull);
    add(false, addr, 0);
  }
  // Load pipe enable: bit 0 only, set at reset
  add(false, 0x7C2, 0);
  add(true, 0x7C2, 0);
  add(false, 0x7C2, 0);
  add(true, 0x7C2, ~0ull);
  add(false, 0x7C2, 0);
  add(true, 0x7C2, 0xfffffffffffffffeull);
  add(false, 0x7C2, 0);
  add(true, 0x7C2, 1);
  add(false, 0x7C2, 0);
  for (uint16_t addr : {0x7C3, 0x7C4, 0x3A1, 0x3C0, 0x000, 0x300, 0xFFF}) {
    add(true, addr, 1);
    add(false, addr, 0);
  }
  add(false, 0x7C0, 0);
  add(false, 0x7C1, 0);
  std::mt19937_64 rng(options.seed);
  for (int i = 0; i < 60; ++i) {
    static const uint16_t kAddrs[] = {0x7C0, 0x7C1, 0x3A0, 0x3B5, 0x7C4};
    add(rng() % 2, kAddrs[rng() % 5], rng() % 2 ? rng() % 4 : rng() & 0xffffffffull);
  }

  bench.reset(5);
  uint64_t first_cycle = bench.now();
  for (int i = 0; i < 4; ++i) {
    bench.tick();
  }

  // Spaced accesses, then back to back, against one register model with the PMP registers
  CsrModel model;
  PmpModel pmp;
  model.pmp = &pmp;
  model.resetAt(first_cycle);
  for (int pass = 0; pass < 2 && !bench.failed(); ++pass) {
    size_t first = bench.csrLog().size();
    for (const CsrReq& req : steps) {
      bench.queueCsr(req);
      int gap = pass == 0 ? 4 : 0;
      for (int i = 0; i < gap; ++i) {
        bench.tick();
      }
    }
    for (int i = 0; i < static_cast<int>(steps.size()) + 8; ++i) {
      bench.tick();
    }
    const std::vector<CsrRecord>& log = bench.csrLog();
    for (size_t i = 0; i < steps.size() && !bench.failed(); ++i) {
      const CsrReq& req = steps[i];
      const CsrRecord& record = log[first + i];
      CsrResp expected = model.access(req, record.cycle);
      std::string what = std::string(req.write ? "write " : "read ") + hex(req.addr) +
                         (req.write ? " data " + hex(req.wdata) : "") + (pass == 0 ? " (spaced)" : " (back to back)") +
                         " access " + std::to_string(i);
      if (!record.answered) {
        bench.fail(what + ": no response");
      } else if (record.resp.error != expected.error) {
        bench.fail(what + ": error " + std::to_string(record.resp.error) + ", expected " +
                   std::to_string(expected.error));
      } else if (!expected.error && record.resp.rdata != expected.rdata) {
        bench.fail(what + ": rdata " + hex(record.resp.rdata) + ", expected " + hex(expected.rdata));
      }
    }
    std::printf("[csr] pass %d: %zu accesses checked\n", pass, steps.size());
  }
  return !bench.failed();
}

bool testForwarding(Bench& bench, const TestOptions& options) {
  // Directed patterns with the data issued late
  CoreConfig core;
  core.data_late_prob = 0.5;
  core.data_late_delay = 25;
  bench.core().setConfig(core);
  std::vector<ProgramOp> program;
  int64_t seq = 0;
  uint64_t a = kDataBase + 0x1000;
  for (int round = 0; round < 8; ++round) {
    uint64_t base = a + static_cast<uint64_t>(round) * 64;
    program.push_back(makeOp(seq++, true, base, 8, 0x0102030405060708ull + round));  // full cover
    program.push_back(makeOp(seq++, false, base, 8));
    program.push_back(makeOp(seq++, false, base + 4, 4, 0, true));  // inner part
    program.push_back(makeOp(seq++, true, base + 8, 2, 0xbeef));     // partial cover
    program.push_back(makeOp(seq++, false, base + 8, 8));
    program.push_back(makeOp(seq++, true, base + 16, 1, 0x80));  // byte stores, then a wide load
    program.push_back(makeOp(seq++, true, base + 17, 1, 0x81));
    program.push_back(makeOp(seq++, true, base + 18, 2, 0x8382));
    program.push_back(makeOp(seq++, true, base + 20, 4, 0x87868584));
    program.push_back(makeOp(seq++, false, base + 16, 8));
    program.push_back(makeOp(seq++, true, base + 24, 8, 0x1111111111111111ull));  // youngest wins
    program.push_back(makeOp(seq++, true, base + 24, 8, 0x2222222222222222ull));
    program.push_back(makeOp(seq++, true, base + 26, 2, 0x3333));
    program.push_back(makeOp(seq++, false, base + 24, 8));
    program.push_back(makeOp(seq++, false, base + 26, 2));
    program.push_back(makeOp(seq++, false, base + 27, 1));
  }
  bench.reset(5);
  std::printf("[forwarding] %zu directed ops with late store data\n", program.size());
  if (!bench.runProgram(program, 200000)) {
    return false;
  }

  // Random forwarding over two doublewords
  GenConfig gen;
  gen.lines = {kDataBase + 0x2000};
  gen.dw_per_line = 2;
  gen.store_prob = 0.5;
  std::vector<ProgramOp> random = Generator(gen, options.seed).program(3000);
  std::printf("[forwarding] 3000 random ops over two doublewords\n");
  if (!bench.runProgram(random, 400000)) {
    return false;
  }
  report(bench, "forwarding");
  return finish(bench, false) &&
         reached(bench, bench.core().stats().forwarded_loads > 100, "100 loads served by in-flight stores");
}

bool testBankConflict(Bench& bench, const TestOptions& options) {
  CoreConfig core = steadyCore();
  bench.core().setConfig(core);
  bench.l2().setConfig(quickL2());
  bench.reset(5);
  std::vector<uint64_t> lines = spreadLines(kDataBase + 0x4000, 8, 64);

  // Warm the lines
  std::vector<ProgramOp> warm = loadsOf(lines);
  if (!bench.runProgram(warm, 50000) || !bench.idleFor(32)) {
    return false;
  }

  // Pairs that issue together on one bank: same doubleword, other line, stores between
  std::mt19937_64 rng(options.seed);
  std::vector<ProgramOp> program;
  int64_t seq = 0;
  for (int i = 0; i < 600; ++i) {
    uint64_t dw = rng() % 8;
    uint64_t first = lines[rng() % lines.size()];
    uint64_t second = lines[rng() % lines.size()];
    if (i % 10 == 9) {
      program.push_back(makeOp(seq++, true, first + dw * 8, 8, rng()));
      program.push_back(makeOp(seq++, true, second + dw * 8, 4, rng()));
    } else {
      program.push_back(makeOp(seq++, false, first + dw * 8, 8));
      program.push_back(makeOp(seq++, false, second + dw * 8 + (rng() % 2) * 4, 4, 0, rng() % 2));
    }
  }
  std::printf("[bank_conflict] %zu ops in same-bank pairs\n", program.size());
  bool ok = bench.runProgram(program, 200000);
  report(bench, "bank_conflict");
  return ok && finish(bench, false);
}

bool testUpgrade(Bench& bench, const TestOptions&) {
  // Every GetS gets S, so each store upgrades; answered first without data, then with data
  CoreConfig core = steadyCore();
  bench.core().setConfig(core);
  bench.reset(5);
  for (int with_data = 0; with_data < 2 && !bench.failed(); ++with_data) {
    L2Config l2 = quickL2();
    l2.grant_shared_prob = 1.0;
    l2.grant_clean_prob = with_data ? 0.0 : 1.0;
    bench.l2().setConfig(l2);
    uint64_t base = kDataBase + 0x6000 + static_cast<uint64_t>(with_data) * 0x1000;
    std::vector<ProgramOp> program;
    int64_t seq = 0;
    for (int line = 0; line < 4; ++line) {
      uint64_t address = base + static_cast<uint64_t>(line) * 64;
      program.push_back(makeOp(seq++, false, address, 8));
      program.push_back(makeOp(seq++, true, address + 8, 8, 0x0123456789abcdefull + line));
      program.push_back(makeOp(seq++, false, address + 8, 8));
    }
    std::printf("[upgrade] S lines upgraded by stores, grants %s data\n", with_data ? "with" : "without");
    bench.runProgram(program, 50000);
    bench.idleFor(64);
  }
  report(bench, "upgrade");
  uint64_t upgrades = bench.l2().upgradeCount();
  uint64_t clean = bench.l2().cleanGrantCount();
  return !bench.failed() && finish(bench, true) && reached(bench, clean > 0, "an upgrade without data") &&
         reached(bench, upgrades > clean, "an upgrade with data");
}

bool testResetMidTraffic(Bench& bench, const TestOptions& options) {
  CoreConfig core;
  core.dispatch_first_ready = true;
  bench.core().setConfig(core);
  ResetCover cover;
  GenConfig gen = largeFootprint();
  gen.lines.resize(256);
  std::vector<uint64_t> small = spreadLines(kDataBase, 8, 64);
  gen.lines.insert(gen.lines.end(), small.begin(), small.end());

  // Add sixteen lines of one set, so that misses there evict dirty lines
  std::vector<uint64_t> conflict = spreadLines(kDataBase + 0x200000, 16, 4096);
  gen.lines.insert(gen.lines.end(), conflict.begin(), conflict.end());
  std::mt19937_64 rng(options.seed);
  bench.setResetNoise(true);
  int put_resets = 0;
  for (int round = 0; round < 4 && !bench.failed(); ++round) {
    Generator generator(gen, options.seed + static_cast<uint64_t>(round));
    std::vector<ProgramOp> program = generator.program(2000);
    if (round > 0) {
      cover.after(bench);
      cover.before(bench);
      put_resets += bench.l2().putPending(0) ? 1 : 0;
    }
    bench.reset(3 + static_cast<int>(rng() % 6));
    bench.setCsrTraffic(0.02);
    bench.noteTouched(program);
    bench.core().setProgram(&program);
    uint64_t stop = bench.now() + 300 + rng() % 1500;
    while (bench.now() < stop && !bench.core().done() && !bench.failed()) {
      bench.tick();
    }

    // Run on into a miss, every other time a GetM, before the next reset
    cover.aim(bench, round % 2 == 1, 3000);

    // Run on in even rounds until a PutM also waits for its PutAck
    uint64_t limit = bench.now() + 3000;
    while (round % 2 == 0 && bench.now() < limit && !bench.core().done() && !bench.failed() &&
           !(bench.l2().putPending(0) && bench.core().inFlight() > 0 && bench.l2().openGets(0, false) > 0)) {
      bench.tick();
    }
    if (round % 2 == 0 && !bench.l2().putPending(0)) {
      cover.aim(bench, false, 3000);
    }
    std::printf("[reset_mid_traffic] round %d: reset at cycle %lu after %lu ops dispatched, PutM %s\n", round,
                static_cast<unsigned long>(bench.now()), static_cast<unsigned long>(bench.core().stats().dispatched),
                bench.l2().putPending(0) ? "waiting for its PutAck" : "not in flight");
  }
  if (bench.failed()) {
    return false;
  }

  // Fresh traffic after the last reset
  Generator generator(gen, options.seed + 100);
  std::vector<ProgramOp> program = generator.program(2000);
  cover.after(bench);
  cover.before(bench);
  put_resets += bench.l2().putPending(0) ? 1 : 0;
  bench.reset(4);
  std::printf("[reset_mid_traffic] full run after reset\n");
  bool ok = bench.runProgram(program, 1000000);
  report(bench, "reset_mid_traffic");
  cover.after(bench);
  std::printf("[reset_mid_traffic] %d of 4 resets with a PutM waiting for its PutAck\n", put_resets);
  return ok && finish(bench, true) && cover.check(bench, "reset_mid_traffic", true, true) &&
         reached(bench, put_resets > 0, "a reset with a PutM waiting for its PutAck");
}

bool testOpsPerCycle(Bench& bench, const TestOptions&) {
  bench.core().setConfig(steadyCore());
  bench.l2().setConfig(quickL2());
  bench.reset(5);
  std::vector<uint64_t> lines = spreadLines(kDataBase + 0xA000, 4, 64);
  std::vector<ProgramOp> warm = loadsOf(lines);
  if (!bench.runProgram(warm, 20000) || !bench.idleFor(32)) {
    return false;
  }

  // Consecutive loads walk the banks, so each pair is bank-disjoint
  constexpr int kLoads = 10000;
  std::vector<ProgramOp> program;
  for (int i = 0; i < kLoads; ++i) {
    uint64_t line = lines[(i / 8) % lines.size()];
    program.push_back(makeOp(i, false, line + static_cast<uint64_t>(i % 8) * 8, 8));
  }
  bench.core().clearStats();
  size_t first_latency = bench.core().latencies().size();
  if (!bench.runProgram(program, 200000)) {
    return false;
  }

  // Every one of these loads is a conflict-free hit
  const std::vector<uint64_t>& latencies = bench.core().latencies();
  size_t off_target = 0;
  for (size_t i = first_latency; i < latencies.size(); ++i) {
    off_target += latencies[i] != 4 ? 1 : 0;
  }
  std::printf("[ops_per_cycle] %zu of %d hits took other than 4 cycles\n", off_target, kLoads);
  if (off_target != 0) {
    bench.fail(std::to_string(off_target) + " bank-disjoint hits wrote back other than 4 cycles after issue");
  }
  const auto& stats = bench.core().stats();
  uint64_t cycles = stats.last_retire_cycle - stats.first_dispatch_cycle + 1;
  double rate = static_cast<double>(kLoads) / static_cast<double>(cycles);
  std::printf("[ops_per_cycle] %d loads from cycle %lu to %lu\n", kLoads,
              static_cast<unsigned long>(stats.first_dispatch_cycle),
              static_cast<unsigned long>(stats.last_retire_cycle));
  const IssueRules& rules = bench.issueRules();
  std::printf("[ops_per_cycle] addresses on slots 0, 1 and 2: %lu, %lu, %lu\n",
              static_cast<unsigned long>(rules.addrIssues(0)), static_cast<unsigned long>(rules.addrIssues(1)),
              static_cast<unsigned long>(rules.addrIssues(2)));
  std::printf("MEASURE ops_per_cycle %.3f target 1.9\n", rate);
  if (rate < 1.9) {
    bench.fail("memory ops per cycle " + std::to_string(rate) + ", target 1.9");
  }
  return !bench.failed();
}

// Random tests

bool testRandSmall(Bench& bench, const TestOptions& options) {
  return randomRun(bench, "rand_small", smallFootprint(), CoreConfig(), L2Config(), 4000, options.seed, true) &&
         reached(bench, bench.core().stats().forwarded_loads > 0, "a load served by an in-flight store");
}

bool testRandLarge(Bench& bench, const TestOptions& options) {
  return randomRun(bench, "rand_large", largeFootprint(), CoreConfig(), L2Config(), 4000, options.seed, true) &&
         reached(bench, bench.l2().putCount() > 0, "an eviction of a dirty line");
}

bool testRandConflict(Bench& bench, const TestOptions& options) {
  GenConfig gen = conflictFootprint();
  gen.store_prob = 0.6;
  return randomRun(bench, "rand_conflict", gen, CoreConfig(), L2Config(), 4000, options.seed, true) &&
         reached(bench, bench.l2().putCount() > 0, "an eviction of a dirty line") &&
         reached(bench, bench.l2().upgradeCount() > 0, "an upgrade from S");
}

bool testBackpressure(Bench& bench, const TestOptions& options) {
  bench.setWatchdog(20000);
  GenConfig gen = largeFootprint();
  gen.lines.resize(512);
  std::vector<uint64_t> conflict = spreadLines(kDataBase + 0x200000, 16, 4096);
  gen.lines.insert(gen.lines.end(), conflict.begin(), conflict.end());
  return randomRun(bench, "backpressure", gen, CoreConfig(), heavyBackpressure(), 2500, options.seed, true) &&
         reached(bench, bench.l2().putCount() > 0, "an eviction of a dirty line");
}

// Loads sent to slot 2 more often than the random core would, under a slow L2
bool testRandLoadSlot(Bench& bench, const TestOptions& options) {
  bench.setWatchdog(20000);
  CoreConfig core;
  core.load_slot_prob = 0.7;
  core.flush_prob = 0.005;
  core.wrong_path_prob = 0.02;
  GenConfig gen = largeFootprint();
  gen.lines.resize(256);
  std::vector<uint64_t> hot = spreadLines(kDataBase, 4, 64);
  gen.lines.insert(gen.lines.end(), hot.begin(), hot.end());
  gen.store_prob = 0.3;
  gen.dep_prob = 0.3;
  if (!randomRun(bench, "rand_load_slot", gen, core, heavyBackpressure(), 3000, options.seed, true)) {
    return false;
  }
  const IssueRules& rules = bench.issueRules();
  std::printf("[rand_load_slot] addresses on slots 0, 1 and 2: %lu, %lu, %lu; %lu cycles with three\n",
              static_cast<unsigned long>(rules.addrIssues(0)), static_cast<unsigned long>(rules.addrIssues(1)),
              static_cast<unsigned long>(rules.addrIssues(2)), static_cast<unsigned long>(rules.cyclesWithAddrs(3)));
  return reached(bench, rules.addrIssues(kLoadSlot) >= 500, "500 loads on address slot 2") &&
         reached(bench, rules.cyclesWithAddrs(3) >= 50, "50 cycles with three address issues");
}

// The load pipe turned on and off at random while loads go to every slot
bool testRandLsuctlToggle(Bench& bench, const TestOptions& options) {
  CoreConfig core;
  core.load_slot_prob = 0.5;
  core.flush_prob = 0.005;
  GenConfig gen = smallFootprint();
  std::vector<uint64_t> more = spreadLines(kDataBase + 0x100000, 64, 4096 + 64);
  gen.lines.insert(gen.lines.end(), more.begin(), more.end());
  gen.store_prob = 0.35;
  bench.setLsuctlToggle(0.02);
  bool ok = randomRun(bench, "rand_lsuctl_toggle", gen, core, L2Config(), 4000, options.seed, true);
  bench.setLsuctlToggle(0.0);
  std::printf("[rand_lsuctl_toggle] %lu writes of rdl_lsuctl; slot 2 addresses with the pipe on %lu, off %lu\n",
              static_cast<unsigned long>(bench.lsuctlToggles()), static_cast<unsigned long>(bench.slotTwoWhileOn()),
              static_cast<unsigned long>(bench.slotTwoWhileOff()));
  return ok && reached(bench, bench.lsuctlToggles() >= 20, "20 writes of rdl_lsuctl") &&
         reached(bench, bench.slotTwoWhileOff() >= 200, "200 slot 2 addresses with the load pipe off") &&
         reached(bench, bench.slotTwoWhileOn() >= 200, "200 slot 2 addresses with the load pipe on");
}

bool testQueueFull(Bench& bench, const TestOptions& options) {
  // Slow retire fills both queues, and late data holds stores in the SQ
  CoreConfig core;
  core.retire_stall_prob = 0.8;
  core.data_late_prob = 0.3;
  core.data_late_delay = 40;
  GenConfig gen = smallFootprint();
  std::vector<uint64_t> more = spreadLines(kDataBase + 0x100000, 256, 4096 + 64);
  gen.lines.insert(gen.lines.end(), more.begin(), more.end());
  gen.store_prob = 0.5;
  return randomRun(bench, "queue_full", gen, core, L2Config(), 3000, options.seed, true) &&
         reached(bench, bench.core().stats().ready_low_cycles > 100, "100 cycles with dispatch ready low");
}

bool testFlush(Bench& bench, const TestOptions& options) {
  CoreConfig core;
  core.flush_prob = 0.02;
  core.wrong_path_prob = 0.04;
  GenConfig gen = smallFootprint();
  std::vector<uint64_t> more = spreadLines(kDataBase + 0x100000, 12, 4096 + 64);
  gen.lines.insert(gen.lines.end(), more.begin(), more.end());
  return randomRun(bench, "flush", gen, core, L2Config(), 4000, options.seed, true) &&
         reached(bench, bench.core().stats().wrong_path_ops > 0, "a wrong-path op") &&
         reached(bench, bench.core().stats().flush_with_dispatch > 0, "a dispatch in a flush cycle");
}

bool testFlushStorm(Bench& bench, const TestOptions& options) {
  // Flushes in most cycles, many of them back to back
  CoreConfig core;
  core.flush_prob = 0.25;
  core.wrong_path_prob = 0.1;
  core.dispatch_stall_prob = 0.0;
  GenConfig gen = smallFootprint();
  std::vector<uint64_t> more = spreadLines(kDataBase + 0x100000, 32, 4096 + 64);
  gen.lines.insert(gen.lines.end(), more.begin(), more.end());
  return randomRun(bench, "flush_storm", gen, core, L2Config(), 1500, options.seed, true) &&
         reached(bench, bench.core().stats().flushes > 500, "500 flushes");
}

bool testExceptions(Bench& bench, const TestOptions& options) {
  CoreConfig core;
  core.allow_faults = true;
  GenConfig gen = smallFootprint();
  gen.misaligned_prob = 0.08;
  gen.access_fault_prob = 0.08;
  bool ok = randomRun(bench, "exceptions", gen, core, L2Config(), 3000, options.seed, false);
  if (ok && bench.core().stats().traps == 0) {
    bench.fail("no exception was raised");
  }
  return ok && !bench.failed();
}

bool testAddressEdges(Bench& bench, const TestOptions& options) {
  // Extreme physical addresses, offsets at both ends, and a base + offset that wraps past 2^64
  CoreConfig core;
  core.allow_faults = true;
  bench.core().setConfig(core);
  bench.reset(5);
  struct Edge {
    uint64_t base;
    int32_t offset;
  };
  const uint64_t top = 1ull << 40;
  const std::vector<Edge> edges = {
      {0x0, 0},           {0x800, -2048},         {top - 8, 0},           {top - 2048, 2040},
      {top, 0},           {top - 8, 8},           {top + 2047, -2048},    {0xfffffffffffffff0ull, 32},
      {0xfffffffffffff800ull, 2047}, {0x7ff, 2047}, {0x80001000ull, -2048}, {0x80000800ull, 2047},
      {0xffffffffffffffc0ull, 0x48}, {top - 64, 63},
  };
  std::mt19937_64 rng(options.seed);
  std::vector<ProgramOp> program;
  int64_t seq = 0;
  for (int round = 0; round < 6; ++round) {
    for (const Edge& edge : edges) {
      for (int size : {1, 2, 4, 8}) {
        ProgramOp op;
        op.seq = seq++;
        op.pc = 0x80003000ull + static_cast<uint64_t>(op.seq) * 4;
        op.is_store = rng() % 2;
        op.size = size;
        op.is_unsigned = !op.is_store && rng() % 2;
        op.base = edge.base;
        op.offset = edge.offset;
        op.value = rng();
        program.push_back(op);
      }
    }
  }
  std::printf("[address_edges] %zu ops at the ends of the address space\n", program.size());
  bool ok = bench.runProgram(program, 400000);
  report(bench, "address_edges");
  return ok && finish(bench, false) && reached(bench, bench.core().stats().traps > 0, "a trap");
}

bool testRandomInit(Bench& bench, const TestOptions& options) {
  bench.setResetNoise(true);
  GenConfig gen = smallFootprint();
  std::vector<uint64_t> more = spreadLines(kDataBase + 0x100000, 128, 4096 + 64);
  gen.lines.insert(gen.lines.end(), more.begin(), more.end());
  CoreConfig core;
  core.dispatch_first_ready = true;
  bool ok = randomRun(bench, "random_init", gen, core, L2Config(), 2500, options.seed, true);

  // Cover: a random initial state was asked for, and the first dispatch met the first ready cycle
  ResetCover cover;
  cover.after(bench);
  int random_state = bench.context().randReset();
  std::printf("[random_init] initial state mode %d (2 is random)\n", random_state);
  return ok && reached(bench, random_state == 2, "a random initial state (+verilator+rand+reset+2)") &&
         cover.check(bench, "random_init", false, true);
}

bool testModeRandom(Bench& bench, const TestOptions& options, uint64_t mode, const char* name) {
  bench.reset(5);
  CsrReq req;
  req.write = true;
  req.addr = 0x7C0;
  req.wdata = mode;
  bench.queueCsr(req);
  for (int i = 0; i < 6; ++i) {
    bench.tick();
  }
  // Loads may write back stale values in the predicted modes; retired values are always checked
  CoreConfig core;
  core.speculative_loads = mode != 0;
  bench.core().setConfig(core);
  GenConfig gen = smallFootprint();
  gen.store_prob = 0.5;
  Generator generator(gen, options.seed);
  std::vector<ProgramOp> program = generator.program(3000);
  std::printf("[%s] predictor mode %lu, 3000 ops\n", name, static_cast<unsigned long>(mode));
  bench.core().clearStalls();
  bool ok = bench.runProgram(program, 1000000);
  report(bench, name);
  const StallCounters& stalls = bench.core().stalls();
  std::printf("[%s] %lu replays, %lu stale writebacks replayed; %lu loads wrote back before an older store "
              "address, %lu replays of a stale writeback\n",
              name, static_cast<unsigned long>(bench.core().stats().replays),
              static_cast<unsigned long>(bench.core().stats().stale_writebacks),
              static_cast<unsigned long>(stalls.early_loads), static_cast<unsigned long>(stalls.replays_stale));
  return ok && finish(bench, false) &&
         reached(bench, stalls.early_loads > 0, "a load written back before an older store address was known") &&
         reached(bench, stalls.replays_stale > 0, "a replay of a load that wrote back a stale value");
}

bool testModeBasic(Bench& bench, const TestOptions& options) { return testModeRandom(bench, options, 1, "mode_basic"); }

bool testModeAggressive(Bench& bench, const TestOptions& options) {
  return testModeRandom(bench, options, 2, "mode_aggressive");
}

// Two scripted cores against the L2 model alone: snoops, upgrade, snoop data and a protocol error
bool testL2Model(Bench& bench, const TestOptions& options) {
  Memory memory(Memory::Fill::kHash);
  L2Model l2(2, memory, options.seed);
  L2Config config = quickL2();
  config.grant_shared_prob = 0.0;
  config.grant_clean_prob = 1.0;
  l2.setConfig(config);
  const uint64_t line = 0x2000040;
  uint64_t cycle = 0;

  struct ScriptCore {
    std::deque<L2Sample> out;
    std::vector<ClusterResp> grants;
    std::vector<uint8_t> snoops;
    uint8_t snoop_reply = SRESP_SNOOP_ACK;
  };
  ScriptCore cores[2];

  auto get = [&](int core, uint8_t op, uint8_t txn, bool shared) {
    L2Sample sample;
    sample.req_valid = true;
    sample.req.op = op;
    sample.req.txn_id = txn;
    sample.req.line_addr = line;
    sample.req.holds_shared = shared;
    cores[core].out.push_back(sample);
  };

  // Cycles until both cores are quiet; grants are acknowledged and snoops answered at once
  auto settle = [&]() {
    for (int quiet = 0, guard = 0; quiet < 20 && guard < 2000; ++guard, ++cycle) {
      bool busy = false;
      for (int core = 0; core < 2; ++core) {
        ScriptCore& script = cores[core];
        L2Drive drive = l2.drive(core, cycle);
        L2Sample sample;
        sample.resp_ready = true;
        sample.snoop_ready = true;
        if (!script.out.empty()) {
          const L2Sample& next = script.out.front();
          sample.req_valid = next.req_valid;
          sample.req = next.req;
          sample.sresp_valid = next.sresp_valid;
          sample.sresp = next.sresp;
        }
        l2.edge(core, sample, cycle);
        if ((sample.req_valid && drive.req_ready) || (sample.sresp_valid && drive.sresp_ready)) {
          script.out.pop_front();
        }
        if (drive.resp_valid) {
          script.grants.push_back(drive.resp);
          bool last = drive.resp.op == RESP_GRANT_M_CLEAN || (drive.resp.op <= RESP_GRANT_M && drive.resp.beat == 1);
          if (last) {
            L2Sample done;
            done.sresp_valid = true;
            done.sresp.op = SRESP_GRANT_ACK;
            done.sresp.txn_id = drive.resp.txn_id;
            done.sresp.line_addr = line;
            script.out.push_back(done);
          }
        }
        if (drive.snoop_valid) {
          script.snoops.push_back(drive.snoop.op);
          int beats = script.snoop_reply == SRESP_SNOOP_ACK_DATA ? 2 : 1;
          for (int beat = beats - 1; beat >= 0; --beat) {
            L2Sample reply;
            reply.sresp_valid = true;
            reply.sresp.op = script.snoop_reply;
            reply.sresp.line_addr = drive.snoop.line_addr;
            reply.sresp.beat = static_cast<uint8_t>(beat);
            reply.sresp.data.fill(0x77);
            script.out.push_front(reply);
          }
        }
        busy = busy || !script.out.empty() || drive.resp_valid || drive.snoop_valid;
      }
      l2.endCycle(cycle);
      quiet = busy || !l2.idle() ? 0 : quiet + 1;
    }
  };

  std::vector<std::string> problems;
  auto expect = [&problems](bool condition, const char* what) {
    std::printf("[l2_model] %s: %s\n", what, condition ? "ok" : "wrong");
    if (!condition) {
      problems.push_back(what);
    }
  };

  get(0, REQ_GET_S, 0, false);
  settle();
  expect(cores[0].grants.size() == 2 && cores[0].grants[0].op == RESP_GRANT_E &&
             cores[0].grants[0].data[0] == memory.read(line * kLineBytes),
         "lone GetS gets GrantE with memory data");

  get(1, REQ_GET_S, 0, false);
  settle();
  expect(cores[0].snoops.size() == 1 && cores[0].snoops[0] == SNOOP_SHARED && cores[1].grants.size() == 2 &&
             cores[1].grants[0].op == RESP_GRANT_S,
         "second GetS snoops the owner and gets GrantS");

  get(0, REQ_GET_M, 1, true);
  settle();
  expect(cores[1].snoops.size() == 1 && cores[1].snoops[0] == SNOOP_INV && cores[0].grants.size() == 3 &&
             cores[0].grants[2].op == RESP_GRANT_M_CLEAN,
         "upgrade invalidates the other sharer and gets GrantM_CLEAN");

  cores[0].snoop_reply = SRESP_SNOOP_ACK_DATA;
  get(1, REQ_GET_S, 2, false);
  settle();
  expect(cores[0].snoops.size() == 2 && cores[1].grants.size() == 4 && cores[1].grants[2].data[0] == 0x77,
         "GetS after the upgrade takes the owner's dirty data");
  for (const std::string& text : l2.errors()) {
    std::printf("[l2_model] %s\n", text.c_str());
  }
  std::printf("[l2_model] core 0 snoops %zu, core 1 grants %zu\n", cores[0].snoops.size(), cores[1].grants.size());
  expect(l2.errors().empty(), "no protocol error so far");

  get(0, REQ_GET_S, 9, false);
  settle();
  expect(!l2.errors().empty(), "a Get with txn_id 9 is reported");

  if (!problems.empty()) {
    bench.fail("L2 model self-test: " + problems.front());
  }
  return !bench.failed();
}

// Port activity of one cycle. Outputs are read before the edge, because they come from registers,
// and inputs after it, because the bench leaves the values it applied for the edge.
struct PortActivity {
  bool req = false;
  ClusterReq req_msg;
  bool resp = false;
  uint8_t resp_op = 0;
  uint8_t resp_txn = 0;
  uint8_t resp_beat = 0;
  int load_retires = 0;
  int store_retires = 0;
  bool flush = false;
  bool dispatch[2] = {false, false};
  DispatchOp dispatch_op[2];
  bool addr[kAddrSlots] = {};
  AddrIssue addr_op[kAddrSlots];
  bool wb[kWbSlots] = {};
  Writeback wb_op[kWbSlots];
};

PortActivity watchedTick(Bench& bench) {
  Vrdl_top& top = bench.top();
  bool req_valid = top.lsu_l2_req_valid_o;
  ClusterReq req = unpackClusterReq(fromPort(top.lsu_l2_req_o, ClusterReq::kWidth));
  bool resp_ready = top.lsu_l2_resp_ready_o;
  bool dispatch_ready = top.lsu_core_dispatch_ready_o;
  Bits wb = fromPort(top.lsu_core_wb_o, kWbSlots * Writeback::kWidth);
  PortActivity activity;
  for (int slot = 0; slot < kWbSlots; ++slot) {
    activity.wb[slot] = (top.lsu_core_wb_valid_o >> slot) & 1;
    activity.wb_op[slot] = unpackWriteback(wb.slice(slot * Writeback::kWidth, Writeback::kWidth));
  }
  bench.tick();

  activity.req = req_valid && top.l2_lsu_req_ready_i;
  activity.req_msg = req;
  activity.resp = top.l2_lsu_resp_valid_i && resp_ready;
  Bits resp = fromPort(top.l2_lsu_resp_i, ClusterResp::kWidth);
  Unpacker fields(resp);
  activity.resp_op = static_cast<uint8_t>(fields.field(3));
  activity.resp_txn = static_cast<uint8_t>(fields.field(kTxnIdWidth));
  activity.resp_beat = static_cast<uint8_t>(fields.field(1));
  Bits retire = fromPort(top.core_lsu_retire_i, 2 * RetireOp::kWidth);
  for (int slot = 0; slot < 2; ++slot) {
    if ((top.core_lsu_retire_valid_i >> slot) & 1) {
      Bits slot_bits = retire.slice(slot * RetireOp::kWidth, RetireOp::kWidth);
      Unpacker op(slot_bits);
      bool lq_valid = op.field(1) != 0;
      op.field(6);
      bool sq_valid = op.field(1) != 0;
      activity.load_retires += lq_valid ? 1 : 0;
      activity.store_retires += sq_valid ? 1 : 0;
    }
  }
  activity.flush = top.core_lsu_flush_valid_i;
  Bits dispatch = fromPort(top.core_lsu_dispatch_op_i, 2 * DispatchOp::kWidth);
  Bits addr = fromPort(top.core_lsu_addr_i, kAddrSlots * AddrIssue::kWidth);
  for (int slot = 0; slot < kDispatchSlots; ++slot) {
    activity.dispatch[slot] = dispatch_ready && ((top.core_lsu_dispatch_valid_i >> slot) & 1);
    activity.dispatch_op[slot] = unpackDispatchOp(dispatch.slice(slot * DispatchOp::kWidth, DispatchOp::kWidth));
  }
  for (int slot = 0; slot < kAddrSlots; ++slot) {
    activity.addr[slot] = (top.core_lsu_addr_valid_i >> slot) & 1;
    Bits slot_bits = addr.slice(slot * AddrIssue::kWidth, AddrIssue::kWidth);
    Unpacker fields(slot_bits);
    activity.addr_op[slot].target = static_cast<uint8_t>(fields.field(1));
    activity.addr_op[slot].index = static_cast<uint8_t>(fields.field(kQueuePtrWidth));
    activity.addr_op[slot].base = fields.field(kXlen);
    activity.addr_op[slot].offset = static_cast<uint16_t>(fields.field(kOffsetWidth));
  }
  return activity;
}

bool isGet(const PortActivity& activity) {
  return activity.req && (activity.req_msg.op == REQ_GET_S || activity.req_msg.op == REQ_GET_M);
}

// Last transfer of a grant, which is beat 1 of a data grant or a clean GrantM
bool grantDone(const PortActivity& activity) {
  return activity.resp && activity.resp_op != RESP_PUT_ACK &&
         (activity.resp_op == RESP_GRANT_M_CLEAN || activity.resp_beat == 1);
}

// As Bench::runProgram, with every cycle's port activity handed to the caller
template <typename Watch>
bool runWatched(Bench& bench, const std::vector<ProgramOp>& program, uint64_t max_cycles, Watch&& watch) {
  bench.noteTouched(program);
  bench.core().setProgram(&program);
  uint64_t start = bench.now();
  while (!bench.core().done() && !bench.failed()) {
    watch(watchedTick(bench));
    if (bench.now() - start > max_cycles) {
      bench.fail("cycle limit of " + std::to_string(max_cycles) + " reached");
    }
  }
  return !bench.failed();
}

// Stay idle as Bench::idleFor does, handing every cycle's port activity to the caller
template <typename Watch>
bool idleWatched(Bench& bench, uint64_t cycles, Watch&& watch) {
  static const std::vector<ProgramOp> empty;
  bench.core().setProgram(&empty);
  uint64_t quiet = 0;
  uint64_t limit = bench.now() + cycles + 20000;
  while (!bench.failed() && (quiet < cycles || !bench.l2().idle())) {
    uint64_t before = bench.l2().transfers();
    watch(watchedTick(bench));
    quiet = bench.l2().transfers() == before ? quiet + 1 : 0;
    if (bench.now() > limit) {
      bench.fail("cluster traffic did not settle while idle");
    }
  }
  return !bench.failed();
}

// Store to lines evicted silently from S, whose GetM must not claim S, and to lines still in S, whose GetM must
bool testGetmAfterSilentEvict(Bench& bench, const TestOptions&) {
  bench.core().setConfig(steadyCore());
  L2Config l2 = quickL2();
  l2.grant_shared_prob = 1.0;
  l2.grant_clean_prob = 1.0;  // a wrong holds_shared would be answered without data
  bench.l2().setConfig(l2);
  bench.reset(5);
  const uint64_t base = kDataBase + 0x400000;
  const int kOthers = 16;
  const int kSets[4] = {3, 17, 40, 63};
  int proven = 0;
  int silent_getm = 0;
  int shared_getm = 0;
  auto ignore = [](const PortActivity&) {};

  for (int round = 0; round < 4 && !bench.failed(); ++round) {
    const uint64_t line = base + static_cast<uint64_t>(kSets[round]) * 64;
    const uint64_t line_addr = line / 64;
    const int set = kSets[round];
    std::vector<uint64_t> others;
    for (int i = 1; i <= kOthers; ++i) {
      others.push_back(line + static_cast<uint64_t>(i) * 4096);
    }

    // Bring the line in S, then load sixteen other lines of its set
    std::vector<ProgramOp> first = loadsOf({line});
    std::vector<ProgramOp> evict = loadsOf(others);
    if (!runWatched(bench, first, 50000, ignore) || !idleWatched(bench, 32, ignore) ||
        !runWatched(bench, evict, 100000, ignore) || !idleWatched(bench, 32, ignore)) {
      return false;
    }

    // Eight lines of the set that all hit in one pass fill its eight ways, so the line is gone
    std::vector<uint64_t> last(others.end() - 8, others.end());
    bool clean_pass = false;
    int passes = 0;
    for (; passes < 6 && !clean_pass && !bench.failed(); ++passes) {
      int gets = 0;
      auto count_gets = [&gets, set](const PortActivity& activity) {
        if (isGet(activity) && static_cast<int>(activity.req_msg.line_addr % 64) == set) {
          ++gets;
        }
      };
      std::vector<ProgramOp> check = loadsOf(last);
      if (!runWatched(bench, check, 50000, count_gets) || !idleWatched(bench, 32, count_gets)) {
        return false;
      }
      clean_pass = gets == 0;
    }
    if (!clean_pass) {
      bench.fail("never reached: eight other lines of set " + std::to_string(set) + " resident together");
      return false;
    }
    std::printf("[getm_after_silent_evict] set %d: eight other lines hit without a Get in pass %d\n", set, passes);
    ++proven;

    // Store to the evicted line
    int getm_count = 0;
    bool holds_shared = false;
    int txn = -1;
    int grant_op = -1;
    auto watch_line = [&](const PortActivity& activity) {
      if (isGet(activity) && activity.req_msg.line_addr == line_addr) {
        ++getm_count;
        if (activity.req_msg.op != REQ_GET_M) {
          bench.fail("store to line " + hex(line_addr) + " sent GetS");
        }
        holds_shared = activity.req_msg.holds_shared;
        txn = activity.req_msg.txn_id;
        grant_op = -1;
      }
      if (activity.resp && txn >= 0 && activity.resp_txn == txn && grant_op < 0 && activity.resp_op != RESP_PUT_ACK) {
        grant_op = activity.resp_op;
      }
    };
    std::vector<ProgramOp> store = {makeOp(0, true, line + 8, 8, 0x5eed000000000000ull + round),
                                    makeOp(1, false, line + 8, 8)};
    if (!runWatched(bench, store, 50000, watch_line) || !idleWatched(bench, 64, watch_line)) {
      return false;
    }
    std::printf("[getm_after_silent_evict] set %d: %d GetM for %s after silent eviction, holds_shared %d, "
                "grant op %d\n",
                set, getm_count, hex(line_addr).c_str(), holds_shared ? 1 : 0, grant_op);
    if (getm_count != 1) {
      bench.fail(std::to_string(getm_count) + " GetM for line " + hex(line_addr) +
                 " after its silent eviction, expected 1");
    } else if (holds_shared) {
      bench.fail("GetM for line " + hex(line_addr) + " after its silent eviction carries holds_shared = 1");
    } else if (grant_op != RESP_GRANT_M) {
      bench.fail("GetM for line " + hex(line_addr) + " answered with op " + std::to_string(grant_op) +
                 ", expected GrantM with data");
    } else {
      ++silent_getm;
    }

    // Store to a line of another set that is still in S
    const uint64_t kept = base + 0x20000 + static_cast<uint64_t>((set + 2) % 64) * 64;
    const uint64_t kept_addr = kept / 64;
    std::vector<ProgramOp> load_kept = loadsOf({kept});
    if (!runWatched(bench, load_kept, 50000, ignore) || !idleWatched(bench, 32, ignore)) {
      return false;
    }
    int kept_gets = 0;
    bool kept_shared = false;
    auto watch_kept = [&](const PortActivity& activity) {
      if (isGet(activity) && activity.req_msg.line_addr == kept_addr) {
        ++kept_gets;
        kept_shared = activity.req_msg.op == REQ_GET_M && activity.req_msg.holds_shared;
      }
    };
    std::vector<ProgramOp> store_kept = {makeOp(0, true, kept + 16, 4, 0xa11ce000u + round),
                                         makeOp(1, false, kept + 16, 8)};
    if (!runWatched(bench, store_kept, 50000, watch_kept) || !idleWatched(bench, 64, watch_kept)) {
      return false;
    }
    std::printf("[getm_after_silent_evict] set %d: %d GetM for %s held in S, holds_shared %d\n", (set + 2) % 64,
                kept_gets, hex(kept_addr).c_str(), kept_shared ? 1 : 0);
    if (kept_gets != 1 || !kept_shared) {
      bench.fail("store to line " + hex(kept_addr) + " held in S did not send one GetM with holds_shared = 1");
    } else {
      ++shared_getm;
    }
  }
  report(bench, "getm_after_silent_evict");
  return finish(bench, true) && reached(bench, proven == 4, "silent eviction shown in four sets") &&
         reached(bench, silent_getm == 4, "four GetM after a silent eviction") &&
         reached(bench, shared_getm == 4, "four GetM from S");
}

// Every way of every set dirty, then misses in all sets with grants overtaking slow PutAcks
bool testDirtyVictimsGrantsFirst(Bench& bench, const TestOptions& options) {
  bench.setWatchdog(20000);
  bench.core().setConfig(CoreConfig());
  L2Config quick = quickL2();
  quick.grant_shared_prob = 0.0;
  bench.l2().setConfig(quick);
  bench.reset(5);
  const uint64_t dirty_base = kDataBase + 0x800000;
  const uint64_t load_base = kDataBase + 0xA00000;
  const int kLines = 64 * 8;
  std::mt19937_64 rng(options.seed);

  // Dirty eight lines of every set without an eviction
  std::vector<ProgramOp> stores;
  for (int i = 0; i < kLines; ++i) {
    uint64_t address = dirty_base + static_cast<uint64_t>(i) * 64 + (rng() % 8) * 8;
    stores.push_back(makeOp(i, true, address, 8, rng()));
  }
  uint64_t fill_gets = 0;
  uint64_t fill_puts = 0;
  auto count_fill = [&](const PortActivity& activity) {
    fill_gets += isGet(activity) ? 1 : 0;
    fill_puts += activity.req && activity.req_msg.op == REQ_PUT_M ? 1 : 0;
  };
  std::printf("[dirty_victims_grants_first] %d stores make every way of every set dirty\n", kLines);
  if (!runWatched(bench, stores, 400000, count_fill) || !idleWatched(bench, 200, count_fill)) {
    return false;
  }
  std::printf("[dirty_victims_grants_first] %lu GetM and %lu PutM beats while filling\n",
              static_cast<unsigned long>(fill_gets), static_cast<unsigned long>(fill_puts));
  if (fill_gets != kLines || fill_puts != 0) {
    bench.fail("never reached: a cache with every way dirty (" + std::to_string(fill_gets) + " Gets, " +
               std::to_string(fill_puts) + " PutM beats)");
    return false;
  }

  // Miss on other lines, with grant and PutAck delays from a wide range
  L2Config slow;
  slow.grant_shared_prob = 0.0;
  slow.min_delay = 1;
  slow.max_delay = 300;
  bench.l2().setConfig(slow);
  std::vector<ProgramOp> loads;
  for (int i = 0; i < kLines; ++i) {
    uint64_t address = load_base + static_cast<uint64_t>(i) * 64 + (rng() % 8) * 8;
    loads.push_back(makeOp(i, false, address, 8));
    if (i % 8 == 7) {
      uint64_t old = dirty_base + (rng() % kLines) * 64 + (rng() % 8) * 8;
      loads.push_back(makeOp(i, false, old, 8));
    }
  }
  // Loads to lines never used before must all miss, so eight of them waiting hold every MSHR
  std::map<uint8_t, uint8_t> rob_of_lq;
  std::map<uint8_t, std::pair<uint64_t, uint64_t>> waiting;  // rob tag to line and issue cycle
  uint8_t lq_tail = bench.core().lqTail();
  size_t most_waiting = 0;
  std::set<int> gets_open;
  std::set<int> puts_open;
  size_t most_gets = 0;
  size_t most_puts = 0;
  uint64_t puts = 0;
  uint64_t grants_past_put = 0;
  uint64_t grants_past_two_puts = 0;
  auto watch = [&](const PortActivity& activity) {
    if (isGet(activity)) {
      gets_open.insert(activity.req_msg.txn_id);
    }
    if (activity.req && activity.req_msg.op == REQ_PUT_M && activity.req_msg.beat == 0) {
      puts_open.insert(activity.req_msg.txn_id);
      ++puts;
    }
    if (activity.resp && activity.resp_op == RESP_PUT_ACK) {
      puts_open.erase(activity.resp_txn);
    }
    if (grantDone(activity)) {
      gets_open.erase(activity.resp_txn);
      grants_past_put += puts_open.empty() ? 0 : 1;
      grants_past_two_puts += puts_open.size() >= 2 ? 1 : 0;
    }
    most_gets = std::max(most_gets, gets_open.size());
    most_puts = std::max(most_puts, puts_open.size());
    for (int slot = 0; slot < kDispatchSlots; ++slot) {
      if (activity.dispatch[slot]) {
        rob_of_lq[lq_tail] = activity.dispatch_op[slot].rob_tag;
        lq_tail = lqAdd(lq_tail, 1);
      }
    }
    for (int slot = 0; slot < kWbSlots; ++slot) {
      if (activity.wb[slot]) {
        waiting.erase(activity.wb_op[slot].rob_tag);
      }
    }
    for (int slot = 0; slot < kAddrSlots; ++slot) {
      const AddrIssue& issue = activity.addr_op[slot];
      if (activity.addr[slot] && issue.target == QUEUE_LQ && rob_of_lq.count(issue.index) != 0) {
        int64_t offset = static_cast<int16_t>(issue.offset << 4) >> 4;
        uint64_t va = issue.base + static_cast<uint64_t>(offset);
        waiting[rob_of_lq[issue.index]] = {va / 64, bench.now()};
      }
    }
    std::set<uint64_t> lines;
    for (const auto& entry : waiting) {
      if (entry.second.first >= load_base / 64 && entry.second.second + 8 <= bench.now()) {
        lines.insert(entry.second.first);
      }
    }
    most_waiting = std::max(most_waiting, lines.size());
  };
  std::printf("[dirty_victims_grants_first] %zu loads miss on dirty sets\n", loads.size());
  bool ok = runWatched(bench, loads, 1000000, watch) && idleWatched(bench, 200, watch);
  report(bench, "dirty_victims_grants_first");
  std::printf("[dirty_victims_grants_first] %lu PutM, at most %zu new lines missing at once, %zu Gets and %zu "
              "PutAcks outstanding, %lu grants ahead of a PutAck, %lu with both victim entries waiting\n",
              static_cast<unsigned long>(puts), most_waiting, most_gets, most_puts,
              static_cast<unsigned long>(grants_past_put), static_cast<unsigned long>(grants_past_two_puts));
  return ok && finish(bench, true) && reached(bench, puts >= kLines / 2, "dirty victims for half of the misses") &&
         reached(bench, most_waiting >= 8, "eight misses in flight") &&
         reached(bench, grants_past_two_puts > 0, "a grant while both victim entries wait for PutAcks");
}

// Store streams into one line while loads move the drain's pipe slot
bool testCoalesceDrain(Bench& bench, const TestOptions& options) {
  bench.core().setConfig(steadyCore());
  L2Config l2 = quickL2();
  l2.grant_shared_prob = 0.0;
  bench.l2().setConfig(l2);
  bench.reset(5);
  std::mt19937_64 rng(options.seed);
  const uint64_t base = kDataBase + 0xC00000;
  std::vector<uint64_t> stream_lines = spreadLines(base, 4, 64);
  std::vector<uint64_t> hit_lines = spreadLines(base + 0x400, 4, 64);
  std::vector<uint64_t> warm_lines = stream_lines;
  warm_lines.insert(warm_lines.end(), hit_lines.begin(), hit_lines.end());
  auto ignore = [](const PortActivity&) {};
  std::vector<ProgramOp> warm = loadsOf(warm_lines);
  if (!runWatched(bench, warm, 50000, ignore) || !idleWatched(bench, 32, ignore)) {
    return false;
  }

  const int kStreams = 80;
  const int kStores = 8;
  std::set<uint64_t> spans;
  int split = 0;
  int whole = 0;
  for (int stream = 0; stream < kStreams && !bench.failed(); ++stream) {
    const uint64_t line = stream_lines[static_cast<size_t>(stream) % stream_lines.size()];
    static const int kGaps[] = {0, 0, 0, 0, 1, 1, 2, 3, 5, 9};
    const int gap = kGaps[stream % 10];
    const int lead = (stream / 10) % 4;
    std::vector<ProgramOp> program;
    int64_t seq = 0;
    auto hit_load = [&]() {
      uint64_t address = hit_lines[rng() % hit_lines.size()] + (rng() % 8) * 8;
      program.push_back(makeOp(seq++, false, address, 8));
    };
    for (int i = 0; i < 2 * lead; ++i) {
      hit_load();
    }

    // Store overlapping bytes of mixed sizes over two doublewords, so order and count show in the bytes
    for (int i = 0; i < kStores; ++i) {
      static const int kSizes[] = {8, 1, 2, 4, 8, 2, 1, 4};
      int size = kSizes[(i + stream) % kStores];
      uint64_t offset = (rng() % (16 / size)) * static_cast<uint64_t>(size);
      program.push_back(makeOp(seq++, true, line + offset, size, rng()));
      for (int n = 0; n < gap; ++n) {
        hit_load();
      }
    }
    program.push_back(makeOp(seq++, false, line, 8));
    program.push_back(makeOp(seq++, false, line + 8, 8));

    uint64_t first_retire = 0;
    uint64_t last_retire = 0;
    auto watch = [&](const PortActivity& activity) {
      if (activity.store_retires > 0) {
        if (first_retire == 0) {
          first_retire = bench.now();
        }
        last_retire = bench.now();
      }
    };
    if (!runWatched(bench, program, 50000, watch) || !idleWatched(bench, 32, watch)) {
      return false;
    }

    // A pending drain wins a slot within eight cycles, so a longer stream is split by its drain
    uint64_t span = last_retire - first_retire;
    spans.insert(span);
    split += span >= 16 ? 1 : 0;
    whole += span < 8 ? 1 : 0;
    if (stream % 20 == 19) {
      std::printf("[coalesce_drain] %d streams, %zu retire spans from %lu to %lu cycles, %d of 16 or more, "
                  "%d below 8\n",
                  stream + 1, spans.size(), static_cast<unsigned long>(*spans.begin()),
                  static_cast<unsigned long>(*spans.rbegin()), split, whole);
    }
  }

  // Read every byte of the stream lines back
  std::vector<uint64_t> line_words;
  for (uint64_t line : stream_lines) {
    for (int dw = 0; dw < 8; ++dw) {
      line_words.push_back(line + static_cast<uint64_t>(dw) * 8);
    }
  }
  std::vector<ProgramOp> check = loadsOf(line_words);
  if (!runWatched(bench, check, 50000, ignore)) {
    return false;
  }
  report(bench, "coalesce_drain");
  return finish(bench, true) && reached(bench, spans.size() >= 8, "eight different store retire spans") &&
         reached(bench, split > 0, "a stream longer than the drain's slot guarantee") &&
         reached(bench, whole > 0, "a stream retired within eight cycles");
}

// Retires together with flushes of younger ops, from traps and branch-style flushes
bool testRetireWithFlush(Bench& bench, const TestOptions& options) {
  CoreConfig core;
  core.flush_prob = 0.05;
  core.allow_faults = true;
  core.retire_stall_prob = 0.0;
  bench.core().setConfig(core);
  bench.l2().setConfig(L2Config());
  bench.reset(5);
  GenConfig gen = smallFootprint();
  std::vector<uint64_t> more = spreadLines(kDataBase + 0x100000, 16, 4096 + 64);
  gen.lines.insert(gen.lines.end(), more.begin(), more.end());
  gen.store_prob = 0.5;
  gen.misaligned_prob = 0.04;
  Generator generator(gen, options.seed);
  std::vector<ProgramOp> program = generator.program(4000);
  uint64_t with_store = 0;
  uint64_t with_load = 0;
  uint64_t with_two = 0;
  auto watch = [&](const PortActivity& activity) {
    if (!activity.flush) {
      return;
    }
    with_store += activity.store_retires > 0 ? 1 : 0;
    with_load += activity.load_retires > 0 ? 1 : 0;
    with_two += activity.store_retires + activity.load_retires == 2 ? 1 : 0;
  };
  std::printf("[retire_with_flush] 4000 ops with flushes and traps\n");
  bool ok = runWatched(bench, program, 1000000, watch);
  report(bench, "retire_with_flush");
  std::printf("[retire_with_flush] flush cycles with a store retired %lu, with a load retired %lu, "
              "with two retired %lu\n",
              static_cast<unsigned long>(with_store), static_cast<unsigned long>(with_load),
              static_cast<unsigned long>(with_two));
  CoreConfig calm = core;
  calm.flush_prob = 0.0;
  bench.core().setConfig(calm);
  return ok && finish(bench, true) && reached(bench, with_store >= 20, "20 flushes with a store retired") &&
         reached(bench, with_load >= 20, "20 flushes with a load retired") &&
         reached(bench, with_two > 0, "a flush with two ops retired");
}

// CSR accesses from the first cycle after reset, then normal traffic
bool testFirstCycleCsr(Bench& bench, const TestOptions&) {
  bench.core().setConfig(steadyCore());
  bench.reset(4);
  uint64_t first = bench.now();
  CsrReq write;
  write.write = true;
  write.addr = 0x7C0;
  write.wdata = 2;
  CsrReq read_mode;
  read_mode.addr = 0x7C0;
  CsrReq read_monitor;
  read_monitor.addr = 0x7C1;
  bench.queueCsr(read_monitor);
  bench.queueCsr(write);
  bench.queueCsr(read_mode);
  for (int i = 0; i < 8 && !bench.failed(); ++i) {
    bench.tick();
  }
  const std::vector<CsrRecord>& log = bench.csrLog();
  if (log.size() < 3 || log[0].cycle != first || !log[0].answered || !log[1].answered || !log[2].answered) {
    bench.fail("CSR accesses from the first cycle after reset were not all answered");
    return false;
  }
  std::printf("[first_cycle_csr] access at cycle %lu answered at %lu, mdpmon %s, mode read back %s\n",
              static_cast<unsigned long>(log[0].cycle), static_cast<unsigned long>(log[0].resp_cycle),
              hex(log[0].resp.rdata).c_str(), hex(log[2].resp.rdata).c_str());
  std::vector<ProgramOp> program = {makeOp(0, true, kDataBase + 0x80, 8, 0x0badc0ffee0ddf00ull),
                                    makeOp(1, false, kDataBase + 0x80, 8), makeOp(2, false, kDataBase + 0x84, 4)};
  return bench.runProgram(program, 20000) && finish(bench, false);
}

// Planted faults in the models must be caught, so no check passes vacuously
bool testSelfCheck(Bench& bench, const TestOptions& options) {
  GenConfig gen = smallFootprint();
  if (!randomRun(bench, "self_check", gen, CoreConfig(), L2Config(), 600, options.seed, true)) {
    return false;
  }
  uint64_t victim = 0;
  uint8_t original = 0;
  for (const auto& entry : bench.ref().memory().written()) {
    victim = entry.first;
    original = entry.second;
    break;
  }

  // A wrong expected byte must fail the read-back
  bench.ref().memory().write(victim, original ^ 0x5a);
  bench.readBack(100000);
  std::string seen = bench.failure();
  bench.clearFailure();
  bench.ref().memory().write(victim, original);
  if (seen.empty()) {
    bench.fail("a planted wrong value in the reference model went unnoticed by the read-back");
    return false;
  }
  std::printf("[self_check] planted model fault caught: %s\n", seen.c_str());

  // A wrong byte in the L2 must fail the memory comparison
  bench.l2().memory().write(victim, original ^ 0xa5);
  bench.compareMemory();
  seen = bench.failure();
  bench.clearFailure();
  bench.l2().memory().write(victim, original);
  if (seen.empty()) {
    bench.fail("a planted wrong byte in the L2 went unnoticed by the memory comparison");
    return false;
  }
  std::printf("[self_check] planted L2 fault caught: %s\n", seen.c_str());

  // A flipped bit in a load writeback must be caught, a lost one must stop the run
  for (int drop = 0; drop < 2; ++drop) {
    bench.setWatchdog(300);
    bench.corruptNextWriteback(drop != 0);
    bench.readBack(100000);
    seen = bench.failure();
    bench.clearFailure();
    bench.reset(5);
    if (seen.empty()) {
      bench.fail(drop ? "a dropped writeback went unnoticed" : "a corrupted writeback went unnoticed");
      return false;
    }
    std::printf("[self_check] %s writeback caught: %s\n", drop ? "dropped" : "corrupted", seen.c_str());
  }
  bench.setWatchdog(5000);
  return bench.readBack(100000) && bench.compareMemory();
}

}  // namespace

// Every instruction retired, and every load was compared with the trace when it retired
bool checkKernelRetired(Bench& bench, const Trace& trace) {
  const auto& stats = bench.core().stats();
  const StallCounters& stalls = bench.core().stalls();
  if (stalls.insns_retired != trace.insns.size()) {
    bench.fail(std::to_string(stalls.insns_retired) + " of " + std::to_string(trace.insns.size()) +
               " instructions retired");
  } else if (stats.trace_checked + stats.lrs != trace.loads) {
    bench.fail(std::to_string(stats.trace_checked + stats.lrs) + " loads compared with the trace, which has " +
               std::to_string(trace.loads));
  }
  std::printf("[kernel_%s] %lu instructions retired, %lu loads compared with the trace at retire\n",
              trace.name.c_str(), static_cast<unsigned long>(stalls.insns_retired),
              static_cast<unsigned long>(stats.trace_checked + stats.lrs));
  return !bench.failed();
}

// Dispatch and retire of the four-wide core
bool reportCore(Bench& bench, const std::string& prefix, uint64_t cycles, const Trace& trace) {
  const StallCounters& stalls = bench.core().stalls();
  std::printf("MEASURE %s_core insns %lu ipc %.3f window_full %lu mem_ready_low %lu mem_pair %lu retire_0 %lu "
              "retire_1 %lu retire_2 %lu retire_3 %lu retire_4 %lu\n",
              prefix.c_str(), static_cast<unsigned long>(trace.insns.size()),
              cycles == 0 ? 0.0 : static_cast<double>(stalls.insns_retired) / static_cast<double>(cycles),
              static_cast<unsigned long>(stalls.window_full), static_cast<unsigned long>(stalls.mem_ready_low),
              static_cast<unsigned long>(stalls.mem_pair), static_cast<unsigned long>(stalls.insn_retire[0]),
              static_cast<unsigned long>(stalls.insn_retire[1]), static_cast<unsigned long>(stalls.insn_retire[2]),
              static_cast<unsigned long>(stalls.insn_retire[3]), static_cast<unsigned long>(stalls.insn_retire[4]));
  uint64_t sum = 0;
  for (uint64_t count : stalls.insn_retire) {
    sum += count;
  }
  if (sum != cycles) {
    bench.fail(prefix + ": the instruction retire histogram adds up to " + std::to_string(sum) + " over " +
               std::to_string(cycles) + " cycles");
  }
  return !bench.failed();
}

bool runKernel(Bench& bench, const Trace& trace, uint64_t mode, bool load_pipe) {
  static const char* const kModeNames[] = {"conservative", "basic", "aggressive"};
  // The trace gives the four-wide core every instruction, and nothing stalls at random
  CoreConfig core = steadyCore();
  core.speculative_loads = mode != 0;
  bench.core().setConfig(core);
  L2Config l2;
  l2.grant_shared_prob = 0.0;  // a lone requester gets E, as from a single-core L2
  bench.l2().setConfig(l2);
  bench.setWatchdog(20000);
  bench.reset(5);

  // Select the mode, and count cycles from the end of the reset sweep
  CsrReq req;
  req.write = true;
  req.addr = 0x7C0;
  req.wdata = mode;
  bench.queueCsr(req);
  if (!load_pipe) {
    req.addr = 0x7C2;
    req.wdata = 0;
    bench.queueCsr(req);
  }
  for (int i = 0; i < 200 && (bench.firstReadyCycle() == 0 || bench.csrLog().empty() ||
                              !bench.csrLog().back().answered);
       ++i) {
    bench.tick();
  }
  if (bench.firstReadyCycle() == 0) {
    bench.fail("dispatch ready never rose after reset");
    return false;
  }
  if (trace.insns.empty()) {
    bench.fail("the trace has no insn records for the four-wide core model");
    return false;
  }
  // Runs with the load pipe off carry its setting in every figure name
  std::string run = std::string(kModeNames[mode]) + (load_pipe ? "" : "_pipe_off");
  const char* pipe = load_pipe ? "on" : "off";
  std::printf("[kernel_%s] mode %s, load pipe %s, %zu instructions, %zu ops, %lu loads\n", trace.name.c_str(),
              kModeNames[mode], pipe, trace.insns.size(), trace.ops.size(), static_cast<unsigned long>(trace.loads));
  bench.core().clearStalls();
  uint64_t start = bench.now();
  bool ok = bench.runProgram(trace.ops, 5000000, &trace.insns) && checkKernelRetired(bench, trace);
  uint64_t cycles = bench.now() - start;
  const auto& stats = bench.core().stats();
  double flushes = trace.loads == 0 ? 0.0 : 1000.0 * static_cast<double>(stats.replays) / trace.loads;
  std::printf("[kernel_%s] mode %s, load pipe %s: %lu replays, %lu stale writebacks replayed, %lu loads retired\n",
              trace.name.c_str(), kModeNames[mode], pipe, static_cast<unsigned long>(stats.replays),
              static_cast<unsigned long>(stats.stale_writebacks), static_cast<unsigned long>(stats.loads_retired));
  if (ok) {
    std::printf("KERNEL %s mode %s load_pipe %s cycles %lu loads %lu flushes_per_1000_loads %.2f\n",
                trace.name.c_str(), kModeNames[mode], pipe, static_cast<unsigned long>(cycles),
                static_cast<unsigned long>(trace.loads), flushes);
    const IssueRules& rules = bench.issueRules();
    std::printf("[kernel_%s] mode %s, load pipe %s: addresses on slots 0, 1 and 2: %lu, %lu, %lu\n",
                trace.name.c_str(), kModeNames[mode], pipe, static_cast<unsigned long>(rules.addrIssues(0)),
                static_cast<unsigned long>(rules.addrIssues(1)), static_cast<unsigned long>(rules.addrIssues(2)));
    ok = reportStalls(bench, "kernel_" + trace.name + "_" + run, cycles) &&
         reportCore(bench, "kernel_" + trace.name + "_" + run, cycles, trace);
  }
  return ok && finish(bench, true);
}

const std::vector<TestEntry>& testList() {
  static std::vector<TestEntry> tests = {
      {"self_check", testSelfCheck},
      {"l2_model", testL2Model},
      {"reset_outputs", testResetOutputs},
      {"first_cycle_access", testFirstCycleAccess},
      {"csr", testCsr},
      {"ops_per_cycle", testOpsPerCycle},
      {"forwarding", testForwarding},
      {"bank_conflict", testBankConflict},
      {"upgrade", testUpgrade},
      {"rand_small", testRandSmall},
      {"rand_large", testRandLarge},
      {"rand_conflict", testRandConflict},
      {"rand_load_slot", testRandLoadSlot},
      {"rand_lsuctl_toggle", testRandLsuctlToggle},
      {"backpressure", testBackpressure},
      {"flush", testFlush},
      {"queue_full", testQueueFull},
      {"flush_storm", testFlushStorm},
      {"exceptions", testExceptions},
      {"address_edges", testAddressEdges},
      {"reset_mid_traffic", testResetMidTraffic},
      {"random_init", testRandomInit},
      {"mode_basic", testModeBasic},
      {"mode_aggressive", testModeAggressive},
      {"getm_after_silent_evict", testGetmAfterSilentEvict},
      {"dirty_victims_grants_first", testDirtyVictimsGrantsFirst},
      {"coalesce_drain", testCoalesceDrain},
      {"retire_with_flush", testRetireWithFlush},
      {"first_cycle_csr", testFirstCycleCsr},
      {"retire_rewrite_match", testRewriteMatch},
      {"retire_partial_mismatch", testPartialMismatch},
      {"retire_pair_same_byte", testPairSameByte},
      {"retire_store_then_load", testStoreThenLoad},
      {"mdp_alias_collision", testAliasCollision},
      {"mdp_collision_observed", testCollisionObserved},
      {"replay_low_after_flush", testReplayAfterFlush},
      {"check_issue_offsets", testCheckIssueOffsets},
      {"check_store_load_store", testCheckStoreLoadStore},
      {"check_older_load", testCheckOlderLoad},
      {"check_flush", testCheckFlush},
      {"check_retire_next", testCheckRetireNext},
      {"check_random", testCheckRandom},
      {"atomic_model", testAtomicModel},
      {"atomic_amo_ops", testAtomicAmoOps},
      {"atomic_lr_sc", testAtomicLrSc},
      {"atomic_then_load", testAtomicThenLoad},
      {"atomic_in_flight", testAtomicInFlight},
      {"atomic_fence", testAtomicFence},
      {"atomic_misaligned", testAtomicMisaligned},
      {"atomic_random", testAtomicRandom},
      {"commit_no_train", testCommitNoTrain},
  };
  static bool appended = false;
  if (!appended) {
    appended = true;
    tests.insert(tests.end(), xlateTests().begin(), xlateTests().end());
    tests.insert(tests.end(), misalignTests().begin(), misalignTests().end());
    tests.insert(tests.end(), perfTests().begin(), perfTests().end());
    tests.insert(tests.end(), resetTests().begin(), resetTests().end());
    tests.insert(tests.end(), barrierTests().begin(), barrierTests().end());
    tests.insert(tests.end(), tvalTests().begin(), tvalTests().end());
    tests.insert(tests.end(), upgradeInvTests().begin(), upgradeInvTests().end());
    tests.insert(tests.end(), starveTests().begin(), starveTests().end());
    tests.insert(tests.end(), wideTests().begin(), wideTests().end());
    tests.insert(tests.end(), drainTests().begin(), drainTests().end());
    tests.insert(tests.end(), loadPipeTests().begin(), loadPipeTests().end());
    tests.insert(tests.end(), pipe2Tests().begin(), pipe2Tests().end());
  }
  return tests;
}

}  // namespace rdl
