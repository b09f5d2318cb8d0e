// Atomics and fences
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "port_rig.h"
#include "tests.h"

namespace rdl {

namespace {

constexpr uint64_t kAtomicBase = 0xA0000000ull;

ProgramOp atomicOp(uint64_t pc, AtomicKind kind, uint64_t va, int size, uint64_t value = 0,
                   uint8_t amo = AMO_SWAP) {
  ProgramOp op = memOp(pc, false, va, size, value);
  op.atomic = kind;
  op.amo = amo;
  return op;
}

ProgramOp fenceOp(uint64_t pc, uint8_t pred, uint8_t succ, bool tso = false) {
  ProgramOp op = memOp(pc, false, 0, 8);
  op.atomic = kFence;
  op.fence_pred = pred;
  op.fence_succ = succ;
  op.fence_tso = tso;
  return op;
}

ProgramOp sfenceOp(uint64_t pc, uint64_t vaddr, bool rs1_given, bool rs2_given, uint64_t asid) {
  ProgramOp op = memOp(pc, false, vaddr, 8, asid);
  op.atomic = kSfence;
  op.fence_pred = static_cast<uint8_t>((rs1_given ? 1 : 0) | (rs2_given ? 2 : 0));
  return op;
}

// Line n of the atomic area, and a line of the same cache set
uint64_t atomicLine(int n) { return kAtomicBase + static_cast<uint64_t>(n) * 64; }
uint64_t sameSet(uint64_t line, int n) { return line + static_cast<uint64_t>(n) * 4096; }

const char* const kAmoNames[] = {"swap", "add", "xor", "and", "or", "min", "max", "minu", "maxu"};

std::string sizeName(int size) { return size == 4 ? "w" : "d"; }

bool quiet(Bench& bench) { return !bench.failed() && bench.idleFor(32) && bench.checkTails(); }

void selectMode(Bench& bench, uint64_t mode) {
  writeCsr(bench, kCsrMdpctl, mode);
  for (int i = 0; i < 6; ++i) {
    bench.tick();
  }
  if (mode != 0) {
    bench.core().notePredictedMode();
  }
}

// Seeds cycle through the conservative, basic and aggressive modes
uint64_t atomicMode(uint64_t seed) { return seed % 3; }

const char* modeText(uint64_t mode) {
  static const char* const kNames[] = {"conservative", "basic", "aggressive"};
  return kNames[mode % 3];
}

// Resets with loads speculative unless the seed picks conservative mode, then selects that mode
uint64_t startInMode(Bench& bench, CoreConfig core, uint64_t seed) {
  uint64_t mode = atomicMode(seed);
  core.speculative_loads = mode != 0;
  bench.core().setConfig(core);
  bench.reset(5);
  selectMode(bench, mode);
  return mode;
}

void atomicReport(Bench& bench, const char* name) {
  const auto& stats = bench.core().stats();
  std::printf("[%s] cycle %lu: %lu commits (%lu AMOs, %lu LRs, %lu SC successes, %lu SC failures, %lu fences), "
              "longest commit to writeback %lu cycles, %lu loads written back behind an atomic in flight, "
              "%lu traps, %lu replays, %lu flushes\n",
              name, static_cast<unsigned long>(bench.now()), static_cast<unsigned long>(stats.commits),
              static_cast<unsigned long>(stats.amos), static_cast<unsigned long>(stats.lrs),
              static_cast<unsigned long>(stats.sc_success), static_cast<unsigned long>(stats.sc_fail),
              static_cast<unsigned long>(stats.fences), static_cast<unsigned long>(stats.commit_wait_max),
              static_cast<unsigned long>(stats.loads_after_atomic), static_cast<unsigned long>(stats.traps),
              static_cast<unsigned long>(stats.replays), static_cast<unsigned long>(stats.flushes));
  std::fflush(stdout);
}

bool finishAtomic(Bench& bench, bool sweep) {
  if (!quiet(bench) || !bench.readBack(200000)) {
    return false;
  }
  return !sweep || bench.sweepAndCompare(400000);
}

}  // namespace

// The reference model's atomics against values worked out by hand from the RISC-V rules
bool testAtomicModel(Bench& bench, const TestOptions&) {
  const char* name = "atomic_model";
  struct Vector {
    uint8_t amo;
    int size;
    uint64_t old_value;
    uint64_t operand;
    uint64_t written;
  };
  static const Vector kVectors[] = {
      {AMO_SWAP, 4, 0x80000000ull, 0x7fffffffull, 0x7fffffffull},
      {AMO_ADD, 4, 0x80000000ull, 0x7fffffffull, 0xffffffffull},
      {AMO_XOR, 4, 0x80000000ull, 0x7fffffffull, 0xffffffffull},
      {AMO_AND, 4, 0x80000000ull, 0x7fffffffull, 0x00000000ull},
      {AMO_OR, 4, 0x80000000ull, 0x7fffffffull, 0xffffffffull},
      {AMO_MIN, 4, 0x80000000ull, 0x7fffffffull, 0x80000000ull},
      {AMO_MAX, 4, 0x80000000ull, 0x7fffffffull, 0x7fffffffull},
      {AMO_MINU, 4, 0x80000000ull, 0x7fffffffull, 0x7fffffffull},
      {AMO_MAXU, 4, 0x80000000ull, 0x7fffffffull, 0x80000000ull},
      {AMO_ADD, 4, 0x00000001ull, 0xdeadbeefffffffffull, 0x00000000ull},
      {AMO_MIN, 4, 0xfffffffeull, 0x00000000ffffffffull, 0xfffffffeull},
      {AMO_SWAP, 8, 0xffffffffffffffffull, 1, 1},
      {AMO_ADD, 8, 0xffffffffffffffffull, 1, 0},
      {AMO_XOR, 8, 0xffffffffffffffffull, 1, 0xfffffffffffffffeull},
      {AMO_AND, 8, 0xffffffffffffffffull, 1, 1},
      {AMO_OR, 8, 0xffffffffffffffffull, 1, 0xffffffffffffffffull},
      {AMO_MIN, 8, 0xffffffffffffffffull, 1, 0xffffffffffffffffull},
      {AMO_MAX, 8, 0xffffffffffffffffull, 1, 1},
      {AMO_MINU, 8, 0xffffffffffffffffull, 1, 1},
      {AMO_MAXU, 8, 0xffffffffffffffffull, 1, 0xffffffffffffffffull},
      {AMO_MAX, 8, 0x8000000000000000ull, 0x7fffffffffffffffull, 0x7fffffffffffffffull},
  };
  std::vector<std::string> problems;
  RefModel model{Memory(Memory::Fill::kZero)};
  const uint64_t dw = kAtomicBase;
  for (size_t i = 0; i < sizeof(kVectors) / sizeof(kVectors[0]); ++i) {
    const Vector& vector = kVectors[i];
    for (int upper = 0; upper < (vector.size == 4 ? 2 : 1); ++upper) {
      uint64_t va = dw + static_cast<uint64_t>(upper) * 4;
      uint64_t neighbor = 0x5a5a5a5aull;
      uint64_t image = vector.size == 8 ? vector.old_value
                                        : (upper ? (vector.old_value << 32) | neighbor
                                                 : (neighbor << 32) | vector.old_value);
      model.memory().writeDouble(dw, image);
      ProgramOp op = atomicOp(0, kAmo, va, vector.size, vector.operand, vector.amo);
      uint64_t rd = model.performAtomic(op);
      uint64_t expected_rd = vector.size == 8 || (vector.old_value & 0x80000000ull) == 0
                                 ? vector.old_value
                                 : vector.old_value | 0xffffffff00000000ull;
      uint64_t expected_image = vector.size == 8 ? vector.written
                                                 : (upper ? (vector.written << 32) | neighbor
                                                          : (neighbor << 32) | vector.written);
      uint64_t seen_image = model.memory().readDouble(dw);
      if (rd != expected_rd || seen_image != expected_image) {
        problems.push_back("amo" + std::string(kAmoNames[vector.amo]) + "." + sizeName(vector.size) + " vector " +
                           std::to_string(i) + (upper ? " (upper word)" : "") + ": rd " + hexText(rd) + " memory " +
                           hexText(seen_image) + ", expected rd " + hexText(expected_rd) + " memory " +
                           hexText(expected_image));
      }
    }
  }
  std::printf("[%s] %zu AMO vectors checked\n", name, sizeof(kVectors) / sizeof(kVectors[0]));

  // Reservation rules
  auto expect = [&problems](bool condition, const std::string& what) {
    if (!condition) {
      problems.push_back(what);
    }
  };
  ProgramOp lr = atomicOp(0, kLr, dw + 8, 8);
  ProgramOp sc_same = atomicOp(0, kSc, dw + 8, 8, 7);
  ProgramOp sc_line = atomicOp(0, kSc, dw + 52, 4, 7);
  ProgramOp sc_other = atomicOp(0, kSc, dw + 64, 8, 7);
  const uint64_t line = dw / 64;
  expect(model.scRule(sc_same) == ScRule::kMustFail, "SC without LR may succeed");
  model.performAtomic(lr);
  expect(model.scRule(sc_same) == ScRule::kMustSucceed, "SC after LR to the same address may fail");
  expect(model.scRule(sc_line) == ScRule::kMustSucceed, "SC to another address of the reserved line may fail");
  expect(model.scRule(sc_other) == ScRule::kMustFail, "SC to another line may succeed");
  model.noteLineRequest(REQ_GET_S, false, line + 64 * 3);
  expect(model.scRule(sc_same) == ScRule::kEither, "a Get in the reserved set leaves the SC decided");
  model.performSc(sc_same, false);
  expect(model.scRule(sc_same) == ScRule::kMustFail, "a failed SC leaves the reservation");
  model.performAtomic(lr);
  model.noteLineRequest(REQ_PUT_M, false, line);
  expect(model.scRule(sc_same) == ScRule::kEither, "a PutM of the reserved line before the LR wrote back is final");
  model.performAtomic(lr);
  model.noteLrWriteback();
  model.noteLineRequest(REQ_GET_M, true, line);
  expect(model.scRule(sc_same) == ScRule::kMustSucceed, "an upgrade of the reserved line clears it");
  model.noteLineRequest(REQ_PUT_M, false, line);
  expect(model.scRule(sc_same) == ScRule::kMustFail, "a PutM of the reserved line leaves it");
  model.performAtomic(lr);
  model.performSc(sc_line, true);
  expect(model.readRaw(dw + 52, 4) == 7 && model.scRule(sc_same) == ScRule::kMustFail,
         "a successful SC did not write or did not clear the reservation");

  // Fault causes
  XlateCtx bare;
  expect(RefModel::fault(atomicOp(0, kLr, dw + 4, 8), bare).cause == CAUSE_LOAD_MISALIGNED, "misaligned LR.D");
  expect(RefModel::fault(atomicOp(0, kSc, dw + 2, 4), bare).cause == CAUSE_STORE_MISALIGNED, "misaligned SC.W");
  expect(RefModel::fault(atomicOp(0, kAmo, dw + 1, 4), bare).cause == CAUSE_STORE_MISALIGNED, "misaligned AMO.W");
  expect(!RefModel::fault(atomicOp(0, kAmo, dw + 4, 4), bare).exception, "aligned AMO.W at +4 faults");
  expect(RefModel::fault(atomicOp(0, kAmo, 1ull << 40, 8), bare).cause == CAUSE_STORE_ACCESS, "AMO above 2^40");
  expect(RefModel::fault(atomicOp(0, kLr, 1ull << 40, 8), bare).cause == CAUSE_LOAD_ACCESS, "LR above 2^40");
  expect(!RefModel::fault(sfenceOp(0, 1ull << 63, true, false, 0), bare).exception, "SFENCE.VMA faults");
  for (const std::string& text : problems) {
    std::printf("[%s] %s\n", name, text.c_str());
  }
  std::printf("[%s] reservation rules and fault causes checked, %zu problems\n", name, problems.size());
  if (!problems.empty()) {
    bench.fail("reference model: " + problems.front());
  }
  return !bench.failed();
}

// Every AMO function in both sizes on sign and carry edges, each followed by loads of its bytes
bool testAtomicAmoOps(Bench& bench, const TestOptions& options) {
  const char* name = "atomic_amo_ops";
  struct Edge {
    uint64_t old_value;
    uint64_t operand;
  };
  // Word operands carry other bits above bit 31, which the AMO must ignore
  static const Edge kWordEdges[] = {{0x7fffffffull, 0x1234567880000000ull},
                                    {0x80000000ull, 0x00000000ffffffffull},
                                    {0xfffffffeull, 0xdeadbeef00000003ull}};
  static const Edge kDoubleEdges[] = {{0x7fffffffffffffffull, 0x8000000000000000ull},
                                      {0xffffffffffffffffull, 0x0000000000000001ull},
                                      {0x8000000000000000ull, 0x7fffffffffffffffull}};
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  bench.core().setConfig(CoreConfig());
  bench.reset(5);
  std::vector<ProgramOp> program;
  int amos = 0;
  for (int amo = 0; amo < 9; ++amo) {
    for (int size : {4, 8}) {
      for (int edge = 0; edge < 3; ++edge) {
        const Edge& values = size == 4 ? kWordEdges[edge] : kDoubleEdges[edge];
        uint64_t dw = atomicLine(amo) + static_cast<uint64_t>((size == 4 ? 0 : 3) + edge) * 8;
        bool upper = size == 4 && edge % 2 == 1;
        uint64_t va = dw + (upper ? 4 : 0);
        uint64_t neighbor = rng() & 0xffffffffull;
        uint64_t image = size == 8 ? values.old_value
                                   : (upper ? (values.old_value << 32) | neighbor : (neighbor << 32) | values.old_value);
        program.push_back(memOp(pcs.fresh(), true, dw, 8, image));
        ProgramOp op = atomicOp(pcs.fresh(), kAmo, va, size, values.operand, static_cast<uint8_t>(amo));
        op.aq = (amos % 4) == 1 || (amos % 4) == 3;
        op.rl = (amos % 4) >= 2;
        program.push_back(op);
        ProgramOp same = memOp(pcs.fresh(), false, va, size);
        program.push_back(same);
        program.push_back(memOp(pcs.fresh(), false, dw, 8));
        ++amos;
      }
    }
  }
  program = numbered(program);
  std::printf("[%s] %d AMOs: 9 functions, word and doubleword, three edges each, aq and rl in turn\n", name, amos);
  bool ok = bench.runProgram(program, 400000);
  atomicReport(bench, name);
  if (!ok || !finishAtomic(bench, true)) {
    return false;
  }
  return check(bench, bench.core().stats().amos == static_cast<uint64_t>(amos), name,
               "never reached: only " + std::to_string(bench.core().stats().amos) + " AMOs committed");
}

// LR/SC pairs: success, no LR, another address, a second LR, and a reserved line evicted before the SC
bool testAtomicLrSc(Bench& bench, const TestOptions& options) {
  const char* name = "atomic_lr_sc";
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  bench.core().setConfig(steadyCore());
  L2Config l2;
  l2.grant_shared_prob = 0.0;
  bench.l2().setConfig(l2);
  bench.reset(5);
  struct Phase {
    const char* what;
    std::vector<ProgramOp> program;
    int successes;
    int failures;
  };
  std::vector<Phase> phases;
  auto fresh = [&pcs](AtomicKind kind, uint64_t va, int size, uint64_t value = 0) {
    return atomicOp(pcs.fresh(), kind, va, size, value);
  };
  for (int round = 0; round < 4; ++round) {
    uint64_t base = atomicLine(16 + round * 8);
    uint64_t a = base;
    uint64_t b = base + 64 + 4 * (rng() % 2);
    uint64_t c = base + 128;
    uint64_t d = base + 192 + 8 * (rng() % 8);
    uint64_t e = base + 256;
    uint64_t f = base + 320;

    phases.push_back({"sc without lr", {fresh(kSc, d, 8, rng()), memOp(pcs.fresh(), false, d, 8)}, 0, 1});
    phases.push_back({"lr then sc", {fresh(kLr, a, 8), fresh(kSc, a, 8, rng()), memOp(pcs.fresh(), false, a, 8)}, 1, 0});
    phases.push_back({"sc to another line, then to the reserved address",
                      {fresh(kLr, b, 4), fresh(kSc, c, 4, rng()), fresh(kSc, b, 4, rng()),
                       memOp(pcs.fresh(), false, b, 4), memOp(pcs.fresh(), false, c, 4)},
                      0,
                      2});

    // The reserved line is written first, so that its eviction leaves with PutM
    std::vector<ProgramOp> evicted = {memOp(pcs.fresh(), true, e, 8, rng()), fresh(kLr, e, 8)};
    for (int n = 1; n <= 16; ++n) {
      ProgramOp load = memOp(pcs.fresh(), false, sameSet(e, n), 8);
      load.dep_base = 1;
      evicted.push_back(load);
    }
    evicted.push_back(fresh(kSc, e, 8, rng()));
    evicted.push_back(memOp(pcs.fresh(), false, e, 8));
    phases.push_back({"sc after the reserved line was evicted", evicted, 0, 1});

    ProgramOp acquire = fresh(kLr, f + 4, 4);
    acquire.aq = true;
    ProgramOp release = fresh(kSc, f + 4, 4, rng());
    release.rl = true;
    phases.push_back({"lr.aq and sc.rl around a store and a load",
                      {acquire, memOp(pcs.fresh(), true, c + 8, 8, rng()), memOp(pcs.fresh(), false, a + 8, 8),
                       release, memOp(pcs.fresh(), false, f, 8)},
                      1,
                      0});
    uint64_t g = base + 384;
    phases.push_back({"store to the reserved line between lr and sc",
                      {fresh(kLr, g, 8), memOp(pcs.fresh(), true, g + 8, 8, rng()), fresh(kSc, g, 8, rng()),
                       memOp(pcs.fresh(), false, g, 8)},
                      1,
                      0});
    phases.push_back({"sc to another address of the reserved line",
                      {fresh(kLr, g + 16, 4), fresh(kSc, g + 44, 4, rng()), memOp(pcs.fresh(), false, g + 40, 8)},
                      1,
                      0});
    phases.push_back({"second lr moves the reservation",
                      {fresh(kLr, a, 8), fresh(kLr, f, 8), fresh(kSc, a, 8, rng()), fresh(kSc, f, 8, rng())},
                      0,
                      2});
  }
  for (Phase& phase : phases) {
    phase.program = numbered(phase.program);
    uint64_t successes = bench.core().stats().sc_success;
    uint64_t failures = bench.core().stats().sc_fail;
    if (!bench.runProgram(phase.program, 50000) || !quiet(bench)) {
      return false;
    }
    uint64_t seen_successes = bench.core().stats().sc_success - successes;
    uint64_t seen_failures = bench.core().stats().sc_fail - failures;
    std::printf("[%s] %s: %lu SC successes, %lu failures\n", name, phase.what,
                static_cast<unsigned long>(seen_successes), static_cast<unsigned long>(seen_failures));
    if (!check(bench,
               seen_successes == static_cast<uint64_t>(phase.successes) &&
                   seen_failures == static_cast<uint64_t>(phase.failures),
               phase.what,
               std::to_string(seen_successes) + " SC successes and " + std::to_string(seen_failures) +
                   " failures, expected " + std::to_string(phase.successes) + " and " +
                   std::to_string(phase.failures))) {
      return false;
    }
  }
  atomicReport(bench, name);
  return finishAtomic(bench, true);
}

// Loads to the same and to overlapping bytes right behind an AMO, a successful SC and a failed SC
bool testAtomicThenLoad(Bench& bench, const TestOptions& options) {
  const char* name = "atomic_then_load";
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  uint64_t mode = startInMode(bench, steadyCore(), options.seed);
  std::printf("[%s] predictor mode %s\n", name, modeText(mode));
  constexpr int kRounds = 16;
  for (int round = 0; round < kRounds && !bench.failed(); ++round) {
    uint64_t line = atomicLine(64 + round % 4);
    uint64_t word = line + 8 * (rng() % 4) + 4 * (rng() % 2);
    uint64_t dw = line + 32 + 8 * (rng() % 4);
    std::vector<ProgramOp> program;

    // amoadd.w, then loads of the word, its doubleword, a byte and a halfword inside it
    program.push_back(atomicOp(pcs.fresh(), kAmo, word, 4, rng(), AMO_ADD));
    program.push_back(memOp(pcs.fresh(), false, word, 4));
    program.push_back(memOp(pcs.fresh(), false, word & ~7ull, 8));
    ProgramOp byte = memOp(pcs.fresh(), false, word + 1, 1);
    byte.is_unsigned = true;
    program.push_back(byte);
    program.push_back(memOp(pcs.fresh(), false, word + 2, 2));

    // amoadd.d, then the upper word and a younger store to the same bytes
    program.push_back(atomicOp(pcs.fresh(), kAmo, dw, 8, rng(), AMO_ADD));
    program.push_back(memOp(pcs.fresh(), false, dw + 4, 4));
    program.push_back(memOp(pcs.fresh(), true, dw + 2, 2, rng()));
    program.push_back(memOp(pcs.fresh(), false, dw, 8));

    // Successful SC, then loads of its bytes and of the doubleword around a word SC
    uint64_t sc_size = round % 2 == 0 ? 8 : 4;
    uint64_t sc_va = line + 8 * (rng() % 4) + (sc_size == 4 ? 4 * (rng() % 2) : 0);
    program.push_back(atomicOp(pcs.fresh(), kLr, sc_va, static_cast<int>(sc_size)));
    program.push_back(atomicOp(pcs.fresh(), kSc, sc_va, static_cast<int>(sc_size), rng()));
    program.push_back(memOp(pcs.fresh(), false, sc_va, static_cast<int>(sc_size)));
    program.push_back(memOp(pcs.fresh(), false, sc_va & ~7ull, 8));

    // Failed SC, which must not write and must not forward its value
    program.push_back(atomicOp(pcs.fresh(), kSc, word, 4, rng()));
    program.push_back(memOp(pcs.fresh(), false, word, 4));
    program.push_back(memOp(pcs.fresh(), false, word & ~7ull, 8));
    program = numbered(program);
    uint64_t successes = bench.core().stats().sc_success;
    uint64_t failures = bench.core().stats().sc_fail;
    if (!bench.runProgram(program, 50000) || !quiet(bench)) {
      return false;
    }
    check(bench, bench.core().stats().sc_success == successes + 1 && bench.core().stats().sc_fail == failures + 1,
          "round " + std::to_string(round), "expected one SC success and one failure");
  }
  atomicReport(bench, name);
  return !bench.failed() && finishAtomic(bench, true);
}

// An AMO, LR or SC with younger loads and stores in flight, some of them waiting on its result
bool testAtomicInFlight(Bench& bench, const TestOptions& options) {
  const char* name = "atomic_in_flight";
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  uint64_t mode = startInMode(bench, CoreConfig(), options.seed);
  std::printf("[%s] predictor mode %s, random operand delays and late store data\n", name, modeText(mode));
  std::vector<ProgramOp> program;
  constexpr int kRounds = 60;
  for (int round = 0; round < kRounds; ++round) {
    uint64_t line = atomicLine(96 + round % 6);
    auto address = [&](int size) { return line + 8 * (rng() % 4) + static_cast<uint64_t>(size) * (rng() % (8 / size)); };
    int size = rng() % 2 ? 8 : 4;
    uint64_t target = address(size);

    // Older traffic still in flight when the atomic commits, the last store on the atomic's bytes
    for (int i = 0; i < 2; ++i) {
      int older_size = 1 << (rng() % 4);
      program.push_back(memOp(pcs.fresh(), rng() % 2 == 0, address(older_size), older_size, rng()));
    }
    program.push_back(memOp(pcs.fresh(), true, target, size, rng()));
    static const AtomicKind kKinds[] = {kAmo, kAmo, kLr, kSc};
    AtomicKind kind = kKinds[round % 4];
    if (kind == kSc) {
      program.push_back(atomicOp(pcs.fresh(), kLr, target, size));
    }
    size_t atomic = program.size();
    program.push_back(atomicOp(pcs.fresh(), kind, target, size, rng(), static_cast<uint8_t>(rng() % 9)));

    // Younger stores and loads to the same bytes and around them, one load fed by the atomic
    for (int i = 0; i < 6; ++i) {
      int younger_size = 1 << (rng() % 4);
      bool store = i % 3 == 1;
      uint64_t va = i < 3 ? (target & ~static_cast<uint64_t>(younger_size - 1)) : address(younger_size);
      ProgramOp op = memOp(pcs.fresh(), store, va, younger_size, rng());
      if (i == 4) {
        op.dep_base = static_cast<int64_t>(atomic);
      }
      program.push_back(op);
    }
  }
  program = numbered(program);
  bool ok = bench.runProgram(program, 1000000);
  atomicReport(bench, name);
  if (!ok || !finishAtomic(bench, true)) {
    return false;
  }
  return check(bench, bench.core().stats().amos >= kRounds / 2 && bench.core().stats().sc_success > 0, name,
               "never reached: every AMO and a successful SC");
}

// FENCE with each set, FENCE.TSO and SFENCE.VMA between stores and loads
bool testAtomicFence(Bench& bench, const TestOptions& options) {
  const char* name = "atomic_fence";
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  uint64_t mode = startInMode(bench, CoreConfig(), options.seed);
  std::printf("[%s] predictor mode %s\n", name, modeText(mode));
  struct Sets {
    uint8_t pred;
    uint8_t succ;
    bool tso;
  };
  static const Sets kSets[] = {{kFenceR | kFenceW, kFenceR | kFenceW, false},
                               {kFenceW, kFenceR, false},
                               {kFenceR, kFenceR, false},
                               {kFenceW, kFenceW, false},
                               {kFenceR | kFenceW, kFenceR | kFenceW, true},
                               {kFenceI | kFenceO, kFenceI | kFenceO, false},
                               {kFenceR, kFenceW, false}};
  std::vector<ProgramOp> program;
  constexpr int kRounds = 42;
  for (int round = 0; round < kRounds; ++round) {
    uint64_t line = atomicLine(128 + round % 3);
    uint64_t a = line + 8 * (rng() % 8);
    uint64_t b = line + 8 * (rng() % 8);
    program.push_back(memOp(pcs.fresh(), true, a, 8, rng()));
    program.push_back(memOp(pcs.fresh(), false, b, 8));
    if (round % 6 == 5) {
      program.push_back(sfenceOp(pcs.fresh(), a, rng() % 2, rng() % 2, rng() & 0xffff));
    } else {
      const Sets& sets = kSets[round % 7];
      program.push_back(fenceOp(pcs.fresh(), sets.pred, sets.succ, sets.tso));
    }
    program.push_back(memOp(pcs.fresh(), false, a, 8));
    program.push_back(memOp(pcs.fresh(), true, b, 4, rng()));
    program.push_back(memOp(pcs.fresh(), false, b, 8));
  }
  program = numbered(program);
  bool ok = bench.runProgram(program, 1000000);
  atomicReport(bench, name);
  if (!ok || !finishAtomic(bench, false)) {
    return false;
  }
  return check(bench, bench.core().stats().fences == kRounds, name,
               "never reached: only " + std::to_string(bench.core().stats().fences) + " fences committed");
}

// Misaligned and out-of-range atomics trap with the cause of their class
bool testAtomicMisaligned(Bench& bench, const TestOptions& options) {
  const char* name = "atomic_misaligned";
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  CoreConfig core;
  core.allow_faults = true;
  bench.core().setConfig(core);
  bench.reset(5);
  std::vector<ProgramOp> program;
  int faults = 0;
  for (AtomicKind kind : {kLr, kSc, kAmo}) {
    for (int size : {4, 8}) {
      for (int skew = 1; skew < size; skew += (size == 8 ? 3 : 1)) {
        uint64_t va = atomicLine(160) + 16 + static_cast<uint64_t>(skew);
        program.push_back(atomicOp(pcs.fresh(), kind, va, size, rng(), static_cast<uint8_t>(rng() % 9)));
        program.push_back(memOp(pcs.fresh(), false, atomicLine(160) + 16, 8));
        ++faults;
      }
      program.push_back(atomicOp(pcs.fresh(), kind, 0x0000010000000000ull + 64, size, rng()));
      ++faults;
      program.push_back(atomicOp(pcs.fresh(), kind, atomicLine(161), size, rng(), AMO_OR));
    }
  }
  program = numbered(program);
  std::printf("[%s] %d faulting atomics among aligned ones\n", name, faults);
  bool ok = bench.runProgram(program, 200000);
  atomicReport(bench, name);
  if (!ok || !finishAtomic(bench, false)) {
    return false;
  }
  return check(bench, bench.core().stats().traps == static_cast<uint64_t>(faults), name,
               std::to_string(bench.core().stats().traps) + " traps, expected " + std::to_string(faults));
}

// Random loads and stores with atomics and fences mixed in, flushes, wrong-path bursts and replays
bool testAtomicRandom(Bench& bench, const TestOptions& options) {
  const char* name = "atomic_random";
  uint64_t mode = atomicMode(options.seed);
  bench.reset(5);
  selectMode(bench, mode);
  CoreConfig core;
  core.speculative_loads = mode != 0;
  core.flush_prob = 0.01;
  core.wrong_path_prob = 0.02;
  core.allow_faults = true;
  bench.core().setConfig(core);
  GenConfig gen;
  gen.lines = {atomicLine(192), atomicLine(193), atomicLine(194), sameSet(atomicLine(192), 1),
               sameSet(atomicLine(192), 2)};
  gen.dw_per_line = 4;
  gen.store_prob = 0.4;
  gen.atomic_prob = 0.12;
  gen.fence_prob = 0.03;
  gen.misaligned_prob = 0.01;
  std::vector<ProgramOp> program = Generator(gen, options.seed).program(3000);
  GenConfig junk_config = gen;
  junk_config.atomic_prob = 0.0;
  junk_config.fence_prob = 0.0;
  junk_config.misaligned_prob = 0.0;
  auto junk = std::make_shared<Generator>(junk_config, options.seed ^ 0x5a5a);
  bench.core().setJunkSource([junk]() { return junk->next(-1); });
  std::printf("[%s] predictor mode %s, 3000 ops with atomics and fences, flushes and wrong-path bursts\n", name,
              modeText(mode));
  bool ok = bench.runProgram(program, 2000000);
  atomicReport(bench, name);
  bench.core().setJunkSource(nullptr);
  CoreConfig calm = core;
  calm.flush_prob = 0.0;
  calm.wrong_path_prob = 0.0;
  bench.core().setConfig(calm);
  if (!ok || !finishAtomic(bench, true)) {
    return false;
  }
  const auto& stats = bench.core().stats();
  return check(bench, stats.amos > 50 && stats.sc_success > 0 && stats.sc_fail > 0 && stats.fences > 10, name,
               "never reached: 50 AMOs, an SC success and failure, and 10 fences");
}

// LR, SC, AMO, FENCE, FENCE.TSO and SFENCE.VMA retired alone in slot 0 and in slot 1 behind a
// plain load, which must still train. The LSU's top checker holds the rule that only plain loads
// and leaving stores send success updates, because the update count is not seen at the ports.
bool testCommitNoTrain(Bench& bench, const TestOptions& options) {
  const char* name = "commit_no_train";
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  uint64_t mode = startInMode(bench, steadyCore(), options.seed);
  std::printf("[%s] predictor mode %s\n", name, modeText(mode));

  static const char* const kKindNames[] = {"fence rw,rw", "fence.tso", "lr", "sc", "amo", "sfence.vma"};
  constexpr int kKinds = 6;
  auto commitOp = [&](int kind, uint64_t va) {
    switch (kind) {
      case 0:
        return fenceOp(pcs.fresh(), kFenceR | kFenceW, kFenceR | kFenceW);
      case 1:
        return fenceOp(pcs.fresh(), kFenceR | kFenceW, kFenceR | kFenceW, true);
      case 2:
        return atomicOp(pcs.fresh(), kLr, va, 8);
      case 3:
        return atomicOp(pcs.fresh(), kSc, va, 8, rng());
      case 4:
        return atomicOp(pcs.fresh(), kAmo, va, 8, rng(), static_cast<uint8_t>(rng() % 9));
      default:
        return sfenceOp(pcs.fresh(), va, rng() % 2, rng() % 2, rng() & 0xffff);
    }
  };

  // Static because the core model keeps a pointer to the program it last ran
  static std::vector<ProgramOp> program;
  constexpr int kRounds = 48;
  int in_slot[kKinds][2] = {};
  int beside_load = 0;
  for (int round = 0; round < kRounds; ++round) {
    int first = round % kKinds;
    int second = (round / kKinds + round + 1) % kKinds;
    uint64_t line = atomicLine(224 + round % 4);
    uint64_t a = line + 8 * (rng() % 4);
    uint64_t b = line + 32 + 8 * (rng() % 4);

    // Store with a late address, a load that passes it, two commits back to back, then a load
    program.clear();
    ProgramOp store = memOp(pcs.fresh(), true, a, 8, rng());
    store.addr_delay = 4;
    program.push_back(store);
    program.push_back(memOp(pcs.fresh(), false, b, 8));
    program.push_back(commitOp(first, a));
    program.push_back(commitOp(second, a));
    program.push_back(memOp(pcs.fresh(), false, a, 8));
    program = numbered(program);

    PortTracker tracker(bench, program);
    if (!runTracked(bench, tracker, program, 20000)) {
      return false;
    }

    // Note the slot each commit retired in
    const Pass* load = tracker.passes(1).back();
    for (int index : {2, 3}) {
      const Pass* commit = tracker.passes(index).back();
      int kind = index == 2 ? first : second;
      if (commit->retire_slot < 0) {
        continue;
      }
      ++in_slot[kind][commit->retire_slot];
      bool paired = commit->retire_slot == 1 && load->retire_cycle == commit->retire_cycle;
      beside_load += paired ? 1 : 0;
      std::printf("[%s] round %d: %s retired in slot %d in cycle %ld%s\n", name, round, kKindNames[kind],
                  commit->retire_slot, static_cast<long>(commit->retire_cycle), paired ? ", beside the load" : "");
    }
    if (bench.failed() || !bench.idleFor(16)) {
      return false;
    }
  }
  atomicReport(bench, name);
  if (!finishAtomic(bench, true)) {
    return false;
  }

  // Every kind must have retired in both slots
  std::string missing;
  for (int kind = 0; kind < kKinds; ++kind) {
    std::printf("[%s] %s: %d in slot 0, %d in slot 1\n", name, kKindNames[kind], in_slot[kind][0], in_slot[kind][1]);
    for (int slot = 0; slot < 2; ++slot) {
      if (in_slot[kind][slot] == 0) {
        missing += std::string(missing.empty() ? "" : ", ") + kKindNames[kind] + " in slot " + std::to_string(slot);
      }
    }
  }
  std::printf("[%s] %d commits retired beside a plain load\n", name, beside_load);
  return check(bench, missing.empty() && beside_load >= kRounds / 4, name,
               "never reached: " + (missing.empty() ? "a commit beside a plain load in a quarter of the rounds"
                                                    : missing));
}

}  // namespace rdl
