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

std::vector<LitmusShape> litmusAtomicShapes() {
  enum { x, y };
  auto atomic = [](LitmusOp::Kind kind, int var, bool aq, bool rl) {
    LitmusOp op{kind, var, 0, 0};
    op.aq = aq;
    op.rl = rl;
    return op;
  };
  return {
      {"MP+swap.rl+lr.aq", 2, {{st(x), atomic(LitmusOp::kAmo, y, false, true)}, {atomic(LitmusOp::kLr, y, true, false), ld(x)}}},
      {"MP+sc.rl+swap.aq",
       2,
       {{st(x), atomic(LitmusOp::kLr, y, false, false), atomic(LitmusOp::kSc, y, false, true)},
        {atomic(LitmusOp::kAmo, y, true, false), ld(x)}}},
      {"MP+sc.aqrl+lr.aq",
       2,
       {{st(x), atomic(LitmusOp::kLr, y, false, false), atomic(LitmusOp::kSc, y, true, true)},
        {atomic(LitmusOp::kLr, y, true, false), ld(x)}}},
      {"SB+sc.aqrl",
       2,
       {{atomic(LitmusOp::kLr, x, false, false), atomic(LitmusOp::kSc, x, true, true), ld(y)},
        {atomic(LitmusOp::kLr, y, false, false), atomic(LitmusOp::kSc, y, true, true), ld(x)}}},
      {"SB+swap.aqrl", 2, {{atomic(LitmusOp::kAmo, x, true, true), ld(y)}, {atomic(LitmusOp::kAmo, y, true, true), ld(x)}}},
  };
}

