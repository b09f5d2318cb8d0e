// Address pipes

module rdl_agu
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Fresh operands from the port register
    input logic [PIPE_COUNT-1:0] top_agu_issue_valid_ag_i,
    input addr_issue_t [PIPE_COUNT-1:0] top_agu_issue_ag_i,
    input xlate_ctx_t top_agu_xlate_ctx_i,

    // Flush
    input logic   top_agu_flush_valid_i,
    input flush_t top_agu_flush_i,

    // Load queue
    output lq_ptr_t [PIPE_COUNT-1:0] agu_lq_info_index_ag_o,
    input lq_info_t [PIPE_COUNT-1:0] lq_agu_info_ag_i,
    input logic [PIPE_COUNT-1:0] lq_agu_issue_valid_ag_i,
    input lq_issue_t [PIPE_COUNT-1:0] lq_agu_issue_ag_i,
    output logic [PIPE_COUNT-1:0] agu_lq_issue_grant_ag_o,
    output logic [PIPE_COUNT-1:0] agu_lq_park_valid_ag_o,
    output park_t [PIPE_COUNT-1:0] agu_lq_park_ag_o,
    output logic [PIPE_COUNT-1:0] agu_lq_result_valid_wb_o,
    output lq_result_t [PIPE_COUNT-1:0] agu_lq_result_wb_o,

    // Store queue
    output sq_ptr_t [PIPE_COUNT-1:0] agu_sq_info_index_ag_o,
    input sq_info_t [PIPE_COUNT-1:0] sq_agu_info_ag_i,
    input logic sq_agu_issue_valid_ag_i,
    input sq_issue_t sq_agu_issue_ag_i,
    output logic agu_sq_issue_grant_ag_o,
    output logic [PIPE_COUNT-1:0] agu_sq_park_valid_ag_o,
    output park_t [PIPE_COUNT-1:0] agu_sq_park_ag_o,
    output logic [PIPE_COUNT-1:0] agu_sq_result_valid_wb_o,
    output sq_result_t [PIPE_COUNT-1:0] agu_sq_result_wb_o,
    input logic sq_agu_oldest_unknown_valid_i,
    input sq_ptr_t sq_agu_oldest_unknown_i,

    // Forwarding lookups
    output logic [PIPE_COUNT-1:0] agu_fwd_valid_tag_o,
    output fwd_req_t [PIPE_COUNT-1:0] agu_fwd_tag_o,
    input fwd_resp_t [PIPE_COUNT-1:0] sq_agu_fwd_data_i,
    input fwd_resp_t [PIPE_COUNT-1:0] sb_agu_fwd_data_i,

    // Store buffer drain
    input logic sb_agu_drain_valid_ag_i,
    input logic sb_agu_drain_urgent_ag_i,
    input sb_drain_req_t sb_agu_drain_ag_i,
    output logic agu_sb_drain_grant_ag_o,
    output logic agu_sb_drain_result_valid_wb_o,
    output sb_drain_result_t agu_sb_drain_result_wb_o,

    // Translation
    output logic   [PIPE_COUNT-1:0] agu_tlb_lookup_valid_ag_o,
    output addr_t  [PIPE_COUNT-1:0] agu_tlb_lookup_addr_ag_o,
    output logic   [PIPE_COUNT-1:0] agu_tlb_lookup_store_ag_o,
    input  paddr_t [PIPE_COUNT-1:0] tlb_agu_paddr_tag_i,
    input  logic   [PIPE_COUNT-1:0] tlb_agu_fault_tag_i,
    input  logic   [PIPE_COUNT-1:0] tlb_agu_miss_tag_i,
    input  logic   [PIPE_COUNT-1:0] tlb_agu_pmp_fault_data_i,

    // Cache tags and banks
    input logic [PIPE_COUNT-1:0] dc_agu_tag_block_ag_i,
    output logic [PIPE_COUNT-1:0] agu_dc_tag_read_valid_ag_o,
    output set_index_t [PIPE_COUNT-1:0] agu_dc_tag_read_set_ag_o,
    output cache_tag_t [PIPE_COUNT-1:0] agu_dc_lookup_tag_tag_o,
    input dc_lookup_t [PIPE_COUNT-1:0] dc_agu_lookup_tag_i,
    output logic [PIPE_COUNT-1:0] agu_dc_bank_req_valid_tag_o,
    output dc_bank_req_t [PIPE_COUNT-1:0] agu_dc_bank_req_tag_o,
    input logic [PIPE_COUNT-1:0] dc_agu_bank_grant_tag_i,
    input data_t [PIPE_COUNT-1:0] dc_agu_read_data_i,
    output logic agu_dc_drain_write_valid_wb_o,
    output dc_drain_write_t agu_dc_drain_write_wb_o,

    // Misses
    output logic [PIPE_COUNT-1:0] agu_mshr_req_valid_data_o,
    output mshr_req_t [PIPE_COUNT-1:0] agu_mshr_req_data_o,
    input mshr_resp_t [PIPE_COUNT-1:0] mshr_agu_resp_data_i,

    // Writeback port register
    output logic [PIPE_COUNT-1:0] agu_top_wb_valid_o,
    output writeback_t [PIPE_COUNT-1:0] agu_top_wb_o
);

  assign agu_lq_info_index_ag_o = '0;
  assign agu_lq_issue_grant_ag_o = '0;
  assign agu_lq_park_valid_ag_o = '0;
  assign agu_lq_park_ag_o = '0;
  assign agu_lq_result_valid_wb_o = '0;
  assign agu_lq_result_wb_o = '0;
  assign agu_sq_info_index_ag_o = '0;
  assign agu_sq_issue_grant_ag_o = '0;
  assign agu_sq_park_valid_ag_o = '0;
  assign agu_sq_park_ag_o = '0;
  assign agu_sq_result_valid_wb_o = '0;
  assign agu_sq_result_wb_o = '0;
  assign agu_fwd_valid_tag_o = '0;
  assign agu_fwd_tag_o = '0;
  assign agu_sb_drain_grant_ag_o = '0;
  assign agu_sb_drain_result_valid_wb_o = '0;
  assign agu_sb_drain_result_wb_o = '0;
  assign agu_tlb_lookup_valid_ag_o = '0;
  assign agu_tlb_lookup_addr_ag_o = '0;
  assign agu_tlb_lookup_store_ag_o = '0;
  assign agu_dc_tag_read_valid_ag_o = '0;
  assign agu_dc_tag_read_set_ag_o = '0;
  assign agu_dc_lookup_tag_tag_o = '0;
  assign agu_dc_bank_req_valid_tag_o = '0;
  assign agu_dc_bank_req_tag_o = '0;
  assign agu_dc_drain_write_valid_wb_o = '0;
  assign agu_dc_drain_write_wb_o = '0;
  assign agu_mshr_req_valid_data_o = '0;
  assign agu_mshr_req_data_o = '0;
  assign agu_top_wb_valid_o = '0;
  assign agu_top_wb_o = '0;

endmodule
