// Op streams: random generator and kernel traces
#pragma once

#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "memory.h"
#include "ref_model.h"

namespace rdl {

struct GenConfig {
  std::vector<uint64_t> lines;  // line base addresses to draw from
  double store_prob = 0.4;
  double dep_prob = 0.2;
  double misaligned_prob = 0.0;
  double access_fault_prob = 0.0;
  int size_weights[4] = {1, 1, 2, 4};  // 1, 2, 4, 8 bytes
  int dw_per_line = 8;                 // doublewords used in each line
  double atomic_prob = 0.0;            // LR, SC or AMO
  double fence_prob = 0.0;             // FENCE, FENCE.TSO or SFENCE.VMA
  double sc_pair_prob = 0.7;           // an SC takes the address of the last LR
};

class Generator {
 public:
  Generator(const GenConfig& config, uint64_t seed) : config_(config), rng_(seed) {}

  ProgramOp next(int64_t seq);
  std::vector<ProgramOp> program(int count);

 private:
  uint64_t pick(uint64_t count) { return std::uniform_int_distribution<uint64_t>(0, count - 1)(rng_); }
  bool chance(double probability) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability; }

  GenConfig config_;
  std::mt19937_64 rng_;
  std::vector<int64_t> recent_loads_;
  bool lr_seen_ = false;
  uint64_t lr_va_ = 0;
  int lr_size_ = 8;
};

// Lines spread over a footprint, starting at base
std::vector<uint64_t> spreadLines(uint64_t base, int count, uint64_t stride);

// Instruction classes of the four-wide core model
enum InsnClass : uint8_t { kInsnAlu, kInsnBranch, kInsnMul, kInsnDiv, kInsnMem, kInsnSystem, kInsnClassCount };

const char* insnClassName(int cls);

// One committed instruction; x0 stands for no register
struct CoreInsn {
  uint64_t pc = 0;
  InsnClass cls = kInsnAlu;
  uint8_t rd = 0;
  uint8_t rs1 = 0;  // address base of a memory op
  uint8_t rs2 = 0;  // store data of a memory op
  int64_t op = -1;  // memory op of a kInsnMem instruction
};

struct Trace {
  std::string name;
  Memory memory{Memory::Fill::kZero};
  std::vector<ProgramOp> ops;
  std::vector<CoreInsn> insns;  // empty for a trace of memory ops only
  uint64_t loads = 0;
};

// Reads a kernel trace, returns an empty string or the reason it was refused
std::string readTrace(const std::string& path, Trace& trace);

}  // namespace rdl
