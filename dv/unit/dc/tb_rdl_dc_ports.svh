// Data cache ports and instance of the unit testbenches

  // Pipe side
  logic load_pipe_enable;
  logic [PIPE_COUNT-1:0] dc_agu_tag_block_ag;
  logic [PIPE_COUNT-1:0] agu_dc_tag_read_valid_ag;
  set_index_t [PIPE_COUNT-1:0] agu_dc_tag_read_set_ag;
  cache_tag_t [PIPE_COUNT-1:0] agu_dc_lookup_tag_tag;
  dc_lookup_t [PIPE_COUNT-1:0] dc_agu_lookup_tag;
  logic [PIPE_COUNT-1:0] agu_dc_bank_req_valid_tag;
  dc_bank_req_t [PIPE_COUNT-1:0] agu_dc_bank_req_tag;
  logic [PIPE_COUNT-1:0][BANK_COUNT-1:0] agu_dc_bank_hint_tag;
  logic [PIPE_COUNT-1:0] dc_agu_bank_grant_tag;
  data_t [PIPE_COUNT-1:0] dc_agu_read_data;
  logic agu_dc_drain_write_valid_wb;
  dc_drain_write_t agu_dc_drain_write_wb;
  line_data_t sb_dc_drain_data;
  line_mask_t sb_dc_drain_mask;

  // Drain side
  logic sb_dc_drain_start_valid;
  dc_drain_start_t sb_dc_drain_start;
  logic dc_sb_drain_start_ready;
  line_data_t sb_dc_drain_next_data;
  logic dc_sb_drain_done;
  dc_way_drop_t sb_dc_head_way;
  dc_way_drop_t dc_way_drop;

  // MSHR side
  set_index_t mshr_dc_victim_set;
  logic [WAY_COUNT-1:0] mshr_dc_victim_exclude;
  logic dc_mshr_victim_valid;
  way_index_t dc_mshr_victim_way;
  mesi_e dc_mshr_victim_state;
  logic mshr_dc_line_valid;
  dc_line_req_t mshr_dc_line;
  logic dc_mshr_line_ready;
  logic dc_mshr_line_resp_valid;
  dc_line_resp_t dc_mshr_line_resp;
  logic dc_mshr_line_done;
  logic dc_mshr_snoop_inv_valid;
  line_addr_t dc_mshr_snoop_inv_line;

  // Snoop side
  logic coh_dc_snoop_valid;
  cluster_snoop_t coh_dc_snoop;
  logic dc_coh_snoop_accept;
  logic dc_coh_snoop_pinned;
  logic dc_coh_snoop_result_valid;
  mesi_e dc_coh_snoop_state;
  line_data_t dc_coh_snoop_data;
  logic [BEAT_COUNT-1:0] coh_dc_snoop_data_wait;
  logic dc_top_line_gone_valid;
  line_addr_t dc_top_line_gone;

  rdl_dc u_dc (
      .clk_i(clk),
      .rst_ni(rst_n),
      .top_dc_load_pipe_enable_i(load_pipe_enable),
      .dc_agu_tag_block_ag_o(dc_agu_tag_block_ag),
      .agu_dc_tag_read_valid_ag_i(agu_dc_tag_read_valid_ag),
      .agu_dc_tag_read_set_ag_i(agu_dc_tag_read_set_ag),
      .agu_dc_lookup_tag_tag_i(agu_dc_lookup_tag_tag),
      .dc_agu_lookup_tag_o(dc_agu_lookup_tag),
      .agu_dc_bank_req_valid_tag_i(agu_dc_bank_req_valid_tag),
      .agu_dc_bank_req_tag_i(agu_dc_bank_req_tag),
      .agu_dc_bank_hint_tag_i(agu_dc_bank_hint_tag),
      .dc_agu_bank_grant_tag_o(dc_agu_bank_grant_tag),
      .dc_agu_read_data_o(dc_agu_read_data),
      .agu_dc_drain_write_valid_wb_i(agu_dc_drain_write_valid_wb),
      .agu_dc_drain_write_wb_i(agu_dc_drain_write_wb),
      .sb_dc_drain_data_i(sb_dc_drain_data),
      .sb_dc_drain_mask_i(sb_dc_drain_mask),
      .dc_sb_drain_line_wb_o(),
      .sb_dc_drain_start_valid_i(sb_dc_drain_start_valid),
      .sb_dc_drain_start_i(sb_dc_drain_start),
      .dc_sb_drain_start_ready_o(dc_sb_drain_start_ready),
      .sb_dc_drain_next_data_i(sb_dc_drain_next_data),
      .dc_sb_drain_done_o(dc_sb_drain_done),
      .sb_dc_head_way_i(sb_dc_head_way),
      .mshr_dc_victim_set_i(mshr_dc_victim_set),
      .mshr_dc_victim_exclude_i(mshr_dc_victim_exclude),
      .dc_mshr_victim_valid_o(dc_mshr_victim_valid),
      .dc_mshr_victim_way_o(dc_mshr_victim_way),
      .dc_mshr_victim_state_o(dc_mshr_victim_state),
      .mshr_dc_line_valid_i(mshr_dc_line_valid),
      .mshr_dc_line_i(mshr_dc_line),
      .dc_mshr_line_ready_o(dc_mshr_line_ready),
      .dc_mshr_line_resp_valid_o(dc_mshr_line_resp_valid),
      .dc_mshr_line_resp_o(dc_mshr_line_resp),
      .dc_mshr_line_done_o(dc_mshr_line_done),
      .coh_dc_snoop_valid_i(coh_dc_snoop_valid),
      .coh_dc_snoop_i(coh_dc_snoop),
      .dc_coh_snoop_accept_o(dc_coh_snoop_accept),
      .dc_coh_snoop_pinned_o(dc_coh_snoop_pinned),
      .dc_coh_snoop_result_valid_o(dc_coh_snoop_result_valid),
      .dc_coh_snoop_state_o(dc_coh_snoop_state),
      .dc_coh_snoop_data_o(dc_coh_snoop_data),
      .coh_dc_snoop_data_wait_i(coh_dc_snoop_data_wait),
      .dc_top_line_gone_valid_o(dc_top_line_gone_valid),
      .dc_top_line_gone_o(dc_top_line_gone),
      .dc_mshr_snoop_inv_valid_o(dc_mshr_snoop_inv_valid),
      .dc_mshr_snoop_inv_line_o(dc_mshr_snoop_inv_line),
      .dc_way_drop_o(dc_way_drop)
  );
