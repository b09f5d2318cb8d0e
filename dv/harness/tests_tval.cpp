// tval of out-of-range accesses that waited in their entries
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "pipe2_rig.h"
#include "tests.h"
#include "xlate_env.h"

namespace rdl {

namespace {

constexpr uint64_t kDataVa = 0x0000000400000000ull;
constexpr uint64_t kDataPa = 0x00000000b0000000ull;
constexpr uint64_t kSplitPaSv48 = 0x00000000b0400000ull;
constexpr uint64_t kSplitPaSv39 = 0x00000000b0401000ull;
constexpr uint16_t kAsidSv48 = 1;
constexpr uint16_t kAsidSv39 = 2;
constexpr uint64_t kVpnMask = (1ull << 36) - 1;

// What the faulting access waits behind when its operand is issued
enum Wait { kAlone, kBehindFence, kBehindSfence, kBehindAmo, kPipeOff };

const char* waitName(Wait wait) {
  switch (wait) {
    case kBehindFence:
      return "behind a committed fence w,r";
    case kBehindSfence:
      return "behind an sfence.vma";
    case kBehindAmo:
      return "behind a committed amo";
    case kPipeOff:
      return "with the load pipe off";
    default:
      return "alone";
  }
}

struct Shape {
  Wait wait;
  bool is_store;
  int slot;
};

// The interface does not say whether a store waits in its entry behind a committed atomic, so
// either value of the rule is accepted there
bool waitKnown(Wait wait) { return wait != kBehindAmo; }

const Shape kShapes[] = {
    {kAlone, false, 0},        {kAlone, false, 1},        {kAlone, false, 2},       {kAlone, true, 0},
    {kAlone, true, 1},         {kBehindFence, false, 0},  {kBehindFence, false, 1}, {kBehindFence, false, 2},
    {kBehindSfence, true, 0},  {kBehindSfence, true, 1},  {kBehindAmo, true, 0},    {kBehindAmo, true, 1},
    {kPipeOff, false, 2},
};

// One faulting address with the two values the rule allows, written out by hand from the rule
struct Address {
  const char* what;
  uint64_t va;
  uint64_t exact;  // VA of the faulting part
  uint64_t kept;   // after waiting in the entry
  bool out_of_range;  // of the access address, which a split's part 1 may leave
  uint64_t part0_page;  // in-range page of the first part of a split access, or 0
};

// Bare: VA bits 63:40 must be clear. The kept value has bits 63:48 set.
const Address kBare[] = {
    {"upper bits not all ones", 0xcf27000080000be0ull, 0xcf27000080000be0ull, 0xffff000080000be0ull, true, 0},
    {"upper bits all ones", 0xffff000080000be0ull, 0xffff000080000be0ull, 0xffff000080000be0ull, true, 0},
    {"split, part 1 at 2^40", 0x000000fffffffffcull, 0x0000010000000000ull, 0x0000010000000000ull, false,
     0x000000fffffff000ull},
};

// Sv48: VA bits 63:47 must be equal. The kept value has bits 63:48 set to the inverse of bit 47.
const Address kSv48[] = {
    {"upper bits not the inverse of bit 47", 0x123480006999b8f0ull, 0x123480006999b8f0ull, 0x000080006999b8f0ull, true,
     0},
    {"upper bits the inverse of bit 47 (set)", 0x000080006999b8f0ull, 0x000080006999b8f0ull, 0x000080006999b8f0ull,
     true, 0},
    {"upper bits the inverse of bit 47 (clear)", 0xffff7fff00001238ull, 0xffff7fff00001238ull, 0xffff7fff00001238ull,
     true, 0},
    {"split, part 1 at 2^47", 0x00007ffffffffffcull, 0x0000800000000000ull, 0x0000800000000000ull, false,
     0x00007ffffffff000ull},
    {"canonical and unmapped", 0xffff800000001238ull, 0xffff800000001238ull, 0xffff800000001238ull, false, 0},
};

// Sv39: VA bits 63:38 must be equal. The kept value has bits 63:48 set to the inverse of bit 47.
const Address kSv39[] = {
    {"upper bits not the inverse of bit 47", 0x00c0004012345670ull, 0x00c0004012345670ull, 0xffff004012345670ull, true,
     0},
    {"upper bits the inverse of bit 47 (clear)", 0xffff004012345670ull, 0xffff004012345670ull, 0xffff004012345670ull,
     true, 0},
    {"upper bits the inverse of bit 47 (set)", 0x000080006999b8f0ull, 0x000080006999b8f0ull, 0x000080006999b8f0ull,
     true, 0},
    {"split, part 1 at 2^38", 0x0000003ffffffffcull, 0x0000004000000000ull, 0x0000004000000000ull, false,
     0x0000003ffffff000ull},
    {"canonical and unmapped", 0xffffffc000001238ull, 0xffffffc000001238ull, 0xffffffc000001238ull, false, 0},
};

struct Space {
  const char* name;
  uint8_t priv;
  uint8_t mode;
  uint16_t asid;
  const Address* addresses;
  size_t count;
};

uint64_t vpnOf(uint64_t va) { return (va >> kPageShift) & kVpnMask; }

// Fresh lines of the data page, spread over the sets
uint64_t dataLine(int n) { return static_cast<uint64_t>(n) * 64 * 67 % (1ull << 21); }

struct Outcome {
  int64_t cycle = -1;
  bool seen = false;
  uint8_t cause = 0;
  uint64_t tval = 0;
  int slot = -1;
};

class TvalRun {
 public:
  TvalRun(Bench& bench, const Space& space, uint64_t seed) : bench_(bench), space_(space), env_(bench, seed) {}

