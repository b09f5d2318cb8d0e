// Page tables and walker model
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "memory.h"
#include "ports.h"

namespace rdl {

// PTE flag bits
constexpr uint64_t kPteV = 1ull << 0;
constexpr uint64_t kPteR = 1ull << 1;
constexpr uint64_t kPteW = 1ull << 2;
constexpr uint64_t kPteX = 1ull << 3;
constexpr uint64_t kPteU = 1ull << 4;
constexpr uint64_t kPteG = 1ull << 5;
constexpr uint64_t kPteA = 1ull << 6;
constexpr uint64_t kPteD = 1ull << 7;

constexpr int kPageShift = 12;
constexpr uint64_t kPageBytes = 1ull << kPageShift;
constexpr int kPaddrWidth = 40;
constexpr int kPpnWidth = 44;

inline int modeLevels(uint8_t mode) { return mode == SATP_SV48 ? 4 : 3; }
inline int levelShift(int level) { return kPageShift + 9 * level; }
inline uint64_t levelBytes(int level) { return 1ull << levelShift(level); }
inline uint64_t ptePpn(uint64_t pte) { return (pte >> 10) & ((1ull << kPpnWidth) - 1); }
inline uint64_t makePte(uint64_t ppn, uint64_t flags) { return (ppn << 10) | flags; }

struct WalkResult {
  bool page_fault = false;
  bool access_fault = false;
  uint64_t pte = 0;
  int level = 0;
  uint64_t pte_addr = 0;
};

class PmpModel;

// Walk of the tables in memory. Every PTE read is checked as a supervisor load against the PMP entries
// when they are given. The leaf is returned unchecked: permissions, A and D, and the width of its PPN
// are the LSU's to check.
WalkResult walkTables(const Memory& memory, uint64_t root_ppn, int levels, uint64_t vpn,
                      const PmpModel* pmp = nullptr);

// Builder of one address space in a memory
class PageTables {
 public:
  PageTables(Memory& memory, uint8_t mode);

  uint64_t rootPpn() const { return root_pa_ >> kPageShift; }
  uint8_t mode() const { return mode_; }

  // Map a leaf of 4 KB (level 0), 2 MB (1), 1 GB (2) or 512 GB (3, Sv48 only); ppn is written as given
  void mapLeaf(uint64_t va, uint64_t ppn, int level, uint64_t flags);

  // Address of the PTE that maps va at the given level, or 0 when the path does not exist
  uint64_t pteAddress(uint64_t va, int level) const;

  // Table pages, the root included, come from one pool of physical pages
  static void setPool(uint64_t next_pa, uint64_t end_pa);

 private:
  uint64_t newTable();

  Memory& memory_;
  uint64_t root_pa_;
  uint8_t mode_;
  static uint64_t pool_next_;
  static uint64_t pool_end_;
};

struct WalkerConfig {
  double req_ready_prob = 0.6;
  int min_latency = 2;
  int max_latency = 24;
  // Read the tables when the request is taken rather than when the response is sent
  bool walk_at_request = false;
};

struct WalkerDrive {
  bool req_ready = true;
  bool resp_valid = false;
  WalkResp resp;
};

// Walker on the LSU's walker port: one table root at a time, random latency and backpressure
class WalkerModel {
 public:
  WalkerModel(const Memory& memory, uint64_t seed);

  void setConfig(const WalkerConfig& config) { config_ = config; }
  void setPmp(const PmpModel* pmp) { pmp_ = pmp; }
  void setRoot(uint64_t root_ppn, uint8_t mode);
  void reset();

  // Before the clock edge: inputs for this cycle
  WalkerDrive drive(uint64_t now);
  // At the clock edge: the request outputs seen in this cycle
  void edge(bool req_valid, const WalkReq& req, const WalkerDrive& given, uint64_t now);

  const std::vector<std::string>& errors() const { return errors_; }
  void clearErrors() { errors_.clear(); }

  uint64_t walks() const { return walks_; }
  uint64_t faults() const { return faults_; }
  uint64_t heldCycles() const { return held_cycles_; }
  uint64_t maxOutstanding() const { return max_outstanding_; }
  const std::map<int, uint64_t>& leafLevels() const { return leaf_levels_; }
  uint64_t walksOf(uint64_t vpn) const {
    auto it = vpn_walks_.find(vpn);
    return it == vpn_walks_.end() ? 0 : it->second;
  }
  uint64_t lastRequestCycle() const { return last_request_cycle_; }
  uint64_t lastResponseCycle() const { return last_response_cycle_; }
  bool busy() const { return !pending_.empty(); }

 private:
  struct Pending {
    WalkReq req;
    uint64_t due = 0;
    bool walked = false;
    WalkResult result;
  };

  const Memory& memory_;
  const PmpModel* pmp_ = nullptr;
  WalkerConfig config_;
  std::mt19937_64 rng_;
  uint64_t root_ppn_ = 0;
  uint8_t mode_ = SATP_BARE;
  std::deque<Pending> pending_;
  bool held_ = false;
  WalkReq held_req_;
  bool ready_now_ = true;
  uint64_t walks_ = 0;
  uint64_t faults_ = 0;
  uint64_t held_cycles_ = 0;
  uint64_t max_outstanding_ = 0;
  uint64_t last_request_cycle_ = 0;
  uint64_t last_response_cycle_ = 0;
  std::map<int, uint64_t> leaf_levels_;
  std::map<uint64_t, uint64_t> vpn_walks_;
  std::vector<std::string> errors_;
};

}  // namespace rdl
