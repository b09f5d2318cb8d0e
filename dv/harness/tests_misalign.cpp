// Misaligned and page-crossing access tests
#include <algorithm>
#include <cstdio>
#include <map>
#include <sstream>

#include "tests.h"
#include "xlate_env.h"

namespace rdl {

namespace {

// Virtual layout of the directed tests: a 2 MB page, then 4 KB pages that alternate between open pages and
// pages whose access faults, then a run of adjacent open pages
constexpr uint64_t kMegaVa = 0x0000000040000000ull;
constexpr uint64_t kMegaPa = 0x0000000240000000ull;
constexpr uint64_t kSmallVa = kMegaVa + 0x200000ull;
constexpr uint64_t kSmallPa = 0x0000000130000000ull;
constexpr uint64_t kSpareVa = kSmallVa + 0x100000ull;
constexpr uint64_t kSparePa = 0x0000000138000000ull;
constexpr int kSpareCount = 8;

enum FaultPage { kFaultUnmapped = 0, kFaultReadOnly, kFaultWide, kFaultNoPmp, kFaultKinds };

// Pages with A or D clear, and a gigapage whose root entry points beyond the physical address width
constexpr uint64_t kAccessedClearVa = kSpareVa + 0x20000ull;
constexpr uint64_t kDirtyClearVa = kSpareVa + 0x21000ull;
constexpr uint64_t kWidePointerVa = 0x0000000080000000ull;

uint64_t openPage(int index) { return kSmallVa + static_cast<uint64_t>(2 * index) * kPageBytes; }
uint64_t faultPage(int kind) { return kSmallVa + static_cast<uint64_t>(2 * kind + 1) * kPageBytes; }
uint64_t smallFrame(uint64_t va) { return kSmallPa + ((va - kSmallVa) >> kPageShift) * 3 * kPageBytes; }
uint64_t sparePage(int index) { return kSpareVa + static_cast<uint64_t>(index) * kPageBytes; }

std::string hex(uint64_t value) {
  std::ostringstream out;
  out << "0x" << std::hex << value;
  return out.str();
}

uint64_t pick(std::mt19937_64& rng, uint64_t count) { return std::uniform_int_distribution<uint64_t>(0, count - 1)(rng); }

ProgramOp makeAccess(int64_t seq, bool is_store, uint64_t va, int size, uint64_t value = 0) {
  ProgramOp op;
  op.seq = seq;
  op.pc = 0x80006000ull + static_cast<uint64_t>(seq) * 4;
  op.is_store = is_store;
  op.size = size;
  op.offset = static_cast<int32_t>((seq * 40) % 4096) - 2048;
  op.base = va - static_cast<uint64_t>(static_cast<int64_t>(op.offset));
  op.value = value;
  return op;
}

// Writebacks and address issues seen at the core ports in one cycle
struct CoreActivity {
  bool addr[kAddrSlots] = {};
  uint64_t addr_va[kAddrSlots] = {};
  bool wb[kWbSlots] = {};
  Writeback wb_op[kWbSlots];
};

CoreActivity coreTick(Bench& bench) {
  bench.tick();
  CoreActivity activity;
  const CoreSample& sample = bench.lastSample();
  Vrdl_top& top = bench.top();
  Bits addr = fromPort(top.core_lsu_addr_i, kAddrSlots * AddrIssue::kWidth);
  for (int slot = 0; slot < kWbSlots; ++slot) {
    activity.wb[slot] = sample.wb_valid[slot];
    activity.wb_op[slot] = sample.wb[slot];
  }
  for (int slot = 0; slot < kAddrSlots; ++slot) {
    activity.addr[slot] = (top.core_lsu_addr_valid_i >> slot) & 1;
    Bits slot_bits = addr.slice(slot * AddrIssue::kWidth, AddrIssue::kWidth);
    Unpacker fields(slot_bits);
    fields.field(1);
    fields.field(kQueuePtrWidth);
    uint64_t base = fields.field(kXlen);
    uint64_t offset = fields.field(kOffsetWidth);
    int64_t signed_offset = static_cast<int64_t>(offset << 52) >> 52;
    activity.addr_va[slot] = base + static_cast<uint64_t>(signed_offset);
  }
  return activity;
}

template <typename Watch>
bool runCore(Bench& bench, const std::vector<ProgramOp>& program, uint64_t max_cycles, Watch&& watch) {
  bench.noteTouched(program);
  bench.core().setProgram(&program);
  uint64_t start = bench.now();
  while (!bench.core().done() && !bench.failed()) {
    watch(coreTick(bench));
    if (bench.now() - start > max_cycles) {
      bench.fail("cycle limit of " + std::to_string(max_cycles) + " reached");
    }
  }
  return !bench.failed();
}

bool reachedMisalign(Bench& bench, bool condition, const std::string& what) {
  if (!condition && !bench.failed()) {
    bench.fail("never reached: " + what);
  }
  return !bench.failed();
}

// Runs a program, counts the checked writebacks of one of its ops and notes a Get for one line. A second
// writeback means that the op was dispatched again, because it or an older op replayed.
bool runCounting(Bench& bench, const std::vector<ProgramOp>& program, int64_t seq, uint64_t line, int& writebacks,
                 bool& fetched) {
  writebacks = 0;
  bench.core().setWritebackObserver([&](const ProgramOp& op, uint64_t, uint64_t, uint64_t) {
    writebacks += op.seq == seq ? 1 : 0;
  });
  bool ok = runCore(bench, program, 40000, [&](const CoreActivity&) {
    ClusterReq req = unpackClusterReq(fromPort(bench.top().lsu_l2_req_o, ClusterReq::kWidth));
    fetched = fetched || (bench.top().lsu_l2_req_valid_o && req.op != REQ_PUT_M && req.line_addr == line);
  });
  bench.core().setWritebackObserver(nullptr);
  return ok && bench.idleFor(8);
}

// Sv39 space of the directed tests, with PMP open except for one page
void buildLayout(XlateEnv& env, uint16_t asid) {
  env.space(asid, SATP_SV39);
  uint64_t rw = kPteR | kPteW | kPteA | kPteD;
  env.map(Mapping{kMegaVa, kMegaPa >> kPageShift, 1, rw, asid});
  for (int index = 0; index <= kFaultKinds; ++index) {
    env.map(Mapping{openPage(index), smallFrame(openPage(index)) >> kPageShift, 0, rw, asid});
  }
  env.map(Mapping{faultPage(kFaultReadOnly), smallFrame(faultPage(kFaultReadOnly)) >> kPageShift, 0,
                  kPteR | kPteA | kPteD, asid});
  env.map(Mapping{faultPage(kFaultWide),
                  (smallFrame(faultPage(kFaultWide)) >> kPageShift) | (1ull << (kPaddrWidth - kPageShift)), 0, rw,
                  asid});
  env.map(Mapping{faultPage(kFaultNoPmp), smallFrame(faultPage(kFaultNoPmp)) >> kPageShift, 0, rw, asid});
  for (int index = 0; index < kSpareCount; ++index) {
    env.map(Mapping{sparePage(index), (kSparePa >> kPageShift) + static_cast<uint64_t>(index), 0, rw, asid});
  }
  env.map(Mapping{kAccessedClearVa, (kSparePa >> kPageShift) + 0x20, 0, kPteR | kPteW | kPteD, asid});
  env.map(Mapping{kDirtyClearVa, (kSparePa >> kPageShift) + 0x21, 0, kPteR | kPteW | kPteA, asid});
  env.writePte(asid, kWidePointerVa, 2, makePte(1ull << (kPaddrWidth - kPageShift), kPteV));
}

// Lock PMP entry 0 over the frame of the PMP fault page with no permissions, then open the rest
bool programPmp(XlateEnv& env) {
  uint64_t napot = (smallFrame(faultPage(kFaultNoPmp)) >> 2) | ((kPageBytes >> 3) - 1);
  return env.writeCsr(kCsrPmpAddr0, napot) && env.writeCsr(kCsrPmpCfg0, kPmpNapot | kPmpL) && env.openPmp();
}

// SFENCE.VMA with x0 and x0, so that the next access to every page needs a walk
bool flushTlb(Bench& bench) {
  ProgramOp op;
  op.pc = 0x80007000ull;
  op.atomic = kSfence;
  std::vector<ProgramOp> program = {op};
  return bench.runProgram(program, 20000) && bench.idleFor(8);
}

bool startDirected(Bench& bench, XlateEnv& env, const CoreConfig& core, const L2Config& l2,
                   const WalkerConfig& walker) {
  bench.core().setConfig(core);
  bench.l2().setConfig(l2);
  env.walker().setConfig(walker);
  bench.reset(5);
  for (int i = 0; i < 200 && bench.firstReadyCycle() == 0; ++i) {
    bench.tick();
  }
  return programPmp(env) && env.enter(PRIV_SUPERVISOR, SATP_SV39, 0x21, false, false);
}

bool finishMisalign(Bench& bench, XlateEnv& env) {
  if (!env.leave() || !bench.checkTails() || !bench.readBack(400000)) {
    return false;
  }
  return bench.sweepAndCompare(400000);
}

// Misaligned loads and stores of every size over dword, line and page boundaries, with faults
bool testMisalignRandom(Bench& bench, const TestOptions& options) {
  std::mt19937_64 rng(options.seed);
  XlateEnv env(bench, options.seed);
  buildLayout(env, 0x21);
  env.attach();
  CoreConfig core;
  core.allow_faults = true;
  core.flush_prob = 0.01;
  if (!startDirected(bench, env, core, L2Config(), WalkerConfig())) {
    return false;
  }

  // Boundaries to straddle: dwords and lines in the 2 MB page, and every 4 KB page edge
  std::vector<uint64_t> edges;
  for (int i = 0; i < 24; ++i) {
    edges.push_back(kMegaVa + pick(rng, 0x200000 / 8) * 8);
  }
  for (int i = 0; i < 8; ++i) {
    edges.push_back(kMegaVa + pick(rng, 0x200000 / 64) * 64);
  }
  for (int page = 1; page < 2 * kFaultKinds + 1; ++page) {
    edges.push_back(kSmallVa + static_cast<uint64_t>(page) * kPageBytes);
  }
  for (int index = 1; index < 6; ++index) {
    edges.push_back(sparePage(index));
  }
  edges.push_back(kSmallVa);
  std::vector<ProgramOp> program;
  std::vector<ProgramOp> recent_stores;
  uint64_t page_cross = 0;
  uint64_t line_cross = 0;
  uint64_t part_faults = 0;
  uint64_t store_followers = 0;
  for (int n = 0; n < 3000; ++n) {
    int size = 2 << pick(rng, 3);
    bool is_store = pick(rng, 5) < 2;
    uint64_t edge = edges[pick(rng, edges.size())];
    uint64_t va = edge - 1 - pick(rng, static_cast<uint64_t>(size) - 1);
    if (!is_store && !recent_stores.empty() && pick(rng, 3) == 0) {
      // Put a third of the loads inside a recent store, because two random accesses at one boundary
      // seldom cover each other
      const ProgramOp& store = recent_stores[pick(rng, recent_stores.size())];
      uint64_t start = store.vaddr();
      uint64_t end = start + static_cast<uint64_t>(store.size);
      uint64_t boundary = (start | 7) + 1;
      size = std::min(size, store.size);
      if (boundary < end) {
        uint64_t low = std::max(start, boundary - static_cast<uint64_t>(size) + 1);
        uint64_t high = std::min(end - static_cast<uint64_t>(size), boundary - 1);
        va = low + pick(rng, high - low + 1);
      } else {
        va = start + pick(rng, static_cast<uint64_t>(store.size / size)) * static_cast<uint64_t>(size);
      }
      ++store_followers;
    } else if (pick(rng, 5) == 0) {
      va = edge + pick(rng, 8) * static_cast<uint64_t>(size) - 32;
      va &= ~static_cast<uint64_t>(size - 1);
    }
    ProgramOp op = makeAccess(n, is_store, va, size, rng());
    op.is_unsigned = !op.is_store && size < 8 && (rng() & 1);
    uint64_t last = va + static_cast<uint64_t>(size) - 1;
    if ((va >> kPageShift) != (last >> kPageShift)) {
      ++page_cross;
    } else if ((va >> 6) != (last >> 6)) {
      ++line_cross;
    }
    program.push_back(op);

    // Keep the last two stores
    if (is_store) {
      recent_stores.push_back(op);
      if (recent_stores.size() > 2) {
        recent_stores.erase(recent_stores.begin());
      }
    }
  }
  for (const ProgramOp& op : program) {
    Fault fault = env.model().fault(op);
    if (fault.exception && fault.tval != op.vaddr()) {
      ++part_faults;
    }
  }
  std::printf("[misalign_random] 3000 ops: %lu cross a page, %lu cross a line, %lu fault in their second part, "
              "%lu loads inside a recent store\n",
              static_cast<unsigned long>(page_cross), static_cast<unsigned long>(line_cross),
              static_cast<unsigned long>(part_faults), static_cast<unsigned long>(store_followers));
  if (!bench.runProgram(program, 2000000)) {
    return false;
  }
  const auto& stats = bench.core().stats();
  std::printf("[misalign_random] %lu loads and %lu stores retired, %lu traps, %lu loads served by in-flight "
              "stores, %lu walks\n",
              static_cast<unsigned long>(stats.loads_retired), static_cast<unsigned long>(stats.stores_retired),
              static_cast<unsigned long>(stats.traps), static_cast<unsigned long>(stats.forwarded_loads),
              static_cast<unsigned long>(env.walker().walks()));
  return finishMisalign(bench, env) && reachedMisalign(bench, page_cross > 100, "100 page-crossing ops") &&
         reachedMisalign(bench, line_cross > 100, "100 line-crossing ops") &&
         reachedMisalign(bench, part_faults > 20, "20 faults in the second part") &&
         reachedMisalign(bench, stats.forwarded_loads > 20, "20 loads served by in-flight stores");
}

// Split loads inside one page, between aligned stores and loads of every size, over dwords and lines of a
// 2 MB page and of 4 KB pages, without faults
bool testMisalignInPage(Bench& bench, const TestOptions& options) {
  std::mt19937_64 rng(options.seed);
  XlateEnv env(bench, options.seed);
  buildLayout(env, 0x21);
  env.attach();
  CoreConfig core;
  core.flush_prob = 0.01;
  if (!startDirected(bench, env, core, L2Config(), WalkerConfig())) {
    return false;
  }
  std::vector<uint64_t> lines;
  for (int i = 0; i < 24; ++i) {
    lines.push_back(kMegaVa + 64 + pick(rng, 0x200000 / 64 - 2) * 64);
  }
  for (int index = 0; index < kSpareCount; ++index) {
    lines.push_back(sparePage(index) + 64 + pick(rng, 62) * 64);
  }
  std::vector<ProgramOp> program;
  std::vector<ProgramOp> recent_stores;
  uint64_t split = 0;
  uint64_t line_cross = 0;
  uint64_t store_followers = 0;
  for (int n = 0; n < 3000; ++n) {
    int size = 1 << pick(rng, 4);
    uint64_t line = lines[pick(rng, lines.size())];
    bool is_store = pick(rng, 5) < 2;
    uint64_t va = line + pick(rng, 16) * 8 - 64;
    if (!is_store && size > 1 && pick(rng, 2) == 0) {
      va += 8 - pick(rng, static_cast<uint64_t>(size) - 1) - 1;
      ++split;
      line_cross += ((va & 63) + static_cast<uint64_t>(size) > 64) ? 1 : 0;
    } else if (!is_store && !recent_stores.empty() && pick(rng, 3) == 0) {
      // Put a third of the other loads inside one of the last two stores, so that some meet it in the
      // SQ. Spread over 512 doublewords, a load seldom does.
      const ProgramOp& store = recent_stores[pick(rng, recent_stores.size())];
      size = std::min(size, store.size);
      va = store.vaddr() + pick(rng, static_cast<uint64_t>(store.size / size)) * static_cast<uint64_t>(size);
      ++store_followers;
    } else {
      va += pick(rng, 8 / static_cast<uint64_t>(size)) * static_cast<uint64_t>(size);
    }
    ProgramOp op = makeAccess(n, is_store, va, size, rng());
    op.is_unsigned = !is_store && size < 8 && (rng() & 1);
    program.push_back(op);

    // Keep the last two stores
    if (is_store) {
      recent_stores.push_back(op);
      if (recent_stores.size() > 2) {
        recent_stores.erase(recent_stores.begin());
      }
    }
  }
  std::printf("[misalign_in_page] 3000 ops: %lu split loads, %lu of them across a line, %lu aligned loads inside a "
              "recent store\n",
              static_cast<unsigned long>(split), static_cast<unsigned long>(line_cross),
              static_cast<unsigned long>(store_followers));
  if (!bench.runProgram(program, 2000000)) {
    return false;
  }
  const auto& stats = bench.core().stats();
  std::printf("[misalign_in_page] %lu loads and %lu stores retired, %lu loads served by in-flight stores\n",
              static_cast<unsigned long>(stats.loads_retired), static_cast<unsigned long>(stats.stores_retired),
              static_cast<unsigned long>(stats.forwarded_loads));
  return finishMisalign(bench, env) && reachedMisalign(bench, split > 500, "500 split loads") &&
         reachedMisalign(bench, line_cross > 50, "50 split loads across a line") &&
         reachedMisalign(bench, stats.forwarded_loads > 20, "20 loads served by in-flight stores");
}

// An access across a page whose one part faults after the other part performed. The other part hits in
// the TLB and the L1, and the walk for the faulting part takes 60 to 80 cycles.
bool partFault(Bench& bench, const TestOptions& options, bool first_faults, const char* name) {
  std::mt19937_64 rng(options.seed);
  XlateEnv env(bench, options.seed);
  buildLayout(env, 0x21);
  env.attach();
  CoreConfig core = steadyCore();
  core.allow_faults = true;
  WalkerConfig walker;
  walker.min_latency = 60;
  walker.max_latency = 80;
  walker.req_ready_prob = 1.0;
  if (!startDirected(bench, env, core, L2Config(), walker)) {
    return false;
  }

  struct Case {
    int kind;
    bool is_store;
  };
  const Case cases[] = {{kFaultUnmapped, false}, {kFaultUnmapped, true}, {kFaultReadOnly, true},
                        {kFaultWide, false},     {kFaultWide, true},     {kFaultNoPmp, false},
                        {kFaultNoPmp, true}};
  int rounds = 0;
  int slow = 0;
  int load_rounds = 0;
  int other_hits = 0;
  for (int round = 0; round < 28 && !bench.failed(); ++round) {
    const Case& chosen = cases[round % 7];
    int size = 2 << pick(rng, 3);
    uint64_t boundary = first_faults ? faultPage(chosen.kind) + kPageBytes : faultPage(chosen.kind);
    uint64_t va = boundary - 1 - pick(rng, static_cast<uint64_t>(size) - 1);
    uint64_t fault_tval = first_faults ? va : boundary;
    uint64_t hit_dword = first_faults ? boundary : boundary - 8;

    // Empty the TLB, then warm the TLB and the line of the part that hits
    std::vector<ProgramOp> warm = {makeAccess(0, false, hit_dword, 8)};
    if (!flushTlb(bench) || !bench.runProgram(warm, 20000) || !bench.idleFor(8)) {
      return false;
    }

    std::vector<ProgramOp> program = {makeAccess(0, chosen.is_store, va, size, rng())};
    Fault expected = env.model().fault(program[0]);
    if (!expected.exception || expected.tval != fault_tval) {
      bench.fail("model gives no fault with tval " + hex(fault_tval) + " for " + hex(va) + " size " +
                 std::to_string(size));
      return false;
    }
    uint64_t issue = 0;
    uint64_t written = 0;
    bool seen = false;
    uint64_t gets = bench.l2().getCount();
    uint64_t hit_walks = env.walker().walksOf(hit_dword >> kPageShift);
    bool ok = runCore(bench, program, 20000, [&](const CoreActivity& activity) {
      for (int slot = 0; slot < kAddrSlots; ++slot) {
        if (activity.addr[slot] && activity.addr_va[slot] == va) {
          issue = bench.now() - 1;
        }
        if (activity.wb[slot] && activity.wb_op[slot].exception && activity.wb_op[slot].data == fault_tval) {
          written = bench.now() - 1;
          seen = true;
        }
      }
    });
    if (!ok) {
      return false;
    }
    if (!seen) {
      bench.fail("round " + std::to_string(round) + ": no exception writeback with tval " + hex(fault_tval));
      return false;
    }
    ++rounds;
    if (written >= issue + 60) {
      ++slow;
    }

    // Check that the other part hit
    bool other_hit = bench.l2().getCount() == gets && env.walker().walksOf(hit_dword >> kPageShift) == hit_walks;
    if (!chosen.is_store) {
      ++load_rounds;
      other_hits += other_hit ? 1 : 0;
    }
    std::printf("[%s] round %d: %s of %d bytes at %s, cause %d, written back %lu cycles after issue, other part "
                "%s\n",
                name, round, chosen.is_store ? "store" : "load", size, hex(va).c_str(), expected.cause,
                static_cast<unsigned long>(written - issue), other_hit ? "hit" : "missed");
  }
  return finishMisalign(bench, env) &&
         reachedMisalign(bench, slow == rounds, "every fault after the walk of the faulting part") &&
         reachedMisalign(bench, load_rounds > 0 && other_hits == load_rounds,
                         "the other part hitting in the TLB and the L1 in every load round");
}

bool testMisalignPartFault(Bench& bench, const TestOptions& options) {
  return partFault(bench, options, false, "misalign_part_fault");
}

bool testMisalignFirstPartFault(Bench& bench, const TestOptions& options) {
  return partFault(bench, options, true, "misalign_first_part_fault");
}

// An older store whose address waits on a miss rewrites bytes of one part of a split load, while the other
// part waits for a slow walk. An equal value must not replay the load, a different one must.
bool storeCheckPart(Bench& bench, const TestOptions& options, bool second, const char* name) {
  XlateEnv env(bench, options.seed);
  buildLayout(env, 0x21);
  env.attach();
  CoreConfig core = steadyCore();
  core.speculative_loads = true;
  WalkerConfig walker;
  walker.min_latency = 150;
  walker.max_latency = 160;
  walker.req_ready_prob = 1.0;
  L2Config l2;
  l2.min_delay = 20;
  l2.max_delay = 30;
  if (!startDirected(bench, env, core, l2, walker) || !env.writeCsr(0x7C0, options.seed % 2 ? 1 : 2)) {
    return false;
  }
  bench.core().notePredictedMode();

  // Split the load from the 2 MB page into the first 4 KB page
  uint64_t boundary = kSmallVa;
  uint64_t va = boundary - 4;
  uint64_t store_va = second ? boundary : boundary - 4;
  uint64_t hit_page = second ? boundary : boundary - 8;

  int equal_rounds = 0;
  int equal_clean = 0;
  int differ_rounds = 0;
  int differ_stale = 0;
  int differ_replayed = 0;
  for (int round = 0; round < 16 && !bench.failed(); ++round) {
    // The older miss lies in a page that stays in the TLB, so that it does not wait for the same walk
    uint64_t miss_line = second ? sparePage(5) + static_cast<uint64_t>(round + 1) * 0x40
                                : kMegaVa + 0x100000 + static_cast<uint64_t>(round) * 0x1000;
    std::vector<ProgramOp> warm = {makeAccess(0, false, hit_page, 8), makeAccess(1, false, sparePage(5), 8)};
    if (!flushTlb(bench) || !bench.runProgram(warm, 20000) || !bench.idleFor(8)) {
      return false;
    }
    bool equal = round % 2 == 0;
    uint64_t current = bench.ref().loadValue(makeAccess(0, false, store_va, 2, 0), {}) & 0xffff;
    uint64_t value = equal ? current : (current ^ 0x5a);

    // Each round has its own PCs, so that no color trained by an earlier replay holds the load back
    std::vector<ProgramOp> program;
    program.push_back(makeAccess(0, false, miss_line, 8));
    ProgramOp store = makeAccess(1, true, store_va, 2, value);
    store.dep_base = 0;
    program.push_back(store);
    program.push_back(makeAccess(2, false, va, 8));
    for (ProgramOp& op : program) {
      op.pc += static_cast<uint64_t>(round) * 0x40;
    }
    uint64_t replays = bench.core().stats().replays;
    uint64_t stale = bench.core().stats().stale_writebacks;
    if (!bench.runProgram(program, 20000) || !bench.idleFor(8)) {
      return false;
    }
    bool replayed = bench.core().stats().replays > replays;
    bool read_early = bench.core().stats().stale_writebacks > stale;
    if (equal) {
      ++equal_rounds;
      equal_clean += replayed ? 0 : 1;
    } else {
      ++differ_rounds;
      differ_stale += read_early ? 1 : 0;
      differ_replayed += read_early && replayed ? 1 : 0;
    }
    std::printf("[%s] round %d: store %s the %s part, load %s, %s\n", name, round, equal ? "rewrites" : "changes",
                second ? "second" : "first", read_early ? "wrote back the old bytes" : "wrote back the new bytes",
                replayed ? "replayed" : "not replayed");
  }
  if (!finishMisalign(bench, env)) {
    return false;
  }

  // A stale writeback shows that the part was read before the store's address was known
  if (equal_clean != equal_rounds) {
    bench.fail(std::to_string(equal_rounds - equal_clean) + " of " + std::to_string(equal_rounds) +
               " split loads replayed after a store that rewrote their " + (second ? "second" : "first") +
               " part with equal bytes");
  } else if (differ_replayed != differ_stale) {
    bench.fail(std::to_string(differ_stale - differ_replayed) + " of " + std::to_string(differ_stale) +
               " split loads that read the old bytes were not replayed");
  }
  return reachedMisalign(bench, 2 * differ_stale >= differ_rounds,
                         std::string("split loads that read their ") + (second ? "second" : "first") +
                             " part before the store, in half of the rounds that change it");
}

bool testMisalignStoreCheck(Bench& bench, const TestOptions& options) {
  return storeCheckPart(bench, options, false, "misalign_store_check");
}

bool testMisalignStoreCheckSecond(Bench& bench, const TestOptions& options) {
  return storeCheckPart(bench, options, true, "misalign_store_check_second");
}

// The line of a split load's first part is evicted while its second part waits for a slow walk. An older
// load that misses keeps the split load from being the oldest, so the eviction mark must replay it.
bool testMisalignEvictFirst(Bench& bench, const TestOptions& options) {
  XlateEnv env(bench, options.seed);
  buildLayout(env, 0x21);
  env.attach();
  CoreConfig core = steadyCore();
  WalkerConfig walker;
  walker.min_latency = 200;
  walker.max_latency = 220;
  walker.req_ready_prob = 1.0;
  L2Config l2;
  l2.min_delay = 30;
  l2.max_delay = 40;
  if (!startDirected(bench, env, core, l2, walker)) {
    return false;
  }

  int rounds = 0;
  int replayed_rounds = 0;
  int evicted_rounds = 0;
  for (int round = 0; round < 8 && !bench.failed(); ++round) {
    // The first part lies in the last line of the 2 MB page, the second in the 4 KB page after it
    uint64_t split_va = kSmallVa - 4;
    uint64_t set_offset = split_va & 0xfc0;
    std::vector<ProgramOp> warm = {makeAccess(0, false, kSmallVa - 8, 8)};
    if (!flushTlb(bench) || !bench.runProgram(warm, 20000) || !bench.idleFor(8)) {
      return false;
    }

    // An older miss, the split load, then sixteen new lines of the first part's set
    std::vector<ProgramOp> program;
    program.push_back(makeAccess(0, false, kMegaVa + 0x180000 + static_cast<uint64_t>(round) * 0x40, 8));
    program.push_back(makeAccess(1, false, split_va, 8));
    for (int k = 0; k < 16; ++k) {
      uint64_t line = kMegaVa + static_cast<uint64_t>(round * 16 + k) * 0x1000 + set_offset;
      program.push_back(makeAccess(2 + k, false, line, 8));
    }
    // Count the split load's own replays, because the younger loads evict each other and replay too. The
    // split load reads its first line again in either case, so a Get for it shows the eviction.
    int writebacks = 0;
    bool fetched = false;
    if (!runCounting(bench, program, 1, bench.ref().physical(split_va) >> 6, writebacks, fetched)) {
      return false;
    }
    ++rounds;
    bool replayed = writebacks > 1;
    replayed_rounds += replayed ? 1 : 0;
    evicted_rounds += fetched ? 1 : 0;
    std::printf("[misalign_evict_first] round %d: first line %s, split load %s\n", round,
                fetched ? "evicted" : "kept", replayed ? "replayed" : "not replayed");
  }
  return finishMisalign(bench, env) && reachedMisalign(bench, evicted_rounds > 0, "an eviction of the first line") &&
         reachedMisalign(bench, replayed_rounds > 0, "a split load replayed after its first line was evicted");
}

// The line of a split load's second part is evicted after the whole load performed. An older load whose
// address comes late keeps the split load from being the oldest, so the eviction mark must replay it.
bool testMisalignEvictSecond(Bench& bench, const TestOptions& options) {
  XlateEnv env(bench, options.seed);
  buildLayout(env, 0x21);
  env.attach();
  CoreConfig core = steadyCore();
  L2Config l2;
  l2.min_delay = 30;
  l2.max_delay = 40;
  if (!startDirected(bench, env, core, l2, WalkerConfig())) {
    return false;
  }

  const int rounds = 8;
  int replayed_rounds = 0;
  int evicted_rounds = 0;
  int writebacks_probe = 0;
  for (int round = 0; round < rounds && !bench.failed(); ++round) {
    // Split the load across two lines of the 2 MB page and warm both
    uint64_t first_line = kMegaVa + 0x40000 + static_cast<uint64_t>(round) * 0x2080;
    uint64_t split_va = first_line + 60;
    uint64_t set_offset = (first_line + 64) & 0xfc0;
    std::vector<ProgramOp> warm = {makeAccess(0, false, first_line, 8), makeAccess(1, false, first_line + 64, 8),
                                   makeAccess(2, false, kMegaVa + 0x20, 8)};
    if (!bench.runProgram(warm, 20000) || !bench.idleFor(8)) {
      return false;
    }

    // Issue an older hit late, then the split load, then sixteen new lines of the second part's set
    std::vector<ProgramOp> program;
    ProgramOp older = makeAccess(0, false, kMegaVa + 0x20, 8);
    older.addr_delay = 400;
    program.push_back(older);
    program.push_back(makeAccess(1, false, split_va, 8));
    for (int k = 0; k < 16; ++k) {
      uint64_t line = kMegaVa + 0x100000 + static_cast<uint64_t>(round * 16 + k) * 0x1000 + set_offset;
      program.push_back(makeAccess(2 + k, false, line, 8));
    }
    // Load the second line again afterwards, so that a Get shows its eviction
    int writebacks = 0;
    bool fetched = false;
    uint64_t second_line = bench.ref().physical(first_line + 64) >> 6;
    std::vector<ProgramOp> probe = {makeAccess(0, false, first_line + 64, 8)};
    if (!runCounting(bench, program, 1, second_line, writebacks, fetched) ||
        !runCounting(bench, probe, -2, second_line, writebacks_probe, fetched)) {
      return false;
    }
    bool replayed = writebacks > 1;
    replayed_rounds += replayed && fetched ? 1 : 0;
    evicted_rounds += fetched ? 1 : 0;
    std::printf("[misalign_evict_second] round %d: second line %s, split load written back %d times\n", round,
                fetched ? "evicted" : "kept", writebacks);
  }
  if (!finishMisalign(bench, env) ||
      !reachedMisalign(bench, 2 * evicted_rounds >= rounds, "an eviction of the second line in half of the rounds")) {
    return false;
  }
  if (replayed_rounds != evicted_rounds) {
    bench.fail(std::to_string(evicted_rounds - replayed_rounds) + " of " + std::to_string(evicted_rounds) +
               " split loads were not replayed after the line of their second part was evicted");
  }
  return !bench.failed();
}

// Three page-crossing loads and three page-crossing stores, issued youngest first
bool testPageCrossYoungestFirst(Bench& bench, const TestOptions& options) {
  std::mt19937_64 rng(options.seed);
  XlateEnv env(bench, options.seed);
  buildLayout(env, 0x21);
  env.attach();
  CoreConfig core = steadyCore();
  L2Config l2;
  l2.min_delay = 30;
  l2.max_delay = 40;
  if (!startDirected(bench, env, core, l2, WalkerConfig())) {
    return false;
  }
  uint64_t crossings[3] = {kSmallVa, sparePage(1), sparePage(2)};
  std::vector<ProgramOp> warm = {makeAccess(0, false, kMegaVa + 0x40, 8), makeAccess(1, false, kMegaVa + 0x80, 8)};
  for (int i = 0; i < 3; ++i) {
    warm.push_back(makeAccess(2 + i, false, crossings[i] - 8, 8));
    warm.push_back(makeAccess(5 + i, false, crossings[i], 8));
  }
  if (!bench.runProgram(warm, 20000) || !bench.idleFor(8)) {
    return false;
  }

  int orders_seen = 0;
  int load_rounds = 0;
  int over_limit = 0;
  for (int round = 0; round < 12 && !bench.failed(); ++round) {
    bool stores = round % 2 == 1;

    // The oldest waits on a miss, the middle one on a hit, the youngest on nothing
    uint64_t miss = kMegaVa + 0x40000 + static_cast<uint64_t>(round) * 0x40;
    std::vector<ProgramOp> program;
    program.push_back(makeAccess(0, false, miss, 8));
    program.push_back(makeAccess(1, false, kMegaVa + 0x40, 8));
    for (int i = 0; i < 3; ++i) {
      int size = 2 << pick(rng, 3);
      uint64_t va = crossings[i] - 1 - pick(rng, static_cast<uint64_t>(size) - 1);
      ProgramOp op = makeAccess(2 + i, stores, va, size, rng());
      op.dep_base = i == 0 ? 0 : (i == 1 ? 1 : -1);
      program.push_back(op);
    }
    // Record when each crossing op wrote back and retired
    std::vector<std::pair<uint64_t, uint64_t>> spans;
    bench.core().setRetireObserver([&](const ProgramOp& op, uint64_t, uint64_t wb_cycle, uint64_t now) {
      if (op.seq >= 2) {
        spans.push_back({wb_cycle, now});
      }
    });
    std::vector<uint64_t> issued;
    bool ok = runCore(bench, program, 20000, [&](const CoreActivity& activity) {
      for (int slot = 0; slot < kAddrSlots; ++slot) {
        for (int i = 0; i < 3; ++i) {
          if (activity.addr[slot] && activity.addr_va[slot] == program[2 + static_cast<size_t>(i)].vaddr()) {
            issued.push_back(static_cast<uint64_t>(i));
          }
        }
      }
    });
    bench.core().setRetireObserver(nullptr);
    if (!ok || !bench.idleFor(8)) {
      return false;
    }
    bool youngest_first = issued.size() == 3 && issued[0] == 2 && issued[2] == 0;
    orders_seen += youngest_first ? 1 : 0;

    // Count the entries held at once, from writeback to retire
    int peak = 0;
    for (const auto& span : spans) {
      int held = 0;
      for (const auto& other : spans) {
        held += other.first <= span.first && span.first < other.second ? 1 : 0;
      }
      peak = std::max(peak, held);
    }
    load_rounds += !stores && youngest_first ? 1 : 0;
    over_limit += peak > 2 ? 1 : 0;
    std::printf("[page_cross_youngest_first] round %d: three page-crossing %s issued %s, at most %d written back "
                "and not retired\n",
                round, stores ? "stores" : "loads", youngest_first ? "youngest first" : "in another order", peak);
  }
  if (!finishMisalign(bench, env)) {
    return false;
  }
  if (over_limit > 0) {
    bench.fail(std::to_string(over_limit) + " rounds had three page-crossing ops written back and not retired, "
               "beyond the two side-table entries of their queue");
    return false;
  }
  return reachedMisalign(bench, orders_seen >= 10, "ten rounds issued youngest first") &&
         reachedMisalign(bench, load_rounds >= 5, "five rounds of loads issued youngest first");
}

// Split loads behind stores whose addresses wait on a miss, in basic or aggressive mode. A split load
// that issues by color reads a part before the store is known, and the check must catch it on the
// doubleword where the store lies.
bool testMisalignColorRandom(Bench& bench, const TestOptions& options) {
  std::mt19937_64 rng(options.seed);
  XlateEnv env(bench, options.seed);
  buildLayout(env, 0x21);
  env.attach();
  CoreConfig core;
  core.speculative_loads = true;
  core.flush_prob = 0.005;
  L2Config l2;
  l2.min_delay = 10;
  l2.max_delay = 40;
  bool basic = options.seed % 2 == 1;
  if (!startDirected(bench, env, core, l2, WalkerConfig()) || !env.writeCsr(0x7C0, basic ? 1 : 2)) {
    return false;
  }
  bench.core().notePredictedMode();

  // Pick the boundaries
  std::vector<uint64_t> edges;
  for (int i = 0; i < 16; ++i) {
    edges.push_back(kMegaVa + 0x1000 + pick(rng, 0x40000 / 8) * 8);
  }
  for (int i = 0; i < 8; ++i) {
    edges.push_back(kMegaVa + 0x1000 + pick(rng, 0x40000 / 64) * 64);
  }
  edges.push_back(kSmallVa);
  for (int index = 1; index < kSpareCount; ++index) {
    edges.push_back(sparePage(index));
  }

  // Build the groups
  std::vector<ProgramOp> program;
  uint64_t groups = 0;
  uint64_t against_first = 0;
  uint64_t against_second = 0;
  while (program.size() < 3000) {
    int64_t seq = static_cast<int64_t>(program.size());
    uint64_t miss = kMegaVa + 0x100000 + pick(rng, 0x100000 / 64) * 64;
    program.push_back(makeAccess(seq, false, miss, 8));

    uint64_t edge = edges[pick(rng, edges.size())];
    bool second = pick(rng, 2) == 0;
    int store_size = 1 << pick(rng, 4);
    uint64_t dword = second ? edge : edge - 8;
    uint64_t store_va = dword + pick(rng, 8 / static_cast<uint64_t>(store_size)) * static_cast<uint64_t>(store_size);
    ProgramOp store = makeAccess(seq + 1, true, store_va, store_size, rng());
    store.dep_base = seq;
    program.push_back(store);
    for (uint64_t n = pick(rng, 3); n > 0; --n) {
      uint64_t other = kMegaVa + 0x80000 + pick(rng, 0x1000 / 8) * 8;
      program.push_back(makeAccess(static_cast<int64_t>(program.size()), pick(rng, 2) == 0, other, 8, rng()));
    }

    // Cover at least one byte of the store
    int size = 2 << pick(rng, 3);
    uint64_t va = 0;
    for (int attempt = 0; attempt < 16; ++attempt) {
      va = edge - 1 - pick(rng, static_cast<uint64_t>(size) - 1);
      if (va < store_va + static_cast<uint64_t>(store_size) && store_va < va + static_cast<uint64_t>(size)) {
        break;
      }
      va = 0;
    }
    if (va == 0) {
      size = 8;
      va = second ? edge - 1 : edge - 7;
    }
    ProgramOp load = makeAccess(static_cast<int64_t>(program.size()), false, va, size);
    load.is_unsigned = size < 8 && (rng() & 1);
    program.push_back(load);
    ++groups;
    ++(second ? against_second : against_first);
  }
  std::printf("[misalign_color_random] %s mode, %zu ops in %lu groups, %lu stores in the first part of their split "
              "load and %lu in the second\n",
              basic ? "basic" : "aggressive", program.size(), static_cast<unsigned long>(groups),
              static_cast<unsigned long>(against_first), static_cast<unsigned long>(against_second));

  // Sort each stale writeback of a split load by the part whose bytes differ
  uint64_t stale_first = 0;
  uint64_t stale_second = 0;
  uint64_t split_checked = 0;
  bench.core().setWritebackObserver([&](const ProgramOp& op, uint64_t data, uint64_t expected, uint64_t) {
    uint64_t offset = op.vaddr() & 7;
    if (op.seq < 0 || op.is_store || offset + static_cast<uint64_t>(op.size) <= 8) {
      return;
    }
    ++split_checked;
    bool first = false;
    bool later = false;
    for (int i = 0; i < op.size; ++i) {
      if (((data ^ expected) >> (8 * i) & 0xff) != 0) {
        (static_cast<uint64_t>(i) < 8 - offset ? first : later) = true;
      }
    }
    stale_first += first ? 1 : 0;
    stale_second += later ? 1 : 0;
  });
  bool ok = bench.runProgram(program, 2000000);
  bench.core().setWritebackObserver(nullptr);
  if (!ok) {
    return false;
  }
  const auto& stats = bench.core().stats();
  std::printf("[misalign_color_random] %lu loads and %lu stores retired, %lu replays, %lu split load writebacks "
              "checked, %lu stale in the first part and %lu in the second\n",
              static_cast<unsigned long>(stats.loads_retired), static_cast<unsigned long>(stats.stores_retired),
              static_cast<unsigned long>(stats.replays), static_cast<unsigned long>(split_checked),
              static_cast<unsigned long>(stale_first), static_cast<unsigned long>(stale_second));
  return finishMisalign(bench, env) &&
         reachedMisalign(bench, stale_first >= 20, "20 split loads stale in their first part") &&
         reachedMisalign(bench, stale_second >= 20, "20 split loads stale in their second part");
}

// Split loads that hit in both halves. The interface gives five cycles when both parts lie in one page
// and none for a page-crossing split, whose latency is only printed.
bool testSplitHitLatency(Bench& bench, const TestOptions& options) {
  std::mt19937_64 rng(options.seed);
  XlateEnv env(bench, options.seed);
  buildLayout(env, 0x21);
  env.attach();
  if (!startDirected(bench, env, steadyCore(), L2Config(), WalkerConfig())) {
    return false;
  }
  const uint64_t target = 5;
  struct Kind {
    const char* name;
    uint64_t boundary;
    bool timed;
  };
  const Kind kinds[] = {
      {"dword", kMegaVa + 0x2008, true}, {"line", kMegaVa + 0x2040, true}, {"page", sparePage(4), false}};
  bool ok = true;
  for (const Kind& kind : kinds) {
    std::vector<ProgramOp> warm = {makeAccess(0, false, kind.boundary - 8, 8), makeAccess(1, false, kind.boundary, 8)};
    if (!bench.runProgram(warm, 20000) || !bench.idleFor(8)) {
      return false;
    }

    // One split load at a time, so that none waits behind another in its slot
    uint64_t best = ~0ull;
    uint64_t worst = 0;
    for (int n = 0; n < 16; ++n) {
      int size = 2 << pick(rng, 3);
      std::vector<ProgramOp> program = {
          makeAccess(n, false, kind.boundary - 1 - pick(rng, static_cast<uint64_t>(size) - 1), size)};
      size_t first = bench.core().latencies().size();
      if (!bench.runProgram(program, 20000) || !bench.idleFor(4)) {
        return false;
      }
      if (bench.core().latencies().size() != first + 1) {
        bench.fail(std::string("split load across a ") + kind.name + " wrote back no value");
        return false;
      }
      best = std::min(best, bench.core().latencies().back());
      worst = std::max(worst, bench.core().latencies().back());
    }
    if (kind.timed) {
      std::printf("MEASURE split_hit_latency_%s_cycles %lu target %lu\n", kind.name,
                  static_cast<unsigned long>(worst), static_cast<unsigned long>(target));
      ok = ok && best == target && worst == target;
    }
    std::printf("[split_hit_latency] across a %s: %lu to %lu cycles\n", kind.name, static_cast<unsigned long>(best),
                static_cast<unsigned long>(worst));
  }
  if (!finishMisalign(bench, env)) {
    return false;
  }
  if (!ok) {
    bench.fail("a split load inside one page that hit in both halves did not write back after exactly " +
               std::to_string(target) + " cycles");
  }
  return !bench.failed();
}


// One access for each kind of error, loads, stores and atomics, each on its own after an SFENCE.VMA
bool testXlateErrors(Bench& bench, const TestOptions& options) {
  XlateEnv env(bench, options.seed);
  buildLayout(env, 0x21);
  env.attach();
  CoreConfig core = steadyCore();
  core.allow_faults = true;
  if (!startDirected(bench, env, core, L2Config(), WalkerConfig())) {
    return false;
  }
  struct Row {
    const char* name;
    AtomicKind atomic;
    bool is_store;
    uint64_t va;
    int size;
    bool exception;
    uint8_t cause;
    uint64_t tval;
  };
  const uint64_t readonly = faultPage(kFaultReadOnly);
  const uint64_t unmapped = faultPage(kFaultUnmapped);
  const Row rows[] = {
      {"non-canonical load", kPlain, false, 0x0000004000000008ull, 8, true, 13, 0x0000004000000008ull},
      {"non-canonical store", kPlain, true, 0xffffff7f00000010ull, 4, true, 15, 0xffffff7f00000010ull},
      {"store to a read-only page", kPlain, true, readonly + 0x10, 8, true, 15, readonly + 0x10},
      {"AMO to a read-only page", kAmo, false, readonly + 0x18, 8, true, 15, readonly + 0x18},
      {"LR from a read-only page", kLr, false, readonly + 0x20, 8, false, 0, 0},
      {"load with A clear", kPlain, false, kAccessedClearVa + 0x8, 8, true, 13, kAccessedClearVa + 0x8},
      {"store with D clear", kPlain, true, kDirtyClearVa + 0x8, 8, true, 15, kDirtyClearVa + 0x8},
      {"load with D clear", kPlain, false, kDirtyClearVa + 0x10, 8, false, 0, 0},
      {"SC with D clear", kSc, false, kDirtyClearVa + 0x18, 8, true, 15, kDirtyClearVa + 0x18},
      {"load beyond the PA width", kPlain, false, faultPage(kFaultWide) + 0x20, 4, true, 5, faultPage(kFaultWide) + 0x20},
      {"AMO beyond the PA width", kAmo, false, faultPage(kFaultWide) + 0x28, 8, true, 7, faultPage(kFaultWide) + 0x28},
      {"load denied by PMP", kPlain, false, faultPage(kFaultNoPmp) + 0x30, 8, true, 5, faultPage(kFaultNoPmp) + 0x30},
      {"store denied by PMP", kPlain, true, faultPage(kFaultNoPmp) + 0x38, 2, true, 7, faultPage(kFaultNoPmp) + 0x38},
      {"misaligned AMO", kAmo, false, openPage(0) + 0x44, 8, true, 6, openPage(0) + 0x44},
      {"misaligned LR", kLr, false, openPage(0) + 0x4a, 4, true, 4, openPage(0) + 0x4a},
      {"split load, part 1 unmapped", kPlain, false, unmapped - 3, 8, true, 13, unmapped},
      {"split store, part 1 read-only", kPlain, true, readonly - 6, 8, true, 15, readonly},
      {"walker page fault", kPlain, false, unmapped + 0x100, 8, true, 13, unmapped + 0x100},
      {"walker access fault", kPlain, true, kWidePointerVa + 0x1000, 8, true, 7, kWidePointerVa + 0x1000},
  };
  int index = 0;
  int matched = 0;
  for (const Row& row : rows) {
    ProgramOp op = makeAccess(index, row.is_store, row.va, row.size, 0x1122334455667788ull);
    op.atomic = row.atomic;
    if (row.atomic != kPlain) {
      op.is_store = false;
    }
    Fault expected = env.model().fault(op);
    if (expected.exception != row.exception || (row.exception && (expected.cause != row.cause || expected.tval != row.tval))) {
      bench.fail(std::string("reference model disagrees with the worked case: ") + row.name);
      return false;
    }
    uint64_t traps = bench.core().stats().traps;
    std::vector<ProgramOp> program = {op};
    if (!flushTlb(bench) || !bench.runProgram(program, 20000) || !bench.idleFor(8)) {
      return false;
    }
    bool trapped = bench.core().stats().traps > traps;
    matched += trapped == row.exception ? 1 : 0;
    std::printf("[xlate_errors] %s: %s\n", row.name,
                row.exception ? ("cause " + std::to_string(row.cause) + (trapped ? ", trapped" : ", no trap")).c_str()
                              : (trapped ? "trapped" : "performed"));
    ++index;
  }
  return finishMisalign(bench, env) &&
         reachedMisalign(bench, matched == index, "every row with its own outcome");
}

}  // namespace

const std::vector<TestEntry>& misalignTests() {
  static const std::vector<TestEntry> tests = {
      {"misalign_random", testMisalignRandom},
      {"misalign_in_page", testMisalignInPage},
      {"misalign_part_fault", testMisalignPartFault},
      {"misalign_first_part_fault", testMisalignFirstPartFault},
      {"misalign_store_check", testMisalignStoreCheck},
      {"misalign_store_check_second", testMisalignStoreCheckSecond},
      {"misalign_evict_first", testMisalignEvictFirst},
      {"misalign_evict_second", testMisalignEvictSecond},
      {"page_cross_youngest_first", testPageCrossYoungestFirst},
      {"misalign_color_random", testMisalignColorRandom},
      {"split_hit_latency", testSplitHitLatency},
      {"xlate_errors", testXlateErrors},
  };
  return tests;
}

}  // namespace rdl
