#!/usr/bin/env python3
"""Write a copy of one load queue source file with one planted fault."""

import sys
from pathlib import Path

# Name, source file, text to replace, replacement
FAULTS = {
    "stores_ignored": (
        "rtl/lq/rdl_lq.sv",
        "entry_stores_known[entry] = !sq_lq_oldest_unknown_valid_i ||",
        "entry_stores_known[entry] = 1'b1 ||",
    ),
    "flush_spares_tail": (
        "rtl/lq/rdl_lq.sv",
        "before_tail = LQ_INDEX_WIDTH'(entry) < tail_q.index;",
        "before_tail = LQ_INDEX_WIDTH'(entry) <= tail_q.index;",
    ),
    "grant_ignored": (
        "rtl/lq/rdl_lq.sv",
        "end else if (|grant_hit) begin",
        "end else if (1'b0) begin",
    ),
    "retire_slot0_only": (
        "rtl/lq/rdl_lq.sv",
        "retire_count = retire_count + COUNT_WIDTH'(top_lq_retire_valid_i[slot]);",
        "retire_count = retire_count + COUNT_WIDTH'(top_lq_retire_valid_i[0]);",
    ),
    "alloc_by_slot": (
        "rtl/lq/rdl_lq.sv",
        "alloc_ptr[slot] = lq_ptr_add(alloc_base, alloc_count);",
        "alloc_ptr[slot] = lq_ptr_add(alloc_base, COUNT_WIDTH'(slot));",
    ),
    "head_entry_younger": (
        "rtl/lq/rdl_lq_select.sv",
        "from_head_mask[entry] = (INDEX_WIDTH'(entry) >= head_index_i);",
        "from_head_mask[entry] = (INDEX_WIDTH'(entry) > head_index_i);",
    ),
}


def main():
    if len(sys.argv) == 2 and sys.argv[1] == "--list":
        print(" ".join(FAULTS))
        return 0
    if len(sys.argv) != 3 or sys.argv[1] not in FAULTS:
        print("usage: plant_fault.py --list | NAME FOLDER", file=sys.stderr)
        return 2
    source, old, new = FAULTS[sys.argv[1]]
    text = Path(source).read_text()
    count = text.count(old)
    if count != 1:
        print(f"plant_fault: {sys.argv[1]} matches {count} places, expected 1", file=sys.stderr)
        return 1
    copy = Path(sys.argv[2]) / Path(source).name
    copy.write_text(text.replace(old, new))
    print(f"plant_fault: {sys.argv[1]} written to {copy}")
    print(f"source {source}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
