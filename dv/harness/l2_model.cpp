// Inclusive L2 directory model
#include "l2_model.h"

#include <sstream>

namespace rdl {

namespace {

std::string hex(uint64_t value) {
  std::ostringstream out;
  out << "0x" << std::hex << value;
  return out.str();
}

bool sameReq(const ClusterReq& a, const ClusterReq& b) {
  return a.op == b.op && a.holds_shared == b.holds_shared && a.txn_id == b.txn_id && a.line_addr == b.line_addr &&
         a.beat == b.beat && a.data == b.data;
}

bool sameSresp(const ClusterSresp& a, const ClusterSresp& b) {
  return a.op == b.op && a.txn_id == b.txn_id && a.line_addr == b.line_addr && a.beat == b.beat && a.data == b.data;
}

}  // namespace

L2Model::L2Model(int cores, Memory memory, uint64_t seed)
    : cores_(cores), memory_(std::move(memory)), rng_(seed), core_state_(cores), last_drive_(cores) {}

void L2Model::error(uint64_t cycle, const std::string& text) {
  std::ostringstream out;
  out << "cycle " << cycle << ": L2: " << text;
  errors_.push_back(out.str());
}

bool L2Model::chance(double probability) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability;
}

uint64_t L2Model::delay() {
  return std::uniform_int_distribution<int>(config_.min_delay, config_.max_delay)(rng_);
}

L2Drive L2Model::drive(int core, uint64_t cycle) {
  CoreState& state = core_state_[core];
  L2Drive out;
  out.req_ready = chance(config_.req_ready_prob);
  out.sresp_ready = chance(config_.sresp_ready_prob);

  // Continue the message in progress, else pick any ready one
  if (state.current < 0 && !chance(config_.resp_stall_prob)) {
    std::vector<int> ready;
    for (size_t i = 0; i < state.responses.size(); ++i) {
      if (state.responses[i].ready_cycle <= cycle) {
        ready.push_back(static_cast<int>(i));
      }
    }
    if (!ready.empty()) {
      state.current = ready[std::uniform_int_distribution<size_t>(0, ready.size() - 1)(rng_)];
    }
  }
  if (state.current >= 0) {
    // A beat once shown stays valid until taken
    const Message& message = state.responses[state.current];
    bool shown_before = last_drive_[core].resp_valid;
    if (shown_before || !chance(config_.resp_stall_prob)) {
      out.resp_valid = true;
      out.resp = message.beats[message.sent];
    }
  }

  // Snoops, held valid once shown
  if (!state.snoops.empty() && state.snoops.front().ready_cycle <= cycle &&
      (last_drive_[core].snoop_valid || !chance(config_.snoop_stall_prob))) {
    out.snoop_valid = true;
    out.snoop = state.snoops.front().snoop;
  }

  last_drive_[core] = out;
  return out;
}

void L2Model::edge(int core, const L2Sample& sample, uint64_t cycle) {
  CoreState& state = core_state_[core];
  const L2Drive& drive = last_drive_[core];

  // Request channel: held until taken
  if (state.req_hold && (!sample.req_valid || !sameReq(sample.req, state.req_held))) {
    error(cycle, "request withdrawn or changed while not ready");
  }

  // A GetM first offered after a SNOOP_INV took its line holds no S copy
  bool first_offer = sample.req_valid && !state.req_hold;
  auto invalidated = state.invalidated.find(sample.req.line_addr);
  if (first_offer && sample.req.op == REQ_GET_M && invalidated != state.invalidated.end() &&
      invalidated->second < cycle) {
    ++getm_after_inv_count_;
    if (sample.req.holds_shared) {
      ++shared_after_inv_count_;
      error(cycle, "GetM for line " + hex(sample.req.line_addr) + " first offered with holds_shared set, after the "
                   "SNOOP_INV of the line was answered in cycle " + std::to_string(invalidated->second));
    }
  }
  state.req_hold = sample.req_valid && !drive.req_ready;
  state.req_held = sample.req;
  if (sample.req_valid && drive.req_ready) {
    ++transfers_;
    accept(core, sample.req, cycle);
  }

  // Response channel
  if (drive.resp_valid && sample.resp_ready) {
    ++transfers_;
    Message& message = state.responses[state.current];
    ++message.sent;
    if (message.sent == message.beats.size()) {
      const ClusterResp& last = message.beats.back();
      if (last.op == RESP_PUT_ACK) {
        state.puts.erase(last.txn_id);
      } else {
        auto it = state.grants.find(last.txn_id);
        if (it != state.grants.end()) {
          for (Grant& pending : it->second) {
            if (!pending.fully_sent) {
              pending.fully_sent = true;
              break;
            }
          }
        }
      }
      state.responses.erase(state.responses.begin() + state.current);
      state.current = -1;
    }
  }

  // Snoop channel
  if (drive.snoop_valid && sample.snoop_ready) {
    ++transfers_;
    state.snoops_out[drive.snoop.line_addr]++;
    state.snoop_ops[drive.snoop.line_addr].push_back(drive.snoop.op);
    state.snoops.pop_front();
  }

  // Snoop response channel: held until taken
  if (state.sresp_hold && (!sample.sresp_valid || !sameSresp(sample.sresp, state.sresp_held))) {
    error(cycle, "snoop response withdrawn or changed while not ready");
  }
  state.sresp_hold = sample.sresp_valid && !drive.sresp_ready;
  state.sresp_held = sample.sresp;
  if (sample.sresp_valid && drive.sresp_ready) {
    ++transfers_;
    acceptSresp(core, sample.sresp, cycle);
  }
}