  bool run();

 private:
  bool start();
  bool runCase(const Shape& shape, const Address& address);
  bool setLoadPipe(bool on);
  ProgramOp faultingOp(const Shape& shape, const Address& address);

  Bench& bench_;
  const Space& space_;
  XlateEnv env_;
  PcPool pcs_;
  CoreConfig core_;
  // A member because the core model keeps a pointer to the program it last ran
  Round round_;
  int next_line_ = 1;
  int cases_ = 0;
  int wrong_ = 0;
  int stray_walks_ = 0;
  std::string first_wrong_;
};

bool TvalRun::start() {
  // Tables of both modes, built before the reset
  env_.space(kAsidSv48, SATP_SV48);
  env_.space(kAsidSv39, SATP_SV39);
  uint64_t flags = kPteR | kPteW | kPteA | kPteD;
  for (uint16_t asid : {kAsidSv48, kAsidSv39}) {
    env_.map(Mapping{kDataVa, kDataPa >> kPageShift, 1, flags, asid});
  }
  env_.map(Mapping{0x00007ffffffff000ull, kSplitPaSv48 >> kPageShift, 0, flags, kAsidSv48});
  env_.map(Mapping{0x0000003ffffff000ull, kSplitPaSv39 >> kPageShift, 0, flags, kAsidSv39});
  env_.attach();

  core_ = steadyCore();
  core_.allow_faults = true;
  core_.range_tval_by_test = true;
  bench_.core().setConfig(core_);
  bench_.l2().setConfig(slowMissL2(0.0));
  WalkerConfig walker;
  walker.req_ready_prob = 1.0;
  walker.min_latency = 2;
  walker.max_latency = 6;
  env_.walker().setConfig(walker);
  bench_.reset(5);
  for (int i = 0; i < 200 && bench_.firstReadyCycle() == 0; ++i) {
    bench_.tick();
  }
  std::printf("[tval_kept_%s] %s, misses take 30 cycles\n", space_.name,
              space_.priv == PRIV_MACHINE ? "machine mode, bare" : "supervisor mode");
  return !bench_.failed() && env_.openPmp() && env_.enter(space_.priv, space_.mode, space_.asid, false, false);
}

bool TvalRun::setLoadPipe(bool on) {
  writeLsuctl(bench_, on);
  return bench_.idleFor(8);
}

ProgramOp TvalRun::faultingOp(const Shape& shape, const Address& address) {
  return memOp(pcs_.fresh(), shape.is_store, address.va, 8, 0x0123456789abcdefull);
}

bool TvalRun::runCase(const Shape& shape, const Address& address) {
  std::string label = std::string(shape.is_store ? "store " : "load ") + waitName(shape.wait) + " on slot " +
                      std::to_string(shape.slot) + ", " + address.what;
  bool kept = shape.wait != kAlone;
  uint64_t expected = kept ? address.kept : address.exact;
  bool translated = space_.priv != PRIV_MACHINE;
  uint8_t cause = translated ? (shape.is_store ? CAUSE_STORE_PAGE : CAUSE_LOAD_PAGE)
                             : (shape.is_store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS);

  // The worked values must agree with the reference model
  ProgramOp probe = faultingOp(shape, address);
  Fault model = env_.model().fault(probe);
  uint64_t model_tval = kept && model.out_of_range ? model.kept_tval : model.tval;
  if (!check(bench_, model.exception && model.cause == cause && model.out_of_range == address.out_of_range &&
                         model_tval == expected,
             label, "reference model gives cause " + std::to_string(model.cause) + " tval " + hexText(model_tval) +
                        ", the worked case cause " + std::to_string(cause) + " tval " + hexText(expected))) {
    return false;
  }

  core_.preferred_slot = shape.slot;
  bench_.core().setConfig(core_);
  if (shape.wait == kPipeOff && !setLoadPipe(false)) {
    return false;
  }

  // The faulting operand goes out after the barrier's commit and long before its writeback. The
  // delay grows when the commit comes late.
  int delay = shape.wait == kBehindFence || shape.wait == kBehindSfence || shape.wait == kBehindAmo ? 14 : 1;
  bool reached = false;
  Outcome outcome;
  int64_t issued = -1;
  std::string barrier_text;
  std::set<uint64_t> allowed;
  std::vector<uint64_t> stray;
  for (int attempt = 0; attempt < 6 && !reached && !bench_.failed(); ++attempt) {
    round_ = Round();
    Round& round = round_;
    allowed.clear();
    stray.clear();
    outcome = Outcome();
    uint64_t line = dataLine(next_line_++);
    uint64_t va_base = translated ? kDataVa : kDataPa;
    if (kept && shape.wait != kPipeOff) {
      round.other(memOp(pcs_.fresh(), true, va_base + line + 8, 8, 0x1111222233334444ull * (next_line_ & 7)));
      ProgramOp barrier = memOp(pcs_.fresh(), false, 0, 8);
      if (shape.wait == kBehindFence) {
        barrier.atomic = kFence;
        barrier.fence_pred = kFenceW;
        barrier.fence_succ = kFenceR;
      } else if (shape.wait == kBehindSfence) {
        barrier.atomic = kSfence;
      } else {
        barrier = memOp(pcs_.fresh(), false, va_base + dataLine(next_line_++), 8, 5);
        barrier.atomic = kAmo;
        barrier.amo = AMO_ADD;
      }
      round.other(barrier);
      allowed.insert(vpnOf(va_base + line));
      if (shape.wait == kBehindAmo) {
        allowed.insert(vpnOf(barrier.vaddr()));
      }
    }
    round.add(faultingOp(shape, address), shape.slot, delay);
    if (address.part0_page != 0) {
      allowed.insert(vpnOf(address.part0_page));
    }
    if (!address.out_of_range) {
      allowed.insert(vpnOf(address.va));
    }
    round.done();
    size_t faulting = round.program.size() - 1;

    // A committed op leaves the tracker at its commit, so the barrier's writeback is taken here
    PortTracker tracker(bench_, round.program);
    int64_t barrier_wb = -1;
    bool has_barrier = kept && shape.wait != kPipeOff;
    auto watch = [&](const PortEvents& events, const PortTracker& seen) {
      if (events.walk && allowed.count(events.walk_vpn) == 0) {
        stray.push_back(events.walk_vpn);
      }
      const CoreSample& sample = bench_.lastSample();
      std::vector<const Pass*> barrier = has_barrier ? seen.passes(1) : std::vector<const Pass*>();
      for (int slot = 0; slot < kWbSlots; ++slot) {
        if (sample.wb_valid[slot] && !barrier.empty() && barrier.front()->retire_cycle >= 0 &&
            sample.wb[slot].rob_tag == barrier.front()->rob && barrier_wb < 0) {
          barrier_wb = static_cast<int64_t>(bench_.now()) - 1;
        }
        if (sample.wb_valid[slot] && sample.wb[slot].exception && !outcome.seen) {
          outcome.seen = true;
          outcome.cycle = static_cast<int64_t>(bench_.now()) - 1;
          outcome.cause = sample.wb[slot].cause;
          outcome.tval = sample.wb[slot].data;
          outcome.slot = slot;
        }
      }
    };
    if (!runEvents(bench_, tracker, round.program, 20000, watch) || !bench_.idleFor(100) ||
        !checkRetired(bench_, tracker, round.program.size(), label)) {
      return false;
    }

    // The operand went out on its slot, and after the commit of the barrier and before its writeback
    const Pass* access = tracker.passes(faulting).front();
    bool on_slot = access->addr_slot == shape.slot;
    bool in_window = true;
    int64_t commit = has_barrier ? tracker.passes(1).front()->retire_cycle : -1;
    if (has_barrier) {
      in_window = access->addr_cycle >= commit && access->addr_cycle < barrier_wb;
      if (access->addr_cycle < commit) {
        delay += 8;
      } else if (access->addr_cycle >= barrier_wb) {
        delay = delay > 8 ? delay - 6 : 1;
      }
    }
    reached = on_slot && in_window && (shape.wait != kPipeOff || !bench_.loadPipeOn(access->addr_cycle + 1));
    issued = access->addr_cycle;
    barrier_text = has_barrier ? ", barrier committed in " + cycleText(commit) + " and written back in " +
                                     cycleText(barrier_wb)
                               : std::string();
    if (!reached) {
      std::printf("[tval_kept_%s] %s: attempt %d issued in %s on slot %d, barrier committed in %s and wrote back in "
                  "%s, trying again\n",
                  space_.name, label.c_str(), attempt, cycleText(access->addr_cycle).c_str(), access->addr_slot,
                  cycleText(commit).c_str(), cycleText(barrier_wb).c_str());
    }
  }
  if (shape.wait == kPipeOff && !setLoadPipe(true)) {
    return false;
  }
  if (!check(bench_, reached, label, "never reached: the operand did not go out on its slot in the window asked")) {
    return false;
  }

  ++cases_;
  bool either = !waitKnown(shape.wait) && outcome.tval == address.exact;
  bool right = outcome.seen && outcome.cause == cause && (outcome.tval == expected || either);
  std::string seen = outcome.seen ? "cause " + std::to_string(outcome.cause) + " tval " + hexText(outcome.tval)
                                  : std::string("no exception");
  std::string allowed_text = hexText(expected);
  if (!waitKnown(shape.wait) && address.exact != expected) {
    allowed_text += " or " + hexText(address.exact);
  }
  std::printf("[tval_kept_%s] %s: VA %s issued in %ld, %s written back in %ld%s, expected cause %d tval %s%s\n",
              space_.name, label.c_str(), hexText(address.va).c_str(), static_cast<long>(issued), seen.c_str(),
              static_cast<long>(outcome.cycle), barrier_text.c_str(), cause, allowed_text.c_str(),
              right ? "" : ", WRONG");
  for (uint64_t vpn : stray) {
    std::printf("[tval_kept_%s] %s: walk for vpn %s, which no in-range access of the case uses\n", space_.name,
                label.c_str(), hexText(vpn).c_str());
  }
  if (!right || !stray.empty()) {
    ++wrong_;
    stray_walks_ += static_cast<int>(stray.size());
    if (first_wrong_.empty()) {
      first_wrong_ = label + " at VA " + hexText(address.va) + ": " + seen + ", expected tval " + hexText(expected) +
                     (stray.empty() ? "" : ", and a walk for vpn " + hexText(stray.front()));
    }
  }
  return !bench_.failed();
}

bool TvalRun::run() {
  if (!start()) {
    return false;
  }
  for (const Shape& shape : kShapes) {
    for (size_t i = 0; i < space_.count; ++i) {
      if (!runCase(shape, space_.addresses[i])) {
        return false;
      }
    }
  }
  std::printf("[tval_kept_%s] %d cases, %d wrong, %d walks for pages no in-range access uses\n", space_.name, cases_,
              wrong_, stray_walks_);
  if (!env_.leave() || !bench_.checkTails() || !bench_.readBack(200000) || !bench_.sweepAndCompare(400000)) {
    return false;
  }
  return check(bench_, wrong_ == 0, "tval_kept_" + std::string(space_.name),
               std::to_string(wrong_) + " of " + std::to_string(cases_) + " cases wrong, first " + first_wrong_);
}

bool testTvalKeptBare(Bench& bench, const TestOptions& options) {
  static const Space space = {"bare", PRIV_MACHINE, SATP_BARE, 0, kBare, sizeof(kBare) / sizeof(kBare[0])};
  return TvalRun(bench, space, options.seed).run();
}

bool testTvalKeptSv39(Bench& bench, const TestOptions& options) {
  static const Space space = {"sv39", PRIV_SUPERVISOR, SATP_SV39, kAsidSv39, kSv39, sizeof(kSv39) / sizeof(kSv39[0])};
  return TvalRun(bench, space, options.seed).run();
}

bool testTvalKeptSv48(Bench& bench, const TestOptions& options) {
  static const Space space = {"sv48", PRIV_SUPERVISOR, SATP_SV48, kAsidSv48, kSv48, sizeof(kSv48) / sizeof(kSv48[0])};
  return TvalRun(bench, space, options.seed).run();
}

}  // namespace

const std::vector<TestEntry>& tvalTests() {
  static const std::vector<TestEntry> tests = {
      {"tval_kept_bare", testTvalKeptBare},
      {"tval_kept_sv39", testTvalKeptSv39},
      {"tval_kept_sv48", testTvalKeptSv48},
  };
  return tests;
}

}  // namespace rdl
