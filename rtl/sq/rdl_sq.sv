// Store queue

module rdl_sq
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation in dispatch order
    input logic [DISPATCH_WIDTH-1:0] top_sq_alloc_valid_i,
    input sq_info_t [DISPATCH_WIDTH-1:0] top_sq_alloc_info_i,
    output sq_ptr_t sq_top_tail_o,
    output logic [SQ_INDEX_WIDTH:0] sq_top_free_count_o,

    // Entry fields for fresh operands
    input  sq_ptr_t  [PIPE_COUNT-1:0] agu_sq_info_index_ag_i,
    output sq_info_t [PIPE_COUNT-1:0] sq_agu_info_ag_o,

    // Issue candidate for parked store addresses
    output logic sq_agu_issue_valid_ag_o,
    output sq_issue_t sq_agu_issue_ag_o,
    input logic agu_sq_issue_grant_ag_i,

    // Parked fresh operands
    input logic  [PIPE_COUNT-1:0] agu_sq_park_valid_ag_i,
    input park_t [PIPE_COUNT-1:0] agu_sq_park_ag_i,

    // Store data
    input logic top_sq_data_valid_i,
    input data_issue_t top_sq_data_i,

    // Pipe results
    input logic [PIPE_COUNT-1:0] agu_sq_result_valid_wb_i,
    input sq_result_t [PIPE_COUNT-1:0] agu_sq_result_wb_i,

    // Forwarding
    input logic [PIPE_COUNT-1:0] agu_sq_fwd_valid_tag_i,
    input fwd_req_t [PIPE_COUNT-1:0] agu_sq_fwd_tag_i,
    output fwd_resp_t [PIPE_COUNT-1:0] sq_agu_fwd_data_o,

    // State seen by the load queue
    output logic sq_lq_oldest_unknown_valid_o,
    output sq_ptr_t sq_lq_oldest_unknown_o,
    output logic [SQ_DEPTH-1:0] sq_lq_data_valid_o,
    output sq_ptr_t sq_lq_head_o,

    // Retire and flush
    input logic [RETIRE_WIDTH-1:0] top_sq_retire_valid_i,
    input sq_ptr_t [RETIRE_WIDTH-1:0] top_sq_retire_index_i,
    input logic top_sq_flush_valid_i,
    input sq_ptr_t top_sq_flush_index_i,

    // Commit to the store buffer
    output logic sq_sb_commit_valid_o,
    output sb_commit_t sq_sb_commit_o,
    input logic sb_sq_commit_ready_i
);

  assign sq_top_tail_o = '0;
  assign sq_top_free_count_o = '0;
  assign sq_agu_info_ag_o = '0;
  assign sq_agu_issue_valid_ag_o = '0;
  assign sq_agu_issue_ag_o = '0;
  assign sq_agu_fwd_data_o = '0;
  assign sq_lq_oldest_unknown_valid_o = '0;
  assign sq_lq_oldest_unknown_o = '0;
  assign sq_lq_data_valid_o = '0;
  assign sq_lq_head_o = '0;
  assign sq_sb_commit_valid_o = '0;
  assign sq_sb_commit_o = '0;

endmodule
