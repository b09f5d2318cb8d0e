`verilator_config

// Shared package constants and helpers this unit does not use in full
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/rdl_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/rdl_pkg.sv"
