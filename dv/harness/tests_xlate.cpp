// Translation and PMP tests
#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <sstream>
#include <stdexcept>

#include "tests.h"
#include "xlate_env.h"

namespace rdl {

namespace {

constexpr uint64_t kSmallFrameBase = 0x100000000ull;
constexpr uint64_t kSmallFrameCount = 16384;
constexpr uint64_t kPmpRegionBase = 0x80000000ull;
constexpr uint64_t kPmpRegionBytes = 0x20000ull;

bool chance(std::mt19937_64& rng, double probability) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < probability;
}

uint64_t pick(std::mt19937_64& rng, uint64_t count) { return std::uniform_int_distribution<uint64_t>(0, count - 1)(rng); }

struct Tally {
  std::map<uint8_t, uint64_t> causes;
  uint64_t mxr_loads = 0;
  uint64_t sum_accesses = 0;
  uint64_t global_asids = 0;
  uint64_t ops = 0;
};

// Random page of one size, in the canonical range, clear of every page already placed
class VaPlanner {
 public:
  VaPlanner(std::mt19937_64& rng, uint8_t mode) : rng_(rng), va_bits_(mode == SATP_SV39 ? 39 : 48) {}

  uint64_t draw(int level, uint64_t window = 0, uint64_t window_bytes = 0) {
    for (int attempt = 0; attempt < 1000; ++attempt) {
      uint64_t va;
      if (window_bytes != 0) {
        va = window + (pick(rng_, window_bytes >> levelShift(level)) << levelShift(level));
      } else {
        uint64_t half = 1ull << (va_bits_ - 1);
        va = (rng_() & (half - 1)) & ~(levelBytes(level) - 1);
        if (rng_() & 1) {
          va |= ~(half - 1);
        }
      }
      if (free(va, level, window_bytes != 0)) {
        placed_.push_back({va, level, false});
        return va;
      }
    }
    throw std::runtime_error("no free virtual page");
  }

  // A window is kept free of superpages and filled with 4 KB pages later
  uint64_t window(int level) {
    uint64_t va = draw(level);
    placed_.back().window = true;
    return va;
  }

  bool free(uint64_t va, int level, bool in_window = false) const {
    for (const Placed& page : placed_) {
      if (in_window && page.window) {
        continue;
      }
      int larger = std::max(level, page.level);
      uint64_t mask = ~(levelBytes(larger) - 1);
      if ((va & mask) == (page.va & mask)) {
        return false;
      }
    }
    return true;
  }

  int vaBits() const { return va_bits_; }

 private:
  struct Placed {
    uint64_t va;
    int level;
    bool window;
  };

