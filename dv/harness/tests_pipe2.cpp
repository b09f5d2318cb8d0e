// Load pipe tests
#include <algorithm>
#include <cstdio>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "pipe2_rig.h"
#include "tests.h"

namespace rdl {


// Three hits in one cycle on one or two banks, in every age order over the slots
bool testPipe2BankOrder(Bench& bench, const TestOptions& options) {
  const char* name = "pipe2_bank_order";
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  startQuietCore(bench, name, 0.0);
  if (!warmLines(bench, pcs, hotLines())) {
    return false;
  }
  int rounds = 0;
  int tries = 0;
  for (int banks = 1; banks <= 2 && !bench.failed(); ++banks) {
    for (int order = 0; order < 6 && !bench.failed(); ++order) {
      for (int repeat = 0; repeat < 2 && !bench.failed(); ++repeat) {
        // One bank for all, or one age alone on a second bank
        int alone = banks == 2 ? (order + repeat) % 3 : -1;
        const int* slots = kAgeOrders[order];
        std::string label = std::string(banks == 1 ? "one bank" : "two banks") + ", order " + orderText(slots);
        Attempt attempt;
        attempt.build = [&]() {
          uint64_t shared_bank = rng() % 8;
          uint64_t other_bank = (shared_bank + 1 + rng() % 7) % 8;
          int first_line = static_cast<int>(rng() % kHotLines);
          Round round;
          for (int age = 0; age < 3; ++age) {
            uint64_t bank = age == alone ? other_bank : shared_bank;
            round.load(pcs, hotLine(first_line + age) + bank * 8, 8, slots[age], age < 2 ? 2 : 1);
          }
          return round.done();
        };

        // The oldest load on each bank reads, a younger one on a taken bank retries
        attempt.judge = [&](const PortTracker& tracker, const Round&) {
          int64_t issue = lastPass(tracker, 0)->addr_cycle;
          std::string latencies;
          for (int age = 0; age < 3; ++age) {
            const Pass* pass = lastPass(tracker, static_cast<size_t>(age));
            bool oldest_on_bank = age == alone || age == (alone == 0 ? 1 : 0);
            int64_t latency = pass->wb_cycle - issue;
            latencies += " " + std::to_string(latency);
            if (oldest_on_bank) {
              check(bench, latency == kHitLatency && pass->wb_slot == slots[age], label,
                    "load of age " + std::to_string(age) + ", the oldest on its bank, wrote back on slot " +
                        std::to_string(pass->wb_slot) + " after " + std::to_string(latency) + " cycles, expected slot " +
                        std::to_string(slots[age]) + " after 4");
            } else {
              check(bench, latency > kHitLatency, label,
                    "load of age " + std::to_string(age) + " read a bank that an older load took in the same cycle (" +
                        std::to_string(latency) + " cycles)");
            }
          }
          std::printf("[%s] %s: latencies by age%s\n", name, label.c_str(), latencies.c_str());
        };
        if (!placeRound(bench, label, attempt, &tries)) {
          return false;
        }
        ++rounds;
      }
    }
  }
  std::printf("[%s] %d rounds checked in %d attempts\n", name, rounds, tries);
  return finishRun(bench);
}

// Misses of three pipes in one cycle: one line, and three new lines against the free MSHRs
bool testPipe2MissMerge(Bench& bench, const TestOptions& options) {
  const char* name = "pipe2_miss_merge";
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  startQuietCore(bench, name, 0.0);

  // Three loads to one new line
  for (int order = 0; order < 6 && !bench.failed(); ++order) {
    const int* slots = kAgeOrders[order];
    std::string label = "one line, order " + orderText(slots);
    uint64_t line = 0;
    int gets = 0;
    Attempt attempt;
    attempt.build = [&]() {
      line = freshLine();
      gets = 0;
      Round round;
      for (int age = 0; age < 3; ++age) {
        round.load(pcs, line + static_cast<uint64_t>(age * 3 + static_cast<int>(rng() % 2)) * 8, 8, slots[age],
                   age < 2 ? 2 : 1);
      }
      return round.done();
    };
    attempt.watch = [&](const PortEvents& events, const PortTracker&) { gets += events.get && events.line == (line >> 6) ? 1 : 0; };
    attempt.judge = [&](const PortTracker&, const Round&) {
      check(bench, gets == 1, label, std::to_string(gets) + " GetS for the line, expected exactly one");
      std::printf("[%s] %s: %d GetS for three misses\n", name, label.c_str(), gets);
    };
    attempt.idle = 16;
    if (!placeRound(bench, label, attempt)) {
      return false;
    }
  }

  // Three new lines with three to zero MSHRs left free by misses whose grants are held back
  for (int free_mshrs = 3; free_mshrs >= 0 && !bench.failed(); --free_mshrs) {
    int held = kMshrs - free_mshrs;
    const int* slots = kAgeOrders[free_mshrs % 6];
    std::string label = std::to_string(free_mshrs) + " MSHRs free";
    std::vector<uint64_t> lines;
    std::map<uint64_t, int> gets;
    int new_before_grant = 0;
    bool granted = false;
    size_t most_open = 0;
    Attempt attempt;
    attempt.build = [&]() {
      gets.clear();
      new_before_grant = 0;
      granted = false;
      most_open = 0;
      Round round;
      for (int i = 0; i < held; ++i) {
        uint64_t slow = freshLine();
        bench.l2().setLineDelay(slow >> 6, 200);
        round.load(pcs, slow, 8, -1, 1);
      }

      // Pairs dispatch in consecutive cycles, so these delays meet in one cycle after the held Gets
      lines = {freshLine(), freshLine(), freshLine()};
      int last = held + 2;
      for (int age = 0; age < 3; ++age) {
        int position = held + age;
        round.load(pcs, lines[static_cast<size_t>(age)] + 16, 8, slots[age], 24 + last / 2 - position / 2);
      }
      return round.done();
    };
    attempt.watch = [&](const PortEvents& events, const PortTracker&) {
      if (events.get) {
        ++gets[events.line];
        bool is_new = std::find(lines.begin(), lines.end(), events.line << 6) != lines.end();
        new_before_grant += is_new && !granted ? 1 : 0;
      }
      granted = granted || events.grant_done;
      most_open = std::max(most_open, bench.l2().openGets(0, false));
    };
    attempt.judge = [&](const PortTracker&, const Round&) {
      for (uint64_t line : lines) {
        check(bench, gets[line >> 6] == 1, label,
              std::to_string(gets[line >> 6]) + " GetS for line " + hexText(line) + ", expected exactly one");
      }
      check(bench, new_before_grant <= free_mshrs, label,
            std::to_string(new_before_grant) + " new lines requested before the first grant while " +
                std::to_string(free_mshrs) + " MSHRs were free");
      check(bench, most_open <= static_cast<size_t>(kMshrs), label,
            std::to_string(most_open) + " Gets open at once, more than the MSHRs");
      std::printf("[%s] %s: %d new lines requested before the first grant, at most %zu Gets open\n", name,
                  label.c_str(), new_before_grant, most_open);
    };
    attempt.idle = 16;
    if (!placeRound(bench, label, attempt)) {
      return false;
    }
  }
  return finishRun(bench);
}

// Eight loads merged into one miss, three of them on slot 2, woken by one fill
bool testPipe2FillWakesEight(Bench& bench, const TestOptions& options) {
  const char* name = "pipe2_fill_wakes_eight";
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  startQuietCore(bench, name, 0.0);

  // Pairs dispatch in consecutive cycles, so the loads issue 2 to 5 cycles after the first dispatch
  static const int kDelays[8] = {2, 2, 1, 2, 2, 1, 2, 2};
  static const int kSlots[8] = {-1, -1, kLoadSlot, -1, -1, kLoadSlot, -1, kLoadSlot};
  for (int round_index = 0; round_index < 6 && !bench.failed(); ++round_index) {
    std::string label = "round " + std::to_string(round_index);
    uint64_t line = 0;
    int gets = 0;
    int64_t grant = -1;
    Attempt attempt;
    attempt.build = [&]() {
      line = freshLine();
      gets = 0;
      grant = -1;
      Round round;
      for (int n = 0; n < 8; ++n) {
        int size = 1 << (rng() % 4);
        uint64_t va = line + static_cast<uint64_t>((n + round_index) % 8) * 8 + (rng() % (8 / size)) * size;
        round.load(pcs, va, size, kSlots[n], kDelays[n]);
      }
      return round.done();
    };
    attempt.watch = [&](const PortEvents& events, const PortTracker&) {
      gets += events.get && events.line == (line >> 6) ? 1 : 0;
      if (events.grant_done && grant < 0) {
        grant = static_cast<int64_t>(bench.now()) - 1;
      }
    };
    attempt.judge = [&](const PortTracker& tracker, const Round&) {
      int64_t last_issue = 0;
      for (size_t n = 0; n < 8; ++n) {
        const Pass* pass = lastPass(tracker, n);
        last_issue = std::max(last_issue, pass->addr_cycle);
        check(bench, pass->wb_cycle > grant, label,
              "load " + std::to_string(n) + " wrote back in cycle " + cycleText(pass->wb_cycle) +
                  ", before the grant of its line in cycle " + cycleText(grant));
      }
      check(bench, last_issue < grant, label, "a load issued after the grant, so it did not merge");
      check(bench, gets == 1, label, std::to_string(gets) + " GetS for eight loads to one line, expected one");
      std::printf("[%s] %s: 8 loads (3 on slot 2) issued by cycle %ld, grant in cycle %ld, %d GetS\n", name,
                  label.c_str(), static_cast<long>(last_issue), static_cast<long>(grant), gets);
    };
    attempt.idle = 16;
    if (!placeRound(bench, label, attempt)) {
      return false;
    }
  }
  return finishRun(bench);
}

// Forwarding to slot 2 from the SQ and the store buffer
bool testPipe2Forward(Bench& bench, const TestOptions& options) {
  const char* name = "pipe2_forward";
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
  for (int round_index = 0; round_index < 4 * kKinds && !bench.failed(); ++round_index) {
    Kind kind = static_cast<Kind>(round_index % kKinds);
    std::string label = std::string(kNames[kind]) + " round " + std::to_string(round_index);
    uint64_t dw = 0;
    size_t older = 0;
    Memory image;
    int64_t upgrade_sent = -1;
    int64_t upgrade_done = -1;
    Attempt attempt;
    attempt.build = [&]() {
      dw = hotLine(static_cast<int>(rng() % kHotLines)) + (rng() % 8) * 8;

      // A store buffer round stores to a new line held in S, so that the store waits for its upgrade
      if (kind == kStoreBuffer) {
        dw = freshLine() + (rng() % 8) * 8;
        static std::vector<ProgramOp> warm;
        warm = numbered({memOp(pcs.fresh(), false, dw, 8)});
        if (!bench.runProgram(warm, 20000) || !bench.idleFor(16)) {
          return Round().done();
        }
      }
      image = bench.ref().memory();
      upgrade_sent = -1;
      upgrade_done = -1;
      Round round;
      if (kind == kOlderAmo || kind == kOlderSc) {
        if (kind == kOlderSc) {
          ProgramOp lr = memOp(pcs.fresh(), false, dw, 8);
          lr.atomic = kLr;
          round.other(lr);
        }
        ProgramOp atomic = memOp(pcs.fresh(), false, dw, 8, rng());
        atomic.atomic = kind == kOlderAmo ? kAmo : kSc;
        atomic.amo = AMO_ADD;
        older = round.program.size();
        round.other(atomic);
        round.load(pcs, dw, 8, kLoadSlot, 2);
      } else {
        int size = kind == kPartialCover ? 2 : 8;
        ProgramOp store = memOp(pcs.fresh(), true, dw + (kind == kPartialCover ? 2 : 0), size, rng());
        store.data_delay = kind == kDataMissing ? 25 : 1;
        older = 0;
        round.add(store, -1, 1);
        // The store buffer case issues the load after the store has retired
        round.load(pcs, dw, 8, kLoadSlot, kind == kStoreBuffer ? 16 : 3);
      }
      return round.done();
    };
    attempt.watch = [&](const PortEvents& events, const PortTracker&) {
      if (events.get && events.line == (dw >> 6) && upgrade_sent < 0) {
        upgrade_sent = static_cast<int64_t>(bench.now()) - 1;
      }
      if (events.grant_done && upgrade_sent >= 0 && upgrade_done < 0) {
        upgrade_done = static_cast<int64_t>(bench.now()) - 1;
      }
    };
    attempt.judge = [&](const PortTracker& tracker, const Round& round) {
      size_t load = round.program.size() - 1;
      const Pass* load_pass = lastPass(tracker, load);
      const Pass* older_pass = lastPass(tracker, older);
      // The atomic has committed by now, so memory holds the value the load must return
      uint64_t expected = modelLoad(image, round.program, load);
      if (kind == kOlderAmo || kind == kOlderSc) {
        expected = 0;
        for (int byte = 0; byte < 8; ++byte) {
          expected |= static_cast<uint64_t>(bench.ref().memory().read(dw + static_cast<uint64_t>(byte))) << (8 * byte);
        }
      }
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
                "covered load wrote back in cycle " + cycleText(load_pass->wb_cycle) +
                    ", before the store data in cycle " + cycleText(older_pass->data_cycle));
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
          buffer_hits += upgrade_sent >= 0 && (upgrade_done < 0 || load_pass->wb_cycle < upgrade_done) ? 1 : 0;
          break;
        default:
          break;
      }
      std::printf("[%s] %s: load issued in cycle %ld, wrote back %s in cycle %ld, older op wrote back in %ld, "
                  "retired in %ld, upgrade sent in %ld and granted in %ld\n",
                  name, label.c_str(), static_cast<long>(load_pass->addr_cycle), hexText(load_pass->wb_data).c_str(),
                  static_cast<long>(load_pass->wb_cycle), static_cast<long>(older_pass->wb_cycle),
                  static_cast<long>(older_pass->retire_cycle), static_cast<long>(upgrade_sent),
                  static_cast<long>(upgrade_done));
    };
    attempt.idle = 48;
    if (!placeRound(bench, label, attempt)) {
      return false;
    }
  }
  std::printf("[%s] %d loads served while their store waited in the store buffer\n", name, buffer_hits);
  return finishRun(bench) && check(bench, buffer_hits > 0, "store buffer",
                                   "never reached: a slot 2 load written back before the upgrade of its store's line");
}

