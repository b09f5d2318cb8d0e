// Data TLB and PMP

module rdl_tlb
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input xlate_ctx_t top_tlb_xlate_ctx_i,

    // Lookups from the pipes
    input  logic   [PIPE_COUNT-1:0] agu_tlb_lookup_valid_ag_i,
    input  addr_t  [PIPE_COUNT-1:0] agu_tlb_lookup_addr_ag_i,
    input  logic   [PIPE_COUNT-1:0] agu_tlb_lookup_store_ag_i,
    output paddr_t [PIPE_COUNT-1:0] tlb_agu_paddr_tag_o,
    output logic   [PIPE_COUNT-1:0] tlb_agu_fault_tag_o,
    output logic   [PIPE_COUNT-1:0] tlb_agu_miss_tag_o,
    output logic   [PIPE_COUNT-1:0] tlb_agu_pmp_fault_data_o,

    // Walker
    output logic tlb_top_walk_req_valid_o,
    output walk_req_t tlb_top_walk_req_o,
    input logic top_tlb_walk_req_ready_i,
    input logic top_tlb_walk_resp_valid_i,
    input walk_resp_t top_tlb_walk_resp_i
);

  assign tlb_agu_paddr_tag_o = '0;
  assign tlb_agu_fault_tag_o = '0;
  assign tlb_agu_miss_tag_o = '0;
  assign tlb_agu_pmp_fault_data_o = '0;
  assign tlb_top_walk_req_valid_o = '0;
  assign tlb_top_walk_req_o = '0;

endmodule
