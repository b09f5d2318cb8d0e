rtl/pkg/rdl_pkg.sv
rtl/rchk/rdl_rchk_pkg.sv
rtl/common/rdl_rf_1r1w.sv
rtl/common/rdl_rf_pair.sv
rtl/models/fakeregfile_32x46.sv
-f rtl/lq/rdl_lq.f
rtl/assert/rdl_lq_checker.sv
dv/unit/lq/rdl_lq_model_pkg.sv
dv/unit/lq/rdl_lq_tb.sv
