[tasks]
ports
context

[options]
ports: mode bmc
ports: depth 8
context: mode prove
context: depth 4

[engines]
smtbmc bitwuzla

[script]
ports: read_slang rdl_pkg.sv rdl_mshr_pkg.sv rdl_mshr_victim.sv rdl_mshr_fill.sv rdl_mshr_alloc.sv rdl_mshr_line.sv rdl_mshr.sv rdl_mshr_m030.sv rdl_mshr_m030_miter.sv --top rdl_mshr_m030_miter
context: read_slang -D RDL_M030_CONTEXT rdl_pkg.sv rdl_mshr_pkg.sv rdl_mshr_victim.sv rdl_mshr_fill.sv rdl_mshr_alloc.sv rdl_mshr_line.sv rdl_mshr.sv rdl_mshr_m030.sv rdl_mshr_m030_miter.sv --top rdl_mshr_m030_miter
prep -top rdl_mshr_m030_miter

[files]
rtl/pkg/rdl_pkg.sv
rtl/mshr/rdl_mshr_pkg.sv
rtl/mshr/rdl_mshr_victim.sv
rtl/mshr/rdl_mshr_fill.sv
rtl/mshr/rdl_mshr_alloc.sv
rtl/mshr/rdl_mshr_line.sv
rtl/mshr/rdl_mshr.sv
build/formal_m030/rdl_mshr_m030.sv
dv/formal/mutant_m030/rdl_mshr_m030_miter.sv
