`verilator_config

// Shared package constants and helpers this unit does not use in full
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/rdl_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/rdl_pkg.sv"
// The unit uses only the mark stages of the retire check package.
lint_off -rule UNUSEDPARAM -file "*rtl/rchk/rdl_rchk_pkg.sv"
