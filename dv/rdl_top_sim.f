-f rtl/rdl_top.f
rtl/models/fakeram7_64x28.sv
rtl/models/fakeram_256x64.sv
rtl/models/fakeregfile_64x64.sv
rtl/models/fakeregfile_32x46.sv
rtl/assert/rdl_agu_checker.sv
rtl/assert/rdl_coh_checker.sv
rtl/assert/rdl_dc_checker.sv
rtl/assert/rdl_lq_checker.sv
rtl/assert/rdl_mdp_checker.sv
rtl/assert/rdl_mshr_checker.sv
rtl/assert/rdl_rchk_checker.sv
rtl/assert/rdl_sb_checker.sv
rtl/assert/rdl_sq_checker.sv
rtl/assert/rdl_tlb_checker.sv
rtl/assert/rdl_top_checker.sv
