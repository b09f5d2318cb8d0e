// DTLB entries and match

module rdl_tlb_entries
  import rdl_pkg::*;
  import rdl_tlb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic translate_i,
    input priv_e ctx_priv_i,
    input logic [ASID_WIDTH-1:0] ctx_asid_i,
    input logic ctx_sum_i,
    input logic ctx_mxr_i,

    // Lookups in TAG
    input  logic [PIPE_COUNT-1:0][  VPN_WIDTH-1:0] lookup_vpn_i,
    input  logic [PIPE_COUNT-1:0]                  lookup_store_i,
    output logic [PIPE_COUNT-1:0][TLB_ENTRIES-1:0] match_o,
    output logic [PIPE_COUNT-1:0]                  hit_o,
    output logic [PIPE_COUNT-1:0][  PPN_WIDTH-1:0] hit_ppn_o,
    output logic [PIPE_COUNT-1:0]                  page_fault_o,
    output logic [PIPE_COUNT-1:0]                  access_fault_o,

    // Fill from a walk response
    input logic      fill_valid_i,
    input tlb_tag_t  fill_tag_i,
    input tlb_data_t fill_data_i,

    // SFENCE.VMA removal
    input logic        sfence_valid_i,
    input sfence_req_t sfence_i
);

  logic [TLB_ENTRIES-1:0] valid_q;
  tlb_tag_t [TLB_ENTRIES-1:0] tag_q;
  tlb_data_t [TLB_ENTRIES-1:0] data_q;
  logic [TLB_INDEX_WIDTH-1:0] victim_ptr_q;

  logic [TLB_ENTRIES-1:0] overlap;
  logic [TLB_ENTRIES-1:0] sfence_match;
  logic [TLB_ENTRIES-1:0] free_pick;
  logic [TLB_ENTRIES-1:0] victim;
  logic [TLB_ENTRIES-1:0] write;
  logic full;

  // Match both pipes
  // Each entry builds its own PA and fault bits beside the compare, so only the one-hot mux
  // follows the match on the TAG path.
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_match
    logic [TLB_ENTRIES-1:0][PPN_WIDTH-1:0] entry_ppn;
    logic [TLB_ENTRIES-1:0] entry_page_fault;
    logic [TLB_ENTRIES-1:0] entry_access_fault;

    for (genvar entry = 0; entry < TLB_ENTRIES; entry++) begin : g_entry
      logic [VPN_WIDTH-1:0] mask;

      assign mask = page_vpn_mask(tag_q[entry].size);
      assign match_o[pipe][entry] = valid_q[entry]
          && (((tag_q[entry].vpn ^ lookup_vpn_i[pipe]) & mask) == '0)
          && (tag_q[entry].is_global || (tag_q[entry].asid == ctx_asid_i));

      // Take the page offset bits of a superpage from the VA
      assign entry_ppn[entry] = (data_q[entry].ppn & mask[PPN_WIDTH-1:0])
          | (lookup_vpn_i[pipe][PPN_WIDTH-1:0] & ~mask[PPN_WIDTH-1:0]);

      rdl_tlb_perm u_perm (
          .translate_i(translate_i),
          .hit_i(1'b1),
          .perm_i(data_q[entry].perm),
          .access_i(data_q[entry].access_fault),
          .store_i(lookup_store_i[pipe]),
          .priv_i(ctx_priv_i),
          .sum_i(ctx_sum_i),
          .mxr_i(ctx_mxr_i),
          .page_fault_o(entry_page_fault[entry]),
          .access_fault_o(entry_access_fault[entry])
      );
    end

    // Select the one-hot hit with an AND-OR mux
    always_comb begin
      hit_ppn_o[pipe] = '0;
      for (int entry = 0; entry < TLB_ENTRIES; entry++) begin
        hit_ppn_o[pipe] |= {PPN_WIDTH{match_o[pipe][entry]}} & entry_ppn[entry];
      end
    end

    assign hit_o[pipe] = |match_o[pipe];
    assign page_fault_o[pipe] = |(match_o[pipe] & entry_page_fault);
    assign access_fault_o[pipe] = |(match_o[pipe] & entry_access_fault);
  end

  // Find entries the fill overlaps for some ASID, and entries the SFENCE.VMA names
  always_comb begin
    for (int entry = 0; entry < TLB_ENTRIES; entry++) begin
      page_size_e larger;
      logic addr_hit;
      logic asid_hit;
      larger = (tag_q[entry].size > fill_tag_i.size) ? tag_q[entry].size : fill_tag_i.size;
      overlap[entry] = page_vpn_match(tag_q[entry].vpn, fill_tag_i.vpn, larger) && (
          fill_tag_i.is_global || tag_q[entry].is_global || (tag_q[entry].asid == fill_tag_i.asid));

      addr_hit = !sfence_i.vaddr_given ||
          page_vpn_match(tag_q[entry].vpn, sfence_i.vpn, tag_q[entry].size);
      asid_hit = !sfence_i.asid_given
          || (!tag_q[entry].is_global && (tag_q[entry].asid == sfence_i.asid));
      sfence_match[entry] = addr_hit && asid_hit;
    end
  end

  // Pick the lowest free entry, or the round-robin victim when full
  assign full = &valid_q;

  always_comb begin
    free_pick = '0;
    for (int entry = TLB_ENTRIES - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) begin
        free_pick = '0;
        free_pick[entry] = 1'b1;
      end
    end
  end

  assign victim = full ? (TLB_ENTRIES'(1) << victim_ptr_q) : free_pick;
  assign write  = {TLB_ENTRIES{fill_valid_i}} & victim;

  // Update valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int entry = 0; entry < TLB_ENTRIES; entry++) begin
        if (write[entry]) begin
          valid_q[entry] <= 1'b1;
        end else if ((fill_valid_i && overlap[entry]) || (sfence_valid_i && sfence_match[entry]))
        begin
          valid_q[entry] <= 1'b0;
        end
      end
    end
  end

  // Advance the victim pointer on each fill into a full DTLB
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_ptr_q <= '0;
    end else if (fill_valid_i && full) begin
      victim_ptr_q <= victim_ptr_q + TLB_INDEX_WIDTH'(1);
    end
  end

  // Write the filled entry
  for (genvar entry = 0; entry < TLB_ENTRIES; entry++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (write[entry]) begin
        tag_q[entry]  <= fill_tag_i;
        data_q[entry] <= fill_data_i;
      end
    end
  end

endmodule
