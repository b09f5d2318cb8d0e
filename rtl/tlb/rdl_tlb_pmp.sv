// PMP check of one access part

module rdl_tlb_pmp
  import rdl_pkg::*;
  import rdl_tlb_pkg::*;
(
    input logic [PADDR_WIDTH-1:DW_OFFSET_WIDTH] paddr_i,
    input logic store_i,
    input priv_e priv_i,
    input pmp_cfg_t [PMP_ENTRIES-1:0] cfg_i,
    input pmp_addr_t [PMP_ENTRIES-1:0] addr_i,

    output logic fault_o
);

  localparam int unsigned GRANULE_ADDR_WIDTH = PMP_ADDR_WIDTH - 1;

  typedef logic [GRANULE_ADDR_WIDTH-1:0] granule_addr_t;

  logic [PMP_ENTRIES-1:0] below;
  logic [PMP_ENTRIES-1:0] match;
  logic first_lock;
  logic first_read;
  logic first_write;
  logic any_match;
  logic granted;

  // Compare each address register once, for its own TOR entry and the one above
  always_comb begin
    for (int entry = 0; entry < PMP_ENTRIES; entry++) begin
      below[entry] = granule_addr_t'(paddr_i) < addr_i[entry][PMP_ADDR_WIDTH-1:1];
    end
  end

  // Match TOR and NAPOT regions
  always_comb begin
    for (int entry = 0; entry < PMP_ENTRIES; entry++) begin
      granule_addr_t ignore;
      logic above_base;

      ignore = pmp_napot_ignore(addr_i[entry]);
      above_base = (entry == 0) ? 1'b1 : !below[(entry==0)?0 : entry-1];

      case (cfg_i[entry].mode)
        PMP_TOR: match[entry] = above_base && below[entry];
        PMP_NAPOT:
        match[entry] = ((granule_addr_t'(paddr_i) ^ addr_i[entry][PMP_ADDR_WIDTH-1:1])
                         & ~ignore) == '0;
        default: match[entry] = 1'b0;
      endcase
    end
  end

  // Take the lowest-numbered match as a one-hot select
  logic [PMP_ENTRIES-1:0] lower_match;
  logic [PMP_ENTRIES-1:0] first;

  assign lower_match[0] = 1'b0;
  for (genvar entry = 1; entry < PMP_ENTRIES; entry++) begin : g_lower
    assign lower_match[entry] = lower_match[entry-1] || match[entry-1];
  end
  assign first = match & ~lower_match;

  always_comb begin
    first_lock  = 1'b0;
    first_read  = 1'b0;
    first_write = 1'b0;
    for (int entry = 0; entry < PMP_ENTRIES; entry++) begin
      first_lock |= first[entry] && cfg_i[entry].lock;
      first_read |= first[entry] && cfg_i[entry].r;
      first_write |= first[entry] && cfg_i[entry].w;
    end
  end

  assign any_match = |match;
  assign granted   = store_i ? (first_read && first_write) : first_read;

  // Machine mode obeys locked entries only, and other modes fail without a match
  always_comb begin
    if (!any_match) begin
      fault_o = (priv_i != PRIV_MACHINE);
    end else if ((priv_i == PRIV_MACHINE) && !first_lock) begin
      fault_o = 1'b0;
    end else begin
      fault_o = !granted;
    end
  end

endmodule
