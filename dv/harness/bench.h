// Testbench around one rdl_top instance
#pragma once

#include <cstdint>
#include <deque>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "Vrdl_top.h"
#include "core_model.h"
#include "l2_model.h"
#include "ref_model.h"
#include "walker_model.h"
#include "xlate_model.h"

namespace rdl {

// Raw copy of every output port of one instance
std::vector<uint32_t> outputWords(Vrdl_top& top);
// Random values on every input of one instance, for the cycles it is in reset
void randomInputs(Vrdl_top& top, std::mt19937_64& rng);

// Register model from the interface description
struct CsrModel {
  // The predictor clear sweep takes 64 cycles. It runs from the first cycle after reset, and
  // from the third cycle after a request that writes rdl_mdpctl bit 8. A read reports the
  // sweep one cycle after its request, so bit 8 reads 1 for requests in [start - 1, start + 62].
  static constexpr uint64_t kSweepCycles = 64;
  static constexpr uint64_t kClearStartDelay = 3;

  // rdl_lsuctl takes effect for loads entering the pipes from the second cycle after the write
  static constexpr uint64_t kLsuctlDelay = 2;

  uint64_t mdpctl = 0;
  uint64_t mdpmon = 0x00100040ull;
  uint64_t lsuctl = 1;
  std::vector<std::pair<uint64_t, bool>> load_pipe_changes;  // first cycle of each new setting
  PmpModel* pmp = nullptr;  // PMP registers are modelled only when a test attaches a model
  std::vector<uint64_t> sweep_starts;  // a restart extends the running sweep, so busy is the union

  // Cycle numbers are those of the requests; the first cycle after reset is given here
  void resetAt(uint64_t first_cycle) { sweep_starts.assign(1, first_cycle); }

  // Whether loads entering the pipes in the cycle may use pipe 2
  bool loadPipeOn(uint64_t cycle) const {
    bool on = true;
    for (const auto& change : load_pipe_changes) {
      if (change.first <= cycle) {
        on = change.second;
      }
    }
    return on;
  }

  bool sweepSeen(uint64_t cycle) const {
    for (uint64_t start : sweep_starts) {
      if (cycle + 1 >= start && cycle + 1 < start + kSweepCycles) {
        return true;
      }
    }
    return false;
  }

  CsrResp access(const CsrReq& req, uint64_t cycle) {
    CsrResp resp;
    bool pmp_address = req.addr == 0x3A0 || req.addr == 0x3A2 || (req.addr >= 0x3B0 && req.addr <= 0x3BF);
    if (req.addr == 0x7C0) {
      resp.rdata = mdpctl | (sweepSeen(cycle) ? 0x100ull : 0);
      if (req.write && (req.wdata & 3) != 3) {
        mdpctl = req.wdata & 3;
      }
      if (req.write && (req.wdata & 0x100) != 0) {
        sweep_starts.push_back(cycle + kClearStartDelay);
      }
    } else if (req.addr == 0x7C1) {
      resp.rdata = mdpmon;
      if (req.write) {
        mdpmon = req.wdata & 0xffffffffull;
      }
    } else if (req.addr == 0x7C2) {
      resp.rdata = lsuctl;
      if (req.write) {
        lsuctl = req.wdata & 1;
        load_pipe_changes.emplace_back(cycle + kLsuctlDelay, lsuctl != 0);
      }
    } else if (pmp_address && pmp != nullptr) {
      resp.rdata = pmp->access(req);
    } else if (!pmp_address) {
      resp.error = true;
    }
    return resp;
  }
};

// A snoop shown beside the L2 model, and the answer taken from the port
struct InjectedSnoop {
  ClusterSnoop snoop;
  uint64_t accepted_cycle = 0;
  bool accepted = false;
  bool answered = false;
  uint64_t answer_cycle = 0;  // first beat
  ClusterSresp answer;
  int beats = 0;
};

struct CsrRecord {
  CsrReq req;
  CsrResp expected;
  uint64_t cycle = 0;
  bool answered = false;
  CsrResp resp;
  uint64_t resp_cycle = 0;
};

class Bench {
 public:
  Bench(const std::string& name, uint64_t seed, Memory memory, VerilatedContext* context);
  ~Bench();

  // Cycle control
  void reset(int cycles);
  void tick();
  // With instructions, the core model is the four-wide core
  bool runProgram(const std::vector<ProgramOp>& program, uint64_t max_cycles,
                  const std::vector<CoreInsn>* insns = nullptr);
  bool idleFor(uint64_t cycles);
  bool failed() const { return !failure_.empty(); }
  const std::string& failure() const { return failure_; }
  void fail(const std::string& reason);
  bool collectErrors();

  // End-of-test checks
  bool readBack(uint64_t max_cycles);
  bool sweepAndCompare(uint64_t max_cycles);
  bool compareMemory();
  void clearFailure();
  bool checkTails();

  void noteTouched(const std::vector<ProgramOp>& program);

