[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang rdl_pkg.sv rdl_ring_ptr.sv rdl_sb_amo.sv rdl_sb_atomic.sv rdl_sb.sv rdl_sb_formal.sv --top rdl_sb_formal
prep -top rdl_sb_formal

[files]
build/formal_sb/rdl_pkg.sv
rtl/common/rdl_ring_ptr.sv
rtl/sb/rdl_sb_amo.sv
rtl/sb/rdl_sb_atomic.sv
rtl/sb/rdl_sb.sv
dv/formal/sb/rdl_sb_formal.sv