void L2Model::accept(int core, const ClusterReq& req, uint64_t cycle) {
  CoreState& state = core_state_[core];

  // Second beat of a PutM
  if (state.put_open) {
    if (req.op != REQ_PUT_M || req.beat != 1 || req.txn_id != state.put.txn_id || req.line_addr != state.put.line) {
      error(cycle, "PutM beat 1 expected right after beat 0 (txn " + std::to_string(state.put.txn_id) + ")");
      state.put_open = false;
      return;
    }
    std::copy(req.data.begin(), req.data.end(), state.put.data.begin() + kBeatBytes);
    state.put_open = false;
    state.puts[req.txn_id] = req.line_addr;
    lines_[req.line_addr].waiting.push_back(state.put);
    ++put_count_;
    return;
  }

  if (req.op == REQ_PUT_M) {
    if (req.txn_id < kTxnVictimBase || req.txn_id > kTxnVictimBase + 1) {
      error(cycle, "PutM with txn_id " + std::to_string(req.txn_id) + " outside 8..9");
    }
    if (req.beat != 0) {
      error(cycle, "PutM starts with beat 1");
      return;
    }
    if (state.puts.count(req.txn_id) != 0) {
      error(cycle, "PutM txn_id " + std::to_string(req.txn_id) + " reused before its PutAck");
    }
    state.put = Txn();
    state.put.core = core;
    state.put.kind = Kind::kPutM;
    state.put.txn_id = req.txn_id;
    state.put.line = req.line_addr;
    std::copy(req.data.begin(), req.data.end(), state.put.data.begin());
    state.put_open = true;
    return;
  }

  if (req.op != REQ_GET_S && req.op != REQ_GET_M) {
    error(cycle, "request with unknown op " + std::to_string(req.op));
    return;
  }
  if (req.txn_id >= kTxnVictimBase) {
    error(cycle, "Get with txn_id " + std::to_string(req.txn_id) + " outside 0..7");
  }
  // A txn_id whose grant has arrived may come back while its GrantAck still waits
  for (const Grant& pending : state.grants[req.txn_id]) {
    if (!pending.fully_sent) {
      error(cycle, "Get txn_id " + std::to_string(req.txn_id) + " reused before its grant was delivered");
    } else {
      ++early_reuse_count_;
    }
  }
  for (const auto& entry : state.grants) {
    for (const Grant& pending : entry.second) {
      if (pending.line == req.line_addr && !pending.fully_sent) {
        error(cycle, "second Get for line " + hex(req.line_addr) + " while one is outstanding");
      }
    }
  }
  for (const auto& entry : state.puts) {
    if (entry.second == req.line_addr) {
      error(cycle, "Get for line " + hex(req.line_addr) + " before the PutAck of its PutM");
    }
  }
  if (state.put_open) {
    error(cycle, "request between the two PutM beats");
  }
  Txn txn;
  txn.core = core;
  txn.kind = req.op == REQ_GET_S ? Kind::kGetS : Kind::kGetM;
  txn.txn_id = req.txn_id;
  txn.line = req.line_addr;
  txn.holds_shared = req.holds_shared;
  if (txn.kind == Kind::kGetS && req.holds_shared) {
    error(cycle, "GetS with holds_shared set");
  }
  state.grants[req.txn_id].push_back(Grant{req.line_addr, false, false, req.op == REQ_GET_M});
  upgrade_count_ += req.op == REQ_GET_M && req.holds_shared ? 1 : 0;
  lines_[req.line_addr].waiting.push_back(txn);
  ++get_count_;
}

