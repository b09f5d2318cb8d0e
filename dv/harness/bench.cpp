// Testbench around one rdl_top instance
#include "bench.h"

#include <cstdio>
#include <sstream>

namespace {

// Where the first assertion of the design stopped
std::string first_stop;

}  // namespace

// Replaces the simulator's $stop handler, so that the run can go on and the test can name the assertion
void vl_stop(const char* filename, int linenum, const char* hier) {
  Verilated::threadContextp()->gotError(true);
  if (first_stop.empty()) {
    first_stop = std::string(filename) + ":" + std::to_string(linenum);
    if (hier != nullptr && hier[0] != '\0') {
      first_stop += std::string(" in ") + hier;
    }
  }
  std::printf("%%Error: %s:%d: Verilog $stop\n", filename, linenum);
  std::fflush(stdout);
}

namespace rdl {

namespace {

constexpr uint64_t kSweepBase = 0xC0000000ull;
constexpr int kSweepLinesPerSet = 16;
constexpr int kSetCount = 64;

std::string hex(uint64_t value) {
  std::ostringstream out;
  out << "0x" << std::hex << value;
  return out.str();
}

}  // namespace

// Raw copy of every output port, to spot paths from inputs to outputs
std::vector<uint32_t> outputWords(Vrdl_top& top) {
  std::vector<uint32_t> words;
  auto add = [&words](const Bits& bits) {
    for (int i = 0; i < (bits.width() + 31) / 32; ++i) {
      words.push_back(bits.words()[i]);
    }
  };
  add(fromPort(top.lsu_core_dispatch_ready_o, 1));
  add(fromPort(top.lsu_core_lq_tail_o, 6));
  add(fromPort(top.lsu_core_sq_tail_o, 6));
  add(fromPort(top.lsu_core_wb_valid_o, kWbSlots));
  add(fromPort(top.lsu_core_wb_o, kWbSlots * Writeback::kWidth));
  add(fromPort(top.lsu_core_retire_status_o, RetireStatus::kWidth));
  add(fromPort(top.lsu_core_csr_valid_o, 1));
  add(fromPort(top.lsu_core_csr_o, CsrResp::kWidth));
  add(fromPort(top.lsu_ptw_req_valid_o, 1));
  add(fromPort(top.lsu_ptw_req_o, WalkReq::kWidth));
  add(fromPort(top.lsu_l2_req_valid_o, 1));
  add(fromPort(top.lsu_l2_req_o, ClusterReq::kWidth));
  add(fromPort(top.lsu_l2_resp_ready_o, 1));
  add(fromPort(top.lsu_l2_snoop_ready_o, 1));
  add(fromPort(top.lsu_l2_sresp_valid_o, 1));
  add(fromPort(top.lsu_l2_sresp_o, ClusterSresp::kWidth));
  return words;
}

Bench::Bench(const std::string& name, uint64_t seed, Memory memory, VerilatedContext* context)
    : name_(name), context_(context), rng_(seed) {
  top_ = std::make_unique<Vrdl_top>(context_, "rdl_top");
  l2_ = std::make_unique<L2Model>(1, memory, seed * 7 + 1);
  ref_ = std::make_unique<RefModel>(memory);
  core_ = std::make_unique<CoreModel>(*ref_, CoreConfig(), seed * 13 + 5);
  core_->setMissProbe([this](uint64_t line) { return open_gets_.count(line) != 0; });
  core_->setLoadPipeProbe([this](uint64_t cycle) { return csr_model_.loadPipeOn(cycle); });

  // Start with reset high so that its first fall is an edge
  top_->clk_i = 0;
  top_->rst_ni = 1;
  applyCore(CoreDrive());
  applyL2(L2Drive());
  top_->eval();
}

Bench::~Bench() { top_->final(); }

void Bench::fail(const std::string& reason) {
  if (failure_.empty()) {
    failure_ = reason.compare(0, 6, "cycle ") == 0 ? reason : "cycle " + std::to_string(cycle_) + ": " + reason;
    std::printf("[%s] error: %s\n", name_.c_str(), failure_.c_str());
  }
}

bool Bench::collectErrors() {
  for (const std::string& text : core_->errors()) {
    fail(text);
  }
  for (const std::string& text : l2_->errors()) {
    fail(text);
  }
  if (walker_ != nullptr) {
    for (const std::string& text : walker_->errors()) {
      fail(text);
    }
  }
  return !failed();
}

CoreSample Bench::sampleCore() const {
  CoreSample sample;
  sample.dispatch_ready = top_->lsu_core_dispatch_ready_o;
  sample.lq_tail = top_->lsu_core_lq_tail_o;
  sample.sq_tail = top_->lsu_core_sq_tail_o;
  Bits wb = fromPort(top_->lsu_core_wb_o, kWbSlots * Writeback::kWidth);
  for (int slot = 0; slot < kWbSlots; ++slot) {
    sample.wb_valid[slot] = (top_->lsu_core_wb_valid_o >> slot) & 1;
    sample.wb[slot] = unpackWriteback(wb.slice(slot * Writeback::kWidth, Writeback::kWidth));
  }
  sample.status = unpackRetireStatus(fromPort(top_->lsu_core_retire_status_o, RetireStatus::kWidth));
  sample.csr_valid = top_->lsu_core_csr_valid_o;
  sample.csr = unpackCsrResp(fromPort(top_->lsu_core_csr_o, CsrResp::kWidth));
  sample.ptw_req_valid = top_->lsu_ptw_req_valid_o;
  return sample;
}

L2Sample Bench::sampleL2() const {
  L2Sample sample;
  sample.req_valid = top_->lsu_l2_req_valid_o;
  sample.req = unpackClusterReq(fromPort(top_->lsu_l2_req_o, ClusterReq::kWidth));
  sample.resp_ready = top_->lsu_l2_resp_ready_o;
  sample.snoop_ready = top_->lsu_l2_snoop_ready_o;
  sample.sresp_valid = top_->lsu_l2_sresp_valid_o;
  sample.sresp = unpackClusterSresp(fromPort(top_->lsu_l2_sresp_o, ClusterSresp::kWidth));
  return sample;
}

void Bench::applyCore(const CoreDrive& drive) {
  top_->core_lsu_dispatch_valid_i = (drive.dispatch_valid[0] ? 1 : 0) | (drive.dispatch_valid[1] ? 2 : 0);
  toPort(top_->core_lsu_dispatch_op_i, packArray(drive.dispatch, 2));
  top_->core_lsu_addr_valid_i = validMask(drive.addr_valid);
  toPort(top_->core_lsu_addr_i, packArray(drive.addr, kAddrSlots));
  top_->core_lsu_data_valid_i = drive.data_valid;
  toPort(top_->core_lsu_data_i, pack(drive.data));
  top_->core_lsu_retire_valid_i = (drive.retire_valid[0] ? 1 : 0) | (drive.retire_valid[1] ? 2 : 0);
  toPort(top_->core_lsu_retire_i, packArray(drive.retire, 2));
  top_->core_lsu_flush_valid_i = drive.flush_valid;
  toPort(top_->core_lsu_flush_i, pack(drive.flush));
  toPort(top_->core_lsu_xlate_ctx_i, pack(drive.xlate));
  top_->core_lsu_csr_valid_i = drive.csr_valid;
  toPort(top_->core_lsu_csr_i, pack(drive.csr));

  // Walker idle: always ready, never answers
  top_->ptw_lsu_req_ready_i = 1;
  top_->ptw_lsu_resp_valid_i = 0;
  toPort(top_->ptw_lsu_resp_i, pack(WalkResp()));
}

void Bench::applyL2(const L2Drive& drive) {
  top_->l2_lsu_req_ready_i = drive.req_ready;
  top_->l2_lsu_resp_valid_i = drive.resp_valid;
  toPort(top_->l2_lsu_resp_i, pack(drive.resp));
  top_->l2_lsu_snoop_valid_i = drive.snoop_valid;
  toPort(top_->l2_lsu_snoop_i, pack(drive.snoop));
  top_->l2_lsu_sresp_ready_i = drive.sresp_ready;
}

void Bench::checkResetOutputs(const char* when) {
  struct Named {
    const char* name;
    bool value;
  };
  const Named outputs[] = {
      {"lsu_core_dispatch_ready_o", top_->lsu_core_dispatch_ready_o != 0},
      {"lsu_core_wb_valid_o", top_->lsu_core_wb_valid_o != 0},
      {"lsu_core_csr_valid_o", top_->lsu_core_csr_valid_o != 0},
      {"lsu_ptw_req_valid_o", top_->lsu_ptw_req_valid_o != 0},
      {"lsu_l2_req_valid_o", top_->lsu_l2_req_valid_o != 0},
      {"lsu_l2_resp_ready_o", top_->lsu_l2_resp_ready_o != 0},
      {"lsu_l2_snoop_ready_o", top_->lsu_l2_snoop_ready_o != 0},
      {"lsu_l2_sresp_valid_o", top_->lsu_l2_sresp_valid_o != 0},
      {"lsu_core_retire_status_o.replay_valid", sampleCore().status.replay_valid},
  };
  for (const Named& output : outputs) {
    if (output.value) {
      resetNote(std::string(output.name) + " high " + when);
    }
  }
}

// Only the reset test fails on these, so that other tests go on to their own checks
void Bench::resetNote(const std::string& text) {
  if (strict_reset_outputs_) {
    fail(text);
  } else if (reset_notes_.insert(text).second) {
    std::printf("[%s] note: %s (checked by reset_outputs)\n", name_.c_str(), text.c_str());
  }
}

// Random values on every input; the design must ignore them under reset
void randomInputs(Vrdl_top& top, std::mt19937_64& rng) {
  auto noise = [&rng](int width) {
    Bits bits(width);
    for (int i = 0; i < width; ++i) {
      bits.setBit(i, rng() & 1);
    }
    return bits;
  };
  top.core_lsu_dispatch_valid_i = rng() & 3;
  toPort(top.core_lsu_dispatch_op_i, noise(2 * DispatchOp::kWidth));
  top.core_lsu_addr_valid_i = rng() & ((1u << kAddrSlots) - 1);
  toPort(top.core_lsu_addr_i, noise(kAddrSlots * AddrIssue::kWidth));
  top.core_lsu_data_valid_i = rng() & 1;
  toPort(top.core_lsu_data_i, noise(DataIssue::kWidth));
  top.core_lsu_retire_valid_i = rng() & 3;
  toPort(top.core_lsu_retire_i, noise(2 * RetireOp::kWidth));
  top.core_lsu_flush_valid_i = rng() & 1;
  toPort(top.core_lsu_flush_i, noise(Flush::kWidth));
  top.core_lsu_csr_valid_i = rng() & 1;
  toPort(top.core_lsu_csr_i, noise(CsrReq::kWidth));
  top.ptw_lsu_resp_valid_i = rng() & 1;
  toPort(top.ptw_lsu_resp_i, noise(WalkResp::kWidth));
  top.l2_lsu_req_ready_i = rng() & 1;
  top.l2_lsu_resp_valid_i = rng() & 1;
  toPort(top.l2_lsu_resp_i, noise(ClusterResp::kWidth));
  top.l2_lsu_snoop_valid_i = rng() & 1;
  toPort(top.l2_lsu_snoop_i, noise(ClusterSnoop::kWidth));
  top.l2_lsu_sresp_ready_i = rng() & 1;
}

void Bench::randomizeInputs() { randomInputs(*top_, rng_); }

void Bench::reset(int cycles) {
  in_reset_ = true;
  top_->rst_ni = 0;
  applyCore(CoreDrive());
  applyL2(L2Drive());
  top_->eval();
  checkResetOutputs("while rst_ni is low");
  for (int i = 0; i < cycles; ++i) {
    if (reset_noise_) {
      randomizeInputs();
      top_->eval();
    }
    context_->timeInc(1);
    top_->clk_i = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk_i = 0;
    top_->eval();
    checkResetOutputs("while rst_ni is low");
    ++cycle_;
  }

  // Models restart, memory behind the L2 stays
  l2_->resetCore(0);
  open_gets_.clear();
  injected_.clear();
  Translator translator = ref_->translator();
  *ref_ = RefModel(l2_->memory());
  ref_->setTranslator(translator);
  core_->reset();
  if (walker_ != nullptr) {
    walker_->reset();
  }
  if (pmp_ != nullptr) {
    pmp_->reset();
  }
  default_pmp_.reset();
  csr_queue_.clear();
  csr_log_.clear();
  csr_model_ = CsrModel();
  csr_model_.pmp = pmp_ != nullptr ? pmp_ : &default_pmp_;
  csr_model_.resetAt(cycle_);
  issue_rules_.reset(core_->lqTail());
  load_pipe_off_since_ = ~0ull;
  applyCore(CoreDrive());
  applyL2(L2Drive());
  top_->rst_ni = 1;
  top_->eval();
  in_reset_ = false;
  reset_grace_ = 1;
  first_ready_cycle_ = 0;
  last_change_cycle_ = cycle_;
  last_l2_progress_ = cycle_;
}

void Bench::checkCsr(const CoreSample& sample) {
  // A response is due exactly two cycles after its request
  CsrRecord* due = nullptr;
  for (CsrRecord& record : csr_log_) {
    if (!record.answered && record.cycle + 2 == cycle_) {
      due = &record;
    }
    if (!record.answered && record.cycle + 2 < cycle_) {
      fail("CSR " + hex(record.req.addr) + " request at cycle " + std::to_string(record.cycle) +
           " got no response two cycles later");
      record.answered = true;
    }
  }
  if (sample.csr_valid) {
    if (due == nullptr) {
      fail("CSR response at cycle " + std::to_string(cycle_) + " without a request two cycles earlier");
    } else {
      due->answered = true;
      due->resp = sample.csr;
      due->resp_cycle = cycle_;
      const CsrResp& expected = due->expected;
      if (sample.csr.error != expected.error || (!expected.error && sample.csr.rdata != expected.rdata)) {
        fail("CSR " + std::string(due->req.write ? "write " : "read ") + hex(due->req.addr) + " answered error " +
             std::to_string(sample.csr.error) + " rdata " + hex(sample.csr.rdata) + ", expected error " +
             std::to_string(expected.error) + " rdata " + hex(expected.rdata));
      }
    }
  }
}

// One line of core-port activity per cycle
void Bench::logPorts(const CoreDrive& drive) const {
  std::ostringstream out;
  out << "[ports " << cycle_ << "] ready " << sample_.dispatch_ready << " ready_index "
      << int(sample_.status.ready_index);
  if (sample_.status.replay_valid) {
    out << " replay lq " << int(sample_.status.replay_index);
  }
  for (int slot = 0; slot < 2; ++slot) {
    if (drive.dispatch_valid[slot]) {
      out << " | disp" << slot << " rob " << int(drive.dispatch[slot].rob_tag)
          << (drive.dispatch[slot].opcode.op == MEM_STORE ? " st" : " ld");
    }
  }
  for (int slot = 0; slot < kAddrSlots; ++slot) {
    if (drive.addr_valid[slot]) {
      out << " | addr" << slot << (drive.addr[slot].target == QUEUE_SQ ? " sq " : " lq ") << int(drive.addr[slot].index)
          << " va " << hex(drive.addr[slot].base + static_cast<uint64_t>(static_cast<int64_t>(
                                                        static_cast<int16_t>(drive.addr[slot].offset << 4) >> 4)));
    }
  }
  if (drive.data_valid) {
    out << " | data sq " << int(drive.data.index);
  }
  for (int slot = 0; slot < kWbSlots; ++slot) {
    if (sample_.wb_valid[slot]) {
      out << " | wb" << slot << " rob " << int(sample_.wb[slot].rob_tag) << (sample_.wb[slot].exception ? " exc " : " ")
          << hex(sample_.wb[slot].data);
    }
  }
  for (int slot = 0; slot < 2; ++slot) {
    if (drive.retire_valid[slot]) {
      out << " | ret" << slot << (drive.retire[slot].lq_valid ? " lq " + std::to_string(drive.retire[slot].lq_index) : "")
          << (drive.retire[slot].sq_valid ? " sq " + std::to_string(drive.retire[slot].sq_index) : "");
    }
  }
  if (drive.flush_valid) {
    out << " | flush lq " << int(drive.flush.lq_index) << " sq " << int(drive.flush.sq_index);
  }
  std::printf("%s\n", out.str().c_str());
}

void Bench::tick() {
  sample_ = sampleCore();
  if (reset_grace_ > 0) {
    checkResetOutputs("in the first cycle after reset");
    --reset_grace_;
  }
  if (sample_.dispatch_ready && first_ready_cycle_ == 0) {
    first_ready_cycle_ = cycle_;
  }
  checkCsr(sample_);
  if (corrupt_wb_) {
    for (int slot = 0; slot < kWbSlots; ++slot) {
      if (sample_.wb_valid[slot] && !sample_.wb[slot].exception && sample_.wb[slot].data != 0) {
        if (drop_wb_) {
          sample_.wb_valid[slot] = false;
        } else {
          sample_.wb[slot].data ^= 1ull << 17;
        }
        corrupt_wb_ = false;
        break;
      }
    }
  }

  // Tails match once dispatch and flush have been idle for two cycles
  if (!in_reset_ && cycle_ >= last_change_cycle_ + 3 &&
      (sample_.lq_tail != core_->lqTail() || sample_.sq_tail != core_->sqTail())) {
    fail("tails lq " + std::to_string(sample_.lq_tail) + " sq " + std::to_string(sample_.sq_tail) +
         " two cycles after the last dispatch or flush (cycle " + std::to_string(last_change_cycle_) +
         "), core has lq " + std::to_string(core_->lqTail()) + " sq " + std::to_string(core_->sqTail()));
  }

  // The ready index never passes the LQ tail, except just after a flush
  uint64_t last_flush = core_->lastFlushCycle();
  bool stale = last_flush != ~0ull && cycle_ <= last_flush + status_grace_;
  int tail_linear = ptrWrap(core_->lqTail(), kLqIndexWidth) * kLqDepth + ptrIndex(core_->lqTail(), kLqIndexWidth);
  int ready_linear = ptrWrap(sample_.status.ready_index, kLqIndexWidth) * kLqDepth +
                     ptrIndex(sample_.status.ready_index, kLqIndexWidth);
  int behind = (tail_linear - ready_linear + 2 * kLqDepth) % (2 * kLqDepth);
  if (!stale && behind > kLqDepth) {
    fail("ready_index " + std::to_string(sample_.status.ready_index) + " is beyond the LQ tail " +
         std::to_string(core_->lqTail()));
  }

  std::vector<uint32_t> before = outputWords(*top_);
  CoreDrive drive = core_->cycle(sample_, cycle_);
  if (drive.dispatch_valid[0] || drive.dispatch_valid[1] || drive.flush_valid) {
    last_change_cycle_ = cycle_;
  }
  std::string broken = issue_rules_.observe(drive, sample_.dispatch_ready);
  if (!broken.empty()) {
    fail("core protocol: " + broken);
  }

  // No load enters pipe 2 while it is off, so slot 2 falls silent once the loads in the pipe are out.
  // The margin of 16 cycles is far longer than a pass through the pipe.
  bool load_pipe = csr_model_.loadPipeOn(cycle_);
  if (load_pipe) {
    load_pipe_off_since_ = ~0ull;
  } else if (load_pipe_off_since_ == ~0ull) {
    load_pipe_off_since_ = cycle_;
  }
  if (sample_.wb_valid[kLoadSlot] && load_pipe_off_since_ != ~0ull && cycle_ >= load_pipe_off_since_ + 16) {
    fail("writeback on slot 2 (rob " + std::to_string(sample_.wb[kLoadSlot].rob_tag) +
         "), the load pipe has been off since cycle " + std::to_string(load_pipe_off_since_));
  }
  if (drive.addr_valid[kLoadSlot]) {
    ++(load_pipe ? slot_two_on_ : slot_two_off_);
  }
  if (csr_queue_.empty() && lsuctl_toggle_ > 0.0 &&
      std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < lsuctl_toggle_) {
    CsrReq req;
    req.write = true;
    req.addr = 0x7C2;
    req.wdata = csr_model_.lsuctl ^ 1;
    csr_queue_.push_back(req);
    ++lsuctl_toggles_;
  }
  // Random CSR accesses alongside memory traffic
  if (csr_queue_.empty() && csr_traffic_ > 0.0 &&
      std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < csr_traffic_) {
    static const uint16_t kAddresses[] = {0x7C0, 0x7C1, 0x3A0, 0x3A2, 0x3B9, 0x7C5, 0x340};
    CsrReq req;
    req.write = rng_() % 2;
    req.addr = kAddresses[rng_() % 7];
    req.wdata = req.addr == 0x7C0 ? rng_() % 4 : rng_() & 0xffffffffull;
    // PMP registers are only read, because a random locked entry would deny the test's own accesses
    if (req.addr == 0x3A0 || req.addr == 0x3A2 || req.addr == 0x3B9) {
      req.write = false;
    }
    csr_queue_.push_back(req);
  }
  if (!csr_queue_.empty()) {
    drive.csr_valid = true;
    drive.csr = csr_queue_.front();
    csr_queue_.pop_front();
    CsrRecord record;
    record.req = drive.csr;
    record.expected = csr_model_.access(drive.csr, cycle_);
    if ((csr_model_.mdpctl & 3) != 0) {
      core_->notePredictedMode();
    }
    record.cycle = cycle_;
    csr_log_.push_back(record);
  }
  L2Drive l2_drive = l2_->drive(0, cycle_);

  // Show the next injected snoop, and take the answers to injected snoops off the port
  InjectedSnoop* shown = nullptr;
  InjectedSnoop* answering = nullptr;
  for (InjectedSnoop& record : injected_) {
    if (!record.accepted && shown == nullptr && !l2_drive.snoop_valid) {
      shown = &record;
    }
    bool complete = record.answered && (record.answer.op != SRESP_SNOOP_ACK_DATA || record.beats == 2);
    if (record.accepted && !complete && answering == nullptr) {
      answering = &record;
    }
  }
  if (shown != nullptr) {
    l2_drive.snoop_valid = true;
    l2_drive.snoop = shown->snoop;
  }
  ClusterSresp port_sresp = unpackClusterSresp(fromPort(top_->lsu_l2_sresp_o, ClusterSresp::kWidth));
  bool answer_taken = answering != nullptr && top_->lsu_l2_sresp_valid_o && port_sresp.op != SRESP_GRANT_ACK;
  if (answer_taken) {
    l2_drive.sresp_ready = true;
  }
  if (cycle_ >= log_from_ && cycle_ <= log_to_) {
    logPorts(drive);
  }
  applyCore(drive);
  applyL2(l2_drive);
  WalkerDrive walker_drive;
  if (walker_ != nullptr) {
    walker_drive = walker_->drive(cycle_);
    top_->ptw_lsu_req_ready_i = walker_drive.req_ready;
    top_->ptw_lsu_resp_valid_i = walker_drive.resp_valid;
    toPort(top_->ptw_lsu_resp_i, pack(walker_drive.resp));
  }
  top_->eval();
  if (outputWords(*top_) != before) {
    fail("an output changed with this cycle's inputs (ports must be registered)");
  }

  // Requests that may end the LR reservation
  L2Sample l2_sample = sampleL2();
  if (shown != nullptr && l2_sample.snoop_ready) {
    shown->accepted = true;
    shown->accepted_cycle = cycle_;
  }
  if (answer_taken) {
    if (!answering->answered) {
      answering->answered = true;
      answering->answer_cycle = cycle_;
      answering->answer = port_sresp;
    }
    ++answering->beats;
    l2_sample.sresp_valid = false;
    bool last_beat = answering->answer.op != SRESP_SNOOP_ACK_DATA || answering->beats == 2;
    if (last_beat && answering->snoop.op == SNOOP_INV) {
      l2_->noteInvalidation(0, answering->snoop.line_addr, cycle_);
    }
  }
  if (l2_sample.req_valid && l2_drive.req_ready) {
    ref_->noteLineRequest(l2_sample.req.op, l2_sample.req.holds_shared, l2_sample.req.line_addr);
  }
  if (l2_sample.req_valid && l2_drive.req_ready && l2_sample.req.op != REQ_PUT_M) {
    open_gets_.insert(l2_sample.req.line_addr);
  }
  if (l2_sample.sresp_valid && l2_drive.sresp_ready && l2_sample.sresp.op == SRESP_GRANT_ACK) {
    open_gets_.erase(l2_sample.sresp.line_addr);
  }
  l2_->edge(0, l2_sample, cycle_);
  l2_->endCycle(cycle_);
  if (walker_ != nullptr) {
    walker_->edge(top_->lsu_ptw_req_valid_o, unpackWalkReq(fromPort(top_->lsu_ptw_req_o, WalkReq::kWidth)),
                  walker_drive, cycle_);
    if (walker_->walks() != last_walks_) {
      last_walks_ = walker_->walks();
      last_l2_progress_ = cycle_;
    }
  }

  context_->timeInc(1);
  top_->clk_i = 1;
  top_->eval();
  context_->timeInc(1);
  top_->clk_i = 0;
  top_->eval();
  ++cycle_;

  if (context_->gotError() && !assert_seen_) {
    assert_seen_ = true;
    if (stop_on_assert_) {
      fail("assertion failed in the design at cycle " + std::to_string(cycle_) + " (" + first_stop + ")");
    } else {
      std::printf("[%s] assertion failed in the design at cycle %lu, going on\n", name_.c_str(),
                  static_cast<unsigned long>(cycle_));
    }
  }
  if (l2_->transfers() != last_l2_transfers_) {
    last_l2_transfers_ = l2_->transfers();
    last_l2_progress_ = cycle_;
  }
  uint64_t progress = std::max(core_->lastProgress(), last_l2_progress_);
  if (!core_->done() && cycle_ > progress + watchdog_) {
    fail("watchdog: no dispatch, writeback, retire or cluster transfer for " + std::to_string(watchdog_) +
         " cycles (" + std::to_string(core_->stats().dispatched) + " ops dispatched, " +
         std::to_string(core_->stats().loads_retired + core_->stats().stores_retired) + " retired; " + core_->oldestState() + "; ready_index " + std::to_string(sample_.status.ready_index) +
         ", LSU tails lq " + std::to_string(sample_.lq_tail) + " sq " + std::to_string(sample_.sq_tail) + ")");
  }
  collectErrors();
}

bool Bench::runProgram(const std::vector<ProgramOp>& program, uint64_t max_cycles,
                       const std::vector<CoreInsn>* insns) {
  noteTouched(program);
  core_->setProgram(&program, insns);
  collectErrors();
  uint64_t start = cycle_;
  uint64_t next_report = cycle_ + 20000;
  while (!core_->done() && !failed()) {
    tick();
    if (cycle_ - start > max_cycles) {
      fail("cycle limit of " + std::to_string(max_cycles) + " reached");
    }
    if (cycle_ >= next_report) {
      const auto& stats = core_->stats();
      std::printf("[%s] cycle %lu: %lu dispatched, %lu loads and %lu stores retired, %lu flushes\n", name_.c_str(),
                  static_cast<unsigned long>(cycle_), static_cast<unsigned long>(stats.dispatched),
                  static_cast<unsigned long>(stats.loads_retired), static_cast<unsigned long>(stats.stores_retired),
                  static_cast<unsigned long>(stats.flushes));
      std::fflush(stdout);
      next_report += 20000;
    }
  }
  return !failed();
}

bool Bench::idleFor(uint64_t cycles) {
  static const std::vector<ProgramOp> empty;
  core_->setProgram(&empty);
  uint64_t quiet = 0;
  uint64_t limit = cycle_ + cycles + 20000;
  while (!failed() && (quiet < cycles || !l2_->idle())) {
    uint64_t before = l2_->transfers();
    tick();
    quiet = l2_->transfers() == before ? quiet + 1 : 0;
    if (cycle_ > limit) {
      fail("cluster traffic did not settle while idle");
    }
  }
  return !failed();
}

// Touched doublewords are kept by physical address, so that the read-back can run without translation
void Bench::noteTouched(const std::vector<ProgramOp>& program) {
  for (const ProgramOp& op : program) {
    if (op.hasAddr() && op.atomic != kSfence && !core_->faultOf(op).exception) {
      touched_.insert(ref_->physical(op.vaddr()) & ~7ull);
      touched_.insert(ref_->physical(op.vaddr() + static_cast<uint64_t>(op.size) - 1) & ~7ull);
    }
  }
}

bool Bench::checkTails() {
  const CoreSample sample = sampleCore();
  if (sample.lq_tail != core_->lqTail() || sample.sq_tail != core_->sqTail()) {
    fail("idle tails lq " + std::to_string(sample.lq_tail) + " sq " + std::to_string(sample.sq_tail) +
         ", core has lq " + std::to_string(core_->lqTail()) + " sq " + std::to_string(core_->sqTail()));
  }
  return !failed();
}

bool Bench::readBack(uint64_t max_cycles) {
  std::printf("[%s] reading back %zu doublewords\n", name_.c_str(), touched_.size());
  std::set<uint64_t> addresses = touched_;
  extra_program_.clear();
  int64_t seq = 0;
  for (uint64_t address : addresses) {
    ProgramOp op;
    op.seq = seq++;
    op.pc = 0x1000;
    op.base = address;
    op.size = 8;
    extra_program_.push_back(op);
  }
  if (!runProgram(extra_program_, max_cycles)) {
    return false;
  }
  return idleFor(64) && checkTails();
}

bool Bench::sweepAndCompare(uint64_t max_cycles) {
  std::printf("[%s] evicting every line, then comparing the L2 memory\n", name_.c_str());
  extra_program_.clear();
  int64_t seq = 0;
  for (int way = 0; way < kSweepLinesPerSet; ++way) {
    for (int set = 0; set < kSetCount; ++set) {
      ProgramOp op;
      op.seq = seq++;
      op.pc = 0x2000;
      op.base = kSweepBase + static_cast<uint64_t>(way) * 4096 + static_cast<uint64_t>(set) * 64;
      op.size = 8;
      extra_program_.push_back(op);
    }
  }
  core_->setProgram(&extra_program_);
  uint64_t start = cycle_;
  while (!core_->done() && !failed()) {
    tick();
    if (cycle_ - start > max_cycles) {
      fail("cycle limit reached in the eviction sweep");
    }
  }
  if (failed() || !idleFor(200)) {
    return false;
  }
  return compareMemory();
}

void Bench::clearFailure() {
  failure_.clear();
  core_->clearErrors();
  l2_->clearErrors();
  if (walker_ != nullptr) {
    walker_->clearErrors();
  }
}

bool Bench::compareMemory() {
  int mismatches = 0;
  for (const auto& entry : ref_->memory().written()) {
    uint8_t held = l2_->memory().read(entry.first);
    if (held != entry.second) {
      if (mismatches < 4) {
        fail("after eviction the L2 holds " + hex(held) + " at " + hex(entry.first) + ", program order gives " +
             hex(entry.second));
      }
      ++mismatches;
    }
  }
  std::printf("[%s] %zu written bytes compared, %d differ\n", name_.c_str(), ref_->memory().written().size(),
              mismatches);
  return !failed();
}

}  // namespace rdl
