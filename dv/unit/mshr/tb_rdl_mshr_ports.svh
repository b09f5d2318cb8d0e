// MSHR ports and instance of the unit testbenches

  // Clock and reset
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = ~clk_i;

  // Pipe and cache side
  logic [PIPE_COUNT-1:0] agu_mshr_req_valid_data;
  mshr_req_t [PIPE_COUNT-1:0] agu_mshr_req_data;
  mshr_resp_t [PIPE_COUNT-1:0] mshr_agu_resp_data;
  logic [MSHR_COUNT-1:0] mshr_busy;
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

  // Coherence side
  logic mshr_coh_req_valid;
  cluster_req_t mshr_coh_req;
  logic coh_mshr_req_ready;
  logic coh_mshr_resp_valid;
  cluster_resp_t coh_mshr_resp;
  logic mshr_coh_resp_ready;
  logic mshr_coh_grant_ack_valid;
  cluster_sresp_t mshr_coh_grant_ack;
  logic coh_mshr_grant_ack_ready;
  line_addr_t coh_mshr_snoop_line;
  logic [VICTIM_COUNT-1:0] mshr_coh_victim_hit;
  line_data_t [VICTIM_COUNT-1:0] mshr_top_victim_data;

  rdl_mshr u_mshr (
      .clk_i,
      .rst_ni,
      .agu_mshr_req_valid_data_i(agu_mshr_req_valid_data),
      .agu_mshr_req_data_i(agu_mshr_req_data),
      .mshr_agu_resp_data_o(mshr_agu_resp_data),
      .mshr_busy_o(mshr_busy),
      .mshr_dc_victim_set_o(mshr_dc_victim_set),
      .mshr_dc_victim_exclude_o(mshr_dc_victim_exclude),
      .dc_mshr_victim_valid_i(dc_mshr_victim_valid),
      .dc_mshr_victim_way_i(dc_mshr_victim_way),
      .dc_mshr_victim_state_i(dc_mshr_victim_state),
      .mshr_dc_line_valid_o(mshr_dc_line_valid),
      .mshr_dc_line_o(mshr_dc_line),
      .dc_mshr_line_ready_i(dc_mshr_line_ready),
      .dc_mshr_line_resp_valid_i(dc_mshr_line_resp_valid),
      .dc_mshr_line_resp_i(dc_mshr_line_resp),
      .dc_mshr_line_done_i(dc_mshr_line_done),
      .mshr_coh_req_valid_o(mshr_coh_req_valid),
      .mshr_coh_req_o(mshr_coh_req),
      .coh_mshr_req_ready_i(coh_mshr_req_ready),
      .coh_mshr_resp_valid_i(coh_mshr_resp_valid),
      .coh_mshr_resp_i(coh_mshr_resp),
      .mshr_coh_resp_ready_o(mshr_coh_resp_ready),
      .mshr_coh_grant_ack_valid_o(mshr_coh_grant_ack_valid),
      .mshr_coh_grant_ack_o(mshr_coh_grant_ack),
      .coh_mshr_grant_ack_ready_i(coh_mshr_grant_ack_ready),
      .dc_mshr_snoop_inv_valid_i(dc_mshr_snoop_inv_valid),
      .dc_mshr_snoop_inv_line_i(dc_mshr_snoop_inv_line),
      .coh_mshr_snoop_line_i(coh_mshr_snoop_line),
      .mshr_coh_victim_hit_o(mshr_coh_victim_hit),
      .mshr_top_victim_data_o(mshr_top_victim_data)
  );

  // Idle the pipe requests and the cache answers
  task automatic idle_pipe_and_cache(logic victim_valid);
    agu_mshr_req_valid_data = '0;
    agu_mshr_req_data = '0;
    dc_mshr_victim_valid = victim_valid;
    dc_mshr_victim_way = '0;
    dc_mshr_victim_state = MESI_I;
    dc_mshr_line_ready = 1'b0;
    dc_mshr_line_resp_valid = 1'b0;
    dc_mshr_line_resp = '0;
    dc_mshr_line_done = 1'b0;
  endtask
