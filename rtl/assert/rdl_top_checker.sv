// Top-level port assertions

module rdl_top_checker
  import rdl_pkg::*;
  import rdl_lq_pkg::*;
  import rdl_mdp_pkg::*;
  import rdl_rchk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic lsu_l2_req_valid_o,
    input cluster_req_t lsu_l2_req_o,
    input logic l2_lsu_req_ready_i,
    input logic l2_lsu_resp_valid_i,
    input cluster_resp_t l2_lsu_resp_i,
    input logic lsu_l2_resp_ready_o,
    input logic lsu_l2_sresp_valid_o,
    input cluster_sresp_t lsu_l2_sresp_o,
    input logic l2_lsu_sresp_ready_i,

    input logic coh_top_req_valid,
    input cluster_req_t coh_top_req,
    input logic top_coh_req_ready,
    input logic req_head_valid_q,
    input logic req_skid_valid_q,
    input logic req_skid_to_head,
    input logic req_push_to_skid,

    // Cache state and the way each MSHR keeps
    input mesi_e [WAY_COUNT-1:0] cache_state[SET_COUNT],
    input way_index_t [MSHR_COUNT-1:0] mshr_way,

    // Load pipe operand slot, as registered, with the entry it names
    input logic load_slot_valid_q,
    input addr_issue_t load_slot_q,
    input lq_info_t load_slot_info,

    // Retire, the LQ entries it names, and the predictor's success update
    input logic [RETIRE_WIDTH-1:0] top_lq_retire_valid,
    input lq_ptr_t [RETIRE_WIDTH-1:0] top_lq_retire_index,
    input lq_retire_train_t [RETIRE_WIDTH-1:0] lq_top_retire_train,
    input lq_info_t [LQ_DEPTH-1:0] lq_entry_info,
    input logic [LQ_DEPTH-1:0] lq_entry_ordered,
    input logic sq_top_leave_valid,
    input sq_leave_train_t sq_top_leave_train,
    input logic top_mdp_success_valid,
    input mdp_success_t top_mdp_success
);

  logic [BEAT_WIDTH-1:0] skid_data_q;
  logic [VICTIM_COUNT-1:0] put_open_q;
  logic req_fire;
  logic put_ack_fire;
  logic [VICTIM_ID_WIDTH-1:0] req_victim;
  logic [VICTIM_ID_WIDTH-1:0] ack_victim;
  logic req_held_q;
  logic req_first_upgrade;
  mesi_e req_upgrade_state;

  assign req_fire = lsu_l2_req_valid_o && l2_lsu_req_ready_i;
  assign put_ack_fire = l2_lsu_resp_valid_i && lsu_l2_resp_ready_o &&
      (l2_lsu_resp_i.op == RESP_PUT_ACK);
  assign req_victim = VICTIM_ID_WIDTH'(lsu_l2_req_o.txn_id - txn_id_t'(TXN_VICTIM_BASE));
  assign ack_victim = VICTIM_ID_WIDTH'(l2_lsu_resp_i.txn_id - txn_id_t'(TXN_VICTIM_BASE));

  // Keep the data that entered the skid
  always_ff @(posedge clk_i) begin
    if (req_push_to_skid) begin
      skid_data_q <= coh_top_req.data;
    end
  end

  // Track PutM messages the L2 has not yet taken whole
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      put_open_q <= '0;
    end else if (req_fire && (lsu_l2_req_o.op == REQ_PUT_M)) begin
      put_open_q[req_victim] <= !lsu_l2_req_o.beat;
    end
  end

  // Note the cycles in which the port register shows a request for the first time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_held_q <= 1'b0;
    end else begin
      req_held_q <= lsu_l2_req_valid_o && !l2_lsu_req_ready_i;
    end
  end

  assign req_first_upgrade = lsu_l2_req_valid_o && !req_held_q && (lsu_l2_req_o.op == REQ_GET_M) &&
      lsu_l2_req_o.holds_shared;
  assign req_upgrade_state = cache_state[lsu_l2_req_o.line_addr[SET_INDEX_WIDTH-1:0]]
      [mshr_way[mshr_id_t'(lsu_l2_req_o.txn_id)]];

  // Request port register and skid
  a_req_skid_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_skid_to_head |=> lsu_l2_req_o.data == $past(
      skid_data_q
  ));

  a_req_skid_behind_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_skid_valid_q |-> req_head_valid_q);

  a_req_ready_when_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      top_coh_req_ready == (!req_skid_valid_q && $past(
      rst_ni
  )));

  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_l2_req_valid_o && !l2_lsu_req_ready_i |=> lsu_l2_req_valid_o && $stable(
      lsu_l2_req_o
  ));

  // An upgrade is first offered while its kept way still holds the line in S. A SNOOP_INV that
  // took the S copy earlier must have cleared holds_shared.
  a_req_upgrade_still_shared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_first_upgrade |-> (req_upgrade_state == MESI_S));

  c_req_skid_put :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      req_skid_to_head ##1 lsu_l2_req_o.op == REQ_PUT_M);

  // The L2 acknowledges a PutM only after taking both beats
  a_put_ack_after_put :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      put_ack_fire |-> !put_open_q[ack_victim] &&
      !(req_head_valid_q && (lsu_l2_req_o.op == REQ_PUT_M) && (req_victim == ack_victim)));

  // Snoop response port
  a_sresp_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_l2_sresp_valid_o && !l2_lsu_sresp_ready_i |=> lsu_l2_sresp_valid_o && $stable(
      lsu_l2_sresp_o
  ));

  a_sresp_beats_adjacent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_l2_sresp_valid_o && l2_lsu_sresp_ready_i &&
      (lsu_l2_sresp_o.op == SRESP_SNOOP_ACK_DATA) && !lsu_l2_sresp_o.beat |=>
      lsu_l2_sresp_valid_o && (lsu_l2_sresp_o.op == SRESP_SNOOP_ACK_DATA) && lsu_l2_sresp_o.beat);

  // Operand slot 2 carries plain loads only
  // The LSU ignores anything else there, so the operation would never complete.
  a_load_slot_plain_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_slot_valid_q |-> (load_slot_q.target == QUEUE_LQ)
      && (load_slot_info.opcode.op == MEM_LOAD));

  // Find the retiring plain loads that are not ordered, and those whose update changes the table
  logic [RETIRE_WIDTH-1:0] retire_trains;
  logic [RETIRE_WIDTH-1:0] retire_changes;
  logic [RETIRE_WIDTH-1:0] success_matches;
  logic oldest_change_valid;
  lq_retire_train_t oldest_change;

  always_comb begin
    oldest_change_valid = 1'b0;
    oldest_change = lq_top_retire_train[0];
    for (int slot = 0; slot < RETIRE_WIDTH; slot++) begin
      retire_trains[slot] = top_lq_retire_valid[slot] &&
          (lq_entry_info[top_lq_retire_index[slot].index].opcode.op == MEM_LOAD) &&
          !lq_entry_ordered[top_lq_retire_index[slot].index];
      retire_changes[slot] = retire_trains[slot] && (!lq_top_retire_train[slot].dispatch_color.valid ||
          (lq_top_retire_train[slot].issue_color != lq_top_retire_train[slot].dispatch_color.color));
      success_matches[slot] = retire_trains[slot] &&
          (top_mdp_success.mdp_index == lq_top_retire_train[slot].mdp_index) &&
          (top_mdp_success.new_color == lq_top_retire_train[slot].issue_color);
    end
    for (int slot = RETIRE_WIDTH - 1; slot >= 0; slot--) begin
      if (retire_changes[slot]) begin
        oldest_change_valid = 1'b1;
        oldest_change = lq_top_retire_train[slot];
      end
    end
  end

  // Success updates come only from a plain load that retires unordered, or a store that leaves
  // having set no bit. LR, SC, AMO, FENCE and SFENCE.VMA entries never train.
  a_success_load_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      top_mdp_success_valid && !top_mdp_success.store |-> |success_matches);

  a_success_store_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      top_mdp_success_valid && top_mdp_success.store |->
      sq_top_leave_valid && !sq_top_leave_train.set_bits);

  // The oldest retiring load whose update changes its entry gets the cycle's update
  a_success_oldest_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      oldest_change_valid |-> top_mdp_success_valid && !top_mdp_success.store &&
      (top_mdp_success.mdp_index == oldest_change.mdp_index) &&
      (top_mdp_success.new_color == oldest_change.issue_color));

  c_success_load_beside_commit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      retire_changes[0] && top_lq_retire_valid[1] &&
      lq_op_commits(
      lq_entry_info[top_lq_retire_index[1].index].opcode.op
  ));

