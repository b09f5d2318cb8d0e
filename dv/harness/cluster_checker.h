// Cluster coherence checker
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "l2_model.h"
#include "memory.h"
#include "ref_model.h"

namespace rdl {

// Every halfword a cluster store writes holds the store's 16-bit id, and memory starts at zero, so the
// value of each halfword names the store that wrote it.
class ClusterChecker {
 public:
  explicit ClusterChecker(int cores);

  uint16_t newStoreId();
  static uint64_t storeValue(uint16_t id) { return 0x0001000100010001ull * id; }

  // Core ports, in program order at retire; an atomic is seen at its commit and again as it leaves
  void retired(int core, const ProgramOp& op, uint64_t value, uint64_t wb_cycle, uint64_t now);
  void committed(int core, const ProgramOp& op, uint64_t now);
  // Lines whose values are counts or flags rather than store ids; their SCs are still checked
  void exclude(uint64_t line) { excluded_.insert(line); }
  // A write to memory by the L2's phantom requester, which counts as a core of its own
  void phantomStore(uint64_t address, uint64_t value, uint64_t now);

  // Memory side
  void memoryWrite(int core, uint64_t line, bool from_snoop, const Memory& memory, uint64_t now);
  void finalImage(const Memory& memory);

  // Cluster ports of one core, after the handshakes of the cycle are known
  void clusterCycle(int core, const L2Drive& drive, const L2Sample& sample, uint64_t now);
  // A reset of one core ends every port transaction and the reservation; its program order goes on
  void resetCore(int core);

  // Every coherence order is acyclic; returns false with errors on a cycle
  bool checkOrder();

  bool ok() const { return errors_.empty(); }
  const std::vector<std::string>& errors() const { return errors_; }

  struct Stats {
    uint64_t loads = 0;
    uint64_t stores = 0;
    uint64_t remote_reads = 0;  // loads that read another core's store
    uint64_t unchecked_loads = 0;
    uint64_t memory_writes = 0;
    uint64_t snoops = 0;
    uint64_t snoop_data = 0;
    uint64_t latency_min = ~0ull;
    uint64_t latency_max = 0;
    uint64_t latency_sum = 0;
    uint64_t latency_count = 0;
    // Answered more than the unheld latency plus 2 after becoming the oldest, with the response
    // channel idle until then, so held by a drain, a fill pin or an LR
    uint64_t held_snoops = 0;
    uint64_t max_writers_seen = 0;
    uint64_t atomics = 0;
    uint64_t sc_success = 0;
    uint64_t sc_fail = 0;
    uint64_t sc_open = 0;  // SCs whose outcome the ports left open
  };
  const Stats& stats() const { return stats_; }

  // Fails a snoop not answered this many cycles after it became the oldest; only valid while the
  // snoop response channel is always ready
  void setHoldLimit(uint64_t cycles) { hold_limit_ = cycles; }

  // Store ids seen by the loads of one core since the last call, for litmus outcomes
  uint16_t lastSeen(int core, uint64_t address) const;

 private:
  enum class Why : uint8_t { kProgram, kMemory, kFinal, kAtomic };

  struct Edge {
    uint16_t to = 0;
    Why why = Why::kProgram;
    int core = 0;
    uint64_t cycle = 0;
  };

  struct Location {
    std::map<uint16_t, std::vector<Edge>> edges;
    std::set<uint16_t> stores;
    uint16_t memory_value = 0;
    std::map<int, uint16_t> bound;
    // Each atomic write joins the store its read took, with the own stores between them
    std::map<uint16_t, uint16_t> joined;
    std::map<uint16_t, uint16_t> atomic_after;
  };

  struct StoreRecord {
    int core = 0;
    uint64_t retire_cycle = 0;  // the commit cycle for an SC or AMO
    uint64_t address = 0;
    int size = 0;
    bool failed = false;
  };

  // Port events that can clear or endanger a reservation
  enum class Event : uint8_t { kSnoopInv, kPutM, kGet };
  struct PortEvent {
    Event kind = Event::kGet;
    uint64_t line = 0;
    uint64_t cycle = 0;
    bool holds_shared = false;
  };

  struct Reservation {
    bool open = false;  // an LR has committed and not yet left
    bool valid = false;
    uint64_t line = 0;
    uint64_t commit_cycle = 0;
    uint64_t wb_cycle = 0;
    std::map<uint64_t, std::vector<uint16_t>> chains;  // halfword, the store the LR read and own stores since
  };

  struct CoreLines {
    std::set<uint64_t> writable;
    std::set<uint64_t> gave_data;  // SnpAckData sent since the last writable grant
    std::map<uint8_t, uint64_t> get_lines;
    std::map<uint64_t, uint64_t> gets;  // line, cycle of the Get, until its grant
    std::map<uint64_t, int> acks;  // line, grants whose GrantAck the L2 has not taken
    std::map<uint8_t, uint64_t> puts;
    std::deque<std::pair<uint64_t, uint64_t>> snoops;  // line, handshake cycle
    std::deque<uint8_t> snoop_ops;
    bool snoop_shown = false;
    uint64_t head_since = 0;  // cycle the oldest waiting snoop became the oldest
    bool channel_used = false;  // a GrantAck or stall on the response channel since then
  };

  void error(uint64_t now, const std::string& text);
  void order(uint64_t address, uint16_t from, uint16_t to, Why why, int core, uint64_t cycle);
  bool covers(uint16_t id, uint64_t address) const;
  std::string describe(uint16_t id) const;
  bool findCycle(uint64_t address, Location& location);
  uint16_t representative(Location& location, uint16_t id);
  void join(uint64_t address, const std::vector<uint16_t>& chain, int core, uint64_t now);
  std::vector<uint16_t> readIds(int core, const ProgramOp& op, uint64_t value, uint64_t wb_cycle, uint64_t now);
  void writeIds(int core, const ProgramOp& op, uint64_t now);
  bool excluded(const ProgramOp& op) const { return excluded_.count(op.vaddr() / kLineBytes) != 0; }
  void scOutcome(int core, const ProgramOp& op, bool success, uint64_t wb_cycle, uint64_t now);

  int cores_;
  uint32_t next_id_ = 1;
  std::map<uint64_t, Location> locations_;
  std::set<uint64_t> dirty_;
  std::map<uint16_t, StoreRecord> stores_;
  std::vector<CoreLines> lines_;
  std::map<std::pair<int, uint64_t>, uint16_t> seen_;
  std::set<uint64_t> excluded_;
  std::vector<Reservation> reservations_;
  std::vector<std::vector<PortEvent>> events_;
  std::vector<uint64_t> commit_cycles_;
  uint64_t hold_limit_ = 0;
  std::vector<std::string> errors_;
  Stats stats_;
};

}  // namespace rdl
