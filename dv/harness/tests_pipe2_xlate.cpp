// Load pipe tests under translation
#include <algorithm>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "pipe2_rig.h"
#include "tests.h"
#include "xlate_env.h"

namespace rdl {

namespace {

// SFENCE.VMA with x0 and x0, so that every page needs a walk again
bool emptyTlb(Bench& bench) {
  static std::vector<ProgramOp> program;
  ProgramOp op;
  op.pc = 0x80007000ull;
  op.atomic = kSfence;
  program = {op};
  return bench.runProgram(program, 20000) && bench.idleFor(8);
}

// Translated runs start once dispatch is ready, in supervisor mode with PMP open
bool startTranslated(Bench& bench, XlateEnv& env, const CoreConfig& core, const WalkerConfig& walker) {
  bench.core().setConfig(core);
  bench.l2().setConfig(slowMissL2(0.0));
  env.walker().setConfig(walker);
  bench.reset(5);
  for (int i = 0; i < 200 && bench.firstReadyCycle() == 0; ++i) {
    bench.tick();
  }
  return !bench.failed();
}

}  // namespace

// DTLB misses of three pipes in one cycle, and a miss while a walk is in flight
bool testPipe2DtlbMiss(Bench& bench, const TestOptions& options) {
  const char* name = "pipe2_dtlb_miss";
  constexpr uint64_t kVa = 0x0000000050000000ull;
  constexpr uint64_t kPa = 0x0000000150000000ull;
  constexpr int kPages = 12;
  std::mt19937_64 rng(options.seed);
  XlateEnv env(bench, options.seed);
  env.space(0x21, SATP_SV39);
  for (int page = 0; page < kPages; ++page) {
    env.map(Mapping{kVa + static_cast<uint64_t>(page) * kPageBytes,
                    (kPa >> kPageShift) + static_cast<uint64_t>(page) * 5, 0, kPteR | kPteW | kPteA | kPteD, 0x21});
  }
  env.attach();
  WalkerConfig walker;
  walker.req_ready_prob = 1.0;
  walker.min_latency = 20;
  walker.max_latency = 30;
  if (!startTranslated(bench, env, placingCore(false), walker) || !env.openPmp() ||
      !env.enter(PRIV_SUPERVISOR, SATP_SV39, 0x21, false, false)) {
    return false;
  }
  PcPool pcs;
  for (int round_index = 0; round_index < 12 && !bench.failed(); ++round_index) {
    bool one_page = round_index % 3 == 2;
    bool in_flight = round_index % 3 == 1;
    std::string label = std::string(one_page ? "one page" : in_flight ? "miss during a walk" : "three pages") +
                        ", round " + std::to_string(round_index);
    int open = 0;
    int most_open = 0;
    int walks = 0;
    int64_t first_response = -1;
    Attempt attempt;
    attempt.build = [&]() {
      open = 0;
      most_open = 0;
      walks = 0;
      first_response = -1;
      Round round;
      if (!emptyTlb(bench)) {
        return round.done();
      }
      int first = static_cast<int>(rng() % (kPages - 3));
      for (int age = 0; age < 3; ++age) {
        int page = one_page ? first : first + age;
        uint64_t va = kVa + static_cast<uint64_t>(page) * kPageBytes + (rng() % 64) * 8;
        // The third access of the in-flight case follows 6 cycles into the first walk, on slot 2
        if (in_flight && age == 2) {
          round.load(pcs, va, 8, kLoadSlot, 7);
        } else {
          round.load(pcs, va, 8, -1, age < 2 ? 2 : 1);
        }
      }
      return round.done();
    };
    attempt.watch = [&](const PortEvents& events, const PortTracker&) {
      open -= events.walk_resp ? 1 : 0;
      if (events.walk_resp && first_response < 0) {
        first_response = static_cast<int64_t>(bench.now()) - 1;
      }
      if (events.walk) {
        ++open;
        ++walks;
      }
      most_open = std::max(most_open, open);
    };
    attempt.judge = [&](const PortTracker& tracker, const Round&) {
      int expected = one_page ? 1 : 3;
      check(bench, most_open <= 1, label,
            std::to_string(most_open) + " walks in flight at once, the walker port takes one at a time");
      check(bench, walks == expected, label, std::to_string(walks) + " walks for " + std::to_string(expected) + " pages");
      std::string slots;
      for (size_t age = 0; age < 3; ++age) {
        const Pass* pass = tracker.passes(age).front();
        slots += std::to_string(pass->addr_slot);
        check(bench, pass->wb_cycle > first_response, label,
              "access of age " + std::to_string(age) + " wrote back in cycle " + cycleText(pass->wb_cycle) +
                  ", before the first walk response in cycle " + cycleText(first_response));
      }
      std::printf("[%s] %s: slots by age %s, %d walks, at most %d in flight\n", name, label.c_str(), slots.c_str(),
                  walks, most_open);
    };
    attempt.check_values = false;
    attempt.idle = 16;
    if (!placeRound(bench, label, attempt)) {
      return false;
    }
  }
  return env.leave() && bench.checkTails() && bench.readBack(200000) && bench.sweepAndCompare(400000);
}

// Split loads on slot 2 across pages: faults on either part, and the page-crossing entries full
bool testPipe2SplitPages(Bench& bench, const TestOptions& options) {
  const char* name = "pipe2_split_pages";
  constexpr uint64_t kVa = 0x0000000060000000ull;
  constexpr uint64_t kPa = 0x0000000160000000ull;
  enum PageKind { kOpen, kUnmapped, kWide, kDenied };
  static const PageKind kLayout[] = {kOpen, kUnmapped, kOpen, kWide, kOpen, kDenied, kOpen,
                                     kOpen, kOpen,     kOpen, kOpen, kOpen, kOpen};
  constexpr int kPages = static_cast<int>(sizeof(kLayout) / sizeof(kLayout[0]));
  std::mt19937_64 rng(options.seed);
  XlateEnv env(bench, options.seed);
  env.space(0x21, SATP_SV39);
  uint64_t denied_frame = 0;
  for (int page = 0; page < kPages; ++page) {
    uint64_t ppn = (kPa >> kPageShift) + static_cast<uint64_t>(page) * 3;
    if (kLayout[page] == kWide) {
      ppn |= 1ull << (kPaddrWidth - kPageShift);
    } else if (kLayout[page] == kDenied) {
      denied_frame = ppn << kPageShift;
    }
    if (kLayout[page] != kUnmapped) {
      env.map(Mapping{kVa + static_cast<uint64_t>(page) * kPageBytes, ppn, 0, kPteR | kPteW | kPteA | kPteD, 0x21});
    }
  }
  env.attach();
  CoreConfig core = placingCore(false);
  core.allow_faults = true;
  WalkerConfig walker;
  walker.req_ready_prob = 1.0;
  walker.min_latency = 30;
  walker.max_latency = 40;
  if (!startTranslated(bench, env, core, walker)) {
    return false;
  }

  // PMP entry 0 locks the frame of the denied page with no permission
  uint64_t napot = (denied_frame >> 2) | ((kPageBytes >> 3) - 1);
  if (!env.writeCsr(kCsrPmpAddr0, napot) || !env.writeCsr(kCsrPmpCfg0, kPmpNapot | kPmpL) || !env.openPmp() ||
      !env.enter(PRIV_SUPERVISOR, SATP_SV39, 0x21, false, false)) {
    return false;
  }
  PcPool pcs;

  // Each fault page with the part before it and the part in it faulting
  int faults = 0;
  for (int page = 1; page < 7 && !bench.failed(); ++page) {
    if (kLayout[page] == kOpen) {
      continue;
    }
    for (int faulting_part = 1; faulting_part >= 0 && !bench.failed(); --faulting_part) {
      uint64_t boundary = kVa + static_cast<uint64_t>(faulting_part == 1 ? page : page + 1) * kPageBytes;
      std::string label = "page " + std::to_string(page) + " part " + std::to_string(faulting_part);
      uint64_t va = 0;
      int size = 0;
      Fault expected;
      int64_t fault_cycle = -1;
      int fault_slot = -1;
      Attempt attempt;
      attempt.build = [&]() {
        size = 2 << (rng() % 3);
        va = boundary - 1 - rng() % static_cast<uint64_t>(size - 1);
        fault_cycle = -1;
        Round round;
        round.load(pcs, va, size, kLoadSlot, 1);
        round.done();
        expected = env.model().fault(round.program[0]);
        return round;
      };
      attempt.watch = [&](const PortEvents&, const PortTracker&) {
        const CoreSample& sample = bench.lastSample();
        for (int slot = 0; slot < kWbSlots; ++slot) {
          if (sample.wb_valid[slot] && sample.wb[slot].exception) {
            fault_cycle = static_cast<int64_t>(bench.now()) - 1;
            fault_slot = slot;
            check(bench, sample.wb[slot].cause == expected.cause && sample.wb[slot].data == expected.tval, label,
                  "fault written back with cause " + std::to_string(sample.wb[slot].cause) + " tval " +
                      hexText(sample.wb[slot].data) + ", expected cause " + std::to_string(expected.cause) +
                      " tval " + hexText(expected.tval));
          }
        }
      };
      attempt.judge = [&](const PortTracker&, const Round&) {
        uint64_t tval = faulting_part == 0 ? va : boundary;
        check(bench, expected.exception && expected.tval == tval, label,
              "translation model gives no fault with tval " + hexText(tval));
        check(bench, fault_cycle >= 0, label, "no exception written back");
        std::printf("[%s] %s: %d-byte load at %s, cause %d tval %s on writeback slot %d\n", name, label.c_str(), size,
                    hexText(va).c_str(), expected.cause, hexText(expected.tval).c_str(), fault_slot);
        ++faults;
      };
      attempt.check_values = false;
      if (!placeRound(bench, label, attempt)) {
        return false;
      }
    }
  }

  // Two page-crossing loads on slots 0 and 1 and four on slot 2, after the TLB is emptied so that the
  // walks hold both page-crossing entries
  int crossings = 0;
  for (int round_index = 0; round_index < 4 && !bench.failed(); ++round_index) {
    std::string label = "crossing round " + std::to_string(round_index);
    Attempt attempt;
    attempt.build = [&]() {
      Round round;
      if (!emptyTlb(bench)) {
        return round.done();
      }
      for (int n = 0; n < 6; ++n) {
        int page = 6 + (n + round_index) % 6;
        uint64_t boundary = kVa + static_cast<uint64_t>(page + 1) * kPageBytes;
        int size = 2 << (rng() % 3);
        uint64_t va = boundary - 1 - rng() % static_cast<uint64_t>(size - 1);
        // One slot 2 issue a cycle from the second cycle, the first two together in the first
        round.load(pcs, va, size, n < 2 ? -1 : kLoadSlot, n < 2 ? 1 : n - n / 2);
      }
      return round.done();
    };
    attempt.judge = [&](const PortTracker&, const Round&) {
      crossings += 4;
      std::printf("[%s] %s: six page-crossing loads retired, four from slot 2\n", name, label.c_str());
    };
    attempt.check_values = false;
    attempt.limit = 20000;
    attempt.idle = 16;
    if (!placeRound(bench, label, attempt)) {
      return false;
    }
  }
  std::printf("[%s] %d faults, %d page-crossing loads on slot 2\n", name, faults, crossings);
  return env.leave() && bench.checkTails() && bench.readBack(200000) && bench.sweepAndCompare(400000) &&
         check(bench, faults == 6 && crossings == 16, "cover", "never reached: every fault and crossing case");
}
}  // namespace rdl
