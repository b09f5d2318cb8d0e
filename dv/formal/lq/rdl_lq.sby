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
read_slang -D RDL_FORMAL_SMALL rdl_pkg.sv rdl_rchk_pkg.sv rdl_rf_1r1w.sv rdl_rf_pair.sv rdl_lq_pkg.sv rdl_lq_select.sv rdl_lq_barrier.sv rdl_lq_issue.sv rdl_lq_status.sv rdl_lq_cross.sv rdl_lq_entries.sv rdl_lq.sv rdl_lq_formal.sv --top rdl_lq_formal
prep -top rdl_lq_formal

[files]
rtl/pkg/rdl_pkg.sv
rtl/rchk/rdl_rchk_pkg.sv
rtl/common/rdl_rf_1r1w.sv
rtl/common/rdl_rf_pair.sv
rtl/lq/rdl_lq_pkg.sv
rtl/lq/rdl_lq_select.sv
rtl/lq/rdl_lq_barrier.sv
rtl/lq/rdl_lq_issue.sv
rtl/lq/rdl_lq_status.sv
rtl/lq/rdl_lq_cross.sv
rtl/lq/rdl_lq_entries.sv
rtl/lq/rdl_lq.sv
dv/formal/lq/rdl_lq_formal.sv