// Store address on slot 0 or 1 at offsets -3 to +3 of an aliasing younger load on slot 2
bool testPipe2AliasOffsets(Bench& bench, const TestOptions& options) {
  const char* name = "pipe2_alias_offsets";
  static const Shape kShapes[] = {{0, 8, 0, 8}, {4, 4, 0, 8}, {2, 2, 2, 2}, {0, 8, 5, 1}};
  constexpr int kStoreDelay = 8;
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  if (!setUp(bench, name, kModeBasic, 0.0)) {
    return false;
  }
  bench.core().setConfig(placingCore(true));
  if (!warmLines(bench, pcs, hotLines())) {
    return false;
  }
  int rounds = 0;
  int replays = 0;
  int store_slots[2] = {0, 0};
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
        std::string label = std::string(mode == kModeBasic ? "basic" : "aggressive") + " offset " +
                            std::to_string(offset) + " round " + std::to_string(rounds);
        Attempt attempt;
        attempt.build = [&]() {
          uint64_t dw = hotLine(static_cast<int>(rng() % kHotLines)) + (rng() % 8) * 8;
          Memory image = bench.ref().memory();
          uint64_t store_va = dw + static_cast<uint64_t>(shape.store_offset);
          uint8_t flip = static_cast<uint8_t>((1u << shape.store_size) - 1);
          ProgramOp store = memOp(pcs.fresh(), true, store_va, shape.store_size,
                                  storeValue(image, store_va, shape.store_size, flip, rng));
          store.data_delay = 1;
          Round round;
          round.add(store, -1, kStoreDelay);
          round.load(pcs, dw + static_cast<uint64_t>(shape.load_offset), shape.load_size, kLoadSlot,
                     kStoreDelay + offset);
          return round.done();
        };
        attempt.judge = [&](const PortTracker& tracker, const Round&) {
          const Pass* store = tracker.passes(0).front();
          const Pass* load = tracker.passes(1).front();
          check(bench, store->addr_slot == 0 || store->addr_slot == 1, label,
                "store address on slot " + std::to_string(store->addr_slot));
          ++store_slots[store->addr_slot & 1];
          replays += load->replay_cycle >= 0 ? 1 : 0;
        };
        if (!placeRound(bench, label, attempt)) {
          return false;
        }
        ++rounds;
      }
      std::printf("[%s] offset %d: retired values match, %d replays so far\n", name, offset, replays);
    }
  }
  std::printf("[%s] %d rounds, %d replays, store addresses on slot 0 %d times and on slot 1 %d times\n", name, rounds,
              replays, store_slots[0], store_slots[1]);
  return finishRun(bench) &&
         check(bench, store_slots[0] > 0 && store_slots[1] > 0, "cover",
               "never reached: store addresses on both slot 0 and slot 1");
}