LitmusShape randomShape(std::mt19937_64& rng, int index, bool fences, bool atomics) {
  LitmusShape shape;
  shape.name = std::string(atomics ? "amix" : fences ? "fmix" : "mix") + std::to_string(index);
  shape.vars = 2;
  auto pick = [&rng](int count) { return static_cast<int>(rng() % static_cast<uint64_t>(count)); };

  // At most five reads and four writes, so that the enumeration stays small
  int threads = 2 + pick(3);
  int reads = 0;
  int writes = 0;
  for (int thread = 0; thread < threads; ++thread) {
    std::vector<LitmusOp> ops;
    int count = 1 + pick(threads == 4 ? 2 : 3);
    for (int i = 0; i < count && reads + writes < 8; ++i) {
      int var = pick(2);
      if (fences && !ops.empty() && pick(3) == 0) {
        uint8_t pred = static_cast<uint8_t>(1 + pick(3));
        uint8_t succ = static_cast<uint8_t>(1 + pick(3));
        ops.push_back(LitmusOp{LitmusOp::kFence, 0, pred, succ});
      }
      int kind = atomics ? pick(4) : pick(2);
      if (kind == 2 && reads < 5 && writes < 4) {
        LitmusOp amo{LitmusOp::kAmo, var, 0, 0};
        amo.aq = pick(2) == 0;
        amo.rl = pick(2) == 0;
        ops.push_back(amo);
        ++reads;
        ++writes;
        continue;
      }
      if (kind == 3 && reads < 5 && writes < 4) {
        LitmusOp lr{LitmusOp::kLr, var, 0, 0};
        LitmusOp sc{LitmusOp::kSc, var, 0, 0};
        lr.aq = pick(2) == 0;
        sc.rl = pick(2) == 0;
        sc.aq = sc.rl && pick(2) == 0;
        ops.push_back(lr);
        ops.push_back(sc);
        ++reads;
        ++writes;
        continue;
      }
      bool load = writes >= 4 || (reads < 5 && pick(2) == 0);
      (load ? reads : writes)++;
      ops.push_back(load ? ld(var) : st(var));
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
      if (event.op.reads()) {
        loads_.push_back(id);
      }
      if (event.op.writes()) {
        stores_[event.op.var].push_back(id);
      }
      if (event.op.kind == LitmusOp::kSc) {
        conditionals_.push_back(id);
      }
      events_.push_back(event);
    }
  }
  success_.assign(events_.size(), false);

  // Sequentially consistent outcomes, for the cover of each shape
  Run start;
  start.next.assign(shape.threads.size(), 0);
  start.memory.assign(static_cast<size_t>(shape.vars), -1);
  start.rf.assign(events_.size(), -1);
  start.success.assign(events_.size(), false);
  start.reserved.assign(shape.threads.size(), -1);
  interleave(start, true, serial_);
  interleave(start, false, interleaved_);

  // Every SC result; an SC without a paired LR can only fail
  for (uint32_t mask = 0; mask < (1u << conditionals_.size()); ++mask) {
    bool possible = true;
    for (size_t i = 0; i < conditionals_.size(); ++i) {
      success_[conditionals_[i]] = ((mask >> i) & 1) != 0;
      possible = possible && (!success_[conditionals_[i]] || pairedLr(conditionals_[i]) >= 0);
    }
    if (!possible) {
      continue;
    }
    std::vector<std::vector<int>> stores(shape.vars);
    for (int var = 0; var < shape.vars; ++var) {
      for (int store : stores_[var]) {
        if (live(store)) {
          stores[var].push_back(store);
        }
      }
    }

    // Every read-from choice; an AMO never reads itself
    std::vector<std::vector<int>> candidates(loads_.size());
    for (size_t i = 0; i < loads_.size(); ++i) {
      candidates[i].push_back(-1);
      for (int store : stores[events_[loads_[i]].op.var]) {
        if (store != loads_[i]) {
          candidates[i].push_back(store);
        }
      }
    }
    std::vector<int> rf(events_.size(), -1);
    std::vector<size_t> choice(loads_.size(), 0);
    while (true) {
      for (size_t i = 0; i < loads_.size(); ++i) {
        rf[loads_[i]] = candidates[i][choice[i]];
      }

      // Every coherence order, one permutation per variable
      std::vector<std::vector<int>> orders = stores;
      bool more_orders = true;
      while (more_orders) {
        std::vector<int> position(events_.size(), -1);
        for (const auto& order : orders) {
          for (size_t i = 0; i < order.size(); ++i) {
            position[order[i]] = static_cast<int>(i);
          }
        }
        if (consistent(rf, position, stores)) {
          LitmusOutcome outcome;
          for (int load : loads_) {
            outcome.push_back(rf[load]);
          }
          for (int sc : conditionals_) {
            outcome.push_back(success_[sc] ? 1 : 0);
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
        if (++choice[digit] < candidates[digit].size()) {
          break;
        }
        choice[digit++] = 0;
      }
      if (digit == loads_.size()) {
        break;
      }
    }
  }
}

// Event id of a thread's next operation
void LitmusModel::perform(Run& run, int thread, bool success) const {
  int event = 0;
  for (int t = 0; t < thread; ++t) {
    event += static_cast<int>(shape_.threads[t].size());
  }
  event += static_cast<int>(run.next[thread]++);
  const LitmusOp& op = events_[event].op;
  if (op.kind == LitmusOp::kFence) {
    return;
  }
  if (op.reads()) {
    run.rf[event] = run.memory[op.var];
  }
  if (op.kind == LitmusOp::kLr) {
    run.reserved[thread] = event;
  }
  if (op.kind == LitmusOp::kSc) {
    run.success[event] = success;
    run.reserved[thread] = -1;
    if (!success) {
      return;
    }
  }
  if (op.writes()) {
    run.memory[op.var] = event;

    // A write by another thread ends the reservations on its variable
    for (size_t t = 0; t < run.reserved.size(); ++t) {
      int lr = run.reserved[t];
      if (static_cast<int>(t) != thread && lr >= 0 && events_[lr].op.var == op.var) {
        run.reserved[t] = -1;
      }
    }
  }
}

// Depth-first over the thread choices; a serial run finishes the thread it has started
void LitmusModel::interleave(Run& run, bool serial, std::set<LitmusOutcome>& outcomes) const {
  int threads = static_cast<int>(shape_.threads.size());
  int started = -1;
  bool finished = true;
  for (int t = 0; t < threads; ++t) {
    size_t size = shape_.threads[t].size();
    finished = finished && run.next[t] == size;
    if (run.next[t] > 0 && run.next[t] < size) {
      started = t;
    }
  }
  if (finished) {
    LitmusOutcome outcome;
    for (int load : loads_) {
      outcome.push_back(run.rf[load]);
    }
    for (int sc : conditionals_) {
      outcome.push_back(run.success[sc] ? 1 : 0);
    }
    for (int value : run.memory) {
      outcome.push_back(value);
    }
    outcomes.insert(outcome);
    return;
  }
  for (int t = 0; t < threads; ++t) {
    if (run.next[t] == shape_.threads[t].size() || (serial && started >= 0 && t != started)) {
      continue;
    }

    // An SC can succeed when its paired LR still holds the reservation
    int event = 0;
    for (int u = 0; u < t; ++u) {
      event += static_cast<int>(shape_.threads[u].size());
    }
    event += static_cast<int>(run.next[t]);
    bool conditional = events_[event].op.kind == LitmusOp::kSc;
    int lr = conditional ? pairedLr(event) : -1;
    bool can_succeed = lr >= 0 && run.reserved[t] == lr;
    for (int attempt = 0; attempt < 2; ++attempt) {
      bool success = attempt == 0;
      if (conditional && success && !can_succeed) {
        continue;
      }
      if ((!conditional || (serial && can_succeed)) && !success) {
        continue;
      }
      Run branch = run;
      perform(branch, t, success);
      interleave(branch, serial, outcomes);
    }
  }
}

// A memory event of the execution: not a fence, and not an SC that failed
bool LitmusModel::live(int event) const {
  const LitmusOp& op = events_[event].op;
  return op.kind != LitmusOp::kFence && (op.kind != LitmusOp::kSc || success_[event]);
}

// The latest LR before an SC in its thread, to the same variable, with no SC between them
int LitmusModel::pairedLr(int sc) const {
  for (int i = sc - 1; i >= 0 && events_[i].thread == events_[sc].thread; --i) {
    if (events_[i].op.kind == LitmusOp::kSc) {
      return -1;
    }
    if (events_[i].op.kind == LitmusOp::kLr) {
      return events_[i].op.var == events_[sc].op.var ? i : -1;
    }
  }
  return -1;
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

// Preserved program order of RVWMO for a before b in one thread, both memory events
bool LitmusModel::preserved(int a, int b, const std::vector<int>& rf) const {
  const LitmusOp& first = events_[a].op;
  const LitmusOp& second = events_[b].op;
  bool same = first.var == second.var;

  // Rule 1: a write after any access to the same address
  if (same && second.writes()) {
    return true;
  }

  // Rule 2: two reads of one address, no write to it between them, reading different stores
  if (same && first.reads() && second.reads() && rf[a] != rf[b]) {
    bool store_between = false;
    for (int i = a + 1; i < b; ++i) {
      store_between = store_between || (live(i) && events_[i].op.writes() && events_[i].op.var == first.var);
    }
    if (!store_between) {
      return true;
    }
  }

  // Rule 3: an AMO or SC and a later read that returns its value
  if ((first.kind == LitmusOp::kAmo || first.kind == LitmusOp::kSc) && second.reads() && rf[b] == a) {
    return true;
  }

  // Rule 4: a FENCE between them whose sets name both
  auto in = [](uint8_t set, const LitmusOp& op) {
    return ((set & 1) != 0 && op.writes()) || ((set & 2) != 0 && op.reads());
  };
  for (int i = a + 1; i < b; ++i) {
    const LitmusOp& fence = events_[i].op;
    if (fence.kind == LitmusOp::kFence && in(fence.pred, first) && in(fence.succ, second)) {
      return true;
    }
  }

  // Rules 5 to 7: acquire, release, and release before acquire
  if (first.aq || second.rl || (first.rl && second.aq)) {
    return true;
  }

  // Rule 8: a paired LR and SC
  return second.kind == LitmusOp::kSc && pairedLr(b) == a;
}

bool LitmusModel::consistent(const std::vector<int>& rf, const std::vector<int>& co_position,
                             const std::vector<std::vector<int>>& stores) const {
  size_t n = events_.size();
  std::vector<std::vector<bool>> coherence(n, std::vector<bool>(n, false));
  std::vector<std::vector<bool>> model(n, std::vector<bool>(n, false));
  auto after = [&co_position](int store, int source) { return source < 0 || co_position[store] > co_position[source]; };

  // Coherence order and from-reads
  for (const auto& list : stores) {
    for (int a : list) {
      for (int b : list) {
        if (co_position[a] < co_position[b]) {
          coherence[a][b] = model[a][b] = true;
        }
      }
    }
  }
  for (int load : loads_) {
    int source = rf[load];
    for (int store : stores[events_[load].op.var]) {
      if (store != load && after(store, source)) {
        coherence[load][store] = model[load][store] = true;
      }
    }
    if (source >= 0) {
      coherence[source][load] = true;
      model[source][load] = events_[source].thread != events_[load].thread;
    }
  }

  // Atomicity: no store between the one an AMO read and the AMO, and no store of another thread
  // between the one an LR read and its paired SC
  for (int load : loads_) {
    const Event& event = events_[load];
    int writer = event.op.kind == LitmusOp::kAmo ? load : -1;
    if (event.op.kind == LitmusOp::kLr) {
      for (int sc : conditionals_) {
        if (success_[sc] && pairedLr(sc) == load) {
          writer = sc;
        }
      }
    }
    if (writer < 0) {
      continue;
    }
    for (int store : stores[event.op.var]) {
      bool other = event.op.kind == LitmusOp::kAmo || events_[store].thread != event.thread;
      if (store != writer && other && after(store, rf[load]) && co_position[store] < co_position[writer]) {
        return false;
      }
    }
  }

  // Program order on one address, and preserved program order
  for (size_t a = 0; a < n; ++a) {
    for (size_t b = a + 1; b < n; ++b) {
      if (events_[a].thread != events_[b].thread || !live(static_cast<int>(a)) || !live(static_cast<int>(b))) {
        continue;
      }
      if (events_[a].op.var == events_[b].op.var) {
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
  size_t at = loads_.size();
  for (size_t i = 0; i < conditionals_.size() && at + i < outcome.size(); ++i) {
    const Event& sc = events_[conditionals_[i]];
    out << " T" << sc.thread << "." << sc.index << (outcome[at + i] != 0 ? "=ok" : "=fail");
  }
  at += conditionals_.size();
  for (size_t var = 0; var < stores_.size() && at + var < outcome.size(); ++var) {
    out << " final" << var << "=" << name(outcome[at + var]);
  }
  return out.str();
}

}  // namespace rdl
