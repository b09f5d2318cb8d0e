`verilator_config
// Package constants for translation, PMP, fences and the split side table are kept with the other widths.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/rdl_pkg.sv"
// Only PC bits 24:1 feed the predictor index.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/rdl_pkg.sv" -match "*'pc'*"
// Store buffer empty flag has no reader since fences wait inside the buffer.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rdl_top.sv" -match "*'sb_top_empty'*"
// Predictor event counters have no reader until the counter CSRs are built.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/rdl_top.sv" -match "*'mdp_top_*_count_o'*"
// Checkers are bound to whole port structures and read only the fields their properties need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/assert/*"
