// Round helpers of the load pipe tests
#pragma once

#include <algorithm>
#include <cstdio>
#include <functional>
#include <string>
#include <type_traits>
#include <utility>
#include <vector>

#include "port_rig.h"

namespace rdl {

// A core model with ProgramOp::addr_slot places each op on the slot it asks for. Without it the core
// model picks a random free slot, and placeRound repeats a round until the slots come out as asked.
template <typename Op, typename = void>
struct HasAddrSlot : std::false_type {};

template <typename Op>
struct HasAddrSlot<Op, std::void_t<decltype(std::declval<Op&>().addr_slot)>> : std::true_type {};

template <typename Op>
void pinSlot(Op& op, int slot) {
  if constexpr (HasAddrSlot<Op>::value) {
    op.addr_slot = slot;
  } else {
    (void)op;
    (void)slot;
  }
}

inline constexpr int kMshrs = 8;
inline constexpr int64_t kHitLatency = 4;
inline constexpr uint64_t kFreshBase = 0xA4000000ull;

// Age orders of three loads: entry a is the slot of the load of age a
inline constexpr int kAgeOrders[6][3] = {{0, 1, 2}, {0, 2, 1}, {1, 0, 2}, {1, 2, 0}, {2, 0, 1}, {2, 1, 0}};

// Line never touched before, one per call
inline uint64_t freshLine() {
  static uint64_t next = kFreshBase;
  uint64_t line = next;
  next += 64 * 67;
  return line;
}

// Ops of one round and the address slot each should take (-1 for any)
struct Round {
  std::vector<ProgramOp> program;
  std::vector<int> slots;

  void add(ProgramOp op, int slot, int delay) {
    pinSlot(op, slot);
    op.addr_delay = delay;
    program.push_back(op);
    slots.push_back(slot);
  }

  void load(PcPool& pcs, uint64_t va, int size, int slot, int delay) {
    add(memOp(pcs.fresh(), false, va, size), slot, delay);
  }

  void other(const ProgramOp& op) {
    program.push_back(op);
    slots.push_back(-1);
  }