endmodule

bind rdl_top rdl_top_checker u_rdl_top_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .lsu_l2_req_valid_o(lsu_l2_req_valid_o),
    .lsu_l2_req_o(lsu_l2_req_o),
    .l2_lsu_req_ready_i(l2_lsu_req_ready_i),
    .l2_lsu_resp_valid_i(l2_lsu_resp_valid_i),
    .l2_lsu_resp_i(l2_lsu_resp_i),
    .lsu_l2_resp_ready_o(lsu_l2_resp_ready_o),
    .lsu_l2_sresp_valid_o(lsu_l2_sresp_valid_o),
    .lsu_l2_sresp_o(lsu_l2_sresp_o),
    .l2_lsu_sresp_ready_i(l2_lsu_sresp_ready_i),
    .coh_top_req_valid(u_cluster.coh_top_req_valid_i),
    .coh_top_req(u_cluster.coh_top_req_i),
    .top_coh_req_ready(u_cluster.top_coh_req_ready_o),
    .req_head_valid_q(u_cluster.req_head_valid_q),
    .req_skid_valid_q(u_cluster.req_skid_valid_q),
    .req_skid_to_head(u_cluster.req_skid_to_head),
    .req_push_to_skid(u_cluster.req_push_to_skid),
    .cache_state(u_dc.state_q),
    .mshr_way(u_mshr.way_q),
    .load_slot_valid_q(addr_valid_q[rdl_pkg::LOAD_PIPE]),
    .load_slot_q(addr_q[rdl_pkg::LOAD_PIPE]),
    .load_slot_info(lq_agu_info_ag[rdl_pkg::LOAD_PIPE]),
    .top_lq_retire_valid(top_lq_retire_valid),
    .top_lq_retire_index(top_lq_retire_index),
    .lq_top_retire_train(lq_top_retire_train),
    .lq_entry_info(u_lq.entry_info),
    .lq_entry_ordered(u_lq.entry_ordered),
    .sq_top_leave_valid(sq_top_leave_valid),
    .sq_top_leave_train(sq_top_leave_train),
    .top_mdp_success_valid(top_mdp_success_valid),
    .top_mdp_success(top_mdp_success)
);
