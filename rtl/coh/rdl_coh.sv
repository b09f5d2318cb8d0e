// Coherence agent

module rdl_coh
  import rdl_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // The agent holds no state until the snoop pipeline is built.
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_on UNUSEDSIGNAL

    // MSHR side
    input logic mshr_coh_req_valid_i,
    input cluster_req_t mshr_coh_req_i,
    output logic coh_mshr_req_ready_o,
    output logic coh_mshr_resp_valid_o,
    output cluster_resp_t coh_mshr_resp_o,
    input logic mshr_coh_resp_ready_i,
    input logic mshr_coh_grant_ack_valid_i,
    input cluster_sresp_t mshr_coh_grant_ack_i,
    output logic coh_mshr_grant_ack_ready_o,

    // Cluster side, behind the port buffers
    output logic coh_top_req_valid_o,
    output cluster_req_t coh_top_req_o,
    input logic top_coh_req_ready_i,
    input logic top_coh_resp_valid_i,
    input cluster_resp_t top_coh_resp_i,
    output logic coh_top_resp_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    // Snoops are refused in this release, so the snoop port is only observed by the checker.
    input logic top_coh_snoop_valid_i,
    input cluster_snoop_t top_coh_snoop_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic coh_top_snoop_ready_o,
    output logic coh_top_sresp_valid_o,
    output cluster_sresp_t coh_top_sresp_o,
    input logic top_coh_sresp_ready_i
);

  // Requests
  assign coh_top_req_valid_o = mshr_coh_req_valid_i;
  assign coh_top_req_o = mshr_coh_req_i;
  assign coh_mshr_req_ready_o = top_coh_req_ready_i;

  // Responses
  assign coh_mshr_resp_valid_o = top_coh_resp_valid_i;
  assign coh_mshr_resp_o = top_coh_resp_i;
  assign coh_top_resp_ready_o = mshr_coh_resp_ready_i;

  // Snoops are never accepted
  assign coh_top_snoop_ready_o = 1'b0;

  // Snoop responses carry only GrantAck
  assign coh_top_sresp_valid_o = mshr_coh_grant_ack_valid_i;
  assign coh_top_sresp_o = mshr_coh_grant_ack_i;
  assign coh_mshr_grant_ack_ready_o = top_coh_sresp_ready_i;

endmodule
