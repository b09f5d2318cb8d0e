// Load queue entry types

package rdl_lq_pkg;

  import rdl_pkg::*;

  // Entry life cycle
  typedef enum logic [2:0] {
    LQ_EMPTY       = 3'd0,
    LQ_ADDR_WAIT   = 3'd1,
    LQ_READY       = 3'd2,
    LQ_IN_FLIGHT   = 3'd3,
    LQ_WAITING     = 3'd4,
    LQ_PERFORMED   = 3'd5,
    LQ_FAULTED     = 3'd6,
    LQ_COMMIT_WAIT = 3'd7
  } lq_state_e;

  // Predictor fields of a retiring entry
  typedef struct packed {
    mdp_index_t mdp_index;
    color_t issue_color;
    entry_color_t dispatch_color;
    logic ordered;
    logic plain_load;
  } lq_retire_train_t;

  // Entry info held in flops, with the predictor index in a register file
  typedef struct packed {
    rob_tag_t rob_tag;
    mem_opcode_t opcode;
    sq_ptr_t sq_boundary;
  } lq_kept_info_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic lq_kept_info_t lq_keep_info(lq_info_t info);
    return '{rob_tag: info.rob_tag, opcode: info.opcode, sq_boundary: info.sq_boundary};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Rebuild the port view, with the predictor index reading as zero
  function automatic lq_info_t lq_read_info(lq_kept_info_t kept);
    return
    '{rob_tag: kept.rob_tag, opcode: kept.opcode, sq_boundary: kept.sq_boundary, mdp_index: '0}
    ;
  endfunction

  // Predictor fields of the load named for replay, without the load index, which follows a
  // cycle after the take
  typedef struct packed {
    logic valid;
    lq_ptr_t index;
    color_t load_issue_color;
    mdp_index_t store_index;
    color_t store_dispatch_color;
  } lq_collision_t;

  // Give an entry index its wrap bit from the head
  function automatic lq_ptr_t lq_entry_pointer(logic [LQ_INDEX_WIDTH-1:0] index, lq_ptr_t head);
    return '{wrap: (index >= head.index) ? head.wrap : ~head.wrap, index: index};
  endfunction

  // Access whose second part lies in the next page
  function automatic logic lq_crosses_page(mem_size_e size, logic [PAGE_OFFSET_WIDTH-1:0] offset);
    return !size_fits_dw(size, offset[DW_OFFSET_WIDTH-1:0]) &&
        (&offset[PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH]);
  endfunction

  // Pack the wait of a split load part into the lane that the performed part leaves free
  // A store wait keeps its whole SQ pointer, and every other kind keeps three bits of its id.
  function automatic logic [7:0] lq_part_wait_pack(wait_t wait_on);
    if (wait_on.kind inside {WAIT_STORE_DATA, WAIT_SQ_LEAVE}) begin
      return {1'b1, wait_on.kind == WAIT_SQ_LEAVE, wait_on.id[5:0]};
    end
    return {1'b0, wait_on.kind, wait_on.id[2:0]};
  endfunction

  function automatic wait_t lq_part_wait_unpack(logic [7:0] packed_wait);
    if (packed_wait[7]) begin
      return '{kind: packed_wait[6] ? WAIT_SQ_LEAVE : WAIT_STORE_DATA, id: packed_wait[5:0]};
    end
    return '{kind: wait_event_e'(packed_wait[6:3]), id: WAIT_ID_WIDTH'(packed_wait[2:0])};
  endfunction

  function automatic logic lq_state_complete(lq_state_e state);
    return (state == LQ_PERFORMED) || (state == LQ_FAULTED) || (state == LQ_COMMIT_WAIT);
  endfunction

  // Operations that are performed after their commit and complete by a store buffer writeback
  function automatic logic lq_op_commits(mem_op_e op);
    return op inside {MEM_LR, MEM_SC, MEM_AMO, MEM_FENCE, MEM_SFENCE};
  endfunction

  function automatic logic lq_op_atomic(mem_op_e op);
    return op inside {MEM_LR, MEM_SC, MEM_AMO};
  endfunction

  // A FENCE with W before and R after holds younger loads, and FENCE.TSO does not order W to R
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic lq_fence_orders(mem_opcode_t opcode);
    return (opcode.op == MEM_FENCE) && opcode.fence_pred[FENCE_W] && opcode.fence_succ[FENCE_R]
        && (opcode.amo != amo_op_e'(FENCE_MODE_TSO));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
