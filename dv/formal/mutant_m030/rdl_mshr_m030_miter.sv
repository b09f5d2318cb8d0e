// MSHR mutant m030 miter

module rdl_mshr_m030_miter
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [PIPE_COUNT-1:0] agu_mshr_req_valid_data_i,
    input mshr_req_t [PIPE_COUNT-1:0] agu_mshr_req_data_i,
    input logic dc_mshr_victim_valid_i,
    input way_index_t dc_mshr_victim_way_i,
    input mesi_e dc_mshr_victim_state_i,
    input logic dc_mshr_line_ready_i,
    input logic dc_mshr_line_resp_valid_i,
    input dc_line_resp_t dc_mshr_line_resp_i,
    input logic dc_mshr_line_done_i,
    input logic coh_mshr_req_ready_i,
    input logic coh_mshr_resp_valid_i,
    input cluster_resp_t coh_mshr_resp_i,
    input logic coh_mshr_grant_ack_ready_i,
    input logic dc_mshr_snoop_inv_valid_i,
    input line_addr_t dc_mshr_snoop_inv_line_i,
    input line_addr_t coh_mshr_snoop_line_i
);

  // Every output of one copy, in port order
  typedef struct packed {
    mshr_resp_t [PIPE_COUNT-1:0] agu_resp;
    logic [MSHR_COUNT-1:0] busy;
    set_index_t victim_set;
    logic [WAY_COUNT-1:0] victim_exclude;
    logic line_valid;
    dc_line_req_t line;
    logic coh_req_valid;
    cluster_req_t coh_req;
    logic coh_resp_ready;
    logic grant_ack_valid;
    cluster_sresp_t grant_ack;
    logic [VICTIM_COUNT-1:0] victim_hit;
  } mshr_outputs_t;

  mshr_outputs_t original;
  mshr_outputs_t mutant;

  rdl_mshr u_original (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .agu_mshr_req_valid_data_i(agu_mshr_req_valid_data_i),
      .agu_mshr_req_data_i(agu_mshr_req_data_i),
      .mshr_agu_resp_data_o(original.agu_resp),
      .mshr_busy_o(original.busy),
      .mshr_dc_victim_set_o(original.victim_set),
      .mshr_dc_victim_exclude_o(original.victim_exclude),
      .dc_mshr_victim_valid_i(dc_mshr_victim_valid_i),
      .dc_mshr_victim_way_i(dc_mshr_victim_way_i),
      .dc_mshr_victim_state_i(dc_mshr_victim_state_i),
      .mshr_dc_line_valid_o(original.line_valid),
      .mshr_dc_line_o(original.line),
      .dc_mshr_line_ready_i(dc_mshr_line_ready_i),
      .dc_mshr_line_resp_valid_i(dc_mshr_line_resp_valid_i),
      .dc_mshr_line_resp_i(dc_mshr_line_resp_i),
      .dc_mshr_line_done_i(dc_mshr_line_done_i),
      .mshr_coh_req_valid_o(original.coh_req_valid),
      .mshr_coh_req_o(original.coh_req),
      .coh_mshr_req_ready_i(coh_mshr_req_ready_i),
      .coh_mshr_resp_valid_i(coh_mshr_resp_valid_i),
      .coh_mshr_resp_i(coh_mshr_resp_i),
      .mshr_coh_resp_ready_o(original.coh_resp_ready),
      .mshr_coh_grant_ack_valid_o(original.grant_ack_valid),
      .mshr_coh_grant_ack_o(original.grant_ack),
      .coh_mshr_grant_ack_ready_i(coh_mshr_grant_ack_ready_i),
      .dc_mshr_snoop_inv_valid_i(dc_mshr_snoop_inv_valid_i),
      .dc_mshr_snoop_inv_line_i(dc_mshr_snoop_inv_line_i),
      .coh_mshr_snoop_line_i(coh_mshr_snoop_line_i),
      .mshr_coh_victim_hit_o(original.victim_hit),
      .mshr_top_victim_data_o()
  );

  rdl_mshr_m030 u_mutant (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .agu_mshr_req_valid_data_i(agu_mshr_req_valid_data_i),
      .agu_mshr_req_data_i(agu_mshr_req_data_i),
      .mshr_agu_resp_data_o(mutant.agu_resp),
      .mshr_busy_o(mutant.busy),
      .mshr_dc_victim_set_o(mutant.victim_set),
      .mshr_dc_victim_exclude_o(mutant.victim_exclude),
      .dc_mshr_victim_valid_i(dc_mshr_victim_valid_i),
      .dc_mshr_victim_way_i(dc_mshr_victim_way_i),
      .dc_mshr_victim_state_i(dc_mshr_victim_state_i),
      .mshr_dc_line_valid_o(mutant.line_valid),
      .mshr_dc_line_o(mutant.line),
      .dc_mshr_line_ready_i(dc_mshr_line_ready_i),
      .dc_mshr_line_resp_valid_i(dc_mshr_line_resp_valid_i),
      .dc_mshr_line_resp_i(dc_mshr_line_resp_i),
      .dc_mshr_line_done_i(dc_mshr_line_done_i),
      .mshr_coh_req_valid_o(mutant.coh_req_valid),
      .mshr_coh_req_o(mutant.coh_req),
      .coh_mshr_req_ready_i(coh_mshr_req_ready_i),
      .coh_mshr_resp_valid_i(coh_mshr_resp_valid_i),
      .coh_mshr_resp_i(coh_mshr_resp_i),
      .mshr_coh_resp_ready_o(mutant.coh_resp_ready),
      .mshr_coh_grant_ack_valid_o(mutant.grant_ack_valid),
      .mshr_coh_grant_ack_o(mutant.grant_ack),
      .coh_mshr_grant_ack_ready_i(coh_mshr_grant_ack_ready_i),
      .dc_mshr_snoop_inv_valid_i(dc_mshr_snoop_inv_valid_i),
      .dc_mshr_snoop_inv_line_i(dc_mshr_snoop_inv_line_i),
      .coh_mshr_snoop_line_i(coh_mshr_snoop_line_i),
      .mshr_coh_victim_hit_o(mutant.victim_hit),
      .mshr_top_victim_data_o()
  );

  // Hold reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Registers of one copy, less the eviction history
  `define RDL_MSHR_STATE(copy) { \
    copy.phase_q, copy.settle_q, copy.ack_pending_q, copy.entry_q, copy.way_q, \
    copy.victim_phase_q, copy.victim_q, copy.fill_half_valid_q, copy.fill_owner_q, \
    copy.fill_state_q, copy.fill_data_q, copy.line_present_q, copy.line_busy_q, copy.line_op_q, \
    copy.line_owner_q, copy.line_way_q, copy.line_dirty_q, copy.line_victim_q, \
    copy.u_line.evict_next_q, copy.get_next_q, copy.req_stall_q, copy.req_put_q, copy.req_mshr_q, \
    copy.req_victim_q, copy.put_second_q, copy.ack_stall_q, copy.ack_id_q}

  // Start both copies from one power-up state. Registers without a reset would otherwise
  // start apart and differ at the outputs for a reason other than the mutation.
  always_comb begin
    if (!started_q) begin
      assume (`RDL_MSHR_STATE(u_original) == `RDL_MSHR_STATE(u_mutant));
    end
  end

  // Count the first cycles after reset
  logic [1:0] since_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_reset_q <= '0;
    end else if (since_reset_q != 2'd2) begin
      since_reset_q <= since_reset_q + 2'd1;
    end
  end

  // A request can claim a shared copy only after a fill, so never in the two cycles after
  // reset, because reset leaves every line of the cache invalid
`ifdef RDL_M030_CONTEXT
  always_comb begin
    for (int p = 0; p < PIPE_COUNT; p++) begin
      if (since_reset_q != 2'd2) begin
        assume (!(agu_mshr_req_valid_data_i[p] && agu_mshr_req_data_i[p].holds_shared));
      end
    end
  end
`endif

  // Outputs agree from reset, payloads while their valid is high
  always_comb begin
    assert (original.busy == mutant.busy);
    assert (original.victim_set == mutant.victim_set);
    assert (original.victim_exclude == mutant.victim_exclude);
    assert (original.coh_resp_ready == mutant.coh_resp_ready);
    for (int p = 0; p < PIPE_COUNT; p++) begin
      assert (original.agu_resp[p].accepted == mutant.agu_resp[p].accepted);
      if (original.agu_resp[p].accepted) begin
        assert (original.agu_resp[p].id == mutant.agu_resp[p].id);
      end
    end
    assert (original.line_valid == mutant.line_valid);
    if (original.line_valid) begin
      assert (original.line == mutant.line);
    end
    assert (original.coh_req_valid == mutant.coh_req_valid);
    if (original.coh_req_valid) begin
      assert (original.coh_req == mutant.coh_req);
    end
    assert (original.grant_ack_valid == mutant.grant_ack_valid);
    if (original.grant_ack_valid) begin
      assert (original.grant_ack == mutant.grant_ack);
    end
  end

  // Copies hold one state, and the histories agree once reset is two cycles back
`ifdef RDL_M030_CONTEXT
  always_comb begin
    if (started_q) begin
      assert (`RDL_MSHR_STATE(u_original) == `RDL_MSHR_STATE(u_mutant));
      if (since_reset_q != 2'd0) begin
        assert (u_original.evict_history_q[0] == u_mutant.evict_history_q[0]);
      end
      if (since_reset_q == 2'd2) begin
        assert (u_original.evict_history_q == u_mutant.evict_history_q);
      end
    end
  end
`endif

  `undef RDL_MSHR_STATE

endmodule
