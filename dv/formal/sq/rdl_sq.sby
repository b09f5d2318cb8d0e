[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 10

[engines]
smtbmc yices

[script]
read_slang -D RDL_FORMAL_SMALL rdl_pkg.sv rdl_rchk_pkg.sv rdl_ring_ptr.sv rdl_rf_1r1w.sv rdl_rf_pair.sv rdl_sq_pkg.sv rdl_sq_cross.sv rdl_sq_pick.sv rdl_sq_fwd.sv rdl_sq_stage.sv rdl_sq_commit.sv rdl_sq.sv rdl_sq_formal.sv --top rdl_sq_formal
prep -top rdl_sq_formal

[files]
rtl/pkg/rdl_pkg.sv
rtl/rchk/rdl_rchk_pkg.sv
rtl/common/rdl_ring_ptr.sv
rtl/common/rdl_rf_1r1w.sv
rtl/common/rdl_rf_pair.sv
rtl/sq/rdl_sq_pkg.sv
rtl/sq/rdl_sq_cross.sv
rtl/sq/rdl_sq_pick.sv
rtl/sq/rdl_sq_fwd.sv
rtl/sq/rdl_sq_stage.sv
rtl/sq/rdl_sq_commit.sv
rtl/sq/rdl_sq.sv
dv/formal/sq/rdl_sq_formal.sv
