rtl/pkg/rdl_pkg.sv
rtl/rchk/rdl_rchk_pkg.sv
-f rtl/lq/rdl_lq.f
rtl/assert/rdl_lq_checker.sv
dv/unit/lq/rdl_lq_model_pkg.sv
dv/unit/lq/rdl_lq_tb.sv
