// Upgrade waiting inside the request port while a SNOOP_INV takes its S copy
#include <cstdio>
#include <functional>
#include <iterator>
#include <string>
#include <vector>

#include "port_rig.h"
#include "tests.h"

namespace rdl {

namespace {

constexpr uint64_t kSharedBase = 0x91001e00ull;
constexpr uint64_t kReservedBase = 0x93001a00ull;
constexpr uint64_t kMissBase = 0x95000000ull;
constexpr uint64_t kVariantStride = 0x10000ull;
constexpr int kVariants = 24;
constexpr int kMisses = 6;
constexpr uint64_t kL2Delay = 12;

// Sweep of the deep wait test
constexpr int kHitsAhead = 2;
constexpr int kMissesBehind[] = {2, 4, 6};
constexpr int kDataDelays[] = {4, 8, 16, 28};
constexpr uint64_t kReleaseAfter[] = {1, 6};
constexpr int kMissChoices = static_cast<int>(std::size(kMissesBehind));
constexpr int kDelayChoices = static_cast<int>(std::size(kDataDelays));
constexpr int kDeepVariants = kHitsAhead * kMissChoices * kDelayChoices * static_cast<int>(std::size(kReleaseAfter));

// One cycle of the request channel, read before the edge with the ready the L2 gave for it
struct RequestCycle {
  bool valid = false;
  bool taken = false;
  ClusterReq req;
};

RequestCycle tickWatched(Bench& bench) {
  Vrdl_top& top = bench.top();
  RequestCycle out;
  out.valid = top.lsu_l2_req_valid_o;
  out.req = unpackClusterReq(fromPort(top.lsu_l2_req_o, ClusterReq::kWidth));
  bench.tick();
  out.taken = out.valid && top.l2_lsu_req_ready_i;
  return out;
}

L2Config holdingL2(bool ready) {
  L2Config config;
  config.min_delay = kL2Delay;
  config.max_delay = kL2Delay;
  config.grant_shared_prob = 1.0;
  // The directory keeps listing the core after a snoop the testbench showed, so upgrades get data
  config.grant_clean_prob = 0.0;
  config.req_ready_prob = ready ? 1.0 : 0.0;
  return config;
}

bool upgradeFailure(const std::string& text) { return text.find("holds_shared set") != std::string::npos; }

// Port events of one variant, in cycles (-1 when they did not happen)
struct UpgradeWatch {
  int64_t store_retired = -1;
  int64_t answered = -1;
  int64_t released = -1;
  int64_t getm_offered = -1;
  bool getm_shared = false;
  bool held_at_answer = false;
  int taken_ahead = 0;

  // The store retired and its GetM still waited behind a held request when SNOOP_INV X was answered
  bool waitedAtAnswer() const {
    return answered >= 0 && held_at_answer && store_retired >= 0 && store_retired < answered &&
           getm_offered > answered;
  }

  std::string text(uint64_t shared) const {
    return "X " + hexText(shared) + ", store retired in " + cycleText(store_retired) + ", SNOOP_INV X answered in " +
           cycleText(answered) + " with " + (held_at_answer ? "a request held" : "no request held") +
           ", ready rose in " + cycleText(released) + ", GetM offered in " + cycleText(getm_offered) +
           " with holds_shared " + (getm_shared ? "1" : "0");
  }
};

// Variants that reached their case, and those whose GetM broke the rule
struct UpgradeTally {
  int reached = 0;
  int wrong = 0;
  std::string first_wrong;

