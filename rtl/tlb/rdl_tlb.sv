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

  paddr_t [PIPE_COUNT-1:0] paddr_q;

  // Pass the low VA bits through as the physical address
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_lookup
    always_ff @(posedge clk_i) begin
      if (agu_tlb_lookup_valid_ag_i[pipe]) begin
        paddr_q[pipe] <= agu_tlb_lookup_addr_ag_i[pipe][PADDR_WIDTH-1:0];
      end
    end
  end

  assign tlb_agu_paddr_tag_o = paddr_q;
  assign tlb_agu_fault_tag_o = '0;
  assign tlb_agu_miss_tag_o = '0;

  // PMP registers read as zero, so nothing is checked
  assign tlb_agu_pmp_fault_data_o = '0;

  // No walks without translation
  assign tlb_top_walk_req_valid_o = 1'b0;
  assign tlb_top_walk_req_o = '0;

  // Translation inputs wait for the Sv39 and Sv48 entries
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_inputs = ^{
          rst_ni,
          top_tlb_xlate_ctx_i,
          agu_tlb_lookup_addr_ag_i,
          agu_tlb_lookup_store_ag_i,
          top_tlb_walk_req_ready_i,
          top_tlb_walk_resp_valid_i,
          top_tlb_walk_resp_i
      };

endmodule
