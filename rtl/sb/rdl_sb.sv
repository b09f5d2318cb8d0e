// Committed store buffer

module rdl_sb
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Committed stores from the SQ
    input logic sq_sb_commit_valid_i,
    input sb_commit_t sq_sb_commit_i,
    output logic sb_sq_commit_ready_o,

    // Drain requests to the pipes
    output logic sb_agu_drain_valid_ag_o,
    output logic sb_agu_drain_urgent_ag_o,
    output sb_drain_req_t sb_agu_drain_ag_o,
    input logic agu_sb_drain_grant_ag_i,
    input logic agu_sb_drain_result_valid_wb_i,
    input sb_drain_result_t agu_sb_drain_result_wb_i,

    // Head entry bytes for the drain write
    output line_data_t sb_dc_drain_data_o,
    output line_mask_t sb_dc_drain_mask_o,

    // Forwarding
    input logic [PIPE_COUNT-1:0] agu_sb_fwd_valid_tag_i,
    input fwd_req_t [PIPE_COUNT-1:0] agu_sb_fwd_tag_i,
    output fwd_resp_t [PIPE_COUNT-1:0] sb_agu_fwd_data_o,

    // Ownership wait
    input logic [MSHR_COUNT-1:0] mshr_sb_busy_i,

    // Occupancy
    output logic [SB_DEPTH-1:0] sb_lq_valid_o,
    output logic sb_top_empty_o
);

  assign sb_sq_commit_ready_o = '0;
  assign sb_agu_drain_valid_ag_o = '0;
  assign sb_agu_drain_urgent_ag_o = '0;
  assign sb_agu_drain_ag_o = '0;
  assign sb_dc_drain_data_o = '0;
  assign sb_dc_drain_mask_o = '0;
  assign sb_agu_fwd_data_o = '0;
  assign sb_lq_valid_o = '0;
  assign sb_top_empty_o = '0;

endmodule
