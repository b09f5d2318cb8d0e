// Retire fan-out and load retire status

module rdl_top_retire
  import rdl_pkg::*;
  import rdl_mdp_pkg::*;
  import rdl_rchk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Registered retire and flush
    input logic [RETIRE_WIDTH-1:0] top_retire_valid_i,
    input retire_op_t [RETIRE_WIDTH-1:0] top_retire_i,
    input logic core_lsu_flush_valid_i,
    input logic top_flush_valid_i,

    // Retire to the queues
    output logic [RETIRE_WIDTH-1:0] top_lq_retire_valid_o,
    output lq_ptr_t [RETIRE_WIDTH-1:0] top_lq_retire_index_o,
    output logic [RETIRE_WIDTH-1:0] top_sq_retire_valid_o,
    output sq_ptr_t [RETIRE_WIDTH-1:0] top_sq_retire_index_o,

    // Predictor colors to the queues
    input logic [DISPATCH_WIDTH-1:0] mdp_top_result_valid_i,
    input mdp_result_t [DISPATCH_WIDTH-1:0] mdp_top_result_i,
    output logic [DISPATCH_WIDTH-1:0] top_lq_color_valid_o,
    output lq_ptr_t [DISPATCH_WIDTH-1:0] top_lq_color_index_o,
    output color_t [DISPATCH_WIDTH-1:0] top_lq_color_o,
    output logic [DISPATCH_WIDTH-1:0] top_sq_color_valid_o,
    output sq_ptr_t [DISPATCH_WIDTH-1:0] top_sq_color_index_o,
    output color_t [DISPATCH_WIDTH-1:0] top_sq_color_o,

    // Commit of atomics, FENCE and SFENCE.VMA
    output logic [LQ_INDEX_WIDTH-1:0] top_lq_commit_index_o,
    input lq_info_t lq_top_commit_info_i,
    input addr_t lq_top_commit_addr_i,
    output logic [SQ_INDEX_WIDTH-1:0] top_sq_commit_index_o,
    input data_t sq_top_commit_data_i,
    output logic top_sb_barrier_valid_o,
    output sb_barrier_t top_sb_barrier_o,

    // Setter colors of checked stores
    input entry_color_t [RETIRE_WIDTH-1:0] sq_top_check_color_i,
    input rchk_setter_t [LQ_DEPTH-1:0] rchk_lq_setter_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the younger store is compared, to choose the setter color.
    input logic [STAGE_COUNT-1:0] rchk_mdp_store_set_i,
    input mdp_index_t [STAGE_COUNT-1:0] rchk_mdp_store_index_i,
    // verilator lint_on UNUSEDSIGNAL
    output color_t [LQ_DEPTH-1:0] top_lq_setter_color_o,

    // Line events
    input logic dc_top_line_gone_valid_i,
    input line_addr_t dc_top_line_gone_i,
    output rchk_line_event_t dc_rchk_line_event_o,

    // Load retire status
    input  retire_status_t lq_top_status_i,
    output retire_status_t lsu_core_retire_status_o
);

  retire_status_t retire_status_q;

  // Fan out retire
  always_comb begin
    for (int slot = 0; slot < RETIRE_WIDTH; slot++) begin
      top_lq_retire_valid_o[slot] = top_retire_valid_i[slot] & top_retire_i[slot].lq_valid;
      top_lq_retire_index_o[slot] = top_retire_i[slot].lq_index;
      top_sq_retire_valid_o[slot] = top_retire_valid_i[slot] & top_retire_i[slot].sq_valid;
      top_sq_retire_index_o[slot] = top_retire_i[slot].sq_index;
    end
  end

  // Send the colors to the queues
  always_comb begin
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      top_lq_color_valid_o[slot] = mdp_top_result_valid_i[slot] && mdp_top_result_i[slot].lq_valid;
      top_lq_color_index_o[slot] = mdp_top_result_i[slot].lq_index;
      top_lq_color_o[slot] = mdp_top_result_i[slot].color;
      top_sq_color_valid_o[slot] = mdp_top_result_valid_i[slot] && mdp_top_result_i[slot].sq_valid;
      top_sq_color_index_o[slot] = mdp_top_result_i[slot].sq_index;
      top_sq_color_o[slot] = mdp_top_result_i[slot].color;
    end
  end

  // Hand a committed atomic, FENCE or SFENCE.VMA to the store buffer
  // Nothing younger retires beside such an operation, so it sits in the last valid retire slot.
  logic commit_slot;

  function automatic logic op_commits_late(mem_op_e op);
    return (op == MEM_LR) || (op == MEM_SC) || (op == MEM_AMO) || (op == MEM_FENCE)
        || (op == MEM_SFENCE);
  endfunction

  assign commit_slot = top_retire_valid_i[1];
  assign top_lq_commit_index_o = top_retire_i[commit_slot].lq_index.index;
  assign top_sq_commit_index_o = top_retire_i[commit_slot].sq_index.index;
  assign top_sb_barrier_valid_o = top_retire_valid_i[commit_slot]
      && top_retire_i[commit_slot].lq_valid && op_commits_late(
      lq_top_commit_info_i.opcode.op
  );
  assign top_sb_barrier_o = '{
          rob_tag: lq_top_commit_info_i.rob_tag,
          opcode: lq_top_commit_info_i.opcode,
          sq_index: lq_top_commit_info_i.sq_boundary,
          mdp_index: lq_top_commit_info_i.mdp_index,
          addr: lq_top_commit_addr_i,
          data: sq_top_commit_data_i
      };

  // Blame the younger checked store when its index matches the setter. Two stores with one
  // index share a table entry, so either dispatch color serves.
  always_comb begin
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      top_lq_setter_color_o[entry] = sq_top_check_color_i[0].color;
      if (rchk_mdp_store_set_i[1] &&
          (rchk_lq_setter_i[entry].mdp_index == rchk_mdp_store_index_i[1])) begin
        top_lq_setter_color_o[entry] = sq_top_check_color_i[1].color;
      end
    end
  end

  // Mark loads to lines that are evicted or invalidated by a snoop
  assign dc_rchk_line_event_o = '{valid: dc_top_line_gone_valid_i, line_addr: dc_top_line_gone_i};

  // Register the load retire status
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_status_q <= '0;
    end else begin
      retire_status_q <= lq_top_status_i;
      // Hide a replay named while a flush arrives or is applied, because the queue state behind
      // the status still holds the discarded loads in both cycles
      if (core_lsu_flush_valid_i || top_flush_valid_i) begin
        retire_status_q.replay_valid <= 1'b0;
      end
    end
  end

  assign lsu_core_retire_status_o = retire_status_q;

endmodule
