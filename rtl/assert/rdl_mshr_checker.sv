// MSHR assertions

module rdl_mshr_checker
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [PIPE_COUNT-1:0] agu_mshr_req_valid_data_i,
    input mshr_req_t [PIPE_COUNT-1:0] agu_mshr_req_data_i,
    input mshr_resp_t [PIPE_COUNT-1:0] mshr_agu_resp_data_o,
    input logic [MSHR_COUNT-1:0] mshr_busy_o,
    input logic [WAY_COUNT-1:0] mshr_dc_victim_exclude_o,
    input logic dc_mshr_victim_valid_i,
    input way_index_t dc_mshr_victim_way_i,
    input logic mshr_dc_line_valid_o,
    input dc_line_req_t mshr_dc_line_o,
    input logic dc_mshr_line_ready_i,
    input logic dc_mshr_line_resp_valid_i,
    input dc_line_resp_t dc_mshr_line_resp_i,
    input logic dc_mshr_line_done_i,
    input logic mshr_coh_req_valid_o,
    input cluster_req_t mshr_coh_req_o,
    input logic coh_mshr_req_ready_i,
    input logic coh_mshr_resp_valid_i,
    input cluster_resp_t coh_mshr_resp_i,
    input logic mshr_coh_resp_ready_o,
    input logic mshr_coh_grant_ack_valid_o,
    input cluster_sresp_t mshr_coh_grant_ack_o,
    input logic coh_mshr_grant_ack_ready_i,
    input logic dc_mshr_snoop_inv_valid_i,
    input line_addr_t dc_mshr_snoop_inv_line_i,

    input logic [MSHR_COUNT-1:0] entry_free,
    input logic [MSHR_COUNT-1:0] entry_granting,
    input line_addr_t [MSHR_COUNT-1:0] entry_line,
    input logic [PIPE_COUNT-1:0] request_alloc,
    input mshr_id_t [PIPE_COUNT-1:0] alloc_id,
    input logic [VICTIM_COUNT-1:0] victim_reading,
    input logic [VICTIM_COUNT-1:0] victim_known,
    input logic [VICTIM_COUNT-1:0] victim_waiting_ack,
    input line_addr_t [VICTIM_COUNT-1:0] victim_line,
    input line_data_t [VICTIM_COUNT-1:0] mshr_top_victim_data_o,
    input logic [BEAT_COUNT-1:0] fill_half_valid_q,
    input mshr_id_t fill_owner_q,
    input logic line_present_q,
    input logic line_busy_q,
    input logic line_evict_q,
    input logic line_dirty_q,
    input logic [MSHR_COUNT-1:0] entry_victim,
    input logic evict_fire,
    input mshr_id_t evict_owner,
    input logic evict_skip,
    input mshr_id_t evict_skip_id
);

  logic req_fire;
  logic resp_fire;
  logic resp_data;
  logic ack_fire;

  assign req_fire = mshr_coh_req_valid_o && coh_mshr_req_ready_i;
  assign resp_fire = coh_mshr_resp_valid_i && mshr_coh_resp_ready_o;
  assign resp_data = (coh_mshr_resp_i.op != RESP_PUT_ACK) &&
      (coh_mshr_resp_i.op != RESP_GRANT_M_CLEAN);
  assign ack_fire = mshr_coh_grant_ack_valid_o && coh_mshr_grant_ack_ready_i;

  // One MSHR per line
  for (genvar i = 0; i < MSHR_COUNT; i++) begin : g_unique_outer
    for (genvar j = i + 1; j < MSHR_COUNT; j++) begin : g_unique_inner
      a_line_unique :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !entry_free[i] && !entry_free[j] |-> entry_line[i] != entry_line[j]);
    end
  end

  // Pipes on one line share the answer
  for (genvar p = 1; p < PIPE_COUNT; p++) begin : g_same_line
    for (genvar q = 0; q < p; q++) begin : g_lower
      a_same_line_same_answer :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          agu_mshr_req_valid_data_i[p] && agu_mshr_req_valid_data_i[q] &&
          (agu_mshr_req_data_i[p].line_addr == agu_mshr_req_data_i[q].line_addr) |->
          mshr_agu_resp_data_o[p] == mshr_agu_resp_data_o[q]);
    end
  end

  // Answers only for requests
  for (genvar p = 0; p < PIPE_COUNT; p++) begin : g_pipe
    a_answer_needs_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mshr_agu_resp_data_o[p].accepted |-> agu_mshr_req_valid_data_i[p]);

    a_merge_holds_line :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mshr_agu_resp_data_o[p].accepted && mshr_busy_o[mshr_agu_resp_data_o[p].id] |->
        entry_line[mshr_agu_resp_data_o[p].id] == agu_mshr_req_data_i[p].line_addr);

    // Answer of the previous cycle
    mshr_id_t   answer_id_q;
    line_addr_t answer_line_q;

    always_ff @(posedge clk_i) begin
      answer_id_q   <= mshr_agu_resp_data_o[p].id;
      answer_line_q <= agu_mshr_req_data_i[p].line_addr;
    end

    a_new_entry_holds_line :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mshr_agu_resp_data_o[p].accepted && !mshr_busy_o[mshr_agu_resp_data_o[p].id] |=>
        mshr_busy_o[answer_id_q] && (entry_line[answer_id_q] == answer_line_q));

    a_alloc_takes_free_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        request_alloc[p] |-> entry_free[alloc_id[p]]);
  end

  // At most two allocations a cycle, each to its own entry
  localparam int unsigned ALLOC_LIMIT = 2;

  a_alloc_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(request_alloc) <= ALLOC_LIMIT);

  for (genvar p = 1; p < PIPE_COUNT; p++) begin : g_alloc_pair
    for (genvar q = 0; q < p; q++) begin : g_lower
      a_two_allocations_differ :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          request_alloc[p] && request_alloc[q] |-> alloc_id[p] != alloc_id[q]);

      a_allocations_new_lines :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          request_alloc[p] && request_alloc[q] |->
          agu_mshr_req_data_i[p].line_addr != agu_mshr_req_data_i[q].line_addr);
    end
  end

  // Busy rises only after allocation
  for (genvar k = 0; k < MSHR_COUNT; k++) begin : g_busy
    logic [PIPE_COUNT-1:0] alloc_here;

    for (genvar p = 0; p < PIPE_COUNT; p++) begin : g_pipe
      assign alloc_here[p] = request_alloc[p] && (alloc_id[p] == mshr_id_t'(k));
    end

    logic alloc_before_q;

    always_ff @(posedge clk_i) begin
      alloc_before_q <= |alloc_here;
    end

    a_busy_after_alloc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !mshr_busy_o[k] ##1 mshr_busy_o[k] |-> alloc_before_q);
  end

  // Victim choice and line operations
  a_line_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mshr_dc_line_valid_o && !dc_mshr_line_ready_i |=>
      mshr_dc_line_valid_o && $stable(
      mshr_dc_line_o
  ));

  a_evict_uses_offered_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mshr_dc_line_valid_o && !line_present_q && (mshr_dc_line_o.op == LINE_EVICT) |->
      dc_mshr_victim_valid_i && (mshr_dc_line_o.way == dc_mshr_victim_way_i) &&
      !mshr_dc_victim_exclude_o[mshr_dc_line_o.way]);

  a_one_line_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_busy_q |-> !mshr_dc_line_valid_o);

  a_done_matches_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dc_mshr_line_done_i |-> line_busy_q && !line_evict_q);

  a_resp_matches_evict :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dc_mshr_line_resp_valid_i |-> line_busy_q && line_evict_q);

  // A snoop can take a dirty victim before its eviction is read, never make a clean one dirty
  a_evict_state_as_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dc_mshr_line_resp_valid_i && (dc_mshr_line_resp_i.state == MESI_M) |-> line_dirty_q);

  // Request channel handshake
  // A SNOOP_INV of its line clears holds_shared of a stalled Get, and nothing else may change.
  logic req_snooped;
  cluster_req_t req_kept;

  assign req_snooped = dc_mshr_snoop_inv_valid_i &&
      (mshr_coh_req_o.line_addr == dc_mshr_snoop_inv_line_i);

  always_comb begin
    req_kept = mshr_coh_req_o;
    req_kept.holds_shared = mshr_coh_req_o.holds_shared && !req_snooped;
  end

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mshr_coh_req_valid_o && !coh_mshr_req_ready_i |=>
      mshr_coh_req_valid_o && (mshr_coh_req_o == $past(
      req_kept
  )));

  a_put_beats_adjacent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_fire && (mshr_coh_req_o.op == REQ_PUT_M) && !mshr_coh_req_o.beat |=>
      mshr_coh_req_valid_o && (mshr_coh_req_o.op == REQ_PUT_M) && mshr_coh_req_o.beat &&
      (mshr_coh_req_o.txn_id == $past(
      mshr_coh_req_o.txn_id
  )));

  // No Get overtakes a write-back of its line
  for (genvar v = 0; v < VICTIM_COUNT; v++) begin : g_victim
    a_get_after_put_ack :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mshr_coh_req_valid_o && (mshr_coh_req_o.op != REQ_PUT_M) && victim_known[v] |->
        mshr_coh_req_o.line_addr != victim_line[v]);

    a_get_waits_victim_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni) mshr_coh_req_valid_o && !$past(
        mshr_coh_req_valid_o
    ) && (mshr_coh_req_o.op != REQ_PUT_M) && victim_reading[v] |->
        mshr_coh_req_o.line_addr[SET_INDEX_WIDTH-1:0] != victim_line[v][SET_INDEX_WIDTH-1:0]);

    // The request port skid reads PutM data again until the PutAck
    a_victim_data_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) victim_known[v] && $past(
        victim_known[v]
    ) |-> mshr_top_victim_data_o[v] == $past(
        mshr_top_victim_data_o[v]
    ));
  end

  // Responses
  a_put_ack_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coh_mshr_resp_valid_i && (coh_mshr_resp_i.op == RESP_PUT_ACK) |-> mshr_coh_resp_ready_o);

  a_put_ack_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resp_fire && (coh_mshr_resp_i.op == RESP_PUT_ACK) |->
      (coh_mshr_resp_i.txn_id >= txn_id_t'(TXN_VICTIM_BASE)) &&
      victim_waiting_ack[VICTIM_ID_WIDTH'(coh_mshr_resp_i.txn_id - txn_id_t'(TXN_VICTIM_BASE))]);

  a_grant_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resp_fire && (coh_mshr_resp_i.op != RESP_PUT_ACK) |->
      (coh_mshr_resp_i.txn_id < txn_id_t'(MSHR_COUNT)) &&
      entry_granting[mshr_id_t'(coh_mshr_resp_i.txn_id)]);

  a_grant_first_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resp_fire && resp_data && !coh_mshr_resp_i.beat |-> fill_half_valid_q == '0);

  a_grant_second_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resp_fire && resp_data && coh_mshr_resp_i.beat |->
      fill_half_valid_q == 2'b01 && fill_owner_q == mshr_id_t'(coh_mshr_resp_i.txn_id));

  a_clean_grant_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resp_fire && (coh_mshr_resp_i.op == RESP_GRANT_M_CLEAN) |-> !coh_mshr_resp_i.beat);

  // Count evictions of other entries while each entry waits for its own
  localparam int unsigned PASS_WIDTH = MSHR_ID_WIDTH + 1;

  logic [MSHR_COUNT-1:0][PASS_WIDTH-1:0] evict_passed_q;

  for (genvar k = 0; k < MSHR_COUNT; k++) begin : g_evict_fair
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        evict_passed_q[k] <= '0;
      end else if (!entry_victim[k] || (evict_skip && (evict_skip_id == mshr_id_t'(k)))) begin
        evict_passed_q[k] <= '0;
      end else if (evict_fire && (evict_owner != mshr_id_t'(k)) && (evict_passed_q[k] != '1)) begin
        evict_passed_q[k] <= evict_passed_q[k] + 1'b1;
      end
    end

    // Round robin lets at most every other entry evict once before this one is tried
    a_evict_not_starved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        evict_passed_q[k] < PASS_WIDTH'(MSHR_COUNT));
  end

  // GrantAck channel
  a_ack_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mshr_coh_grant_ack_valid_o && !coh_mshr_grant_ack_ready_i |=>
      mshr_coh_grant_ack_valid_o && $stable(
      mshr_coh_grant_ack_o
  ));

  a_ack_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ack_fire |-> (mshr_coh_grant_ack_o.op == SRESP_GRANT_ACK) &&
      (mshr_coh_grant_ack_o.txn_id < txn_id_t'(MSHR_COUNT)));

endmodule

// Name the victim phases by their package. The wildcard import of rdl_mshr brings in only the
// names that its own code uses, and it never uses VICTIM_PUT or VICTIM_ACK.
bind rdl_mshr rdl_mshr_checker u_rdl_mshr_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .agu_mshr_req_valid_data_i(agu_mshr_req_valid_data_i),
    .agu_mshr_req_data_i(agu_mshr_req_data_i),
    .mshr_agu_resp_data_o(mshr_agu_resp_data_o),
    .mshr_busy_o(mshr_busy_o),
    .mshr_dc_victim_exclude_o(mshr_dc_victim_exclude_o),
    .dc_mshr_victim_valid_i(dc_mshr_victim_valid_i),
    .dc_mshr_victim_way_i(dc_mshr_victim_way_i),
    .mshr_dc_line_valid_o(mshr_dc_line_valid_o),
    .mshr_dc_line_o(mshr_dc_line_o),
    .dc_mshr_line_ready_i(dc_mshr_line_ready_i),
    .dc_mshr_line_resp_valid_i(dc_mshr_line_resp_valid_i),
    .dc_mshr_line_resp_i(dc_mshr_line_resp_i),
    .dc_mshr_line_done_i(dc_mshr_line_done_i),
    .mshr_coh_req_valid_o(mshr_coh_req_valid_o),
    .mshr_coh_req_o(mshr_coh_req_o),
    .coh_mshr_req_ready_i(coh_mshr_req_ready_i),
    .coh_mshr_resp_valid_i(coh_mshr_resp_valid_i),
    .coh_mshr_resp_i(coh_mshr_resp_i),
    .mshr_coh_resp_ready_o(mshr_coh_resp_ready_o),
    .mshr_coh_grant_ack_valid_o(mshr_coh_grant_ack_valid_o),
    .mshr_coh_grant_ack_o(mshr_coh_grant_ack_o),
    .coh_mshr_grant_ack_ready_i(coh_mshr_grant_ack_ready_i),
    .dc_mshr_snoop_inv_valid_i(dc_mshr_snoop_inv_valid_i),
    .dc_mshr_snoop_inv_line_i(dc_mshr_snoop_inv_line_i),
    .entry_free(entry_free),
    .entry_granting({
      phase_q[7] == MSHR_GRANT,
      phase_q[6] == MSHR_GRANT,
      phase_q[5] == MSHR_GRANT,
      phase_q[4] == MSHR_GRANT,
      phase_q[3] == MSHR_GRANT,
      phase_q[2] == MSHR_GRANT,
      phase_q[1] == MSHR_GRANT,
      phase_q[0] == MSHR_GRANT
    }),
    .entry_line({
      entry_q[7].line_addr,
      entry_q[6].line_addr,
      entry_q[5].line_addr,
      entry_q[4].line_addr,
      entry_q[3].line_addr,
      entry_q[2].line_addr,
      entry_q[1].line_addr,
      entry_q[0].line_addr
    }),
    .request_alloc(request_alloc),
    .alloc_id(alloc_id),
    .victim_reading({
      victim_phase_q[1] == rdl_mshr_pkg::VICTIM_READ, victim_phase_q[0] == rdl_mshr_pkg::VICTIM_READ
    }),
    .victim_known({
      victim_phase_q[1] == rdl_mshr_pkg::VICTIM_PUT || victim_phase_q[1] == rdl_mshr_pkg::VICTIM_ACK,
      victim_phase_q[0] == rdl_mshr_pkg::VICTIM_PUT || victim_phase_q[0] == rdl_mshr_pkg::VICTIM_ACK
    }),
    .victim_waiting_ack({
      victim_phase_q[1] == rdl_mshr_pkg::VICTIM_ACK, victim_phase_q[0] == rdl_mshr_pkg::VICTIM_ACK
    }),
    .victim_line({victim_q[1].tag, victim_q[1].set, victim_q[0].tag, victim_q[0].set}),
    .mshr_top_victim_data_o(mshr_top_victim_data_o),
    .fill_half_valid_q(fill_half_valid_q),
    .fill_owner_q(fill_owner_q),
    .line_present_q(line_present_q),
    .line_busy_q(line_busy_q),
    .line_evict_q(line_op_q == LINE_EVICT),
    .line_dirty_q(line_dirty_q),
    .entry_victim({
      phase_q[7] == MSHR_VICTIM,
      phase_q[6] == MSHR_VICTIM,
      phase_q[5] == MSHR_VICTIM,
      phase_q[4] == MSHR_VICTIM,
      phase_q[3] == MSHR_VICTIM,
      phase_q[2] == MSHR_VICTIM,
      phase_q[1] == MSHR_VICTIM,
      phase_q[0] == MSHR_VICTIM
    }),
    .evict_fire(evict_fire),
    .evict_owner(line_id),
    .evict_skip(u_line.evict_found && u_line.evict_port && !u_line.evict_ready),
    .evict_skip_id(u_line.evict_id)
);
