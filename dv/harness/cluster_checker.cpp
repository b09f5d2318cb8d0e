// Cluster coherence checker
#include "cluster_checker.h"

#include <algorithm>
#include <sstream>

namespace rdl {

namespace {

std::string hex(uint64_t value) {
  std::ostringstream out;
  out << "0x" << std::hex << value;
  return out.str();
}

// Unheld snoop answer of the interface, plus the 2 cycles a fill, eviction or upgrade on the line port adds
constexpr uint64_t kHeldAfter = 6 + 2;

bool isGrant(uint8_t op) { return op <= RESP_GRANT_M_CLEAN; }

bool grantDone(const ClusterResp& resp) {
  return resp.op == RESP_GRANT_M_CLEAN || (resp.op <= RESP_GRANT_M && resp.beat == 1);
}

}  // namespace

ClusterChecker::ClusterChecker(int cores)
    : cores_(cores), lines_(cores + 1), reservations_(cores + 1), events_(cores + 1), commit_cycles_(cores + 1, 0) {}

void ClusterChecker::error(uint64_t now, const std::string& text) {
  if (errors_.size() < 20) {
    errors_.push_back("cycle " + std::to_string(now) + ": cluster: " + text);
  }
}

uint16_t ClusterChecker::newStoreId() {
  if (next_id_ > 0xffff) {
    error(0, "store ids used up, the test is too long");
    return 0xffff;
  }
  return static_cast<uint16_t>(next_id_++);
}

std::string ClusterChecker::describe(uint16_t id) const {
  if (id == 0) {
    return "the initial value";
  }
  auto it = stores_.find(id);
  if (it == stores_.end()) {
    return "store " + std::to_string(id) + " (never retired)";
  }
  const StoreRecord& store = it->second;
  return "store " + std::to_string(id) + " (core " + std::to_string(store.core) + ", retired at " +
         std::to_string(store.retire_cycle) + ")";
}

bool ClusterChecker::covers(uint16_t id, uint64_t address) const {
  if (id == 0) {
    return true;
  }
  auto it = stores_.find(id);
  return it != stores_.end() && address >= it->second.address &&
         address < it->second.address + static_cast<uint64_t>(it->second.size);
}

// Record that store `from` comes before store `to` in the coherence order of one halfword
void ClusterChecker::order(uint64_t address, uint16_t from, uint16_t to, Why why, int core, uint64_t cycle) {
  if (from == to) {
    return;
  }
  if (to == 0) {
    error(cycle, "halfword " + hex(address) + " went back to the initial value after " + describe(from) +
                     (why == Why::kMemory ? " in memory" : " at core " + std::to_string(core)));
    return;
  }
  Location& location = locations_[address];
  location.edges[from].push_back(Edge{to, why, core, cycle});
  dirty_.insert(address);
}

void ClusterChecker::committed(int core, const ProgramOp& op, uint64_t now) {
  commit_cycles_[core] = now;
  if (op.atomic == kLr) {
    Reservation& reservation = reservations_[core];
    reservation = Reservation();
    reservation.open = true;
    reservation.line = op.vaddr() / kLineBytes;
    reservation.commit_cycle = now;
    events_[core].clear();
  }

  // Register an atomic write now, because its line can leave the core before its writeback
  bool writes = op.atomic == kSc || (op.atomic == kAmo && op.amo == AMO_SWAP);
  if (!writes || excluded(op)) {
    return;
  }
  auto id = static_cast<uint16_t>(op.value & 0xffff);
  if (id == 0 || stores_.count(id) != 0) {
    error(now, "atomic store id " + std::to_string(id) + " used twice, fix the test");
    return;
  }
  stores_[id] = StoreRecord{core, now, op.vaddr(), op.size, false};
}

std::vector<uint16_t> ClusterChecker::readIds(int core, const ProgramOp& op, uint64_t value, uint64_t wb_cycle,
                                              uint64_t now) {
  uint64_t address = op.vaddr();
  int halves = op.size / 2;
  ++stats_.loads;
  std::vector<uint16_t> ids(halves);
  bool remote = false;
  for (int k = 0; k < halves; ++k) {
    uint64_t half = address + 2 * k;
    uint16_t id = static_cast<uint16_t>(value >> (16 * k));
    ids[k] = id;
    if (id != 0) {
      auto it = stores_.find(id);
      if (it == stores_.end()) {
        error(now, "core " + std::to_string(core) + " load at " + hex(address) + " retired " + hex(value) +
                       ": halfword " + hex(half) + " holds " + std::to_string(id) +
                       ", which no retired store wrote");
        continue;
      }
      if (it->second.failed) {
        error(now, "core " + std::to_string(core) + " load at " + hex(address) + " read " + describe(id) +
                       ", an SC that failed");
        continue;
      }
      if (!covers(id, half)) {
        error(now, "core " + std::to_string(core) + " load at " + hex(address) + " read " + describe(id) +
                       " at " + hex(half) + ", which that store does not write");
        continue;
      }
      if (it->second.core != core) {
        remote = true;
        if (it->second.retire_cycle >= wb_cycle) {
          error(now, "core " + std::to_string(core) + " load at " + hex(address) + " wrote back at cycle " +
                         std::to_string(wb_cycle) + " with " + describe(id) + ", before that store retired");
        }
      }
    }
    Location& location = locations_[half];
    uint16_t& bound = location.bound[core];
    order(half, bound, id, Why::kProgram, core, now);
    bound = id;
  }
  stats_.remote_reads += remote ? 1 : 0;

  // One load is one access: two halfwords may not come from two stores that both wrote both
  for (int p = 0; p < halves; ++p) {
    for (int q = p + 1; q < halves; ++q) {
      if (ids[p] != ids[q] && covers(ids[p], address + 2 * q) && covers(ids[q], address + 2 * p)) {
        error(now, "core " + std::to_string(core) + " load at " + hex(address) + " is torn: " + describe(ids[p]) +
                       " and " + describe(ids[q]));
      }
    }
  }
  seen_[{core, address}] = ids[0];
  return ids;
}

// Plain stores, SCs that succeeded and AMOs, in program order
void ClusterChecker::writeIds(int core, const ProgramOp& op, uint64_t now) {
  uint64_t address = op.vaddr();
  int halves = op.size / 2;
  auto id = static_cast<uint16_t>(op.value & 0xffff);
  for (int k = 1; k < halves; ++k) {
    if (static_cast<uint16_t>(op.value >> (16 * k)) != id) {
      error(now, "store at " + hex(address) + " carries no store id, fix the test");
      return;
    }
  }
  if (op.atomic == kPlain) {
    if (id == 0 || stores_.count(id) != 0) {
      error(now, "store id " + std::to_string(id) + " used twice, fix the test");
      return;
    }
    stores_[id] = StoreRecord{core, now, address, op.size, false};
  } else if (stores_.count(id) == 0) {
    error(now, "atomic store id " + std::to_string(id) + " was not seen at its commit");
    return;
  }
  ++stats_.stores;
  Reservation& reservation = reservations_[core];
  for (int k = 0; k < halves; ++k) {
    uint64_t half = address + 2 * k;
    Location& location = locations_[half];
    location.stores.insert(id);
    uint16_t& bound = location.bound[core];
    order(half, bound, id, Why::kProgram, core, now);
    bound = id;
    auto chain = reservation.chains.find(half);
    if (reservation.valid && chain != reservation.chains.end()) {
      chain->second.push_back(id);
    }
  }
}

void ClusterChecker::retired(int core, const ProgramOp& op, uint64_t value, uint64_t wb_cycle, uint64_t now) {
  uint64_t address = op.vaddr();
  if (op.atomic == kFence || op.atomic == kSfence) {
    return;
  }
  // A plain store needs only halfword alignment, because each halfword carries its id. Other
  // misaligned accesses are left out.
  uint64_t alignment = op.atomic == kPlain && op.is_store ? 2 : static_cast<uint64_t>(op.size);
  if (op.size < 2 || (address % alignment) != 0) {
    ++stats_.unchecked_loads;
    return;
  }
  if (op.atomic == kSc) {
    ++stats_.atomics;
    scOutcome(core, op, value == 0, wb_cycle, now);
    return;
  }
  if (op.atomic == kLr) {
    ++stats_.atomics;
    Reservation& reservation = reservations_[core];
    reservation.open = false;
    reservation.valid = true;
    reservation.wb_cycle = wb_cycle;
    if (!excluded(op)) {
      std::vector<uint16_t> ids = readIds(core, op, value, wb_cycle, now);
      for (size_t k = 0; k < ids.size(); ++k) {
        reservation.chains[address + 2 * k] = {ids[k]};
      }
    }
    return;
  }
  if (excluded(op)) {
    ++stats_.unchecked_loads;
    return;
  }
  if (op.atomic == kAmo) {
    ++stats_.atomics;
    if (op.amo != AMO_SWAP) {
      error(now, "AMO other than swap at " + hex(address) + " on a line checked by store ids, fix the test");
      return;
    }
    std::vector<uint16_t> ids = readIds(core, op, value, wb_cycle, now);
    writeIds(core, op, now);
    for (size_t k = 0; k < ids.size(); ++k) {
      join(address + 2 * k, {ids[k], static_cast<uint16_t>(op.value & 0xffff)}, core, now);
    }
    return;
  }
  if (op.is_store) {
    writeIds(core, op, now);
    return;
  }
  readIds(core, op, value, wb_cycle, now);
}

// The SC outcome that the reservation rules allow, from what the cluster ports of the core showed
void ClusterChecker::scOutcome(int core, const ProgramOp& op, bool success, uint64_t wb_cycle, uint64_t now) {
  Reservation& reservation = reservations_[core];
  uint64_t commit = commit_cycles_[core];
  uint64_t line = op.vaddr() / kLineBytes;
  bool must_fail = !reservation.valid || reservation.line != line;
  std::string why = !reservation.valid ? "no LR since the last SC" : "the reservation is for line " + hex(reservation.line);
  bool may_fail = must_fail;
  std::string risk;
  for (const PortEvent& event : events_[core]) {
    bool reserved = reservation.valid && event.line == reservation.line;
    bool lost = reserved && event.kind != Event::kGet;
    const char* name = event.kind == Event::kSnoopInv ? "SnpInv" : event.kind == Event::kPutM ? "PutM" : "Get";

    // Lost after the LR wrote back and before the SC was committed
    if (lost && event.cycle > reservation.wb_cycle && event.cycle < commit && !must_fail) {
      must_fail = true;
      why = std::string(name) + " of the reserved line at cycle " + std::to_string(event.cycle);
    }
    if (event.cycle < reservation.commit_cycle || event.cycle > wb_cycle) {
      continue;
    }
    bool refetch = reserved && event.kind == Event::kGet && !event.holds_shared && event.cycle > reservation.wb_cycle;
    bool evicts = reservation.valid && !reserved && event.kind == Event::kGet &&
                  (event.line % 64) == (reservation.line % 64);
    if ((lost || refetch || evicts) && !may_fail) {
      may_fail = true;
      risk = std::string(name) + " of line " + hex(event.line) + " at cycle " + std::to_string(event.cycle);
    }
  }

  std::string text = "core " + std::to_string(core) + " SC at " + hex(op.vaddr()) + " committed at " +
                     std::to_string(commit) + " ";
  if (success && must_fail) {
    error(now, text + "succeeded, but " + why);
  } else if (!success && !may_fail) {
    error(now, text + "failed, but the LR of cycle " + std::to_string(reservation.commit_cycle) +
                   " holds the line and no snoop, PutM or Get in its set was seen");
  }
  stats_.sc_open += may_fail && !must_fail ? 1 : 0;
  ++(success ? stats_.sc_success : stats_.sc_fail);

  std::map<uint64_t, std::vector<uint16_t>> chains = std::move(reservation.chains);
  reservation = Reservation();
  if (excluded(op)) {
    return;
  }
  auto id = static_cast<uint16_t>(op.value & 0xffff);
  if (!success) {
    auto it = stores_.find(id);
    if (it != stores_.end()) {
      it->second.failed = true;
    }
    for (int k = 0; k < op.size / 2; ++k) {
      Location& location = locations_[op.vaddr() + 2 * k];
      bool seen = location.memory_value == id;
      for (const auto& entry : location.edges) {
        for (const Edge& edge : entry.second) {
          seen = seen || edge.to == id;
        }
      }
      if (seen) {
        error(now, text + "failed, but its value " + std::to_string(id) + " was seen at " +
                       hex(op.vaddr() + 2 * k));
      }
    }
    return;
  }
  writeIds(core, op, now);
  for (int k = 0; k < op.size / 2; ++k) {
    auto chain = chains.find(op.vaddr() + 2 * k);
    if (chain != chains.end()) {
      chain->second.push_back(id);
      join(chain->first, chain->second, core, now);
    }
  }
}

uint16_t ClusterChecker::representative(Location& location, uint16_t id) {
  auto it = location.joined.find(id);
  while (it != location.joined.end()) {
    id = it->second;
    it = location.joined.find(id);
  }
  return id;
}

// An atomic's write follows the store its read took, with nothing of another core between them, so
// the chain is one node of the coherence order
void ClusterChecker::join(uint64_t address, const std::vector<uint16_t>& chain, int core, uint64_t now) {
  Location& location = locations_[address];
  uint16_t first = chain.front();
  auto taken = location.atomic_after.find(first);
  if (taken != location.atomic_after.end() && taken->second != chain[1]) {
    error(now, "core " + std::to_string(core) + ": two atomics at halfword " + hex(address) + " both read " +
                   describe(first) + ": " + describe(taken->second) + " and " + describe(chain[1]));
    return;
  }
  location.atomic_after[first] = chain[1];
  uint16_t root = representative(location, first);
  for (size_t i = 1; i < chain.size(); ++i) {
    uint16_t other = representative(location, chain[i]);
    if (other != root) {
      location.joined[other] = root;
    }
  }
  dirty_.insert(address);
}

void ClusterChecker::phantomStore(uint64_t address, uint64_t value, uint64_t now) {
  ProgramOp op;
  op.is_store = true;
  op.size = 8;
  op.base = address;
  op.value = value;
  retired(cores_, op, value, now, now);
}

uint16_t ClusterChecker::lastSeen(int core, uint64_t address) const {
  auto it = seen_.find({core, address});
  return it == seen_.end() ? 0 : it->second;
}

void ClusterChecker::memoryWrite(int core, uint64_t line, bool from_snoop, const Memory& memory, uint64_t now) {
  ++stats_.memory_writes;
  if (excluded_.count(line) != 0) {
    return;
  }
  for (int k = 0; k < kLineBytes / 2; ++k) {
    uint64_t half = line * kLineBytes + 2 * k;
    uint16_t id = static_cast<uint16_t>(memory.read(half) | (memory.read(half + 1) << 8));
    auto found = locations_.find(half);
    uint16_t before = found == locations_.end() ? 0 : found->second.memory_value;
    if (id == before) {
      continue;
    }
    const char* source = from_snoop ? "SnpAckData" : "PutM";
    auto it = stores_.find(id);
    if (id != 0 && it == stores_.end()) {
      error(now, std::string(source) + " from core " + std::to_string(core) + " put " + std::to_string(id) +
                     " into memory at " + hex(half) + ", which no retired store wrote");
      continue;
    }
    if (id != 0 && it->second.failed) {
      error(now, std::string(source) + " from core " + std::to_string(core) + " put " + describe(id) + " at " +
                     hex(half) + ", an SC that failed");
      continue;
    }
    if (id != 0 && !covers(id, half)) {
      error(now, std::string(source) + " from core " + std::to_string(core) + " put " + describe(id) + " at " +
                     hex(half) + ", which that store does not write");
      continue;
    }
    order(half, before, id, Why::kMemory, core, now);
    locations_[half].memory_value = id;
  }
}

void ClusterChecker::finalImage(const Memory& memory) {
  for (auto& entry : locations_) {
    uint64_t half = entry.first;
    uint16_t last = static_cast<uint16_t>(memory.read(half) | (memory.read(half + 1) << 8));
    std::vector<uint16_t> stores(entry.second.stores.begin(), entry.second.stores.end());
    for (uint16_t id : stores) {
      order(half, id, last, Why::kFinal, -1, 0);
    }
  }
}

bool ClusterChecker::findCycle(uint64_t address, Location& location) {
  // Merge each atomic chain into one node
  std::map<uint16_t, std::vector<Edge>> graph;
  for (const auto& entry : location.edges) {
    uint16_t from = representative(location, entry.first);
    for (const Edge& edge : entry.second) {
      Edge joined = edge;
      joined.to = representative(location, edge.to);
      if (joined.to != from) {
        graph[from].push_back(joined);
      }
    }
  }

  // Iterative depth-first search, white 0, grey 1, black 2
  std::map<uint16_t, int> color;
  std::map<uint16_t, std::pair<uint16_t, const Edge*>> parent;
  for (const auto& start : graph) {
    if (color[start.first] != 0) {
      continue;
    }
    std::vector<std::pair<uint16_t, size_t>> stack{{start.first, 0}};
    color[start.first] = 1;
    while (!stack.empty()) {
      uint16_t node = stack.back().first;
      size_t& next = stack.back().second;
      auto edges = graph.find(node);
      if (edges == graph.end() || next >= edges->second.size()) {
        color[node] = 2;
        stack.pop_back();
        continue;
      }
      const Edge& edge = edges->second[next++];
      int& target = color[edge.to];
      if (target == 1) {
        // Walk back from node to edge.to
        std::vector<const Edge*> path{&edge};
        std::vector<uint16_t> nodes{node};
        for (uint16_t at = node; at != edge.to;) {
          auto back = parent[at];
          path.push_back(back.second);
          nodes.push_back(back.first);
          at = back.first;
        }
        std::ostringstream out;
        out << "no single order of the stores to halfword " << hex(address) << ":";
        for (size_t i = path.size(); i-- > 0;) {
          const Edge* step = path[i];
          out << " " << describe(nodes[i]) << " before " << describe(step->to);
          if (step->why == Why::kProgram) {
            out << " (core " << step->core << " at " << step->cycle << ")";
          } else if (step->why == Why::kAtomic) {
            out << " (atomic, core " << step->core << " at " << step->cycle << ")";
          } else if (step->why == Why::kMemory) {
            out << " (memory, from core " << step->core << " at " << step->cycle << ")";
          } else {
            out << " (final memory)";
          }
          out << (i > 0 ? ";" : "");
        }
        error(path.front()->cycle, out.str());
        return false;
      }
      if (target == 0) {
        target = 1;
        parent[edge.to] = {node, &edge};
        stack.push_back({edge.to, 0});
      }
    }
  }
  return true;
}

bool ClusterChecker::checkOrder() {
  for (uint64_t address : dirty_) {
    findCycle(address, locations_[address]);
  }
  dirty_.clear();
  return ok();
}

void ClusterChecker::resetCore(int core) {
  lines_[core] = CoreLines();
  reservations_[core] = Reservation();
  events_[core].clear();
}

void ClusterChecker::clusterCycle(int core, const L2Drive& drive, const L2Sample& sample, uint64_t now) {
  CoreLines& mine = lines_[core];

  // Requests
  if (sample.req_valid && drive.req_ready) {
    const ClusterReq& req = sample.req;
    if (req.op == REQ_GET_S || req.op == REQ_GET_M) {
      auto open = mine.gets.find(req.line_addr);
      if (open != mine.gets.end()) {
        error(now, "core " + std::to_string(core) + " sent a second Get for line " + hex(req.line_addr) + " (" +
                       (req.op == REQ_GET_S ? "GetS" : req.holds_shared ? "GetM from S" : "GetM") +
                       ") while the one of cycle " + std::to_string(open->second) + " has no grant");
      }
      // A Get shows that the core holds no writable copy, E lines being dropped silently
      mine.gets[req.line_addr] = now;
      mine.get_lines[req.txn_id] = req.line_addr;
      if (reservations_[core].open || reservations_[core].valid) {
        events_[core].push_back(PortEvent{Event::kGet, req.line_addr, now, req.holds_shared});
      }
      mine.writable.erase(req.line_addr);
    } else if (req.op == REQ_PUT_M && req.beat == 0) {
      if (mine.writable.count(req.line_addr) == 0 && mine.gave_data.count(req.line_addr) == 0) {
        error(now, "core " + std::to_string(core) + " sent PutM for line " + hex(req.line_addr) +
                       ", which it was never granted writable");
      }
      mine.writable.erase(req.line_addr);
      mine.gave_data.erase(req.line_addr);
      mine.puts[req.txn_id] = req.line_addr;
      if (reservations_[core].open || reservations_[core].valid) {
        events_[core].push_back(PortEvent{Event::kPutM, req.line_addr, now, false});
      }
    }
  }

  // Responses
  if (drive.resp_valid && sample.resp_ready) {
    const ClusterResp& resp = drive.resp;
    if (resp.op == RESP_PUT_ACK) {
      mine.puts.erase(resp.txn_id);
    } else if (isGrant(resp.op) && grantDone(resp)) {
      uint64_t line = mine.get_lines[resp.txn_id];
      uint64_t writers = 0;

      // Count the grant as answered, so a new Get may leave before its GrantAck is taken
      mine.gets.erase(line);
      ++mine.acks[line];
      for (int other = 0; other < cores_; ++other) {
        if (other != core && lines_[other].writable.count(line) != 0) {
          error(now, "core " + std::to_string(core) + " was granted line " + hex(line) +
                         " while core " + std::to_string(other) + " may still write it");
          ++writers;
        }
      }
      if (resp.op != RESP_GRANT_S) {
        mine.writable.insert(line);
        mine.gave_data.erase(line);
        ++writers;
      }
      stats_.max_writers_seen = std::max(stats_.max_writers_seen, writers);
    }
  }

  // Snoops
  if (drive.snoop_valid && sample.snoop_ready) {
    mine.snoops.push_back({drive.snoop.line_addr, now});
    mine.snoop_ops.push_back(drive.snoop.op);
    ++stats_.snoops;
  }
  if (hold_limit_ > 0 && !mine.snoops.empty() && !mine.snoop_shown) {
    uint64_t head = std::max(mine.snoops.front().second, mine.head_since);
    if (now > head + hold_limit_) {
      error(now, "core " + std::to_string(core) + " has not answered the snoop to line " +
                     hex(mine.snoops.front().first) + " for " + std::to_string(hold_limit_) +
                     " cycles since it became the oldest");
      mine.head_since = now;
    }
  }

  // Snoop responses and GrantAcks
  bool snoop_resp = sample.sresp_valid && sample.sresp.op != SRESP_GRANT_ACK;
  if (sample.sresp_valid && !snoop_resp && !mine.snoops.empty() && !mine.snoop_shown) {
    mine.channel_used = true;
  }
  if (snoop_resp && !mine.snoop_shown) {
    mine.snoop_shown = true;
    if (mine.snoops.empty() || mine.snoops.front().first != sample.sresp.line_addr) {
      error(now, "core " + std::to_string(core) + " answers a snoop to line " + hex(sample.sresp.line_addr) +
                     (mine.snoops.empty() ? ", which it never accepted" : " ahead of an older snoop to line " +
                                                                           hex(mine.snoops.front().first)));
    } else if (sample.sresp.txn_id != 0 || sample.sresp.beat != 0) {
      error(now, "core " + std::to_string(core) + " starts a snoop response with txn_id " +
                     std::to_string(sample.sresp.txn_id) + " and beat " + std::to_string(sample.sresp.beat));
    } else {
      bool reserving = reservations_[core].open || reservations_[core].valid;
      if (reserving && mine.snoop_ops.front() == SNOOP_INV) {
        events_[core].push_back(PortEvent{Event::kSnoopInv, sample.sresp.line_addr, now, false});
      }
      uint64_t latency = now - std::max(mine.snoops.front().second, mine.head_since);
      if (latency > kHeldAfter && !mine.channel_used) {
        ++stats_.held_snoops;
      }
      stats_.latency_min = std::min(stats_.latency_min, latency);
      stats_.latency_max = std::max(stats_.latency_max, latency);
      stats_.latency_sum += latency;
      ++stats_.latency_count;
    }
  }
  if (sample.sresp_valid && drive.sresp_ready) {
    const ClusterSresp& sresp = sample.sresp;
    if (sresp.op == SRESP_GRANT_ACK) {
      auto pending = mine.acks.find(sresp.line_addr);
      if (pending == mine.acks.end()) {
        error(now, "core " + std::to_string(core) + " sent a GrantAck for line " + hex(sresp.line_addr) +
                       ", which has no grant waiting for one");
      } else if (--pending->second == 0) {
        mine.acks.erase(pending);
      }
    } else if (sresp.op == SRESP_SNOOP_ACK || sresp.beat == 1) {
      mine.snoop_shown = false;
      if (!mine.snoops.empty() && mine.snoops.front().first == sresp.line_addr) {
        mine.snoops.pop_front();
        mine.snoop_ops.pop_front();
      }
      mine.head_since = now + 1;
      mine.channel_used = false;
      mine.writable.erase(sresp.line_addr);
      if (sresp.op == SRESP_SNOOP_ACK_DATA) {
        mine.gave_data.insert(sresp.line_addr);
        ++stats_.snoop_data;
      }
    }
  }
}

}  // namespace rdl
