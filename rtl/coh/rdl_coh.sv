// Coherence agent

module rdl_coh
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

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
    input logic top_coh_snoop_valid_i,
    input cluster_snoop_t top_coh_snoop_i,
    output logic coh_top_snoop_ready_o,
    output logic coh_top_sresp_valid_o,
    output cluster_sresp_t coh_top_sresp_o,
    input logic top_coh_sresp_ready_i
);

  assign coh_mshr_req_ready_o = '0;
  assign coh_mshr_resp_valid_o = '0;
  assign coh_mshr_resp_o = '0;
  assign coh_mshr_grant_ack_ready_o = '0;
  assign coh_top_req_valid_o = '0;
  assign coh_top_req_o = '0;
  assign coh_top_resp_ready_o = '0;
  assign coh_top_snoop_ready_o = '0;
  assign coh_top_sresp_valid_o = '0;
  assign coh_top_sresp_o = '0;

endmodule
