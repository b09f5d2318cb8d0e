`verilator_config
// The testbench mixes int counters with narrow fields on purpose
lint_off -rule WIDTHEXPAND -file "*rdl_mshr_tb.sv"
lint_off -rule WIDTHTRUNC -file "*rdl_mshr_tb.sv"
