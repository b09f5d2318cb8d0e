`verilator_config

// Testbench sequence numbers are 64-bit and meet 32-bit parameters on purpose
lint_off -rule WIDTHEXPAND -file "*dv/unit/lq/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/lq/*"

// Shared package constants and helpers this unit does not use in full
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/rdl_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/rdl_pkg.sv"
// The unit uses only the record types of the retire check package.
lint_off -rule UNUSEDPARAM -file "*rtl/rchk/rdl_rchk_pkg.sv"
