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
    input logic [PIPE_COUNT-1:0] agu_tlb_lookup_store_ag_i,
    input logic [PIPE_COUNT-1:0] agu_tlb_lookup_physical_ag_i,
    input paddr_t [PIPE_COUNT-1:0] tlb_agu_paddr_tag_o,
    input logic [PIPE_COUNT-1:0] tlb_agu_fault_tag_o,
    input logic [PIPE_COUNT-1:0] tlb_agu_miss_tag_o,
    input logic [PIPE_COUNT-1:0] tlb_agu_pmp_fault_data_o,
    input logic [PIPE_COUNT-1:0][TLB_ENTRIES-1:0] tag_match,
    input logic [PIPE_COUNT-1:0][VPN_WIDTH-1:0] tag_vpn,
    input logic tlb_top_walk_req_valid_o,
    input walk_req_t tlb_top_walk_req_o,
    input logic top_tlb_walk_req_ready_i,
    input logic top_tlb_walk_resp_valid_i,
    input walk_resp_t top_tlb_walk_resp_i,
    input logic tlb_lq_walk_busy_o,
    input logic sb_tlb_sfence_valid_i,
    input logic tlb_sb_sfence_done_o
);

  localparam int unsigned PTE_VALID = 0;
  localparam int unsigned PTE_READ = 1;
  localparam int unsigned PTE_EXECUTE = 3;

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
    assert property (agu_tlb_lookup_valid_ag_i[pipe] && bare ##1 bare |-> tlb_agu_paddr_tag_o[pipe]
        == $past(
        agu_tlb_lookup_addr_ag_i[pipe][PADDR_WIDTH-1:0]
    ));

    a_bare_no_fault :
    assert property (agu_tlb_lookup_valid_ag_i[pipe] && bare ##1 bare |->
        !tlb_agu_fault_tag_o[pipe] && !tlb_agu_miss_tag_o[pipe]);

    // Physical lookups pass the address through with no fault, miss or PMP check
    a_physical_paddr :
    assert property (agu_tlb_lookup_valid_ag_i[pipe] && agu_tlb_lookup_physical_ag_i[pipe]
        |=> tlb_agu_paddr_tag_o[pipe] == $past(
        agu_tlb_lookup_addr_ag_i[pipe][PADDR_WIDTH-1:0]
    ) && !tlb_agu_fault_tag_o[pipe] && !tlb_agu_miss_tag_o[pipe] ##1
        !tlb_agu_pmp_fault_data_o[pipe]);

    a_fault_or_miss :
    assert property (!(tlb_agu_fault_tag_o[pipe] && tlb_agu_miss_tag_o[pipe]));

    // Entries never overlap for one lookup
    a_match_onehot :
    assert property ($onehot0(tag_match[pipe]));
  end

  // A walk request is held unchanged until it is taken
  a_walk_hold :
  assert property (tlb_top_walk_req_valid_o && !top_tlb_walk_req_ready_i |=>
      tlb_top_walk_req_valid_o && $stable(
      tlb_top_walk_req_o
  ));

  // One walk at a time
  a_walk_single :
  assert property ($rose(tlb_top_walk_req_valid_o) |-> $past(!tlb_lq_walk_busy_o));

  // The lowest missing pipe sends the walk
  // The expected request is registered here rather than taken with $past inside a generate
  // loop, which the simulator evaluated against the wrong instance.
  logic walk_start_q;
  logic [VPN_WIDTH-1:0] walk_vpn_q;
  logic [VPN_WIDTH-1:0] walk_pick_vpn;

  always_comb begin
    walk_pick_vpn = '0;
    for (int pipe = PIPE_COUNT - 1; pipe >= 0; pipe--) begin
      if (tlb_agu_miss_tag_o[pipe]) begin
        walk_pick_vpn = tag_vpn[pipe];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    walk_start_q <= !tlb_lq_walk_busy_o && (|tlb_agu_miss_tag_o);
    walk_vpn_q   <= walk_pick_vpn;
  end

  a_walk_lowest_pipe :
  assert property (walk_start_q |->
      tlb_top_walk_req_valid_o && (tlb_top_walk_req_o.vpn == walk_vpn_q));

  // The load pipe never looks up a store
  for (genvar pipe = ADDR_PIPE_COUNT; pipe < PIPE_COUNT; pipe++) begin : g_load_pipe
    a_load_pipe_no_store :
    assert property (!(agu_tlb_lookup_valid_ag_i[pipe] && agu_tlb_lookup_store_ag_i[pipe]));
  end

  a_walk_request_busy :
  assert property (tlb_top_walk_req_valid_o |-> tlb_lq_walk_busy_o);

  // Responses come only for an outstanding walk
  a_resp_outstanding :
  assert property (top_tlb_walk_resp_valid_i |-> tlb_lq_walk_busy_o && !tlb_top_walk_req_valid_o);

  a_resp_one_fault :
  assert property (top_tlb_walk_resp_valid_i |->
      !(top_tlb_walk_resp_i.page_fault && top_tlb_walk_resp_i.access_fault));

  a_resp_leaf :
  assert property (top_tlb_walk_resp_valid_i && !top_tlb_walk_resp_i.page_fault
      && !top_tlb_walk_resp_i.access_fault |-> top_tlb_walk_resp_i.pte[PTE_VALID]
      && (top_tlb_walk_resp_i.pte[PTE_READ] || top_tlb_walk_resp_i.pte[PTE_EXECUTE]));

  // Busy falls only after a response
  a_busy_falls :
  assert property ($fell(tlb_lq_walk_busy_o) |-> $past(top_tlb_walk_resp_valid_i));

  // Each SFENCE.VMA is acknowledged in the next cycle
  a_sfence_done :
  assert property (sb_tlb_sfence_valid_i |=> tlb_sb_sfence_done_o);

  a_sfence_done_requested :
  assert property (tlb_sb_sfence_done_o |-> $past(sb_tlb_sfence_valid_i));

endmodule

bind rdl_tlb rdl_tlb_checker u_rdl_tlb_checker (
    .clk_i,
    .rst_ni,
    .xlate_mode(top_tlb_xlate_ctx_i.mode),
    .xlate_priv(top_tlb_xlate_ctx_i.priv),
    .agu_tlb_lookup_valid_ag_i,
    .agu_tlb_lookup_addr_ag_i,
    .agu_tlb_lookup_store_ag_i,
    .agu_tlb_lookup_physical_ag_i,
    .tlb_agu_paddr_tag_o,
    .tlb_agu_fault_tag_o,
    .tlb_agu_miss_tag_o,
    .tlb_agu_pmp_fault_data_o,
    .tag_match,
    .tag_vpn,
    .tlb_top_walk_req_valid_o,
    .tlb_top_walk_req_o,
    .top_tlb_walk_req_ready_i,
    .top_tlb_walk_resp_valid_i,
    .top_tlb_walk_resp_i,
    .tlb_lq_walk_busy_o,
    .sb_tlb_sfence_valid_i,
    .tlb_sb_sfence_done_o
);
