rtl/agu/rdl_agu_pkg.sv
rtl/agu/rdl_agu_addr.sv
rtl/agu/rdl_agu_outcome.sv
rtl/agu/rdl_agu_slot.sv
rtl/agu/rdl_agu_tag.sv
rtl/agu/rdl_agu_data.sv
rtl/agu/rdl_agu_wb.sv
rtl/agu/rdl_agu.sv
