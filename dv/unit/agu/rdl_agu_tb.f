dv/unit/agu/rdl_agu_waivers.vlt
rtl/pkg/rdl_pkg.sv
rtl/rchk/rdl_rchk_pkg.sv
-f rtl/agu/rdl_agu.f
-f rtl/tlb/rdl_tlb.f
rtl/assert/rdl_agu_checker.sv
rtl/assert/rdl_tlb_checker.sv
dv/unit/agu/rdl_agu_tb.sv
