rtl/rchk/rdl_rchk_pkg.sv
rtl/rchk/rdl_rchk_entry.sv
rtl/rchk/rdl_rchk.sv
