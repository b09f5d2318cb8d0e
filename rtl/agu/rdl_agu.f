rtl/agu/rdl_agu_addr.sv
rtl/agu/rdl_agu_outcome.sv
rtl/agu/rdl_agu.sv
