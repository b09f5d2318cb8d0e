// Cluster tests of split loads
#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "cluster_bench.h"
#include "cluster_litmus.h"
#include "tests.h"

namespace rdl {

namespace {

constexpr uint64_t kSplitBase = 0x84000000ull;
constexpr uint64_t kFlagBase = 0x84100000ull;

enum Var { kFlag = 0, kData = 1, kOther = 2 };

LitmusOp litmusLoad(int var) { return LitmusOp{LitmusOp::kLoad, var, 0, 0}; }
LitmusOp litmusStore(int var) { return LitmusOp{LitmusOp::kStore, var, 0, 0}; }
LitmusOp litmusFence(uint8_t pred, uint8_t succ) { return LitmusOp{LitmusOp::kFence, 0, pred, succ}; }

// Message passing with fences, the data read by one part of a split load. RVWMO lets a misaligned load
// perform as one access per part in any order, so each part is a load of its own after the fence r,r.
LitmusShape splitShape(bool data_first) {
  const uint8_t w = 1;
  const uint8_t r = 2;
  LitmusShape shape;
  shape.name = data_first ? "MP+fences, data in part 0" : "MP+fences, data in part 1";
  shape.vars = 3;
  std::vector<LitmusOp> writer = {litmusStore(kData), litmusFence(w, w), litmusStore(kFlag)};
  std::vector<LitmusOp> reader;
  if (data_first) {
    reader = {litmusLoad(kFlag), litmusFence(r, r), litmusStore(kOther), litmusLoad(kData), litmusLoad(kOther)};
  } else {
    reader = {litmusLoad(kFlag), litmusFence(r, r), litmusLoad(kOther), litmusLoad(kData)};
  }
  shape.threads = {writer, reader};
  return shape;
}

struct SplitRound {
  uint64_t split_issue = 0;
  bool split_issued = false;
  uint64_t old_value_wb = 0;
  bool old_value_seen = false;
  uint64_t other_data = 0;
  bool other_data_seen = false;
  uint64_t snoop = 0;
  bool snooped = false;
  bool refetched = false;
};

// Writer A, reader B. The data lies in the first part, whose line A invalidates while the second part
// waits for the data of an older store of B, or in the second part, invalidated after the whole load
// performed. Either way the split load is still unretired behind the load of the flag.
bool splitMessagePassing(ClusterBench& bench, bool data_first) {
  LitmusShape shape = splitShape(data_first);
  LitmusModel model(shape);
  const auto& events = model.events();
  L2Config l2;
  l2.min_delay = 1;
  l2.max_delay = 4;
  bench.l2().setConfig(l2);
  CoreConfig core = steadyCore();
  core.oldest_first = false;
  bench.setCoreConfig(core);
  bench.reset(5);
  std::mt19937_64& rng = bench.rng();
  std::printf("[%s] %s, %zu outcomes allowed\n", bench.name().c_str(), shape.name.c_str(), model.outcomes().size());

  std::map<uint64_t, uint16_t> current;
  std::set<int> sets;
  std::map<LitmusOutcome, int> seen;
  const int rounds = 40;
  int reached = 0;
  int flag_new = 0;
  for (int round = 0; round < rounds && !bench.failed(); ++round) {
    uint64_t line = kSplitBase + static_cast<uint64_t>(round % 8) * 0x1080;
    uint64_t split_va = line + 60;
    uint64_t data_va = data_first ? line + 60 : line + 64;
    uint64_t other_va = data_first ? line + 64 : line + 60;
    uint64_t flag_va = kFlagBase + static_cast<uint64_t>(round % 8) * 0x1100;
    uint64_t data_line = data_va / kLineBytes;
    uint64_t address[3] = {flag_va, data_va, other_va};
    int sizes[3] = {8, 4, 4};
    sets.insert(static_cast<int>(line >> 6 & 63));
    sets.insert(static_cast<int>((line + 64) >> 6 & 63));
    sets.insert(static_cast<int>(flag_va >> 6 & 63));
    int writer = static_cast<int>(rng() % 4);
    int reader = static_cast<int>((static_cast<uint64_t>(writer) + 1 + rng() % 3) % 4);

    // Warm both lines at the reader
    std::vector<const std::vector<ProgramOp>*> programs(bench.cores(), nullptr);
    std::vector<ProgramOp> warm = {bench.load(reader, line), bench.load(reader, line + 64)};
    programs[reader] = &warm;
    if (!bench.run(programs, 200000) || !bench.quiesce(16)) {
      break;
    }

    // Build the two threads
    std::vector<std::vector<ProgramOp>> threads(2);
    std::vector<int64_t> seq(events.size(), -1);
    std::vector<uint16_t> ids(events.size(), 0);
    int64_t split_seq = -1;
    int64_t flag_seq = -1;
    uint64_t other_value = 0;
    uint64_t flag_delay = 100 + rng() % 60;
    for (size_t e = 0; e < events.size(); ++e) {
      const LitmusModel::Event& event = events[e];
      int index = event.thread == 0 ? writer : reader;
      ProgramOp op;
      if (event.op.kind == LitmusOp::kFence) {
        op = bench.load(index, 0);
        op.atomic = kFence;
        op.fence_pred = event.op.pred;
        op.fence_succ = event.op.succ;
        op.base = 0;
        op.offset = 0;
      } else if (event.op.kind == LitmusOp::kStore) {
        op = bench.store(index, address[event.op.var], sizes[event.op.var]);
        ids[e] = static_cast<uint16_t>(op.value);
        if (event.thread == 1) {
          op.data_delay = 220;
          other_value = op.value & 0xffffffffull;
        }
      } else if (event.op.var == kFlag) {
        op = bench.load(index, flag_va, 8);
        op.addr_delay = static_cast<int>(flag_delay);
        flag_seq = op.seq;
      } else if (split_seq >= 0) {
        seq[e] = split_seq;
        continue;
      } else {
        op = bench.load(index, split_va, 8);
        split_seq = op.seq;
      }
      seq[e] = op.seq;
      threads[event.thread].push_back(op);
    }

    // Watch the reader's ports
    uint64_t old_split = data_first ? (ClusterChecker::storeValue(current[data_va]) & 0xffffffffull) |
                                          (other_value << 32)
                                    : (ClusterChecker::storeValue(current[other_va]) & 0xffffffffull) |
                                          (ClusterChecker::storeValue(current[data_va]) << 32);
    SplitRound watch;
    bench.setPortHook([&](int index, const L2Drive& drive, const L2Sample& sample) {
      if (index != reader) {
        return;
      }
      Vrdl_top& top = bench.top(reader);
      Bits addr = fromPort(top.core_lsu_addr_i, kAddrSlots * AddrIssue::kWidth);
      for (int slot = 0; slot < kAddrSlots; ++slot) {
        Bits slot_bits = addr.slice(slot * AddrIssue::kWidth, AddrIssue::kWidth);
        Unpacker fields(slot_bits);
        fields.field(1);
        fields.field(kQueuePtrWidth);
        uint64_t base = fields.field(kXlen);
        int64_t offset = static_cast<int64_t>(fields.field(kOffsetWidth) << 52) >> 52;
        if (((top.core_lsu_addr_valid_i >> slot) & 1) && base + static_cast<uint64_t>(offset) == split_va &&
            !watch.split_issued) {
          watch.split_issued = true;
          watch.split_issue = bench.now();
        }
      }
      const CoreSample& port = bench.coreSample(reader);
      for (int slot = 0; slot < kWbSlots; ++slot) {
        if (port.wb_valid[slot] && !port.wb[slot].exception && port.wb[slot].data == old_split &&
            !watch.old_value_seen && watch.split_issued) {
          watch.old_value_seen = true;
          watch.old_value_wb = bench.now();
        }
      }
      if (top.core_lsu_data_valid_i && !watch.other_data_seen) {
        Bits data = fromPort(top.core_lsu_data_i, DataIssue::kWidth);
        if ((data.get(0, kXlen) & 0xffffffffull) == other_value) {
          watch.other_data_seen = true;
          watch.other_data = bench.now();
        }
      }
      if (sample.req_valid && drive.req_ready && sample.req.line_addr == data_line && !watch.snooped) {
        watch.refetched = true;
      }
      if (drive.snoop_valid && sample.snoop_ready && drive.snoop.line_addr == data_line &&
          drive.snoop.op == SNOOP_INV && !watch.snooped) {
        watch.snooped = true;
        watch.snoop = bench.now();
      }
    });
    std::map<int64_t, uint64_t> values;
    uint64_t flag_retire = 0;
    bench.setRetireHook([&](int index, const ProgramOp& op, uint64_t value, uint64_t now) {
      if (index == reader) {
        values[op.seq] = value;
        flag_retire = op.seq == flag_seq ? now : flag_retire;
      }
    });
    programs.assign(bench.cores(), nullptr);
    programs[writer] = &threads[0];
    programs[reader] = &threads[1];
    std::vector<uint64_t> delays(bench.cores(), 0);
    delays[writer] = 5 + rng() % 40;
    bool ok = bench.run(programs, 200000, delays) && bench.quiesce(24);
    bench.setPortHook(nullptr);
    bench.setRetireHook(nullptr);
    if (!ok) {
      break;
    }

    // Read the final values on a third core
    int final_reader = static_cast<int>((static_cast<uint64_t>(reader) + 1 + rng() % 3) % 4);
    std::vector<ProgramOp> finals;
    for (int var = 0; var < 3; ++var) {
      finals.push_back(bench.load(final_reader, address[var], sizes[var]));
    }
    std::map<int64_t, uint64_t> final_values;
    bench.setRetireHook([&](int index, const ProgramOp& op, uint64_t value, uint64_t) {
      if (index == final_reader) {
        final_values[op.seq] = value;
      }
    });
    programs.assign(bench.cores(), nullptr);
    programs[final_reader] = &finals;
    ok = bench.run(programs, 200000) && bench.quiesce(16);
    bench.setRetireHook(nullptr);
    if (!ok) {
      break;
    }

    // Name each value by its store, -1 for the initial value
    std::string problem;
    auto source = [&](int var, uint64_t value) {
      uint16_t id = static_cast<uint16_t>(value);
      uint64_t mask = sizes[var] == 8 ? ~0ull : 0xffffffffull;
      if (value != (ClusterChecker::storeValue(id) & mask)) {
        problem = "value " + std::to_string(value) + " of variable " + std::to_string(var) + " is not one store";
        return -1;
      }
      for (size_t e = 0; e < events.size(); ++e) {
        if (events[e].op.kind == LitmusOp::kStore && events[e].op.var == var && ids[e] == id) {
          return static_cast<int>(e);
        }
      }
      if (id != current[address[var]]) {
        problem = "value of variable " + std::to_string(var) + " is neither the initial value nor a store of "
                  "this round";
      }
      return -1;
    };
    uint64_t split_value = values[split_seq];
    LitmusOutcome outcome;
    for (int load : model.loads()) {
      int var = events[load].op.var;
      uint64_t value = values[seq[load]];
      if (seq[load] == split_seq) {
        bool low = (var == kData) == data_first;
        value = low ? split_value & 0xffffffffull : split_value >> 32;
      }
      outcome.push_back(source(var, value));
    }
    for (int var = 0; var < 3; ++var) {
      uint64_t value = final_values[finals[static_cast<size_t>(var)].seq];
      outcome.push_back(source(var, value));
      current[address[var]] = static_cast<uint16_t>(value);
    }
    if (!problem.empty()) {
      bench.fail("round " + std::to_string(round) + ": " + problem);
      break;
    }
    if (!model.allowed(outcome)) {
      bench.fail("round " + std::to_string(round) + ": outcome " + model.format(outcome) +
                 " is not allowed by RVWMO");
      break;
    }
    ++seen[outcome];

    // Count the rounds with the new flag and the invalidation in the window. With the data first, the
    // flag load also retires before the second part can read, so the split load is the oldest load when
    // its second part performs and only its first part decides the oldest-at-perform bit.
    bool new_flag = source(kFlag, values[flag_seq]) >= 0;
    bool in_window = watch.snooped && !watch.refetched && watch.split_issued &&
                     (data_first ? watch.snoop >= watch.split_issue + 4 && watch.other_data_seen &&
                                       watch.snoop < watch.other_data && flag_retire < watch.other_data
                                 : watch.old_value_seen && watch.snoop > watch.old_value_wb);
    flag_new += new_flag ? 1 : 0;
    reached += new_flag && in_window ? 1 : 0;
    std::printf("[%s] round %d: writer %d, reader %d, flag %s, data line invalidated %s, outcome %s\n",
                bench.name().c_str(), round, writer, reader, new_flag ? "new" : "old",
                in_window ? (data_first ? "while the second part waited" : "after the split load wrote back")
                          : "outside the window",
                model.format(outcome).c_str());
    std::fflush(stdout);
  }
  std::printf("[%s] %d rounds read the new flag, %d of them with the invalidation in the window\n",
              bench.name().c_str(), flag_new, reached);
  if (bench.failed()) {
    return false;
  }
  if (reached < rounds / 2) {
    bench.fail("never reached: the invalidation of the data line in the window with the new flag read, in half "
               "of the rounds (" + std::to_string(reached) + " of " + std::to_string(rounds) + ")");
    return false;
  }
  return bench.sweepAndCheck(sets);
}

bool testSplitInvalidateFirst(ClusterBench& bench, const TestOptions&) { return splitMessagePassing(bench, true); }
bool testSplitInvalidateSecond(ClusterBench& bench, const TestOptions&) { return splitMessagePassing(bench, false); }

}  // namespace

const std::vector<ClusterTestEntry>& clusterMisalignTestList() {
  static const std::vector<ClusterTestEntry> list = {
      {"cluster_split_inv_first", 4, testSplitInvalidateFirst},
      {"cluster_split_inv_second", 4, testSplitInvalidateSecond},
  };
  return list;
}

}  // namespace rdl