// Flush of ops in pipe 2, then resets with pipe 2 busy and a slot 2 load right after each
bool testPipe2FlushReset(Bench& bench, const TestOptions& options) {
  const char* name = "pipe2_flush_reset";
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  CoreConfig core = placingCore(false);
  core.dispatch_first_ready = true;
  bench.core().setConfig(core);
  bench.l2().setConfig(slowMissL2(0.0));
  bench.reset(5);
  if (!warmLines(bench, pcs, hotLines())) {
    return false;
  }

  // Flush from a slot 2 hit 0 to 5 cycles after its issue, with a miss behind it
  int flushes = 0;
  for (int delay = 0; delay <= 5 && !bench.failed(); ++delay) {
    std::string label = "flush " + std::to_string(delay);
    int64_t flush_at = -1;
    Attempt attempt;
    attempt.build = [&]() {
      flush_at = -1;
      Round round;
      // Only the flushed load is placed, because the flush may come before the others issue
      round.other(memOp(pcs.fresh(), false, hotLine(delay) + 8, 8));
      round.load(pcs, hotLine(delay + 1) + 16, 8, kLoadSlot, 1);
      round.other(memOp(pcs.fresh(), false, freshLine(), 8));
      round.other(memOp(pcs.fresh(), false, hotLine(delay + 2) + 24, 4));
      return round.done();
    };
    attempt.watch = [&](const PortEvents&, const PortTracker& tracker) {
      std::vector<const Pass*> passes = tracker.passes(1);
      if (flush_at < 0 && !passes.empty() && passes.front()->addr_cycle >= 0 &&
          static_cast<int64_t>(bench.now()) >= passes.front()->addr_cycle + delay) {
        bench.core().flushAt(1);
        flush_at = static_cast<int64_t>(bench.now());
      }
    };
    attempt.judge = [&](const PortTracker& tracker, const Round&) {
      const Pass* target = tracker.passes(1).front();
      bool flushed = target->flush_cycle >= 0;
      flushes += flushed ? 1 : 0;
      check(bench, flushed, label, "the slot 2 load issued in cycle " + cycleText(target->addr_cycle) +
                                      " was not flushed by the flush asked in cycle " + cycleText(flush_at));
      bool written = target->wb_cycle >= 0 && target->wb_cycle <= target->flush_cycle;
      std::printf("[%s] %s: slot 2 load issued in cycle %ld, flushed in cycle %ld, %s\n", name, label.c_str(),
                  static_cast<long>(target->addr_cycle), static_cast<long>(target->flush_cycle),
                  written ? "after its writeback" : "before its writeback");
    };
    attempt.idle = 16;
    if (!placeRound(bench, label, attempt)) {
      return false;
    }
  }

  // Reset 1 to 4 cycles after a slot 2 issue, then a load on slot 2 in the first cycle it may issue.
  // A reset whose first load went to another slot is repeated.
  int first_cycle = 0;
  for (int delay = 1; delay <= 4 && !bench.failed(); ++delay) {
    std::string label = "reset " + std::to_string(delay);
    bool met = false;
    for (int count = 0; count < kAttempts && !met && !bench.failed(); ++count) {
      static std::vector<ProgramOp> busy;
      busy.clear();
      for (int n = 0; n < 8; ++n) {
        uint64_t va = n % 3 == 1 ? freshLine() : hotLine(delay + n) + static_cast<uint64_t>(n) * 8;
        busy.push_back(memOp(pcs.fresh(), false, va, 8));
      }
      busy = numbered(busy);
      bench.core().setProgram(&busy);
      int64_t slot2_issue = -1;
      for (int cycle = 0; cycle < 400 && !bench.failed(); ++cycle) {
        bench.tick();
        if (slot2_issue < 0 && ((bench.top().core_lsu_addr_valid_i >> kLoadSlot) & 1) != 0) {
          slot2_issue = static_cast<int64_t>(bench.now()) - 1;
        }
        if (slot2_issue >= 0 && static_cast<int64_t>(bench.now()) >= slot2_issue + delay) {
          break;
        }
      }
      if (slot2_issue < 0) {
        continue;
      }
      bench.reset(1 + delay % 3);
      uint64_t reset_end = bench.now();

      // Dispatch in the first ready cycle, address in the next, which is the first allowed
      Round after;
      after.load(pcs, hotLine(delay) + 32, 8, kLoadSlot, 1);
      after.load(pcs, hotLine(delay + 5) + 48, 8, -1, 1);
      after.done();
      static std::vector<ProgramOp> program;
      program = after.program;
      Memory image = bench.ref().memory();
      PortTracker tracker(bench, program);
      if (!runTracked(bench, tracker, program, 8000) || !bench.idleFor(16) ||
          !checkValues(bench, tracker, program, image, label)) {
        return false;
      }
      const Pass* first = tracker.passes(0).front();
      check(bench, first->dispatch_cycle == static_cast<int64_t>(bench.firstReadyCycle()), label,
            "first load dispatched in cycle " + cycleText(first->dispatch_cycle) + ", dispatch ready first high in cycle " +
                std::to_string(bench.firstReadyCycle()));
      met = placed(tracker, after);
      if (met) {
        ++first_cycle;
        std::printf("[%s] %s: reset %ld cycles after a slot 2 issue, ended in cycle %lu, first load dispatched in "
                    "cycle %ld and issued on slot 2 in cycle %ld, value %s\n",
                    name, label.c_str(), static_cast<long>(delay), static_cast<unsigned long>(reset_end),
                    static_cast<long>(first->dispatch_cycle), static_cast<long>(first->addr_cycle),
                    hexText(first->wb_data).c_str());
      }
    }
    if (!met && !bench.failed()) {
      bench.fail(label + ": no reset of " + std::to_string(kAttempts) +
                 " was followed by a slot 2 issue in the first cycle, or met pipe 2 busy");
    }
  }
  std::printf("[%s] %d flushes from a slot 2 load, %d first-cycle slot 2 loads after reset\n", name, flushes,
              first_cycle);
  return finishRun(bench);
}

