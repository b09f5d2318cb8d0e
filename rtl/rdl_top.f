rtl/pkg/rdl_pkg.sv
rtl/rchk/rdl_rchk_pkg.sv
rtl/sq/rdl_sq_pkg.sv
rtl/mdp/rdl_mdp_pkg.sv
rtl/lq/rdl_lq_pkg.sv
rtl/tlb/rdl_tlb_pkg.sv
rtl/agu/rdl_agu_pkg.sv
rtl/mshr/rdl_mshr_pkg.sv
rtl/common/rdl_fifo.sv
rtl/common/rdl_sram_1p.sv
rtl/common/rdl_rf_1r1w.sv
rtl/common/rdl_rf_pair.sv
rtl/common/rdl_ring_ptr.sv
rtl/lq/rdl_lq_select.sv
rtl/lq/rdl_lq_barrier.sv
rtl/lq/rdl_lq_issue.sv
rtl/lq/rdl_lq_status.sv
rtl/lq/rdl_lq_cross.sv
rtl/lq/rdl_lq_entries.sv
rtl/lq/rdl_lq.sv
rtl/sq/rdl_sq_cross.sv
rtl/sq/rdl_sq_pick.sv
rtl/sq/rdl_sq_fwd.sv
rtl/sq/rdl_sq_stage.sv
rtl/sq/rdl_sq_commit.sv
rtl/sq/rdl_sq.sv
rtl/sb/rdl_sb_amo.sv
rtl/sb/rdl_sb_atomic.sv
rtl/sb/rdl_sb.sv
rtl/agu/rdl_agu_addr.sv
rtl/agu/rdl_agu_outcome.sv
rtl/agu/rdl_agu_slot.sv
rtl/agu/rdl_agu_tag.sv
rtl/agu/rdl_agu_data.sv
rtl/agu/rdl_agu_wb.sv
rtl/agu/rdl_agu.sv
rtl/tlb/rdl_tlb_entries.sv
rtl/tlb/rdl_tlb_perm.sv
rtl/tlb/rdl_tlb_pmp.sv
rtl/tlb/rdl_tlb_walk.sv
rtl/tlb/rdl_tlb.sv
rtl/dc/rdl_dc_tag_copy.sv
rtl/dc/rdl_dc_bank.sv
rtl/dc/rdl_dc_victim.sv
rtl/dc/rdl_dc_state.sv
rtl/dc/rdl_dc_pin.sv
rtl/dc/rdl_dc_drain.sv
rtl/dc/rdl_dc.sv
rtl/mshr/rdl_mshr_victim.sv
rtl/mshr/rdl_mshr_fill.sv
rtl/mshr/rdl_mshr_alloc.sv
rtl/mshr/rdl_mshr_line.sv
rtl/mshr/rdl_mshr.sv
rtl/coh/rdl_coh_resv.sv
rtl/coh/rdl_coh.sv
rtl/mdp/rdl_mdp_read.sv
rtl/mdp/rdl_mdp_update.sv
rtl/mdp/rdl_mdp_monitor.sv
rtl/mdp/rdl_mdp.sv
rtl/rchk/rdl_rchk_entry.sv
rtl/rchk/rdl_rchk.sv
rtl/top/rdl_top_csr.sv
rtl/top/rdl_top_train.sv
rtl/top/rdl_top_core.sv
rtl/top/rdl_top_retire.sv
rtl/top/rdl_top_cluster.sv
rtl/top/rdl_top.sv
