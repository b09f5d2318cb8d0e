// L1 data cache arrays

module rdl_dc
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Tag reads, AG stage
    output logic [PIPE_COUNT-1:0] dc_agu_tag_block_ag_o,
    input logic [PIPE_COUNT-1:0] agu_dc_tag_read_valid_ag_i,
    input set_index_t [PIPE_COUNT-1:0] agu_dc_tag_read_set_ag_i,

    // Tag compare and bank arbitration, TAG stage
    input cache_tag_t [PIPE_COUNT-1:0] agu_dc_lookup_tag_tag_i,
    output dc_lookup_t [PIPE_COUNT-1:0] dc_agu_lookup_tag_o,
    input logic [PIPE_COUNT-1:0] agu_dc_bank_req_valid_tag_i,
    input dc_bank_req_t [PIPE_COUNT-1:0] agu_dc_bank_req_tag_i,
    output logic [PIPE_COUNT-1:0] dc_agu_bank_grant_tag_o,

    // Bank read data, DATA stage
    output data_t [PIPE_COUNT-1:0] dc_agu_read_data_o,

    // Drain write, WB stage
    input logic agu_dc_drain_write_valid_wb_i,
    input dc_drain_write_t agu_dc_drain_write_wb_i,
    input line_data_t sb_dc_drain_data_i,
    input line_mask_t sb_dc_drain_mask_i,

    // Victim choice
    input set_index_t mshr_dc_victim_set_i,
    input logic [WAY_COUNT-1:0] mshr_dc_victim_exclude_i,
    output logic dc_mshr_victim_valid_o,
    output way_index_t dc_mshr_victim_way_o,
    output mesi_e dc_mshr_victim_state_o,

    // Line operations
    input logic mshr_dc_line_valid_i,
    input dc_line_req_t mshr_dc_line_i,
    output logic dc_mshr_line_ready_o,
    output logic dc_mshr_line_resp_valid_o,
    output dc_line_resp_t dc_mshr_line_resp_o,
    output logic dc_mshr_line_done_o
);

  assign dc_agu_tag_block_ag_o = '0;
  assign dc_agu_lookup_tag_o = '0;
  assign dc_agu_bank_grant_tag_o = '0;
  assign dc_agu_read_data_o = '0;
  assign dc_mshr_victim_valid_o = '0;
  assign dc_mshr_victim_way_o = '0;
  assign dc_mshr_victim_state_o = MESI_I;
  assign dc_mshr_line_ready_o = '0;
  assign dc_mshr_line_resp_valid_o = '0;
  assign dc_mshr_line_resp_o = '0;
  assign dc_mshr_line_done_o = '0;

endmodule
