// Inclusive L2 directory model
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "memory.h"
#include "ports.h"

namespace rdl {

struct L2Config {
  double req_ready_prob = 1.0;
  double resp_stall_prob = 0.0;
  double sresp_ready_prob = 1.0;
  int min_delay = 2;
  int max_delay = 8;
  double grant_clean_prob = 0.5;
  double grant_shared_prob = 0.3;  // GrantS to a lone requester, so that upgrades occur
  double snoop_stall_prob = 0.0;
  // PutAcks held back from this range instead, so that grants overtake them
  bool grants_before_put_acks = false;
  int put_ack_min_delay = 40;
  int put_ack_max_delay = 200;
};

// Signals the L2 drives toward one core in a cycle
struct L2Drive {
  bool req_ready = false;
  bool resp_valid = false;
  ClusterResp resp;
  bool snoop_valid = false;
  ClusterSnoop snoop;
  bool sresp_ready = false;
};

// Signals one core drives toward the L2 in a cycle
struct L2Sample {
  bool req_valid = false;
  ClusterReq req;
  bool resp_ready = false;
  bool snoop_ready = false;
  bool sresp_valid = false;
  ClusterSresp sresp;
};

class L2Model {
 public:
  L2Model(int cores, Memory memory, uint64_t seed);

  void setConfig(const L2Config& config) {
    config_ = config;
    if (clean_upgrades_) {
      config_.grant_clean_prob = 1.0;
    }
  }
  // Triage aid: answer every upgrade from a listed sharer without data
  void forceCleanUpgrades() {
    clean_upgrades_ = true;
    config_.grant_clean_prob = 1.0;
  }
  Memory& memory() { return memory_; }

  // Decide this cycle's outputs, then account the transfers at the edge
  L2Drive drive(int core, uint64_t cycle);
  void edge(int core, const L2Sample& sample, uint64_t cycle);
  void endCycle(uint64_t cycle);
  // The testbench changed this cycle's outputs, only ever to stall a channel
  void overrideDrive(int core, const L2Drive& drive) { last_drive_[core] = drive; }

  // Drop everything a core had in flight and remove it from the directory, keeping memory
  void resetCore(int core, uint64_t cycle = 0);
  // Gets of one core whose grant has not been fully delivered (GetM only when asked), snoops to it
  // queued or not yet answered, and responses queued for it
  size_t openGets(int core, bool exclusive_only) const;
  size_t openSnoops(int core) const;
  size_t queuedResponses(int core) const { return core_state_[core].responses.size(); }
  // Lines the directory lists the core as owner of (E or M granted)
  bool owns(int core, uint64_t line) const;
  std::vector<uint64_t> ownedLines(int core) const;
  bool putPending(int core) const { return !core_state_[core].puts.empty() || core_state_[core].put_open; }
  uint64_t droppedSnoopCount() const { return dropped_snoop_count_; }

  bool idle() const;
  // Snoops queued or shown but not yet accepted, over every core
  size_t waitingSnoops() const;
  const std::vector<std::string>& errors() const { return errors_; }
  void clearErrors() { errors_.clear(); }
  uint64_t transfers() const { return transfers_; }
  uint64_t putCount() const { return put_count_; }
  uint64_t getCount() const { return get_count_; }
  uint64_t earlyReuseCount() const { return early_reuse_count_; }
  uint64_t upgradeCount() const { return upgrade_count_; }
  uint64_t cleanGrantCount() const { return clean_grant_count_; }
  uint64_t snoopCount() const { return snoop_count_; }
  uint64_t snoopDataCount() const { return snoop_data_count_; }
  uint64_t stalePutCount() const { return stale_put_count_; }

  // Called whenever memory takes a line from a PutM or a SnpAckData
  using WriteHook = std::function<void(int core, uint64_t line, bool from_snoop, uint64_t cycle)>;
  void setWriteHook(WriteHook hook) { write_hook_ = std::move(hook); }

