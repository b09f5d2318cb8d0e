// Cluster tests
#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <sstream>

#include "cluster_bench.h"
#include "cluster_common.h"
#include "cluster_litmus.h"
#include "tests.h"

namespace rdl {

namespace {

constexpr uint64_t kPrivateBase = 0x90000000ull;

// Start spacing of litmus threads run one after another, longer than a thread with two misses takes
// on the busy L2 model
constexpr uint64_t kSerialGap = 250;

bool randomCluster(ClusterBench& bench, const SharedMix& mix, int count, const CoreConfig& core,
                   const L2Config& l2, bool private_lines, int min_snoops) {
  startCluster(bench, core, l2);
  std::set<int> sets;
  std::vector<std::vector<ProgramOp>> programs(bench.cores());
  for (int index = 0; index < bench.cores(); ++index) {
    SharedMix own = mix;
    if (private_lines) {
      for (uint64_t& line : own.lines) {
        line += kPrivateBase - kSharedBase + static_cast<uint64_t>(index) * 0x100000ull;
      }
    }
    programs[index] = sharedProgram(bench, index, own, count, sets);
  }
  std::printf("[%s] %d cores, %d ops each over %zu lines%s\n", bench.name().c_str(), bench.cores(), count,
              mix.lines.size(), private_lines ? " of their own" : " shared by all");
  std::fflush(stdout);
  if (!runAndCheck(bench, programs, core, sets)) {
    return false;
  }
  return reached(bench, bench.l2().snoopCount() >= static_cast<uint64_t>(min_snoops),
                 std::to_string(min_snoops) + " snoops");
}

bool testPrivate(ClusterBench& bench, const TestOptions&) {
  CoreConfig core;
  core.flush_prob = 0.01;
  return randomCluster(bench, sharedLines(), 1500, core, busyL2(), true, 0);
}

bool testReadShared(ClusterBench& bench, const TestOptions&) {
  // Every GetS is granted in S and no core stores to the shared lines, so no snoop is needed
  SharedMix mix;
  mix.lines = lineRange(kSharedBase, 6, 64);
  mix.store_prob = 0.0;
  L2Config l2 = busyL2();
  l2.grant_shared_prob = 1.0;
  CoreConfig core;
  core.flush_prob = 0.01;
  return randomCluster(bench, mix, 1200, core, l2, false, 0);
}

bool testRandomShared(ClusterBench& bench, const TestOptions&) {
  CoreConfig core;
  core.flush_prob = 0.005;
  core.wrong_path_prob = 0.02;
  bench.setJunk(true);
  return randomCluster(bench, sharedLines(), 1500, core, busyL2(), false, 100);
}

bool testRandomBackpressure(ClusterBench& bench, const TestOptions&) {
  L2Config l2;
  l2.req_ready_prob = 0.3;
  l2.resp_stall_prob = 0.6;
  l2.sresp_ready_prob = 0.3;
  l2.snoop_stall_prob = 0.6;
  l2.min_delay = 4;
  l2.max_delay = 40;
  l2.grants_before_put_acks = true;
  bench.setWatchdog(20000);
  SharedMix mix = sharedLines();
  mix.doublewords = 8;
  mix.store_prob = 0.5;
  return randomCluster(bench, mix, 1000, CoreConfig(), l2, false, 50);
}

// Every core turns its load pipe on and off at random in shared traffic
bool testRandomLsuctl(ClusterBench& bench, const TestOptions&) {
  CoreConfig core;
  core.flush_prob = 0.005;
  core.load_slot_prob = 0.5;
  bench.setLsuctlToggle(0.01);
  bool ok = randomCluster(bench, sharedLines(), 1500, core, busyL2(), false, 100);
  bench.setLsuctlToggle(0.0);
  uint64_t slot_two = 0;
  for (int index = 0; index < bench.cores(); ++index) {
    slot_two += bench.issueRules(index).addrIssues(kLoadSlot);
  }
  std::printf("[%s] %lu writes of rdl_lsuctl, %lu slot 2 addresses, %lu of them with the load pipe off\n",
              bench.name().c_str(), static_cast<unsigned long>(bench.lsuctlToggles()),
              static_cast<unsigned long>(slot_two), static_cast<unsigned long>(bench.slotTwoWhileOff()));
  return ok && reached(bench, bench.lsuctlToggles() >= 40, "40 writes of rdl_lsuctl") &&
         reached(bench, bench.slotTwoWhileOff() >= 200, "200 slot 2 addresses with the load pipe off");
}

// Litmus shapes

struct LitmusRun {
  int iterations = 100;
  bool same_line_some = true;
};

// Random choices of one litmus iteration. The bench draws nothing else while a shape runs, so a shape
// can be skipped by drawing its plans alone, and the shapes after it stay those of a whole run.
struct IterationPlan {
  std::vector<int> cores;
  std::vector<uint64_t> address;
  std::vector<uint64_t> delays;
  int reader = 0;
  std::vector<std::vector<bool>> final_reads;
};

IterationPlan planIteration(std::mt19937_64& rng, int core_count, int threads, int vars) {
  IterationPlan plan;

  // Threads on random cores, variables on a few lines in two sets, sometimes one line
  std::vector<int>& cores = plan.cores;
  cores.resize(core_count);
  for (int i = 0; i < core_count; ++i) {
    cores[i] = i;
  }
  std::shuffle(cores.begin(), cores.end(), rng);
  std::vector<uint64_t>& address = plan.address;
  address.resize(vars);
  bool one_line = chance(rng, 0.25);
  uint64_t first_line = kSharedBase + (rng() % 3) * 64 + (rng() % 2) * 4096;
  for (int var = 0; var < vars; ++var) {
    uint64_t line = one_line || var == 0 ? first_line : kSharedBase + 0x200 + (rng() % 3) * 64 + (rng() % 2) * 4096;
    address[var] = line + static_cast<uint64_t>(one_line ? var : rng() % 8) * 8;
    if (var > 0 && address[var] == address[0]) {
      address[var] += 8;
    }
  }

  // Threads race within 63 cycles, or in a third of the iterations start one after another in a
  // random order, far enough apart to give the serial outcomes
  plan.delays.assign(core_count, 0);
  bool serial = chance(rng, 1.0 / 3.0);
  std::vector<int> order(threads);
  for (int thread = 0; thread < threads; ++thread) {
    order[thread] = thread;
  }
  std::shuffle(order.begin(), order.end(), rng);
  for (int thread = 0; thread < threads; ++thread) {
    plan.delays[cores[thread]] = serial ? kSerialGap * static_cast<uint64_t>(order[thread]) + rng() % 32 : rng() % 64;
  }

  // Final values, read by one core; the others read some of them too
  plan.reader = static_cast<int>(rng() % core_count);
  plan.final_reads.assign(core_count, std::vector<bool>(vars, false));
  for (int core = 0; core < core_count; ++core) {
    for (int var = 0; var < vars; ++var) {
      plan.final_reads[core][var] = core == plan.reader || chance(rng, 0.3);
    }
  }
  return plan;
}

// Draw what the iterations of a shape would draw, without running them
void skipShape(ClusterBench& bench, const LitmusShape& shape, int iterations) {
  for (int iteration = 0; iteration < iterations; ++iteration) {
    planIteration(bench.rng(), bench.cores(), static_cast<int>(shape.threads.size()), shape.vars);
  }
}

bool runShape(ClusterBench& bench, const LitmusShape& shape, const LitmusModel& model, int iterations,
              std::map<uint64_t, uint16_t>& current, std::map<LitmusOutcome, int>& seen) {
  const auto& events = model.events();
  int threads = static_cast<int>(shape.threads.size());
  std::map<std::pair<int, int64_t>, uint64_t> values;
  bench.setRetireHook([&values](int core, const ProgramOp& op, uint64_t value, uint64_t) {
    values[{core, op.seq}] = value;
  });

  for (int iteration = 0; iteration < iterations && !bench.failed(); ++iteration) {
    IterationPlan plan = planIteration(bench.rng(), bench.cores(), threads, shape.vars);
    const std::vector<int>& cores = plan.cores;
    const std::vector<uint64_t>& address = plan.address;

    // Programs, with the store id of each store event
    std::vector<std::vector<ProgramOp>> programs(bench.cores());
    std::vector<std::pair<int, int64_t>> where(events.size());
    std::vector<uint16_t> ids(events.size(), 0);
    for (size_t e = 0; e < events.size(); ++e) {
      const auto& event = events[e];
      int core = cores[event.thread];
      uint64_t at = address[event.op.var];
      ProgramOp op = event.op.writes() ? bench.store(core, at) : bench.load(core, at);
      if (event.op.kind == LitmusOp::kFence) {
        op.atomic = kFence;
        op.fence_pred = event.op.pred;
        op.fence_succ = event.op.succ;
        op.base = 0;
        op.offset = 0;
      } else if (event.op.kind != LitmusOp::kLoad && event.op.kind != LitmusOp::kStore) {
        op.is_store = false;
        op.atomic = event.op.kind == LitmusOp::kAmo ? kAmo : event.op.kind == LitmusOp::kLr ? kLr : kSc;
        op.amo = AMO_SWAP;
        op.aq = event.op.aq;
        op.rl = event.op.rl;
      }
      ids[e] = static_cast<uint16_t>(op.value);
      where[e] = {core, op.seq};
      programs[core].push_back(op);
    }
    std::vector<const std::vector<ProgramOp>*> pointers(bench.cores(), nullptr);
    for (int thread = 0; thread < threads; ++thread) {
      pointers[cores[thread]] = &programs[cores[thread]];
    }
    if (!bench.run(pointers, 200000, plan.delays) || !bench.quiesce(24)) {
      break;
    }

    // Read the final values
    std::vector<std::vector<ProgramOp>> finals(bench.cores());
    int reader = plan.reader;
    std::vector<int64_t> final_seq(shape.vars);
    for (int core = 0; core < bench.cores(); ++core) {
      for (int var = 0; var < shape.vars; ++var) {
        if (plan.final_reads[core][var]) {
          finals[core].push_back(bench.load(core, address[var]));
        }
        if (core == reader) {
          final_seq[var] = finals[core].back().seq;
        }
      }
    }
    std::vector<const std::vector<ProgramOp>*> final_pointers;
    for (auto& program : finals) {
      final_pointers.push_back(&program);
    }
    if (!bench.run(final_pointers, 200000)) {
      break;
    }

    // Name each value by the store, AMO or SC that wrote it
    auto source = [&](int var, uint64_t value, std::string& problem) {
      auto id = static_cast<uint16_t>(value);
      std::string at = std::to_string(id) + " at " + std::to_string(address[var]);
      if (value != ClusterChecker::storeValue(id)) {
        std::ostringstream text;
        text << "value 0x" << std::hex << value << " at " << std::dec << address[var] << " is not the data of one store";
        problem = text.str();
        return -1;
      }
      for (size_t e = 0; e < events.size(); ++e) {
        if (!events[e].op.writes() || events[e].op.var != var || ids[e] != id) {
          continue;
        }

        // A failed SC writes nothing, so its data must never be read
        auto result = values.find(where[e]);
        if (events[e].op.kind == LitmusOp::kSc && (result == values.end() || result->second != 0)) {
          problem = "value " + at + " is the data of the SC of thread " + std::to_string(events[e].thread) +
                    " op " + std::to_string(events[e].index) + ", which did not succeed";
        }
        return static_cast<int>(e);
      }
      if (id != current[address[var]]) {
        problem = "value " + at + " is neither the initial value " + std::to_string(current[address[var]]) +
                  " nor a store of this iteration";
      }
      return -1;
    };
    LitmusOutcome outcome;
    std::string problem;
    for (int load : model.loads()) {
      outcome.push_back(source(events[load].op.var, values[where[load]], problem));
    }
    for (int sc : model.conditionals()) {
      outcome.push_back(values[where[sc]] == 0 ? 1 : 0);
    }
    for (int var = 0; var < shape.vars; ++var) {
      uint64_t value = values[{reader, final_seq[var]}];
      outcome.push_back(source(var, value, problem));
      current[address[var]] = static_cast<uint16_t>(value);
    }
    if (!problem.empty()) {
      bench.fail(shape.name + " iteration " + std::to_string(iteration) + ": " + problem);
      break;
    }
    if (!model.allowed(outcome)) {
      bench.fail(shape.name + " iteration " + std::to_string(iteration) + ": outcome " + model.format(outcome) +
                 " is not allowed by RVWMO");
      break;
    }
    ++seen[outcome];
    if ((iteration + 1) % 50 == 0) {
      std::printf("[%s] %s: %d iterations, %zu of %zu allowed outcomes seen\n", bench.name().c_str(),
                  shape.name.c_str(), iteration + 1, seen.size(), model.outcomes().size());
      std::fflush(stdout);
    }
  }
  bench.setRetireHook(nullptr);
  return !bench.failed();
}

void printOutcomes(ClusterBench& bench, const LitmusShape& shape, const LitmusModel& model,
                   const std::map<LitmusOutcome, int>& seen) {
  std::printf("[%s] %s outcomes (%zu allowed):\n", bench.name().c_str(), shape.name.c_str(), model.outcomes().size());
  for (const auto& entry : seen) {
    std::printf("[%s]   %6d  %s\n", bench.name().c_str(), entry.second, model.format(entry.first).c_str());
  }
  std::fflush(stdout);
}

// Prints how many serial, interleaved and relaxed outcomes a shape showed, and returns the cover
// requirement it missed, if any
std::string litmusCover(ClusterBench& bench, const LitmusShape& shape, const LitmusModel& model,
                        const std::map<LitmusOutcome, int>& seen, bool every_serial, bool relaxed_required) {
  size_t serial = 0;
  size_t interleaved = 0;
  int relaxed = 0;
  for (const auto& entry : seen) {
    serial += model.serialOutcomes().count(entry.first);
    interleaved += model.interleavedOutcomes().count(entry.first);
    relaxed += model.interleavedOutcomes().count(entry.first) == 0 ? entry.second : 0;
  }
  std::printf("[%s] %s cover: %zu of %zu serial outcomes, %zu of %zu interleaved outcomes, %d iterations with a "
              "relaxed outcome\n",
              bench.name().c_str(), shape.name.c_str(), serial, model.serialOutcomes().size(), interleaved,
              model.interleavedOutcomes().size(), relaxed);
  std::fflush(stdout);
  size_t needed = every_serial ? model.serialOutcomes().size() : std::min<size_t>(2, model.serialOutcomes().size());
  if (serial < needed) {
    return shape.name + ": " + std::to_string(needed) + " serial outcomes, " + std::to_string(serial) + " seen";
  }
  if (relaxed_required && relaxed == 0) {
    return shape.name + ": an outcome that no interleaving gives";
  }
  return "";
}

CoreConfig litmusCore() {
  CoreConfig core;
  core.dispatch_stall_prob = 0.2;
  core.addr_delay_max = 8;
  core.data_delay_max = 8;
  return core;
}

L2Config litmusL2() {
  L2Config l2 = busyL2();
  l2.grant_shared_prob = 0.5;
  return l2;
}

// Sweeps the sets of every litmus location and checks the cover of the shapes
bool sweepLitmus(ClusterBench& bench, const std::map<uint64_t, uint16_t>& current, const std::string& missed) {
  std::set<int> sets;
  for (const auto& entry : current) {
    sets.insert(setOf(entry.first));
  }
  return bench.sweepAndCheck(sets) && reached(bench, missed.empty(), missed);
}

// Runs shapes one after another, then sweeps and checks the cover of all of them
bool runShapes(ClusterBench& bench, int count, int iterations, bool announce,
               const std::function<LitmusShape(int)>& shapeAt) {
  std::map<uint64_t, uint16_t> current;
  std::string missed;
  for (int index = 0; index < count; ++index) {
    LitmusShape shape = shapeAt(index);
    LitmusModel model(shape);
    std::map<LitmusOutcome, int> seen;
    if (announce) {
      std::printf("[%s] %s, %d iterations, %zu outcomes allowed\n", bench.name().c_str(), shape.name.c_str(),
                  iterations, model.outcomes().size());
    }
    runShape(bench, shape, model, iterations, current, seen);
    printOutcomes(bench, shape, model, seen);
    if (bench.failed()) {
      break;
    }
    std::string text = litmusCover(bench, shape, model, seen, false, false);
    missed = missed.empty() ? text : missed;
  }
  summary(bench);
  if (bench.failed()) {
    return false;
  }
  return sweepLitmus(bench, current, missed);
}

bool litmusTest(ClusterBench& bench, const char* name, int iterations) {
  LitmusShape shape;
  std::vector<LitmusShape> candidates = litmusShapes();
  for (const auto& list : {litmusFenceShapes(), litmusAtomicShapes()}) {
    candidates.insert(candidates.end(), list.begin(), list.end());
  }
  for (const LitmusShape& candidate : candidates) {
    if (candidate.name == name) {
      shape = candidate;
    }
  }
  if (shape.threads.empty()) {
    bench.fail(std::string("no litmus shape named ") + name);
    return false;
  }
  LitmusModel model(shape);
  startCluster(bench, litmusCore(), litmusL2());
  std::printf("[%s] %s on %d cores, %d iterations, %zu outcomes allowed\n", bench.name().c_str(), name,
              bench.cores(), iterations, model.outcomes().size());
  std::map<uint64_t, uint16_t> current;
  std::map<LitmusOutcome, int> seen;
  bool ok = runShape(bench, shape, model, iterations, current, seen);
  printOutcomes(bench, shape, model, seen);
  summary(bench);
  if (!ok) {
    return false;
  }

  // Store buffering is the one relaxation the interface lets a core show, so only SB must show it
  std::string missed = litmusCover(bench, shape, model, seen, true, shape.name == "SB");
  return sweepLitmus(bench, current, missed);
}

bool testMp(ClusterBench& bench, const TestOptions&) { return litmusTest(bench, "MP", 200); }
bool testSb(ClusterBench& bench, const TestOptions&) { return litmusTest(bench, "SB", 200); }
bool testLb(ClusterBench& bench, const TestOptions&) { return litmusTest(bench, "LB", 200); }
bool testIriw(ClusterBench& bench, const TestOptions&) { return litmusTest(bench, "IRIW", 200); }
bool testWrc(ClusterBench& bench, const TestOptions&) { return litmusTest(bench, "WRC", 200); }
bool testCorr(ClusterBench& bench, const TestOptions&) { return litmusTest(bench, "CoRR", 200); }
bool testCowr(ClusterBench& bench, const TestOptions&) { return litmusTest(bench, "CoWR", 200); }
bool testCoww(ClusterBench& bench, const TestOptions&) { return litmusTest(bench, "CoWW", 200); }
bool test22w(ClusterBench& bench, const TestOptions&) { return litmusTest(bench, "2+2W", 200); }

bool testMpFences(ClusterBench& bench, const TestOptions&) { return litmusTest(bench, "MP+fences", 200); }
bool testSbFences(ClusterBench& bench, const TestOptions&) { return litmusTest(bench, "SB+fences", 200); }
bool testMpSwapRelease(ClusterBench& bench, const TestOptions&) { return litmusTest(bench, "MP+swap.rl+lr.aq", 150); }
bool testMpScRelease(ClusterBench& bench, const TestOptions&) { return litmusTest(bench, "MP+sc.rl+swap.aq", 150); }
bool testMpScAqrl(ClusterBench& bench, const TestOptions&) { return litmusTest(bench, "MP+sc.aqrl+lr.aq", 150); }
bool testSbScAqrl(ClusterBench& bench, const TestOptions&) { return litmusTest(bench, "SB+sc.aqrl", 150); }
bool testSbSwapAqrl(ClusterBench& bench, const TestOptions&) { return litmusTest(bench, "SB+swap.aqrl", 150); }

bool testLitmusFences(ClusterBench& bench, const TestOptions&) {
  startCluster(bench, litmusCore(), litmusL2());
  const std::vector<LitmusShape> shapes = litmusFenceShapes();
  return runShapes(bench, static_cast<int>(shapes.size()), 60, true, [&](int index) { return shapes[index]; });
}

// One line per thread, in program order
std::string describeShape(const LitmusShape& shape) {
  static const char* const kSets[] = {"", "w", "r", "rw"};
  std::ostringstream text;
  for (size_t thread = 0; thread < shape.threads.size(); ++thread) {
    text << (thread == 0 ? "" : " | ");
    for (size_t index = 0; index < shape.threads[thread].size(); ++index) {
      const LitmusOp& op = shape.threads[thread][index];
      const char* var = op.var == 0 ? " x" : " y";
      text << (index == 0 ? "" : "; ");
      switch (op.kind) {
        case LitmusOp::kLoad: text << "ld" << var; break;
        case LitmusOp::kStore: text << "st" << var; break;
        case LitmusOp::kFence: text << "fence " << kSets[op.pred & 3] << "," << kSets[op.succ & 3]; break;
        case LitmusOp::kAmo: text << "amoswap" << (op.aq ? ".aq" : "") << (op.rl ? ".rl" : "") << var; break;
        case LitmusOp::kLr: text << "lr" << (op.aq ? ".aq" : "") << (op.rl ? ".rl" : "") << var; break;
        case LitmusOp::kSc: text << "sc" << (op.aq ? ".aq" : "") << (op.rl ? ".rl" : "") << var; break;
      }
    }
  }
  return text.str();
}

// A run of the 20 shapes of a seed, or of the part that --shapes selects. The shapes before the part
// are drawn and skipped, so each shape is the one that a whole run with that seed would have.
bool litmusMix(ClusterBench& bench, const TestOptions& options, bool fences, bool atomics) {
  constexpr int kShapes = 20;
  constexpr int kIterations = 30;
  startCluster(bench, litmusCore(), litmusL2());
  int first = std::min(options.shape_first, kShapes);
  int count = options.shape_count == 0 ? kShapes - first : std::min(options.shape_count, kShapes - first);
  if (count <= 0) {
    bench.fail("no shapes selected of the " + std::to_string(kShapes) + " of a mix");
    return false;
  }
  std::printf("[%s] random shapes %d to %d of %d%s on %d cores, %d iterations each\n", bench.name().c_str(), first,
              first + count - 1, kShapes, atomics ? " with fences and atomics" : fences ? " with fences" : "",
              bench.cores(), kIterations);

  // Skip the shapes before the part
  for (int index = 0; index < first; ++index) {
    skipShape(bench, randomShape(bench.rng(), index, fences, atomics), kIterations);
  }
  return runShapes(bench, count, kIterations, false, [&](int index) {
    LitmusShape shape = randomShape(bench.rng(), first + index, fences, atomics);
    std::printf("[%s] %s: %s\n", bench.name().c_str(), shape.name.c_str(), describeShape(shape).c_str());
    return shape;
  });
}

bool testLitmusMix(ClusterBench& bench, const TestOptions& options) { return litmusMix(bench, options, false, false); }
bool testLitmusFenceMix(ClusterBench& bench, const TestOptions& options) {
  return litmusMix(bench, options, true, false);
}
bool testLitmusAtomicMix(ClusterBench& bench, const TestOptions& options) {
  return litmusMix(bench, options, true, true);
}

// Directed snoop tests

bool runOn(ClusterBench& bench, int core, const std::vector<ProgramOp>& program, uint64_t limit = 200000) {
  std::vector<const std::vector<ProgramOp>*> programs(bench.cores(), nullptr);
  programs[core] = &program;
  return bench.run(programs, limit);
}

ClusterReq requestShown(ClusterBench& bench, int core, bool& valid) {
  valid = bench.top(core).lsu_l2_req_valid_o;
  return unpackClusterReq(fromPort(bench.top(core).lsu_l2_req_o, ClusterReq::kWidth));
}

// Snoop and grant events of one core on one line, from the cluster ports
struct LineWatch {
  uint64_t line = ~0ull;
  int core = 0;
  uint64_t snoop_cycle = 0;
  uint64_t answer_cycle = 0;
  uint8_t answer = 0;
  bool snooped = false;
  bool answered = false;
  bool get_open = false;
  bool snooped_during_get = false;
  uint8_t get_txn = 0;
  bool get_holds_shared = false;
  bool granted = false;
  uint8_t grant_op = 0;
  uint64_t grant_cycle = 0;

