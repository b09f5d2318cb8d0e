// Load queue

module rdl_lq
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation in dispatch order
    input logic [DISPATCH_WIDTH-1:0] top_lq_alloc_valid_i,
    input lq_info_t [DISPATCH_WIDTH-1:0] top_lq_alloc_info_i,
    output lq_ptr_t lq_top_tail_o,
    output logic [LQ_INDEX_WIDTH:0] lq_top_free_count_o,

    // Entry fields for fresh operands
    input  lq_ptr_t  [PIPE_COUNT-1:0] agu_lq_info_index_ag_i,
    output lq_info_t [PIPE_COUNT-1:0] lq_agu_info_ag_o,

    // Issue candidates, oldest first
    output logic [PIPE_COUNT-1:0] lq_agu_issue_valid_ag_o,
    output lq_issue_t [PIPE_COUNT-1:0] lq_agu_issue_ag_o,
    input logic [PIPE_COUNT-1:0] agu_lq_issue_grant_ag_i,

    // Parked fresh operands
    input logic  [PIPE_COUNT-1:0] agu_lq_park_valid_ag_i,
    input park_t [PIPE_COUNT-1:0] agu_lq_park_ag_i,

    // Pipe results
    input logic [PIPE_COUNT-1:0] agu_lq_result_valid_wb_i,
    input lq_result_t [PIPE_COUNT-1:0] agu_lq_result_wb_i,

    // Eligibility and wake-up levels
    input logic sq_lq_oldest_unknown_valid_i,
    input sq_ptr_t sq_lq_oldest_unknown_i,
    input logic [SQ_DEPTH-1:0] sq_lq_data_valid_i,
    input sq_ptr_t sq_lq_head_i,
    input logic [SB_DEPTH-1:0] sb_lq_valid_i,
    input logic [MSHR_COUNT-1:0] mshr_lq_busy_i,

    // Retire and flush
    input logic [RETIRE_WIDTH-1:0] top_lq_retire_valid_i,
    input lq_ptr_t [RETIRE_WIDTH-1:0] top_lq_retire_index_i,
    input logic top_lq_flush_valid_i,
    input lq_ptr_t top_lq_flush_index_i,

    // Load retire status
    output retire_status_t lq_top_status_o
);

  assign lq_top_tail_o = '0;
  assign lq_top_free_count_o = '0;
  assign lq_agu_info_ag_o = '0;
  assign lq_agu_issue_valid_ag_o = '0;
  assign lq_agu_issue_ag_o = '0;
  assign lq_top_status_o = '0;

endmodule
