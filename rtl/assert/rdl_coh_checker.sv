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
    input logic coh_top_snoop_ready_o,
    input logic coh_top_sresp_valid_o,
    input cluster_sresp_t coh_top_sresp_o,
    input logic top_coh_sresp_ready_i
);

  logic req_fire;

  assign req_fire = coh_top_req_valid_o && top_coh_req_ready_i;

  // No snoop arrives or is accepted
  a_no_snoop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !top_coh_snoop_valid_i);

  a_snoop_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      top_coh_snoop_valid_i |-> !coh_top_snoop_ready_o);

  // Channels pass without a bubble
  a_req_through :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (coh_top_req_valid_o == mshr_coh_req_valid_i) &&
      (coh_mshr_req_ready_o == top_coh_req_ready_i) &&
      (!mshr_coh_req_valid_i || coh_top_req_o == mshr_coh_req_i));

  a_resp_through :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (coh_mshr_resp_valid_o == top_coh_resp_valid_i) &&
      (coh_top_resp_ready_o == mshr_coh_resp_ready_i) &&
      (!top_coh_resp_valid_i || coh_mshr_resp_o == top_coh_resp_i));

  a_sresp_through :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (coh_top_sresp_valid_o == mshr_coh_grant_ack_valid_i) &&
      (coh_mshr_grant_ack_ready_o == top_coh_sresp_ready_i) &&
      (!mshr_coh_grant_ack_valid_i || coh_top_sresp_o == mshr_coh_grant_ack_i));

  // Cluster side handshakes
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coh_top_req_valid_o && !top_coh_req_ready_i |=>
      coh_top_req_valid_o && $stable(
      coh_top_req_o
  ));

  a_sresp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coh_top_sresp_valid_o && !top_coh_sresp_ready_i |=>
      coh_top_sresp_valid_o && $stable(
      coh_top_sresp_o
  ));

  a_put_beats_adjacent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_fire && (coh_top_req_o.op == REQ_PUT_M) && !coh_top_req_o.beat |=>
      coh_top_req_valid_o && (coh_top_req_o.op == REQ_PUT_M) && coh_top_req_o.beat);

  a_sresp_grant_ack_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coh_top_sresp_valid_o |-> coh_top_sresp_o.op == SRESP_GRANT_ACK);

  // The port buffer keeps only the id and line of a GrantAck
  a_sresp_grant_ack_no_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coh_top_sresp_valid_o |-> !coh_top_sresp_o.beat && (coh_top_sresp_o.data == '0));

endmodule

bind rdl_coh rdl_coh_checker u_rdl_coh_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .mshr_coh_req_valid_i(mshr_coh_req_valid_i),
    .mshr_coh_req_i(mshr_coh_req_i),
    .coh_mshr_req_ready_o(coh_mshr_req_ready_o),
    .coh_mshr_resp_valid_o(coh_mshr_resp_valid_o),
    .coh_mshr_resp_o(coh_mshr_resp_o),
    .mshr_coh_resp_ready_i(mshr_coh_resp_ready_i),
    .mshr_coh_grant_ack_valid_i(mshr_coh_grant_ack_valid_i),
    .mshr_coh_grant_ack_i(mshr_coh_grant_ack_i),
    .coh_mshr_grant_ack_ready_o(coh_mshr_grant_ack_ready_o),
    .coh_top_req_valid_o(coh_top_req_valid_o),
    .coh_top_req_o(coh_top_req_o),
    .top_coh_req_ready_i(top_coh_req_ready_i),
    .top_coh_resp_valid_i(top_coh_resp_valid_i),
    .top_coh_resp_i(top_coh_resp_i),
    .coh_top_resp_ready_o(coh_top_resp_ready_o),
    .top_coh_snoop_valid_i(top_coh_snoop_valid_i),
    .coh_top_snoop_ready_o(coh_top_snoop_ready_o),
    .coh_top_sresp_valid_o(coh_top_sresp_valid_o),
    .coh_top_sresp_o(coh_top_sresp_o),
    .top_coh_sresp_ready_i(top_coh_sresp_ready_i)
);
