// Translation checker

module rdl_tlb_checker
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input satp_mode_e xlate_mode,
    input priv_e xlate_priv,
    input logic [PIPE_COUNT-1:0] agu_tlb_lookup_valid_ag_i,
    input addr_t [PIPE_COUNT-1:0] agu_tlb_lookup_addr_ag_i,
    input paddr_t [PIPE_COUNT-1:0] tlb_agu_paddr_tag_o,
    input logic [PIPE_COUNT-1:0] tlb_agu_fault_tag_o,
    input logic [PIPE_COUNT-1:0] tlb_agu_miss_tag_o,
    input logic [PIPE_COUNT-1:0] tlb_agu_pmp_fault_data_o,
    input logic tlb_top_walk_req_valid_o,
    input logic top_tlb_walk_req_ready_i
);

  default clocking @(posedge clk_i);
  endclocking

  // verilator lint_off SYNCASYNCNET
  // Assertions are off while the asynchronous reset is asserted
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  logic bare;

  assign bare = (xlate_mode == SATP_BARE) || (xlate_priv == PRIV_MACHINE);

  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_pipe
    // Bare lookups pass the address through in one cycle
    a_bare_paddr :
    assert property (agu_tlb_lookup_valid_ag_i[pipe] && bare |=> tlb_agu_paddr_tag_o[pipe] == $past(
        agu_tlb_lookup_addr_ag_i[pipe][PADDR_WIDTH-1:0]
    ));

    a_bare_no_fault :
    assert property (agu_tlb_lookup_valid_ag_i[pipe] && bare |=>
        !tlb_agu_fault_tag_o[pipe] && !tlb_agu_miss_tag_o[pipe]);

    a_fault_or_miss :
    assert property (!(tlb_agu_fault_tag_o[pipe] && tlb_agu_miss_tag_o[pipe]));

    // No PMP entry is writable yet
    a_pmp_open :
    assert property (!tlb_agu_pmp_fault_data_o[pipe]);
  end

  // A walk request is held until it is taken
  a_walk_hold :
  assert property (tlb_top_walk_req_valid_o && !top_tlb_walk_req_ready_i |=> tlb_top_walk_req_valid_o);

endmodule

bind rdl_tlb rdl_tlb_checker u_rdl_tlb_checker (
    .clk_i,
    .rst_ni,
    .xlate_mode(top_tlb_xlate_ctx_i.mode),
    .xlate_priv(top_tlb_xlate_ctx_i.priv),
    .agu_tlb_lookup_valid_ag_i,
    .agu_tlb_lookup_addr_ag_i,
    .tlb_agu_paddr_tag_o,
    .tlb_agu_fault_tag_o,
    .tlb_agu_miss_tag_o,
    .tlb_agu_pmp_fault_data_o,
    .tlb_top_walk_req_valid_o,
    .top_tlb_walk_req_ready_i
);