  std::mt19937_64& rng_;
  int va_bits_;
  std::vector<Placed> placed_;
};

uint64_t randomFlags(std::mt19937_64& rng) {
  int draw = static_cast<int>(pick(rng, 100));
  uint64_t flags;
  if (draw < 58) {
    flags = kPteR | kPteW | kPteA | kPteD;
  } else if (draw < 68) {
    flags = kPteR | kPteA | kPteD;
  } else if (draw < 74) {
    flags = kPteR | kPteW | kPteD;
  } else if (draw < 82) {
    flags = kPteR | kPteW | kPteA;
  } else if (draw < 90) {
    flags = kPteX | kPteA;
  } else if (draw < 95) {
    flags = kPteR | kPteX | kPteA | kPteD;
  } else {
    flags = kPteR | kPteW | kPteX | kPteA | kPteD;
  }
  if (rng() & 1) {
    flags |= kPteU;
  }
  return flags;
}

// Hot offsets inside a page, spread over the whole of a superpage
std::vector<uint64_t> hotOffsets(std::mt19937_64& rng, int level) {
  std::vector<uint64_t> offsets;
  uint64_t lines = levelBytes(level) / 64;
  for (int i = 0; i < 4; ++i) {
    offsets.push_back(pick(rng, lines) * 64);
  }
  return offsets;
}

struct SpacePlan {
  uint8_t mode = SATP_SV39;
  std::vector<uint16_t> asids;
  std::vector<Mapping> pages;  // every page of every space, globals once with asid 0
  std::map<uint64_t, std::vector<uint64_t>> hot;
  std::vector<uint64_t> unmapped;
};

// Same virtual pages in every space with their own frames and flags, some global pages, synonyms,
// leaves beyond the physical address width, and more pages per space than the TLB has entries
SpacePlan planSpaces(XlateEnv& env, std::mt19937_64& rng, uint8_t mode) {
  SpacePlan plan;
  plan.mode = mode;
  VaPlanner planner(rng, mode);
  uint16_t first = static_cast<uint16_t>(1 + pick(rng, 0x7000));
  plan.asids = {first, static_cast<uint16_t>(first + 0x101), static_cast<uint16_t>(first ^ 0x8000)};
  for (uint16_t asid : plan.asids) {
    env.space(asid, mode);
  }

  std::vector<uint64_t> frames(kSmallFrameCount);
  for (uint64_t i = 0; i < kSmallFrameCount; ++i) {
    frames[i] = (kSmallFrameBase >> kPageShift) + i;
  }
  std::shuffle(frames.begin(), frames.end(), rng);
  size_t next_frame = 0;
  std::vector<uint64_t> small_used;
  auto frame = [&](int level) -> uint64_t {
    if (level == 0) {
      small_used.push_back(frames[next_frame]);
      return frames[next_frame++];
    }
    if (level == 1) {
      return (0x200000000ull + (pick(rng, 4096) << 21)) >> kPageShift;
    }
    if (level == 2) {
      return (0x4000000000ull + (pick(rng, 0xb0) << 30)) >> kPageShift;
    }
    return 0x8000000000ull >> kPageShift;
  };

  // Three windows of 4 KB pages, so that they share their lower tables
  std::vector<uint64_t> windows;
  for (int i = 0; i < 3; ++i) {
    windows.push_back(planner.window(1));
  }
  std::vector<std::pair<uint64_t, int>> shape;
  for (int i = 0; i < 42; ++i) {
    uint64_t window = windows[static_cast<size_t>(i) % windows.size()];
    shape.push_back({planner.draw(0, window, levelBytes(1)), 0});
  }
  for (int i = 0; i < 5; ++i) {
    shape.push_back({planner.draw(1), 1});
  }
  for (int i = 0; i < 2; ++i) {
    shape.push_back({planner.draw(2), 2});
  }
  if (mode == SATP_SV48) {
    shape.push_back({planner.draw(3), 3});
  }

  // Globals: six small pages and one of each superpage size
  std::set<size_t> globals = {0, 1, 2, 3, 4, 5, 42, 47};
  for (size_t i = 0; i < shape.size(); ++i) {
    uint64_t va = shape[i].first;
    int level = shape[i].second;
    plan.hot[va] = hotOffsets(rng, level);
    if (globals.count(i) != 0) {
      Mapping mapping{va, frame(level), level, kPteR | kPteW | kPteA | kPteD | ((rng() & 1) ? kPteU : 0), 0};
      env.mapGlobal(mapping);
      mapping.flags |= kPteG;
      plan.pages.push_back(mapping);
      continue;
    }
    for (uint16_t asid : plan.asids) {
      Mapping mapping{va, 0, level, randomFlags(rng), asid};
      if (level == 0 && i % 9 == 7 && !small_used.empty()) {
        mapping.ppn = small_used[pick(rng, small_used.size())];
      } else {
        mapping.ppn = frame(level);
      }
      if (level == 0 && i % 17 == 11) {
        mapping.ppn |= 1ull << (kPaddrWidth - kPageShift + pick(rng, 4));
      }
      env.map(mapping);
      plan.pages.push_back(mapping);
    }
  }

  // Virtual pages that no table maps
  while (plan.unmapped.size() < 8) {
    uint64_t va = (rng() & ((1ull << (planner.vaBits() - 1)) - 1)) & ~(kPageBytes - 1);
    if (planner.free(va, 0)) {
      plan.unmapped.push_back(va);
    }
  }
  return plan;
}

ProgramOp randomOp(std::mt19937_64& rng, const SpacePlan& plan, uint16_t asid, int64_t seq, int va_bits) {
  ProgramOp op;
  op.seq = seq;
  op.pc = 0x80004000ull + static_cast<uint64_t>(seq) * 4;
  op.is_store = chance(rng, 0.4);
  op.size = 1 << pick(rng, 4);
  op.is_unsigned = !op.is_store && op.size < 8 && chance(rng, 0.5);
  op.value = rng();
  uint64_t within = pick(rng, 8 / static_cast<uint64_t>(op.size)) * static_cast<uint64_t>(op.size);

  uint64_t va;
  int draw = static_cast<int>(pick(rng, 100));
  if (draw < 4) {
    va = plan.unmapped[pick(rng, plan.unmapped.size())] + pick(rng, 64) * 64 + within;
  } else if (draw < 7) {
    va = (1ull << (va_bits - 1)) + (pick(rng, 1ull << 20) << 12) + within;
    if (rng() & 1) {
      va |= 1ull << 62;
    }
  } else {
    const Mapping* page = nullptr;
    while (page == nullptr) {
      const Mapping& candidate = plan.pages[pick(rng, plan.pages.size())];
      if (candidate.asid == 0 || candidate.asid == asid) {
        page = &candidate;
      }
    }
    const std::vector<uint64_t>& hot = plan.hot.at(page->va);
    va = page->va + hot[pick(rng, hot.size())] + pick(rng, 4) * 8 + within;
  }
  op.offset = static_cast<int32_t>(pick(rng, 4096)) - 2048;
  op.base = va - static_cast<uint64_t>(static_cast<int64_t>(op.offset));
  return op;
}

void countOutcomes(const std::vector<ProgramOp>& program, XlateEnv& env, const SpacePlan& plan, Tally& tally) {
  const XlateCtx& ctx = env.model().context();
  for (const ProgramOp& op : program) {
    Fault fault = env.model().fault(op);
    ++tally.ops;
    if (fault.exception) {
      ++tally.causes[fault.cause];
      continue;
    }
    for (const Mapping& page : plan.pages) {
      uint64_t mask = ~(levelBytes(page.level) - 1);
      if ((page.asid != 0 && page.asid != ctx.asid) || (op.vaddr() & mask) != (page.va & mask)) {
        continue;
      }
      if (!op.is_store && ctx.mxr && (page.flags & kPteR) == 0) {
        ++tally.mxr_loads;
      }
      if (ctx.priv == PRIV_SUPERVISOR && (page.flags & kPteU) != 0) {
        ++tally.sum_accesses;
      }
    }
  }
}

bool finishTranslated(Bench& bench, XlateEnv& env) {
  if (!env.leave() || !bench.checkTails() || !bench.readBack(400000)) {
    return false;
  }
  return bench.sweepAndCompare(400000);
}

bool reachedXlate(Bench& bench, bool condition, const std::string& what) {
  if (!condition && !bench.failed()) {
    bench.fail("never reached: " + what);
  }
  return !bench.failed();
}

// Random mappings of every page size, random permissions, ASID switches and privilege changes
bool randomTranslation(Bench& bench, const TestOptions& options, uint8_t mode, const char* name) {
  std::mt19937_64 rng(options.seed);
  XlateEnv env(bench, options.seed);
  SpacePlan plan = planSpaces(env, rng, mode);
  env.attach();
  int va_bits = mode == SATP_SV39 ? 39 : 48;

  CoreConfig core;
  core.allow_faults = true;
  core.flush_prob = 0.01;
  bench.core().setConfig(core);
  L2Config l2;
  bench.l2().setConfig(l2);
  WalkerConfig walker;
  env.walker().setConfig(walker);
  bench.reset(5);
  if (!env.openPmp()) {
    return false;
  }
  std::printf("[%s] %zu mappings in %zu address spaces, %zu of them global\n", name, plan.pages.size(),
              plan.asids.size(),
              static_cast<size_t>(std::count_if(plan.pages.begin(), plan.pages.end(),
                                                [](const Mapping& m) { return m.asid == 0; })));

  Tally tally;
  std::set<uint16_t> asids_seen;
  const int phases = 10;
  for (int phase = 0; phase < phases && !bench.failed(); ++phase) {
    uint16_t asid = plan.asids[pick(rng, plan.asids.size())];
    uint8_t priv = chance(rng, 0.5) ? PRIV_USER : PRIV_SUPERVISOR;
    bool sum = chance(rng, 0.5);
    bool mxr = chance(rng, 0.5);
    if (!env.enter(priv, mode, asid, sum, mxr)) {
      return false;
    }
    asids_seen.insert(asid);
    std::vector<ProgramOp> program;
    for (int i = 0; i < 400; ++i) {
      program.push_back(randomOp(rng, plan, asid, i, va_bits));
    }
    countOutcomes(program, env, plan, tally);
    auto junk_rng = std::make_shared<std::mt19937_64>(rng());
    const SpacePlan* plan_ptr = &plan;
    bench.core().setJunkSource(
        [junk_rng, plan_ptr, asid, va_bits]() { return randomOp(*junk_rng, *plan_ptr, asid, -1, va_bits); });
    core.wrong_path_prob = 0.02;
    bench.core().setConfig(core);
    std::printf("[%s] phase %d: asid 0x%x, %s, sum %d, mxr %d, 400 ops\n", name, phase, asid,
                priv == PRIV_USER ? "user" : "supervisor", sum, mxr);
    if (!bench.runProgram(program, 1000000)) {
      return false;
    }
    bench.core().setJunkSource(nullptr);
    core.wrong_path_prob = 0.0;
    bench.core().setConfig(core);
  }
  tally.global_asids = asids_seen.size();

  const auto& stats = bench.core().stats();
  std::printf("[%s] %lu walks (%lu faults, most in flight %lu, %lu cycles held), %lu traps, %lu flushes, "
              "%lu loads and %lu stores retired\n",
              name, static_cast<unsigned long>(env.walker().walks()), static_cast<unsigned long>(env.walker().faults()),
              static_cast<unsigned long>(env.walker().maxOutstanding()),
              static_cast<unsigned long>(env.walker().heldCycles()), static_cast<unsigned long>(stats.traps),
              static_cast<unsigned long>(stats.flushes), static_cast<unsigned long>(stats.loads_retired),
              static_cast<unsigned long>(stats.stores_retired));
  for (const auto& entry : env.walker().leafLevels()) {
    std::printf("[%s] walks ending at level %d: %lu\n", name, entry.first, static_cast<unsigned long>(entry.second));
  }
  for (const auto& entry : tally.causes) {
    std::printf("[%s] expected cause %d: %lu ops\n", name, entry.first, static_cast<unsigned long>(entry.second));
  }
  if (!finishTranslated(bench, env)) {
    return false;
  }

  std::map<int, uint64_t> levels = env.walker().leafLevels();
  int top_level = mode == SATP_SV48 ? 3 : 2;
  for (int level = 0; level <= top_level; ++level) {
    reachedXlate(bench, levels[level] > 0, "a walk ending in a leaf of level " + std::to_string(level));
  }
  return reachedXlate(bench, env.walker().walks() > 100, "100 walks") &&
         reachedXlate(bench, tally.causes[CAUSE_LOAD_PAGE] > 10, "10 load page faults") &&
         reachedXlate(bench, tally.causes[CAUSE_STORE_PAGE] > 10, "10 store page faults") &&
         reachedXlate(bench, tally.causes[CAUSE_LOAD_ACCESS] + tally.causes[CAUSE_STORE_ACCESS] > 2,
                      "3 access faults from wide leaves") &&
         reachedXlate(bench, tally.mxr_loads > 0, "a load from an execute-only page under MXR") &&
         reachedXlate(bench, tally.sum_accesses > 0, "a supervisor access to a user page") &&
         reachedXlate(bench, tally.global_asids > 1, "two address spaces") &&
         reachedXlate(bench, env.walker().heldCycles() > 0, "a walk request held by backpressure");
}

bool testRandSv39(Bench& bench, const TestOptions& options) {
  return randomTranslation(bench, options, SATP_SV39, "rand_sv39");
}

bool testRandSv48(Bench& bench, const TestOptions& options) {
  return randomTranslation(bench, options, SATP_SV48, "rand_sv48");
}

// Random PMP entries over one region, some locked, checked in M, S and U mode without translation
bool testPmpRandom(Bench& bench, const TestOptions& options) {
  std::mt19937_64 rng(options.seed);
  XlateEnv env(bench, options.seed);
  env.attach();
  CoreConfig core;
  core.allow_faults = true;
  bench.core().setConfig(core);
  bench.l2().setConfig(L2Config());

  Tally tally;
  uint64_t locked_seen = 0;
  uint64_t locked_writes = 0;
  const int rounds = 3;
  for (int round = 0; round < rounds && !bench.failed(); ++round) {
    bench.reset(5);

    // Entry addresses inside the region, at the 8-byte granule
    std::vector<uint64_t> bounds;
    uint8_t cfg[kPmpEntries] = {};
    uint64_t addr[kPmpEntries] = {};
    uint64_t tor_floor = kPmpRegionBase;
    for (int i = 0; i < kPmpEntries; ++i) {
      static const uint8_t kPerms[] = {0, kPmpR, kPmpR | kPmpW, kPmpX, kPmpR | kPmpX, kPmpR | kPmpW | kPmpX};
      uint8_t perms = kPerms[pick(rng, 6)];
      int kind = static_cast<int>(pick(rng, 3));
      if (kind == 1) {
        uint64_t top = tor_floor + 8 * (1 + pick(rng, 1024));
        top = std::min(top, kPmpRegionBase + kPmpRegionBytes);
        addr[i] = top >> 2;
        bounds.push_back(tor_floor);
        bounds.push_back(top);
        tor_floor = top;
        cfg[i] = kPmpTor | perms;
      } else if (kind == 2) {
        uint64_t ones = pick(rng, 12);
        uint64_t bytes = 8ull << ones;
        uint64_t base = kPmpRegionBase + pick(rng, kPmpRegionBytes / bytes) * bytes;
        addr[i] = (base >> 2) | ((1ull << ones) - 1);
        bounds.push_back(base);
        bounds.push_back(base + bytes);
        cfg[i] = kPmpNapot | perms;
        if (i == 0) {
          tor_floor = kPmpRegionBase;
        }
      } else {
        addr[i] = (kPmpRegionBase + pick(rng, kPmpRegionBytes / 8) * 8) >> 2;
        cfg[i] = kPmpOff | perms;
        tor_floor = addr[i] << 2;
      }
      if (chance(rng, 0.25)) {
        cfg[i] |= kPmpL;
      }
    }
    // TOR below entry 0 starts at address 0, so entry 0 is never TOR here
    if ((cfg[0] & 0x18) == kPmpTor) {
      cfg[0] = (cfg[0] & ~0x18) | kPmpOff;
    }

    // Addresses first, then the configuration, then writes that locked entries must ignore
    for (int i = 0; i < kPmpEntries && !bench.failed(); ++i) {
      env.writeCsr(kCsrPmpAddr0 + i, addr[i]);
    }
    uint64_t low = 0;
    uint64_t high = 0;
    for (int i = 0; i < 8; ++i) {
      low |= static_cast<uint64_t>(cfg[i]) << (8 * i);
      high |= static_cast<uint64_t>(cfg[8 + i]) << (8 * i);
    }
    env.writeCsr(kCsrPmpCfg0, low);
    env.writeCsr(kCsrPmpCfg2, high);
    for (int i = 0; i < kPmpEntries && !bench.failed(); ++i) {
      if (env.model().pmp().locked(i)) {
        ++locked_seen;
        ++locked_writes;
        env.writeCsr(kCsrPmpAddr0 + i, (kPmpRegionBase + 0x1000) >> 2);
      }
    }
    env.writeCsr(kCsrPmpCfg0, 0);
    env.writeCsr(kCsrPmpCfg2, 0);
    for (int i = 0; i < kPmpEntries && !bench.failed(); ++i) {
      CsrReq read;
      read.addr = static_cast<uint16_t>(kCsrPmpAddr0 + i);
      bench.queueCsr(read);
    }
    CsrReq read_cfg;
    read_cfg.addr = kCsrPmpCfg0;
    bench.queueCsr(read_cfg);
    read_cfg.addr = kCsrPmpCfg2;
    bench.queueCsr(read_cfg);
    for (int i = 0; i < 30; ++i) {
      bench.tick();
    }
    if (bench.failed()) {
      return false;
    }
    std::printf("[pmp_random] round %d: pmpcfg0 0x%016lx pmpcfg2 0x%016lx after the unlocked entries were cleared\n",
                round, static_cast<unsigned long>(env.model().pmp().readCfg(kCsrPmpCfg0)),
                static_cast<unsigned long>(env.model().pmp().readCfg(kCsrPmpCfg2)));

    // Set the cleared entries once more, so that the M-mode pass sees unlocked entries too
    env.writeCsr(kCsrPmpCfg0, low);
    env.writeCsr(kCsrPmpCfg2, high);

    for (uint8_t priv : {PRIV_MACHINE, PRIV_SUPERVISOR, PRIV_USER}) {
      if (!env.enter(priv, SATP_BARE, 0, false, false)) {
        return false;
      }
      std::vector<ProgramOp> program;
      for (int n = 0; n < 400; ++n) {
        ProgramOp op;
        op.seq = n;
        op.pc = 0x80005000ull + static_cast<uint64_t>(n) * 4;
        op.is_store = chance(rng, 0.4);
        op.size = 1 << pick(rng, 4);
        op.is_unsigned = !op.is_store && op.size < 8 && chance(rng, 0.5);
        op.value = rng();
        uint64_t va;
        if (!bounds.empty() && chance(rng, 0.6)) {
          va = bounds[pick(rng, bounds.size())] + pick(rng, 4) * 8 - 16;
        } else {
          va = kPmpRegionBase + pick(rng, kPmpRegionBytes / 8) * 8;
        }
        va += pick(rng, 8 / static_cast<uint64_t>(op.size)) * static_cast<uint64_t>(op.size);
        op.offset = static_cast<int32_t>(pick(rng, 4096)) - 2048;
        op.base = va - static_cast<uint64_t>(static_cast<int64_t>(op.offset));
        program.push_back(op);
      }
      SpacePlan none;
      countOutcomes(program, env, none, tally);
      std::printf("[pmp_random] round %d, %s mode, 400 ops\n", round,
                  priv == PRIV_MACHINE ? "machine" : (priv == PRIV_USER ? "user" : "supervisor"));
      if (!bench.runProgram(program, 1000000)) {
        return false;
      }
    }
    if (!finishTranslated(bench, env)) {
      return false;
    }
  }
  for (const auto& entry : tally.causes) {
    std::printf("[pmp_random] expected cause %d: %lu ops\n", entry.first, static_cast<unsigned long>(entry.second));
  }
  return reachedXlate(bench, locked_seen > 0, "a locked entry") &&
         reachedXlate(bench, locked_writes > 0, "a write to a locked entry") &&
         reachedXlate(bench, tally.causes[CAUSE_LOAD_ACCESS] > 20, "20 load access faults") &&
         reachedXlate(bench, tally.causes[CAUSE_STORE_ACCESS] > 20, "20 store access faults");
}


// SFENCE.VMA layout: the table pool behind a 2 MB page, and 4 KB data pages
constexpr uint64_t kTableVa = 0x0000000060000000ull;
constexpr uint64_t kRemapVa = 0x0000000070000000ull;
constexpr uint64_t kGlobalVa = 0x0000000070010000ull;
constexpr uint64_t kWarmVa = 0x0000000070020000ull;
constexpr uint64_t kSfenceFrames = 0x150000000ull;
constexpr uint16_t kSfenceAsid = 0x31;
constexpr uint16_t kOtherAsid = 0x32;

uint64_t vpnOf(uint64_t va) { return (va >> kPageShift) & ((1ull << 36) - 1); }
uint64_t sfenceFrame(int index) { return (kSfenceFrames >> kPageShift) + static_cast<uint64_t>(index) * 3; }

ProgramOp access(int64_t seq, bool is_store, uint64_t va, int size, uint64_t value = 0) {
  ProgramOp op;
  op.seq = seq;
  op.pc = 0x80008000ull + static_cast<uint64_t>(seq) * 4;
  op.is_store = is_store;
  op.size = size;
  op.offset = static_cast<int32_t>((seq * 24) % 2048) - 1024;
  op.base = va - static_cast<uint64_t>(static_cast<int64_t>(op.offset));
  op.value = value;
  return op;
}

ProgramOp sfenceOp(int64_t seq, bool rs1_given, uint64_t rs1, bool rs2_given, uint64_t rs2) {
  ProgramOp op;
  op.seq = seq;
  op.pc = 0x80008000ull + static_cast<uint64_t>(seq) * 4;
  op.atomic = kSfence;
  op.fence_pred = static_cast<uint8_t>((rs1_given ? 1 : 0) | (rs2_given ? 2 : 0));
  op.base = rs1_given ? rs1 : 0;
  op.value = rs2_given ? rs2 : 0;
  return op;
}

bool startSfence(Bench& bench, XlateEnv& env, const CoreConfig& core, const WalkerConfig& walker) {
  PageTables& tables = env.space(kSfenceAsid, SATP_SV39);
  env.space(kOtherAsid, SATP_SV39);
  uint64_t rw = kPteR | kPteW | kPteA | kPteD;
  env.map(Mapping{kTableVa, kTablePoolBase >> kPageShift, 1, rw, kSfenceAsid});
  env.map(Mapping{kRemapVa, sfenceFrame(0), 0, rw, kSfenceAsid});
  env.map(Mapping{kWarmVa, sfenceFrame(8), 0, rw, kSfenceAsid});
  env.mapGlobal(Mapping{kGlobalVa, sfenceFrame(9), 0, rw, 0});
  env.map(Mapping{kRemapVa, sfenceFrame(10), 0, rw, kOtherAsid});
  env.attach();
  env.model().setCaching(false);
  (void)tables;
  bench.core().setConfig(core);
  bench.l2().setConfig(L2Config());
  env.walker().setConfig(walker);
  bench.reset(5);
  for (int i = 0; i < 200 && bench.firstReadyCycle() == 0; ++i) {
    bench.tick();
  }
  return env.openPmp() && env.enter(PRIV_SUPERVISOR, SATP_SV39, kSfenceAsid, false, false);
}

// VA of the leaf PTE of a page, through the 2 MB window over the table pool
uint64_t pteVa(XlateEnv& env, uint64_t va) {
  uint64_t pa = env.space(kSfenceAsid, SATP_SV39).pteAddress(va, 0);
  return kTableVa + (pa - kTablePoolBase);
}

// A store rewrites a PTE, SFENCE.VMA follows, and loads and stores to the remapped page have their
// operands ready at once, in each operand form that covers the page
bool testSfenceRemap(Bench& bench, const TestOptions& options) {
  std::mt19937_64 rng(options.seed);
  XlateEnv env(bench, options.seed);
  if (!startSfence(bench, env, steadyCore(), WalkerConfig())) {
    return false;
  }
  uint64_t pte_va = pteVa(env, kRemapVa);
  std::vector<ProgramOp> warm = {access(0, false, kRemapVa, 8), access(1, false, pte_va, 8)};
  if (!bench.runProgram(warm, 20000) || !bench.idleFor(8)) {
    return false;
  }
  int walked = 0;
  const int rounds = 12;
  for (int round = 0; round < rounds && !bench.failed(); ++round) {
    bool rs1 = (round & 1) != 0;
    bool rs2 = (round & 2) != 0;
    int frame = (round + 1) % 4;
    uint64_t offset = pick(rng, 64) * 8;
    std::vector<ProgramOp> program;
    program.push_back(access(0, true, pte_va, 8, makePte(sfenceFrame(frame), kPteV | kPteR | kPteW | kPteA | kPteD)));
    program.push_back(sfenceOp(1, rs1, kRemapVa + pick(rng, 4096), rs2, kSfenceAsid | (rng() & ~0xffffull)));
    program.push_back(access(2, false, kRemapVa + offset, 8));
    program.push_back(access(3, true, kRemapVa + offset + 8, 4, rng()));
    program.push_back(access(4, false, kRemapVa + offset + 8, 8));
    program.push_back(access(5, false, kRemapVa + 0x800 + offset, 8));
    uint64_t walks = env.walker().walksOf(vpnOf(kRemapVa));
    if (!bench.runProgram(program, 20000) || !bench.idleFor(8)) {
      return false;
    }
    bool fresh = env.walker().walksOf(vpnOf(kRemapVa)) > walks;
    walked += fresh ? 1 : 0;
    std::printf("[sfence_remap] round %d: rs1 %s, rs2 %s, page moved to frame %d, %s\n", round,
                rs1 ? "given" : "x0", rs2 ? "given" : "x0", frame, fresh ? "walked again" : "no walk");
  }
  if (!finishTranslated(bench, env)) {
    return false;
  }
  if (walked != rounds) {
    bench.fail(std::to_string(rounds - walked) + " rounds used the page without a walk after SFENCE.VMA");
  }
  return reachedXlate(bench, bench.core().stats().commits >= static_cast<uint64_t>(rounds), "every SFENCE.VMA committed");
}

// Each operand form of SFENCE.VMA against a global and a non-global page. With three pages in use the
// DTLB never replaces an entry, so a page walks again exactly when the form removes its entry.
bool testSfenceForms(Bench& bench, const TestOptions& options) {
  XlateEnv env(bench, options.seed);
  if (!startSfence(bench, env, steadyCore(), WalkerConfig())) {
    return false;
  }
  struct Form {
    const char* name;
    bool rs1;
    uint64_t page;
    bool rs2;
    uint16_t asid;
    bool global_walks;
    bool local_walks;
  };
  const Form forms[] = {
      {"x0, x0", false, 0, false, 0, true, true},
      {"local page, x0", true, kRemapVa, false, 0, false, true},
      {"global page, x0", true, kGlobalVa, false, 0, true, false},
      {"x0, own asid", false, 0, true, kSfenceAsid, false, true},
      {"x0, other asid", false, 0, true, kOtherAsid, false, false},
      {"local page, own asid", true, kRemapVa, true, kSfenceAsid, false, true},
      {"global page, own asid", true, kGlobalVa, true, kSfenceAsid, false, false},
      {"local page, other asid", true, kRemapVa, true, kOtherAsid, false, false},
      {"other page, x0", true, kWarmVa, false, 0, false, false},
  };
  int checked = 0;
  for (const Form& form : forms) {
    std::vector<ProgramOp> warm = {access(0, false, kGlobalVa + 0x40, 8), access(1, false, kRemapVa + 0x40, 8),
                                   access(2, false, kWarmVa + 0x40, 8)};
    if (!bench.runProgram(warm, 20000) || !bench.idleFor(8)) {
      return false;
    }
    uint64_t global_before = env.walker().walksOf(vpnOf(kGlobalVa));
    uint64_t local_before = env.walker().walksOf(vpnOf(kRemapVa));
    std::vector<ProgramOp> fence = {sfenceOp(0, form.rs1, form.page + 0x123, form.rs2, form.asid)};
    std::vector<ProgramOp> after = {access(0, false, kGlobalVa + 0x80, 8), access(1, false, kRemapVa + 0x80, 8)};
    if (!bench.runProgram(fence, 20000) || !bench.idleFor(8) || !bench.runProgram(after, 20000) ||
        !bench.idleFor(8)) {
      return false;
    }
    bool global_walked = env.walker().walksOf(vpnOf(kGlobalVa)) > global_before;
    bool local_walked = env.walker().walksOf(vpnOf(kRemapVa)) > local_before;
    std::printf("[sfence_forms] %s: global page %s, local page %s\n", form.name,
                global_walked ? "walked" : "kept", local_walked ? "walked" : "kept");
    if (global_walked != form.global_walks || local_walked != form.local_walks) {
      bench.fail(std::string("SFENCE.VMA ") + form.name + ": global page " + (global_walked ? "walked" : "kept") +
                 " and local page " + (local_walked ? "walked" : "kept") + ", expected " +
                 (form.global_walks ? "walked" : "kept") + " and " + (form.local_walks ? "walked" : "kept"));
      return false;
    }
    ++checked;
  }
  return finishTranslated(bench, env) && reachedXlate(bench, checked == 9, "all nine forms");
}

// SFENCE.VMA while a walk is in flight. A wrong-path load starts a slow walk that reads the old PTE, a store
// rewrites the PTE, and SFENCE.VMA must drop that walk, so the next load walks again and sees the new page.
bool testSfenceWalkInFlight(Bench& bench, const TestOptions& options) {
  std::mt19937_64 rng(options.seed);
  XlateEnv env(bench, options.seed);
  CoreConfig core = steadyCore();
  WalkerConfig walker;
  walker.min_latency = 150;
  walker.max_latency = 160;
  walker.req_ready_prob = 1.0;
  walker.walk_at_request = true;
  if (!startSfence(bench, env, core, walker)) {
    return false;
  }
  uint64_t pte_va = pteVa(env, kRemapVa);
  std::vector<ProgramOp> warm = {access(0, false, kWarmVa, 8), access(1, false, pte_va, 8)};
  if (!bench.runProgram(warm, 20000) || !bench.idleFor(8)) {
    return false;
  }

  int in_flight = 0;
  for (int round = 0; round < 8 && !bench.failed(); ++round) {
    // Drop the page from the DTLB and load the table page again. The last round's SFENCE.VMA removed the
    // table page, and a PTE store that misses would wait behind the wrong-path walk.
    std::vector<ProgramOp> drop = {sfenceOp(0, true, kRemapVa, false, 0), access(1, false, pte_va, 8)};
    if (!bench.runProgram(drop, 20000) || !bench.idleFor(300)) {
      return false;
    }
    auto calls = std::make_shared<int>(0);
    bench.core().setJunkSource([calls]() {
      return access(-1, false, (*calls)++ == 0 ? kRemapVa + 0x100 : kWarmVa + 0x100, 8);
    });
    CoreConfig wrong = core;
    wrong.wrong_path_prob = 1.0;
    wrong.wrong_path_max = 1;
    bench.core().setConfig(wrong);

    int frame = (round + 1) % 4;
    std::vector<ProgramOp> program;
    program.push_back(access(0, true, pte_va, 8, makePte(sfenceFrame(frame), kPteV | kPteR | kPteW | kPteA | kPteD)));
    program.push_back(sfenceOp(1, false, 0, false, 0));
    program.push_back(access(2, false, kRemapVa + 0x100, 8));
    program.push_back(access(3, false, kRemapVa + 0x900, 8));
    uint64_t walks = env.walker().walksOf(vpnOf(kRemapVa));
    bool busy_at_commit = false;
    bench.noteTouched(program);
    bench.core().setProgram(&program);
    uint64_t start = bench.now();
    uint64_t commits = bench.core().stats().commits;
    uint64_t wrong_ops = bench.core().stats().wrong_path_ops;
    bool wrong_config = true;

    // Note the walker at the commit
    bench.core().setCommitObserver([&](const ProgramOp& op, uint64_t) {
      busy_at_commit = busy_at_commit || (op.atomic == kSfence && env.walker().busy());
    });
    while (!bench.core().done() && !bench.failed()) {
      bench.tick();

      // Stop after the first burst. With every dispatch opening a burst, the round would never dispatch.
      if (wrong_config && bench.core().stats().wrong_path_ops > wrong_ops) {
        bench.core().setConfig(core);
        wrong_config = false;
      }

      if (bench.now() - start > 20000) {
        bench.fail("cycle limit reached");
      }
    }
    bench.core().setJunkSource(nullptr);
    bench.core().setCommitObserver(nullptr);
    bench.core().setConfig(core);
    if (bench.failed() || !bench.idleFor(300)) {
      return false;
    }
    uint64_t count = env.walker().walksOf(vpnOf(kRemapVa)) - walks;
    in_flight += busy_at_commit && count >= 2 ? 1 : 0;
    std::printf("[sfence_walk_in_flight] round %d: walk %s at the commit, %lu walks of the page, %lu SFENCE.VMA\n",
                round, busy_at_commit ? "in flight" : "not in flight", static_cast<unsigned long>(count),
                static_cast<unsigned long>(bench.core().stats().commits - commits));
  }
  return finishTranslated(bench, env) &&
         reachedXlate(bench, in_flight >= 2, "two rounds with the wrong-path walk in flight at the SFENCE.VMA commit");
}


// The reference translation and PMP against cases worked out by hand from the interface rules
bool testXlateModel(Bench& bench, const TestOptions& options) {
  XlateEnv env(bench, options.seed);
  Memory& memory = bench.l2().memory();
  uint64_t rwad = kPteR | kPteW | kPteA | kPteD;
  env.space(1, SATP_SV39);
  env.map(Mapping{0x1000, 0x12345, 0, rwad, 1});
  env.map(Mapping{0x40200000, 0x80400, 1, rwad, 1});
  env.map(Mapping{0x80000000, 0x40000, 2, rwad, 1});
  env.map(Mapping{0x3000, 0x300, 0, rwad | kPteU, 1});
  env.map(Mapping{0x4000, 0x400, 0, kPteX | kPteA, 1});
  env.map(Mapping{0x5000, 0x500, 0, kPteR | kPteA | kPteD, 1});
  env.map(Mapping{0x6000, 0x600, 0, kPteR | kPteW | kPteD, 1});
  env.map(Mapping{0x7000, 0x700, 0, kPteR | kPteW | kPteA, 1});
  env.map(Mapping{0x8000, 0x10000000, 0, rwad, 1});
  env.map(Mapping{0x40400000, 0x800 | 0x3, 1, rwad, 1});
  env.space(2, SATP_SV48);
  env.map(Mapping{0x0000008000000000ull, 0x8000000, 3, rwad, 2});

  // A table pointer beyond the physical address width, for a walker access fault
  uint64_t pointer = env.space(1, SATP_SV39).pteAddress(0xc0000000ull, 2);
  memory.writeDouble(pointer, makePte(1ull << (kPaddrWidth - kPageShift), kPteV));
  env.attach();
  bench.reset(5);
  XlateModel& model = env.model();
  PmpModel& pmp = model.pmp();

  int failures = 0;
  auto expect = [&](const char* what, const Fault& fault, bool exception, uint8_t cause, uint64_t tval) {
    bool good = fault.exception == exception && (!exception || (fault.cause == cause && fault.tval == tval));
    if (!good) {
      ++failures;
      std::printf("[xlate_model] %s: exception %d cause %d tval 0x%lx, expected %d cause %d tval 0x%lx\n", what,
                  fault.exception, fault.cause, static_cast<unsigned long>(fault.tval), exception, cause,
                  static_cast<unsigned long>(tval));
    }
  };
  auto expectPa = [&](const char* what, uint64_t va, uint64_t pa) {
    PartOutcome part = model.part(va, 1, Access::kLoad);
    if (part.fault || part.pa != pa) {
      ++failures;
      std::printf("[xlate_model] %s: pa 0x%lx fault %d, expected 0x%lx\n", what, static_cast<unsigned long>(part.pa),
                  part.fault, static_cast<unsigned long>(pa));
    }
  };
  auto write = [&](uint16_t addr, uint64_t value) {
    CsrReq req;
    req.write = true;
    req.addr = addr;
    req.wdata = value;
    return pmp.access(req);
  };

  // No PMP entry: machine mode passes, supervisor and user fail
  model.setContext(XlateCtx{PRIV_MACHINE, SATP_BARE, 0, false, false}, 0);
  expect("M bare, no entry", model.access(0x80000000, 8, Access::kLoad, false), false, 0, 0);
  expect("M bare, above 2^40", model.access(0x10000000000ull, 8, Access::kStore, false), true, 7, 0x10000000000ull);
  model.setContext(XlateCtx{PRIV_SUPERVISOR, SATP_BARE, 0, false, false}, 0);
  expect("S bare, no entry", model.access(0x80000000, 4, Access::kLoad, false), true, 5, 0x80000000);

  // Entry 15 opens everything
  write(0x3BF, (1ull << 38) - 1);
  write(0x3A2, 0x1full << 56);
  model.setContext(XlateCtx{PRIV_SUPERVISOR, SATP_SV39, 1, false, false}, env.space(1, SATP_SV39).rootPpn());
  expectPa("4 KB page", 0x1008, 0x12345008);
  expectPa("2 MB page", 0x40212345, 0x80412345);
  expectPa("1 GB page", 0x8abcdef0, 0x4abcdef0);
  expect("non-canonical", model.access(0x0000004000000000ull, 8, Access::kLoad, false), true, 13,
         0x0000004000000000ull);
  expect("unmapped store", model.access(0x2000, 8, Access::kStore, false), true, 15, 0x2000);
  expect("user page from S without SUM", model.access(0x3000, 8, Access::kLoad, false), true, 13, 0x3000);
  expect("execute-only load", model.access(0x4000, 8, Access::kLoad, false), true, 13, 0x4000);
  expect("read-only store", model.access(0x5000, 8, Access::kStore, false), true, 15, 0x5000);
  expect("read-only load", model.access(0x5000, 8, Access::kLoad, false), false, 0, 0);
  expect("A clear load", model.access(0x6000, 8, Access::kLoad, false), true, 13, 0x6000);
  expect("D clear store", model.access(0x7000, 8, Access::kStore, false), true, 15, 0x7000);
  expect("D clear load", model.access(0x7000, 8, Access::kLoad, false), false, 0, 0);
  expect("D clear AMO", model.access(0x7000, 8, Access::kAmo, true), true, 15, 0x7000);
  expect("leaf above 2^40", model.access(0x8000, 8, Access::kLoad, false), true, 5, 0x8000);
  expect("table pointer above 2^40", model.access(0xc0001000ull, 8, Access::kStore, false), true, 7, 0xc0001000ull);
  expect("misaligned 2 MB leaf", model.access(0x40400010, 8, Access::kLoad, false), true, 13, 0x40400010);
  expect("split, second part unmapped", model.access(0x1ffc, 8, Access::kLoad, false), true, 13, 0x2000);
  expect("split, first part unmapped", model.access(0x0ffe, 4, Access::kStore, false), true, 15, 0x0ffe);
  expect("split inside a page", model.access(0x1006, 4, Access::kStore, false), false, 0, 0);
  expect("misaligned AMO", model.access(0x1004, 8, Access::kAmo, true), true, 6, 0x1004);
  expect("misaligned LR", model.access(0x1002, 4, Access::kLoad, true), true, 4, 0x1002);
  model.setContext(XlateCtx{PRIV_SUPERVISOR, SATP_SV39, 1, true, true}, env.space(1, SATP_SV39).rootPpn());
  expect("user page from S with SUM", model.access(0x3000, 8, Access::kStore, false), false, 0, 0);
  expect("execute-only load with MXR", model.access(0x4000, 8, Access::kLoad, false), false, 0, 0);
  model.setContext(XlateCtx{PRIV_USER, SATP_SV39, 1, false, false}, env.space(1, SATP_SV39).rootPpn());
  expect("supervisor page from U", model.access(0x1000, 8, Access::kLoad, false), true, 13, 0x1000);
  expect("user page from U", model.access(0x3000, 8, Access::kLoad, false), false, 0, 0);
  model.setContext(XlateCtx{PRIV_SUPERVISOR, SATP_SV48, 2, false, false}, env.space(2, SATP_SV48).rootPpn());
  expectPa("512 GB page", 0x0000008123456789ull, 0x8123456789ull);
  expect("Sv48 non-canonical", model.access(0x0000800000000000ull, 1, Access::kLoad, false), true, 13,
         0x0000800000000000ull);

  // PMP: a locked read-only 4 KB region, a TOR region behind it, lowest entry wins
  write(0x3B0, (0x80000000ull >> 2) | 0x1ff);
  write(0x3B1, 0x80001000ull >> 2);
  write(0x3B2, 0x80003000ull >> 2);
  write(0x3A0, 0x99ull | (0x12ull << 8) | (0x09ull << 16));
  if (pmp.readCfg(0x3A0) != (0x99ull | (0x09ull << 16))) {
    ++failures;
    std::printf("[xlate_model] pmpcfg0 reads 0x%lx after NA4 and W without R\n",
                static_cast<unsigned long>(pmp.readCfg(0x3A0)));
  }
  write(0x3A0, 0x090000);
  write(0x3B0, 0x12345);
  if (pmp.readAddr(0) != ((0x80000000ull >> 2) | 0x1ff) || (pmp.readCfg(0x3A0) & 0xff) != 0x99) {
    ++failures;
    std::printf("[xlate_model] locked entry 0 changed by a write\n");
  }
  if (pmp.readAddr(1) != (0x80001000ull >> 2)) {
    ++failures;
    std::printf("[xlate_model] pmpaddr1 reads 0x%lx\n", static_cast<unsigned long>(pmp.readAddr(1)));
  }
  model.setContext(XlateCtx{PRIV_MACHINE, SATP_BARE, 0, false, false}, 0);
  expect("M load, locked read-only", model.access(0x80000ff8, 8, Access::kLoad, false), false, 0, 0);
  expect("M store, locked read-only", model.access(0x80000ff8, 8, Access::kStore, false), true, 7, 0x80000ff8);
  expect("M store, unlocked TOR without W", model.access(0x80001000, 8, Access::kStore, false), false, 0, 0);
  model.setContext(XlateCtx{PRIV_USER, SATP_BARE, 0, false, false}, 0);
  expect("U store, TOR without W", model.access(0x80001000, 8, Access::kStore, false), true, 7, 0x80001000);
  expect("U load, TOR read", model.access(0x80002ff8, 8, Access::kLoad, false), false, 0, 0);
  expect("U store, NAPOT RW", model.access(0x80004000, 8, Access::kStore, false), false, 0, 0);
  expect("U split load, both parts readable", model.access(0x80000ffc, 8, Access::kLoad, false), false, 0, 0);
  model.setContext(XlateCtx{PRIV_MACHINE, SATP_BARE, 0, false, false}, 0);
  expect("M split store, second part locked", model.access(0x7ffffffc, 8, Access::kStore, false), true, 7,
         0x80000000);

  std::printf("[xlate_model] %d cases differ from the worked examples\n", failures);
  if (failures != 0) {
    bench.fail(std::to_string(failures) + " translation or PMP model cases differ from the worked examples");
  }
  return !bench.failed();
}

}  // namespace

const std::vector<TestEntry>& xlateTests() {
  static const std::vector<TestEntry> tests = {
      {"xlate_model", testXlateModel},
      {"rand_sv39", testRandSv39},
      {"rand_sv48", testRandSv48},
      {"pmp_random", testPmpRandom},
      {"sfence_remap", testSfenceRemap},
      {"sfence_forms", testSfenceForms},
      {"sfence_walk_in_flight", testSfenceWalkInFlight},
  };
  return tests;
}

}  // namespace rdl
