// Store queue types and picks

package rdl_sq_pkg;

  import rdl_pkg::*;

  typedef logic [SQ_DEPTH-1:0] sq_mask_t;
  typedef logic [SQ_INDEX_WIDTH-1:0] sq_index_t;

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

endpackage
