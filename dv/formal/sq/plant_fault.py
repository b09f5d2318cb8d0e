#!/usr/bin/env python3
"""Write a copy of one store queue source file with one planted fault."""

import sys
from pathlib import Path

# Name, source file, text to replace, replacement
FAULTS = {
    "fwd_picks_oldest": (
        "rtl/sq/rdl_sq.sv",
        "fwd_onehot[p] = pick_youngest(fwd_match[p], upper);",
        "fwd_onehot[p] = pick_oldest(fwd_match[p], upper);",
    ),
    "fwd_lap_not_older": (
        "rtl/sq/rdl_sq.sv",
        "(sq_index_t'(i) >= agu_sq_fwd_tag_i[p].sq_boundary.index))",
        "(sq_index_t'(i) > agu_sq_fwd_tag_i[p].sq_boundary.index))",
    ),
    "fwd_partial_covers": (
        "rtl/sq/rdl_sq.sv",
        "fwd_pick[p].covers = 1'b0;",
        "fwd_pick[p].covers = 1'b1;",
    ),
    "commit_without_data": (
        "rtl/sq/rdl_sq.sv",
        "assign sq_sb_commit_valid_o = head_committed & head_data_valid;",
        "assign sq_sb_commit_valid_o = head_committed;",
    ),
    "unknown_picks_youngest": (
        "rtl/sq/rdl_sq.sv",
        "assign unknown_pick = pick_oldest(unknown_next, upper);",
        "assign unknown_pick = pick_youngest(unknown_next, upper);",
    ),
    "flush_spares_tail": (
        "rtl/common/rdl_ring_ptr.sv",
        "mask[i] = (index_t'(i) >= from[INDEX_WIDTH-1:0]) && (index_t'(i) < to[INDEX_WIDTH-1:0]);",
        "mask[i] = (index_t'(i) >= from[INDEX_WIDTH-1:0]) && (index_t'(i) <= to[INDEX_WIDTH-1:0]);",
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
