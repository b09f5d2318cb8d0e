rtl/sq/rdl_sq_pkg.sv
rtl/sq/rdl_sq_cross.sv
rtl/sq/rdl_sq_pick.sv
rtl/sq/rdl_sq_fwd.sv
rtl/sq/rdl_sq_stage.sv
rtl/sq/rdl_sq_commit.sv
rtl/sq/rdl_sq.sv