  void observe(ClusterBench& bench, int index, const L2Drive& drive, const L2Sample& sample) {
    if (index != core) {
      return;
    }
    if (sample.req_valid && drive.req_ready && sample.req.line_addr == line &&
        (sample.req.op == REQ_GET_S || sample.req.op == REQ_GET_M)) {
      get_open = true;
      get_txn = sample.req.txn_id;
      get_holds_shared = sample.req.holds_shared;
    }
    if (drive.snoop_valid && sample.snoop_ready && drive.snoop.line_addr == line) {
      snooped = true;
      snoop_cycle = bench.now();
      snooped_during_get = snooped_during_get || get_open;
    }
    if (snooped && !answered && sample.sresp_valid && sample.sresp.op != SRESP_GRANT_ACK &&
        sample.sresp.line_addr == line) {
      answered = true;
      answer = sample.sresp.op;
      answer_cycle = bench.now();
    }
    if (get_open && drive.resp_valid && sample.resp_ready && drive.resp.txn_id == get_txn &&
        drive.resp.op != RESP_PUT_ACK && (drive.resp.op == RESP_GRANT_M_CLEAN || drive.resp.beat == 1)) {
      get_open = false;
      granted = true;
      grant_op = drive.resp.op;
      grant_cycle = bench.now();
    }
  }
};

// An invalidation meets a line with an upgrade in flight and a performed, unretired load to it
bool testInvMshrLoad(ClusterBench& bench, const TestOptions&) {
  L2Config l2 = quietL2();
  l2.grant_shared_prob = 1.0;
  startQuiet(bench, l2);
  const int rounds = 12;
  int reached_case = 0;
  for (int round = 0; round < rounds && !bench.failed(); ++round) {
    uint64_t line = kSharedBase + static_cast<uint64_t>(round) * 0x1040;
    uint64_t slow = kSharedBase + 0x200000 + static_cast<uint64_t>(round) * 0x1080;
    bench.l2().setLineDelay(slow / kLineBytes, 300);

    // The line in S at core 0, holding a phantom store
    uint16_t old_id = phantomStore(bench, line + 8);
    std::vector<ProgramOp> warm = {bench.load(0, line + 8)};
    if (!bench.quiesce(8) || !runOn(bench, 0, warm) || !bench.quiesce(16)) {
      break;
    }

    // A store to the line retires and upgrades while an older miss holds the performed load unretired
    std::vector<ProgramOp> program = {bench.store(0, line), bench.load(0, slow), bench.load(0, line + 8)};
    int64_t load_seq = program[2].seq;
    uint64_t old_value = ClusterChecker::storeValue(old_id);
    bool load_performed = false;
    bool injected = false;
    uint16_t new_id = 0;
    uint64_t retired_value = 0;
    uint64_t replays = bench.core(0).stats().replays;
    LineWatch watch;
    watch.line = line / kLineBytes;
    bench.setPortHook([&](int index, const L2Drive& drive, const L2Sample& sample) {
      watch.observe(bench, index, drive, sample);
    });
    bench.setRetireHook([&](int, const ProgramOp& op, uint64_t value, uint64_t) {
      if (op.seq == load_seq) {
        retired_value = value;
      }
    });
    bench.setDriveHook([&](std::vector<L2Drive>& drives) {
      const CoreSample& core = bench.coreSample(0);
      for (int slot = 0; slot < kWbSlots; ++slot) {
        load_performed = load_performed || (core.wb_valid[slot] && core.wb[slot].data == old_value);
      }
      bool valid = false;
      ClusterReq req = requestShown(bench, 0, valid);
      if (injected || !valid || req.op != REQ_GET_M || req.line_addr != line / kLineBytes) {
        return;
      }
      drives[0].req_ready = false;
      if (load_performed) {
        new_id = phantomStore(bench, line + 8);
        injected = true;
      }
    });
    bool ok = runOn(bench, 0, program) && bench.quiesce(16);
    bench.setDriveHook(nullptr);
    bench.setPortHook(nullptr);
    bench.setRetireHook(nullptr);
    if (!ok) {
      break;
    }
    bool replayed = bench.core(0).stats().replays > replays;
    bool hit = injected && watch.snooped_during_get && watch.get_holds_shared;
    std::printf("[%s] round %d: upgrade %s, snoop during it %s, grant %d, load replayed %s, retired %s\n",
                bench.name().c_str(), round, watch.get_holds_shared ? "sent" : "not sent",
                watch.snooped_during_get ? "yes" : "no", watch.grant_op, replayed ? "yes" : "no",
                retired_value == ClusterChecker::storeValue(new_id) ? "the new value" : "the old value");
    if (!hit) {
      continue;
    }
    ++reached_case;
    if (!replayed) {
      bench.fail("round " + std::to_string(round) + ": the performed load was invalidated while an older load was "
                 "unretired, and it retired without a replay");
    } else if (retired_value != ClusterChecker::storeValue(new_id)) {
      bench.fail("round " + std::to_string(round) + ": the replayed load retired " + std::to_string(retired_value) +
                 ", not the invalidating store's value");
    } else if (watch.grant_op != RESP_GRANT_M) {
      bench.fail("round " + std::to_string(round) + ": the upgrade that lost its S copy was not answered with data");
    }
  }
  if (bench.failed() || !reached(bench, reached_case >= rounds / 2, "an invalidation during an upgrade with a "
                                                                    "performed load, in half of the rounds")) {
    return false;
  }
  std::set<int> sets;
  for (int round = 0; round < rounds; ++round) {
    sets.insert(setOf(kSharedBase + static_cast<uint64_t>(round) * 0x1040));
  }
  return bench.sweepAndCheck(sets);
}

// Phantom stores to a line while core 0 streams committed stores into it
bool testSnoopDrain(ClusterBench& bench, const TestOptions&) {
  startQuiet(bench);
  std::mt19937_64& rng = bench.rng();
  const int rounds = 40;
  for (int round = 0; round < rounds && !bench.failed(); ++round) {
    uint64_t line = kSharedBase + static_cast<uint64_t>(round % 4) * 64;
    std::vector<ProgramOp> program;
    for (int i = 0; i < 12; ++i) {
      uint64_t address = line + (rng() % 4) * 8;
      program.push_back(i % 3 == 2 ? bench.load(0, line + 32 + (rng() % 4) * 8) : bench.store(0, address));
    }
    uint64_t first_retire = 0;
    uint64_t offset = rng() % 24;
    bool injected = false;
    bench.setRetireHook([&](int, const ProgramOp& op, uint64_t, uint64_t now) {
      if (op.is_store && first_retire == 0) {
        first_retire = now;
      }
    });
    bench.setDriveHook([&](std::vector<L2Drive>&) {
      if (!injected && first_retire != 0 && bench.now() >= first_retire + offset) {
        phantomStore(bench, line + 32 + (rng() % 4) * 8);
        injected = true;
      }
    });
    bool ok = runOn(bench, 0, program) && bench.quiesce(32);
    bench.setDriveHook(nullptr);
    bench.setRetireHook(nullptr);
    if (!ok) {
      break;
    }
  }
  summary(bench);
  if (bench.failed() || !reached(bench, bench.checker().stats().snoops >= rounds / 2, "a snoop in half the rounds")) {
    return false;
  }
  return bench.sweepAndCheck({0, 1, 2, 3});
}

// A snoop meets the victim entry with its PutM held, half sent, or sent and waiting for its PutAck
bool testSnoopVictim(ClusterBench& bench, const TestOptions&) {
  L2Config l2 = quietL2();
  l2.grant_shared_prob = 0.0;
  startQuiet(bench, l2);
  static const char* const kStates[] = {"PutM waiting", "PutM half sent", "PutAck pending"};
  int reached_states[3] = {0, 0, 0};
  for (int round = 0; round < 18 && !bench.failed(); ++round) {
    int state = round % 3;
    int set = 8 + round % 8;
    uint64_t line = kSharedBase + 0x40000 + static_cast<uint64_t>(set) * 64;
    std::vector<ProgramOp> dirty = {bench.store(0, line)};
    if (!runOn(bench, 0, dirty) || !bench.quiesce(16)) {
      break;
    }

    // Ten other lines of the set push the dirty line out
    std::vector<ProgramOp> evict;
    for (int way = 1; way <= 10; ++way) {
      evict.push_back(bench.load(0, line + static_cast<uint64_t>(way + round * 10) * 4096));
    }
    bool injected = false;
    bool hold = false;
    uint64_t stale_before = bench.l2().stalePutCount();
    LineWatch watch;
    watch.line = line / kLineBytes;
    bench.setPortHook([&](int index, const L2Drive& drive, const L2Sample& sample) {
      watch.observe(bench, index, drive, sample);
      if (hold && watch.answered && sample.sresp_valid && drive.sresp_ready) {
        hold = false;
      }
    });
    bench.setDriveHook([&](std::vector<L2Drive>& drives) {
      bool valid = false;
      ClusterReq req = requestShown(bench, 0, valid);
      bool put = valid && req.op == REQ_PUT_M && req.line_addr == line / kLineBytes;
      if (!injected && put && req.beat == (state == 1 ? 1 : 0)) {
        phantomStore(bench, line + 8);
        injected = true;
        hold = state != 2;
        drives[0].req_ready = false;
      }
      if (hold) {
        drives[0].req_ready = false;
      }
    });
    bool ok = runOn(bench, 0, evict) && bench.quiesce(32);
    bench.setDriveHook(nullptr);
    bench.setPortHook(nullptr);
    if (!ok) {
      break;
    }
    bool stale = bench.l2().stalePutCount() > stale_before;
    std::printf("[%s] round %d, %s: snoop %s, answer %d, stale PutM %s\n", bench.name().c_str(), round,
                kStates[state], watch.snooped ? "sent" : "not sent", watch.answer, stale ? "yes" : "no");
    if (!injected || !watch.snooped) {
      continue;
    }
    if (!watch.answered || watch.answer != SRESP_SNOOP_ACK_DATA) {
      bench.fail(std::string(kStates[state]) + ": the victim entry did not answer the snoop with its data");
    } else if (!stale) {
      bench.fail(std::string(kStates[state]) + ": the PutM after the SnpAckData was not stale");
    }
    ++reached_states[state];
  }
  for (int state = 0; state < 3 && !bench.failed(); ++state) {
    reached(bench, reached_states[state] >= 2, std::string("a snoop with ") + kStates[state] + " twice");
  }
  if (bench.failed()) {
    return false;
  }
  std::set<int> sets;
  for (int set = 8; set < 16; ++set) {
    sets.insert(set);
  }
  return bench.sweepAndCheck(sets);
}

// A snoop right after a fill meets the pin; it may wait at most 16 cycles longer than an unheld one
bool testSnoopFillPin(ClusterBench& bench, const TestOptions&) {
  L2Config l2 = quietL2();
  l2.grant_shared_prob = 0.0;
  startQuiet(bench, l2);
  uint64_t pinned_max = 0;
  uint64_t free_max = 0;
  int pinned = 0;
  for (int round = 0; round < 16 && !bench.failed(); ++round) {
    uint64_t line = kSharedBase + 0x80000 + static_cast<uint64_t>(round) * 0x1040;
    std::vector<ProgramOp> program;
    for (int i = 0; i < 4; ++i) {
      program.push_back(bench.load(0, line + static_cast<uint64_t>(i) * 8));
    }
    bool injected = false;
    LineWatch watch;
    watch.line = line / kLineBytes;
    bench.setPortHook([&](int index, const L2Drive& drive, const L2Sample& sample) {
      watch.observe(bench, index, drive, sample);
      if (!injected && watch.granted) {
        phantomStore(bench, line + 32);
        injected = true;
      }
    });
    bool ok = runOn(bench, 0, program) && bench.quiesce(32);
    bench.setPortHook(nullptr);
    if (!ok) {
      break;
    }
    if (watch.snooped && watch.answered) {
      ++pinned;
      pinned_max = std::max(pinned_max, watch.answer_cycle - watch.snoop_cycle);
    }

    // The same line, long after its fill
    LineWatch idle;
    idle.line = line / kLineBytes;
    std::vector<ProgramOp> again = {bench.load(0, line)};
    if (!runOn(bench, 0, again) || !bench.quiesce(64)) {
      break;
    }
    bench.setPortHook([&](int index, const L2Drive& drive, const L2Sample& sample) {
      idle.observe(bench, index, drive, sample);
    });
    phantomStore(bench, line + 40);
    ok = bench.quiesce(32);
    bench.setPortHook(nullptr);
    if (!ok) {
      break;
    }
    if (idle.snooped && idle.answered) {
      free_max = std::max(free_max, idle.answer_cycle - idle.snoop_cycle);
    }
  }
  if (bench.failed() || !reached(bench, pinned >= 8, "a snoop right after a fill in half the rounds")) {
    return false;
  }
  std::printf("MEASURE cluster_pinned_snoop_latency_max %lu target %lu\n", static_cast<unsigned long>(pinned_max),
              static_cast<unsigned long>(free_max + 16));
  if (pinned_max > free_max + 16) {
    bench.fail("a snoop after a fill waited " + std::to_string(pinned_max) + " cycles, an unheld one " +
               std::to_string(free_max) + ", more than the pin's 16 cycles apart");
    return false;
  }
  return bench.sweepAndCheck({0, 1, 2, 3});
}

// SnpShared takes an M line down to S, then the same core stores to it again
bool testSharedThenStore(ClusterBench& bench, const TestOptions&) {
  startQuiet(bench);
  std::mt19937_64& rng = bench.rng();
  int upgrades = 0;
  for (int round = 0; round < 20 && !bench.failed(); ++round) {
    uint64_t line = kSharedBase + static_cast<uint64_t>(round % 6) * 64;
    uint64_t address = line + (rng() % 8) * 8;
    std::vector<ProgramOp> first = {bench.store(0, address)};
    std::vector<ProgramOp> reader = {bench.load(1, address)};
    std::vector<ProgramOp> second = {bench.store(0, address), bench.load(0, address)};
    std::vector<ProgramOp> check = {bench.load(1, address)};
    std::map<std::pair<int, int64_t>, uint64_t> values;
    bench.setRetireHook([&values](int core, const ProgramOp& op, uint64_t value, uint64_t) {
      values[{core, op.seq}] = value;
    });
    LineWatch watch;
    watch.line = line / kLineBytes;
    bool ok = runOn(bench, 0, first) && bench.quiesce(16) && runOn(bench, 1, reader) && bench.quiesce(16);
    bench.setPortHook([&](int index, const L2Drive& drive, const L2Sample& sample) {
      watch.observe(bench, index, drive, sample);
    });
    ok = ok && runOn(bench, 0, second) && bench.quiesce(16) && runOn(bench, 1, check) && bench.quiesce(16);
    bench.setPortHook(nullptr);
    bench.setRetireHook(nullptr);
    if (!ok) {
      break;
    }
    upgrades += watch.get_holds_shared ? 1 : 0;
    if (values[{1, reader[0].seq}] != first[0].value) {
      bench.fail("round " + std::to_string(round) + ": core 1 did not read core 0's store after the SnpShared");
    } else if (values[{0, second[1].seq}] != second[0].value || values[{1, check[0].seq}] != second[0].value) {
      bench.fail("round " + std::to_string(round) + ": the store after the SnpShared is not seen by both cores");
    }
  }
  std::printf("[%s] %d of 20 second stores upgraded from S\n", bench.name().c_str(), upgrades);
  if (bench.failed() || !reached(bench, upgrades >= 10, "an upgrade from S after the SnpShared in half the rounds")) {
    return false;
  }
  return bench.sweepAndCheck({0, 1, 2, 3, 4, 5});
}

// Unheld snoop latency, from the snoop handshake to the first cycle its answer shows
bool testSnoopLatency(ClusterBench& bench, const TestOptions&) {
  L2Config l2 = quietL2();
  l2.grant_shared_prob = 0.5;
  startQuiet(bench, l2);
  std::mt19937_64& rng = bench.rng();
  std::vector<uint64_t> latencies;
  int dirty_without_data = 0;
  for (int round = 0; round < 32 && !bench.failed(); ++round) {
    uint64_t line = kSharedBase + 0xC0000 + static_cast<uint64_t>(round) * 64;
    bool dirty = (rng() % 2) != 0;
    std::vector<ProgramOp> fill = {dirty ? bench.store(0, line) : bench.load(0, line)};
    if (!runOn(bench, 0, fill) || !bench.quiesce(64)) {
      break;
    }
    LineWatch watch;
    watch.line = line / kLineBytes;
    bench.setPortHook([&](int index, const L2Drive& drive, const L2Sample& sample) {
      watch.observe(bench, index, drive, sample);
    });
    phantomStore(bench, line + 8);
    bool ok = bench.quiesce(32);
    bench.setPortHook(nullptr);
    if (!ok) {
      break;
    }
    if (watch.snooped && watch.answered) {
      latencies.push_back(watch.answer_cycle - watch.snoop_cycle);
      dirty_without_data += dirty && watch.answer != SRESP_SNOOP_ACK_DATA ? 1 : 0;
    }
  }
  if (bench.failed() || !reached(bench, latencies.size() >= 16, "16 answered snoops")) {
    return false;
  }
  uint64_t sum = 0;
  uint64_t most = 0;
  for (uint64_t latency : latencies) {
    sum += latency;
    most = std::max(most, latency);
  }
  std::printf("MEASURE cluster_snoop_latency_max %lu target %lu\n", static_cast<unsigned long>(most),
              static_cast<unsigned long>(kSnoopLatency));
  std::printf("MEASURE cluster_snoop_latency_mean %.2f target %lu\n",
              static_cast<double>(sum) / static_cast<double>(latencies.size()),
              static_cast<unsigned long>(kSnoopLatency));
  if (dirty_without_data > 0) {
    bench.fail(std::to_string(dirty_without_data) + " snoops of M lines were answered without data");
    return false;
  }
  for (uint64_t latency : latencies) {
    if (latency != kSnoopLatency) {
      bench.fail("an unheld snoop was answered " + std::to_string(latency) + " cycles after its transfer, not " +
                 std::to_string(kSnoopLatency));
      return false;
    }
  }
  return bench.sweepAndCheck({0, 1, 2, 3});
}

// Four cores load and store one line in tight loops; each must keep retiring
bool testLivelock(ClusterBench& bench, const TestOptions&) {
  const uint64_t bound = 3000;
  startQuiet(bench);
  uint64_t line = kSharedBase;
  std::vector<std::vector<ProgramOp>> programs(bench.cores());
  std::vector<const std::vector<ProgramOp>*> pointers;
  for (int core = 0; core < bench.cores(); ++core) {
    for (int i = 0; i < 150; ++i) {
      programs[core].push_back(bench.store(core, line + static_cast<uint64_t>(core) * 8));
      programs[core].push_back(bench.load(core, line + static_cast<uint64_t>((core + 1 + i) % 4) * 8));
    }
    pointers.push_back(&programs[core]);
  }
  uint64_t start = bench.now();
  uint64_t worst = 0;
  bench.setPortHook([&](int index, const L2Drive&, const L2Sample&) {
    const CoreModel& core = bench.core(index);
    if (core.done() || bench.failed()) {
      return;
    }
    uint64_t since = bench.now() - std::max(start, core.stats().last_retire_cycle);
    worst = std::max(worst, since);
    if (since > bound) {
      bench.fail("core " + std::to_string(index) + " retired nothing for " + std::to_string(bound) + " cycles");
    }
  });
  std::printf("[%s] four cores, 300 ops each on one line, each must retire within %lu cycles\n",
              bench.name().c_str(), static_cast<unsigned long>(bound));
  bool ok = bench.run(pointers, 400000);
  bench.setPortHook(nullptr);
  summary(bench);
  std::printf("MEASURE cluster_livelock_longest_gap %lu target %lu\n", static_cast<unsigned long>(worst),
              static_cast<unsigned long>(bound));
  uint64_t held = bench.checker().stats().held_snoops;
  std::printf("[%s] %lu snoops, %lu held past the unheld latency\n", bench.name().c_str(),
              static_cast<unsigned long>(bench.checker().stats().snoops), static_cast<unsigned long>(held));
  if (!ok) {
    return false;
  }
  return bench.quiesce(32) && bench.sweepAndCheck({0}) &&
         reached(bench, held > 0, "a snoop held past the unheld latency");
}

// Self-check of the model and the checker, without the design

bool testClusterSelfCheck(ClusterBench& bench, const TestOptions&) {
  std::vector<std::string> problems;
  auto expect = [&](bool condition, const std::string& what) {
    std::printf("[%s] %s: %s\n", bench.name().c_str(), what.c_str(), condition ? "ok" : "wrong");
    if (!condition) {
      problems.push_back(what);
    }
  };
  auto shapeNamed = [](const std::string& name) {
    for (const LitmusShape& shape : litmusShapes()) {
      if (shape.name == name) {
        return shape;
      }
    }
    return LitmusShape();
  };

  // Outcomes of the named shapes, events numbered in thread order
  LitmusModel mp(shapeNamed("MP"));
  expect(mp.allowed({1, -1, 0, 1}), "MP allows the flag without the data");
  expect(mp.outcomes().size() == 4, "MP allows all four load outcomes");
  LitmusShape mp_fenced{"MP+fences", 2, {{{LitmusOp::kStore, 0}, {LitmusOp::kFence, 0, 1, 1}, {LitmusOp::kStore, 1}},
                                         {{LitmusOp::kLoad, 1}, {LitmusOp::kFence, 0, 2, 2}, {LitmusOp::kLoad, 0}}}};
  LitmusModel mp_fence(mp_fenced);
  expect(!mp_fence.allowed({2, -1, 0, 2}), "MP with fence w,w and fence r,r forbids the flag without the data");
  expect(mp_fence.outcomes().size() == 3, "MP with fences allows the other three outcomes");
  LitmusModel sb(shapeNamed("SB"));
  expect(sb.allowed({-1, -1, 0, 2}), "SB allows both loads to read the initial value");
  LitmusShape sb_fenced{"SB+fences", 2, {{{LitmusOp::kStore, 0}, {LitmusOp::kFence, 0, 3, 3}, {LitmusOp::kLoad, 1}},
                                         {{LitmusOp::kStore, 1}, {LitmusOp::kFence, 0, 3, 3}, {LitmusOp::kLoad, 0}}}};
  expect(!LitmusModel(sb_fenced).allowed({-1, -1, 0, 3}), "SB with fence rw,rw forbids both initial values");
  LitmusModel lb(shapeNamed("LB"));
  expect(lb.allowed({3, 1, 3, 1}), "LB allows both loads to read the other store");
  LitmusModel iriw(shapeNamed("IRIW"));
  expect(iriw.allowed({0, -1, 1, -1, 0, 1}), "IRIW without fences allows the readers to disagree");
  // The interleaving model, against the known results and the RVWMO enumeration
  expect(mp.serialOutcomes().size() == 2 && mp.interleavedOutcomes().size() == 3 &&
             !mp.interleavedOutcomes().count({1, -1, 0, 1}),
         "MP runs one after another give two outcomes, interleavings three, never the flag without the data");
  expect(sb.serialOutcomes().size() == 2 && sb.interleavedOutcomes().size() == 3 &&
             !sb.interleavedOutcomes().count({-1, -1, 0, 2}),
         "SB runs one after another give two outcomes, interleavings add both stores first, never both initial");
  expect(!lb.interleavedOutcomes().count({3, 1, 3, 1}), "LB interleavings never read both other stores");
  bool nested = true;
  std::vector<LitmusShape> named = litmusShapes();
  for (const auto& list : {litmusFenceShapes(), litmusAtomicShapes()}) {
    named.insert(named.end(), list.begin(), list.end());
  }
  for (const LitmusShape& shape : named) {
    LitmusModel model(shape);
    for (const LitmusOutcome& outcome : model.serialOutcomes()) {
      nested = nested && model.interleavedOutcomes().count(outcome) != 0;
    }
    for (const LitmusOutcome& outcome : model.interleavedOutcomes()) {
      nested = nested && model.allowed(outcome);
    }
    nested = nested && !model.serialOutcomes().empty();
  }
  expect(nested, "every named shape: serial outcomes are interleavings, and interleavings are allowed by RVWMO");

  LitmusModel corr(shapeNamed("CoRR"));
  bool corr_forbids = true;
  for (const LitmusOutcome& outcome : corr.outcomes()) {
    corr_forbids = corr_forbids && !(outcome[0] >= 0 && outcome[1] < 0) && !(outcome[2] >= 0 && outcome[3] < 0);
  }
  expect(corr_forbids, "CoRR never reads a store and then the initial value");
  expect(!corr.allowed({0, 3, 3, 0, 3}), "CoRR readers may not see the two stores in opposite orders");
  LitmusModel cowr(shapeNamed("CoWR"));
  expect(!cowr.allowed({-1, -1, 2}) && !cowr.allowed({2, 0, 2}), "CoWR never reads past its own store");
  LitmusModel coww(shapeNamed("CoWW"));
  expect(!coww.allowed({-1, -1, 0}) && coww.allowed({0, 1, 1}), "CoWW ends with the second store");
  LitmusModel two_two(shapeNamed("2+2W"));
  expect(two_two.allowed({0, 2}), "2+2W without fences allows each first store to end last");

  for (const LitmusShape& fenced : litmusFenceShapes()) {
    LitmusShape plain = shapeNamed(fenced.name.substr(0, fenced.name.rfind("+fences")));
    expect(LitmusModel(fenced).outcomes().size() < LitmusModel(plain).outcomes().size(),
           fenced.name + " allows fewer outcomes than " + plain.name);
  }

  // Atomics: release and acquire, atomicity of AMOs and of LR/SC pairs
  auto atomic = [](LitmusOp::Kind kind, int var, bool aq, bool rl) {
    LitmusOp op{kind, var, 0, 0};
    op.aq = aq;
    op.rl = rl;
    return op;
  };
  LitmusShape mp_release{"MP+swap.rl+lr.aq", 2,
                         {{{LitmusOp::kStore, 0}, atomic(LitmusOp::kAmo, 1, false, true)},
                          {atomic(LitmusOp::kLr, 1, true, false), {LitmusOp::kLoad, 0}}}};
  LitmusModel release(mp_release);
  expect(!release.allowed({-1, 1, -1, 0, 1}) && release.allowed({-1, 1, 0, 0, 1}),
         "MP with amoswap.rl and lr.aq forbids the flag without the data");
  LitmusShape sb_sc{"SB+sc.aqrl", 2,
                    {{atomic(LitmusOp::kLr, 0, false, false), atomic(LitmusOp::kSc, 0, true, true), {LitmusOp::kLoad, 1}},
                     {atomic(LitmusOp::kLr, 1, false, false), atomic(LitmusOp::kSc, 1, true, true), {LitmusOp::kLoad, 0}}}};
  LitmusModel sb_aqrl(sb_sc);
  expect(!sb_aqrl.allowed({-1, -1, -1, -1, 1, 1, 1, 4}) && sb_aqrl.allowed({-1, -1, -1, -1, 1, 0, 1, -1}),
         "SB with sc.aqrl forbids both initial values when both SCs succeed");
  LitmusShape two_amos{"2AMO", 1, {{atomic(LitmusOp::kAmo, 0, false, false)}, {atomic(LitmusOp::kAmo, 0, false, false)}}};
  LitmusModel amos(two_amos);
  expect(!amos.allowed({-1, -1, 0}) && !amos.allowed({-1, -1, 1}) && amos.allowed({-1, 0, 1}),
         "two AMOs to one address never read the same store");
  LitmusShape lr_sc{"LRSC+W", 1, {{atomic(LitmusOp::kLr, 0, false, false), atomic(LitmusOp::kSc, 0, false, false)},
                                  {{LitmusOp::kStore, 0}}}};
  LitmusModel pair(lr_sc);
  expect(!pair.allowed({-1, 1, 1}) && pair.allowed({-1, 1, 2}) && pair.allowed({-1, 0, 2}),
         "a successful SC has no store of another thread between it and the store its LR read");

  // The checker catches planted faults
  ClusterChecker order(2);
  ProgramOp st;
  st.is_store = true;
  st.size = 8;
  st.base = 0x1000;
  auto store = [&](ClusterChecker& checker, int core, uint16_t id, uint64_t now) {
    st.value = ClusterChecker::storeValue(id);
    checker.retired(core, st, st.value, now, now);
  };
  ProgramOp ld = st;
  ld.is_store = false;
  store(order, 0, 1, 10);
  store(order, 0, 2, 11);
  order.retired(1, ld, ClusterChecker::storeValue(2), 20, 21);
  order.retired(1, ld, ClusterChecker::storeValue(1), 22, 23);
  order.checkOrder();
  expect(!order.ok(), "a core that reads a newer then an older store of one core is caught");

  ClusterChecker early(2);
  store(early, 0, 1, 30);
  early.retired(1, ld, ClusterChecker::storeValue(1), 25, 31);
  expect(!early.ok(), "a load that read another core's store before it retired is caught");

  ClusterChecker thin(1);
  thin.retired(0, ld, ClusterChecker::storeValue(7), 5, 6);
  expect(!thin.ok(), "a value that no store wrote is caught");

  ClusterChecker torn(1);
  store(torn, 0, 1, 10);
  store(torn, 0, 2, 11);
  torn.retired(0, ld, 0x0002000200010001ull, 12, 13);
  expect(!torn.ok(), "a torn doubleword load is caught");

  ProgramOp amo = ld;
  amo.atomic = kAmo;
  amo.amo = AMO_SWAP;
  ClusterChecker twin(2);
  amo.value = ClusterChecker::storeValue(1);
  twin.committed(0, amo, 10);
  twin.retired(0, amo, 0, 12, 13);
  amo.value = ClusterChecker::storeValue(2);
  twin.committed(1, amo, 14);
  twin.retired(1, amo, 0, 16, 17);
  expect(!twin.ok(), "two AMOs that read the same store are caught");

  ProgramOp lr = ld;
  lr.atomic = kLr;
  ProgramOp sc = ld;
  sc.atomic = kSc;
  ClusterChecker lonely(1);
  sc.value = ClusterChecker::storeValue(3);
  lonely.committed(0, sc, 5);
  lonely.retired(0, sc, 0, 7, 8);
  expect(!lonely.ok(), "an SC that succeeds without an LR is caught");

  ClusterChecker kept(1);
  kept.committed(0, lr, 5);
  kept.retired(0, lr, 0, 8, 9);
  sc.value = ClusterChecker::storeValue(4);
  kept.committed(0, sc, 10);
  kept.retired(0, sc, 1, 12, 13);
  expect(!kept.ok(), "an SC that fails with its reservation intact is caught");

  ClusterChecker snooped(1);
  snooped.committed(0, lr, 5);
  snooped.retired(0, lr, 0, 8, 9);
  L2Drive snoop;
  snoop.snoop_valid = true;
  snoop.snoop.op = SNOOP_INV;
  snoop.snoop.line_addr = lr.vaddr() / kLineBytes;
  L2Sample taken;
  taken.snoop_ready = true;
  snooped.clusterCycle(0, snoop, taken, 10);
  L2Drive answered;
  answered.sresp_ready = true;
  L2Sample answer;
  answer.sresp_valid = true;
  answer.sresp.op = SRESP_SNOOP_ACK;
  answer.sresp.line_addr = lr.vaddr() / kLineBytes;
  snooped.clusterCycle(0, answered, answer, 16);
  sc.value = ClusterChecker::storeValue(7);
  snooped.committed(0, sc, 20);
  snooped.retired(0, sc, 0, 22, 23);
  expect(!snooped.ok(), "an SC that succeeds after a SnpInv took its reserved line is caught");

  ClusterChecker between(2);
  between.committed(0, lr, 5);
  between.retired(0, lr, 0, 8, 9);
  store(between, 1, 5, 9);
  sc.value = ClusterChecker::storeValue(6);
  between.committed(0, sc, 10);
  between.retired(0, sc, 0, 12, 13);
  between.retired(1, ld, ClusterChecker::storeValue(6), 14, 15);
  between.checkOrder();
  expect(!between.ok(), "a store of another core between an LR and its successful SC is caught");

  ClusterChecker lost(2);
  store(lost, 0, 1, 10);
  store(lost, 0, 2, 11);
  Memory memory(Memory::Fill::kZero);
  memory.writeDouble(0x1000, ClusterChecker::storeValue(1));
  lost.finalImage(memory);
  lost.checkOrder();
  expect(!lost.ok(), "memory that ends with an older store of one core is caught");

  ClusterChecker twice(2);
  store(twice, 0, 1, 10);
  store(twice, 1, 2, 11);
  memory.writeDouble(0x1000, ClusterChecker::storeValue(1));
  twice.memoryWrite(0, 0x1000 / kLineBytes, false, memory, 20);
  memory.writeDouble(0x1000, ClusterChecker::storeValue(2));
  twice.memoryWrite(1, 0x1000 / kLineBytes, false, memory, 30);
  memory.writeDouble(0x1000, ClusterChecker::storeValue(1));
  twice.memoryWrite(0, 0x1000 / kLineBytes, true, memory, 40);
  twice.checkOrder();
  expect(!twice.ok(), "a store that reaches memory twice is caught");

  ClusterChecker writers(2);
  L2Drive drive;
  L2Sample sample;
  for (int core = 0; core < 2; ++core) {
    sample = L2Sample();
    sample.req_valid = true;
    sample.req.op = REQ_GET_M;
    sample.req.txn_id = 0;
    sample.req.line_addr = 0x40;
    drive = L2Drive();
    drive.req_ready = true;
    writers.clusterCycle(core, drive, sample, 10);
  }
  for (int core = 0; core < 2; ++core) {
    drive = L2Drive();
    drive.resp_valid = true;
    drive.resp.op = RESP_GRANT_M;
    drive.resp.beat = 1;
    sample = L2Sample();
    sample.resp_ready = true;
    writers.clusterCycle(core, drive, sample, 20 + core);
  }
  expect(!writers.ok(), "a line granted writable to two cores is caught");

  ClusterChecker second(1);
  sample = L2Sample();
  sample.req_valid = true;
  sample.req.op = REQ_GET_S;
  sample.req.line_addr = 0x40;
  drive = L2Drive();
  drive.req_ready = true;
  second.clusterCycle(0, drive, sample, 10);
  sample.req.txn_id = 1;
  second.clusterCycle(0, drive, sample, 11);
  expect(!second.ok(), "a second Get for one line from one core is caught");

  // The L2 model and the checker together, with two scripted cores that follow the protocol
  Memory zero(Memory::Fill::kZero);
  L2Model l2(2, zero, 5);
  ClusterChecker script(2);
  l2.setWriteHook([&](int core, uint64_t line, bool from_snoop, uint64_t cycle) {
    script.memoryWrite(core, line, from_snoop, l2.memory(), cycle);
  });
  L2Config config = quietL2();
  config.grant_shared_prob = 0.0;
  l2.setConfig(config);
  const uint64_t line = 0x2000040;
  uint64_t cycle = 0;
  std::deque<L2Sample> out[2];
  Beat snoop_data[2][2];
  uint8_t snoop_reply[2] = {SRESP_SNOOP_ACK, SRESP_SNOOP_ACK};
  int snoop_beats[2] = {2, 2};  // beats of a SnpAckData a core sends before it stops answering
  auto request = [&](int core, uint8_t op, uint8_t txn, uint8_t beat, const Beat& data) {
    L2Sample sample;
    sample.req_valid = true;
    sample.req.op = op;
    sample.req.txn_id = txn;
    sample.req.line_addr = line;
    sample.req.beat = beat;
    sample.req.data = data;
    out[core].push_back(sample);
  };
  auto settle = [&]() {
    for (int quiet = 0, guard = 0; quiet < 20 && guard < 3000; ++guard, ++cycle) {
      bool busy = false;
      for (int core = 0; core < 2; ++core) {
        L2Drive drive = l2.drive(core, cycle);
        L2Sample sample;
        sample.resp_ready = true;
        sample.snoop_ready = true;
        if (!out[core].empty()) {
          sample.req_valid = out[core].front().req_valid;
          sample.req = out[core].front().req;
          sample.sresp_valid = out[core].front().sresp_valid;
          sample.sresp = out[core].front().sresp;
        }
        l2.edge(core, sample, cycle);
        script.clusterCycle(core, drive, sample, cycle);
        if ((sample.req_valid && drive.req_ready) || (sample.sresp_valid && drive.sresp_ready)) {
          out[core].pop_front();
        }
        if (drive.resp_valid && (drive.resp.op == RESP_GRANT_M_CLEAN ||
                                 (drive.resp.op <= RESP_GRANT_M && drive.resp.beat == 1))) {
          L2Sample done;
          done.sresp_valid = true;
          done.sresp.op = SRESP_GRANT_ACK;
          done.sresp.txn_id = drive.resp.txn_id;
          done.sresp.line_addr = line;
          out[core].push_back(done);
        }
        if (drive.snoop_valid) {
          int beats = snoop_reply[core] == SRESP_SNOOP_ACK_DATA ? snoop_beats[core] : std::min(1, snoop_beats[core]);
          for (int beat = beats - 1; beat >= 0; --beat) {
            L2Sample reply;
            reply.sresp_valid = true;
            reply.sresp.op = snoop_reply[core];
            reply.sresp.line_addr = drive.snoop.line_addr;
            reply.sresp.beat = static_cast<uint8_t>(beat);
            reply.sresp.data = beats == 2 ? snoop_data[core][beat] : Beat{};
            out[core].push_front(reply);
          }
        }
        busy = busy || !out[core].empty() || drive.resp_valid || drive.snoop_valid;
      }
      l2.endCycle(cycle);
      quiet = busy || !l2.idle() ? 0 : quiet + 1;
    }
  };

  // Core 0 owns the line with store 1 in it, then its PutM races core 1's GetM and loses
  ProgramOp owned = st;
  owned.base = line * kLineBytes;
  owned.value = ClusterChecker::storeValue(script.newStoreId());
  Beat dirty{};
  for (int i = 0; i < 8; ++i) {
    dirty[i] = static_cast<uint8_t>(owned.value >> (8 * i));
  }
  request(0, REQ_GET_M, 0, 0, Beat{});
  settle();
  script.retired(0, owned, owned.value, cycle, cycle);
  snoop_data[0][0] = dirty;
  snoop_reply[0] = SRESP_SNOOP_ACK_DATA;
  request(1, REQ_GET_M, 0, 0, Beat{});
  settle();
  expect(l2.memory().readDouble(line * kLineBytes) == owned.value, "the snooped owner's data reaches memory");
  request(0, REQ_PUT_M, 8, 0, dirty);
  request(0, REQ_PUT_M, 8, 1, Beat{});
  settle();
  expect(l2.stalePutCount() == 1, "the PutM after the SnpAckData is stale");

  // The phantom takes the line from core 1
  snoop_data[1][0] = dirty;
  snoop_reply[1] = SRESP_SNOOP_ACK_DATA;
  uint16_t phantom = script.newStoreId();
  script.phantomStore(line * kLineBytes + 8, ClusterChecker::storeValue(phantom), cycle);
  l2.phantomStore(line * kLineBytes + 8, ClusterChecker::storeValue(phantom));
  settle();
  expect(l2.memory().readDouble(line * kLineBytes + 8) == ClusterChecker::storeValue(phantom),
         "the phantom's store reaches memory after core 1 gave the line up");
  for (const std::string& text : l2.errors()) {
    std::printf("[%s]   %s\n", bench.name().c_str(), text.c_str());
  }
  for (const std::string& text : script.errors()) {
    std::printf("[%s]   %s\n", bench.name().c_str(), text.c_str());
  }
  expect(l2.errors().empty() && script.checkOrder(), "a protocol-correct exchange raises no error");

  // Reset core 0 while its answer to core 1's SnpInv is missing, then core 1 while half its SnpAckData is in
  auto resetScripted = [&](int core) {
    l2.resetCore(core, cycle);
    script.resetCore(core);
    out[core].clear();
    snoop_beats[core] = 2;
  };
  snoop_reply[1] = SRESP_SNOOP_ACK_DATA;
  snoop_beats[1] = 2;
  request(0, REQ_GET_M, 1, 0, Beat{});
  settle();
  uint64_t before = l2.memory().readDouble(line * kLineBytes);
  snoop_reply[0] = SRESP_SNOOP_ACK_DATA;
  snoop_beats[0] = 0;
  request(1, REQ_GET_M, 1, 0, Beat{});
  settle();
  bool held = !l2.idle() && l2.openSnoops(0) == 1;
  resetScripted(0);
  settle();
  expect(held && l2.idle() && l2.droppedSnoopCount() == 1 && l2.owns(1, line) &&
             l2.memory().readDouble(line * kLineBytes) == before,
         "a reset of the snooped owner lets the GetM behind it go on with the L2's copy");
  Beat other{};
  other[0] = 0x5a;
  snoop_data[1][0] = other;
  snoop_beats[1] = 1;
  request(0, REQ_GET_S, 2, 0, Beat{});
  settle();
  resetScripted(1);
  settle();
  expect(l2.idle() && l2.droppedSnoopCount() == 2 && l2.memory().readDouble(line * kLineBytes) == before,
         "a reset between the two SnpAckData beats leaves memory as it was");
  for (const std::string& text : l2.errors()) {
    std::printf("[%s]   %s\n", bench.name().c_str(), text.c_str());
  }
  for (const std::string& text : script.errors()) {
    std::printf("[%s]   %s\n", bench.name().c_str(), text.c_str());
  }
  expect(l2.errors().empty() && script.ok(), "the resets raise no error");

  // A PutM from a core that holds nothing writable
  request(0, REQ_PUT_M, 9, 0, dirty);
  request(0, REQ_PUT_M, 9, 1, Beat{});
  settle();
  expect(!script.ok(), "a PutM from a core that was never granted the line is caught");

  if (!problems.empty()) {
    bench.fail("cluster self-check: " + problems.front());
  }
  return !bench.failed();
}

}  // namespace

const std::vector<ClusterTestEntry>& clusterTestList() {
  static const std::vector<ClusterTestEntry> list = {
      {"cluster_self_check", 1, testClusterSelfCheck},
      {"cluster_private", 4, testPrivate},
      {"cluster_read_shared", 4, testReadShared},
      {"cluster_random_shared", 4, testRandomShared},
      {"cluster_random_backpressure", 4, testRandomBackpressure},
      {"cluster_random_lsuctl", 4, testRandomLsuctl},
      {"cluster_litmus_mp", 4, testMp},
      {"cluster_litmus_sb", 4, testSb},
      {"cluster_litmus_lb", 4, testLb},
      {"cluster_litmus_iriw", 4, testIriw},
      {"cluster_litmus_wrc", 4, testWrc},
      {"cluster_litmus_corr", 4, testCorr},
      {"cluster_litmus_cowr", 4, testCowr},
      {"cluster_litmus_coww", 4, testCoww},
      {"cluster_litmus_2p2w", 4, test22w},
      {"cluster_litmus_mix", 4, testLitmusMix},
      {"cluster_litmus_fences", 4, testLitmusFences},
      {"cluster_inv_mshr_load", 1, testInvMshrLoad},
      {"cluster_snoop_drain", 1, testSnoopDrain},
      {"cluster_snoop_victim", 1, testSnoopVictim},
      {"cluster_snoop_fill_pin", 1, testSnoopFillPin},
      {"cluster_shared_then_store", 2, testSharedThenStore},
      {"cluster_snoop_latency", 1, testSnoopLatency},
      {"cluster_livelock", 4, testLivelock},
      {"cluster_reset_one_core", 4, testResetOneCore},
      {"cluster_litmus_mp_fences", 4, testMpFences},
      {"cluster_litmus_sb_fences", 4, testSbFences},
      {"cluster_litmus_mp_swap_rl", 4, testMpSwapRelease},
      {"cluster_litmus_mp_sc_rl", 4, testMpScRelease},
      {"cluster_litmus_mp_sc_aqrl", 4, testMpScAqrl},
      {"cluster_litmus_sb_sc_aqrl", 4, testSbScAqrl},
      {"cluster_litmus_sb_swap_aqrl", 4, testSbSwapAqrl},
      {"cluster_litmus_fence_mix", 4, testLitmusFenceMix},
      {"cluster_litmus_atomic_mix", 4, testLitmusAtomicMix},
  };
  static const std::vector<ClusterTestEntry> all = [] {
    std::vector<ClusterTestEntry> joined = list;
    const auto& atomics = clusterAtomicTestList();
    joined.insert(joined.end(), atomics.begin(), atomics.end());
    const auto& misaligned = clusterMisalignTestList();
    joined.insert(joined.end(), misaligned.begin(), misaligned.end());
    return joined;
  }();
  return all;
}

}  // namespace rdl