void L2Model::acceptSresp(int core, const ClusterSresp& sresp, uint64_t cycle) {
  CoreState& state = core_state_[core];
  if (sresp.op == SRESP_GRANT_ACK) {
    auto it = state.grants.find(sresp.txn_id);
    if (it == state.grants.end() || it->second.empty() || !it->second.front().fully_sent) {
      error(cycle, "GrantAck txn " + std::to_string(sresp.txn_id) + " without a completed grant");
      return;
    }
    Grant pending = it->second.front();
    it->second.pop_front();
    if (it->second.empty()) {
      state.grants.erase(it);
    }
    if (pending.line != sresp.line_addr) {
      error(cycle, "GrantAck txn " + std::to_string(sresp.txn_id) + " names line " + hex(sresp.line_addr) +
                       ", grant was for " + hex(pending.line));
    }
    lines_[pending.line].busy = false;
    return;
  }

  if (sresp.op != SRESP_SNOOP_ACK && sresp.op != SRESP_SNOOP_ACK_DATA) {
    error(cycle, "snoop response with unknown op " + std::to_string(sresp.op));
    return;
  }
  auto it = state.snoops_out.find(sresp.line_addr);
  if (it == state.snoops_out.end()) {
    error(cycle, "snoop response for line " + hex(sresp.line_addr) + " that was not snooped");
    return;
  }
  // Memory takes the data of an owner only; a listed sharer must send what memory holds
  bool owner = state.snooped_owner[sresp.line_addr];
  if (sresp.op == SRESP_SNOOP_ACK_DATA) {
    if (sresp.beat == 0 && state.snoop_beat_open) {
      error(cycle, "SnpAckData beat 0 again before beat 1 for line " + hex(sresp.line_addr));
    }
    if (sresp.beat == 1 && !state.snoop_beat_open) {
      error(cycle, "SnpAckData beat 1 without beat 0 for line " + hex(sresp.line_addr));
    }
    state.snoop_beat_open = sresp.beat == 0;

    // Keep beat 0 until beat 1 arrives, so that a reset of the core between the beats leaves memory whole
    if (sresp.beat == 0) {
      state.snoop_beat0 = sresp.data;
      return;
    }
    for (int i = 0; i < kLineBytes; ++i) {
      uint64_t address = sresp.line_addr * kLineBytes + i;
      uint8_t byte = i < kBeatBytes ? state.snoop_beat0[i] : sresp.data[i - kBeatBytes];
      if (owner) {
        memory_.write(address, byte);
      } else if (memory_.read(address) != byte) {
        error(cycle, "SnpAckData from a sharer differs from memory at " + hex(address));
        break;
      }
    }
    ++snoop_data_count_;
    if (owner && write_hook_) {
      write_hook_(core, sresp.line_addr, true, cycle);
    }
  } else if (state.snoop_beat_open) {
    error(cycle, "snoop response between the two SnpAckData beats");
  }
  std::deque<uint8_t>& ops = state.snoop_ops[sresp.line_addr];
  if (!ops.empty()) {
    if (ops.front() == SNOOP_INV) {
      state.invalidated[sresp.line_addr] = cycle;
    }
    ops.pop_front();
  }
  if (ops.empty()) {
    state.snoop_ops.erase(sresp.line_addr);
  }
  if (--it->second == 0) {
    state.snoops_out.erase(it);
    state.snooped_owner.erase(sresp.line_addr);
  }
  snoopDone(lines_[sresp.line_addr], cycle);
}

void L2Model::snoopDone(LineState& line_state, uint64_t cycle) {
  if (!line_state.busy || line_state.active.snoops_pending == 0 || --line_state.active.snoops_pending > 0) {
    return;
  }
  if (line_state.active.cancelled) {
    line_state.busy = false;
  } else {
    grant(line_state, cycle);
  }
}

