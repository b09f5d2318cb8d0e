// Store queue types and picks

package rdl_sq_pkg;

  import rdl_pkg::*;

  typedef logic [SQ_DEPTH-1:0] sq_mask_t;
  typedef logic [SQ_INDEX_WIDTH-1:0] sq_index_t;

  // Entry info without the fence sets, because no operation that enters the queue has them, and
  // without the predictor index, which is held in register files
  typedef struct packed {
    rob_tag_t rob_tag;
    mem_op_e op;
    mem_size_e size;
    logic is_unsigned;
    amo_op_e amo;
    logic aq;
    logic rl;
  } entry_info_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic entry_info_t keep_info(sq_info_t info);
    entry_info_t kept;
    kept.rob_tag = info.rob_tag;
    kept.op = info.opcode.op;
    kept.size = info.opcode.size;
    kept.is_unsigned = info.opcode.is_unsigned;
    kept.amo = info.opcode.amo;
    kept.aq = info.opcode.aq;
    kept.rl = info.opcode.rl;
    return kept;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Rebuild the port view, with the fence sets and the predictor index reading as zero
  function automatic sq_info_t read_info(entry_info_t info);
    sq_info_t view;
    view = '0;
    view.rob_tag = info.rob_tag;
    view.opcode.op = info.op;
    view.opcode.size = info.size;
    view.opcode.is_unsigned = info.is_unsigned;
    view.opcode.amo = info.amo;
    view.opcode.aq = info.aq;
    view.opcode.rl = info.rl;
    return view;
  endfunction

  // Pick the oldest set bit, counting from the head
  // The bits seen before each position come from a prefix OR tree, because synthesis keeps a
  // written-out scan as a ripple chain that is 48 gates deep.
  function automatic sq_mask_t pick_oldest(sq_mask_t mask, sq_mask_t upper);
    logic [2*SQ_DEPTH-1:0] ordered;
    logic [2*SQ_DEPTH-1:0] seen;
    logic [2*SQ_DEPTH-1:0] first;
    ordered = {mask, mask & upper};
    seen = ordered;
    for (int span = 1; span < 2 * SQ_DEPTH; span = span * 2) begin
      for (int k = 2 * SQ_DEPTH - 1; k >= span; k--) begin
        seen[k] = seen[k] | seen[k-span];
      end
    end
    first = ordered & ~{seen[2*SQ_DEPTH-2:0], 1'b0};
    return first[SQ_DEPTH-1:0] | first[2*SQ_DEPTH-1:SQ_DEPTH];
  endfunction

  // Pick the youngest set bit, counting from the head
  function automatic sq_mask_t pick_youngest(sq_mask_t mask, sq_mask_t upper);
    logic [2*SQ_DEPTH-1:0] ordered;
    logic [2*SQ_DEPTH-1:0] seen;
    logic [2*SQ_DEPTH-1:0] first;
    ordered = {mask & ~upper, mask};
    seen = ordered;
    for (int span = 1; span < 2 * SQ_DEPTH; span = span * 2) begin
      for (int k = 0; k < 2 * SQ_DEPTH - span; k++) begin
        seen[k] = seen[k] | seen[k+span];
      end
    end
    first = ordered & ~{1'b0, seen[2*SQ_DEPTH-1:1]};
    return first[SQ_DEPTH-1:0] | first[2*SQ_DEPTH-1:SQ_DEPTH];
  endfunction

  function automatic sq_index_t onehot_index(sq_mask_t onehot);
    sq_index_t index;
    index = '0;
    for (int i = 0; i < SQ_DEPTH; i++) begin
      if (onehot[i]) begin
        index = index | sq_index_t'(i);
      end
    end
    return index;
  endfunction

  // Decode an index to a one-hot entry mask
  function automatic sq_mask_t index_onehot(sq_index_t index);
    sq_mask_t onehot;
    for (int i = 0; i < SQ_DEPTH; i++) begin
      onehot[i] = index == sq_index_t'(i);
    end
    return onehot;
  endfunction

  // Page-crossing side table
  localparam int unsigned CROSS_ENTRIES = 2;
  localparam int unsigned CROSS_COUNT_WIDTH = 2;

  typedef struct packed {
    logic valid;
    sq_index_t owner;
    logic [PPN_WIDTH-1:0] ppn;
  } cross_entry_t;

  typedef cross_entry_t [CROSS_ENTRIES-1:0] cross_table_t;

  function automatic logic crosses_dw(mem_size_e size, logic [DW_OFFSET_WIDTH-1:0] offset);
    return !size_fits_dw(size, offset);
  endfunction

  function automatic logic crosses_page(mem_size_e size, logic [PAGE_OFFSET_WIDTH-1:0] offset);
    return crosses_dw(size, offset[DW_OFFSET_WIDTH-1:0]) &&
        (&offset[PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH]);
  endfunction

  // Lanes of the second part, which wrap round to lane 0
  function automatic byte_mask_t second_lanes(mem_size_e size,
                                              logic [DW_OFFSET_WIDTH-1:0] offset);
    return byte_mask_t'(({{DW_BYTES{1'b0}}, size_byte_mask(size, '0)} << offset) >> DW_BYTES);
  endfunction

  // Rotate store data to its lanes, so that the bytes of a second part wrap round to lane 0
  function automatic data_t rotate_lanes(data_t data, logic [DW_OFFSET_WIDTH-1:0] offset);
    data_t rotated;
    logic [DW_OFFSET_WIDTH-1:0] lane;
    for (int unsigned source = 0; source < DW_BYTES; source++) begin
      lane = DW_OFFSET_WIDTH'(source) + offset;
      rotated[lane*8+:8] = data[source*8+:8];
    end
    return rotated;
  endfunction

  // Doubleword of the second part, on the next page when the access crosses one
  function automatic logic [DW_ADDR_WIDTH-1:0] second_dw(logic [DW_ADDR_WIDTH-1:0] first_dw,
                                                       logic page_cross,
                                                       logic [PPN_WIDTH-1:0] cross_ppn);
    localparam int unsigned PAGE_DW_WIDTH = PAGE_OFFSET_WIDTH - DW_OFFSET_WIDTH;
    logic [PAGE_DW_WIDTH-1:0] next_dw;
    next_dw = first_dw[PAGE_DW_WIDTH-1:0] + 1'b1;
    return {page_cross ? cross_ppn : first_dw[DW_ADDR_WIDTH-1:PAGE_DW_WIDTH], next_dw};
  endfunction

  // Page number of the second part, held for an entry
  function automatic logic [PPN_WIDTH-1:0] cross_ppn_of(cross_table_t table_entries,
                                                        sq_index_t index);
    logic [PPN_WIDTH-1:0] ppn;
    ppn = '0;
    for (int k = 0; k < CROSS_ENTRIES; k++) begin
      if (table_entries[k].valid && (table_entries[k].owner == index)) begin
        ppn = ppn | table_entries[k].ppn;
      end
    end
    return ppn;
  endfunction

endpackage
