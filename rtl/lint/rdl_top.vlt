`verilator_config
// Package constants for translation, PMP, fences and the split side table are kept with the other widths.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/rdl_pkg.sv"
// Only PC bits 24:1 feed the predictor index.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/rdl_pkg.sv" -match "*'pc'*"
// Store buffer empty flag has no reader since fences wait inside the buffer.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rdl_top.sv" -match "*'sb_top_empty'*"
// The load queue does not yet hold younger loads behind a committed fence.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rdl_top.sv" -match "*'sb_lq_fence_active'*"
// The store queue has no atomic check port yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rdl_top.sv" -match "*'sb_sq_atomic_check*"
// Bare mode keeps no DTLB entries, so an SFENCE.VMA request needs no fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rdl_top.sv" -match "*'sb_tlb_sfence'*"
// Predictor event counters have no reader until the counter CSRs are built.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/rdl_top.sv" -match "*'mdp_top_*_count_o'*"
// Checkers are bound to whole port structures and read only the fields their properties need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/assert/*"
// The snoop channel stays closed until the snoop pipeline is built.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rdl_top.sv" -match "*'l2_lsu_snoop_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rdl_top.sv" -match "*'coh_top_snoop_ready'*"
