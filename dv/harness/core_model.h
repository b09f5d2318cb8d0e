// Core model: dispatch, operand issue, writeback and retire
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "ports.h"
#include "program.h"
#include "ref_model.h"

namespace rdl {

// Inputs the core drives in one cycle
struct CoreDrive {
  bool dispatch_valid[2] = {false, false};
  DispatchOp dispatch[2];
  bool addr_valid[kAddrSlots] = {};
  AddrIssue addr[kAddrSlots];
  bool data_valid = false;
  DataIssue data;
  bool retire_valid[2] = {false, false};
  RetireOp retire[2];
  bool flush_valid = false;
  Flush flush;
  XlateCtx xlate;
  bool csr_valid = false;
  CsrReq csr;
};

// Outputs the core sees in one cycle
struct CoreSample {
  bool dispatch_ready = false;
  uint8_t lq_tail = 0;
  uint8_t sq_tail = 0;
  bool wb_valid[kWbSlots] = {};
  Writeback wb[kWbSlots];
  RetireStatus status;
  bool csr_valid = false;
  CsrResp csr;
  bool ptw_req_valid = false;
};

struct CoreConfig {
  double dispatch_stall_prob = 0.1;
  double single_dispatch_prob = 0.1;
  int addr_delay_max = 4;
  int data_delay_max = 6;
  double data_late_prob = 0.1;
  int data_late_delay = 30;
  double issue_skip_prob = 0.1;
  bool oldest_first = false;
  // Address slots in use (2 leaves the load slot idle), and how often a load goes to slot 2 while others are free
  int address_slots = kAddrSlots;
  double load_slot_prob = 0.3;
  int preferred_slot = -1;  // a free slot that may take the op is used first
  double retire_stall_prob = 0.1;
  double flush_prob = 0.0;      // per cycle, branch-style flush of real ops
  double wrong_path_prob = 0.0;  // per dispatch, start a wrong-path burst
  int wrong_path_max = 6;
  double dispatch_with_flush_prob = 0.5;
  bool check_wb_value = true;
  // Predicted modes: a load may write back a stale value if it is replayed before it retires
  bool speculative_loads = false;
  bool allow_faults = false;
  // The test checks the tval of out-of-range faults itself, so that every case of a run is reported
  bool range_tval_by_test = false;
  // Off in the cluster, where other cores' stores decide load values, atomic results and SC outcomes
  bool check_retire_value = true;
  // Reset tests: no dispatch stall in the first cycle with dispatch ready high after a reset
  bool dispatch_first_ready = false;
};

// Core-side rules of the operand slots, checked on what the core drives. Address slot 2 takes
// the address of a plain load only, so the rules follow the kind of op in every LQ entry.
class IssueRules {
 public:
  IssueRules() { reset(0); }
  void reset(uint8_t lq_tail);
  // Returns the broken rule, or an empty text
  std::string observe(const CoreDrive& drive, bool dispatch_ready);
  uint64_t addrIssues(int slot) const { return addr_issues_[slot]; }
  uint64_t cyclesWithAddrs(int count) const { return cycles_with_addrs_[count]; }

