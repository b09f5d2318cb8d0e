// Load pipe tests
#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "pipe2_slots.h"
#include "port_rig.h"
#include "tests.h"
#include "xlate_env.h"

namespace rdl {

namespace {

constexpr int kMshrs = 8;
constexpr int64_t kHitLatency = 4;
constexpr uint64_t kFreshBase = 0xA4000000ull;

// Age orders of three loads: entry a is the slot of the load of age a
const int kAgeOrders[6][3] = {{0, 1, 2}, {0, 2, 1}, {1, 0, 2}, {1, 2, 0}, {2, 0, 1}, {2, 1, 0}};

// Line never touched before, one per call
uint64_t freshLine() {
  static uint64_t next = kFreshBase;
  uint64_t line = next;
  next += 64 * 67;
  return line;
}

// Address issued on one slot a fixed number of cycles after dispatch
ProgramOp onSlot(ProgramOp op, int slot, int delay) {
  pinSlot(op, slot);
  op.addr_delay = delay;
  return op;
}

// Fails the test when the core model cannot place an address on a chosen slot
bool slotsReady(Bench& bench) {
  if (!slotPinning()) {
    bench.fail("the core model cannot pin an address operand to a slot, so no round can be placed");
  }
  return !bench.failed();
}

ProgramOp slotLoad(PcPool& pcs, uint64_t va, int size, int slot, int delay) {
  return onSlot(memOp(pcs.fresh(), false, va, size), slot, delay);
}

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
PortEvents trackedTick(Bench& bench, PortTracker& tracker) {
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
    Unpacker fields(fromPort(top.l2_lsu_resp_i, ClusterResp::kWidth));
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

bool runEvents(Bench& bench, PortTracker& tracker, const std::vector<ProgramOp>& program, uint64_t max_cycles,
               const std::function<void(const PortEvents&)>& watch) {
  bench.noteTouched(program);
  bench.core().setProgram(&program);
  uint64_t start = bench.now();
  while (!bench.core().done() && !bench.failed()) {
    PortEvents events = trackedTick(bench, tracker);
    if (watch) {
      watch(events);
    }
    if (bench.now() - start > max_cycles) {
      bench.fail("cycle limit of " + std::to_string(max_cycles) + " reached");
    }
  }
  return !bench.failed();
}

const Pass* lastPass(const PortTracker& tracker, size_t prog) {
  std::vector<const Pass*> passes = tracker.passes(prog);
  return passes.empty() ? nullptr : passes.back();
}

// Every load of the round retired the value program order gives
bool checkValues(Bench& bench, const PortTracker& tracker, const std::vector<ProgramOp>& program, const Memory& image,
                 const std::string& label) {
  for (size_t i = 0; i < program.size(); ++i) {
    if (!program[i].reads() || program[i].atomic != kPlain) {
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

// Translated runs: the core model checks every value through the translation, so only the retire is required
bool checkRetired(Bench& bench, const PortTracker& tracker, size_t count, const std::string& label) {
  for (size_t i = 0; i < count; ++i) {
    const Pass* pass = lastPass(tracker, i);
    check(bench, pass != nullptr && pass->retire_cycle >= 0, label, "op " + std::to_string(i) + " never retired");
  }
  return !bench.failed();
}

// The address went out on its slot in its cycle
bool checkIssued(Bench& bench, const Pass* pass, int slot, int64_t cycle, const std::string& label,
                 const std::string& what) {
  return check(bench, pass != nullptr && pass->addr_slot == slot && pass->addr_cycle == cycle, label,
               what + " issued on slot " + std::to_string(pass == nullptr ? -1 : pass->addr_slot) + " in cycle " +
                   cycleText(pass == nullptr ? -1 : pass->addr_cycle) + ", wanted slot " + std::to_string(slot) +
                   " in cycle " + cycleText(cycle));
}

void startQuietCore(Bench& bench, const char* name, double shared) {
  CoreConfig core = steadyCore();
  bench.core().setConfig(core);
  bench.l2().setConfig(slowMissL2(shared));
  bench.reset(5);
  for (int i = 0; i < 200 && bench.firstReadyCycle() == 0; ++i) {
    bench.tick();
  }
  std::printf("[%s] conservative mode, misses take 30 cycles\n", name);
}

}  // namespace

// Three hits in one cycle on one or two banks, in every age order over the slots
bool testPipe2BankOrder(Bench& bench, const TestOptions& options) {
  const char* name = "pipe2_bank_order";
  if (!slotsReady(bench)) {
    return false;
  }
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  startQuietCore(bench, name, 0.0);
  if (!warmLines(bench, pcs, hotLines())) {
    return false;
  }
  int rounds = 0;
  for (int banks = 1; banks <= 2 && !bench.failed(); ++banks) {
    for (int order = 0; order < 6 && !bench.failed(); ++order) {
      for (int repeat = 0; repeat < 2 && !bench.failed(); ++repeat) {
        // Pick the bank of each age; with two banks one age is alone
        int alone = banks == 2 ? (order + repeat) % 3 : -1;
        uint64_t shared_bank = rng() % 8;
        uint64_t other_bank = (shared_bank + 1 + rng() % 7) % 8;
        int first_line = static_cast<int>(rng() % kHotLines);
        std::vector<ProgramOp> program;
        for (int age = 0; age < 3; ++age) {
          uint64_t bank = age == alone ? other_bank : shared_bank;
          uint64_t va = hotLine(first_line + age) + bank * 8;
          program.push_back(slotLoad(pcs, va, 8, kAgeOrders[order][age], age < 2 ? 2 : 1));
        }
        program = numbered(program);
        Memory image = bench.ref().memory();
        PortTracker tracker(bench, program);
        std::string label = std::string(banks == 1 ? "one bank" : "two banks") + ", order " +
                            std::to_string(kAgeOrders[order][0]) + std::to_string(kAgeOrders[order][1]) +
                            std::to_string(kAgeOrders[order][2]);
        if (!runTracked(bench, tracker, program, 4000) || !bench.idleFor(8)) {
          return false;
        }
        const Pass* first = lastPass(tracker, 0);
        int64_t issue = first == nullptr ? -1 : first->addr_cycle;
        for (int age = 0; age < 3; ++age) {
          checkIssued(bench, lastPass(tracker, static_cast<size_t>(age)), kAgeOrders[order][age], issue, label,
                      "load of age " + std::to_string(age));
        }
        if (bench.failed()) {
          return false;
        }

        // The oldest load on each bank reads, the younger one on it retries
        std::string latencies;
        for (int age = 0; age < 3; ++age) {
          const Pass* pass = lastPass(tracker, static_cast<size_t>(age));
          bool oldest_on_bank = age == alone || age == (alone == 0 ? 1 : 0);
          int64_t latency = pass->wb_cycle - issue;
          latencies += " " + std::to_string(latency);
          if (oldest_on_bank) {
            check(bench, latency == kHitLatency && pass->wb_slot == kAgeOrders[order][age], label,
                  "load of age " + std::to_string(age) + ", the oldest on its bank, wrote back on slot " +
                      std::to_string(pass->wb_slot) + " after " + std::to_string(latency) +
                      " cycles, expected slot " + std::to_string(kAgeOrders[order][age]) + " after 4");
          } else {
            check(bench, latency > kHitLatency, label,
                  "load of age " + std::to_string(age) + " read a bank that an older load took in the same cycle (" +
                      std::to_string(latency) + " cycles)");
          }
        }
        checkValues(bench, tracker, program, image, label);
        std::printf("[%s] %s: latencies by age%s\n", name, label.c_str(), latencies.c_str());
        ++rounds;
      }
    }
  }
  std::printf("[%s] %d rounds checked\n", name, rounds);
  return finishRun(bench);
}

// Misses of three pipes in one cycle: one line, and three new lines against the free MSHRs
bool testPipe2MissMerge(Bench& bench, const TestOptions& options) {
  const char* name = "pipe2_miss_merge";
  if (!slotsReady(bench)) {
    return false;
  }
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  startQuietCore(bench, name, 0.0);

  // Three loads to one new line
  for (int order = 0; order < 6 && !bench.failed(); ++order) {
    uint64_t line = freshLine();
    std::vector<ProgramOp> program;
    for (int age = 0; age < 3; ++age) {
      uint64_t va = line + static_cast<uint64_t>(age * 3 + static_cast<int>(rng() % 2)) * 8;
      program.push_back(slotLoad(pcs, va, 8, kAgeOrders[order][age], age < 2 ? 2 : 1));
    }
    program = numbered(program);
    Memory image = bench.ref().memory();
    PortTracker tracker(bench, program);
    int gets = 0;
    std::string label = "one line, order " + std::to_string(order);
    if (!runEvents(bench, tracker, program, 4000, [&](const PortEvents& events) {
          gets += events.get && events.line == (line >> 6) ? 1 : 0;
        }) ||
        !bench.idleFor(16)) {
      return false;
    }
    int64_t issue = lastPass(tracker, 0)->addr_cycle;
    for (int age = 0; age < 3; ++age) {
      checkIssued(bench, lastPass(tracker, static_cast<size_t>(age)), kAgeOrders[order][age], issue, label,
                  "miss of age " + std::to_string(age));
    }
    check(bench, gets == 1, label, std::to_string(gets) + " GetS for the line, expected exactly one");
    checkValues(bench, tracker, program, image, label);
    std::printf("[%s] %s: %d GetS for three misses\n", name, label.c_str(), gets);
  }

  // Three new lines with three to zero MSHRs left free by slow misses
  for (int free_mshrs = 3; free_mshrs >= 0 && !bench.failed(); --free_mshrs) {
    int held = kMshrs - free_mshrs;
    std::vector<uint64_t> slow;
    std::vector<ProgramOp> program;
    for (int i = 0; i < held; ++i) {
      slow.push_back(freshLine());
      bench.l2().setLineDelay(slow.back() >> 6, 200);
      program.push_back(onSlot(memOp(pcs.fresh(), false, slow.back(), 8), i % 2, 1));
    }
    std::vector<uint64_t> lines = {freshLine(), freshLine(), freshLine()};
    int order = free_mshrs % 6;
    // Pairs dispatch in consecutive cycles, so the delays meet in one cycle, after the held Gets have left
    int last = held + 2;
    for (int age = 0; age < 3; ++age) {
      int position = held + age;
      program.push_back(slotLoad(pcs, lines[static_cast<size_t>(age)] + 16, 8, kAgeOrders[order][age],
                                 24 + last / 2 - position / 2));
    }
    program = numbered(program);
    Memory image = bench.ref().memory();
    PortTracker tracker(bench, program);
    std::map<uint64_t, int> gets;
    int new_before_grant = 0;
    bool slow_granted = false;
    size_t most_open = 0;
    std::string label = std::to_string(free_mshrs) + " MSHRs free";
    if (!runEvents(bench, tracker, program, 8000, [&](const PortEvents& events) {
          if (events.get) {
            ++gets[events.line];
            bool is_new = std::find(lines.begin(), lines.end(), events.line << 6) != lines.end();
            new_before_grant += is_new && !slow_granted ? 1 : 0;
          }
          slow_granted = slow_granted || events.grant_done;
          most_open = std::max(most_open, bench.l2().openGets(0, false));
        }) ||
        !bench.idleFor(16)) {
      return false;
    }
    int64_t issue = lastPass(tracker, static_cast<size_t>(held))->addr_cycle;
    for (int age = 0; age < 3; ++age) {
      checkIssued(bench, lastPass(tracker, static_cast<size_t>(held + age)), kAgeOrders[order][age], issue, label,
                  "miss of age " + std::to_string(age));
    }
    for (uint64_t line : lines) {
      check(bench, gets[line >> 6] == 1, label,
            std::to_string(gets[line >> 6]) + " GetS for line " + hexText(line) + ", expected exactly one");
    }
    check(bench, new_before_grant <= free_mshrs, label,
          std::to_string(new_before_grant) + " new lines requested while only " + std::to_string(free_mshrs) +
              " MSHRs were free");
    check(bench, most_open <= static_cast<size_t>(kMshrs), label,
          std::to_string(most_open) + " Gets open at once, more than the MSHRs");
    checkValues(bench, tracker, program, image, label);
    std::printf("[%s] %s: %d new lines requested before the first slow grant, at most %zu Gets open\n", name,
                label.c_str(), new_before_grant, most_open);
  }
  return finishRun(bench);
}

// Eight loads merged into one miss, three of them on slot 2, woken by one fill
bool testPipe2FillWakesEight(Bench& bench, const TestOptions& options) {
  const char* name = "pipe2_fill_wakes_eight";
  if (!slotsReady(bench)) {
    return false;
  }
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  startQuietCore(bench, name, 0.0);
  static const int kSlots[8] = {0, 1, 2, 0, 1, 2, 0, 2};
  int rounds = 0;
  for (int round = 0; round < 6 && !bench.failed(); ++round) {
    uint64_t line = freshLine();
    std::vector<ProgramOp> program;
    for (int n = 0; n < 8; ++n) {
      int size = 1 << (rng() % 4);
      uint64_t va = line + static_cast<uint64_t>((n + round) % 8) * 8 + (rng() % (8 / size)) * size;
      // Dispatch pairs go out in consecutive cycles, so the loads issue 2 to 5 cycles after the first dispatch
      static const int kDelays[8] = {2, 2, 1, 2, 2, 1, 1, 1};
      program.push_back(slotLoad(pcs, va, size, kSlots[n], kDelays[n] + (n >= 6 ? 1 : 0)));
    }
    program = numbered(program);
    Memory image = bench.ref().memory();
    PortTracker tracker(bench, program);
    int gets = 0;
    int64_t grant = -1;
    std::string label = "round " + std::to_string(round);
    if (!runEvents(bench, tracker, program, 4000, [&](const PortEvents& events) {
          gets += events.get && events.line == (line >> 6) ? 1 : 0;
          if (events.grant_done && grant < 0) {
            grant = static_cast<int64_t>(bench.now()) - 1;
          }
        }) ||
        !bench.idleFor(16)) {
      return false;
    }
    int slot2 = 0;
    int64_t last_issue = 0;
    for (size_t n = 0; n < 8; ++n) {
      const Pass* pass = lastPass(tracker, n);
      check(bench, pass != nullptr && pass->addr_slot == kSlots[n], label, "load " + std::to_string(n) + " not on its slot");
      if (bench.failed()) {
        return false;
      }
      slot2 += pass->addr_slot == kLoadSlot ? 1 : 0;
      last_issue = std::max(last_issue, pass->addr_cycle);
      check(bench, pass->wb_cycle > grant, label,
            "load " + std::to_string(n) + " wrote back in cycle " + cycleText(pass->wb_cycle) +
                ", before the grant of its line in cycle " + cycleText(grant));
    }
    check(bench, last_issue < grant, label, "a load issued after the grant, so it did not merge");
    check(bench, gets == 1, label, std::to_string(gets) + " GetS for eight loads to one line, expected one");
    checkValues(bench, tracker, program, image, label);
    std::printf("[%s] %s: 8 loads (%d on slot 2) issued by cycle %ld, grant in cycle %ld, %d GetS\n", name,
                label.c_str(), slot2, static_cast<long>(last_issue), static_cast<long>(grant), gets);
    ++rounds;
  }
  return finishRun(bench);
}

// Forwarding to slot 2 from the SQ and the store buffer
bool testPipe2Forward(Bench& bench, const TestOptions& options) {
  const char* name = "pipe2_forward";
  if (!slotsReady(bench)) {
    return false;
  }
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  // Every line is granted in S, so a committed store waits in the store buffer for its upgrade
  startQuietCore(bench, name, 1.0);
  if (!warmLines(bench, pcs, hotLines())) {
    return false;
  }
  enum Kind { kFullCover, kPartialCover, kDataMissing, kOlderAmo, kOlderSc, kStoreBuffer, kKinds };
  static const char* const kNames[kKinds] = {"full cover", "partial cover", "data missing", "older AMO",
                                              "older SC", "store buffer"};
  int buffer_hits = 0;
  for (int round = 0; round < 4 * kKinds && !bench.failed(); ++round) {
    Kind kind = static_cast<Kind>(round % kKinds);
    uint64_t dw = hotLine(static_cast<int>(rng() % kHotLines)) + (rng() % 8) * 8;
    Memory image = bench.ref().memory();
    std::vector<ProgramOp> program;
    size_t older = 0;
    if (kind == kOlderAmo || kind == kOlderSc) {
      if (kind == kOlderSc) {
        ProgramOp lr = memOp(pcs.fresh(), false, dw, 8);
        lr.atomic = kLr;
        program.push_back(lr);
      }
      ProgramOp atomic = memOp(pcs.fresh(), false, dw, 8, rng());
      atomic.atomic = kind == kOlderAmo ? kAmo : kSc;
      atomic.amo = AMO_ADD;
      older = program.size();
      program.push_back(atomic);
      program.push_back(slotLoad(pcs, dw, 8, kLoadSlot, 2));
    } else {
      int size = kind == kPartialCover ? 2 : 8;
      ProgramOp store = memOp(pcs.fresh(), true, dw + (kind == kPartialCover ? 2 : 0), size, rng());
      store.addr_delay = 1;
      store.data_delay = kind == kDataMissing ? 25 : 1;
      program.push_back(store);
      // The store buffer case issues the load after the store has retired
      program.push_back(slotLoad(pcs, dw, 8, kLoadSlot, kind == kStoreBuffer ? 16 : 3));
    }
    program = numbered(program);
    size_t load = program.size() - 1;
    PortTracker tracker(bench, program);
    int64_t upgrade_done = -1;
    int64_t upgrade_sent = -1;
    std::string label = std::string(kNames[kind]) + " round " + std::to_string(round);
    if (!runEvents(bench, tracker, program, 6000, [&](const PortEvents& events) {
          if (events.get && events.line == (dw >> 6) && upgrade_sent < 0) {
            upgrade_sent = static_cast<int64_t>(bench.now()) - 1;
          }
          if (events.grant_done && upgrade_sent >= 0 && upgrade_done < 0) {
            upgrade_done = static_cast<int64_t>(bench.now()) - 1;
          }
        }) ||
        !bench.idleFor(48)) {
      return false;
    }
    const Pass* load_pass = lastPass(tracker, load);
    const Pass* older_pass = lastPass(tracker, older);
    if (!check(bench, load_pass != nullptr && older_pass != nullptr && load_pass->addr_slot == kLoadSlot, label,
               "load not issued on slot 2")) {
      return false;
    }
    uint64_t expected = modelLoad(image, program, load);
    check(bench, load_pass->wb_data == expected, label,
          "slot 2 load returned " + hexText(load_pass->wb_data) + ", program order gives " + hexText(expected));
    switch (kind) {
      case kFullCover:
        check(bench, tracker.passes(load).size() == 1, label, "fully covered load was dispatched again");
        break;
      case kPartialCover:
        check(bench, load_pass->wb_cycle > older_pass->retire_cycle, label,
              "partly covered load wrote back in cycle " + cycleText(load_pass->wb_cycle) +
                  ", before the store retired in cycle " + cycleText(older_pass->retire_cycle));
        break;
      case kDataMissing:
        check(bench, load_pass->wb_cycle > older_pass->data_cycle, label,
              "covered load wrote back in cycle " + cycleText(load_pass->wb_cycle) + ", before the store data in cycle " +
                  cycleText(older_pass->data_cycle));
        break;
      case kOlderAmo:
      case kOlderSc:
        check(bench, load_pass->wb_cycle > older_pass->wb_cycle, label,
              "load wrote back in cycle " + cycleText(load_pass->wb_cycle) + ", before the older atomic in cycle " +
                  cycleText(older_pass->wb_cycle));
        break;
      case kStoreBuffer:
        check(bench, load_pass->addr_cycle > older_pass->retire_cycle, label,
              "load issued before the store retired, so the store was not in the store buffer");
        if (upgrade_done < 0 || load_pass->wb_cycle < upgrade_done) {
          ++buffer_hits;
        }
        break;
      default:
        break;
    }
    std::printf("[%s] %s: load issued in cycle %ld, wrote back %s in cycle %ld, older op wrote back in %ld, retired "
                "in %ld, upgrade done in %ld\n",
                name, label.c_str(), static_cast<long>(load_pass->addr_cycle), hexText(load_pass->wb_data).c_str(),
                static_cast<long>(load_pass->wb_cycle), static_cast<long>(older_pass->wb_cycle),
                static_cast<long>(older_pass->retire_cycle), static_cast<long>(upgrade_done));
  }
  std::printf("[%s] %d loads served while their store waited in the store buffer\n", name, buffer_hits);
  return finishRun(bench) && check(bench, buffer_hits > 0, "store buffer", "never reached: a slot 2 load written back "
                                                                            "before the upgrade of its store's line");
}

// Store address on slot 0 or 1 at offsets -3 to +3 of an aliasing younger load on slot 2
bool testPipe2AliasOffsets(Bench& bench, const TestOptions& options) {
  const char* name = "pipe2_alias_offsets";
  if (!slotsReady(bench)) {
    return false;
  }
  static const Shape kShapes[] = {{0, 8, 0, 8}, {4, 4, 0, 8}, {2, 2, 2, 2}, {0, 8, 5, 1}};
  constexpr int kStoreDelay = 8;
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  if (!setUp(bench, name, kModeBasic, 0.0) || !warmLines(bench, pcs, hotLines())) {
    return false;
  }
  int rounds = 0;
  int replays = 0;
  for (uint64_t mode : {kModeBasic, kModeAggressive}) {
    if (mode != kModeBasic) {
      writeCsr(bench, kCsrMdpctl, mode);
      for (int i = 0; i < 6; ++i) {
        bench.tick();
      }
      std::printf("[%s] predictor mode %lu\n", name, static_cast<unsigned long>(mode));
    }
    for (int offset = -3; offset <= 3 && !bench.failed(); ++offset) {
      for (const Shape& shape : kShapes) {
        uint64_t dw = hotLine(static_cast<int>(rng() % kHotLines)) + (rng() % 8) * 8;
        Memory image = bench.ref().memory();
        uint64_t store_va = dw + static_cast<uint64_t>(shape.store_offset);
        uint8_t flip = static_cast<uint8_t>((1u << shape.store_size) - 1);
        int store_slot = rounds % 2;
        ProgramOp store = onSlot(memOp(pcs.fresh(), true, store_va, shape.store_size,
                                       storeValue(image, store_va, shape.store_size, flip, rng)),
                                 store_slot, kStoreDelay);
        store.data_delay = 1;
        ProgramOp load = slotLoad(pcs, dw + static_cast<uint64_t>(shape.load_offset), shape.load_size, kLoadSlot,
                                  kStoreDelay + offset);
        std::vector<ProgramOp> program = numbered({store, load});
        PortTracker tracker(bench, program);
        std::string label = std::string(mode == kModeBasic ? "basic" : "aggressive") + " offset " +
                            std::to_string(offset) + " round " + std::to_string(rounds);
        if (!runTracked(bench, tracker, program, 4000) || !bench.idleFor(8)) {
          return false;
        }
        const Pass* store_pass = lastPass(tracker, 0);
        const Pass* load_first = tracker.passes(1).empty() ? nullptr : tracker.passes(1).front();
        if (!check(bench, store_pass != nullptr && load_first != nullptr, label, "ops not dispatched")) {
          return false;
        }
        checkIssued(bench, store_pass, store_slot, store_pass->dispatch_cycle + kStoreDelay, label, "store address");
        checkIssued(bench, load_first, kLoadSlot, store_pass->addr_cycle + offset, label, "load");
        replays += load_first->replay_cycle >= 0 ? 1 : 0;
        checkValues(bench, tracker, program, image, label);
        ++rounds;
      }
      std::printf("[%s] offset %d: retired values match, %d replays so far\n", name, offset, replays);
    }
  }
  std::printf("[%s] %d rounds, %d replays\n", name, rounds, replays);
  return finishRun(bench);
}

// Flush of ops in pipe 2, then resets with pipe 2 busy and a slot 2 load right after each
bool testPipe2FlushReset(Bench& bench, const TestOptions& options) {
  const char* name = "pipe2_flush_reset";
  if (!slotsReady(bench)) {
    return false;
  }
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  CoreConfig core = steadyCore();
  core.dispatch_first_ready = true;
  bench.core().setConfig(core);
  bench.l2().setConfig(slowMissL2(0.0));
  bench.reset(5);
  if (!warmLines(bench, pcs, hotLines())) {
    return false;
  }

  // Flush from a slot 2 load 0 to 5 cycles after its issue
  int flushes = 0;
  for (int delay = 0; delay <= 5 && !bench.failed(); ++delay) {
    std::vector<ProgramOp> program;
    program.push_back(slotLoad(pcs, hotLine(delay) + 8, 8, 0, 1));
    program.push_back(slotLoad(pcs, hotLine(delay + 1) + 16, 8, kLoadSlot, 1));
    program.push_back(slotLoad(pcs, freshLine(), 8, kLoadSlot, 2));
    program.push_back(slotLoad(pcs, hotLine(delay + 2) + 24, 4, 1, 1));
    program = numbered(program);
    Memory image = bench.ref().memory();
    PortTracker tracker(bench, program);
    int64_t flush_at = -1;
    bool asked = false;
    if (!runTracked(bench, tracker, program, 6000, [&]() {
          const Pass* target = tracker.passes(1).empty() ? nullptr : tracker.passes(1).front();
          if (!asked && target != nullptr && target->addr_cycle >= 0 &&
              static_cast<int64_t>(bench.now()) >= target->addr_cycle + delay) {
            bench.core().flushAt(1);
            flush_at = static_cast<int64_t>(bench.now());
            asked = true;
          }
        }) ||
        !bench.idleFor(16)) {
      return false;
    }
    flushes += tracker.flushes().empty() ? 0 : 1;
    checkValues(bench, tracker, program, image, "flush " + std::to_string(delay));
    std::printf("[%s] flush asked in cycle %ld, %d cycles after the slot 2 issue, %zu flushes seen\n", name,
                static_cast<long>(flush_at), delay, tracker.flushes().size());
  }

  // Reset 1 to 4 cycles after slot 2 loads issue, then a slot 2 load in the first cycle it may issue
  int first_cycle = 0;
  for (int delay = 1; delay <= 4 && !bench.failed(); ++delay) {
    static std::vector<ProgramOp> busy;
    busy = numbered({slotLoad(pcs, hotLine(delay) + 32, 8, kLoadSlot, 1), slotLoad(pcs, freshLine(), 8, kLoadSlot, 2),
                     slotLoad(pcs, hotLine(delay + 3) + 40, 8, 0, 1), slotLoad(pcs, hotLine(delay + 4), 8, kLoadSlot, 2)});
    bench.core().setProgram(&busy);
    int64_t slot2_issue = -1;
    for (int cycle = 0; cycle < 400 && !bench.failed(); ++cycle) {
      bench.tick();
      Vrdl_top& top = bench.top();
      if (slot2_issue < 0 && ((top.core_lsu_addr_valid_i >> kLoadSlot) & 1) != 0) {
        slot2_issue = static_cast<int64_t>(bench.now()) - 1;
      }
      if (slot2_issue >= 0 && static_cast<int64_t>(bench.now()) >= slot2_issue + delay) {
        break;
      }
    }
    if (!check(bench, slot2_issue >= 0, "reset " + std::to_string(delay), "no slot 2 issue before the reset")) {
      return false;
    }
    bench.reset(1 + delay % 3);
    uint64_t reset_end = bench.now();

    // Dispatch in the first ready cycle, address in the next, which is the first allowed
    static std::vector<ProgramOp> after;
    after = numbered({slotLoad(pcs, hotLine(delay) + 32, 8, kLoadSlot, 1), slotLoad(pcs, hotLine(delay + 5) + 48, 8, 0, 1)});
    Memory image = bench.ref().memory();
    PortTracker tracker(bench, after);
    if (!runTracked(bench, tracker, after, 8000) || !bench.idleFor(16)) {
      return false;
    }
    const Pass* first = lastPass(tracker, 0);
    bool in_first = first != nullptr && first->dispatch_cycle == static_cast<int64_t>(bench.firstReadyCycle()) &&
                    first->addr_slot == kLoadSlot && first->addr_cycle == first->dispatch_cycle + 1;
    first_cycle += in_first ? 1 : 0;
    check(bench, in_first, "reset " + std::to_string(delay),
          "first load dispatched in cycle " + cycleText(first == nullptr ? -1 : first->dispatch_cycle) +
              ", dispatch ready first high in cycle " + std::to_string(bench.firstReadyCycle()) +
              ", address on slot " + std::to_string(first == nullptr ? -1 : first->addr_slot) + " in cycle " +
              cycleText(first == nullptr ? -1 : first->addr_cycle));
    checkValues(bench, tracker, after, image, "reset " + std::to_string(delay));
    if (first == nullptr) {
      return false;
    }
    std::printf("[%s] reset %d cycles after a slot 2 issue (reset ended in cycle %lu), first load issued in cycle "
                "%ld on slot %d, value %s\n",
                name, delay, static_cast<unsigned long>(reset_end), static_cast<long>(first->addr_cycle),
                first->addr_slot, hexText(first->wb_data).c_str());
  }
  std::printf("[%s] %d flushes from a slot 2 load, %d first-cycle slot 2 loads after reset\n", name, flushes,
              first_cycle);
  return finishRun(bench) && check(bench, flushes == 6, "flush", "never reached: six flushes from a slot 2 load");
}

// rdl_lsuctl turned off and on under load traffic on every slot
bool testPipe2LsuctlToggle(Bench& bench, const TestOptions& options) {
  const char* name = "pipe2_lsuctl_toggle";
  if (!slotsReady(bench)) {
    return false;
  }
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  startQuietCore(bench, name, 0.0);
  if (!warmLines(bench, pcs, hotLines())) {
    return false;
  }
  std::vector<ProgramOp> program;
  for (int n = 0; n < 1500; ++n) {
    uint64_t line = rng() % 10 == 0 ? coldLine(static_cast<int>(rng() % 96)) : hotLine(static_cast<int>(rng() % kHotLines));
    int size = 1 << (rng() % 4);
    uint64_t va = line + (rng() % 8) * 8 + (rng() % (8 / size)) * size;
    bool is_store = rng() % 5 == 0;
    ProgramOp op = memOp(pcs.fresh(), is_store, va, size, rng());
    if (!is_store && rng() % 2 == 0) {
      pinSlot(op, kLoadSlot);
    }
    program.push_back(op);
  }
  program = numbered(program);
  CoreConfig core = steadyCore();
  core.oldest_first = false;
  core.addr_delay_max = 3;
  bench.core().setConfig(core);

  // Toggle every 150 to 400 cycles; odd writes set every bit, which must read back as 1
  uint64_t next_toggle = bench.now() + 100;
  bool on = true;
  int toggles = 0;
  PortTracker tracker(bench, program);
  if (!runTracked(bench, tracker, program, 400000, [&]() {
        if (bench.now() >= next_toggle) {
          on = !on;
          writeCsr(bench, kCsrLsuctl, on ? ~0ull : 0);
          CsrReq read;
          read.addr = kCsrLsuctl;
          bench.queueCsr(read);
          next_toggle = bench.now() + 150 + rng() % 250;
          ++toggles;
        }
      })) {
    return false;
  }
  if (!on) {
    writeCsr(bench, kCsrLsuctl, 1);
  }

  // While off, an operand issued on slot 2 may not write back on slot 2
  int off_issued = 0;
  int on_slot2 = 0;
  for (size_t i = 0; i < program.size(); ++i) {
    for (const Pass* pass : tracker.passes(i)) {
      if (pass->is_store || pass->addr_slot != kLoadSlot || pass->wb_cycle < 0) {
        continue;
      }
      uint64_t issue = static_cast<uint64_t>(pass->addr_cycle);
      uint64_t written = static_cast<uint64_t>(pass->wb_cycle);
      bool off_throughout = true;
      for (uint64_t cycle = issue; cycle <= written; ++cycle) {
        off_throughout = off_throughout && !bench.loadPipeOn(cycle);
      }
      if (off_throughout) {
        ++off_issued;
        check(bench, pass->wb_slot != kLoadSlot, "op " + std::to_string(i),
              "load issued on slot 2 in cycle " + std::to_string(issue) +
                  " with the load pipe off wrote back on slot 2 in cycle " + std::to_string(written));
      } else if (bench.loadPipeOn(issue) && pass->wb_slot == kLoadSlot) {
        ++on_slot2;
      }
    }
  }
  std::printf("[%s] %d toggles, %d slot 2 loads issued and written back while off, %d written back on slot 2 "
              "while on\n",
              name, toggles, off_issued, on_slot2);
  return finishRun(bench) &&
         check(bench, off_issued >= 20 && on_slot2 >= 20, "cover",
               "never reached: 20 slot 2 loads with the pipe off and 20 written back on slot 2 with it on");
}

// DTLB misses of three pipes in one cycle, and a miss while a walk is in flight
bool testPipe2DtlbMiss(Bench& bench, const TestOptions& options) {
  const char* name = "pipe2_dtlb_miss";
  if (!slotsReady(bench)) {
    return false;
  }
  constexpr uint64_t kVa = 0x0000000050000000ull;
  constexpr uint64_t kPa = 0x0000000150000000ull;
  constexpr int kPages = 12;
  std::mt19937_64 rng(options.seed);
  XlateEnv env(bench, options.seed);
  env.space(0x21, SATP_SV39);
  for (int page = 0; page < kPages; ++page) {
    env.map(Mapping{kVa + static_cast<uint64_t>(page) * kPageBytes, (kPa >> kPageShift) + static_cast<uint64_t>(page) * 5,
                    0, kPteR | kPteW | kPteA | kPteD, 0x21});
  }
  env.attach();
  bench.core().setConfig(steadyCore());
  bench.l2().setConfig(slowMissL2(0.0));
  WalkerConfig walker;
  walker.req_ready_prob = 1.0;
  walker.min_latency = 20;
  walker.max_latency = 30;
  env.walker().setConfig(walker);
  bench.reset(5);
  for (int i = 0; i < 200 && bench.firstReadyCycle() == 0; ++i) {
    bench.tick();
  }
  if (!env.openPmp() || !env.enter(PRIV_SUPERVISOR, SATP_SV39, 0x21, false, false)) {
    return false;
  }
  PcPool pcs;
  auto pageVa = [&](int page) { return kVa + static_cast<uint64_t>(page) * kPageBytes + (rng() % 64) * 8; };
  int rounds = 0;
  for (int round = 0; round < 8 && !bench.failed(); ++round) {
    // Empty the TLB
    static std::vector<ProgramOp> sfence;
    ProgramOp op;
    op.pc = 0x80007000ull;
    op.atomic = kSfence;
    sfence = {op};
    if (!bench.runProgram(sfence, 20000) || !bench.idleFor(8)) {
      return false;
    }
    bool one_page = round % 4 == 3;
    bool in_flight = round % 4 == 2;
    int first = static_cast<int>(rng() % (kPages - 3));
    std::vector<ProgramOp> program;
    const int* order = kAgeOrders[round % 6];
    for (int age = 0; age < 3; ++age) {
      int page = one_page ? first : first + age;
      int delay = age < 2 ? 2 : 1;
      // The third access follows 6 cycles later, while the first walk is in flight
      if (in_flight && age == 2) {
        delay += 6;
      }
      program.push_back(slotLoad(pcs, pageVa(page), 8, order[age], delay));
    }
    program = numbered(program);
    PortTracker tracker(bench, program);
    int open = 0;
    int most_open = 0;
    int walks = 0;
    std::string label = std::string(one_page ? "one page" : in_flight ? "miss during a walk" : "three pages") +
                        ", round " + std::to_string(round);
    if (!runEvents(bench, tracker, program, 8000, [&](const PortEvents& events) {
          open -= events.walk_resp ? 1 : 0;
          if (events.walk) {
            ++open;
            ++walks;
          }
          most_open = std::max(most_open, open);
        }) ||
        !bench.idleFor(16)) {
      return false;
    }
    int expected_walks = one_page ? 1 : 3;
    check(bench, most_open <= 1, label, std::to_string(most_open) + " walks in flight at once, the walker port takes one");
    check(bench, walks == expected_walks, label,
          std::to_string(walks) + " walks for " + std::to_string(expected_walks) + " pages");
    if (!in_flight) {
      int64_t issue = lastPass(tracker, 0)->addr_cycle;
      for (int age = 0; age < 3; ++age) {
        checkIssued(bench, lastPass(tracker, static_cast<size_t>(age)), order[age], issue, label,
                    "access of age " + std::to_string(age));
      }
    }
    checkRetired(bench, tracker, program.size(), label);
    std::printf("[%s] %s: %d walks, at most %d in flight\n", name, label.c_str(), walks, most_open);
    ++rounds;
  }
  return env.leave() && bench.checkTails() && bench.readBack(200000) && bench.sweepAndCompare(400000);
}

// Split loads on slot 2 across pages: faults on either part, and the page-crossing entries full
bool testPipe2SplitPages(Bench& bench, const TestOptions& options) {
  const char* name = "pipe2_split_pages";
  if (!slotsReady(bench)) {
    return false;
  }
  constexpr uint64_t kVa = 0x0000000060000000ull;
  constexpr uint64_t kPa = 0x0000000160000000ull;
  // Pages in order: open, unmapped, open, wide frame, open, PMP denied, open, then six open
  enum PageKind { kOpen, kUnmapped, kWide, kDenied };
  static const PageKind kLayout[] = {kOpen, kUnmapped, kOpen, kWide, kOpen, kDenied, kOpen,
                                     kOpen, kOpen,     kOpen, kOpen, kOpen, kOpen};
  constexpr int kPages = static_cast<int>(sizeof(kLayout) / sizeof(kLayout[0]));
  std::mt19937_64 rng(options.seed);
  XlateEnv env(bench, options.seed);
  env.space(0x21, SATP_SV39);
  uint64_t denied_frame = 0;
  for (int page = 0; page < kPages; ++page) {
    uint64_t va = kVa + static_cast<uint64_t>(page) * kPageBytes;
    uint64_t ppn = (kPa >> kPageShift) + static_cast<uint64_t>(page) * 3;
    uint64_t rw = kPteR | kPteW | kPteA | kPteD;
    if (kLayout[page] == kWide) {
      ppn |= 1ull << (kPaddrWidth - kPageShift);
    } else if (kLayout[page] == kDenied) {
      denied_frame = ppn << kPageShift;
    }
    if (kLayout[page] != kUnmapped) {
      env.map(Mapping{va, ppn, 0, rw, 0x21});
    }
  }
  env.attach();
  CoreConfig core = steadyCore();
  core.allow_faults = true;
  bench.core().setConfig(core);
  bench.l2().setConfig(slowMissL2(0.0));
  WalkerConfig walker;
  walker.req_ready_prob = 1.0;
  walker.min_latency = 30;
  walker.max_latency = 40;
  env.walker().setConfig(walker);
  bench.reset(5);
  for (int i = 0; i < 200 && bench.firstReadyCycle() == 0; ++i) {
    bench.tick();
  }
  uint64_t napot = (denied_frame >> 2) | ((kPageBytes >> 3) - 1);
  if (!env.writeCsr(kCsrPmpAddr0, napot) || !env.writeCsr(kCsrPmpCfg0, kPmpNapot | kPmpL) || !env.openPmp() ||
      !env.enter(PRIV_SUPERVISOR, SATP_SV39, 0x21, false, false)) {
    return false;
  }
  PcPool pcs;

  // Each fault page with the part before it and the part after it faulting
  int faults = 0;
  for (int page = 1; page < 7 && !bench.failed(); ++page) {
    if (kLayout[page] == kOpen) {
      continue;
    }
    for (int faulting_part = 1; faulting_part >= 0; --faulting_part) {
      uint64_t boundary = kVa + static_cast<uint64_t>(faulting_part == 1 ? page : page + 1) * kPageBytes;
      int size = 2 << (rng() % 3);
      uint64_t va = boundary - 1 - rng() % static_cast<uint64_t>(size - 1);
      static std::vector<ProgramOp> program;
      program = numbered({slotLoad(pcs, va, size, kLoadSlot, 1)});
      Fault expected = env.model().fault(program[0]);
      uint64_t tval = faulting_part == 0 ? va : boundary;
      std::string label = "page " + std::to_string(page) + " part " + std::to_string(faulting_part);
      if (!check(bench, expected.exception && expected.tval == tval, label,
                 "translation model gives no fault with tval " + hexText(tval))) {
        return false;
      }
      PortTracker tracker(bench, program);
      int64_t fault_cycle = -1;
      int fault_slot = -1;
      if (!runEvents(bench, tracker, program, 8000, [&](const PortEvents&) {
            const CoreSample& sample = bench.lastSample();
            for (int slot = 0; slot < kWbSlots; ++slot) {
              if (sample.wb_valid[slot] && sample.wb[slot].exception && sample.wb[slot].data == tval &&
                  sample.wb[slot].cause == expected.cause) {
                fault_cycle = static_cast<int64_t>(bench.now()) - 1;
                fault_slot = slot;
              }
            }
          }) ||
          !bench.idleFor(8)) {
        return false;
      }
      const Pass* pass = lastPass(tracker, 0);
      check(bench, pass != nullptr && pass->addr_slot == kLoadSlot, label, "split load not issued on slot 2");
      check(bench, fault_cycle >= 0, label,
            "no writeback of cause " + std::to_string(expected.cause) + " with tval " + hexText(tval));
      std::printf("[%s] %s: %d-byte load at %s, cause %d tval %s on writeback slot %d\n", name, label.c_str(), size,
                  hexText(va).c_str(), expected.cause, hexText(tval).c_str(), fault_slot);
      ++faults;
    }
  }

  // Page-crossing loads on slot 2 behind two that hold both entries through slow walks
  static std::vector<ProgramOp> sfence;
  ProgramOp fence;
  fence.pc = 0x80007000ull;
  fence.atomic = kSfence;
  sfence = {fence};
  int crossings = 0;
  for (int round = 0; round < 4 && !bench.failed(); ++round) {
    if (!bench.runProgram(sfence, 20000) || !bench.idleFor(8)) {
      return false;
    }
    std::vector<ProgramOp> program;
    for (int n = 0; n < 6; ++n) {
      int page = 6 + (n + round) % 6;
      uint64_t boundary = kVa + static_cast<uint64_t>(page + 1) * kPageBytes;
      int size = 2 << (rng() % 3);
      uint64_t va = boundary - 1 - rng() % static_cast<uint64_t>(size - 1);
      int slot = n < 2 ? n : kLoadSlot;
      program.push_back(slotLoad(pcs, va, size, slot, n < 2 ? 1 : n - n / 2));
    }
    program = numbered(program);
    PortTracker tracker(bench, program);
    if (!runTracked(bench, tracker, program, 20000) || !bench.idleFor(16)) {
      return false;
    }
    checkRetired(bench, tracker, program.size(), "crossing round " + std::to_string(round));
    for (size_t n = 0; n < program.size(); ++n) {
      const Pass* pass = lastPass(tracker, n);
      crossings += pass != nullptr && pass->addr_slot == kLoadSlot ? 1 : 0;
    }
    std::printf("[%s] crossing round %d: six page-crossing loads retired with program-order values\n", name, round);
  }
  std::printf("[%s] %d faults, %d page-crossing loads on slot 2\n", name, faults, crossings);
  return env.leave() && bench.checkTails() && bench.readBack(200000) && bench.sweepAndCompare(400000) &&
         check(bench, faults == 6 && crossings == 16, "cover", "never reached: every fault and crossing case");
}

const std::vector<TestEntry>& pipe2Tests() {
  static const std::vector<TestEntry> tests = {
      {"pipe2_bank_order", testPipe2BankOrder},
      {"pipe2_miss_merge", testPipe2MissMerge},
      {"pipe2_fill_wakes_eight", testPipe2FillWakesEight},
      {"pipe2_forward", testPipe2Forward},
      {"pipe2_alias_offsets", testPipe2AliasOffsets},
      {"pipe2_flush_reset", testPipe2FlushReset},
      {"pipe2_lsuctl_toggle", testPipe2LsuctlToggle},
      {"pipe2_dtlb_miss", testPipe2DtlbMiss},
      {"pipe2_split_pages", testPipe2SplitPages},
  };
  return tests;
}

}  // namespace rdl
