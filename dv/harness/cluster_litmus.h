// Litmus shapes and their allowed outcomes under RVWMO
#pragma once

#include <cstdint>
#include <random>
#include <set>
#include <string>
#include <vector>

namespace rdl {

// An AMO is a swap, so that it reads one store and writes a store of its own. An SC pairs with the
// latest LR of its thread and may succeed or fail.
struct LitmusOp {
  enum Kind : uint8_t { kLoad, kStore, kFence, kAmo, kLr, kSc };
  Kind kind = kLoad;
  int var = 0;
  uint8_t pred = 0;  // fence sets: bit 0 W, bit 1 R
  uint8_t succ = 0;
  bool aq = false;
  bool rl = false;

  bool reads() const { return kind == kLoad || kind == kAmo || kind == kLr; }
  bool writes() const { return kind == kStore || kind == kAmo || kind == kSc; }
};

struct LitmusShape {
  std::string name;
  int vars = 1;
  std::vector<std::vector<LitmusOp>> threads;
};

// For each load, LR and AMO in event order the store event it read (-1 for the initial value), then
// for each SC 1 on success and 0 on failure, then for each variable the last store in coherence order
// (-1 when it has none)
using LitmusOutcome = std::vector<int>;

// Enumerates every SC result, read-from and coherence choice and keeps the executions that satisfy
// the coherence, atomicity and main model axioms of RVWMO
class LitmusModel {
 public:
  struct Event {
    int thread = 0;
    int index = 0;
    LitmusOp op;
  };

  explicit LitmusModel(const LitmusShape& shape);

  bool allowed(const LitmusOutcome& outcome) const { return allowed_.count(outcome) != 0; }
  const std::set<LitmusOutcome>& outcomes() const { return allowed_; }
  // Outcomes of the threads run one after another in every order, with every SC that has its LR
  // succeeding, and of every interleaving of their operations with either SC result
  const std::set<LitmusOutcome>& serialOutcomes() const { return serial_; }
  const std::set<LitmusOutcome>& interleavedOutcomes() const { return interleaved_; }
  const std::vector<Event>& events() const { return events_; }
  const std::vector<int>& loads() const { return loads_; }
  const std::vector<int>& conditionals() const { return conditionals_; }
  std::string format(const LitmusOutcome& outcome) const;

 private:
  bool consistent(const std::vector<int>& rf, const std::vector<int>& co_position,
                  const std::vector<std::vector<int>>& stores) const;
  bool preserved(int a, int b, const std::vector<int>& rf) const;
  bool live(int event) const;
  int pairedLr(int sc) const;
  static bool acyclic(const std::vector<std::vector<bool>>& graph);

  // One sequentially consistent execution in progress
  struct Run {
    std::vector<size_t> next;    // per thread, its next operation
    std::vector<int> memory;     // per variable, the last write event
    std::vector<int> rf;         // per event, the write it read
    std::vector<bool> success;   // per event, the SC result
    std::vector<int> reserved;   // per thread, the LR event holding a reservation, or -1
  };
  void interleave(Run& run, bool serial, std::set<LitmusOutcome>& outcomes) const;
  void perform(Run& run, int thread, bool success) const;

  LitmusShape shape_;
  std::vector<Event> events_;
  std::vector<int> loads_;
  std::vector<int> conditionals_;
  std::vector<bool> success_;  // per event, for the SC choice being enumerated
  std::vector<std::vector<int>> stores_;  // per variable, every SC included
  std::set<LitmusOutcome> allowed_;
  std::set<LitmusOutcome> serial_;
  std::set<LitmusOutcome> interleaved_;
};

// The named shapes, without fences
std::vector<LitmusShape> litmusShapes();
// The same shapes with the fences that forbid their relaxed outcomes
std::vector<LitmusShape> litmusFenceShapes();
// Message passing and store buffering with release and acquire atomics
std::vector<LitmusShape> litmusAtomicShapes();
// A random shape of two to four threads over two variables, with fences and atomics when asked
LitmusShape randomShape(std::mt19937_64& rng, int index, bool fences = false, bool atomics = false);

}  // namespace rdl
