// DTLB and PMP types

package rdl_tlb_pkg;

  import rdl_pkg::*;

  localparam int unsigned VPN_PART_WIDTH = 9;
  localparam int unsigned TLB_INDEX_WIDTH = 5;
  localparam int unsigned PMP_ADDR_WIDTH = PADDR_WIDTH - 2;
  localparam int unsigned PMP_CFG_BITS = 8;

  // PTE bit positions
  localparam int unsigned PTE_R = 1;
  localparam int unsigned PTE_W = 2;
  localparam int unsigned PTE_X = 3;
  localparam int unsigned PTE_U = 4;
  localparam int unsigned PTE_G = 5;
  localparam int unsigned PTE_A = 6;
  localparam int unsigned PTE_D = 7;
  localparam int unsigned PTE_PPN_LSB = 10;
  localparam int unsigned PTE_PPN_MSB = 53;

  // Walk levels
  localparam logic [1:0] LEVEL_512G = 2'd3;

  typedef enum logic [1:0] {
    PAGE_4K = 2'd0,
    PAGE_2M = 2'd1,
    PAGE_1G = 2'd2
  } page_size_e;

  typedef struct packed {
    logic u;
    logic r;
    logic w;
    logic x;
    logic d;
  } pte_perm_t;

  typedef struct packed {
    logic [VPN_WIDTH-1:0] vpn;
    logic [ASID_WIDTH-1:0] asid;
    logic is_global;
    page_size_e size;
  } tlb_tag_t;

  typedef struct packed {
    logic [PPN_WIDTH-1:0] ppn;
    pte_perm_t perm;
    logic access_fault;
  } tlb_data_t;

  typedef enum logic [1:0] {
    PMP_OFF   = 2'd0,
    PMP_TOR   = 2'd1,
    PMP_NA4   = 2'd2,
    PMP_NAPOT = 2'd3
  } pmp_mode_e;

  typedef struct packed {
    logic lock;
    pmp_mode_e mode;
    logic x;
    logic w;
    logic r;
  } pmp_cfg_t;

  typedef logic [PMP_ADDR_WIDTH-1:0] pmp_addr_t;

  // VPN bits that a page of this size compares
  function automatic logic [VPN_WIDTH-1:0] page_vpn_mask(page_size_e size);
    case (size)
      PAGE_2M: return {{(VPN_WIDTH - VPN_PART_WIDTH) {1'b1}}, {VPN_PART_WIDTH{1'b0}}};
      PAGE_1G: return {{(VPN_WIDTH - 2 * VPN_PART_WIDTH) {1'b1}}, {(2 * VPN_PART_WIDTH) {1'b0}}};
      default: return '1;
    endcase
  endfunction

  function automatic logic page_vpn_match(logic [VPN_WIDTH-1:0] page, logic [VPN_WIDTH-1:0] vpn,
                                          page_size_e size);
    return ((page ^ vpn) & page_vpn_mask(size)) == '0;
  endfunction

  // Configuration byte as the CSR shows it
  function automatic logic [PMP_CFG_BITS-1:0] pmp_cfg_byte(pmp_cfg_t cfg);
    return {cfg.lock, 2'b00, cfg.mode, cfg.x, cfg.w, cfg.r};
  endfunction

  // NA4 is stored as OFF, and W without R as neither
  // Bits 6:5 of the byte are reserved and dropped.
  // verilator lint_off UNUSEDSIGNAL
  function automatic pmp_cfg_t pmp_cfg_legal(logic [PMP_CFG_BITS-1:0] value);
    pmp_cfg_t cfg;
    cfg.lock = value[7];
    cfg.mode = (pmp_mode_e'(value[4:3]) == PMP_NA4) ? PMP_OFF : pmp_mode_e'(value[4:3]);
    cfg.x = value[2];
    cfg.w = value[1] && value[0];
    cfg.r = value[0];
    return cfg;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Granule address bits (pmpaddr bits 37:1) that a NAPOT entry ignores, one per trailing one
  function automatic logic [PMP_ADDR_WIDTH-2:0] pmp_napot_ignore(pmp_addr_t addr);
    logic [PMP_ADDR_WIDTH-2:0] ignore;
    ignore[0] = addr[0];
    for (int bit_index = 1; bit_index < PMP_ADDR_WIDTH - 1; bit_index++) begin
      ignore[bit_index] = ignore[bit_index-1] && addr[bit_index];
    end
    return ignore;
  endfunction

endpackage
