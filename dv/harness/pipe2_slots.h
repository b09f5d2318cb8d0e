// Slot pinning of the load pipe tests
#pragma once

#include <type_traits>
#include <utility>

#include "ref_model.h"

namespace rdl {

// The core model places an op on a chosen address slot through ProgramOp::addr_slot. The tests build
// without that field and then fail at their start, so that the harness keeps building while the core
// model's three-slot issue is completed.
template <typename Op, typename = void>
struct HasAddrSlot : std::false_type {};

template <typename Op>
struct HasAddrSlot<Op, std::void_t<decltype(std::declval<Op&>().addr_slot)>> : std::true_type {};

constexpr bool slotPinning() { return HasAddrSlot<ProgramOp>::value; }

template <typename Op>
void pinSlot(Op& op, int slot) {
  if constexpr (HasAddrSlot<Op>::value) {
    op.addr_slot = slot;
  } else {
    (void)op;
    (void)slot;
  }
}

}  // namespace rdl
