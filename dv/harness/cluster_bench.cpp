// Testbench around several rdl_top instances on one L2
#include "cluster_bench.h"

#include <cstdio>
#include <sstream>

#include "bench.h"

namespace rdl {

namespace {

constexpr uint64_t kSweepBase = 0xC0000000ull;
constexpr int kSweepLinesPerSet = 16;
constexpr int kSweepRounds = 4;
constexpr int kSetCount = 64;
constexpr uint64_t kSweepCoreSpan = 0x100000ull;

}  // namespace

ClusterBench::ClusterBench(const std::string& name, uint64_t seed, int cores, VerilatedContext* context)
    : name_(name),
      context_(context),
      checker_(cores),
      rng_(seed),
      next_seq_(cores, 0),
      reset_left_(cores, 0),
      reset_end_(cores, ~0ull),
      samples_(cores),
      issue_rules_(cores),
      csr_queues_(cores),
      csr_due_(cores),
      lsuctl_(cores, 1),
      load_pipe_next_(cores, {0, true}),
      load_pipe_(cores, true),
      load_pipe_off_since_(cores, ~0ull) {
  Memory memory(Memory::Fill::kZero);
  l2_ = std::make_unique<L2Model>(cores, memory, seed * 7 + 1);
  l2_->setWriteHook([this](int core, uint64_t line, bool from_snoop, uint64_t cycle) {
    checker_.memoryWrite(core, line, from_snoop, l2_->memory(), cycle);
  });
  for (int index = 0; index < cores; ++index) {
    tops_.push_back(std::make_unique<Vrdl_top>(context_, ("core" + std::to_string(index)).c_str()));
    refs_.push_back(std::make_unique<RefModel>(memory));
    cores_.push_back(std::make_unique<CoreModel>(*refs_.back(), CoreConfig(), seed * 13 + 5 + index * 101));
    cores_.back()->setRetireObserver([this, index](const ProgramOp& op, uint64_t value, uint64_t wb_cycle,
                                                   uint64_t now) {
      checker_.retired(index, op, value, wb_cycle, now);
      if (retire_hook_) {
        retire_hook_(index, op, value, now);
      }
    });
    cores_.back()->setCommitObserver([this, index](const ProgramOp& op, uint64_t now) {
      checker_.committed(index, op, now);
      if (commit_hook_) {
        commit_hook_(index, op, now);
      }
    });
    cores_.back()->setJunkSource([this, index]() { return junk(index); });
  }
  setCoreConfig(CoreConfig());

  // Start with reset high so that its first fall is an edge
  for (int index = 0; index < cores; ++index) {
    tops_[index]->clk_i = 0;
    tops_[index]->rst_ni = 1;
    applyCore(index, CoreDrive());
    applyL2(index, L2Drive());
    tops_[index]->eval();
  }
}

ClusterBench::~ClusterBench() {
  for (auto& top : tops_) {
    top->final();
  }
}

void ClusterBench::setCoreConfig(const CoreConfig& config) {
  CoreConfig cluster = config;
  cluster.check_wb_value = false;
  cluster.check_retire_value = false;
  for (auto& core : cores_) {
    core->setConfig(cluster);
  }
}

void ClusterBench::fail(const std::string& reason) {
  if (failure_.empty()) {
    failure_ = reason.compare(0, 6, "cycle ") == 0 ? reason : "cycle " + std::to_string(cycle_) + ": " + reason;
    std::printf("[%s] error: %s\n", name_.c_str(), failure_.c_str());
    for (const std::string& text : checker_.errors()) {
      std::printf("[%s]   %s\n", name_.c_str(), text.c_str());
    }
    std::fflush(stdout);
  }
}

bool ClusterBench::collectErrors() {
  for (int index = 0; index < cores(); ++index) {
    for (const std::string& text : cores_[index]->errors()) {
      fail("core " + std::to_string(index) + ": " + text);
    }
  }
  for (const std::string& text : l2_->errors()) {
    fail(text);
  }
  for (const std::string& text : checker_.errors()) {
    fail(text);
  }
  return !failed();
}

void ClusterBench::queueLsuctl(int core, bool load_pipe) {
  CsrReq req;
  req.write = true;
  req.addr = 0x7C2;
  req.wdata = load_pipe ? 1 : 0;
  csr_queues_[core].push_back(req);
}

void ClusterBench::clearCsr(int core) {
  csr_queues_[core].clear();
  csr_due_[core].clear();
  lsuctl_[core] = 1;
  load_pipe_next_[core] = {0, true};
  load_pipe_[core] = true;
  load_pipe_off_since_[core] = ~0ull;
  issue_rules_[core].reset(cores_[core]->lqTail());
}

// Sends the next queued CSR access and checks the answer two cycles after each request
void ClusterBench::csrCycle(int core, const CoreSample& sample, CoreDrive& drive) {
  bool due = !csr_due_[core].empty() && csr_due_[core].front().first + 2 == cycle_;
  if (sample.csr_valid && !due) {
    fail("core " + std::to_string(core) + ": CSR response without a request two cycles earlier");
  } else if (due && !sample.csr_valid) {
    fail("core " + std::to_string(core) + ": CSR request of cycle " + std::to_string(csr_due_[core].front().first) +
         " got no response two cycles later");
  } else if (due) {
    const CsrResp& expected = csr_due_[core].front().second;
    if (sample.csr.error != expected.error || sample.csr.rdata != expected.rdata) {
      fail("core " + std::to_string(core) + ": CSR answered error " + std::to_string(sample.csr.error) + " rdata " +
           std::to_string(sample.csr.rdata) + ", expected error 0 rdata " + std::to_string(expected.rdata));
    }
  }
  if (due) {
    csr_due_[core].pop_front();
  }

  // Follow the load pipe setting; slot 2 falls silent once the loads in pipe 2 are out, well within 16 cycles
  if (cycle_ >= load_pipe_next_[core].first) {
    load_pipe_[core] = load_pipe_next_[core].second;
  }
  if (load_pipe_[core]) {
    load_pipe_off_since_[core] = ~0ull;
  } else if (load_pipe_off_since_[core] == ~0ull) {
    load_pipe_off_since_[core] = cycle_;
  }
  uint64_t off_since = load_pipe_off_since_[core];
  if (sample.wb_valid[kLoadSlot] && off_since != ~0ull && cycle_ >= off_since + 16) {
    fail("core " + std::to_string(core) + ": writeback on slot 2, the load pipe has been off since cycle " +
         std::to_string(off_since));
  }
  slot_two_off_ += drive.addr_valid[kLoadSlot] && !load_pipe_[core] ? 1 : 0;
  if (csr_queues_[core].empty() && csr_due_[core].empty() && lsuctl_toggle_ > 0.0 &&
      std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < lsuctl_toggle_) {
    queueLsuctl(core, lsuctl_[core] == 0);
    ++lsuctl_toggles_;
  }

  // Only rdl_lsuctl is modelled here
  if (csr_queues_[core].empty() || drive.csr_valid) {
    return;
  }
  drive.csr_valid = true;
  drive.csr = csr_queues_[core].front();
  csr_queues_[core].pop_front();
  CsrResp expected;
  expected.rdata = lsuctl_[core];
  if (drive.csr.write) {
    lsuctl_[core] = drive.csr.wdata & 1;
    load_pipe_next_[core] = {cycle_ + 2, lsuctl_[core] != 0};
  }
  csr_due_[core].emplace_back(cycle_, expected);
}

ProgramOp ClusterBench::load(int core, uint64_t address, int size) {
  ProgramOp op;
  op.seq = next_seq_[core]++;
  op.pc = 0x10000ull + static_cast<uint64_t>(core) * 0x1000000ull + static_cast<uint64_t>(op.seq) * 4;
  op.size = size;
  op.offset = static_cast<int32_t>(op.seq % 64) * 8 - 256;
  op.base = address - static_cast<uint64_t>(static_cast<int64_t>(op.offset));
  return op;
}

ProgramOp ClusterBench::store(int core, uint64_t address, int size) {
  ProgramOp op = load(core, address, size);
  op.is_store = true;
  op.value = ClusterChecker::storeValue(checker_.newStoreId());
  return op;
}

// Wrong-path ops near the core's own program, stores with ids that never retire
ProgramOp ClusterBench::junk(int core) {
  static const uint64_t kLines[] = {0x80000000ull, 0x80000040ull, 0x80001000ull, 0x80001040ull};
  uint64_t address = kLines[rng_() % 4] + (rng_() % 8) * 8;
  ProgramOp op = (rng_() % 2) != 0 ? store(core, address) : load(core, address);
  op.seq = -1;
  return op;
}

CoreSample ClusterBench::sampleCore(int index) const {
  const Vrdl_top& top = *tops_[index];
  CoreSample sample;
  sample.dispatch_ready = top.lsu_core_dispatch_ready_o;
  sample.lq_tail = top.lsu_core_lq_tail_o;
  sample.sq_tail = top.lsu_core_sq_tail_o;
  Bits wb = fromPort(top.lsu_core_wb_o, kWbSlots * Writeback::kWidth);
  for (int slot = 0; slot < kWbSlots; ++slot) {
    sample.wb_valid[slot] = (top.lsu_core_wb_valid_o >> slot) & 1;
    sample.wb[slot] = unpackWriteback(wb.slice(slot * Writeback::kWidth, Writeback::kWidth));
  }
  sample.status = unpackRetireStatus(fromPort(top.lsu_core_retire_status_o, RetireStatus::kWidth));
  sample.csr_valid = top.lsu_core_csr_valid_o;
  sample.csr = unpackCsrResp(fromPort(top.lsu_core_csr_o, CsrResp::kWidth));
  sample.ptw_req_valid = top.lsu_ptw_req_valid_o;
  return sample;
}

L2Sample ClusterBench::sampleL2(int index) const {
  const Vrdl_top& top = *tops_[index];
  L2Sample sample;
  sample.req_valid = top.lsu_l2_req_valid_o;
  sample.req = unpackClusterReq(fromPort(top.lsu_l2_req_o, ClusterReq::kWidth));
  sample.resp_ready = top.lsu_l2_resp_ready_o;
  sample.snoop_ready = top.lsu_l2_snoop_ready_o;
  sample.sresp_valid = top.lsu_l2_sresp_valid_o;
  sample.sresp = unpackClusterSresp(fromPort(top.lsu_l2_sresp_o, ClusterSresp::kWidth));
  return sample;
}

void ClusterBench::applyCore(int index, const CoreDrive& drive) {
  Vrdl_top& top = *tops_[index];
  top.core_lsu_dispatch_valid_i = (drive.dispatch_valid[0] ? 1 : 0) | (drive.dispatch_valid[1] ? 2 : 0);
  toPort(top.core_lsu_dispatch_op_i, packArray(drive.dispatch, 2));
  top.core_lsu_addr_valid_i = validMask(drive.addr_valid);
  toPort(top.core_lsu_addr_i, packArray(drive.addr, kAddrSlots));
  top.core_lsu_data_valid_i = drive.data_valid;
  toPort(top.core_lsu_data_i, pack(drive.data));
  top.core_lsu_retire_valid_i = (drive.retire_valid[0] ? 1 : 0) | (drive.retire_valid[1] ? 2 : 0);
  toPort(top.core_lsu_retire_i, packArray(drive.retire, 2));
  top.core_lsu_flush_valid_i = drive.flush_valid;
  toPort(top.core_lsu_flush_i, pack(drive.flush));
  toPort(top.core_lsu_xlate_ctx_i, pack(drive.xlate));
  top.core_lsu_csr_valid_i = drive.csr_valid;
  toPort(top.core_lsu_csr_i, pack(drive.csr));
  top.ptw_lsu_req_ready_i = 1;
  top.ptw_lsu_resp_valid_i = 0;
  toPort(top.ptw_lsu_resp_i, pack(WalkResp()));
}

void ClusterBench::applyL2(int index, const L2Drive& drive) {
  Vrdl_top& top = *tops_[index];
  top.l2_lsu_req_ready_i = drive.req_ready;
  top.l2_lsu_resp_valid_i = drive.resp_valid;
  toPort(top.l2_lsu_resp_i, pack(drive.resp));
  top.l2_lsu_snoop_valid_i = drive.snoop_valid;
  toPort(top.l2_lsu_snoop_i, pack(drive.snoop));
  top.l2_lsu_sresp_ready_i = drive.sresp_ready;
}

void ClusterBench::reset(int cycles) {
  for (int index = 0; index < cores(); ++index) {
    tops_[index]->rst_ni = 0;
    applyCore(index, CoreDrive());
    applyL2(index, L2Drive());
    tops_[index]->eval();
  }
  for (int i = 0; i < cycles; ++i) {
    context_->timeInc(1);
    for (auto& top : tops_) {
      top->clk_i = 1;
      top->eval();
    }
    context_->timeInc(1);
    for (auto& top : tops_) {
      top->clk_i = 0;
      top->eval();
    }
    ++cycle_;
  }
  static const std::vector<ProgramOp> empty;
  for (int index = 0; index < cores(); ++index) {
    l2_->resetCore(index);
    cores_[index]->reset();
    cores_[index]->setProgram(&empty);
    clearCsr(index);
    tops_[index]->rst_ni = 1;
    tops_[index]->eval();
  }
  last_progress_ = cycle_;
}

void ClusterBench::resetCore(int index, int cycles) {
  tops_[index]->rst_ni = 0;
  tops_[index]->eval();
  l2_->resetCore(index, cycle_);
  checker_.resetCore(index);
  cores_[index]->reset();
  static const std::vector<ProgramOp> empty;
  cores_[index]->setProgram(&empty);
  clearCsr(index);
  reset_left_[index] = cycles;
  checkResetOutputs(index, "while rst_ni is low");
}

// No valid or ready output while rst_ni is low and in the first cycle after it
void ClusterBench::checkResetOutputs(int index, const char* when) {
  CoreSample core = sampleCore(index);
  L2Sample l2 = sampleL2(index);
  bool high = core.dispatch_ready || validMask(core.wb_valid) != 0 || core.csr_valid || core.ptw_req_valid ||
              l2.req_valid || l2.resp_ready || l2.snoop_ready || l2.sresp_valid;
  if (high) {
    fail("core " + std::to_string(index) + ": a valid or ready output is high " + when);
  }
}

void ClusterBench::tick() {
  int count = cores();
  std::vector<CoreSample> samples(count);
  std::vector<std::vector<uint32_t>> before(count);
  std::vector<CoreDrive> drives(count);
  std::vector<L2Drive> l2_drives(count);

  // Models choose this cycle's inputs from the registered outputs; a core in reset gets none
  for (int index = 0; index < count; ++index) {
    samples[index] = sampleCore(index);
    before[index] = outputWords(*tops_[index]);
    if (reset_left_[index] > 0) {
      checkResetOutputs(index, "while rst_ni is low");
      continue;
    }
    if (cycle_ == reset_end_[index]) {
      checkResetOutputs(index, "in the first cycle after reset");
    }
    drives[index] = cores_[index]->cycle(samples[index], cycle_);
    l2_drives[index] = l2_->drive(index, cycle_);
    std::string broken = issue_rules_[index].observe(drives[index], samples[index].dispatch_ready);
    if (!broken.empty()) {
      fail("core " + std::to_string(index) + ": core protocol: " + broken);
    }
    csrCycle(index, samples[index], drives[index]);
  }
  samples_ = samples;
  if (drive_hook_) {
    drive_hook_(l2_drives);
    for (int index = 0; index < count; ++index) {
      l2_->overrideDrive(index, l2_drives[index]);
    }
  }

  // Apply them and check that no output follows an input
  for (int index = 0; index < count; ++index) {
    applyCore(index, drives[index]);
    applyL2(index, l2_drives[index]);
    if (reset_left_[index] > 0) {
      randomInputs(*tops_[index], rng_);
    }
    tops_[index]->eval();
    if (outputWords(*tops_[index]) != before[index]) {
      fail("core " + std::to_string(index) + ": an output changed with this cycle's inputs");
    }
  }

  // Account the cluster transfers of the edge
  for (int index = 0; index < count; ++index) {
    if (reset_left_[index] > 0) {
      continue;
    }
    L2Sample sample = sampleL2(index);
    l2_->edge(index, sample, cycle_);
    checker_.clusterCycle(index, l2_drives[index], sample, cycle_);
    if (port_hook_) {
      port_hook_(index, l2_drives[index], sample);
    }
  }
  l2_->endCycle(cycle_);

  context_->timeInc(1);
  for (auto& top : tops_) {
    top->clk_i = 1;
    top->eval();
  }
  context_->timeInc(1);
  for (auto& top : tops_) {
    top->clk_i = 0;
    top->eval();
  }
  ++cycle_;

  // Release the cores whose reset has run its cycles
  for (int index = 0; index < count; ++index) {
    if (reset_left_[index] > 0 && --reset_left_[index] == 0) {
      applyCore(index, CoreDrive());
      applyL2(index, L2Drive());
      tops_[index]->rst_ni = 1;
      tops_[index]->eval();
      reset_end_[index] = cycle_;
    }
  }

  if (context_->gotError() && !assert_seen_) {
    assert_seen_ = true;
    if (stop_on_assert_) {
      fail("assertion failed in the design at cycle " + std::to_string(cycle_) + " (see the $stop line above)");
    }
  }

  // Watchdog over every core and the L2
  if (l2_->transfers() != last_transfers_) {
    last_transfers_ = l2_->transfers();
    last_progress_ = cycle_;
  }
  bool all_done = true;
  for (int index = 0; index < count; ++index) {
    last_progress_ = std::max(last_progress_, cores_[index]->lastProgress());
    all_done = all_done && cores_[index]->done();
  }
  if (!all_done && cycle_ > last_progress_ + watchdog_) {
    std::ostringstream out;
    out << "watchdog: no dispatch, writeback, retire or cluster transfer for " << watchdog_ << " cycles;";
    for (int index = 0; index < count; ++index) {
      out << " core " << index << " " << cores_[index]->oldestState() << ";";
    }
    out << " " << checker_.stats().snoops << " snoops accepted, " << l2_->waitingSnoops() << " waiting";
    fail(out.str());
  }
  if (cycle_ >= last_order_check_ + 2000) {
    last_order_check_ = cycle_;
    checker_.checkOrder();
  }
  collectErrors();
}

bool ClusterBench::run(const std::vector<const std::vector<ProgramOp>*>& programs, uint64_t max_cycles,
                       const std::vector<uint64_t>& delays) {
  static const std::vector<ProgramOp> empty;
  std::vector<uint64_t> starts(cores(), cycle_);
  for (int index = 0; index < cores(); ++index) {
    if (index < static_cast<int>(delays.size())) {
      starts[index] += delays[index];
    }
    cores_[index]->setProgram(&empty);
  }
  std::vector<bool> started(cores(), false);
  uint64_t begin = cycle_;
  uint64_t next_report = cycle_ + 20000;
  while (!failed()) {
    bool all_done = true;
    for (int index = 0; index < cores(); ++index) {
      bool has_program = index < static_cast<int>(programs.size()) && programs[index] != nullptr;
      if (!started[index] && cycle_ >= starts[index]) {
        started[index] = true;
        if (has_program) {
          cores_[index]->setProgram(programs[index]);
        }
      }
      all_done = all_done && started[index] && cores_[index]->done();
    }
    if (all_done) {
      break;
    }
    tick();
    if (cycle_ - begin > max_cycles) {
      fail("cycle limit of " + std::to_string(max_cycles) + " reached");
    }
    if (cycle_ >= next_report) {
      std::ostringstream out;
      out << "[" << name_ << "] cycle " << cycle_ << ":";
      for (int index = 0; index < cores(); ++index) {
        const auto& stats = cores_[index]->stats();
        out << " core " << index << " " << stats.loads_retired + stats.stores_retired << " retired, "
            << stats.flushes << " flushes;";
      }
      out << " " << checker_.stats().snoops << " snoops";
      std::printf("%s\n", out.str().c_str());
      std::fflush(stdout);
      next_report += 20000;
    }
  }
  return !failed();
}

bool ClusterBench::quiesce(uint64_t cycles) {
  static const std::vector<ProgramOp> empty;
  for (auto& core : cores_) {
    if (core->done()) {
      core->setProgram(&empty);
    }
  }
  uint64_t quiet = 0;
  uint64_t limit = cycle_ + cycles + 20000;
  while (!failed() && quiet < cycles) {
    uint64_t before = l2_->transfers();
    tick();
    bool idle = l2_->idle() && l2_->transfers() == before;
    for (auto& core : cores_) {
      idle = idle && core->done();
    }
    quiet = idle ? quiet + 1 : 0;
    if (cycle_ > limit) {
      fail("cluster traffic did not settle, " + std::to_string(l2_->waitingSnoops()) +
           " snoops wait to be accepted");
    }
  }
  return !failed();
}

bool ClusterBench::sweepAndCheck(const std::set<int>& sets) {
  std::printf("[%s] evicting %zu sets from every core, then checking memory and coherence order\n", name_.c_str(),
              sets.size());
  std::fflush(stdout);
  CoreConfig calm;
  setCoreConfig(calm);
  for (int round = 0; round < kSweepRounds; ++round) {
    sweep_programs_.assign(cores(), {});
    std::vector<const std::vector<ProgramOp>*> programs;
    for (int index = 0; index < cores(); ++index) {
      for (int way = 0; way < kSweepLinesPerSet; ++way) {
        for (int set : sets) {
          // Lines of its own for every core, so that the sweep needs no snoop, and new ones every round
          uint64_t line_number = static_cast<uint64_t>(round * kSweepLinesPerSet + way);
          uint64_t address = kSweepBase + static_cast<uint64_t>(index) * kSweepCoreSpan + line_number * 4096 +
                             static_cast<uint64_t>(set) * 64;
          sweep_programs_[index].push_back(load(index, address));
        }
      }
      programs.push_back(&sweep_programs_[index]);
    }
    if (!run(programs, 400000) || !quiesce(200)) {
      return false;
    }

    // Sweep again while the directory still lists a core as the owner of a test line in the swept sets
    // The tree PLRU is touched only by load hits, so one round can leave a way unchosen. A clean line
    // that left without a Put stays listed too, so the count is only a reason to sweep again.
    size_t listed = 0;
    for (int index = 0; index < cores(); ++index) {
      for (uint64_t line : l2_->ownedLines(index)) {
        uint64_t address = line * kLineBytes;
        bool sweep_line = address >= kSweepBase && address < kSweepBase + kSweepCoreSpan * cores();
        if (!sweep_line && sets.count(static_cast<int>(line % kSetCount)) != 0) {
          ++listed;
        }
      }
    }
    if (listed == 0) {
      break;
    }
    if (round + 1 < kSweepRounds) {
      std::printf("[%s] sweep round %d left %zu owned lines listed in the swept sets, sweeping again\n",
                  name_.c_str(), round + 1, listed);
      std::fflush(stdout);
    }
  }
  checker_.finalImage(l2_->memory());
  checker_.checkOrder();
  collectErrors();
  const auto& stats = checker_.stats();
  std::printf("[%s] checked %lu loads (%lu read another core's store) and %lu stores, %lu memory writes, "
              "%lu snoops (%lu with data)\n",
              name_.c_str(), static_cast<unsigned long>(stats.loads), static_cast<unsigned long>(stats.remote_reads),
              static_cast<unsigned long>(stats.stores), static_cast<unsigned long>(stats.memory_writes),
              static_cast<unsigned long>(stats.snoops), static_cast<unsigned long>(stats.snoop_data));
  std::fflush(stdout);
  return !failed();
}

}  // namespace rdl
