// DTLB walk control

module rdl_tlb_walk
  import rdl_pkg::*;
  import rdl_tlb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [ASID_WIDTH-1:0] ctx_asid_i,
    input satp_mode_e ctx_mode_i,

    // Misses in TAG
    input logic [PIPE_COUNT-1:0] miss_i,
    input logic [PIPE_COUNT-1:0][VPN_WIDTH-1:0] miss_vpn_i,
    input logic [PIPE_COUNT-1:0] miss_store_i,

    // Walker
    output logic tlb_top_walk_req_valid_o,
    output walk_req_t tlb_top_walk_req_o,
    input logic top_tlb_walk_req_ready_i,
    input logic top_tlb_walk_resp_valid_i,
    input walk_resp_t top_tlb_walk_resp_i,

    output logic busy_o,

    // SFENCE.VMA
    input logic sfence_valid_i,

    // Fill
    output logic fill_valid_o,
    output tlb_tag_t fill_tag_o,
    output tlb_data_t fill_data_o
);

  logic busy_q;
  logic req_valid_q;
  walk_req_t req_q;
  logic discard_q;
  logic [ASID_WIDTH-1:0] walk_asid_q;
  satp_mode_e walk_mode_q;

  logic start;
  logic [PIPE_COUNT-1:0] pick;
  walk_req_t pick_req;
  logic response;

  // Start a walk for the lowest pipe that misses
  assign start = !busy_q && (|miss_i);

  // Pick one-hot and read by AND-OR, so no index passes the last pipe
  always_comb begin
    pick = miss_i & ~(miss_i - PIPE_COUNT'(1));
    pick_req = '0;
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      pick_req = pick_req | ({$bits(walk_req_t) {pick[pipe]}} &
          walk_req_t'({miss_vpn_i[pipe], miss_store_i[pipe]}));
    end
  end

  assign response = busy_q && !req_valid_q && top_tlb_walk_resp_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      req_valid_q <= 1'b0;
      discard_q <= 1'b0;
    end else begin
      if (start) begin
        busy_q <= 1'b1;
      end else if (response) begin
        busy_q <= 1'b0;
      end

      if (start) begin
        req_valid_q <= 1'b1;
      end else if (top_tlb_walk_req_ready_i) begin
        req_valid_q <= 1'b0;
      end

      // Drop the answer of a walk that an SFENCE.VMA overtook. An answer in the SFENCE.VMA cycle
      // is dropped at once, so the mark must not outlive it and drop the next walk.
      if (sfence_valid_i && ((busy_q && !response) || start)) begin
        discard_q <= 1'b1;
      end else if (response) begin
        discard_q <= 1'b0;
      end
    end
  end

  // Keep the context of the walk, because a flushed access may leave it in flight across a
  // context change, and its answer then belongs to the old table.
  always_ff @(posedge clk_i) begin
    if (start) begin
      req_q <= pick_req;
      walk_asid_q <= ctx_asid_i;
      walk_mode_q <= ctx_mode_i;
    end
  end

  assign tlb_top_walk_req_valid_o = req_valid_q;
  assign tlb_top_walk_req_o = req_q;
  assign busy_o = busy_q;

  // Turn the response into an entry
  always_comb begin
    data_t pte;
    logic [PPN_WIDTH-1:0] ppn;
    logic leaf_ok;

    pte = top_tlb_walk_resp_i.pte;
    ppn = pte[PTE_PPN_LSB+:PPN_WIDTH];
    leaf_ok = !top_tlb_walk_resp_i.page_fault && !top_tlb_walk_resp_i.access_fault && pte[PTE_A];

    fill_tag_o = '{vpn: req_q.vpn, asid: walk_asid_q, is_global: 1'b0, size: PAGE_4K};
    fill_data_o = '{ppn: ppn, perm: '0, access_fault: top_tlb_walk_resp_i.access_fault};

    if (leaf_ok) begin
      fill_tag_o.is_global = pte[PTE_G];
      fill_data_o.perm = '{
          u: pte[PTE_U],
          r: pte[PTE_R],
          w: pte[PTE_W],
          x: pte[PTE_X],
          d: pte[PTE_D]
      };
      fill_data_o.access_fault = pte[PTE_PPN_MSB:PTE_PPN_LSB+PPN_WIDTH] != '0;
      if (top_tlb_walk_resp_i.level == LEVEL_512G) begin
        // Enter a 512 GB leaf as the 1 GB page that holds the access
        fill_tag_o.size = PAGE_1G;
        ppn[2*VPN_PART_WIDTH+:VPN_PART_WIDTH] = req_q.vpn[2*VPN_PART_WIDTH+:VPN_PART_WIDTH];
        fill_data_o.ppn = ppn;
      end else begin
        fill_tag_o.size = page_size_e'(top_tlb_walk_resp_i.level);
      end
    end
  end

  assign fill_valid_o = response && !discard_q && !sfence_valid_i
      && (walk_asid_q == ctx_asid_i) && (walk_mode_q == ctx_mode_i);

endmodule
