[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang rdl_pkg.sv rdl_rchk_pkg.sv rdl_rchk_entry.sv rdl_rchk.sv rdl_rchk_formal.sv --top rdl_rchk_formal
prep -top rdl_rchk_formal

[files]
rtl/pkg/rdl_pkg.sv
rtl/rchk/rdl_rchk_pkg.sv
rtl/rchk/rdl_rchk_entry.sv
rtl/rchk/rdl_rchk.sv
dv/formal/rchk/rdl_rchk_formal.sv