  Round& done() {
    program = numbered(program);
    return *this;
  }
};

// Cluster and walker port transfers of one cycle
struct PortEvents {
  bool get = false;
  bool put = false;
  uint64_t line = 0;
  bool grant_done = false;
  bool walk = false;
  uint64_t walk_vpn = 0;
  bool walk_resp = false;
};

// Outputs are read before the edge and inputs after it, as in the port tracker
inline PortEvents trackedTick(Bench& bench, PortTracker& tracker) {
  Vrdl_top& top = bench.top();
  bool req_valid = top.lsu_l2_req_valid_o;
  ClusterReq req = unpackClusterReq(fromPort(top.lsu_l2_req_o, ClusterReq::kWidth));
  bool resp_ready = top.lsu_l2_resp_ready_o;
  bool walk_valid = top.lsu_ptw_req_valid_o;
  WalkReq walk = unpackWalkReq(fromPort(top.lsu_ptw_req_o, WalkReq::kWidth));
  tracker.tick();

  PortEvents events;
  bool taken = req_valid && top.l2_lsu_req_ready_i;
  events.get = taken && req.op != REQ_PUT_M;
  events.put = taken && req.op == REQ_PUT_M && req.beat == 0;
  events.line = req.line_addr;
  if (top.l2_lsu_resp_valid_i && resp_ready) {
    Bits resp = fromPort(top.l2_lsu_resp_i, ClusterResp::kWidth);
    Unpacker fields(resp);
    uint8_t op = static_cast<uint8_t>(fields.field(3));
    fields.field(kTxnIdWidth);
    uint8_t beat = static_cast<uint8_t>(fields.field(1));
    events.grant_done = op != RESP_PUT_ACK && (op == RESP_GRANT_M_CLEAN || beat == 1);
  }
  events.walk = walk_valid && top.ptw_lsu_req_ready_i;
  events.walk_vpn = walk.vpn;
  events.walk_resp = top.ptw_lsu_resp_valid_i;
  return events;
}

inline bool runEvents(Bench& bench, PortTracker& tracker, const std::vector<ProgramOp>& program, uint64_t max_cycles,
               const std::function<void(const PortEvents&, const PortTracker&)>& watch) {
  bench.noteTouched(program);
  bench.core().setProgram(&program);
  uint64_t start = bench.now();
  while (!bench.core().done() && !bench.failed()) {
    PortEvents events = trackedTick(bench, tracker);
    if (watch) {
      watch(events, tracker);
    }
    if (bench.now() - start > max_cycles) {
      bench.fail("cycle limit of " + std::to_string(max_cycles) + " reached");
    }
  }
  return !bench.failed();
}

inline const Pass* lastPass(const PortTracker& tracker, size_t prog) {
  std::vector<const Pass*> passes = tracker.passes(prog);
  return passes.empty() ? nullptr : passes.back();
}

// Every load of the round retired the value program order gives
inline bool checkValues(Bench& bench, const PortTracker& tracker, const std::vector<ProgramOp>& program, const Memory& image,
                 const std::string& label) {
  // Loads behind a writing atomic are left to the core model, because the program-order helper applies
  // plain stores only
  bool atomic_seen = false;
  for (size_t i = 0; i < program.size(); ++i) {
    atomic_seen = atomic_seen || (program[i].atomic != kPlain && program[i].writes());
    if (!program[i].reads() || program[i].atomic != kPlain || atomic_seen) {
      continue;
    }
    const Pass* pass = lastPass(tracker, i);
    if (!check(bench, pass != nullptr && pass->retire_cycle >= 0, label, "op " + std::to_string(i) + " never retired")) {
      return false;
    }
    uint64_t expected = modelLoad(image, program, i);
    check(bench, pass->wb_data == expected, label,
          "op " + std::to_string(i) + " retired " + hexText(pass->wb_data) + ", program order gives " +
              hexText(expected));
  }
  return !bench.failed();
}

// Translated runs: the core model checks every value through the translation, so only the end of each op is required
inline bool checkRetired(Bench& bench, const PortTracker& tracker, size_t count, const std::string& label) {
  for (size_t i = 0; i < count; ++i) {
    // A faulting op writes back and is flushed by its trap instead
    const Pass* pass = lastPass(tracker, i);
    bool trapped = pass != nullptr && pass->wb_cycle >= 0 && pass->flush_cycle >= 0;
    check(bench, pass != nullptr && (pass->retire_cycle >= 0 || trapped), label,
          "op " + std::to_string(i) + " neither retired nor trapped");
  }
  return !bench.failed();
}

// Whether every op of the round went out on its slot, exactly its delay after its dispatch
inline bool placed(const PortTracker& tracker, const Round& round) {
  for (size_t i = 0; i < round.program.size(); ++i) {
    std::vector<const Pass*> passes = tracker.passes(i);
    if (passes.empty()) {
      return false;
    }
    const Pass& pass = *passes.front();
    int delay = round.program[i].addr_delay;
    if ((delay >= 0 && pass.addr_cycle != pass.dispatch_cycle + delay) ||
        (round.slots[i] >= 0 && pass.addr_slot != round.slots[i])) {
      return false;
    }
  }
  return true;
}

// The core model picks a random free slot for each address, so a round is repeated until every op went
// out on the slot it asks for. Every attempt is checked for values; the round's own checks run on the
// attempt that was placed.
struct Attempt {
  std::function<Round()> build;
  std::function<void(const PortEvents&, const PortTracker&)> watch;
  std::function<void(const PortTracker&, const Round&)> judge;
  bool check_values = true;
  uint64_t idle = 8;
  uint64_t limit = 8000;
};

inline constexpr int kAttempts = 80;

inline bool placeRound(Bench& bench, const std::string& label, const Attempt& attempt, int* tries = nullptr) {
  for (int count = 1; count <= kAttempts; ++count) {
    Round round = attempt.build();
    Memory image = bench.ref().memory();
    PortTracker tracker(bench, round.program);
    if (!runEvents(bench, tracker, round.program, attempt.limit, attempt.watch) || !bench.idleFor(attempt.idle)) {
      return false;
    }
    if (attempt.check_values && !checkValues(bench, tracker, round.program, image, label)) {
      return false;
    }
    if (!attempt.check_values && !checkRetired(bench, tracker, round.program.size(), label)) {
      return false;
    }
    if (placed(tracker, round)) {
      if (tries != nullptr) {
        *tries += count;
      }
      attempt.judge(tracker, round);
      return !bench.failed();
    }
  }
  bench.fail(label + ": no attempt of " + std::to_string(kAttempts) + " went out on the slots and cycles it asks for");
  return false;
}

// Steady core that spreads addresses over the slots at random
inline CoreConfig placingCore(bool speculative) {
  CoreConfig core = steadyCore();
  core.oldest_first = false;
  core.speculative_loads = speculative;
  return core;
}

inline void startQuietCore(Bench& bench, const char* name, double shared) {
  bench.core().setConfig(placingCore(false));
  bench.l2().setConfig(slowMissL2(shared));
  bench.reset(5);
  for (int i = 0; i < 200 && bench.firstReadyCycle() == 0; ++i) {
    bench.tick();
  }
  std::printf("[%s] conservative mode, misses take 30 cycles\n", name);
}

inline std::string orderText(const int* order) {
  return std::to_string(order[0]) + std::to_string(order[1]) + std::to_string(order[2]);
}

// Translated tests (tests_pipe2_xlate.cpp)
bool testPipe2DtlbMiss(Bench& bench, const TestOptions& options);
bool testPipe2SplitPages(Bench& bench, const TestOptions& options);

}  // namespace rdl
