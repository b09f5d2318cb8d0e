// Upgrade waiting inside the request port while a SNOOP_INV takes its S copy
#include <cstdio>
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

// Each variant takes line X in S and performs an LR to line Z. SNOOP_INV Z waits behind the LR hold
// and SNOOP_INV X queues behind it. A store to X and loads to new lines follow while the L2 holds
// request ready low, so that a GetS waits on the port and the store's GetM waits behind it inside the
// LSU. Ready rises a few cycles after SNOOP_INV X is answered, so the GetM is first offered after the
// S copy is gone and must carry holds_shared clear. The L2 model checks the bit; the variants move
// the start of the store and the cycle in which ready rises.
bool testUpgradeAfterInv(Bench& bench, const TestOptions& options) {
  const char* name = "upgrade_after_inv";
  CoreConfig core = steadyCore();
  bench.core().setConfig(core);
  bench.l2().setConfig(holdingL2(true));
  bench.reset(5);
  for (int i = 0; i < 200 && bench.firstReadyCycle() == 0; ++i) {
    bench.tick();
  }
  std::printf("[%s] %d variants, every GetS granted S after %lu cycles\n", name, kVariants,
              static_cast<unsigned long>(kL2Delay));

  // Static because the core model keeps a pointer to the program it last ran
  static std::vector<ProgramOp> program;
  PcPool pcs;
  int reached = 0;
  int wrong = 0;
  std::string first_wrong;
  for (int variant = 0; variant < kVariants && !bench.failed(); ++variant) {
    uint64_t offset = static_cast<uint64_t>(variant + options.seed % 4 * kVariants) * kVariantStride;
    uint64_t shared = kSharedBase + offset;
    uint64_t reserved = kReservedBase + offset;
    int lead = 16 * (variant / 8);
    uint64_t release_after = 1 + static_cast<uint64_t>(variant % 8);
    std::string label = "variant " + std::to_string(variant);

    // Take X in S
    program = numbered({memOp(pcs.fresh(), false, shared, 8)});
    if (!bench.runProgram(program, 20000) || !bench.idleFor(40)) {
      return false;
    }

    // LR to Z, then both snoops as soon as it has written back
    ProgramOp lr = memOp(pcs.fresh(), false, reserved, 8);
    lr.atomic = kLr;
    program = numbered({lr});
    if (!bench.runProgram(program, 20000)) {
      return false;
    }
    size_t first_snoop = bench.injected().size();
    ClusterSnoop snoop;
    snoop.op = SNOOP_INV;
    snoop.line_addr = reserved / kLineBytes;
    bench.injectSnoop(snoop);
    snoop.line_addr = shared / kLineBytes;
    bench.injectSnoop(snoop);
    for (int i = 0; i < 2 + lead; ++i) {
      bench.tick();
    }

    // The store ahead of loads to new lines, with request ready held low
    program.clear();
    program.push_back(memOp(pcs.fresh(), true, shared + 0x38, 8, 0x5a5a000000000000ull + offset));
    for (int i = 0; i < kMisses; ++i) {
      program.push_back(memOp(pcs.fresh(), false, kMissBase + offset + static_cast<uint64_t>(i) * 0x1040, 8));
    }
    program = numbered(program);
    size_t store = 0;
    int64_t store_retired = -1;
    bench.core().setRetireObserver([&](const ProgramOp& op, uint64_t, uint64_t, uint64_t now) {
      if (op.seq == static_cast<int64_t>(store)) {
        store_retired = static_cast<int64_t>(now);
      }
    });
    bench.l2().setConfig(holdingL2(false));
    bench.noteTouched(program);
    bench.core().setProgram(&program);

    int64_t answered = -1;
    int64_t released = -1;
    int64_t getm_offered = -1;
    bool getm_shared = false;
    bool held_at_answer = false;
    uint64_t start = bench.now();
    while (!bench.core().done() || getm_offered < 0 || released < 0 || bench.now() < start + 40) {
      int64_t cycle = static_cast<int64_t>(bench.now());
      RequestCycle request = tickWatched(bench);
      if (bench.failed()) {
        if (!upgradeFailure(bench.failure())) {
          bench.core().setRetireObserver(nullptr);
          return false;
        }
        bench.clearFailure();
      }
      const InjectedSnoop& inv = bench.injected()[first_snoop + 1];
      if (answered < 0 && inv.answered) {
        answered = static_cast<int64_t>(inv.answer_cycle);
        held_at_answer = request.valid && !request.taken &&
                         !(request.req.op == REQ_GET_M && request.req.line_addr == shared / kLineBytes);
      }
      if (getm_offered < 0 && request.valid && request.req.op == REQ_GET_M &&
          request.req.line_addr == shared / kLineBytes) {
        getm_offered = cycle;
        getm_shared = request.req.holds_shared;
      }
      if (released < 0 && answered >= 0 && cycle >= answered + static_cast<int64_t>(release_after)) {
        released = cycle;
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
    if (!bench.idleFor(100)) {
      return false;
    }

    // The GetM waited behind a held request while the snoop was answered, and was offered only after it
    bool hit = answered >= 0 && held_at_answer && store_retired >= 0 && store_retired < answered &&
               getm_offered > answered;
    reached += hit ? 1 : 0;
    bool bad = getm_offered > answered && answered >= 0 && getm_shared;
    if (bad) {
      ++wrong;
      if (first_wrong.empty()) {
        first_wrong = label + ": SNOOP_INV X answered in cycle " + std::to_string(answered) + ", GetM first offered in " +
                      std::to_string(getm_offered) + " with holds_shared set";
      }
    }
    std::printf("[%s] %s: X %s, store retired in %s, SNOOP_INV X answered in %s with %s, ready rose in %s, GetM "
                "offered in %s with holds_shared %d%s\n",
                name, label.c_str(), hexText(shared).c_str(), cycleText(store_retired).c_str(),
                cycleText(answered).c_str(), held_at_answer ? "a request held" : "no request held",
                cycleText(released).c_str(), cycleText(getm_offered).c_str(), getm_shared ? 1 : 0,
                hit ? ", reached" : "");
  }
  std::printf("[%s] %d of %d variants reached a GetM waiting behind a held request at the snoop response, %d "
              "offered it with holds_shared set\n",
              name, reached, kVariants, wrong);
  if (!finishRun(bench)) {
    return false;
  }
  check(bench, wrong == 0, name,
        std::to_string(wrong) + " of " + std::to_string(kVariants) + " variants broke the rule, first " + first_wrong);
  return check(bench, reached > 0, name, "never reached: a GetM waiting behind a held request at the snoop response");
}

}  // namespace

const std::vector<TestEntry>& upgradeInvTests() {
  static const std::vector<TestEntry> tests = {
      {"upgrade_after_inv", testUpgradeAfterInv},
  };
  return tests;
}

}  // namespace rdl
