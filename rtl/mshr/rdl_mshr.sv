// Miss status holding registers

module rdl_mshr
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Miss requests, DATA stage
    input logic [PIPE_COUNT-1:0] agu_mshr_req_valid_data_i,
    input mshr_req_t [PIPE_COUNT-1:0] agu_mshr_req_data_i,
    output mshr_resp_t [PIPE_COUNT-1:0] mshr_agu_resp_data_o,
    output logic [MSHR_COUNT-1:0] mshr_busy_o,

    // Victim choice
    output set_index_t mshr_dc_victim_set_o,
    output logic [WAY_COUNT-1:0] mshr_dc_victim_exclude_o,
    input logic dc_mshr_victim_valid_i,
    input way_index_t dc_mshr_victim_way_i,
    input mesi_e dc_mshr_victim_state_i,

    // Line operations
    output logic mshr_dc_line_valid_o,
    output dc_line_req_t mshr_dc_line_o,
    input logic dc_mshr_line_ready_i,
    input logic dc_mshr_line_resp_valid_i,
    input dc_line_resp_t dc_mshr_line_resp_i,
    input logic dc_mshr_line_done_i,

    // Cluster messages through the coherence agent
    output logic mshr_coh_req_valid_o,
    output cluster_req_t mshr_coh_req_o,
    input logic coh_mshr_req_ready_i,
    input logic coh_mshr_resp_valid_i,
    input cluster_resp_t coh_mshr_resp_i,
    output logic mshr_coh_resp_ready_o,
    output logic mshr_coh_grant_ack_valid_o,
    output cluster_sresp_t mshr_coh_grant_ack_o,
    input logic coh_mshr_grant_ack_ready_i
);

  assign mshr_agu_resp_data_o = '0;
  assign mshr_busy_o = '0;
  assign mshr_dc_victim_set_o = '0;
  assign mshr_dc_victim_exclude_o = '0;
  assign mshr_dc_line_valid_o = '0;
  assign mshr_dc_line_o = '0;
  assign mshr_coh_req_valid_o = '0;
  assign mshr_coh_req_o = '0;
  assign mshr_coh_resp_ready_o = '0;
  assign mshr_coh_grant_ack_valid_o = '0;
  assign mshr_coh_grant_ack_o = '0;

endmodule
