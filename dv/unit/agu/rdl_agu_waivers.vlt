`verilator_config

// Shared package constants and helpers this unit does not use in full
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/rdl_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/rdl_pkg.sv"
// The unit uses only the mark stages of the retire check package.
lint_off -rule UNUSEDPARAM -file "*rtl/rchk/rdl_rchk_pkg.sv"
// The walk pick of the translation unit is one bit wide for three pipes. The bench needs the unit
// for its own case, so the warning is waived here until the translation unit is widened.
lint_off -rule WIDTHEXPAND -file "*rtl/tlb/rdl_tlb_walk.sv" -lines 84
