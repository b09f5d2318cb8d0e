[tasks]
prove
cover
cover_deep
fault

[options]
prove: mode prove
prove: depth 5
fault: mode prove
fault: depth 5
cover: mode cover
cover: depth 10
cover_deep: mode cover
cover_deep: depth 13

[engines]
smtbmc bitwuzla

[script]
prove: read_slang rdl_pkg.sv rdl_mshr_pkg.sv rdl_mshr_victim.sv rdl_mshr_fill.sv rdl_mshr_alloc.sv rdl_mshr_line.sv rdl_mshr.sv rdl_mshr_formal.sv --top rdl_mshr_formal
fault: read_slang rdl_pkg.sv rdl_mshr_pkg.sv rdl_mshr_victim.sv rdl_mshr_fill.sv rdl_mshr_alloc.sv rdl_mshr_line.sv rdl_mshr.sv rdl_mshr_formal.sv --top rdl_mshr_formal
cover: read_slang rdl_pkg.sv rdl_mshr_pkg.sv rdl_mshr_victim.sv rdl_mshr_fill.sv rdl_mshr_alloc.sv rdl_mshr_line.sv rdl_mshr.sv rdl_mshr_formal.sv --top rdl_mshr_formal
cover_deep: read_slang -D RDL_MSHR_COVER_DEEP rdl_pkg.sv rdl_mshr_pkg.sv rdl_mshr_victim.sv rdl_mshr_fill.sv rdl_mshr_alloc.sv rdl_mshr_line.sv rdl_mshr.sv rdl_mshr_formal.sv --top rdl_mshr_formal
prep -top rdl_mshr_formal

[files]
rtl/pkg/rdl_pkg.sv
rtl/mshr/rdl_mshr_pkg.sv
rtl/mshr/rdl_mshr_victim.sv
rtl/mshr/rdl_mshr_fill.sv
rtl/mshr/rdl_mshr_alloc.sv
rtl/mshr/rdl_mshr_line.sv
rtl/mshr/rdl_mshr.sv
dv/formal/mshr/rdl_mshr_formal.sv
