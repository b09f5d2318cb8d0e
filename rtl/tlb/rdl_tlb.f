rtl/tlb/rdl_tlb_pkg.sv
rtl/tlb/rdl_tlb_entries.sv
rtl/tlb/rdl_tlb_perm.sv
rtl/tlb/rdl_tlb_pmp.sv
rtl/tlb/rdl_tlb_walk.sv
rtl/tlb/rdl_tlb.sv
