// Translated address spaces around one bench
#pragma once

#include <cstdint>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "bench.h"
#include "program.h"
#include "walker_model.h"
#include "xlate_model.h"

namespace rdl {

// Physical regions of the translation tests
constexpr uint64_t kTablePoolBase = 0x0001000000ull;
constexpr uint64_t kTablePoolEnd = 0x0002000000ull;

struct Mapping {
  uint64_t va = 0;
  uint64_t ppn = 0;
  int level = 0;
  uint64_t flags = 0;
  uint16_t asid = 0;
};

class XlateEnv {
 public:
  XlateEnv(Bench& bench, uint64_t seed);

  // Tables are built in the L2 memory before the reset, which copies them to the reference model
  PageTables& space(uint16_t asid, uint8_t mode);
  void map(const Mapping& mapping);
  void mapGlobal(Mapping mapping);
  // Raw PTE at a level of the path to va, which must exist down to that level
  void writePte(uint16_t asid, uint64_t va, int level, uint64_t pte);
  const std::vector<Mapping>& mappings() const { return mappings_; }

  WalkerModel& walker() { return *walker_; }
  XlateModel& model() { return *model_; }

  // Hook the walker, the PMP registers and the reference translation into the bench
  void attach();

  // CSR writes while no op is in flight, each waited for
  bool writeCsr(uint16_t addr, uint64_t value);
  // PMP entry 15 grants RWX everywhere, so S and U accesses pass unless a lower entry matches
  bool openPmp();

  // Change the translation context, between programs only
  bool enter(uint8_t priv, uint8_t mode, uint16_t asid, bool sum, bool mxr);
  bool leave();

  std::string describe(uint64_t va) const;

 private:
  bool settle();

  Bench& bench_;
  std::mt19937_64 rng_;
  std::map<uint16_t, std::unique_ptr<PageTables>> spaces_;
  std::vector<Mapping> mappings_;
  std::unique_ptr<WalkerModel> walker_;
  std::unique_ptr<XlateModel> model_;
};

struct KernelMap {
  uint8_t mode = SATP_SV39;
  uint16_t asid = 1;
  uint8_t priv = PRIV_SUPERVISOR;
  std::vector<Mapping> mappings;
};

// Spike runs the kernels bare. This moves every 1 KB piece of the trace to a new virtual and a new
// physical page, through 4 KB, 2 MB and 1 GB pages, and relocates the memory image to match.
std::string remapTrace(const Trace& trace, uint8_t mode, uint64_t seed, Trace& out, KernelMap& map);
bool runTranslatedKernel(Bench& bench, const Trace& trace, const KernelMap& map, uint64_t mode);

}  // namespace rdl