void L2Model::start(LineState& line_state, uint64_t cycle) {
  Txn txn = line_state.waiting.front();
  line_state.waiting.pop_front();
  uint32_t bit = 1u << txn.core;

  if (txn.kind == Kind::kPutM) {
    if (line_state.owner == txn.core) {
      for (int i = 0; i < kLineBytes; ++i) {
        memory_.write(txn.line * kLineBytes + i, txn.data[i]);
      }
      line_state.owner = -1;
      line_state.sharers &= ~bit;
      if (write_hook_) {
        write_hook_(txn.core, txn.line, false, cycle);
      }
    } else if (cores_ == 1 && !phantom_used_) {
      error(cycle, "PutM for line " + hex(txn.line) + " that the core does not own");
    } else {
      ++stale_put_count_;
    }
    ClusterResp ack;
    ack.op = RESP_PUT_ACK;
    ack.txn_id = txn.txn_id;
    Message message;
    message.beats = {ack};
    message.ready_cycle = cycle + (config_.grants_before_put_acks
                                       ? std::uniform_int_distribution<int>(config_.put_ack_min_delay,
                                                                            config_.put_ack_max_delay)(rng_)
                                       : delay());
    core_state_[txn.core].responses.push_back(message);
    return;
  }

  // Take other copies away first
  line_state.busy = true;
  line_state.active = txn;
  int snoops = 0;
  for (int other = 0; other < cores_; ++other) {
    if (other == txn.core) {
      continue;
    }
    bool holds = (line_state.sharers >> other) & 1;
    bool owns = line_state.owner == other;
    if ((txn.kind == Kind::kGetM && holds) || owns) {
      SnoopMessage message;
      message.snoop.op = txn.kind == Kind::kGetM ? SNOOP_INV : SNOOP_SHARED;
      message.snoop.line_addr = txn.line;
      message.ready_cycle = cycle + delay();
      core_state_[other].snoops.push_back(message);
      core_state_[other].snooped_owner[txn.line] = core_state_[other].snooped_owner[txn.line] || owns;
      ++snoops;
      ++snoop_count_;
      if (txn.kind == Kind::kGetM) {
        line_state.sharers &= ~(1u << other);
      }
      if (owns) {
        line_state.owner = -1;
      }
    }
  }
  line_state.active.snoops_pending = snoops;
  if (snoops == 0) {
    grant(line_state, cycle);
  }
}

void L2Model::grant(LineState& line_state, uint64_t cycle) {
  const Txn& txn = line_state.active;
  uint32_t bit = 1u << txn.core;

  // The phantom writes through and keeps no copy
  if (txn.core == cores_) {
    memory_.writeDouble(txn.store_address, txn.store_value);
    line_state.sharers = 0;
    line_state.owner = -1;
    line_state.busy = false;
    if (write_hook_) {
      write_hook_(txn.core, txn.line, false, cycle);
    }
    return;
  }
  uint8_t op = RESP_GRANT_M;
  bool with_data = true;
  core_state_[txn.core].invalidated.erase(txn.line);

  if (txn.kind == Kind::kGetS) {
    bool shared = (line_state.sharers & ~bit) != 0 || chance(config_.grant_shared_prob);
    op = shared ? RESP_GRANT_S : RESP_GRANT_E;
    line_state.sharers |= bit;
    line_state.owner = shared ? -1 : txn.core;
  } else {
    bool listed = (line_state.sharers & bit) != 0 && line_state.owner != txn.core;
    if (txn.holds_shared && listed && chance(config_.grant_clean_prob)) {
      op = RESP_GRANT_M_CLEAN;
      with_data = false;
      ++clean_grant_count_;
    }
    line_state.sharers = bit;
    line_state.owner = txn.core;
  }

  // One writable copy per line
  if (line_state.owner >= 0 && line_state.sharers != (1u << line_state.owner)) {
    error(cycle, "line " + hex(txn.line) + " writable at one core while listed at another");
  }

  std::vector<ClusterResp> beats;
  int count = with_data ? 2 : 1;
  for (int beat = 0; beat < count; ++beat) {
    ClusterResp resp;
    resp.op = op;
    resp.txn_id = txn.txn_id;
    resp.beat = static_cast<uint8_t>(beat);
    if (with_data) {
      for (int i = 0; i < kBeatBytes; ++i) {
        resp.data[i] = memory_.read(txn.line * kLineBytes + beat * kBeatBytes + i);
      }
    }
    beats.push_back(resp);
  }
  queueResponse(txn.core, beats, cycle, txn.line);
}

