// Data TLB and PMP

module rdl_tlb
  import rdl_pkg::*;
  import rdl_tlb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input xlate_ctx_t top_tlb_xlate_ctx_i,

    // Lookups from the pipes
    input  logic   [PIPE_COUNT-1:0] agu_tlb_lookup_valid_ag_i,
    input  addr_t  [PIPE_COUNT-1:0] agu_tlb_lookup_addr_ag_i,
    input  logic   [PIPE_COUNT-1:0] agu_tlb_lookup_store_ag_i,
    input  logic   [PIPE_COUNT-1:0] agu_tlb_lookup_physical_ag_i,
    output paddr_t [PIPE_COUNT-1:0] tlb_agu_paddr_tag_o,
    output logic   [PIPE_COUNT-1:0] tlb_agu_fault_tag_o,
    output logic   [PIPE_COUNT-1:0] tlb_agu_miss_tag_o,
    output logic   [PIPE_COUNT-1:0] tlb_agu_pmp_fault_data_o,

    // PMP registers
    input pmp_cfg_t  [PMP_ENTRIES-1:0] csr_tlb_pmp_cfg_i,
    input pmp_addr_t [PMP_ENTRIES-1:0] csr_tlb_pmp_addr_i,

    // Walker
    output logic tlb_top_walk_req_valid_o,
    output walk_req_t tlb_top_walk_req_o,
    input logic top_tlb_walk_req_ready_i,
    input logic top_tlb_walk_resp_valid_i,
    input walk_resp_t top_tlb_walk_resp_i,
    output logic tlb_lq_walk_busy_o,

    // SFENCE.VMA from the store buffer
    input  logic        sb_tlb_sfence_valid_i,
    input  sfence_req_t sb_tlb_sfence_i,
    output logic        tlb_sb_sfence_done_o
);

  localparam int unsigned DW_PADDR_WIDTH = PADDR_WIDTH - DW_OFFSET_WIDTH;

  logic translate_ag;
  logic tag_translate_q;
  priv_e tag_priv_q;
  logic [ASID_WIDTH-1:0] tag_asid_q;
  satp_mode_e tag_mode_q;
  logic tag_sum_q;
  logic tag_mxr_q;
  priv_e data_priv_q;

  logic [PIPE_COUNT-1:0] tag_valid_q;
  addr_t [PIPE_COUNT-1:0] tag_addr_q;
  logic [PIPE_COUNT-1:0] tag_store_q;
  logic [PIPE_COUNT-1:0] tag_physical_q;

  logic [PIPE_COUNT-1:0][VPN_WIDTH-1:0] tag_vpn;
  // The match vectors are read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic [PIPE_COUNT-1:0][TLB_ENTRIES-1:0] tag_match;
  // verilator lint_on UNUSEDSIGNAL
  logic [PIPE_COUNT-1:0] tag_hit;
  logic [PIPE_COUNT-1:0][PPN_WIDTH-1:0] tag_ppn;
  logic [PIPE_COUNT-1:0] tag_miss;
  logic [PIPE_COUNT-1:0] tag_page_fault;
  logic [PIPE_COUNT-1:0] tag_access_fault;

  logic [PIPE_COUNT-1:0] data_valid_q;
  logic [PIPE_COUNT-1:0][DW_PADDR_WIDTH-1:0] data_paddr_q;
  logic [PIPE_COUNT-1:0] data_store_q;
  logic [PIPE_COUNT-1:0] data_access_fault_q;

  logic fill_valid;
  tlb_tag_t fill_tag;
  tlb_data_t fill_data;
  logic sfence_done_q;

  // Translate outside machine mode when satp selects Sv39 or Sv48
  assign translate_ag = (top_tlb_xlate_ctx_i.priv != PRIV_MACHINE)
      && (top_tlb_xlate_ctx_i.mode != SATP_BARE);

  // AG to TAG
  // The context travels with the lookups, so TAG and DATA see the context of the lookup's AG
  // cycle and the decode stays off the match path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
      tag_translate_q <= 1'b0;
      tag_priv_q <= PRIV_MACHINE;
      tag_asid_q <= '0;
      tag_mode_q <= SATP_BARE;
      tag_sum_q <= 1'b0;
      tag_mxr_q <= 1'b0;
      data_priv_q <= PRIV_MACHINE;
    end else begin
      tag_valid_q <= agu_tlb_lookup_valid_ag_i;
      tag_translate_q <= translate_ag;
      tag_priv_q <= top_tlb_xlate_ctx_i.priv;
      tag_asid_q <= top_tlb_xlate_ctx_i.asid;
      tag_mode_q <= top_tlb_xlate_ctx_i.mode;
      tag_sum_q <= top_tlb_xlate_ctx_i.sum;
      tag_mxr_q <= top_tlb_xlate_ctx_i.mxr;
      data_priv_q <= tag_priv_q;
    end
  end

  // Load the lookup registers in every cycle, because the lookup valid settles late in AG
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_ag
    always_ff @(posedge clk_i) begin
      tag_addr_q[pipe] <= agu_tlb_lookup_addr_ag_i[pipe];
      tag_physical_q[pipe] <= agu_tlb_lookup_physical_ag_i[pipe];
    end

    assign tag_vpn[pipe] = tag_addr_q[pipe][ADDR_WIDTH-1:PAGE_OFFSET_WIDTH];
  end

  // Keep the store flag of the address pipes only
  // The load pipe never looks up a store, so its flag is a constant zero and its permission
  // and PMP checks are those of a load.
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_ag_store
    if (pipe < ADDR_PIPE_COUNT) begin : g_address
      always_ff @(posedge clk_i) begin
        tag_store_q[pipe] <= agu_tlb_lookup_store_ag_i[pipe];
      end
    end else begin : g_load
      // verilator lint_off UNUSEDSIGNAL
      logic unused_store;
      // verilator lint_on UNUSEDSIGNAL

      assign unused_store = agu_tlb_lookup_store_ag_i[pipe];
      assign tag_store_q[pipe] = 1'b0;
    end
  end

  rdl_tlb_entries u_entries (
      .clk_i,
      .rst_ni,
      .translate_i(tag_translate_q),
      .ctx_priv_i(tag_priv_q),
      .ctx_asid_i(tag_asid_q),
      .ctx_sum_i(tag_sum_q),
      .ctx_mxr_i(tag_mxr_q),
      .lookup_vpn_i(tag_vpn),
      .lookup_store_i(tag_store_q),
      .match_o(tag_match),
      .hit_o(tag_hit),
      .hit_ppn_o(tag_ppn),
      .page_fault_o(tag_page_fault),
      .access_fault_o(tag_access_fault),
      .fill_valid_i(fill_valid),
      .fill_tag_i(fill_tag),
      .fill_data_i(fill_data),
      .sfence_valid_i(sb_tlb_sfence_valid_i),
      .sfence_i(sb_tlb_sfence_i)
  );

  // TAG stage answers
  // A replay that holds its PA from an earlier lookup passes through untranslated.
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_tag
    logic translate;

    assign translate = tag_translate_q && !tag_physical_q[pipe];
    assign tag_miss[pipe] = translate && tag_valid_q[pipe] && !tag_hit[pipe];
    assign tlb_agu_miss_tag_o[pipe] = tag_miss[pipe];
    assign tlb_agu_fault_tag_o[pipe] = tag_page_fault[pipe] && !tag_physical_q[pipe];
    assign tlb_agu_paddr_tag_o[pipe] = translate
        ? {tag_ppn[pipe], tag_addr_q[pipe][PAGE_OFFSET_WIDTH-1:0]}
        : tag_addr_q[pipe][PADDR_WIDTH-1:0];
  end

  // TAG to DATA
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= '0;
    end else begin
      data_valid_q <= tag_valid_q & ~tag_physical_q;
    end
  end

  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_data
    always_ff @(posedge clk_i) begin
      if (tag_valid_q[pipe]) begin
        data_paddr_q[pipe] <= tlb_agu_paddr_tag_o[pipe][PADDR_WIDTH-1:DW_OFFSET_WIDTH];
        data_access_fault_q[pipe] <= tag_access_fault[pipe];
      end
    end

    if (pipe < ADDR_PIPE_COUNT) begin : g_store
      always_ff @(posedge clk_i) begin
        if (tag_valid_q[pipe]) begin
          data_store_q[pipe] <= tag_store_q[pipe];
        end
      end
    end else begin : g_load
      assign data_store_q[pipe] = 1'b0;
    end

    logic pmp_fault;

    rdl_tlb_pmp u_pmp (
        .paddr_i(data_paddr_q[pipe]),
        .store_i(data_store_q[pipe]),
        .priv_i (data_priv_q),
        .cfg_i  (csr_tlb_pmp_cfg_i),
        .addr_i (csr_tlb_pmp_addr_i),
        .fault_o(pmp_fault)
    );

    assign tlb_agu_pmp_fault_data_o[pipe] = data_valid_q[pipe]
        && (pmp_fault || data_access_fault_q[pipe]);
  end

  rdl_tlb_walk u_walk (
      .clk_i,
      .rst_ni,
      .ctx_asid_i(tag_asid_q),
      .ctx_mode_i(tag_mode_q),
      .miss_i(tag_miss),
      .miss_vpn_i(tag_vpn),
      .miss_store_i(tag_store_q),
      .tlb_top_walk_req_valid_o,
      .tlb_top_walk_req_o,
      .top_tlb_walk_req_ready_i,
      .top_tlb_walk_resp_valid_i,
      .top_tlb_walk_resp_i,
      .busy_o(tlb_lq_walk_busy_o),
      .sfence_valid_i(sb_tlb_sfence_valid_i),
      .fill_valid_o(fill_valid),
      .fill_tag_o(fill_tag),
      .fill_data_o(fill_data)
  );

  // Acknowledge SFENCE.VMA in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sfence_done_q <= 1'b0;
    end else begin
      sfence_done_q <= sb_tlb_sfence_valid_i;
    end
  end

  assign tlb_sb_sfence_done_o = sfence_done_q;

endmodule
