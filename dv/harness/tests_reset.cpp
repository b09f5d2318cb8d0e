// Reset tests: snoops and predictor modes across a reset
#include <cstdio>
#include <sstream>

#include "tests.h"

namespace rdl {

namespace {

constexpr uint64_t kResetBase = 0x80400000ull;
constexpr uint64_t kSnoopLatency = 6;
constexpr uint64_t kSnoopLimit = 100;

std::string hex(uint64_t value) {
  std::ostringstream out;
  out << "0x" << std::hex << value;
  return out.str();
}

ProgramOp plainOp(int64_t seq, bool is_store, uint64_t va, uint64_t value = 0) {
  ProgramOp op;
  op.seq = seq;
  op.pc = 0x80003000ull + static_cast<uint64_t>(seq) * 4;
  op.is_store = is_store;
  op.size = 8;
  op.offset = 16;
  op.base = va - 16;
  op.value = value;
  return op;
}

uint64_t lineOf(uint64_t pa) { return (pa >> 6) & ((1ull << 34) - 1); }

// Wait until every injected snoop is answered, then check each answer
bool checkSnoops(Bench& bench, const char* name, size_t first, uint64_t reset_end, bool exact_first) {
  waitForAnswers(bench, first);
  for (size_t n = first; n < bench.injected().size() && !bench.failed(); ++n) {
    const InjectedSnoop& record = bench.injected()[n];
    std::string what = std::string(record.snoop.op == SNOOP_INV ? "SnpInv" : "SnpShared") + " of line " +
                       hex(record.snoop.line_addr << 6);
    if (!record.accepted) {
      bench.fail(what + " was never accepted after reset");
      break;
    }
    if (!record.answered || record.answer_cycle > record.accepted_cycle + kSnoopLimit) {
      bench.fail(what + " accepted at cycle " + std::to_string(record.accepted_cycle) + " got no answer within " +
                 std::to_string(kSnoopLimit) + " cycles");
      break;
    }
    std::printf("[%s] %s offered from cycle %lu, accepted at %lu, answered at %lu\n", name, what.c_str(),
                static_cast<unsigned long>(reset_end), static_cast<unsigned long>(record.accepted_cycle),
                static_cast<unsigned long>(record.answer_cycle));

    // The cache is empty after reset, so every line is absent
    if (record.answer.op != SRESP_SNOOP_ACK || record.answer.line_addr != record.snoop.line_addr ||
        record.answer.txn_id != 0 || record.answer.beat != 0 || record.beats != 1) {
      bench.fail(what + " after reset answered with op " + std::to_string(record.answer.op) + " line " +
                 hex(record.answer.line_addr << 6) + " txn " + std::to_string(record.answer.txn_id) + " in " +
                 std::to_string(record.beats) + " beats, expected one SnpAck beat for an absent line");
      break;
    }

    // Snoop ready is low in the first cycle after reset and high in the second
    if (n == first && exact_first && record.accepted_cycle != reset_end + 1) {
      bench.fail(what + " offered from the first cycle after reset was accepted at cycle " +
                 std::to_string(record.accepted_cycle) + ", expected " + std::to_string(reset_end + 1));
      break;
    }
    if (n == first && exact_first && record.answer_cycle != record.accepted_cycle + kSnoopLatency) {
      bench.fail(what + " answered " + std::to_string(record.answer_cycle - record.accepted_cycle) +
                 " cycles after its transfer, expected " + std::to_string(kSnoopLatency));
      break;
    }
  }
  return !bench.failed();
}

// Snoops in the first cycle after reset, idle and in mid-traffic, to lines the LSU held in M
bool testResetSnoopFirstCycle(Bench& bench, const TestOptions& options) {
  bench.core().setConfig(steadyCore());
  L2Config l2;
  l2.grant_shared_prob = 0.0;
  l2.min_delay = 1;
  l2.max_delay = 3;
  bench.l2().setConfig(l2);
  bench.setResetNoise(true);
  std::mt19937_64 rng(options.seed);

  ResetCover cover;

  // Idle reset, then a snoop from the first cycle
  bench.reset(5);
  uint64_t reset_end = bench.now();
  ClusterSnoop snoop;
  snoop.op = SNOOP_INV;
  snoop.line_addr = lineOf(kResetBase + 0x10000);
  bench.injectSnoop(snoop);
  std::printf("[reset_snoop_first_cycle] SnpInv offered from the first cycle after an idle reset\n");
  if (!checkSnoops(bench, "reset_snoop_first_cycle", 0, reset_end, true)) {
    return false;
  }

  for (int round = 0; round < 4 && !bench.failed(); ++round) {
    // Make eight lines dirty in the cache
    std::vector<ProgramOp> dirty;
    std::vector<uint64_t> lines;
    for (int i = 0; i < 8; ++i) {
      uint64_t va = kResetBase + static_cast<uint64_t>(round) * 0x1000 + static_cast<uint64_t>(i) * 64;
      lines.push_back(va);
      dirty.push_back(plainOp(2 * i, true, va + 8 * (rng() % 8), rng()));
      dirty.push_back(plainOp(2 * i + 1, false, va));
    }
    if (!bench.runProgram(dirty, 50000) || !bench.idleFor(32)) {
      return false;
    }

    // Stores and misses in flight, then a reset of 1 to 4 cycles
    std::vector<ProgramOp> traffic;
    for (int i = 0; i < 64; ++i) {
      uint64_t va = (i % 2 == 0) ? lines[rng() % lines.size()] + 8 * (rng() % 8)
                                 : kResetBase + 0x100000 + static_cast<uint64_t>(rng() % 256) * 64;
      traffic.push_back(plainOp(i, rng() % 2 == 0, va, rng()));
    }
    bench.noteTouched(traffic);
    bench.core().setProgram(&traffic);
    uint64_t stop = bench.now() + 20 + rng() % 40;
    while (bench.now() < stop && !bench.core().done() && !bench.failed()) {
      bench.tick();
    }
    cover.aim(bench, round % 2 == 1, 400);
    uint64_t dispatched = bench.core().stats().dispatched;
    int length = 1 + static_cast<int>(rng() % 4);
    cover.before(bench);
    bench.reset(length);
    reset_end = bench.now();
    std::printf("[reset_snoop_first_cycle] round %d: reset of %d cycles at cycle %lu after %lu ops dispatched\n",
                round, length, static_cast<unsigned long>(reset_end), static_cast<unsigned long>(dispatched));

    // Two snoops to lines held in M before the reset
    size_t first = bench.injected().size();
    snoop.op = round % 2 == 0 ? SNOOP_INV : SNOOP_SHARED;
    snoop.line_addr = lineOf(lines[0]);
    bench.injectSnoop(snoop);
    snoop.op = SNOOP_INV;
    snoop.line_addr = lineOf(lines[1 + rng() % 7]);
    bench.injectSnoop(snoop);
    if (!checkSnoops(bench, "reset_snoop_first_cycle", first, reset_end, true)) {
      return false;
    }

    // Loads after reset read what the L2 holds
    std::vector<ProgramOp> after;
    for (size_t i = 0; i < lines.size(); ++i) {
      after.push_back(plainOp(static_cast<int64_t>(i), false, lines[i] + 8 * (rng() % 8)));
    }
    if (!bench.runProgram(after, 50000)) {
      return false;
    }
  }
  return bench.idleFor(64) && bench.readBack(200000) && bench.sweepAndCompare(400000) &&
         cover.check(bench, "reset_snoop_first_cycle", true, false);
}

// Tell whether the reset that starts now falls inside the sweep of the last table clear requested
bool resetInClear(Bench& bench) {
  const std::vector<CsrRecord>& log = bench.csrLog();
  for (auto record = log.rbegin(); record != log.rend(); ++record) {
    if (!record->req.write || record->req.addr != 0x7C0 || (record->req.wdata & 0x100) == 0) {
      continue;
    }
    uint64_t start = record->cycle + CsrModel::kClearStartDelay;
    uint64_t last = start + CsrModel::kSweepCycles - 1;
    std::printf("[reset_predicted_mode] table clear requested at cycle %lu sweeps cycles %lu to %lu, reset at %lu\n",
                static_cast<unsigned long>(record->cycle), static_cast<unsigned long>(start),
                static_cast<unsigned long>(last), static_cast<unsigned long>(bench.now()));
    return bench.now() >= start && bench.now() <= last;
  }
  std::printf("[reset_predicted_mode] no table clear requested before the reset at cycle %lu\n",
              static_cast<unsigned long>(bench.now()));
  return false;
}

// Sweep cycle, from 0, on which the reset during a table clear starts. Any 64 consecutive seeds that
// begin at an even one place it on each of the 64 cycles once.
uint64_t clearResetOffset(uint64_t seed) { return (seed / 2 * 37 + seed % 2 * 32) % CsrModel::kSweepCycles; }

// Request a table clear and run to the chosen cycle of its sweep. Retire and grants are held from the
// request on, so the ops and the miss in flight when the request is made are still there at the reset.
void runIntoClear(Bench& bench, const CoreConfig& core, uint64_t mode, uint64_t offset) {
  CoreConfig held_core = core;
  held_core.retire_stall_prob = 1.0;
  bench.core().setConfig(held_core);
  L2Config held_l2;
  held_l2.resp_stall_prob = 1.0;
  bench.l2().setConfig(held_l2);

  // Request the clear, keeping the mode
  CsrReq write;
  write.write = true;
  write.addr = 0x7C0;
  write.wdata = 0x103;
  bench.queueCsr(write);
  bench.tick();
  uint64_t start = bench.csrLog().back().cycle + CsrModel::kClearStartDelay;
  uint64_t target = start + offset;
  std::printf("[reset_predicted_mode] table clear requested at cycle %lu in mode %lu, reset placed on cycle %lu of "
              "its sweep (%lu)\n",
              static_cast<unsigned long>(bench.csrLog().back().cycle), static_cast<unsigned long>(mode),
              static_cast<unsigned long>(offset), static_cast<unsigned long>(target));

  // Read the sweep state two cycles before the reset, where that cycle is in the sweep
  CsrReq read;
  read.addr = 0x7C0;
  while (bench.now() < target && !bench.failed()) {
    if (offset >= 2 && bench.now() + 3 == target) {
      bench.queueCsr(read);
    }
    bench.tick();
  }
  if (offset >= 2 && !bench.failed()) {
    const CsrRecord& last = bench.csrLog().back();
    std::printf("[reset_predicted_mode] rdl_mdpctl %s for cycle %lu of the sweep\n", hex(last.resp.rdata).c_str(),
                static_cast<unsigned long>(offset - 2));
    if (!last.answered || (last.resp.rdata & 0x100) == 0) {
      bench.fail("rdl_mdpctl read two cycles before the reset did not show the table clear running");
    }
  }
}

// Resets of 1 to 4 cycles in predicted-mode traffic; every reset returns the predictor to conservative mode
bool testResetPredictedMode(Bench& bench, const TestOptions& options) {
  uint64_t mode = options.seed % 2 == 1 ? 1 : 2;
  std::mt19937_64 rng(options.seed);
  GenConfig gen;
  gen.lines = spreadLines(kResetBase + 0x200000, 4, 64);
  std::vector<uint64_t> more = spreadLines(kResetBase + 0x300000, 16, 4096);
  gen.lines.insert(gen.lines.end(), more.begin(), more.end());
  gen.dw_per_line = 2;
  gen.store_prob = 0.5;
  gen.dep_prob = 0.4;
  CoreConfig core;
  core.data_late_prob = 0.3;
  core.addr_delay_max = 12;
  bench.setResetNoise(true);
  ResetCover cover;
  bool clear_reset = false;

  // Programs outlive their round, because the core runs on until the next reset
  std::vector<std::vector<ProgramOp>> programs(5);
  uint64_t offset = clearResetOffset(options.seed);
  for (int round = 0; round < 5 && !bench.failed(); ++round) {
    int length = round == 4 ? 4 : 1 + round % 3;
    if (round > 0) {
      cover.aim(bench, round % 2 == 0, 2000);
    }
    if (round == 3) {
      runIntoClear(bench, core, mode, offset);
      clear_reset = resetInClear(bench);
    }
    if (round > 0) {
      cover.before(bench);
    }
    bench.reset(length);
    if (round == 3) {
      bench.core().setConfig(core);
      bench.l2().setConfig(L2Config());
    }
    uint64_t first = bench.now();

    // Read the mode in the first cycle after reset
    CsrReq read;
    read.addr = 0x7C0;
    bench.queueCsr(read);
    for (int i = 0; i < 4; ++i) {
      bench.tick();
    }
    const std::vector<CsrRecord>& log = bench.csrLog();
    if (log.empty() || log[0].cycle != first || !log[0].answered) {
      bench.fail("rdl_mdpctl read in the first cycle after reset was not answered");
      return false;
    }
    if (log[0].resp.rdata != 0x100) {
      bench.fail("rdl_mdpctl read in the first cycle after a reset of " + std::to_string(length) +
                 " cycles gave " + hex(log[0].resp.rdata) + ", expected 0x100 (conservative, sweep running)");
      return false;
    }
    std::printf("[reset_predicted_mode] round %d: reset of %d cycles, rdl_mdpctl %s in the first cycle after it\n",
                round, length, hex(log[0].resp.rdata).c_str());
    if (round == 4) {
      break;
    }

    // Predicted-mode traffic
    CsrReq write;
    write.write = true;
    write.addr = 0x7C0;
    write.wdata = mode;
    bench.queueCsr(write);
    core.speculative_loads = true;
    bench.core().setConfig(core);
    Generator generator(gen, options.seed + static_cast<uint64_t>(round));
    std::vector<ProgramOp>& program = programs[round];
    program = generator.program(1500);
    bench.noteTouched(program);
    bench.core().setProgram(&program);
    uint64_t stop = bench.now() + 400 + rng() % 1200;
    while (bench.now() < stop && !bench.core().done() && !bench.failed()) {
      bench.tick();
    }
    std::printf("[reset_predicted_mode] round %d: %lu ops dispatched, %lu replays before the reset\n", round,
                static_cast<unsigned long>(bench.core().stats().dispatched),
                static_cast<unsigned long>(bench.core().stats().replays));
  }
  if (!bench.failed() && !clear_reset) {
    bench.fail("never reached: a reset while the predictor table clear runs");
  }
  if (bench.failed()) {
    return false;
  }

  // Conservative mode after the last reset: a stale load writeback is an error
  core.speculative_loads = false;
  bench.core().setConfig(core);
  bench.core().clearStalls();
  Generator generator(gen, options.seed + 100);
  std::vector<ProgramOp> program = generator.program(3000);
  std::printf("[reset_predicted_mode] 3000 ops in the mode left by reset\n");
  if (!bench.runProgram(program, 1000000)) {
    return false;
  }
  std::printf("[reset_predicted_mode] %lu load writebacks while an older store address was open\n",
              static_cast<unsigned long>(bench.core().stalls().early_loads));
  return bench.idleFor(64) && bench.readBack(400000) && bench.sweepAndCompare(400000) &&
         cover.check(bench, "reset_predicted_mode", true, false);
}

}  // namespace

void waitForAnswers(Bench& bench, size_t first) {
  for (int i = 0; i < 200 && !bench.failed(); ++i) {
    bool open = false;
    for (size_t n = first; n < bench.injected().size(); ++n) {
      open = open || !bench.injected()[n].answered;
    }
    if (!open) {
      break;
    }
    bench.tick();
  }
}

void ResetCover::aim(Bench& bench, bool getm, uint64_t limit) {
  uint64_t end = bench.now() + limit;
  while (bench.now() < end && !bench.core().done() && !bench.failed()) {
    if (bench.core().inFlight() > 0 && bench.l2().openGets(0, getm) > 0) {
      return;
    }
    bench.tick();
  }
}

// A GetM is sent only for a committed store or atomic at the store buffer, so one in flight shows an entry
void ResetCover::before(Bench& bench) {
  ++resets;
  with_ops += bench.core().inFlight() > 0 ? 1 : 0;
  with_misses += bench.l2().openGets(0, false) > 0 ? 1 : 0;
  with_store_buffer += bench.l2().openGets(0, true) > 0 ? 1 : 0;
  std::printf("[cover] reset at cycle %lu: %zu ops in flight, %zu Gets without grant (%zu GetM)\n",
              static_cast<unsigned long>(bench.now()), bench.core().inFlight(), bench.l2().openGets(0, false),
              bench.l2().openGets(0, true));
  std::fflush(stdout);
}

void ResetCover::after(Bench& bench) {
  uint64_t first = bench.core().firstDispatchSinceReset();
  if (first == 0) {
    return;
  }
  ++dispatched;
  first_cycle += first == bench.firstReadyCycle() ? 1 : 0;
  std::printf("[cover] dispatch ready from cycle %lu, first dispatch at %lu\n",
              static_cast<unsigned long>(bench.firstReadyCycle()), static_cast<unsigned long>(first));
  std::fflush(stdout);
}

bool ResetCover::check(Bench& bench, const char* name, bool in_flight, bool first_dispatch) {
  std::printf("[%s] %d resets in traffic: %d with ops in flight, %d with a miss, %d with a store buffer entry; "
              "%d of %d first dispatches in the first cycle with ready high\n",
              name, resets, with_ops, with_misses, with_store_buffer, first_cycle, dispatched);
  std::fflush(stdout);
  std::string missed;
  if (in_flight && (resets == 0 || with_ops < resets)) {
    missed = "ops in flight at every reset";
  } else if (in_flight && with_misses == 0) {
    missed = "a reset with a miss in flight";
  } else if (in_flight && with_store_buffer == 0) {
    missed = "a reset with a GetM in flight for the store buffer";
  } else if (first_dispatch && (dispatched == 0 || first_cycle < dispatched)) {
    missed = "a dispatch in the first cycle with dispatch ready high after every reset";
  }
  if (!missed.empty() && !bench.failed()) {
    bench.fail("never reached: " + missed);
  }
  return !bench.failed();
}

const std::vector<TestEntry>& resetTests() {
  static const std::vector<TestEntry> tests = {
      {"reset_snoop_first_cycle", testResetSnoopFirstCycle},
      {"reset_predicted_mode", testResetPredictedMode},
  };
  return tests;
}

}  // namespace rdl
