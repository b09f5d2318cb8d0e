rtl/pkg/rdl_pkg.sv
-f rtl/tlb/rdl_tlb.f
rtl/top/rdl_top_csr.sv
rtl/assert/rdl_tlb_checker.sv
dv/unit/tlb/rdl_tlb_tb.sv