  void add(const UpgradeWatch& watch, bool hit, const std::string& label) {
    reached += hit ? 1 : 0;
    if (watch.answered < 0 || watch.getm_offered <= watch.answered || !watch.getm_shared) {
      return;
    }
    ++wrong;
    if (first_wrong.empty()) {
      first_wrong = label + ": SNOOP_INV X answered in cycle " + std::to_string(watch.answered) +
                    ", GetM first offered in " + std::to_string(watch.getm_offered) + " with holds_shared set";
    }
  }
};

// Lines X and Z of one variant, apart from those of every other variant and seed
struct VariantLines {
  uint64_t offset;
  uint64_t shared;
  uint64_t reserved;
  std::string label;
};

VariantLines variantLines(int variant, int variants, uint64_t seed) {
  VariantLines lines;
  lines.offset = static_cast<uint64_t>(variant + seed % 4 * variants) * kVariantStride;
  lines.shared = kSharedBase + lines.offset;
  lines.reserved = kReservedBase + lines.offset;
  lines.label = "variant " + std::to_string(variant);
  return lines;
}

void startVariants(Bench& bench, const char* name, int variants) {
  bench.core().setConfig(steadyCore());
  bench.l2().setConfig(holdingL2(true));
  bench.reset(5);
  for (int i = 0; i < 200 && bench.firstReadyCycle() == 0; ++i) {
    bench.tick();
  }
  std::printf("[%s] %d variants, every GetS granted S after %lu cycles\n", name, variants,
              static_cast<unsigned long>(kL2Delay));
}

// Takes X in S, performs an LR to Z and shows SNOOP_INV Z then SNOOP_INV X as soon as the LR has
// written back, so SNOOP_INV X queues behind the LR hold. Gives the index of SNOOP_INV X.
bool queueSnoops(Bench& bench, PcPool& pcs, std::vector<ProgramOp>& program, uint64_t shared, uint64_t reserved,
                 size_t& snoop_index) {
  // Take X in S
  program = numbered({memOp(pcs.fresh(), false, shared, 8)});
  if (!bench.runProgram(program, 20000) || !bench.idleFor(40)) {
    return false;
  }

  // Reserve Z and queue both snoops
  ProgramOp lr = memOp(pcs.fresh(), false, reserved, 8);
  lr.atomic = kLr;
  program = numbered({lr});
  if (!bench.runProgram(program, 20000)) {
    return false;
  }
  snoop_index = bench.injected().size() + 1;
  ClusterSnoop snoop;
  snoop.op = SNOOP_INV;
  snoop.line_addr = reserved / kLineBytes;
  bench.injectSnoop(snoop);
  snoop.line_addr = shared / kLineBytes;
  bench.injectSnoop(snoop);
  return true;
}

// Loads of X that hit in S, the store to X, then loads to new lines. Gives the index of the store.
size_t upgradeProgram(std::vector<ProgramOp>& program, PcPool& pcs, uint64_t shared, uint64_t offset, int hits,
                      int misses, int data_delay) {
  program.clear();
  for (int i = 0; i < hits; ++i) {
    program.push_back(memOp(pcs.fresh(), false, shared, 8));
  }
  ProgramOp store = memOp(pcs.fresh(), true, shared + 0x38, 8, 0x5a5a000000000000ull + offset);
  store.data_delay = data_delay;
  program.push_back(store);
  for (int i = 0; i < misses; ++i) {
    program.push_back(memOp(pcs.fresh(), false, kMissBase + offset + static_cast<uint64_t>(i) * 0x1040, 8));
  }
  program = numbered(program);
  return static_cast<size_t>(hits);
}

// Runs the program with request ready low until release_after cycles after SNOOP_INV X is
// answered. The L2 model's failure on a GetM first offered with holds_shared set is cleared
// here, because the caller counts every such variant and fails the test at the end.
bool watchUpgrade(Bench& bench, const std::vector<ProgramOp>& program, size_t store, uint64_t shared,
                  size_t snoop_index, uint64_t release_after, const std::string& label, UpgradeWatch& watch) {
  uint64_t line = shared / kLineBytes;
  bench.core().setRetireObserver([&](const ProgramOp& op, uint64_t, uint64_t, uint64_t now) {
    if (op.seq == static_cast<int64_t>(store)) {
      watch.store_retired = static_cast<int64_t>(now);
    }
  });
  bench.l2().setConfig(holdingL2(false));
  bench.noteTouched(program);
  bench.core().setProgram(&program);

  uint64_t start = bench.now();
  while (!bench.core().done() || watch.getm_offered < 0 || watch.released < 0 || bench.now() < start + 40) {
    int64_t cycle = static_cast<int64_t>(bench.now());
    RequestCycle request = tickWatched(bench);
    if (bench.failed()) {
      if (!upgradeFailure(bench.failure())) {
        bench.core().setRetireObserver(nullptr);
        return false;
      }
      bench.clearFailure();
    }
    bool is_getm = request.valid && request.req.op == REQ_GET_M && request.req.line_addr == line;

    // Follow the snoop answer and the requests that pass the GetM
    const InjectedSnoop& inv = bench.injected()[snoop_index];
    if (watch.answered < 0 && inv.answered) {
      watch.answered = static_cast<int64_t>(inv.answer_cycle);
      watch.held_at_answer = request.valid && !request.taken && !is_getm;
    }
    if (watch.answered >= 0 && cycle > watch.answered && watch.getm_offered < 0 && request.taken && !is_getm) {
      ++watch.taken_ahead;
    }
    if (watch.getm_offered < 0 && is_getm) {
      watch.getm_offered = cycle;
      watch.getm_shared = request.req.holds_shared;
    }

    // Release request ready
    if (watch.released < 0 && watch.answered >= 0 && cycle >= watch.answered + static_cast<int64_t>(release_after)) {
      watch.released = cycle;
      bench.l2().setConfig(holdingL2(true));
    }
    if (bench.now() > start + 3000) {
      bench.core().setRetireObserver(nullptr);
      bench.fail(label + ": not done within 3000 cycles");
      return false;
    }
  }
  bench.core().setRetireObserver(nullptr);
  bench.l2().setConfig(holdingL2(true));
  return bench.idleFor(100);
}

// Program and timing of one variant
struct VariantSetup {
  int hits = 0;
  int misses = kMisses;
  int data_delay = -1;
  int lead = 0;
  uint64_t release_after = 1;
  bool hold_from_lr = false;
};

bool runVariant(Bench& bench, PcPool& pcs, std::vector<ProgramOp>& program, const VariantLines& lines,
                const VariantSetup& setup, UpgradeWatch& watch) {
  size_t snoop_index = 0;
  if (!queueSnoops(bench, pcs, program, lines.shared, lines.reserved, snoop_index)) {
    return false;
  }
  if (setup.hold_from_lr) {
    bench.l2().setConfig(holdingL2(false));
  }
  for (int i = 0; i < 2 + setup.lead; ++i) {
    bench.tick();
  }
  size_t store = upgradeProgram(program, pcs, lines.shared, lines.offset, setup.hits, setup.misses, setup.data_delay);
  return watchUpgrade(bench, program, store, lines.shared, snoop_index, setup.release_after, lines.label, watch);
}

bool finishVariants(Bench& bench, const char* name, int variants, const UpgradeTally& tally, const std::string& what) {
  std::printf("[%s] %d of %d variants reached %s, %d offered it with holds_shared set\n", name, tally.reached,
              variants, what.c_str(), tally.wrong);
  if (!finishRun(bench)) {
    return false;
  }
  check(bench, tally.wrong == 0, name,
        std::to_string(tally.wrong) + " of " + std::to_string(variants) + " variants broke the rule, first " +
            tally.first_wrong);
  return check(bench, tally.reached > 0, name, "never reached: " + what);
}

// Runs every variant on lines of its own, prints each and fails the test on a GetM offered with
// holds_shared set or when no variant reached the case
bool sweepVariants(Bench& bench, const char* name, int variants, uint64_t seed, const std::string& what,
                   const std::function<VariantSetup(int)>& setup_of,
                   const std::function<bool(const UpgradeWatch&)>& reached,
                   const std::function<std::string(const VariantSetup&, const UpgradeWatch&, uint64_t)>& describe) {
  startVariants(bench, name, variants);

  // Static because the core model keeps a pointer to the program it last ran
  static std::vector<ProgramOp> program;
  PcPool pcs;
  UpgradeTally tally;
  for (int variant = 0; variant < variants && !bench.failed(); ++variant) {
    VariantLines lines = variantLines(variant, variants, seed);
    VariantSetup setup = setup_of(variant);
    UpgradeWatch watch;
    if (!runVariant(bench, pcs, program, lines, setup, watch)) {
      return false;
    }

    bool hit = reached(watch);
    tally.add(watch, hit, lines.label);
    std::printf("[%s] %s: %s%s\n", name, lines.label.c_str(), describe(setup, watch, lines.shared).c_str(),
                hit ? ", reached" : "");
    std::fflush(stdout);
  }
  return finishVariants(bench, name, variants, tally, what);
}

// Each variant takes line X in S and performs an LR to line Z. SNOOP_INV Z waits behind the LR hold
// and SNOOP_INV X queues behind it. A store to X and loads to new lines follow while the L2 holds
// request ready low, so that a GetS waits on the port and the store's GetM waits behind it inside the
// LSU. Ready rises a few cycles after SNOOP_INV X is answered, so the GetM is first offered after the
// S copy is gone and must carry holds_shared clear. The L2 model checks the bit; the variants move
// the start of the store and the cycle in which ready rises.
bool testUpgradeAfterInv(Bench& bench, const TestOptions& options) {
  auto setup_of = [](int variant) {
    VariantSetup setup;
    setup.lead = 16 * (variant / 8);
    setup.release_after = 1 + static_cast<uint64_t>(variant % 8);
    return setup;
  };

  // Count a GetM that waited behind a held request at the snoop response
  auto reached = [](const UpgradeWatch& watch) { return watch.waitedAtAnswer(); };
  auto describe = [](const VariantSetup&, const UpgradeWatch& watch, uint64_t shared) { return watch.text(shared); };
  return sweepVariants(bench, "upgrade_after_inv", kVariants, options.seed,
                       "a GetM waiting behind a held request at the snoop response", setup_of, reached, describe);
}

// As upgrade_after_inv, but request ready is low from the LR writeback and the store's data comes
// late, so two GetS fill the port register and the skid before the GetM is asked for. The delay is
// needed because an upgrade evicts nothing and leaves its MSHR ahead of misses that are still
// choosing victims. A variant reaches the case when at least two other requests are taken after
// SNOOP_INV X is answered and before the GetM is first offered. The variants move the loads of X
// ahead of the store, the misses behind it, the store data and the cycle in which ready rises.
bool testUpgradeInvDeepWait(Bench& bench, const TestOptions& options) {
  auto setup_of = [](int variant) {
    VariantSetup setup;
    setup.hits = variant % kHitsAhead;
    setup.misses = kMissesBehind[variant / kHitsAhead % kMissChoices];
    setup.data_delay = kDataDelays[variant / (kHitsAhead * kMissChoices) % kDelayChoices];
    setup.release_after = kReleaseAfter[variant / (kHitsAhead * kMissChoices * kDelayChoices)];
    setup.hold_from_lr = true;
    return setup;
  };

  // Count a GetM that waited behind both the port register and the skid
  auto reached = [](const UpgradeWatch& watch) { return watch.waitedAtAnswer() && watch.taken_ahead >= 2; };
  auto describe = [](const VariantSetup& setup, const UpgradeWatch& watch, uint64_t shared) {
    return "hits ahead " + std::to_string(setup.hits) + ", misses behind " + std::to_string(setup.misses) +
           ", data after " + std::to_string(setup.data_delay) + " cycles, " + watch.text(shared) + ", " +
           std::to_string(watch.taken_ahead) + " taken ahead of it";
  };
  return sweepVariants(bench, "upgrade_inv_deep_wait", kDeepVariants, options.seed,
                       "a GetM waiting behind the port register and the skid at the snoop response", setup_of,
                       reached, describe);
}

}  // namespace

const std::vector<TestEntry>& upgradeInvTests() {
  static const std::vector<TestEntry> tests = {
      {"upgrade_after_inv", testUpgradeAfterInv},
      {"upgrade_inv_deep_wait", testUpgradeInvDeepWait},
  };
  return tests;
}

}  // namespace rdl
