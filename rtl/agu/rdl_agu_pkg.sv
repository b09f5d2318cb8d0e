// Address pipe stage types

package rdl_agu_pkg;

  import rdl_pkg::*;

  localparam int unsigned DRAIN_PIPE = 0;
  localparam int unsigned CANDIDATE_COUNT = PIPE_COUNT;
  localparam int unsigned BYTE_WIDTH = 8;
  localparam int unsigned SV39_TOP_BIT = 38;
  localparam int unsigned SV48_TOP_BIT = 47;

  // Part of an access that crosses a doubleword, with the offset of the whole access
  typedef struct packed {
    logic valid;
    logic part;
    logic [DW_OFFSET_WIDTH-1:0] offset;
  } split_part_t;

  // Operation entering TAG
  typedef struct packed {
    logic [QUEUE_PTR_WIDTH-1:0] index;
    rob_tag_t rob_tag;
    mem_size_e size;
    logic is_unsigned;
    sq_ptr_t sq_boundary;
    logic exception;
    exc_cause_e cause;
    data_t vaddr;
    byte_mask_t mask;
    color_t issue_color;
    logic ordered;
    logic atomic;
    split_part_t split;
    logic physical;
    logic store_class;
    logic address_only;
  } tag_stage_t;

  // Operation entering DATA
  typedef struct packed {
    logic [QUEUE_PTR_WIDTH-1:0] index;
    rob_tag_t rob_tag;
    mem_size_e size;
    logic is_unsigned;
    logic exception;
    exc_cause_e cause;
    logic walk_wait;
    data_t vaddr;
    logic [PPN_WIDTH-1:0] ppn;
    byte_mask_t mask;
    dc_lookup_t lookup;
    logic bank_grant;
    logic store_race;
    logic marked;
    color_t issue_color;
    logic ordered;
    logic atomic;
    split_part_t split;
    logic follow;
    logic store_class;
    logic address_only;
  } data_stage_t;

  // Split load parts at WB: a part that replayed alone, or one part performed while the other
  // waits
  typedef enum logic [1:0] {
    WB_WHOLE       = 2'd0,
    WB_LONE        = 2'd1,
    WB_FIRST_DONE  = 2'd2,
    WB_SECOND_DONE = 2'd3
  } wb_part_e;

  // Operation in the writeback port register
  typedef struct packed {
    logic [QUEUE_PTR_WIDTH-1:0] index;
    rob_tag_t rob_tag;
    logic done;
    logic exception;
    exc_cause_e cause;
    wait_t wait_on;
    paddr_t paddr;
    logic translated;
    logic [PPN_WIDTH-1:0] second_ppn;
    byte_mask_t mask;
    way_index_t way;
    data_t data;
    logic marked;
    color_t issue_color;
    logic ordered;
    logic atomic;
    logic hold;
    wb_part_e part;
  } wb_stage_t;

  function automatic logic lq_younger(logic [QUEUE_PTR_WIDTH-1:0] index, lq_ptr_t flush_index);
    return !lq_ptr_older(lq_ptr_t'(index), flush_index);
  endfunction

  function automatic logic sq_younger(logic [QUEUE_PTR_WIDTH-1:0] index, sq_ptr_t flush_index);
    return !sq_ptr_older(sq_ptr_t'(index), flush_index);
  endfunction

  // Every store older than the boundary has a known address. Forwarding then gives the load
  // its final value, so the retire check need not hold it back.
  function automatic logic stores_known(logic unknown_valid, sq_ptr_t unknown, sq_ptr_t boundary);
    return !unknown_valid || !sq_ptr_older(unknown, boundary);
  endfunction

  // Store in WB that writes a byte of a load part, on either doubleword of a split store
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic store_meets_load(wb_stage_t store, logic [DW_ADDR_WIDTH-1:0] load_dw,
                                            byte_mask_t load_mask);
    byte_mask_t first_lanes;
    logic [DW_ADDR_WIDTH-1:0] second_dw;
    first_lanes = byte_mask_t'('1) << store.paddr[DW_OFFSET_WIDTH-1:0];
    second_dw   = {store.second_ppn, store.paddr[PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH] + 1'b1};
    return store.done && (((store.paddr[PADDR_WIDTH-1:DW_OFFSET_WIDTH] == load_dw) &&
          ((store.mask & first_lanes & load_mask) != '0)) ||
         ((second_dw == load_dw) && ((store.mask & ~first_lanes & load_mask) != '0)));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic state_owned(mesi_e state);
    return (state == MESI_E) || (state == MESI_M);
  endfunction

  // Widen a VA kept in an entry, which passed the range check when it was kept
  function automatic data_t widen_vaddr(addr_t addr, logic translate);
    return translate ? {{(XLEN - ADDR_WIDTH) {addr[ADDR_WIDTH-1]}}, addr} : XLEN'(addr);
  endfunction

  // Report an out-of-range VA kept in an entry
  // The entry holds bits 47:0 only, so bits 63:48 are made the inverse of bit 47 when translating
  // and all ones otherwise. The result is out of range in every mode, as tval must be.
  function automatic data_t range_fault_vaddr(addr_t addr, logic translate);
    return {{(XLEN - ADDR_WIDTH) {!translate || !addr[ADDR_WIDTH-1]}}, addr};
  endfunction

  // Lanes of the second part of a split access
  function automatic byte_mask_t second_part_mask(mem_size_e size,
                                                  logic [DW_OFFSET_WIDTH-1:0] offset);
    return byte_mask_t'(({{DW_BYTES{1'b0}}, size_byte_mask(size, '0)} << offset) >> DW_BYTES);
  endfunction

  // Doubleword address of the second part
  // The increment is written as a prefix AND, because synthesis builds a ripple chain for a
  // plus one of this width, which put the second part's TLB lookup past the clock.
  function automatic data_t second_part_vaddr(logic [XLEN-1:DW_OFFSET_WIDTH] dw_vaddr);
    localparam int unsigned DW_WIDTH = XLEN - DW_OFFSET_WIDTH;
    logic [DW_WIDTH-1:0] all_ones;
    all_ones = dw_vaddr;
    for (int unsigned span = 1; span < DW_WIDTH; span = span * 2) begin
      for (int unsigned bit_index = DW_WIDTH - 1; bit_index >= span; bit_index--) begin
        all_ones[bit_index] = all_ones[bit_index] & all_ones[bit_index-span];
      end
    end
    return {dw_vaddr ^ {all_ones[DW_WIDTH-2:0], 1'b1}, {DW_OFFSET_WIDTH{1'b0}}};
  endfunction

  // VA of the first part, from the doubleword address of the second part
  function automatic data_t first_part_vaddr(logic [XLEN-1:DW_OFFSET_WIDTH] dw_vaddr,
                                             logic [DW_OFFSET_WIDTH-1:0] offset);
    localparam int unsigned DW_WIDTH = XLEN - DW_OFFSET_WIDTH;
    logic [DW_WIDTH-1:0] all_zeros;
    all_zeros = ~dw_vaddr;
    for (int unsigned span = 1; span < DW_WIDTH; span = span * 2) begin
      for (int unsigned bit_index = DW_WIDTH - 1; bit_index >= span; bit_index--) begin
        all_zeros[bit_index] = all_zeros[bit_index] & all_zeros[bit_index-span];
      end
    end
    return {dw_vaddr ^ {all_zeros[DW_WIDTH-2:0], 1'b1}, offset};
  endfunction

  // Range check of a whole VA, from its bits above the Sv39 range
  function automatic logic range_fault(logic [XLEN-1:SV39_TOP_BIT] high, logic translate,
                                       logic sv48);
    logic [XLEN-1:SV48_TOP_BIT] sv48_bits;
    sv48_bits = high[XLEN-1:SV48_TOP_BIT];
    if (!translate) begin
      return |high[XLEN-1:PADDR_WIDTH];
    end
    if (sv48) begin
      return !((&sv48_bits) || !(|sv48_bits));
    end
    return !((&high) || !(|high));
  endfunction

  function automatic data_t rotate_right_bytes(data_t value, logic [DW_OFFSET_WIDTH-1:0] count);
    data_t rotated;
    logic [DW_OFFSET_WIDTH-1:0] source;
    for (int unsigned lane = 0; lane < DW_BYTES; lane++) begin
      source = DW_OFFSET_WIDTH'(lane) + count;
      rotated[lane*BYTE_WIDTH+:BYTE_WIDTH] = value[source*BYTE_WIDTH+:BYTE_WIDTH];
    end
    return rotated;
  endfunction

  function automatic data_t rotate_left_bytes(data_t value, logic [DW_OFFSET_WIDTH-1:0] count);
    data_t rotated;
    logic [DW_OFFSET_WIDTH-1:0] target;
    for (int unsigned lane = 0; lane < DW_BYTES; lane++) begin
      target = DW_OFFSET_WIDTH'(lane) + count;
      rotated[target*BYTE_WIDTH+:BYTE_WIDTH] = value[lane*BYTE_WIDTH+:BYTE_WIDTH];
    end
    return rotated;
  endfunction

  function automatic data_t expand_mask(byte_mask_t mask);
    data_t expanded;
    for (int unsigned byte_index = 0; byte_index < DW_BYTES; byte_index++) begin
      expanded[byte_index*BYTE_WIDTH+:BYTE_WIDTH] = {BYTE_WIDTH{mask[byte_index]}};
    end
    return expanded;
  endfunction

endpackage
