#!/usr/bin/env python3
"""Write a copy of one MSHR source file with one planted fault."""

import sys
from pathlib import Path

VICTIM_FILE = "rtl/mshr/rdl_mshr_victim.sv"
ALLOC_FILE = "rtl/mshr/rdl_mshr_alloc.sv"
LINE_FILE = "rtl/mshr/rdl_mshr_line.sv"
MSHR_FILE = "rtl/mshr/rdl_mshr.sv"

# File of each fault that is not in rdl_mshr.sv
FAULT_FILES = {
    "merge_skips_line_compare": ALLOC_FILE,
    "pipes_skip_same_line": ALLOC_FILE,
    "pipe1_gets_own_id": ALLOC_FILE,
    "same_line_skips_pipe0": ALLOC_FILE,
    "third_line_takes_second": ALLOC_FILE,
    "line_op_ignores_busy": LINE_FILE,
    "victim_freed_at_put": VICTIM_FILE,
}

# Name, text to replace, replacement
FAULTS = {
    "merge_skips_line_compare": (
        "if (!entry_free_i[k] && (entry_line_i[k] == agu_mshr_req_data_i[p].line_addr)) begin",
        "if (!entry_free_i[k] && 1'b0) begin",
    ),
    "pipes_skip_same_line": (
        "!request_blocked[p] && !request_follows[p];",
        "!request_blocked[p];",
    ),
    "pipe1_gets_own_id": (
        "mshr_agu_resp_data_o[p] = own_answer[q];",
        "mshr_agu_resp_data_o[p] = '{accepted: own_answer[q].accepted, id: alloc_id[p]};",
    ),
    # Only a third requester shows these two: pipe 2 compares its line with pipe 1 alone, and a
    # third new line takes the second free entry.
    "same_line_skips_pipe0": (
        "for (int q = p - 1; q >= 0; q--) begin",
        "for (int q = p - 1; (q >= 0) && (q + 1 >= p); q--) begin",
    ),
    "third_line_takes_second": (
        "(request_rank[p] == ALLOC_RANK_WIDTH'(1)) && second_free_valid);",
        "second_free_valid);",
    ),
    "get_ignores_victims": (
        "== MSHR_GET) && !get_held[get_next_q+mshr_id_t'(n)]) begin",
        "== MSHR_GET)) begin",
    ),
    "line_op_ignores_busy": (
        "(!line_busy_q && (fill_full || upgrade_found || evict_ready));",
        "(fill_full || upgrade_found || evict_ready);",
    ),
    "read_hold_skipped": (
        "get_held[k] = get_held[k] || (victim_q[v].set == entry_q[k].line_addr.set);",
        "get_held[k] = get_held[k];",
    ),
    "victim_freed_at_put": (
        "victim_phase_q[v] <= VICTIM_ACK;",
        "victim_phase_q[v] <= VICTIM_FREE;",
    ),
}


def main():
    if len(sys.argv) == 2 and sys.argv[1] == "--list":
        print(" ".join(FAULTS))
        return 0
    if len(sys.argv) == 3 and sys.argv[1] == "--file" and sys.argv[2] in FAULTS:
        print(FAULT_FILES.get(sys.argv[2], MSHR_FILE))
        return 0
    if len(sys.argv) != 4 or sys.argv[1] not in FAULTS:
        print("usage: plant_fault.py --list | --file NAME | NAME SOURCE COPY", file=sys.stderr)
        return 2
    old, new = FAULTS[sys.argv[1]]
    text = Path(sys.argv[2]).read_text()
    count = text.count(old)
    if count != 1:
        print(f"plant_fault: {sys.argv[1]} matches {count} places, expected 1", file=sys.stderr)
        return 1
    Path(sys.argv[3]).write_text(text.replace(old, new))
    print(f"plant_fault: {sys.argv[1]} written to {sys.argv[3]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
