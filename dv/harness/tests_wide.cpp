// Four-wide core model rules
#include <cstdio>
#include <fstream>
#include <map>
#include <string>
#include <vector>

#include "tests.h"

namespace rdl {

namespace {

constexpr uint64_t kStandInLatency = 4;

const char* const kRuleCases[] = {"width", "latency", "window", "mem_dispatch", "mem_retire"};

// Stand-in for the LSU: ready always high, every address written back a fixed number of cycles later
class StandInLsu {
 public:
  CoreSample sample(uint64_t now) {
    CoreSample sample;
    sample.dispatch_ready = true;
    sample.lq_tail = lq_tail_;
    sample.sq_tail = sq_tail_;
    sample.status.ready_index = lq_tail_;
    auto due = writebacks_.find(now);
    if (due != writebacks_.end()) {
      for (const auto& entry : due->second) {
        sample.wb_valid[entry.first] = true;
        sample.wb[entry.first] = entry.second;
      }
      writebacks_.erase(due);
    }
    return sample;
  }

  void take(const CoreDrive& drive, uint64_t now) {
    for (int slot = 0; slot < 2; ++slot) {
      if (!drive.dispatch_valid[slot]) {
        continue;
      }
      bool store = drive.dispatch[slot].opcode.op == MEM_STORE;
      uint8_t& tail = store ? sq_tail_ : lq_tail_;
      (store ? sq_rob_ : lq_rob_)[tail] = drive.dispatch[slot].rob_tag;
      tail = store ? sqAdd(tail, 1) : lqAdd(tail, 1);
    }
    // Each address writes back on its own slot
    for (int slot = 0; slot < kAddrSlots; ++slot) {
      if (drive.addr_valid[slot]) {
        const AddrIssue& addr = drive.addr[slot];
        Writeback wb;
        wb.rob_tag = (addr.target == QUEUE_SQ ? sq_rob_ : lq_rob_)[addr.index];
        writebacks_[now + kStandInLatency].emplace_back(slot, wb);
      }
    }
    if (drive.flush_valid) {
      error_ = "flush in cycle " + std::to_string(now);
    }
  }

  const std::string& error() const { return error_; }

 private:
  uint8_t lq_tail_ = 0;
  uint8_t sq_tail_ = 0;
  std::map<uint8_t, uint8_t> lq_rob_;
  std::map<uint8_t, uint8_t> sq_rob_;
  std::map<uint64_t, std::vector<std::pair<int, Writeback>>> writebacks_;
  std::string error_;
};

// Expected count from the case file's own derivation
bool expectedCycles(const std::string& path, uint64_t& cycles) {
  std::ifstream in(path);
  std::string line;
  const std::string key = "# expected cycles ";
  while (std::getline(in, line)) {
    if (line.rfind(key, 0) == 0) {
      cycles = std::stoull(line.substr(key.size()));
      return true;
    }
  }
  return false;
}

// Each case runs on the core model alone, so its count follows from the core rules and the stand-in
bool testCoreModelRules(Bench& bench, const TestOptions& options) {
  std::vector<std::string> failures;
  for (const char* name : kRuleCases) {
    std::string path = std::string("dv/tests/cases/core_model/") + name + ".trace";
    Trace trace;
    std::string error = readTrace(path, trace);
    uint64_t expected = 0;
    if (error.empty() && !expectedCycles(path, expected)) {
      error = path + ": no expected cycle count";
    }
    if (error.empty() && trace.insns.empty()) {
      error = path + ": no insn records";
    }
    if (!error.empty()) {
      bench.fail(error);
      return false;
    }

    // Run until the last instruction retires
    RefModel ref(trace.memory);
    CoreModel core(ref, steadyCore(), options.seed);
    core.setProgram(&trace.ops, &trace.insns);
    StandInLsu lsu;
    uint64_t now = 0;
    while (!core.done() && now < 10000 && core.errors().empty() && lsu.error().empty()) {
      ++now;
      CoreDrive drive = core.cycle(lsu.sample(now), now);
      lsu.take(drive, now);
    }
    // Compare with the hand count
    const StallCounters& stalls = core.stalls();
    std::printf("[core_model_rules] %-12s %3zu instructions, %zu memory ops: %lu cycles, %lu expected\n", name,
                trace.insns.size(), trace.ops.size(), static_cast<unsigned long>(now),
                static_cast<unsigned long>(expected));
    std::string prefix = std::string(name) + ": ";
    if (!core.errors().empty()) {
      failures.push_back(prefix + core.errors().front());
    } else if (!lsu.error().empty()) {
      failures.push_back(prefix + "stand-in LSU: " + lsu.error());
    } else if (!core.done()) {
      failures.push_back(prefix + "not done after " + std::to_string(now) + " cycles");
    } else if (now != expected) {
      failures.push_back(prefix + std::to_string(now) + " cycles, the rules give " + std::to_string(expected));
    } else if (stalls.insns_retired != trace.insns.size() || core.stats().loads_retired != trace.loads) {
      failures.push_back(prefix + std::to_string(stalls.insns_retired) + " instructions and " +
                         std::to_string(core.stats().loads_retired) + " loads retired");
    }
  }

  // Report every case before failing on the first
  size_t cases = sizeof(kRuleCases) / sizeof(kRuleCases[0]);
  std::printf("[core_model_rules] %zu of %zu cases match their hand count\n", cases - failures.size(), cases);
  for (const std::string& text : failures) {
    std::printf("[core_model_rules] %s\n", text.c_str());
  }
  if (!failures.empty()) {
    bench.fail(failures.front());
  }
  return !bench.failed();
}

}  // namespace

const std::vector<TestEntry>& wideTests() {
  static const std::vector<TestEntry> tests = {
      {"core_model_rules", testCoreModelRules},
  };
  return tests;
}

}  // namespace rdl