 private:
  static constexpr uint8_t kNoOp = 0xff;
  uint8_t lq_tail_ = 0;
  uint8_t lq_kind_[2 * kLqDepth] = {};
  uint64_t addr_issues_[kAddrSlots] = {};
  uint64_t cycles_with_addrs_[kAddrSlots + 1] = {};
};

// Sees every op of the program as it retires, with the load value and its writeback cycle
using RetireObserver = std::function<void(const ProgramOp& op, uint64_t value, uint64_t wb_cycle, uint64_t now)>;

// Sees every LR, SC, AMO, FENCE and SFENCE.VMA in the cycle the core commits it
using CommitObserver = std::function<void(const ProgramOp& op, uint64_t now)>;

// Sees every load writeback whose value is checked, with the value program order gives
using WritebackObserver = std::function<void(const ProgramOp& op, uint64_t data, uint64_t expected, uint64_t now)>;

// Why the oldest unretired op did not retire in a cycle; every cycle gets exactly one class
enum StallClass : int {
  kStallEmpty,
  kStallFlush,
  kStallNotIssued,
  kStallOperand,
  kStallIssue,
  kStallLoadMiss,
  kStallLoadWait,
  kStallReadyCheck,
  kStallReadyStale,
  kStallReadyOther,
  kStallStore,
  kStallCommit,
  kStallBandwidth,
  kStallRetireHold,
  kStallUnexplained,
  kStallExecute,
  kStallCount,
  kStallNone = kStallCount
};

const char* stallName(int stall);

struct StallCounters {
  uint64_t cycles = 0;
  uint64_t oldest[kStallCount] = {};
  uint64_t retired[3] = {};  // cycles by the number of retire slots used
  uint64_t dispatch_wanted = 0;
  uint64_t dispatch_lq_full = 0;
  uint64_t dispatch_sq_full = 0;
  uint64_t dispatch_lq_near = 0;
  uint64_t dispatch_sq_near = 0;
  uint64_t dispatch_other = 0;
  uint64_t addr_slots[kAddrSlots + 1] = {};  // cycles by the number of address slots used
  uint64_t data_slots = 0;
  uint64_t wb_slots[kWbSlots + 1] = {};
  uint64_t replays_stale = 0;    // the load wrote back a value that program order does not give
  uint64_t replays_matched = 0;  // the load wrote back the program-order value
  uint64_t replays_unwritten = 0;
  uint64_t refetched_ops = 0;
  uint64_t early_loads = 0;  // load writebacks while an older store had no address writeback
  uint64_t operand_waits = 0;  // op-cycles with an operand held by its producer load
  uint64_t data_waits = 0;     // op-cycles of stores with an address writeback and no data

  // Four-wide core only
  uint64_t insns_retired = 0;
  uint64_t insn_retire[5] = {};  // cycles by the number of instructions retired
  uint64_t window_full = 0;      // cycles in which dispatch stopped on a full window
  uint64_t mem_ready_low = 0;    // cycles in which dispatch stopped at a memory op with ready low
  uint64_t mem_pair = 0;         // cycles in which dispatch stopped at a third memory op

  uint64_t oldestSum() const {
    uint64_t sum = 0;
    for (uint64_t count : oldest) {
      sum += count;
    }
    return sum;
  }
};

// Wrong-path op source
using JunkSource = std::function<ProgramOp()>;

// Exception of an op under the current translation, page tables and PMP
using FaultSource = std::function<Fault(const ProgramOp&)>;

class CoreModel {
 public:
  CoreModel(RefModel& ref, const CoreConfig& config, uint64_t seed);

  // With instructions, the model is the four-wide core and program holds their memory ops in order
  void setProgram(const std::vector<ProgramOp>* program, const std::vector<CoreInsn>* insns = nullptr);
  bool wide() const { return insns_ != nullptr; }
  void setJunkSource(JunkSource source) { junk_source_ = std::move(source); }
  void setRetireObserver(RetireObserver observer) { retire_observer_ = std::move(observer); }
  void setCommitObserver(CommitObserver observer) { commit_observer_ = std::move(observer); }
  void setWritebackObserver(WritebackObserver observer) { writeback_observer_ = std::move(observer); }
  void setFaultSource(FaultSource source) { fault_source_ = std::move(source); }
  // Whether a Get for the physical line (PA bits 39:6) is open on the cluster port
  void setMissProbe(std::function<bool(uint64_t line)> probe) { miss_probe_ = std::move(probe); }
  // Whether loads entering the pipes in a cycle may use pipe 2
  void setLoadPipeProbe(std::function<bool(uint64_t cycle)> probe) { load_pipe_probe_ = std::move(probe); }
  // The context may change only while no op is in flight
  void setContext(const XlateCtx& ctx) { xlate_ = ctx; }
  const XlateCtx& context() const { return xlate_; }
  Fault faultOf(const ProgramOp& op) const {
    if (fault_source_ && op.atomic != kFence && op.atomic != kSfence) {
      return fault_source_(op);
    }
    return RefModel::fault(op, xlate_);
  }
  void setConfig(const CoreConfig& config) { config_ = config; }
  // Branch-style flush from the given program op in the next cycle, if it is live and not committed
  void flushAt(int64_t prog) { flush_request_ = prog; }
  // A CSR write selected a predicted mode: loads may write back stale values from now on
  void notePredictedMode() { predicted_mode_seen_ = true; }
  // No address is issued while held, so that dispatch can run ahead of the operands
  void holdAddresses(bool hold) { hold_addresses_ = hold; }
  // Run-wide cap on the address slots, over every configuration a test sets
  void limitAddressSlots(int slots) { slot_limit_ = slots; }