  // A requester without a port, that stores a doubleword to memory once the line is its own
  int phantom() const { return cores_; }
  void phantomStore(uint64_t address, uint64_t value);
  // Extra response delay for one line, to hold a miss back on purpose
  void setLineDelay(uint64_t line, uint64_t cycles) { line_delay_[line] = cycles; }
  // The last response to a SNOOP_INV shown by the testbench, not by this model, left the port in the cycle
  void noteInvalidation(int core, uint64_t line, uint64_t cycle) { core_state_[core].invalidated[line] = cycle; }
  // GetMs first offered after a SNOOP_INV of their line was answered, and those of them with holds_shared set
  uint64_t getmAfterInvalidationCount() const { return getm_after_inv_count_; }
  uint64_t sharedAfterInvalidationCount() const { return shared_after_inv_count_; }

 private:
  enum class Kind { kGetS, kGetM, kPutM };

  struct Txn {
    int core = 0;
    Kind kind = Kind::kGetS;
    uint8_t txn_id = 0;
    uint64_t line = 0;
    bool holds_shared = false;
    std::array<uint8_t, kLineBytes> data{};
    int snoops_pending = 0;
    uint64_t store_address = 0;
    uint64_t store_value = 0;
    bool cancelled = false;  // requester reset while its snoops were out
  };

  struct Message {
    std::vector<ClusterResp> beats;
    uint64_t ready_cycle = 0;
    size_t sent = 0;
  };

  struct SnoopMessage {
    ClusterSnoop snoop;
    uint64_t ready_cycle = 0;
  };

  struct Grant {
    uint64_t line = 0;
    bool acked = false;
    bool fully_sent = false;
    bool exclusive = false;
  };

  struct LineState {
    uint32_t sharers = 0;
    int owner = -1;
    bool busy = false;
    std::deque<Txn> waiting;
    Txn active;
  };

  struct CoreState {
    bool put_open = false;
    Txn put;
    std::deque<Message> responses;
    int current = -1;
    std::deque<SnoopMessage> snoops;
    std::map<uint8_t, std::deque<Grant>> grants;
    std::map<uint8_t, uint64_t> puts;
    std::map<uint64_t, int> snoops_out;
    std::map<uint64_t, std::deque<uint8_t>> snoop_ops;  // ops of the snoops out, per line, in order
    std::map<uint64_t, uint64_t> invalidated;  // lines whose SNOOP_INV was answered since their last grant
    std::map<uint64_t, bool> snooped_owner;
    bool snoop_beat_open = false;
    Beat snoop_beat0{};
    bool req_hold = false;
    ClusterReq req_held;
    bool sresp_hold = false;
    ClusterSresp sresp_held;
  };

  void error(uint64_t cycle, const std::string& text);
  void accept(int core, const ClusterReq& req, uint64_t cycle);
  void acceptSresp(int core, const ClusterSresp& sresp, uint64_t cycle);
  void start(LineState& line_state, uint64_t cycle);
  void grant(LineState& line_state, uint64_t cycle);
  void snoopDone(LineState& line_state, uint64_t cycle);
  void queueResponse(int core, std::vector<ClusterResp> beats, uint64_t cycle, uint64_t line);
  uint64_t delay();
  bool chance(double probability);

  int cores_;
  Memory memory_;
  L2Config config_;
  bool clean_upgrades_ = false;
  bool phantom_used_ = false;
  std::mt19937_64 rng_;
  std::vector<CoreState> core_state_;
  std::map<uint64_t, LineState> lines_;
  std::vector<L2Drive> last_drive_;
  std::vector<std::string> errors_;
  uint64_t transfers_ = 0;
  uint64_t put_count_ = 0;
  uint64_t get_count_ = 0;
  uint64_t early_reuse_count_ = 0;
  uint64_t upgrade_count_ = 0;
  uint64_t clean_grant_count_ = 0;
  uint64_t snoop_count_ = 0;
  uint64_t snoop_data_count_ = 0;
  uint64_t stale_put_count_ = 0;
  uint64_t dropped_snoop_count_ = 0;
  uint64_t getm_after_inv_count_ = 0;
  uint64_t shared_after_inv_count_ = 0;
  WriteHook write_hook_;
  std::map<uint64_t, uint64_t> line_delay_;
};

}  // namespace rdl
