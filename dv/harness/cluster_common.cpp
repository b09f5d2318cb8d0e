// Shared setup of the cluster tests
#include "cluster_common.h"

#include <cstdio>
#include <sstream>

#include "tests.h"

namespace rdl {

int setOf(uint64_t address) { return static_cast<int>((address >> 6) & 63); }

bool chance(std::mt19937_64& rng, double probability) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < probability;
}

L2Config quietL2() {
  L2Config config;
  config.min_delay = 1;
  config.max_delay = 4;
  return config;
}

L2Config busyL2() {
  L2Config config;
  config.req_ready_prob = 0.7;
  config.resp_stall_prob = 0.2;
  config.sresp_ready_prob = 0.7;
  config.snoop_stall_prob = 0.2;
  config.min_delay = 2;
  config.max_delay = 20;
  return config;
}

CoreConfig quietCore() {
  CoreConfig core = steadyCore();
  core.oldest_first = false;
  return core;
}

void startCluster(ClusterBench& bench, const CoreConfig& core, const L2Config& l2) {
  bench.setCoreConfig(core);
  bench.l2().setConfig(l2);
  bench.reset(5);
}

void startQuiet(ClusterBench& bench, const L2Config& l2) {
  startCluster(bench, quietCore(), l2);
  bench.checker().setHoldLimit(kSnoopHoldLimit);
}

bool reached(ClusterBench& bench, bool condition, const std::string& what) {
  if (!condition && !bench.failed()) {
    bench.fail("never reached: " + what);
  }
  return !bench.failed();
}

uint16_t phantomStore(ClusterBench& bench, uint64_t address) {
  uint16_t id = bench.checker().newStoreId();
  uint64_t value = ClusterChecker::storeValue(id);
  bench.checker().phantomStore(address, value, bench.now());
  bench.l2().phantomStore(address, value);
  return id;
}

std::vector<ProgramOp> sharedProgram(ClusterBench& bench, int core, const SharedMix& mix, int count,
                                     std::set<int>& sets) {
  std::mt19937_64& rng = bench.rng();
  std::vector<ProgramOp> program;
  std::vector<int64_t> loads;
  for (int i = 0; i < count; ++i) {
    uint64_t line = mix.lines[rng() % mix.lines.size()];
    sets.insert(setOf(line));
    int size = 2 << (rng() % 3);
    uint64_t address = line + (rng() % mix.doublewords) * 8 + (rng() % (8 / size)) * size;
    bool is_store = chance(rng, mix.store_prob);
    ProgramOp op = is_store ? bench.store(core, address, size) : bench.load(core, address, size);
    if (!loads.empty() && chance(rng, mix.dep_prob)) {
      (is_store && chance(rng, 0.5) ? op.dep_data : op.dep_base) = loads[rng() % loads.size()];
    }
    if (!is_store) {
      loads.push_back(static_cast<int64_t>(program.size()));
      if (loads.size() > 8) {
        loads.erase(loads.begin());
      }
    }
    program.push_back(op);
  }
  return program;
}

std::vector<uint64_t> lineRange(uint64_t base, int count, uint64_t stride) {
  std::vector<uint64_t> lines;
  for (int i = 0; i < count; ++i) {
    lines.push_back(base + static_cast<uint64_t>(i) * stride);
  }
  return lines;
}

SharedMix sharedLines() {
  SharedMix mix;
  mix.lines = lineRange(kSharedBase, 4, 64);
  std::vector<uint64_t> conflict = lineRange(kConflictBase, 10, 4096);
  mix.lines.insert(mix.lines.end(), conflict.begin(), conflict.end());
  return mix;
}

void summary(ClusterBench& bench) {
  const auto& stats = bench.checker().stats();
  std::ostringstream out;
  out << "[" << bench.name() << "] cycle " << bench.now() << ":";
  for (int index = 0; index < bench.cores(); ++index) {
    const auto& core = bench.core(index).stats();
    out << " core " << index << " " << core.loads_retired << " loads " << core.stores_retired << " stores "
        << core.flushes << " flushes (" << core.replays << " replays);";
  }
  out << " L2 " << bench.l2().getCount() << " gets, " << bench.l2().putCount() << " puts ("
      << bench.l2().stalePutCount() << " stale), " << bench.l2().snoopCount() << " snoops ("
      << bench.l2().snoopDataCount() << " with data), " << bench.l2().upgradeCount() << " upgrades, "
      << bench.l2().getmAfterInvalidationCount() << " GetMs first offered after a SNOOP_INV of their line; "
      << stats.remote_reads << " loads read another core's store";
  if (stats.latency_count > 0) {
    out << "; snoop answers " << stats.latency_min << " to " << stats.latency_max << " cycles after they were "
        << "oldest";
  }
  std::printf("%s\n", out.str().c_str());
  std::fflush(stdout);
}

bool settleAndCheck(ClusterBench& bench, const CoreConfig& core, const std::set<int>& sets) {
  CoreConfig calm = core;
  calm.flush_prob = 0.0;
  calm.wrong_path_prob = 0.0;
  bench.setCoreConfig(calm);
  return bench.quiesce(64) && bench.sweepAndCheck(sets);
}

bool runAndCheck(ClusterBench& bench, const std::vector<std::vector<ProgramOp>>& programs, const CoreConfig& core,
                 const std::set<int>& sets) {
  std::vector<const std::vector<ProgramOp>*> pointers;
  for (const std::vector<ProgramOp>& program : programs) {
    pointers.push_back(&program);
  }
  bool ok = bench.run(pointers, 3000000);
  summary(bench);
  return ok && settleAndCheck(bench, core, sets);
}

}  // namespace rdl
