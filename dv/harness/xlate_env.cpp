// Translated address spaces around one bench
#include "xlate_env.h"

#include <algorithm>
#include <cstdio>
#include <set>
#include <sstream>
#include <stdexcept>

#include "tests.h"

namespace rdl {

namespace {

std::string hex(uint64_t value) {
  std::ostringstream out;
  out << "0x" << std::hex << value;
  return out.str();
}

// The kernels keep code, data and stack in two or three 4 KB pages, too few to reach every page size. The
// trace is therefore moved in 1 KB pieces, each to its own page at its old page offset.
constexpr int kPieceShift = 10;

}  // namespace

XlateEnv::XlateEnv(Bench& bench, uint64_t seed) : bench_(bench), rng_(seed) {
  PageTables::setPool(kTablePoolBase, kTablePoolEnd);
  walker_ = std::make_unique<WalkerModel>(bench_.ref().memory(), seed * 3 + 7);
  model_ = std::make_unique<XlateModel>(bench_.ref().memory());
}

PageTables& XlateEnv::space(uint16_t asid, uint8_t mode) {
  auto it = spaces_.find(asid);
  if (it == spaces_.end()) {
    it = spaces_.emplace(asid, std::make_unique<PageTables>(bench_.l2().memory(), mode)).first;
  }
  return *it->second;
}

void XlateEnv::map(const Mapping& mapping) {
  spaces_.at(mapping.asid)->mapLeaf(mapping.va, mapping.ppn, mapping.level, mapping.flags);
  mappings_.push_back(mapping);
}

// A global page has the same PTE in every address space
void XlateEnv::mapGlobal(Mapping mapping) {
  mapping.flags |= kPteG;
  for (auto& entry : spaces_) {
    entry.second->mapLeaf(mapping.va, mapping.ppn, mapping.level, mapping.flags);
  }
  mappings_.push_back(mapping);
}

void XlateEnv::writePte(uint16_t asid, uint64_t va, int level, uint64_t pte) {
  uint64_t address = spaces_.at(asid)->pteAddress(va, level);
  if (address == 0) {
    throw std::runtime_error("no table for the PTE of " + hex(va));
  }
  bench_.l2().memory().writeDouble(address, pte);
}

void XlateEnv::attach() {
  bench_.setWalker(walker_.get());
  walker_->setPmp(&model_->pmp());
  bench_.setPmp(&model_->pmp());
  XlateModel* model = model_.get();
  bench_.ref().setTranslator([model](uint64_t va) { return model->physical(va); });
  bench_.core().setFaultSource([model](const ProgramOp& op) { return model->fault(op); });
}

bool XlateEnv::writeCsr(uint16_t addr, uint64_t value) {
  CsrReq req;
  req.write = true;
  req.addr = addr;
  req.wdata = value;
  size_t before = bench_.csrLog().size();
  bench_.queueCsr(req);
  for (int i = 0; i < 40 && !bench_.failed(); ++i) {
    bench_.tick();
    if (bench_.csrLog().size() > before && bench_.csrLog()[before].answered) {
      return true;
    }
  }
  bench_.fail("CSR write " + hex(addr) + " got no response");
  return false;
}

bool XlateEnv::openPmp() {
  uint64_t cfg2 = model_->pmp().readCfg(kCsrPmpCfg2);
  cfg2 &= ~(0xffull << 56);
  cfg2 |= static_cast<uint64_t>(kPmpNapot | kPmpR | kPmpW | kPmpX) << 56;
  return writeCsr(kCsrPmpAddr0 + 15, kPmpAddrMask) && writeCsr(kCsrPmpCfg2, cfg2);
}

bool XlateEnv::settle() {
  if (bench_.failed()) {
    return false;
  }
  if (!bench_.core().idle()) {
    bench_.fail("translation context changed with ops in flight");
    return false;
  }
  return bench_.idleFor(16);
}

bool XlateEnv::enter(uint8_t priv, uint8_t mode, uint16_t asid, bool sum, bool mxr) {
  if (!settle()) {
    return false;
  }
  XlateCtx ctx;
  ctx.priv = priv;
  ctx.mode = mode;
  ctx.asid = asid;
  ctx.sum = sum;
  ctx.mxr = mxr;
  uint64_t root = 0;
  auto it = spaces_.find(asid);
  if (it != spaces_.end()) {
    root = it->second->rootPpn();
  }
  bench_.core().setContext(ctx);
  model_->setContext(ctx, root);
  walker_->setRoot(root, priv == PRIV_MACHINE ? static_cast<uint8_t>(SATP_BARE) : mode);
  return true;
}

bool XlateEnv::leave() { return enter(PRIV_MACHINE, SATP_BARE, 0, false, false); }

std::string XlateEnv::describe(uint64_t va) const {
  for (const Mapping& mapping : mappings_) {
    uint64_t bytes = levelBytes(mapping.level);
    if ((va & ~(bytes - 1)) == (mapping.va & ~(bytes - 1))) {
      return "page " + hex(mapping.va) + " level " + std::to_string(mapping.level) + " flags " + hex(mapping.flags) +
             " asid " + std::to_string(mapping.asid);
    }
  }
  return "unmapped";
}

std::string remapTrace(const Trace& trace, uint8_t mode, uint64_t seed, Trace& out, KernelMap& map) {
  std::mt19937_64 rng(seed);
  map.mode = mode;
  map.asid = mode == SATP_SV39 ? 0x39 : 0x48;
  map.priv = mode == SATP_SV39 ? PRIV_USER : PRIV_SUPERVISOR;
  map.mappings.clear();

  // Pieces of the trace, those that ops touch first, each in address order
  std::vector<uint64_t> pieces;
  std::set<uint64_t> touched;
  for (const ProgramOp& op : trace.ops) {
    uint64_t last = op.vaddr() + static_cast<uint64_t>(op.size) - 1;
    if ((op.vaddr() >> kPieceShift) != (last >> kPieceShift)) {
      return "op at " + hex(op.vaddr()) + " crosses a 1 KB piece and cannot be remapped";
    }
    touched.insert(op.vaddr() >> kPieceShift);
  }
  std::set<uint64_t> image_only;
  for (const auto& entry : trace.memory.written()) {
    if (touched.count(entry.first >> kPieceShift) == 0) {
      image_only.insert(entry.first >> kPieceShift);
    }
  }
  pieces.assign(touched.begin(), touched.end());
  pieces.insert(pieces.end(), image_only.begin(), image_only.end());

  // One region per page size: the superpages keep page offsets, the 4 KB pages scatter
  uint64_t va_giga = mode == SATP_SV39 ? 0x0000000240000000ull : 0x00007f8000000000ull;
  uint64_t va_mega = mode == SATP_SV39 ? 0xffffffe01fe00000ull : 0xffff800000200000ull;
  uint64_t va_small = mode == SATP_SV39 ? 0x0000003fff000000ull : 0x0000123456000000ull;
  uint64_t pa_giga = (0x40ull + (rng() % 0xb0)) << 30;
  uint64_t pa_mega = 0x200000000ull + ((rng() % 2048) << 21);
  uint64_t pa_small = 0x100000000ull;
  uint64_t user = map.priv == PRIV_USER ? kPteU : 0;
  uint64_t flags = kPteR | kPteW | kPteA | kPteD | user;

  std::vector<uint64_t> giga_slots(262144);
  std::vector<uint64_t> mega_slots(512);
  std::vector<uint64_t> small_slots(4096);
  std::vector<uint64_t> frames(4096);
  for (size_t i = 0; i < giga_slots.size(); ++i) {
    giga_slots[i] = i;
  }
  for (size_t i = 0; i < 4096; ++i) {
    small_slots[i] = i;
    frames[i] = i;
    if (i < 512) {
      mega_slots[i] = i;
    }
  }
  std::shuffle(giga_slots.begin(), giga_slots.end(), rng);
  std::shuffle(mega_slots.begin(), mega_slots.end(), rng);
  std::shuffle(small_slots.begin(), small_slots.end(), rng);
  std::shuffle(frames.begin(), frames.end(), rng);

  std::map<uint64_t, uint64_t> new_va;
  std::map<uint64_t, uint64_t> new_pa;
  size_t index = 0;
  size_t counts[3] = {0, 0, 0};
  for (uint64_t piece : pieces) {
    size_t kind = index++ % 3;
    size_t n = counts[kind]++;
    if (kind == 0) {
      new_va[piece] = va_giga + giga_slots[n] * kPageBytes;
      new_pa[piece] = pa_giga + giga_slots[n] * kPageBytes;
    } else if (kind == 1) {
      if (n >= mega_slots.size()) {
        return "trace touches too many pages to remap";
      }
      new_va[piece] = va_mega + mega_slots[n] * kPageBytes;
      new_pa[piece] = pa_mega + mega_slots[n] * kPageBytes;
    } else {
      if (n >= small_slots.size()) {
        return "trace touches too many pages to remap";
      }
      new_va[piece] = va_small + small_slots[n] * kPageBytes;
      new_pa[piece] = pa_small + frames[n] * kPageBytes;
      Mapping mapping;
      mapping.va = new_va[piece];
      mapping.ppn = new_pa[piece] >> kPageShift;
      mapping.level = 0;
      mapping.flags = flags;
      mapping.asid = map.asid;
      map.mappings.push_back(mapping);
    }
  }
  if (counts[0] > 0) {
    map.mappings.push_back(Mapping{va_giga, pa_giga >> kPageShift, 2, flags, map.asid});
  }
  if (counts[1] > 0) {
    map.mappings.push_back(Mapping{va_mega, pa_mega >> kPageShift, 1, flags, map.asid});
  }

  // Relocate the image and the ops
  out.name = trace.name;
  out.loads = trace.loads;
  out.memory = Memory(Memory::Fill::kZero);
  for (const auto& entry : trace.memory.written()) {
    out.memory.write(new_pa.at(entry.first >> kPieceShift) | (entry.first & (kPageBytes - 1)), entry.second);
  }
  out.ops = trace.ops;
  out.insns = trace.insns;
  for (ProgramOp& op : out.ops) {
    uint64_t va = op.vaddr();
    uint64_t moved = new_va.at(va >> kPieceShift) | (va & (kPageBytes - 1));
    op.base = moved - static_cast<uint64_t>(static_cast<int64_t>(op.offset));
  }
  std::printf("[kernel_%s] remapped %zu pieces of 1 KB, %zu touched by ops: %zu in a 1 GB page, %zu in a 2 MB "
              "page, %zu as 4 KB pages\n",
              trace.name.c_str(), pieces.size(), touched.size(), counts[0], counts[1], counts[2]);
  return "";
}

bool runTranslatedKernel(Bench& bench, const Trace& trace, const KernelMap& map, uint64_t mode) {
  static const char* const kModeNames[] = {"conservative", "basic", "aggressive"};
  const char* space = map.mode == SATP_SV39 ? "sv39" : "sv48";
  XlateEnv env(bench, 0x5eed + map.asid);
  env.space(map.asid, map.mode);
  for (const Mapping& mapping : map.mappings) {
    env.map(mapping);
  }
  env.attach();

  CoreConfig core = steadyCore();
  core.speculative_loads = mode != 0;
  bench.core().setConfig(core);
  L2Config l2;
  l2.grant_shared_prob = 0.0;
  bench.l2().setConfig(l2);
  bench.setWatchdog(20000);
  bench.reset(5);
  for (int i = 0; i < 200 && bench.firstReadyCycle() == 0; ++i) {
    bench.tick();
  }
  if (!env.writeCsr(0x7C0, mode) || !env.openPmp() ||
      !env.enter(map.priv, map.mode, map.asid, false, false)) {
    return false;
  }
  std::printf("[kernel_%s_%s] mode %s, %zu ops, %lu loads, %s\n", trace.name.c_str(), space, kModeNames[mode],
              trace.ops.size(), static_cast<unsigned long>(trace.loads),
              map.priv == PRIV_USER ? "user mode" : "supervisor mode");
  if (trace.insns.empty()) {
    bench.fail("the trace has no insn records for the four-wide core model");
    return false;
  }
  bench.core().clearStalls();
  uint64_t start = bench.now();
  bool ok = bench.runProgram(trace.ops, 5000000, &trace.insns) && checkKernelRetired(bench, trace);
  uint64_t cycles = bench.now() - start;
  const auto& stats = bench.core().stats();
  std::printf("[kernel_%s_%s] %lu cycles, %lu walks, %lu replays, %lu loads retired\n", trace.name.c_str(), space,
              static_cast<unsigned long>(cycles), static_cast<unsigned long>(env.walker().walks()),
              static_cast<unsigned long>(stats.replays), static_cast<unsigned long>(stats.loads_retired));
  if (!ok || !env.leave() || !bench.checkTails() || !bench.readBack(400000) || !bench.sweepAndCompare(400000)) {
    return false;
  }
  std::map<int, uint64_t> levels = env.walker().leafLevels();
  for (int level = 0; level < 3; ++level) {
    if (levels[level] == 0 && !bench.failed()) {
      bench.fail("no walk ended in a leaf of level " + std::to_string(level));
    }
  }
  return !bench.failed();
}

}  // namespace rdl
