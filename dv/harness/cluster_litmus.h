// Litmus shapes and their allowed outcomes under RVWMO
#pragma once

#include <cstdint>
#include <random>
#include <set>
#include <string>
#include <vector>

namespace rdl {

struct LitmusOp {
  enum Kind : uint8_t { kLoad, kStore, kFence };
  Kind kind = kLoad;
  int var = 0;
  uint8_t pred = 0;  // fence sets: bit 0 W, bit 1 R
  uint8_t succ = 0;
};

struct LitmusShape {
  std::string name;
  int vars = 1;
  std::vector<std::vector<LitmusOp>> threads;
};

// For each load in event order the store event it read (-1 for the initial value), then for each
// variable the last store in coherence order (-1 when it has none)
using LitmusOutcome = std::vector<int>;

// Enumerates every read-from and coherence choice and keeps the executions that satisfy the
// coherence and main model axioms of RVWMO (the atomicity axiom has no AMO to act on)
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
  const std::vector<Event>& events() const { return events_; }
  const std::vector<int>& loads() const { return loads_; }
  std::string format(const LitmusOutcome& outcome) const;

 private:
  bool consistent(const std::vector<int>& rf, const std::vector<int>& co_position) const;
  bool preserved(int a, int b, const std::vector<int>& rf) const;
  static bool acyclic(const std::vector<std::vector<bool>>& graph);

  LitmusShape shape_;
  std::vector<Event> events_;
  std::vector<int> loads_;
  std::vector<std::vector<int>> stores_;  // per variable
  std::set<LitmusOutcome> allowed_;
};

// The named shapes, without fences
std::vector<LitmusShape> litmusShapes();
// The same shapes with the fences that forbid their relaxed outcomes
std::vector<LitmusShape> litmusFenceShapes();
// A random shape of two to four threads over two variables
LitmusShape randomShape(std::mt19937_64& rng, int index);

}  // namespace rdl
