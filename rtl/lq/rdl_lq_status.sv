// Load retire status

module rdl_lq_status
  import rdl_pkg::*;
  import rdl_lq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Queue pointers
    input lq_ptr_t head_i,
    input lq_ptr_t tail_i,
    input lq_ptr_t [LQ_DEPTH-1:0] entry_ptr_i,
    input lq_ptr_t [RETIRE_WIDTH-1:0] retire_ptr_i,
    input logic [LQ_DEPTH-1:0] entry_retiring_i,

    // Entry fields
    input lq_state_e [LQ_DEPTH-1:0] entry_state_i,
    input lq_info_t [LQ_DEPTH-1:0] entry_info_i,
    input logic [LQ_DEPTH-1:0] entry_ordered_i,
    input logic [LQ_DEPTH-1:0] entry_marked_i,
    input logic [LQ_DEPTH-1:0] entry_oldest_i,
    input byte_mask_t [LQ_DEPTH-1:0] entry_exception_i,
    input entry_color_t [LQ_DEPTH-1:0] entry_color_i,
    input color_t [LQ_DEPTH-1:0] entry_issue_color_i,
    input mdp_index_t [LQ_DEPTH-1:0] entry_setter_i,
    input color_t [LQ_DEPTH-1:0] entry_setter_color_i,

    // Predictor index of the head entry and the next one, by entry parity
    input mdp_index_t [1:0] head_mdp_index_i,

    // Store check progress and replay decision
    input sq_ptr_t sq_lq_check_ptr_i,
    input sq_ptr_t sq_lq_head_i,
    input logic [LQ_DEPTH-1:0] rchk_lq_replay_i,

    // Flush applied in this cycle
    input logic top_lq_flush_valid_i,
    input lq_ptr_t top_lq_flush_index_i,

    output retire_status_t lq_top_status_o,
    output lq_retire_train_t [RETIRE_WIDTH-1:0] lq_top_retire_train_o,
    output lq_collision_t lq_top_collision_o
);

  // A load is final once every older store has been checked. Entries that retire
  // in this cycle are left out, so a late mark cannot name a load the core has already retired.
  // An ordered load read its value after every older store address was known, so it neither
  // waits to be final nor replays on exception bits. A bit can be set by an older store that a
  // younger one overwrites and clears later. Only a mark without the oldest bit replays it.
  logic [LQ_DEPTH-1:0] entry_final;
  logic [LQ_DEPTH-1:0] entry_ordered;
  logic [LQ_DEPTH-1:0] entry_replay;
  logic [LQ_DEPTH-1:0] not_ready;
  logic [LQ_DEPTH-1:0] retire_allowed_q;
  logic [LQ_DEPTH-1:0] replay_request;

  // Compare distances from the SQ head, because the check pointer can run a full queue ahead of an
  // old load's boundary, which sq_ptr_older reads as one lap behind. The pointer falls behind the
  // head only while it waits for an atomic that has left for the store buffer.
  logic check_behind_head;
  logic [SQ_INDEX_WIDTH:0] check_distance;

  assign check_behind_head = (sq_lq_check_ptr_i.wrap == sq_lq_head_i.wrap) ?
      (sq_lq_check_ptr_i.index < sq_lq_head_i.index) : (sq_lq_check_ptr_i.index > sq_lq_head_i.index);
  assign check_distance = sq_ptr_distance(sq_lq_head_i, sq_lq_check_ptr_i);

  // Atomic, FENCE and SFENCE.VMA entries are ready once complete, because their retire is a commit
  // and their result comes from the store buffer
  logic [LQ_DEPTH-1:0] entry_commits;

  always_comb begin
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      entry_commits[entry] = lq_op_commits(entry_info_i[entry].opcode.op);
      entry_final[entry] = !check_behind_head &&
          (sq_ptr_distance(sq_lq_head_i, entry_info_i[entry].sq_boundary) <= check_distance);
      entry_ordered[entry] = (entry_state_i[entry] == LQ_PERFORMED) && entry_ordered_i[entry];
      entry_replay[entry] = entry_ordered[entry] ?
          (entry_marked_i[entry] && !entry_oldest_i[entry]) : rchk_lq_replay_i[entry];
      not_ready[entry] = (entry_state_i[entry] != LQ_EMPTY) && !entry_retiring_i[entry] &&
          !(lq_state_complete(entry_state_i[entry]) &&
          (entry_commits[entry] ||
           ((entry_final[entry] || entry_ordered[entry]) && !entry_replay[entry])));
      replay_request[entry] = (entry_state_i[entry] == LQ_PERFORMED) && !entry_retiring_i[entry] &&
          !retire_allowed_q[entry] && entry_final[entry] && entry_replay[entry];
    end
  end

  // Hold back the replay of a load that could retire in the last cycle. The core retires on the
  // registered status and its retire arrives a cycle later, so a mark in that window would
  // otherwise name a load the core has already retired.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_allowed_q <= '0;
    end else begin
      retire_allowed_q <= ~not_ready;
    end
  end

  // Oldest entry that may not retire, and oldest replay
  logic not_ready_valid;
  logic [LQ_INDEX_WIDTH-1:0] not_ready_index;
  logic replay_valid;
  logic [LQ_DEPTH-1:0] replay_onehot;
  logic [LQ_INDEX_WIDTH-1:0] replay_index;

  // Only the index is used
  // verilator lint_off UNUSEDSIGNAL
  logic [LQ_DEPTH-1:0] not_ready_onehot;
  // verilator lint_on UNUSEDSIGNAL

  rdl_lq_select #(
      .ENTRY_COUNT(LQ_DEPTH)
  ) u_not_ready_select (
      .request_i(not_ready),
      .head_index_i(head_i.index),
      .valid_o(not_ready_valid),
      .onehot_o(not_ready_onehot),
      .index_o(not_ready_index)
  );

  rdl_lq_select #(
      .ENTRY_COUNT(LQ_DEPTH)
  ) u_replay_select (
      .request_i(replay_request),
      .head_index_i(head_i.index),
      .valid_o(replay_valid),
      .onehot_o(replay_onehot),
      .index_o(replay_index)
  );

  // Load retire status
  always_comb begin
    lq_top_status_o = '0;
    lq_top_status_o.ready_index = tail_i;
    if (not_ready_valid) begin
      lq_top_status_o.ready_index = entry_ptr_i[not_ready_index];
    end
    lq_top_status_o.replay_valid   = replay_valid;
    lq_top_status_o.replay_index   = replay_valid ? entry_ptr_i[replay_index] : '0;
    lq_top_status_o.replay_rob_tag = replay_valid ? entry_info_i[replay_index].rob_tag : '0;

    // Hold the index at a flush applied in this cycle, so the port register never shows
    // entries that the flush removes
    if (top_lq_flush_valid_i && (lq_ptr_distance(
            head_i, top_lq_flush_index_i
        ) < lq_ptr_distance(
            head_i, lq_top_status_o.ready_index
        ))) begin
      lq_top_status_o.ready_index = top_lq_flush_index_i;
    end
  end

  // Name the colliding store of a replay caused by exception bits
  always_comb begin
    lq_top_collision_o = '0;
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      if (replay_onehot[entry]) begin
        lq_top_collision_o = '{
            valid: !entry_ordered_i[entry] && (entry_exception_i[entry] != '0),
            index: entry_ptr_i[entry],
            load_issue_color: entry_issue_color_i[entry],
            store_index: entry_setter_i[entry],
            store_dispatch_color: entry_setter_color_i[entry]
        };
      end
    end
  end

  // Predictor fields of the retiring entries
  always_comb begin
    for (int slot = 0; slot < RETIRE_WIDTH; slot++) begin
      lq_top_retire_train_o[slot] = '{
          mdp_index: head_mdp_index_i[retire_ptr_i[slot].index[0]],
          issue_color: entry_issue_color_i[retire_ptr_i[slot].index],
          dispatch_color: entry_color_i[retire_ptr_i[slot].index],
          ordered: entry_ordered_i[retire_ptr_i[slot].index],
          plain_load: entry_info_i[retire_ptr_i[slot].index].opcode.op == MEM_LOAD
      };
    end
  end

endmodule
