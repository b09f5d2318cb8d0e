// Testbench around several rdl_top instances on one L2
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "Vrdl_top.h"
#include "cluster_checker.h"
#include "core_model.h"
#include "l2_model.h"
#include "ref_model.h"

namespace rdl {

struct TestOptions;

class ClusterBench {
 public:
  ClusterBench(const std::string& name, uint64_t seed, int cores, VerilatedContext* context);
  ~ClusterBench();

  int cores() const { return static_cast<int>(tops_.size()); }
  void reset(int cycles);
  void tick();
  // Holds one core in reset for `cycles` cycles from now while the others run. The L2 side of its
  // port, its core model and its checker state are reset at once; its stores must all have left.
  void resetCore(int index, int cycles);
  bool inReset(int index) const { return reset_left_[index] > 0; }
  // First cycle after the last reset of one core ended
  uint64_t resetEnd(int index) const { return reset_end_[index]; }

  // Runs one program per core (nullptr for none), each core starting after its delay
  bool run(const std::vector<const std::vector<ProgramOp>*>& programs, uint64_t max_cycles,
           const std::vector<uint64_t>& delays = {});
  // Waits until every core and the L2 are idle and no cluster transfer has happened for `cycles`
  bool quiesce(uint64_t cycles);
  // Evicts the given sets from every core, then checks the final memory image and every coherence order
  bool sweepAndCheck(const std::set<int>& sets);

  void fail(const std::string& reason);
  bool failed() const { return !failure_.empty(); }
  const std::string& failure() const { return failure_; }
  bool collectErrors();

  uint64_t now() const { return cycle_; }
  CoreModel& core(int index) { return *cores_[index]; }
  L2Model& l2() { return *l2_; }
  ClusterChecker& checker() { return checker_; }
  Vrdl_top& top(int index) { return *tops_[index]; }
  // Core port outputs of the last cycle
  const CoreSample& coreSample(int index) const { return samples_[index]; }
  std::mt19937_64& rng() { return rng_; }
  const std::string& name() const { return name_; }
  void setCoreConfig(const CoreConfig& config);
  void setWatchdog(uint64_t cycles) { watchdog_ = cycles; }
  void setStopOnAssert(bool stop) { stop_on_assert_ = stop; }
  void setJunk(bool junk) { junk_ = junk; }

  // Called at every retire after the checker has seen it
  using RetireHook = std::function<void(int core, const ProgramOp& op, uint64_t value, uint64_t now)>;
  void setRetireHook(RetireHook hook) { retire_hook_ = std::move(hook); }
  // Called when a core commits an LR, SC, AMO or fence
  using CommitHook = std::function<void(int core, const ProgramOp& op, uint64_t now)>;
  void setCommitHook(CommitHook hook) { commit_hook_ = std::move(hook); }
  // Called every cycle after the models chose their inputs and before they are applied
  using DriveHook = std::function<void(std::vector<L2Drive>& drives)>;
  void setDriveHook(DriveHook hook) { drive_hook_ = std::move(hook); }
  // Called every cycle after the edge, with what the ports showed
  using PortHook = std::function<void(int core, const L2Drive& drive, const L2Sample& sample)>;
  void setPortHook(PortHook hook) { port_hook_ = std::move(hook); }

  // Queues a write of rdl_lsuctl on one core, sent when its CSR port is free
  void queueLsuctl(int core, bool load_pipe);
  bool csrIdle(int core) const { return csr_queues_[core].empty() && csr_due_[core].empty(); }
  const IssueRules& issueRules(int core) const { return issue_rules_[core]; }
  // Random writes of rdl_lsuctl on every core, each flipping its load pipe enable
  void setLsuctlToggle(double probability) { lsuctl_toggle_ = probability; }
  uint64_t lsuctlToggles() const { return lsuctl_toggles_; }
  uint64_t slotTwoWhileOff() const { return slot_two_off_; }

  // Cluster program op: a doubleword-aligned access of 2, 4 or 8 bytes
  ProgramOp load(int core, uint64_t address, int size = 8);
  ProgramOp store(int core, uint64_t address, int size = 8);

 private:
  CoreSample sampleCore(int index) const;
  L2Sample sampleL2(int index) const;
  void applyCore(int index, const CoreDrive& drive);
  void applyL2(int index, const L2Drive& drive);
  ProgramOp junk(int core);
  void checkResetOutputs(int index, const char* when);
  void clearCsr(int core);
  void csrCycle(int core, const CoreSample& sample, CoreDrive& drive);

  std::string name_;
  VerilatedContext* context_;
  std::vector<std::unique_ptr<Vrdl_top>> tops_;
  std::vector<std::unique_ptr<RefModel>> refs_;
  std::vector<std::unique_ptr<CoreModel>> cores_;
  std::unique_ptr<L2Model> l2_;
  ClusterChecker checker_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t watchdog_ = 5000;
  uint64_t last_transfers_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t last_order_check_ = 0;
  bool stop_on_assert_ = true;
  bool assert_seen_ = false;
  bool junk_ = false;
  std::vector<int64_t> next_seq_;
  std::vector<int> reset_left_;
  std::vector<uint64_t> reset_end_;
  std::vector<CoreSample> samples_;
  std::vector<IssueRules> issue_rules_;
  std::vector<std::deque<CsrReq>> csr_queues_;
  std::vector<std::deque<std::pair<uint64_t, CsrResp>>> csr_due_;  // request cycle and expected answer
  std::vector<uint64_t> lsuctl_;
  std::vector<std::pair<uint64_t, bool>> load_pipe_next_;  // setting and the first cycle it holds
  std::vector<bool> load_pipe_;
  std::vector<uint64_t> load_pipe_off_since_;
  double lsuctl_toggle_ = 0.0;
  uint64_t lsuctl_toggles_ = 0;
  uint64_t slot_two_off_ = 0;
  RetireHook retire_hook_;
  CommitHook commit_hook_;
  DriveHook drive_hook_;
  PortHook port_hook_;
  std::string failure_;
  std::vector<std::vector<ProgramOp>> sweep_programs_;
};

struct ClusterTestEntry {
  const char* name;
  int cores;
  bool (*run)(ClusterBench& bench, const TestOptions& options);
};

const std::vector<ClusterTestEntry>& clusterTestList();
const std::vector<ClusterTestEntry>& clusterAtomicTestList();
const std::vector<ClusterTestEntry>& clusterMisalignTestList();

}  // namespace rdl
