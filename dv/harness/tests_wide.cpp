// Four-wide core model rules
#include <algorithm>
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

// Stand-in for the LSU: ready while both queues have room for two, every address written back a fixed number of cycles later
class StandInLsu {
 public:
  CoreSample sample(uint64_t now) {
    CoreSample sample;
    sample.dispatch_ready = lq_count_ + 2 <= kLqDepth && sq_count_ + 2 <= kSqDepth;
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
      uint8_t kind = drive.dispatch[slot].opcode.op;
      lq_count_ += store ? 0 : 1;
      sq_count_ += store || (kind != MEM_LOAD && kind != MEM_FENCE) ? 1 : 0;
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
    for (int slot = 0; slot < kRetireSlots; ++slot) {
      if (drive.retire_valid[slot]) {
        lq_count_ -= drive.retire[slot].lq_valid ? 1 : 0;
        sq_count_ -= drive.retire[slot].sq_valid ? 1 : 0;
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
  int lq_count_ = 0;
  int sq_count_ = 0;
  std::map<uint8_t, uint8_t> lq_rob_;
  std::map<uint8_t, uint8_t> sq_rob_;
  std::map<uint64_t, std::vector<std::pair<int, Writeback>>> writebacks_;
  std::string error_;
};

// Runs a core model on the stand-in LSU, with every drive checked by the slot rules
struct SlotRun {
  uint64_t cycles = 0;
  std::string error;
  IssueRules rules;
  std::vector<CoreDrive> drives;
};

SlotRun runOnStandIn(CoreModel& core, uint64_t limit) {
  SlotRun run;
  StandInLsu lsu;
  while (!core.done() && run.cycles < limit && run.error.empty()) {
    ++run.cycles;
    CoreDrive drive = core.cycle(lsu.sample(run.cycles), run.cycles);
    lsu.take(drive, run.cycles);
    run.drives.push_back(drive);
    std::string broken = run.rules.observe(drive, true);
    if (!core.errors().empty()) {
      run.error = core.errors().front();
    } else if (!lsu.error().empty()) {
      run.error = "stand-in LSU: " + lsu.error();
    } else if (!broken.empty()) {
      run.error = "cycle " + std::to_string(run.cycles) + ": " + broken;
    }
  }
  if (run.error.empty() && !core.done()) {
    run.error = "not done after " + std::to_string(run.cycles) + " cycles";
  }
  return run;
}

CoreInsn memInsn(uint64_t pc, uint8_t rd, uint8_t rs1, uint8_t rs2, int64_t op) {
  CoreInsn insn;
  insn.pc = pc;
  insn.cls = kInsnMem;
  insn.rd = rd;
  insn.rs1 = rs1;
  insn.rs2 = rs2;
  insn.op = op;
  return insn;
}

// A divide into t0, then memory ops whose address base is t0, so they become ready in one cycle
Trace slotTrace(const std::vector<bool>& stores) {
  Trace trace;
  trace.name = "load_slot";
  CoreInsn divide;
  divide.pc = 0x80000000ull;
  divide.cls = kInsnDiv;
  divide.rd = 5;
  divide.rs1 = 1;
  divide.rs2 = 2;
  trace.insns.push_back(divide);
  for (size_t i = 0; i < stores.size(); ++i) {
    ProgramOp op;
    op.seq = static_cast<int64_t>(i);
    op.pc = 0x80000004ull + 4 * i;
    op.is_store = stores[i];
    op.size = 8;
    op.base = 0x80002000ull;
    op.offset = static_cast<int32_t>(8 * i);
    op.value = 0x1111ull * (i + 1);
    trace.ops.push_back(op);
    trace.insns.push_back(memInsn(op.pc, stores[i] ? 0 : static_cast<uint8_t>(10 + i), 5, stores[i] ? 1 : 0,
                                  static_cast<int64_t>(i)));
    trace.loads += stores[i] ? 0 : 1;
  }
  return trace;
}

// Slot 2 cases: the four-wide core gives slot 2 to a load once slots 0 and 1 are taken, the
// random core uses all three slots, and the slot rule check catches every op that is not a plain load
void checkLoadSlot(uint64_t seed, std::vector<std::string>& failures) {
  // Six loads ready together issue three a cycle
  {
    Trace trace = slotTrace(std::vector<bool>(6, false));
    RefModel ref(trace.memory);
    CoreModel core(ref, steadyCore(), seed);
    core.setProgram(&trace.ops, &trace.insns);
    SlotRun run = runOnStandIn(core, 10000);
    uint64_t triple = run.rules.cyclesWithAddrs(3);
    std::printf("[core_model_rules] %-12s six loads: %lu cycles with three addresses, %lu on slot 2\n", "load_slot",
                static_cast<unsigned long>(triple), static_cast<unsigned long>(run.rules.addrIssues(kLoadSlot)));
    if (!run.error.empty()) {
      failures.push_back("load_slot: " + run.error);
    } else if (triple != 2 || run.rules.addrIssues(kLoadSlot) != 2) {
      failures.push_back("load_slot: six loads ready in one cycle used three slots in " + std::to_string(triple) +
                         " cycles and slot 2 " + std::to_string(run.rules.addrIssues(kLoadSlot)) +
                         " times, the rule gives 2 and 2");
    }
  }

  // Store, load, store, load, load: slot 2 takes the second load, never the second store
  {
    Trace trace = slotTrace({true, false, true, false, false});
    RefModel ref(trace.memory);
    CoreModel core(ref, steadyCore(), seed);
    core.setProgram(&trace.ops, &trace.insns);
    SlotRun run = runOnStandIn(core, 10000);
    const CoreDrive* first = nullptr;
    for (const CoreDrive& drive : run.drives) {
      if (validMask(drive.addr_valid) != 0) {
        first = &drive;
        break;
      }
    }
    bool pattern = first != nullptr && validMask(first->addr_valid) == 7 && first->addr[0].target == QUEUE_SQ &&
                   first->addr[1].target == QUEUE_LQ && first->addr[1].index == 0 &&
                   first->addr[kLoadSlot].target == QUEUE_LQ && first->addr[kLoadSlot].index == 1;
    std::printf("[core_model_rules] %-12s mixed: first issue cycle %s\n", "load_slot",
                pattern ? "store, load, load on slots 0, 1, 2" : "off the rule");
    if (!run.error.empty()) {
      failures.push_back("load_slot mixed: " + run.error);
    } else if (!pattern) {
      failures.push_back("load_slot mixed: the first issue cycle is not the oldest store and load on slots 0 and 1 "
                         "with the second load (LQ 1) on slot 2");
    }
  }

  // Random core: loads and stores in random dataflow order
  {
    GenConfig gen;
    gen.lines = spreadLines(0x80004000ull, 16, 64);
    gen.store_prob = 0.4;
    gen.dep_prob = 0.2;
    std::vector<ProgramOp> program = Generator(gen, seed).program(600);
    RefModel ref(Memory(Memory::Fill::kZero));
    CoreConfig config;
    config.check_wb_value = false;
    config.check_retire_value = false;
    CoreModel core(ref, config, seed);
    core.setProgram(&program);
    SlotRun run = runOnStandIn(core, 50000);
    uint64_t triple = run.rules.cyclesWithAddrs(3);
    std::printf("[core_model_rules] %-12s random: %lu cycles, %lu with three addresses, slots used %lu %lu %lu\n",
                "load_slot", static_cast<unsigned long>(run.cycles), static_cast<unsigned long>(triple),
                static_cast<unsigned long>(run.rules.addrIssues(0)), static_cast<unsigned long>(run.rules.addrIssues(1)),
                static_cast<unsigned long>(run.rules.addrIssues(2)));
    if (!run.error.empty()) {
      failures.push_back("load_slot random: " + run.error);
    } else if (triple == 0 || run.rules.addrIssues(kLoadSlot) == 0) {
      failures.push_back("load_slot random: the random core never issued a third address");
    }
  }

  // Planted ops on slot 2: only the plain load may pass
  {
    struct Planted {
      const char* name;
      uint8_t op;
      bool pass;
    };
    const Planted kPlanted[] = {{"load", MEM_LOAD, true},  {"store", MEM_STORE, false}, {"lr", MEM_LR, false},
                                {"sc", MEM_SC, false},     {"amo", MEM_AMO, false},     {"fence", MEM_FENCE, false},
                                {"sfence", MEM_SFENCE, false}};
    int caught = 0;
    for (const Planted& planted : kPlanted) {
      IssueRules rules;
      rules.reset(0);
      CoreDrive dispatch;
      dispatch.dispatch_valid[0] = true;
      dispatch.dispatch[0].opcode.op = planted.op;
      std::string broken = rules.observe(dispatch, true);
      CoreDrive issue;
      issue.addr_valid[kLoadSlot] = true;
      issue.addr[kLoadSlot].target = planted.op == MEM_STORE ? QUEUE_SQ : QUEUE_LQ;
      issue.addr[kLoadSlot].index = 0;
      broken += rules.observe(issue, true);
      if (broken.empty() != planted.pass) {
        failures.push_back(std::string("slot rule check: a ") + planted.name + " on slot 2 was " +
                           (planted.pass ? "refused: " + broken : "let through"));
      }
      caught += broken.empty() ? 0 : 1;
    }

    // A load that a flush removed no longer holds its entry
    IssueRules rules;
    rules.reset(0);
    CoreDrive dispatch;
    dispatch.dispatch_valid[0] = true;
    rules.observe(dispatch, true);
    CoreDrive flush;
    flush.flush_valid = true;
    rules.observe(flush, true);
    CoreDrive issue;
    issue.addr_valid[kLoadSlot] = true;
    bool flushed_caught = !rules.observe(issue, true).empty();
    caught += flushed_caught ? 1 : 0;
    if (!flushed_caught) {
      failures.push_back("slot rule check: slot 2 issue of a flushed load was let through");
    }
    std::printf("[core_model_rules] %-12s planted slot 2 ops caught: %d of 7\n", "slot_check", caught);
  }
}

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

  size_t slot_failures = failures.size();
  checkLoadSlot(options.seed, failures);
  std::printf("[core_model_rules] slot 2 cases %s\n", failures.size() == slot_failures ? "pass" : "fail");

  // Report every case before failing on the first
  size_t cases = sizeof(kRuleCases) / sizeof(kRuleCases[0]);
  std::printf("[core_model_rules] %zu of %zu cases match their hand count\n", cases - std::min(cases, slot_failures),
              cases);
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
