// Page tables and walker model
#include "walker_model.h"

#include "xlate_model.h"

#include <algorithm>
#include <sstream>
#include <stdexcept>

namespace rdl {

namespace {

constexpr uint64_t kPteReserved = 0x3ffull << 54;

std::string hex(uint64_t value) {
  std::ostringstream out;
  out << "0x" << std::hex << value;
  return out.str();
}

}  // namespace

WalkResult walkTables(const Memory& memory, uint64_t root_ppn, int levels, uint64_t vpn, const PmpModel* pmp) {
  WalkResult result;
  uint64_t table = root_ppn << kPageShift;
  for (int level = levels - 1; level >= 0; --level) {
    uint64_t index = (vpn >> (9 * level)) & 0x1ff;
    uint64_t address = table + index * 8;
    result.pte_addr = address;
    result.level = level;
    if ((address >> kPaddrWidth) != 0 || (pmp != nullptr && !pmp->allows(address, 8, PRIV_SUPERVISOR, Access::kLoad))) {
      result.access_fault = true;
      return result;
    }
    uint64_t pte = memory.readDouble(address);
    result.pte = pte;

    // Invalid, reserved encodings and reserved bits
    if ((pte & kPteV) == 0 || ((pte & kPteR) == 0 && (pte & kPteW) != 0) || (pte & kPteReserved) != 0) {
      result.page_fault = true;
      return result;
    }

    // Leaf: a superpage must be aligned
    if ((pte & (kPteR | kPteX)) != 0) {
      uint64_t low = ptePpn(pte) & ((1ull << (9 * level)) - 1);
      if (low != 0) {
        result.page_fault = true;
      }
      return result;
    }
    table = ptePpn(pte) << kPageShift;
  }
  result.page_fault = true;
  return result;
}

uint64_t PageTables::pool_next_ = 0;
uint64_t PageTables::pool_end_ = 0;

void PageTables::setPool(uint64_t next_pa, uint64_t end_pa) {
  pool_next_ = next_pa;
  pool_end_ = end_pa;
}

PageTables::PageTables(Memory& memory, uint8_t mode) : memory_(memory), root_pa_(0), mode_(mode) {
  root_pa_ = newTable();
}

uint64_t PageTables::newTable() {
  if (pool_next_ + kPageBytes > pool_end_) {
    throw std::runtime_error("page table pool exhausted");
  }
  uint64_t pa = pool_next_;
  pool_next_ += kPageBytes;
  for (uint64_t offset = 0; offset < kPageBytes; offset += 8) {
    memory_.writeDouble(pa + offset, 0);
  }
  return pa;
}

void PageTables::mapLeaf(uint64_t va, uint64_t ppn, int level, uint64_t flags) {
  int levels = modeLevels(mode_);
  uint64_t vpn = (va >> kPageShift) & ((1ull << 36) - 1);
  uint64_t table = root_pa_;
  for (int at = levels - 1; at > level; --at) {
    uint64_t address = table + ((vpn >> (9 * at)) & 0x1ff) * 8;
    uint64_t pte = memory_.readDouble(address);
    if ((pte & kPteV) == 0) {
      uint64_t next = newTable();
      memory_.writeDouble(address, makePte(next >> kPageShift, kPteV));
      table = next;
    } else if ((pte & (kPteR | kPteX)) != 0) {
      throw std::runtime_error("mapping " + hex(va) + " under an existing leaf");
    } else {
      table = ptePpn(pte) << kPageShift;
    }
  }
  uint64_t address = table + ((vpn >> (9 * level)) & 0x1ff) * 8;
  uint64_t old = memory_.readDouble(address);
  if ((old & kPteV) != 0 && (old & (kPteR | kPteX)) == 0) {
    throw std::runtime_error("leaf at " + hex(va) + " would replace a table pointer");
  }
  memory_.writeDouble(address, makePte(ppn, flags | kPteV));
}

uint64_t PageTables::pteAddress(uint64_t va, int level) const {
  int levels = modeLevels(mode_);
  uint64_t vpn = (va >> kPageShift) & ((1ull << 36) - 1);
  uint64_t table = root_pa_;
  for (int at = levels - 1; at > level; --at) {
    uint64_t pte = memory_.readDouble(table + ((vpn >> (9 * at)) & 0x1ff) * 8);
    if ((pte & kPteV) == 0 || (pte & (kPteR | kPteX)) != 0) {
      return 0;
    }
    table = ptePpn(pte) << kPageShift;
  }
  return table + ((vpn >> (9 * level)) & 0x1ff) * 8;
}

WalkerModel::WalkerModel(const Memory& memory, uint64_t seed) : memory_(memory), rng_(seed) {}

void WalkerModel::setRoot(uint64_t root_ppn, uint8_t mode) {
  root_ppn_ = root_ppn;
  mode_ = mode;
}

void WalkerModel::reset() {
  pending_.clear();
  held_ = false;
}

WalkerDrive WalkerModel::drive(uint64_t now) {
  WalkerDrive out;
  out.req_ready = std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < config_.req_ready_prob;
  ready_now_ = out.req_ready;

  // Answer the oldest walk once its latency has passed
  if (!pending_.empty() && pending_.front().due <= now) {
    const Pending& front = pending_.front();
    WalkResult walk =
        front.walked ? front.result : walkTables(memory_, root_ppn_, modeLevels(mode_), front.req.vpn, pmp_);
    out.resp_valid = true;
    out.resp.level = static_cast<uint8_t>(walk.level);
    out.resp.pte = walk.pte;
    out.resp.page_fault = walk.page_fault;
    out.resp.access_fault = walk.access_fault;
    if (out.resp.page_fault || out.resp.access_fault) {
      ++faults_;
    } else {
      ++leaf_levels_[walk.level];
    }
    pending_.pop_front();
    last_response_cycle_ = now;
  }
  return out;
}

void WalkerModel::edge(bool req_valid, const WalkReq& req, const WalkerDrive& given, uint64_t now) {
  // A request must stay unchanged until it is taken
  if (held_ && (!req_valid || req.vpn != held_req_.vpn || req.is_store != held_req_.is_store)) {
    errors_.push_back("cycle " + std::to_string(now) + ": walker request for vpn " + hex(held_req_.vpn) +
                      " withdrawn or changed before it was taken");
  }
  held_ = false;
  if (!req_valid) {
    return;
  }
  if (!pending_.empty() || (walks_ > 0 && last_response_cycle_ == now)) {
    errors_.push_back("cycle " + std::to_string(now) + ": walker request for vpn " + hex(req.vpn) +
                      " before the response to the previous walk");
  }
  if (!given.req_ready) {
    held_ = true;
    held_req_ = req;
    ++held_cycles_;
    return;
  }
  if (mode_ == SATP_BARE) {
    errors_.push_back("cycle " + std::to_string(now) + ": walker request for vpn " + hex(req.vpn) +
                      " without translation");
  }

  Pending walk;
  walk.req = req;
  int latency = std::uniform_int_distribution<int>(config_.min_latency, config_.max_latency)(rng_);
  walk.due = now + static_cast<uint64_t>(latency);
  if (config_.walk_at_request) {
    walk.walked = true;
    walk.result = walkTables(memory_, root_ppn_, modeLevels(mode_), req.vpn, pmp_);
  }
  pending_.push_back(walk);
  ++vpn_walks_[req.vpn];
  max_outstanding_ = std::max<uint64_t>(max_outstanding_, pending_.size());
  ++walks_;
  last_request_cycle_ = now;
}

}  // namespace rdl