// rdl_lsuctl turned off and on under load traffic on every slot
bool testPipe2LsuctlToggle(Bench& bench, const TestOptions& options) {
  const char* name = "pipe2_lsuctl_toggle";
  std::mt19937_64 rng(options.seed);
  PcPool pcs;
  startQuietCore(bench, name, 0.0);
  if (!warmLines(bench, pcs, hotLines())) {
    return false;
  }
  CoreConfig core = placingCore(false);
  core.addr_delay_max = 3;
  core.load_slot_prob = 0.6;
  bench.core().setConfig(core);
  std::vector<ProgramOp> program;
  for (int n = 0; n < 1500; ++n) {
    uint64_t line =
        rng() % 10 == 0 ? coldLine(static_cast<int>(rng() % 96)) : hotLine(static_cast<int>(rng() % kHotLines));
    int size = 1 << (rng() % 4);
    uint64_t va = line + (rng() % 8) * 8 + (rng() % (8 / size)) * size;
    program.push_back(memOp(pcs.fresh(), rng() % 5 == 0, va, size, rng()));
  }
  program = numbered(program);

  // Toggle every 150 to 400 cycles; the writes that turn it on set every bit, and each is read back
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

  // While the pipe is off, slot 2 carries only loads that entered pipe 2 before the setting took effect
  int off_issued = 0;
  int on_slot2 = 0;
  int drained = 0;
  for (size_t i = 0; i < program.size(); ++i) {
    for (const Pass* pass : tracker.passes(i)) {
      if (pass->is_store || pass->wb_cycle < 0) {
        continue;
      }
      uint64_t issue = static_cast<uint64_t>(pass->addr_cycle);
      uint64_t written = static_cast<uint64_t>(pass->wb_cycle);
      uint64_t off_start = written + 1;
      while (off_start > 0 && !bench.loadPipeOn(off_start - 1)) {
        --off_start;
      }
      bool written_off = off_start <= written;
      if (written_off && pass->wb_slot == kLoadSlot) {
        ++drained;
        check(bench, issue < off_start, "op " + std::to_string(i),
              "load issued in cycle " + std::to_string(issue) + " wrote back on slot 2 in cycle " +
                  std::to_string(written) + ", while the load pipe has been off since cycle " +
                  std::to_string(off_start));
      }
      if (pass->addr_slot == kLoadSlot && written_off && issue >= off_start) {
        ++off_issued;
      } else if (pass->addr_slot == kLoadSlot && bench.loadPipeOn(issue) && pass->wb_slot == kLoadSlot) {
        ++on_slot2;
      }
    }
  }
  std::printf("[%s] %d toggles, %d slot 2 loads issued and written back while off, %d written back on slot 2 "
              "while on, %d slot 2 writebacks of loads in pipe 2 when it was turned off\n",
              name, toggles, off_issued, on_slot2, drained);
  return finishRun(bench) &&
         check(bench, off_issued >= 20 && on_slot2 >= 20, "cover",
               "never reached: 20 slot 2 loads with the pipe off and 20 written back on slot 2 with it on");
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