  // Restart after a reset of the LSU
  void reset();

  CoreDrive cycle(const CoreSample& sample, uint64_t now);

  bool done() const;
  bool idle() const { return window_.empty(); }
  uint64_t lastProgress() const { return last_progress_; }
  const std::vector<std::string>& errors() const { return errors_; }
  void clearErrors() { errors_.clear(); }
  uint8_t lqTail() const { return lq_tail_; }
  uint8_t sqTail() const { return sq_tail_; }
  std::string oldestState() const;
  uint64_t lastFlushCycle() const { return last_flush_cycle_; }
  // Ops dispatched and not yet retired or flushed, and the first dispatch cycle since reset (0 for none)
  size_t inFlight() const { return window_.size(); }
  uint64_t firstDispatchSinceReset() const { return first_dispatch_since_reset_; }

  struct Stats {
    uint64_t dispatched = 0;
    uint64_t loads_retired = 0;
    uint64_t stores_retired = 0;
    uint64_t flushes = 0;
    uint64_t replays = 0;
    uint64_t traps = 0;
    uint64_t wrong_path_ops = 0;
    uint64_t first_dispatch_cycle = 0;
    uint64_t last_retire_cycle = 0;
    uint64_t load_to_use_min = ~0ull;
    uint64_t load_to_use_max = 0;
    uint64_t wb_checked = 0;
    uint64_t trace_checked = 0;  // retired loads compared with the trace value
    uint64_t forwarded_loads = 0;  // loads with a byte from an older store still in flight
    uint64_t ready_low_cycles = 0;
    uint64_t flush_with_dispatch = 0;
    uint64_t stale_writebacks = 0;  // wrong writeback values, each later replayed
    uint64_t commits = 0;           // atomics, fences and SFENCE.VMA
    uint64_t amos = 0;
    uint64_t lrs = 0;
    uint64_t sc_success = 0;
    uint64_t sc_fail = 0;
    uint64_t fences = 0;
    uint64_t commit_wait_max = 0;       // cycles from a commit to its writeback
    uint64_t loads_after_atomic = 0;    // loads that wrote back while an older atomic was in flight
    uint64_t unchecked_writebacks = 0;  // load writebacks behind an SC whose outcome was open
  };
  const Stats& stats() const { return stats_; }
  void clearStats() { stats_ = Stats(); }

  const StallCounters& stalls() const { return stalls_; }
  void clearStalls() { stalls_ = StallCounters(); }

  // Load-to-use latency of every load that wrote back, in order
  const std::vector<uint64_t>& latencies() const { return latencies_; }

 private:
  struct Inst {
    int64_t prog = -1;  // -1 for a wrong-path op
    ProgramOp op;
    Fault fault;
    uint8_t lq = 0;
    uint8_t sq = 0;
    uint8_t rob = 0;
    uint64_t dispatch_cycle = 0;
    uint64_t addr_earliest = 0;
    uint64_t data_earliest = 0;
    bool addr_issued = false;
    bool data_issued = false;
    uint64_t addr_cycle = 0;
    uint64_t data_cycle = 0;
    bool wb_done = false;
    Writeback wb;
    uint64_t wb_cycle = 0;
    bool wb_stale = false;
    bool committed = false;
    uint64_t commit_cycle = 0;
    uint64_t commit_value = 0;  // rd of an LR or AMO, from the reference model at commit
    bool restart = false;       // first op dispatched after a flush
    uint64_t store_known = 0;   // last cycle an older store got both its address writeback and its data
    bool kept_in_entry = false;  // the interface holds the issued operand in its entry
  };