  uint64_t now() const { return cycle_; }
  CoreModel& core() { return *core_; }
  L2Model& l2() { return *l2_; }
  RefModel& ref() { return *ref_; }
  Vrdl_top& top() { return *top_; }
  VerilatedContext& context() { return *context_; }
  std::mt19937_64& rng() { return rng_; }
  const CoreSample& lastSample() const { return sample_; }

  void setWatchdog(uint64_t cycles) { watchdog_ = cycles; }
  void queueCsr(const CsrReq& req) { csr_queue_.push_back(req); }
  void setCsrTraffic(double probability) { csr_traffic_ = probability; }
  void setStatusGrace(uint64_t cycles) { status_grace_ = cycles; }
  void setResetNoise(bool noise) { reset_noise_ = noise; }
  const std::vector<CsrRecord>& csrLog() const { return csr_log_; }
  bool loadPipeOn(uint64_t cycle) const { return csr_model_.loadPipeOn(cycle); }
  const IssueRules& issueRules() const { return issue_rules_; }
  // Random writes of rdl_lsuctl, each flipping the load pipe enable
  void setLsuctlToggle(double probability) { lsuctl_toggle_ = probability; }
  uint64_t lsuctlToggles() const { return lsuctl_toggles_; }
  // Slot 2 address issues while the load pipe setting in force was off, and on
  uint64_t slotTwoWhileOff() const { return slot_two_off_; }
  uint64_t slotTwoWhileOn() const { return slot_two_on_; }
  uint64_t firstReadyCycle() const { return first_ready_cycle_; }
  void setStrictResetOutputs(bool strict) { strict_reset_outputs_ = strict; }
  void setStopOnAssert(bool stop) { stop_on_assert_ = stop; }
  // Translation tests: the walker on the walker port, and the PMP registers behind the CSR port
  void setWalker(WalkerModel* walker) { walker_ = walker; }
  void setPmp(PmpModel* pmp) {
    pmp_ = pmp;
    csr_model_.pmp = pmp;
  }
  // Self-check: corrupt one bit of the next load writeback seen, or drop it
  void corruptNextWriteback(bool drop) {
    corrupt_wb_ = true;
    drop_wb_ = drop;
  }
  // The single-core L2 model never snoops, so a test can show its own snoops; their responses never reach the model
  void injectSnoop(const ClusterSnoop& snoop) {
    InjectedSnoop record;
    record.snoop = snoop;
    injected_.push_back(record);
  }
  const std::vector<InjectedSnoop>& injected() const { return injected_; }
  void setPortLog(uint64_t from, uint64_t to) {
    log_from_ = from;
    log_to_ = to;
  }

 private:
  CoreSample sampleCore() const;
  L2Sample sampleL2() const;
  void applyCore(const CoreDrive& drive);
  void applyL2(const L2Drive& drive);
  void randomizeInputs();
  void checkResetOutputs(const char* when);
  void resetNote(const std::string& text);
  void checkCsr(const CoreSample& sample);
  void logPorts(const CoreDrive& drive) const;

  std::string name_;
  VerilatedContext* context_;
  std::unique_ptr<Vrdl_top> top_;
  std::unique_ptr<L2Model> l2_;
  std::unique_ptr<RefModel> ref_;
  std::unique_ptr<CoreModel> core_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t watchdog_ = 5000;
  uint64_t last_l2_transfers_ = 0;
  uint64_t last_l2_progress_ = 0;
  uint64_t first_ready_cycle_ = 0;
  bool in_reset_ = false;
  bool strict_reset_outputs_ = false;
  bool stop_on_assert_ = true;
  bool assert_seen_ = false;
  bool corrupt_wb_ = false;
  bool drop_wb_ = false;
  uint64_t last_change_cycle_ = 0;
  uint64_t log_from_ = 1;
  uint64_t log_to_ = 0;
  std::set<std::string> reset_notes_;
  int reset_grace_ = 0;
  CoreSample sample_;
  std::string failure_;
  std::deque<CsrReq> csr_queue_;
  CsrModel csr_model_;
  IssueRules issue_rules_;
  double csr_traffic_ = 0.0;
  double lsuctl_toggle_ = 0.0;
  uint64_t lsuctl_toggles_ = 0;
  uint64_t slot_two_off_ = 0;
  uint64_t slot_two_on_ = 0;
  uint64_t load_pipe_off_since_ = ~0ull;
  uint64_t status_grace_ = 1;
  bool reset_noise_ = false;
  std::vector<CsrRecord> csr_log_;
  std::set<uint64_t> touched_;
  std::vector<ProgramOp> extra_program_;
  WalkerModel* walker_ = nullptr;
  uint64_t last_walks_ = 0;
  PmpModel default_pmp_;  // the PMP registers of a test that attaches no model of its own
  PmpModel* pmp_ = nullptr;
  std::set<uint64_t> open_gets_;
  std::vector<InjectedSnoop> injected_;  // lines from a GetS or GetM transfer to its GrantAck transfer
};

}  // namespace rdl
