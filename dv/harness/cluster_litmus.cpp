// Litmus shapes and their allowed outcomes under RVWMO
#include "cluster_litmus.h"

#include <algorithm>
#include <sstream>

namespace rdl {

namespace {

LitmusOp ld(int var) { return LitmusOp{LitmusOp::kLoad, var, 0, 0}; }
LitmusOp st(int var) { return LitmusOp{LitmusOp::kStore, var, 0, 0}; }

}  // namespace

std::vector<LitmusShape> litmusShapes() {
  enum { x, y };
  return {
      {"MP", 2, {{st(x), st(y)}, {ld(y), ld(x)}}},
      {"SB", 2, {{st(x), ld(y)}, {st(y), ld(x)}}},
      {"LB", 2, {{ld(x), st(y)}, {ld(y), st(x)}}},
      {"IRIW", 2, {{st(x)}, {st(y)}, {ld(x), ld(y)}, {ld(y), ld(x)}}},
      {"WRC", 2, {{st(x)}, {ld(x), st(y)}, {ld(y), ld(x)}}},
      {"CoRR", 1, {{st(x)}, {ld(x), ld(x)}, {st(x)}, {ld(x), ld(x)}}},
      {"CoWR", 1, {{st(x), ld(x)}, {st(x), ld(x)}}},
      {"CoWW", 1, {{st(x), st(x)}, {ld(x), ld(x)}}},
      {"2+2W", 2, {{st(x), st(y)}, {st(y), st(x)}}},
  };
}

std::vector<LitmusShape> litmusFenceShapes() {
  enum { x, y };
  const uint8_t w = 1;
  const uint8_t r = 2;
  auto fence = [](uint8_t pred, uint8_t succ) { return LitmusOp{LitmusOp::kFence, 0, pred, succ}; };
  return {
      {"MP+fences", 2, {{st(x), fence(w, w), st(y)}, {ld(y), fence(r, r), ld(x)}}},
      {"SB+fences", 2, {{st(x), fence(r | w, r | w), ld(y)}, {st(y), fence(r | w, r | w), ld(x)}}},
      {"LB+fences", 2, {{ld(x), fence(r, w), st(y)}, {ld(y), fence(r, w), st(x)}}},
      {"IRIW+fences", 2, {{st(x)}, {st(y)}, {ld(x), fence(r, r), ld(y)}, {ld(y), fence(r, r), ld(x)}}},
      {"WRC+fences", 2, {{st(x)}, {ld(x), fence(r | w, r | w), st(y)}, {ld(y), fence(r, r), ld(x)}}},
      {"2+2W+fences", 2, {{st(x), fence(w, w), st(y)}, {st(y), fence(w, w), st(x)}}},
  };
}

LitmusShape randomShape(std::mt19937_64& rng, int index) {
  LitmusShape shape;
  shape.name = "mix" + std::to_string(index);
  shape.vars = 2;
  // At most five loads and four stores, so that the enumeration stays small
  int threads = 2 + static_cast<int>(rng() % 3);
  int loads = 0;
  int stores = 0;
  for (int thread = 0; thread < threads; ++thread) {
    std::vector<LitmusOp> ops;
    int count = 1 + static_cast<int>(rng() % (threads == 4 ? 2 : 3));
    for (int i = 0; i < count && loads + stores < 8; ++i) {
      bool load = stores >= 4 || (loads < 5 && (rng() % 2) == 0);
      (load ? loads : stores)++;
      ops.push_back(load ? ld(static_cast<int>(rng() % 2)) : st(static_cast<int>(rng() % 2)));
    }
    if (ops.empty()) {
      break;
    }
    shape.threads.push_back(ops);
  }
  return shape;
}

LitmusModel::LitmusModel(const LitmusShape& shape) : shape_(shape), stores_(shape.vars) {
  for (size_t thread = 0; thread < shape.threads.size(); ++thread) {
    for (size_t index = 0; index < shape.threads[thread].size(); ++index) {
      Event event{static_cast<int>(thread), static_cast<int>(index), shape.threads[thread][index]};
      int id = static_cast<int>(events_.size());
      if (event.op.kind == LitmusOp::kLoad) {
        loads_.push_back(id);
      } else if (event.op.kind == LitmusOp::kStore) {
        stores_[event.op.var].push_back(id);
      }
      events_.push_back(event);
    }
  }

  // Every read-from choice
  std::vector<int> rf(events_.size(), -1);
  std::vector<size_t> choice(loads_.size(), 0);
  while (true) {
    for (size_t i = 0; i < loads_.size(); ++i) {
      const auto& candidates = stores_[events_[loads_[i]].op.var];
      rf[loads_[i]] = choice[i] == 0 ? -1 : candidates[choice[i] - 1];
    }

    // Every coherence order, one permutation per variable
    std::vector<std::vector<int>> orders = stores_;
    for (auto& order : orders) {
      std::sort(order.begin(), order.end());
    }
    bool more_orders = true;
    while (more_orders) {
      std::vector<int> position(events_.size(), -1);
      for (const auto& order : orders) {
        for (size_t i = 0; i < order.size(); ++i) {
          position[order[i]] = static_cast<int>(i);
        }
      }
      if (consistent(rf, position)) {
        LitmusOutcome outcome;
        for (int load : loads_) {
          outcome.push_back(rf[load]);
        }
        for (const auto& order : orders) {
          outcome.push_back(order.empty() ? -1 : order.back());
        }
        allowed_.insert(outcome);
      }
      more_orders = false;
      for (auto& order : orders) {
        if (std::next_permutation(order.begin(), order.end())) {
          more_orders = true;
          break;
        }
      }
    }

    size_t digit = 0;
    while (digit < loads_.size()) {
      size_t limit = stores_[events_[loads_[digit]].op.var].size() + 1;
      if (++choice[digit] < limit) {
        break;
      }
      choice[digit++] = 0;
    }
    if (digit == loads_.size()) {
      break;
    }
  }
}

bool LitmusModel::acyclic(const std::vector<std::vector<bool>>& graph) {
  size_t n = graph.size();
  std::vector<int> indegree(n, 0);
  for (size_t a = 0; a < n; ++a) {
    for (size_t b = 0; b < n; ++b) {
      indegree[b] += graph[a][b] ? 1 : 0;
    }
  }
  std::vector<size_t> ready;
  for (size_t a = 0; a < n; ++a) {
    if (indegree[a] == 0) {
      ready.push_back(a);
    }
  }
  size_t removed = 0;
  while (!ready.empty()) {
    size_t a = ready.back();
    ready.pop_back();
    ++removed;
    for (size_t b = 0; b < n; ++b) {
      if (graph[a][b] && --indegree[b] == 0) {
        ready.push_back(b);
      }
    }
  }
  return removed == n;
}

// Preserved program order of RVWMO for a before b in one thread
bool LitmusModel::preserved(int a, int b, const std::vector<int>& rf) const {
  const Event& first = events_[a];
  const Event& second = events_[b];
  if (first.op.kind == LitmusOp::kFence || second.op.kind == LitmusOp::kFence) {
    return false;
  }
  bool same = first.op.var == second.op.var;

  // Rule 1: a store after any access to the same address
  if (same && second.op.kind == LitmusOp::kStore) {
    return true;
  }

  // Rule 2: two loads of one address, no store to it between them, reading different stores
  if (same && first.op.kind == LitmusOp::kLoad && second.op.kind == LitmusOp::kLoad && rf[a] != rf[b]) {
    bool store_between = false;
    for (int i = a + 1; i < b; ++i) {
      store_between = store_between || (events_[i].op.kind == LitmusOp::kStore && events_[i].op.var == first.op.var);
    }
    if (!store_between) {
      return true;
    }
  }

  // Rule 4: a FENCE between them whose sets name both
  auto in = [](uint8_t set, const LitmusOp& op) { return (set & (op.kind == LitmusOp::kStore ? 1 : 2)) != 0; };
  for (int i = a + 1; i < b; ++i) {
    const LitmusOp& fence = events_[i].op;
    if (fence.kind == LitmusOp::kFence && in(fence.pred, first.op) && in(fence.succ, second.op)) {
      return true;
    }
  }
  return false;
}

bool LitmusModel::consistent(const std::vector<int>& rf, const std::vector<int>& co_position) const {
  size_t n = events_.size();
  std::vector<std::vector<bool>> coherence(n, std::vector<bool>(n, false));
  std::vector<std::vector<bool>> model(n, std::vector<bool>(n, false));

  // Coherence order and from-reads
  for (const auto& stores : stores_) {
    for (int a : stores) {
      for (int b : stores) {
        if (co_position[a] < co_position[b]) {
          coherence[a][b] = model[a][b] = true;
        }
      }
    }
  }
  for (int load : loads_) {
    int source = rf[load];
    for (int store : stores_[events_[load].op.var]) {
      if (source < 0 || co_position[store] > co_position[source]) {
        coherence[load][store] = model[load][store] = true;
      }
    }
    if (source >= 0) {
      coherence[source][load] = true;
      model[source][load] = events_[source].thread != events_[load].thread;
    }
  }

  // Program order on one address, and preserved program order
  for (size_t a = 0; a < n; ++a) {
    for (size_t b = a + 1; b < n; ++b) {
      if (events_[a].thread != events_[b].thread) {
        continue;
      }
      bool memory = events_[a].op.kind != LitmusOp::kFence && events_[b].op.kind != LitmusOp::kFence;
      if (memory && events_[a].op.var == events_[b].op.var) {
        coherence[a][b] = true;
      }
      if (preserved(static_cast<int>(a), static_cast<int>(b), rf)) {
        model[a][b] = true;
      }
    }
  }
  return acyclic(coherence) && acyclic(model);
}

std::string LitmusModel::format(const LitmusOutcome& outcome) const {
  auto name = [this](int event) {
    if (event < 0) {
      return std::string("init");
    }
    return "T" + std::to_string(events_[event].thread) + "." + std::to_string(events_[event].index);
  };
  std::ostringstream out;
  for (size_t i = 0; i < loads_.size() && i < outcome.size(); ++i) {
    const Event& load = events_[loads_[i]];
    out << (i > 0 ? " " : "") << "T" << load.thread << "." << load.index << "=" << name(outcome[i]);
  }
  for (size_t var = 0; var < stores_.size() && loads_.size() + var < outcome.size(); ++var) {
    out << " final" << var << "=" << name(outcome[loads_.size() + var]);
  }
  return out.str();
}

}  // namespace rdl
