// Coherence agent assertions

module rdl_coh_checker
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic mshr_coh_req_valid_i,
    input cluster_req_t mshr_coh_req_i,
    input logic coh_mshr_req_ready_o,
    input logic coh_mshr_resp_valid_o,
    input cluster_resp_t coh_mshr_resp_o,
    input logic mshr_coh_resp_ready_i,
    input logic mshr_coh_grant_ack_valid_i,
    input cluster_sresp_t mshr_coh_grant_ack_i,
    input logic coh_mshr_grant_ack_ready_o,
    input logic coh_top_req_valid_o,
    input cluster_req_t coh_top_req_o,
    input logic top_coh_req_ready_i,
    input logic top_coh_resp_valid_i,
    input cluster_resp_t top_coh_resp_i,
    input logic coh_top_resp_ready_o,
    input logic top_coh_snoop_valid_i,
    input cluster_snoop_t top_coh_snoop_i,
    input logic coh_top_snoop_ready_o,
    input logic coh_top_sresp_valid_o,
    input cluster_sresp_t coh_top_sresp_o,
    input logic top_coh_sresp_ready_i,
    input logic coh_dc_snoop_valid_o,
    input logic dc_coh_snoop_accept_i,
    input logic dc_coh_snoop_result_valid_i,
    input mesi_e dc_coh_snoop_state_i,
    input logic [VICTIM_COUNT-1:0] mshr_coh_victim_hit_i,
    input logic sb_coh_lr_valid_i,
    input logic sb_coh_sc_valid_i,
    input logic [1:0] phase_q,
    input logic with_data,
    input logic state_m_q,
    input logic beat_load,
    input logic beat_index,
    input logic sresp_load,
    input logic [BEAT_COUNT-1:0] coh_dc_snoop_data_wait_o,
    input logic pin_hold,
    input logic lr_hold,
    input logic resv_valid,
    input logic resv_hold
);

  localparam logic [1:0] PHASE_IDLE = 2'd0;
  localparam logic [1:0] PHASE_LOOKUP = 2'd1;
  localparam logic [1:0] PHASE_FIRST = 2'd2;
  localparam logic [1:0] PHASE_SECOND = 2'd3;
  localparam int unsigned HOLD_LIMIT = 16 + 64;

  logic reset_active;
  logic req_fire;
  logic sresp_fire;
  logic snoop_response_due;
  logic snoop_beat0_taken;

  assign reset_active = !rst_ni;
  assign req_fire = coh_top_req_valid_o && top_coh_req_ready_i;
  assign sresp_fire = coh_top_sresp_valid_o && top_coh_sresp_ready_i;
  assign snoop_response_due = (phase_q == PHASE_FIRST) || (phase_q == PHASE_SECOND);
  assign snoop_beat0_taken = sresp_fire && (coh_top_sresp_o.op == SRESP_SNOOP_ACK_DATA) &&
      !coh_top_sresp_o.beat;

  // Request and response channels pass without a bubble
  a_req_through :
  assert property (@(posedge clk_i) disable iff (reset_active)
      (coh_top_req_valid_o == mshr_coh_req_valid_i) &&
      (coh_mshr_req_ready_o == top_coh_req_ready_i) &&
      (!mshr_coh_req_valid_i || coh_top_req_o == mshr_coh_req_i));

  // Compare ready by identity, because the MSHR ready reads the beat field of an idle response,
  // which can be x in a four-state run
  a_resp_through :
  assert property (@(posedge clk_i) disable iff (reset_active)
      (coh_mshr_resp_valid_o == top_coh_resp_valid_i) &&
      (coh_top_resp_ready_o === mshr_coh_resp_ready_i) &&
      (!top_coh_resp_valid_i || coh_mshr_resp_o == top_coh_resp_i));

  // A SNOOP_INV that takes the S copy of its line clears holds_shared of a waiting Get, and nothing
  // else may change.
  logic req_snooped;
  cluster_req_t req_kept;

  assign req_snooped = dc_coh_snoop_result_valid_i && (dc_coh_snoop_state_i != MESI_I) &&
      (top_coh_snoop_i.op == SNOOP_INV) && (top_coh_snoop_i.line_addr == coh_top_req_o.line_addr);

  always_comb begin
    req_kept = coh_top_req_o;
    req_kept.holds_shared = coh_top_req_o.holds_shared && !req_snooped;
  end

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (reset_active)
      coh_top_req_valid_o && !top_coh_req_ready_i |=>
      coh_top_req_valid_o && (coh_top_req_o == $past(
      req_kept
  )));

  a_put_beats_adjacent :
  assert property (@(posedge clk_i) disable iff (reset_active)
      req_fire && (coh_top_req_o.op == REQ_PUT_M) && !coh_top_req_o.beat |=>
      coh_top_req_valid_o && (coh_top_req_o.op == REQ_PUT_M) && coh_top_req_o.beat);

  // The response register is the port register: it holds its transfer until the L2 takes it
  a_sresp_stable :
  assert property (@(posedge clk_i) disable iff (reset_active)
      coh_top_sresp_valid_o && !top_coh_sresp_ready_i |=> coh_top_sresp_valid_o && $stable(
      coh_top_sresp_o
  ));

  a_sresp_load_free :
  assert property (@(posedge clk_i) disable iff (reset_active)
      sresp_load |-> !coh_top_sresp_valid_o || top_coh_sresp_ready_i);

  // A GrantAck enters an empty register and never while a snoop response is due
  a_grant_ack_empty :
  assert property (@(posedge clk_i) disable iff (reset_active)
      coh_mshr_grant_ack_ready_o |-> !coh_top_sresp_valid_o && !snoop_response_due);

  a_grant_ack_load :
  assert property (@(posedge clk_i) disable iff (reset_active)
      mshr_coh_grant_ack_valid_i && coh_mshr_grant_ack_ready_o |=> coh_top_sresp_valid_o &&
      (coh_top_sresp_o == $past(
      mshr_coh_grant_ack_i
  )));

  // Snoop responses
  a_snoop_resp_op :
  assert property (@(posedge clk_i) disable iff (reset_active)
      beat_load |=> (coh_top_sresp_o.op == ($past(
      with_data
  ) ? SRESP_SNOOP_ACK_DATA : SRESP_SNOOP_ACK)) && (coh_top_sresp_o.line_addr == $past(
      top_coh_snoop_i.line_addr
  )) && (coh_top_sresp_o.txn_id == '0) && (coh_top_sresp_o.beat == $past(
      beat_index
  )));

  a_snoop_ack_one_beat :
  assert property (@(posedge clk_i) disable iff (reset_active)
      beat_load && !with_data |-> !beat_index);

  a_snoop_beats_adjacent :
  assert property (@(posedge clk_i) disable iff (reset_active)
      snoop_beat0_taken |=> coh_top_sresp_valid_o && coh_top_sresp_o.beat &&
      (coh_top_sresp_o.op == SRESP_SNOOP_ACK_DATA));

  a_snoop_pop_with_last :
  assert property (@(posedge clk_i) disable iff (reset_active)
      coh_top_snoop_ready_o |-> beat_load && (!with_data || beat_index));

  // Bank beats are waited for only while the line came from the banks in M
  a_data_wait_from_banks :
  assert property (@(posedge clk_i) disable iff (reset_active)
      (coh_dc_snoop_data_wait_o != '0) |-> state_m_q && snoop_response_due);

  a_data_wait_in_order :
  assert property (@(posedge clk_i) disable iff (reset_active)
      coh_dc_snoop_data_wait_o[0] |-> coh_dc_snoop_data_wait_o[1]);

  a_snoop_pop_valid :
  assert property (@(posedge clk_i) disable iff (reset_active)
      coh_top_snoop_ready_o |-> top_coh_snoop_valid_i);

  a_snoop_head_stable :
  assert property (@(posedge clk_i) disable iff (reset_active)
      top_coh_snoop_valid_i && !coh_top_snoop_ready_o |=> top_coh_snoop_valid_i && $stable(
      top_coh_snoop_i
  ));

  // Lookups
  a_lookup_from_idle :
  assert property (@(posedge clk_i) disable iff (reset_active)
      coh_dc_snoop_valid_o |-> (phase_q == PHASE_IDLE) && !pin_hold && !lr_hold);

  a_result_in_lookup :
  assert property (@(posedge clk_i) disable iff (reset_active)
      dc_coh_snoop_result_valid_i |-> (phase_q == PHASE_LOOKUP));

  a_lookup_answers :
  assert property (@(posedge clk_i) disable iff (reset_active)
      coh_dc_snoop_valid_o && dc_coh_snoop_accept_i |-> ##3 dc_coh_snoop_result_valid_i);

  // A line is in the cache or in a victim entry, never both
  a_line_in_one_place :
  assert property (@(posedge clk_i) disable iff (reset_active)
      dc_coh_snoop_result_valid_i && (dc_coh_snoop_state_i != MESI_I) |->
      (mshr_coh_victim_hit_i == '0));

  a_victim_hit_onehot :
  assert property (@(posedge clk_i) disable iff (reset_active) $onehot0(mshr_coh_victim_hit_i));

  // Holds of a waiting snoop end
  logic head_held;

  assign head_held = top_coh_snoop_valid_i && (phase_q == PHASE_IDLE) && (pin_hold || lr_hold);

  a_hold_bounded :
  assert property (@(posedge clk_i) disable iff (reset_active)
      head_held |-> ##[1:HOLD_LIMIT] !head_held);

  // Reservation
  a_lr_sc_apart :
  assert property (@(posedge clk_i) disable iff (reset_active) !(sb_coh_lr_valid_i && sb_coh_sc_valid_i));

  a_hold_needs_reservation :
  assert property (@(posedge clk_i) disable iff (reset_active) resv_hold |-> resv_valid);

  a_sresp_fire_known :
  assert property (@(posedge clk_i) disable iff (reset_active) sresp_fire |-> !$isunknown(
      coh_top_sresp_o.op
  ));

endmodule

// Connect phase_q by name, because its enum type is local to rdl_coh and an implicit connection
// must join equivalent types.
bind rdl_coh rdl_coh_checker u_rdl_coh_checker (
    .*,
    .phase_q(phase_q)
);
