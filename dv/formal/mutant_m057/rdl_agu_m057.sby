[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang rdl_pkg.sv rdl_rchk_pkg.sv rdl_agu_pkg.sv rdl_agu_addr.sv rdl_agu_outcome.sv rdl_agu_slot.sv rdl_agu_tag.sv rdl_agu_data.sv rdl_agu_wb.sv rdl_agu.sv rdl_agu_m057_check.sv --top rdl_agu
prep -top rdl_agu

[files]
rtl/pkg/rdl_pkg.sv
rtl/rchk/rdl_rchk_pkg.sv
rtl/agu/rdl_agu_pkg.sv
rtl/agu/rdl_agu_addr.sv
rtl/agu/rdl_agu_outcome.sv
rtl/agu/rdl_agu_slot.sv
rtl/agu/rdl_agu_tag.sv
rtl/agu/rdl_agu_data.sv
rtl/agu/rdl_agu_wb.sv
rtl/agu/rdl_agu.sv
dv/formal/mutant_m057/rdl_agu_m057_check.sv
