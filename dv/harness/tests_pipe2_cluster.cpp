// Load pipe tests on the cluster bench
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "cluster_common.h"
#include "pipe2_rig.h"
#include "tests.h"

namespace rdl {

namespace {

constexpr int kLoadPipeSlot = 2;
constexpr uint64_t kPipeLines = 0x80400000ull;

ProgramOp pinned(ProgramOp op, int slot, int delay) {
  pinSlot(op, slot);
  op.addr_delay = delay;
  return op;
}

std::string hexOf(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

// Port events of core 0 that the hooks follow
struct SnoopRound {
  int offset = 0;
  uint64_t line = 0;
  uint64_t va = 0;
  int64_t dispatch = -1;
  int64_t release = -1;
  int64_t snoop = -1;
  int64_t issue = -1;
  int slot = -1;
  int64_t put = -1;
};

// Virtual address on one address slot of a core's port
uint64_t slotAddress(Vrdl_top& top, int slot) {
  Bits addr = fromPort(top.core_lsu_addr_i, kAddrSlots * AddrIssue::kWidth);
  Bits slot_bits = addr.slice(slot * AddrIssue::kWidth, AddrIssue::kWidth);
  Unpacker fields(slot_bits);
  fields.field(1);
  fields.field(kQueuePtrWidth);
  uint64_t base = fields.field(kXlen);
  int64_t offset = static_cast<int64_t>(fields.field(kOffsetWidth) << 52) >> 52;
  return base + static_cast<uint64_t>(offset);
}

}  // namespace

// A snoop or an eviction of a line while a load to it is in each stage of pipe 2
bool testPipe2SnoopStages(ClusterBench& bench, const TestOptions&) {
  const char* name = "pipe2_snoop_stages";
  enum Kind { kInvalidate, kShare, kEvict, kKinds };
  static const char* const kNames[kKinds] = {"SnpInv", "SnpShared", "eviction"};
  constexpr int kDelay = 16;
  constexpr int kRoundAttempts = 40;
  startQuiet(bench);
  std::set<int> sets;
  SnoopRound round;
  bool armed = false;

  // Hold core 0's snoop until its cycle
  bench.setDriveHook([&](std::vector<L2Drive>& drives) {
    if (armed && drives[0].snoop_valid && (round.release < 0 || static_cast<int64_t>(bench.now()) < round.release)) {
      drives[0].snoop_valid = false;
    }
  });
  bench.setPortHook([&](int core, const L2Drive& drive, const L2Sample& sample) {
    if (core != 0 || !armed) {
      return;
    }
    int64_t now = static_cast<int64_t>(bench.now());
    Vrdl_top& top = bench.top(0);
    if (round.dispatch < 0 && bench.coreSample(0).dispatch_ready && top.core_lsu_dispatch_valid_i != 0) {
      round.dispatch = now;
      round.release = round.release == 0 ? 0 : now + kDelay + round.offset;
    }
    for (int slot = 0; slot < kAddrSlots; ++slot) {
      if (round.issue < 0 && ((top.core_lsu_addr_valid_i >> slot) & 1) != 0 && slotAddress(top, slot) == round.va) {
        round.issue = now;
        round.slot = slot;
      }
    }
    if (round.snoop < 0 && drive.snoop_valid && sample.snoop_ready) {
      round.snoop = now;
    }
    if (round.put < 0 && sample.req_valid && drive.req_ready && sample.req.op == REQ_PUT_M &&
        sample.req.line_addr == (round.line >> 6)) {
      round.put = now;
    }
  });

  int aligned = 0;
  int rounds = 0;
  int attempts = 0;
  int evicted = 0;
  int index = 0;
  for (int kind = 0; kind < kKinds && !bench.failed(); ++kind) {
    for (int offset = -3; offset <= 5 && !bench.failed(); ++offset) {
      std::string label = std::string(kNames[kind]) + " offset " + std::to_string(offset);
      bool met = false;
      for (int count = 0; count < kRoundAttempts && !met && !bench.failed(); ++count, ++index, ++attempts) {
        // Make a new line dirty in core 0
        uint64_t line = kPipeLines + static_cast<uint64_t>(index % 60) * 64 * 65 + static_cast<uint64_t>(index / 60) * 0x100000;
        sets.insert(setOf(line));
        round = SnoopRound();
        armed = false;
        std::vector<ProgramOp> own = {bench.store(0, line + 8), bench.load(0, line + 16)};
        if (!bench.run({&own, nullptr}, 20000) || !bench.quiesce(16)) {
          return false;
        }

        // Load on slot 2 with the snoop or the conflicting misses at the offset
        round.offset = offset;
        round.line = line;
        std::vector<ProgramOp> core0 = {pinned(bench.load(0, line + 8 * static_cast<uint64_t>(index % 8)),
                                               kLoadPipeSlot, kDelay)};
        round.va = core0.front().vaddr();
        std::vector<ProgramOp> core1;
        if (kind == kInvalidate) {
          phantomStore(bench, line + 24);
        } else if (kind == kShare) {
          core1.push_back(bench.load(1, line + 32));
        } else {
          // Two misses a cycle from 3 cycles before the offset, so that one of them evicts the line
          for (int way = 1; way <= 8; ++way) {
            core0.push_back(pinned(bench.load(0, line + static_cast<uint64_t>(way) * 4096), -1,
                                   kDelay + offset - 3 + (way - 1) / 2 - way / 2));
          }
          round.release = 0;
        }
        armed = true;
        if (!bench.run({&core0, core1.empty() ? nullptr : &core1}, 20000) || !bench.quiesce(16)) {
          return false;
        }
        armed = false;
        met = round.slot == kLoadPipeSlot && round.issue == round.dispatch + kDelay;
        if (kind != kEvict && round.snoop < 0) {
          bench.fail(label + ": the snoop was never taken");
        }
      }
      if (!met) {
        bench.fail(label + ": the load never went out on slot 2 in its cycle in " + std::to_string(kRoundAttempts) +
                   " attempts");
        break;
      }
      if (kind == kEvict) {
        evicted += round.put >= 0 ? 1 : 0;
        std::printf("[%s] %s: load issued on slot 2 in cycle %ld, PutM of its line in cycle %ld\n", name,
                    label.c_str(), static_cast<long>(round.issue), static_cast<long>(round.put));
      } else {
        bool on_offset = round.snoop - round.issue == offset;
        aligned += on_offset ? 1 : 0;
        std::printf("[%s] %s: load issued on slot 2 in cycle %ld, snoop taken in cycle %ld%s\n", name,
                    label.c_str(), static_cast<long>(round.issue), static_cast<long>(round.snoop),
                    on_offset ? "" : " (offset missed)");
      }
      ++rounds;
    }
  }
  bench.setDriveHook(nullptr);
  bench.setPortHook(nullptr);
  std::printf("[%s] %d rounds in %d attempts, %d snoops at their offset, %d evictions seen\n", name, rounds,
              attempts, aligned, evicted);
  summary(bench);
  if (!settleAndCheck(bench, quietCore(), sets)) {
    return false;
  }
  return reached(bench, aligned >= 9, "half of the snoops taken at their offset from the slot 2 issue") &&
         reached(bench, evicted >= 5, "five evictions of the line of a slot 2 load");
}

// SnpAckData under snoop response backpressure, and fills with their beats spread out
bool testPipe2SnoopBackpressure(ClusterBench& bench, const TestOptions&) {
  const char* name = "pipe2_snoop_backpressure";
  struct Pattern {
    int before;
    int between;
    int fill_gap;
  };
  static const Pattern kPatterns[] = {{1, 0, 0}, {4, 0, 1}, {0, 1, 5}, {0, 4, 0}, {2, 3, 1}, {1, 1, 5}, {5, 5, 3}};
  startQuiet(bench);
  std::set<int> sets;
  Pattern pattern = {0, 0, 0};
  int held_before = 0;
  int held_between = 0;
  int64_t beat0_fill = -1;
  std::vector<int64_t> fill_gaps;
  Beat beats[2];
  int beats_seen = 0;

  // Stall core 0's snoop response and spread its fill beats
  bench.setDriveHook([&](std::vector<L2Drive>& drives) {
    Vrdl_top& top = bench.top(0);
    ClusterSresp sresp = unpackClusterSresp(fromPort(top.lsu_l2_sresp_o, ClusterSresp::kWidth));
    if (top.lsu_l2_sresp_valid_o && sresp.op == SRESP_SNOOP_ACK_DATA) {
      if (sresp.beat == 0 && held_before < pattern.before) {
        drives[0].sresp_ready = false;
        ++held_before;
      } else if (sresp.beat == 1 && held_between < pattern.between) {
        drives[0].sresp_ready = false;
        ++held_between;
      } else {
        drives[0].sresp_ready = true;
      }
    }
    if (drives[0].resp_valid && drives[0].resp.beat == 1 && drives[0].resp.op != RESP_PUT_ACK && beat0_fill >= 0 &&
        static_cast<int64_t>(bench.now()) <= beat0_fill + pattern.fill_gap) {
      drives[0].resp_valid = false;
    }
  });
  int slot2_issues = 0;
  bench.setPortHook([&](int core, const L2Drive& drive, const L2Sample& sample) {
    if (core != 0) {
      return;
    }
    int64_t now = static_cast<int64_t>(bench.now());
    slot2_issues += (bench.top(0).core_lsu_addr_valid_i >> kLoadPipeSlot) & 1;
    if (drive.resp_valid && sample.resp_ready && drive.resp.op != RESP_PUT_ACK && drive.resp.op != RESP_GRANT_M_CLEAN) {
      if (drive.resp.beat == 0) {
        beat0_fill = now;
      } else if (beat0_fill >= 0) {
        fill_gaps.push_back(now - beat0_fill - 1);
        beat0_fill = -1;
      }
    }
    if (sample.sresp_valid && drive.sresp_ready && sample.sresp.op == SRESP_SNOOP_ACK_DATA && beats_seen < 2) {
      beats[sample.sresp.beat & 1] = sample.sresp.data;
      ++beats_seen;
    }
  });

  int rounds = 0;
  int close_fills = 0;
  int spread_fills = 0;
  for (const Pattern& chosen : kPatterns) {
    if (bench.failed()) {
      break;
    }
    pattern = chosen;
    held_before = 0;
    held_between = 0;
    beats_seen = 0;
    fill_gaps.clear();
    uint64_t line = kPipeLines + 0x200000ull + static_cast<uint64_t>(rounds) * 64 * 67;
    uint64_t other = line + 0x10000ull;
    sets.insert(setOf(line));
    sets.insert(setOf(other));

    // Core 0 writes the whole line and loads another on slot 2, both filled with spread beats
    std::vector<ProgramOp> own;
    for (int dw = 0; dw < 8; ++dw) {
      // One slot 2 issue a cycle, from the cycle after the first dispatch
      own.push_back(pinned(bench.load(0, other + static_cast<uint64_t>(dw) * 8), kLoadPipeSlot, 1 + dw - dw / 2));
    }
    std::vector<uint64_t> values(8);
    for (int dw = 0; dw < 8; ++dw) {
      own.push_back(bench.store(0, line + static_cast<uint64_t>(dw) * 8));
      values[static_cast<size_t>(dw)] = own.back().value;
    }
    if (!bench.run({&own, nullptr}, 20000) || !bench.quiesce(16)) {
      return false;
    }

    // Core 1 reads it, which takes the dirty line from core 0 with SnpAckData
    std::vector<ProgramOp> reader = {bench.load(1, line), bench.load(1, line + 56)};
    reader[1].dep_base = 0;
    if (!bench.run({nullptr, &reader}, 20000) || !bench.quiesce(16)) {
      return false;
    }
    std::string label = "pattern " + std::to_string(rounds);
    if (beats_seen != 2) {
      bench.fail(label + ": " + std::to_string(beats_seen) + " SnpAckData beats from core 0, expected 2");
      return false;
    }
    for (int dw = 0; dw < 8 && !bench.failed(); ++dw) {
      uint64_t seen = 0;
      uint64_t held = 0;
      for (int byte = 0; byte < 8; ++byte) {
        seen |= static_cast<uint64_t>(beats[dw / 4][(dw % 4) * 8 + byte]) << (8 * byte);
        held |= static_cast<uint64_t>(bench.l2().memory().read(line + static_cast<uint64_t>(dw * 8 + byte)))
                << (8 * byte);
      }
      if (seen != values[static_cast<size_t>(dw)] || held != values[static_cast<size_t>(dw)]) {
        bench.fail(label + ": doubleword " + std::to_string(dw) + " of the SnpAckData carries " + hexOf(seen) +
                   ", the L2 holds " + hexOf(held) + ", core 0 stored " + hexOf(values[static_cast<size_t>(dw)]));
      }
    }
    if (held_before != pattern.before || held_between != pattern.between) {
      bench.fail(label + ": snoop response ready was held low " + std::to_string(held_before) + " and " +
                 std::to_string(held_between) + " cycles, the pattern asks for " + std::to_string(pattern.before) +
                 " and " + std::to_string(pattern.between));
    }
    std::string gaps;
    for (int64_t gap : fill_gaps) {
      gaps += " " + std::to_string(gap);
      close_fills += gap <= 1 ? 1 : 0;
      spread_fills += gap >= 3 ? 1 : 0;
    }
    std::printf("[%s] %s: ready low %d cycles before beat 0 and %d between, fill gaps%s, SnpAckData matches the L2\n",
                name, label.c_str(), held_before, held_between, gaps.c_str());
    ++rounds;
  }
  bench.setDriveHook(nullptr);
  bench.setPortHook(nullptr);
  std::printf("[%s] %d rounds, %d addresses issued on slot 2 by core 0, %d fills with beats at most a cycle apart "
              "and %d with three cycles or more between them\n",
              name, rounds, slot2_issues, close_fills, spread_fills);
  summary(bench);
  return settleAndCheck(bench, quietCore(), sets) &&
         reached(bench, slot2_issues >= 8, "eight slot 2 loads of core 0 waiting on spread fills") &&
         reached(bench, close_fills > 0 && spread_fills > 0, "fill beats a cycle apart and three or more apart");
}

const std::vector<ClusterTestEntry>& pipe2ClusterTests() {
  static const std::vector<ClusterTestEntry> tests = {
      {"pipe2_snoop_stages", 2, testPipe2SnoopStages},
      {"pipe2_snoop_backpressure", 2, testPipe2SnoopBackpressure},
  };
  return tests;
}

}  // namespace rdl
