// Store buffer ports and instance of the unit testbenches

  // Ports
  logic clk_i;
  logic rst_ni;
  logic sq_sb_commit_valid_i;
  sb_commit_t sq_sb_commit_i;
  logic sb_sq_commit_ready_o;
  logic sb_agu_drain_valid_ag_o;
  logic sb_agu_drain_urgent_ag_o;
  sb_drain_req_t sb_agu_drain_ag_o;
  logic agu_sb_drain_grant_ag_i;
  logic agu_sb_drain_result_valid_wb_i;
  sb_drain_result_t agu_sb_drain_result_wb_i;
  sb_index_t sb_agu_drain_head_o;
  line_data_t sb_dc_drain_data_o;
  line_mask_t sb_dc_drain_mask_o;
  store_way_t agu_sb_drain_way_wb_i;
  logic sb_dc_drain_start_valid_o;
  dc_drain_start_t sb_dc_drain_start_o;
  logic dc_sb_drain_start_ready_i;
  line_data_t sb_dc_drain_next_data_o;
  logic dc_sb_drain_done_i;
  logic [PIPE_COUNT-1:0] agu_sb_fwd_valid_tag_i;
  fwd_req_t [PIPE_COUNT-1:0] agu_sb_fwd_tag_i;
  fwd_resp_t [PIPE_COUNT-1:0] sb_agu_fwd_data_o;
  logic [MSHR_COUNT-1:0] mshr_sb_busy_i;
  dc_way_drop_t dc_way_drop_i;
  dc_way_drop_t sb_dc_head_way_o;
  logic [SB_DEPTH-1:0] sb_lq_valid_o;
  logic sb_top_empty_o;
  logic top_sb_barrier_valid_i;
  sb_barrier_t top_sb_barrier_i;
  sq_ptr_t sq_sb_head_i;
  logic sb_lq_fence_active_o;
  line_data_t dc_sb_drain_line_wb_i;
  logic sb_coh_lr_valid_o;
  line_addr_t sb_coh_lr_line_o;
  logic sb_coh_sc_valid_o;
  logic coh_sb_resv_valid_i;
  line_addr_t coh_sb_resv_line_i;
  logic sb_sq_atomic_check_valid_o;
  atomic_check_t sb_sq_atomic_check_o;
  logic sq_sb_atomic_check_ready_i;
  logic sb_tlb_sfence_valid_o;
  sfence_req_t sb_tlb_sfence_o;
  logic tlb_sb_sfence_done_i;
  logic sb_agu_wb_valid_o;
  writeback_t sb_agu_wb_o;
  logic agu_sb_wb_ready_i;

  rdl_sb u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .sq_sb_commit_valid_i(sq_sb_commit_valid_i),
      .sq_sb_commit_i(sq_sb_commit_i),
      .sb_sq_commit_ready_o(sb_sq_commit_ready_o),
      .sb_agu_drain_valid_ag_o(sb_agu_drain_valid_ag_o),
      .sb_agu_drain_urgent_ag_o(sb_agu_drain_urgent_ag_o),
      .sb_agu_drain_ag_o(sb_agu_drain_ag_o),
      .agu_sb_drain_grant_ag_i(agu_sb_drain_grant_ag_i),
      .agu_sb_drain_result_valid_wb_i(agu_sb_drain_result_valid_wb_i),
      .agu_sb_drain_result_wb_i(agu_sb_drain_result_wb_i),
      .agu_sb_drain_way_wb_i(agu_sb_drain_way_wb_i),
      .sb_agu_drain_head_o(sb_agu_drain_head_o),
      .sb_dc_drain_data_o(sb_dc_drain_data_o),
      .sb_dc_drain_mask_o(sb_dc_drain_mask_o),
      .sb_dc_drain_start_valid_o(sb_dc_drain_start_valid_o),
      .sb_dc_drain_start_o(sb_dc_drain_start_o),
      .dc_sb_drain_start_ready_i(dc_sb_drain_start_ready_i),
      .sb_dc_drain_next_data_o(sb_dc_drain_next_data_o),
      .dc_sb_drain_done_i(dc_sb_drain_done_i),
      .agu_sb_fwd_valid_tag_i(agu_sb_fwd_valid_tag_i),
      .agu_sb_fwd_tag_i(agu_sb_fwd_tag_i),
      .sb_agu_fwd_data_o(sb_agu_fwd_data_o),
      .mshr_sb_busy_i(mshr_sb_busy_i),
      .dc_way_drop_i(dc_way_drop_i),
      .sb_dc_head_way_o(sb_dc_head_way_o),
      .sb_lq_valid_o(sb_lq_valid_o),
      .sb_top_empty_o(sb_top_empty_o),
      .top_sb_barrier_valid_i(top_sb_barrier_valid_i),
      .top_sb_barrier_i(top_sb_barrier_i),
      .sq_sb_head_i(sq_sb_head_i),
      .sb_lq_fence_active_o(sb_lq_fence_active_o),
      .dc_sb_drain_line_wb_i(dc_sb_drain_line_wb_i),
      .sb_coh_lr_valid_o(sb_coh_lr_valid_o),
      .sb_coh_lr_line_o(sb_coh_lr_line_o),
      .sb_coh_sc_valid_o(sb_coh_sc_valid_o),
      .coh_sb_resv_valid_i(coh_sb_resv_valid_i),
      .coh_sb_resv_line_i(coh_sb_resv_line_i),
      .sb_sq_atomic_check_valid_o(sb_sq_atomic_check_valid_o),
      .sb_sq_atomic_check_o(sb_sq_atomic_check_o),
      .sq_sb_atomic_check_ready_i(sq_sb_atomic_check_ready_i),
      .sb_tlb_sfence_valid_o(sb_tlb_sfence_valid_o),
      .sb_tlb_sfence_o(sb_tlb_sfence_o),
      .tlb_sb_sfence_done_i(tlb_sb_sfence_done_i),
      .sb_agu_wb_valid_o(sb_agu_wb_valid_o),
      .sb_agu_wb_o(sb_agu_wb_o),
      .agu_sb_wb_ready_i(agu_sb_wb_ready_i)
  );

  // Clock
  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;