void L2Model::queueResponse(int core, std::vector<ClusterResp> beats, uint64_t cycle, uint64_t line) {
  Message message;
  message.beats = std::move(beats);
  message.ready_cycle = cycle + delay();
  auto slow = line_delay_.find(line);
  if (slow != line_delay_.end()) {
    message.ready_cycle += slow->second;
  }
  core_state_[core].responses.push_back(message);
}

void L2Model::phantomStore(uint64_t address, uint64_t value) {
  Txn txn;
  txn.core = cores_;
  txn.kind = Kind::kGetM;
  txn.line = address / kLineBytes;
  txn.store_address = address & ~7ull;
  txn.store_value = value;
  lines_[txn.line].waiting.push_back(txn);
  phantom_used_ = true;
}

void L2Model::endCycle(uint64_t cycle) {
  for (auto& entry : lines_) {
    LineState& line_state = entry.second;
    while (!line_state.busy && !line_state.waiting.empty()) {
      start(line_state, cycle);
    }
  }
}

void L2Model::resetCore(int core, uint64_t cycle) {
  CoreState& state = core_state_[core];

  // Snoops to this core count as answered, without data, so the requests behind them go on
  std::map<uint64_t, int> unanswered = state.snoops_out;
  for (const SnoopMessage& message : state.snoops) {
    ++unanswered[message.snoop.line_addr];
  }
  state = CoreState();
  last_drive_[core] = L2Drive();
  uint32_t bit = 1u << core;
  for (auto& entry : lines_) {
    LineState& line_state = entry.second;
    line_state.sharers &= ~bit;
    if (line_state.owner == core) {
      line_state.owner = -1;
    }
    std::deque<Txn> kept;
    for (const Txn& txn : line_state.waiting) {
      if (txn.core != core) {
        kept.push_back(txn);
      }
    }
    line_state.waiting = kept;

    // A request of this core still waiting for snoops ends when they are answered, without a grant
    if (line_state.busy && line_state.active.core == core) {
      line_state.active.cancelled = true;
      if (line_state.active.snoops_pending == 0) {
        line_state.busy = false;
      }
    }
  }
  for (const auto& entry : unanswered) {
    for (int n = 0; n < entry.second; ++n) {
      ++dropped_snoop_count_;
      snoopDone(lines_[entry.first], cycle);
    }
  }
}

size_t L2Model::openGets(int core, bool exclusive_only) const {
  size_t count = 0;
  for (const auto& entry : core_state_[core].grants) {
    for (const Grant& pending : entry.second) {
      count += !pending.fully_sent && (pending.exclusive || !exclusive_only) ? 1 : 0;
    }
  }
  return count;
}

size_t L2Model::openSnoops(int core) const {
  size_t count = core_state_[core].snoops.size();
  for (const auto& entry : core_state_[core].snoops_out) {
    count += static_cast<size_t>(entry.second);
  }
  return count;
}

bool L2Model::owns(int core, uint64_t line) const {
  auto it = lines_.find(line);
  return it != lines_.end() && it->second.owner == core;
}

std::vector<uint64_t> L2Model::ownedLines(int core) const {
  std::vector<uint64_t> owned;
  for (const auto& entry : lines_) {
    if (entry.second.owner == core) {
      owned.push_back(entry.first);
    }
  }
  return owned;
}

bool L2Model::idle() const {
  for (const CoreState& state : core_state_) {
    if (!state.responses.empty() || !state.puts.empty() || state.put_open || !state.snoops.empty() ||
        !state.snoops_out.empty()) {
      return false;
    }
    for (const auto& entry : state.grants) {
      if (!entry.second.empty()) {
        return false;
      }
    }
  }
  for (const auto& entry : lines_) {
    if (entry.second.busy || !entry.second.waiting.empty()) {
      return false;
    }
  }
  return true;
}

size_t L2Model::waitingSnoops() const {
  size_t count = 0;
  for (const CoreState& state : core_state_) {
    count += state.snoops.size();
  }
  return count;
}

}  // namespace rdl