  void error(uint64_t now, const std::string& text);
  bool chance(double probability);
  int randomInt(int low, int high);
  void writeback(const Writeback& wb, uint64_t now);
  bool keptInEntry(size_t position, int slot, uint64_t now) const;
  bool tvalAllowed(const Inst& inst, uint64_t tval) const;
  std::string tvalText(const Inst& inst) const;
  void flushFrom(size_t position, int64_t resume_prog, uint64_t now, CoreDrive& drive);
  bool operandReady(const Inst& inst, bool data, uint64_t now) const;
  void issue(uint64_t now, CoreDrive& drive);
  enum RetireResult { kRetireBlocked, kRetireDone, kRetireLeft, kRetireCommitted };
  void retire(const CoreSample& sample, uint64_t now, CoreDrive& drive, size_t& retired, bool status_stale);
  RetireResult retireFront(const CoreSample& sample, uint64_t now, CoreDrive& drive, int slot, bool status_stale);
  void retireWide(const CoreSample& sample, uint64_t now, CoreDrive& drive, size_t& retired, bool status_stale);
  void dispatch(const CoreSample& sample, uint64_t now, CoreDrive& drive);
  void dispatchWide(const CoreSample& sample, uint64_t now, CoreDrive& drive);
  bool roomChecked(const CoreSample& sample, uint64_t now);
  void dispatchOp(uint64_t now, int slot, CoreDrive& drive);
  void executeWide(uint64_t now);
  bool sourceReady(size_t insn, int source, uint64_t now) const;
  bool expectedLoad(size_t position, uint64_t& value) const;
  uint8_t bytePast(uint64_t addr, size_t position, bool& open) const;
  void commit(Inst& inst, uint64_t now, RetireOp& op);
  void atomicWriteback(Inst& inst, const Writeback& wb, uint64_t now);
  size_t committedCount() const;
  std::string describe(const Inst& inst) const;
  int stallOf(const Inst& inst, const CoreSample& sample, uint64_t now, bool status_stale) const;
  int operandStall(const Inst& inst, bool data, uint64_t now) const;
  void countCycle(const CoreSample& sample, const CoreDrive& drive, uint64_t now, bool flushed, bool status_stale);
  void countDispatch(const CoreSample& sample);

  RefModel& ref_;
  CoreConfig config_;
  std::mt19937_64 rng_;
  const std::vector<ProgramOp>* program_ = nullptr;
  JunkSource junk_source_;
  RetireObserver retire_observer_;
  CommitObserver commit_observer_;
  WritebackObserver writeback_observer_;
  FaultSource fault_source_;
  XlateCtx xlate_;
  size_t next_prog_ = 0;
  std::deque<Inst> window_;
  uint8_t lq_tail_ = 0;
  uint8_t sq_tail_ = 0;
  uint8_t rob_next_ = 0;
  int junk_left_ = 0;
  bool junk_flush_pending_ = false;
  bool predicted_mode_seen_ = false;
  uint64_t junk_flush_cycle_ = 0;
  uint64_t last_flush_cycle_ = ~0ull;
  int64_t flush_request_ = -1;
  std::set<uint8_t> flushed_tags_;
  uint64_t last_progress_ = 0;
  Stats stats_;
  std::vector<uint64_t> latencies_;
  std::vector<std::string> errors_;
  std::function<bool(uint64_t)> miss_probe_;
  std::function<bool(uint64_t)> load_pipe_probe_;
  StallCounters stalls_;
  bool retire_held_ = false;
  bool hold_addresses_ = false;
  int slot_limit_ = kAddrSlots;
  bool flush_since_dispatch_ = false;
  bool restart_pending_ = false;
  int64_t highest_prog_ = -1;
  uint64_t last_store_known_ = 0;
  uint64_t first_dispatch_since_reset_ = 0;

  // Four-wide core: every instruction from insn_head_ (oldest unretired) to insn_next_ is in the window
  const std::vector<CoreInsn>* insns_ = nullptr;
  std::vector<int64_t> producer_[2];  // youngest older writer of rs1 and rs2, or -1
  std::vector<int64_t> op_insn_;      // instruction of each memory op
  std::vector<uint64_t> ready_at_;    // first cycle a consumer can issue, ~0 until known
  std::vector<uint64_t> dispatch_at_;
  size_t insn_head_ = 0;
  size_t insn_next_ = 0;
  size_t wide_retired_ = 0;  // instructions retired in this cycle
};

}  // namespace rdl
