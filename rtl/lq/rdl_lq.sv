// Load queue

module rdl_lq
  import rdl_pkg::*;
  import rdl_lq_pkg::*;
  import rdl_rchk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation in dispatch order
    input logic [DISPATCH_WIDTH-1:0] top_lq_alloc_valid_i,
    input lq_info_t [DISPATCH_WIDTH-1:0] top_lq_alloc_info_i,
    output lq_ptr_t lq_top_tail_o,
    output logic [LQ_INDEX_WIDTH:0] lq_top_free_count_o,

    // Entry fields for fresh operands
    input  lq_ptr_t  [PIPE_COUNT-1:0] agu_lq_info_index_ag_i,
    output lq_info_t [PIPE_COUNT-1:0] lq_agu_info_ag_o,

    // Issue candidates, oldest first
    output logic [PIPE_COUNT-1:0] lq_agu_issue_valid_ag_o,
    output lq_issue_t [PIPE_COUNT-1:0] lq_agu_issue_ag_o,
    input logic [PIPE_COUNT-1:0] agu_lq_issue_grant_ag_i,

    // Parked fresh operands
    input logic  [PIPE_COUNT-1:0] agu_lq_park_valid_ag_i,
    input park_t [PIPE_COUNT-1:0] agu_lq_park_ag_i,

    // Pipe results
    input logic [PIPE_COUNT-1:0] agu_lq_result_valid_wb_i,
    input lq_result_t [PIPE_COUNT-1:0] agu_lq_result_wb_i,
    input logic [PIPE_COUNT-1:0] agu_lq_held_valid_wb_i,

    // Split load parts in DATA and the lanes their entries hold
    input lq_ptr_t [PIPE_COUNT-1:0] agu_lq_part_index_data_i,
    output logic [PIPE_COUNT-1:0] lq_agu_part_data_o,
    output data_t [PIPE_COUNT-1:0] lq_agu_part_lanes_data_o,

    // Predictor colors
    input logic [DISPATCH_WIDTH-1:0] top_lq_color_valid_i,
    input lq_ptr_t [DISPATCH_WIDTH-1:0] top_lq_color_index_i,
    input color_t [DISPATCH_WIDTH-1:0] top_lq_color_i,
    input logic mdp_lq_color_enable_i,
    input color_t mdp_lq_global_color_i,
    output entry_color_t [PIPE_COUNT-1:0] lq_agu_color_ag_o,
    output logic lq_agu_color_held_ag_o,

    // Eligibility and wake-up levels
    input logic sq_lq_oldest_unknown_valid_i,
    input sq_ptr_t sq_lq_oldest_unknown_i,
    input sq_ptr_t sq_lq_check_ptr_i,
    input logic [SQ_DEPTH-1:0] sq_lq_data_valid_i,
    input sq_ptr_t sq_lq_head_i,
    input logic [SB_DEPTH-1:0] sb_lq_valid_i,
    input logic [MSHR_COUNT-1:0] mshr_lq_busy_i,
    input logic tlb_lq_walk_busy_i,

    // Barriers to younger operations
    input logic sb_lq_fence_active_i,
    input logic sb_lq_wb_done_i,
    output logic lq_agu_load_barrier_valid_o,
    output lq_ptr_t lq_agu_load_barrier_o,
    output logic lq_agu_sfence_valid_o,
    output lq_ptr_t lq_agu_sfence_lq_o,
    output sq_ptr_t lq_agu_sfence_sq_o,

    // Page-crossing side table room for loads in DATA
    output logic [SIDE_INDEX_WIDTH:0] lq_agu_cross_free_o,
    output logic lq_agu_oldest_load_valid_o,
    output lq_ptr_t lq_agu_oldest_load_o,

    // Retire and flush
    input logic [RETIRE_WIDTH-1:0] top_lq_retire_valid_i,
    input lq_ptr_t [RETIRE_WIDTH-1:0] top_lq_retire_index_i,
    input logic top_lq_flush_valid_i,
    input lq_ptr_t top_lq_flush_index_i,

    // Retire check
    output rchk_load_t [LQ_DEPTH-1:0] lq_rchk_load_o,
    output data_t [LQ_DEPTH-1:0] lq_rchk_load_lanes_o,
    output ppn_t [SIDE_TABLE_DEPTH-1:0] lq_rchk_side_ppn_o,
    input byte_mask_t [LQ_DEPTH-1:0] rchk_lq_set_i,
    input byte_mask_t [LQ_DEPTH-1:0] rchk_lq_clear_i,
    input rchk_setter_t [LQ_DEPTH-1:0] rchk_lq_setter_i,
    input color_t [LQ_DEPTH-1:0] top_lq_setter_color_i,
    input logic [LQ_DEPTH-1:0] rchk_lq_mark_i,
    output byte_mask_t [LQ_DEPTH-1:0] lq_rchk_exception_o,
    output logic [LQ_DEPTH-1:0] lq_rchk_marked_o,
    output logic [LQ_DEPTH-1:0] lq_rchk_oldest_o,
    input logic [LQ_DEPTH-1:0] rchk_lq_replay_i,

    // Load retire status and predictor training
    output retire_status_t lq_top_status_o,
    output lq_retire_train_t [RETIRE_WIDTH-1:0] lq_top_retire_train_o,
    output lq_collision_t lq_top_collision_o,
    input logic top_lq_collision_take_i,
    output mdp_index_t lq_top_collision_load_index_o,

    // Entry of a committed atomic, FENCE or SFENCE.VMA
    input logic [LQ_INDEX_WIDTH-1:0] top_lq_commit_index_i,
    output lq_info_t lq_top_commit_info_o,
    output addr_t lq_top_commit_addr_o
);

  localparam int unsigned COUNT_WIDTH = LQ_INDEX_WIDTH + 1;

  // Queue pointers
  lq_ptr_t head_q;
  lq_ptr_t tail_q;
  logic retired_q;

  // Allocation base after a same-cycle flush
  lq_ptr_t alloc_base;
  lq_ptr_t [DISPATCH_WIDTH-1:0] alloc_ptr;
  logic [COUNT_WIDTH-1:0] alloc_count;
  lq_ptr_t tail_d;

  always_comb begin
    alloc_base  = top_lq_flush_valid_i ? top_lq_flush_index_i : tail_q;
    alloc_count = '0;
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      alloc_ptr[slot] = lq_ptr_add(alloc_base, alloc_count);
      alloc_count = alloc_count + COUNT_WIDTH'(top_lq_alloc_valid_i[slot]);
    end
    tail_d = lq_ptr_add(alloc_base, alloc_count);
  end

  // Retire from the head in slot order
  lq_ptr_t [RETIRE_WIDTH-1:0] retire_ptr;
  logic [COUNT_WIDTH-1:0] retire_count;
  lq_ptr_t head_d;

  always_comb begin
    retire_count = '0;
    for (int slot = 0; slot < RETIRE_WIDTH; slot++) begin
      retire_ptr[slot] = lq_ptr_add(head_q, retire_count);
      retire_count = retire_count + COUNT_WIDTH'(top_lq_retire_valid_i[slot]);
    end
    head_d = lq_ptr_add(head_q, retire_count);
  end

  // Advance head and tail
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      retired_q <= 1'b0;
    end else begin
      retired_q <= |top_lq_retire_valid_i;
      if (|top_lq_retire_valid_i) begin
        head_q <= head_d;
      end
      if (top_lq_flush_valid_i || (|top_lq_alloc_valid_i)) begin
        tail_q <= tail_d;
      end
    end
  end

  assign lq_top_tail_o = tail_q;
  assign lq_top_free_count_o = COUNT_WIDTH'(LQ_DEPTH) - lq_ptr_distance(head_q, tail_q);

  // Entry pointers take their wrap bit from the head
  lq_ptr_t [LQ_DEPTH-1:0] entry_ptr;

  always_comb begin
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      entry_ptr[entry] = lq_entry_pointer(LQ_INDEX_WIDTH'(entry), head_q);
    end
  end

  // Entries dropped by a flush lie in [flush index, tail)
  logic [LQ_DEPTH-1:0] flush_drop;

  always_comb begin
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      logic at_or_after_flush;
      logic before_tail;
      at_or_after_flush = LQ_INDEX_WIDTH'(entry) >= top_lq_flush_index_i.index;
      before_tail = LQ_INDEX_WIDTH'(entry) < tail_q.index;
      if (top_lq_flush_index_i.wrap == tail_q.wrap) begin
        flush_drop[entry] = top_lq_flush_valid_i & at_or_after_flush & before_tail;
      end else begin
        flush_drop[entry] = top_lq_flush_valid_i & (at_or_after_flush | before_tail);
      end
    end
  end

  // Packed views of the entry fields
  lq_state_e [LQ_DEPTH-1:0] entry_state;
  lq_info_t [LQ_DEPTH-1:0] entry_info;
  addr_t [LQ_DEPTH-1:0] entry_addr;
  logic [LQ_DEPTH-1:0] entry_addr_fault;
  logic [LQ_DEPTH-1:0] entry_translated;
  entry_color_t [LQ_DEPTH-1:0] entry_color;
  logic [LQ_DEPTH-1:0] entry_ordered;
  logic [LQ_DEPTH-1:0] entry_marked;
  logic [LQ_DEPTH-1:0] entry_oldest;
  byte_mask_t [LQ_DEPTH-1:0] entry_exception;
  color_t [LQ_DEPTH-1:0] entry_issue_color;
  mdp_index_t [LQ_DEPTH-1:0] entry_setter;
  color_t [LQ_DEPTH-1:0] entry_setter_color;
  logic [LQ_DEPTH-1:0] entry_part;
  lq_part_t [LQ_DEPTH-1:0] entry_replay_part;
  logic [LQ_DEPTH-1:0] entry_retiring;

  // Eligibility and replay candidates
  logic [LQ_DEPTH-1:0] entry_stores_known;
  logic [LQ_DEPTH-1:0] entry_color_low;
  logic [LQ_DEPTH-1:0] entry_eligible;
  logic [LQ_DEPTH-1:0] entry_held;
  logic [PIPE_COUNT-1:0][LQ_DEPTH-1:0] candidate_onehot;

  rdl_lq_issue u_issue (
      .head_index_i(head_q.index),
      .entry_ptr_i(entry_ptr),
      .entry_state_i(entry_state),
      .entry_info_i(entry_info),
      .entry_addr_i(entry_addr),
      .entry_addr_fault_i(entry_addr_fault),
      .entry_translated_i(entry_translated),
      .entry_color_i(entry_color),
      .entry_part_i(entry_replay_part),
      .sq_lq_oldest_unknown_valid_i(sq_lq_oldest_unknown_valid_i),
      .sq_lq_oldest_unknown_i(sq_lq_oldest_unknown_i),
      .mdp_lq_color_enable_i(mdp_lq_color_enable_i),
      .mdp_lq_global_color_i(mdp_lq_global_color_i),
      .sb_lq_fence_active_i(sb_lq_fence_active_i),
      .load_barrier_valid_i(lq_agu_load_barrier_valid_o),
      .load_barrier_i(lq_agu_load_barrier_o),
      .sfence_valid_i(lq_agu_sfence_valid_o),
      .sfence_i(lq_agu_sfence_lq_o),
      .entry_stores_known_o(entry_stores_known),
      .entry_held_o(entry_held),
      .entry_color_low_o(entry_color_low),
      .entry_eligible_o(entry_eligible),
      .lq_agu_color_held_ag_o(lq_agu_color_held_ag_o),
      .lq_agu_issue_valid_ag_o(lq_agu_issue_valid_ag_o),
      .lq_agu_issue_ag_o(lq_agu_issue_ag_o),
      .candidate_onehot_o(candidate_onehot),
      .agu_lq_info_index_ag_i(agu_lq_info_index_ag_i),
      .lq_agu_info_ag_o(lq_agu_info_ag_o),
      .lq_agu_color_ag_o(lq_agu_color_ag_o)
  );

  // Take a side table entry for each page-crossing load performed at WB, and for each split
  // load part performed alone, whose page number the entry then holds
  // DATA lets such a load finish only when the table has room for it, and the last free entry
  // goes only to the oldest load-class entry.
  logic [LQ_DEPTH-1:0] entry_leave;
  logic [LQ_DEPTH-1:0] part_fault;
  logic [LQ_DEPTH-1:0] load_class_stay;
  logic [PIPE_COUNT-1:0] cross_take;
  logic [PIPE_COUNT-1:0][LQ_INDEX_WIDTH-1:0] cross_take_index;
  ppn_t [PIPE_COUNT-1:0] cross_take_ppn;
  logic [SIDE_TABLE_DEPTH-1:0] side_valid;
  logic [SIDE_TABLE_DEPTH-1:0][LQ_INDEX_WIDTH-1:0] side_owner;
  logic [SIDE_INDEX_WIDTH:0] side_free;
  // Checked by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic side_take_dropped;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      cross_take_index[pipe] = agu_lq_result_wb_i[pipe].index.index;
      cross_take_ppn[pipe] = agu_lq_result_wb_i[pipe].second_ppn;
      cross_take[pipe] = agu_lq_result_valid_wb_i[pipe] && !agu_lq_result_wb_i[pipe].exception &&
          (entry_info[cross_take_index[pipe]].opcode.op == MEM_LOAD) &&
          ((agu_lq_result_wb_i[pipe].performed && !entry_part[cross_take_index[pipe]] &&
            lq_crosses_page(
        entry_info[cross_take_index[pipe]].opcode.size,
        agu_lq_result_wb_i[pipe].addr[PAGE_OFFSET_WIDTH-1:0]
      )) || (agu_lq_result_wb_i[pipe].part.valid && !agu_lq_result_wb_i[pipe].performed)) &&
          (entry_state[cross_take_index[pipe]] != LQ_EMPTY) && !entry_leave[cross_take_index[pipe]];
    end
  end

  // A part that faults discards the performed part, and with it the side table entry
  rdl_lq_cross u_cross (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .entry_leave_i(entry_leave | part_fault),
      .take_valid_i(cross_take),
      .take_index_i(cross_take_index),
      .take_ppn_i(cross_take_ppn),
      .head_next_i(head_d),
      .load_class_stay_i(load_class_stay),
      .alloc_valid_i(top_lq_alloc_valid_i),
      .alloc_ptr_i(alloc_ptr),
      .alloc_info_i(top_lq_alloc_info_i),
      .valid_o(side_valid),
      .owner_o(side_owner),
      .ppn_o(lq_rchk_side_ppn_o),
      .free_after_take_o(side_free),
      .oldest_load_valid_o(lq_agu_oldest_load_valid_o),
      .oldest_load_o(lq_agu_oldest_load_o),
      .take_dropped_o(side_take_dropped)
  );

  assign lq_agu_cross_free_o = side_free;

  // Release a side table wait when the table has room for the entry
  logic [LQ_DEPTH-1:0] side_room;

  always_comb begin
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      side_room[entry] = (side_free >= (SIDE_INDEX_WIDTH + 1)'(2)) ||
          ((side_free != '0) && lq_agu_oldest_load_valid_o &&
           (lq_agu_oldest_load_o == entry_ptr[entry]));
    end
  end

  // Barrier entries and atomics between commit and writeback
  logic [LQ_DEPTH-1:0] entry_atomic_retiring;
  logic [LQ_DEPTH-1:0] fence_stay;
  logic [LQ_DEPTH-1:0] sfence_stay;
  sq_ptr_t [LQ_DEPTH-1:0] entry_boundary;
  logic atomic_pending;

  rdl_lq_barrier u_barrier (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .head_next_i(head_d),
      .fence_stay_i(fence_stay),
      .sfence_stay_i(sfence_stay),
      .boundary_i(entry_boundary),
      .alloc_valid_i(top_lq_alloc_valid_i),
      .alloc_ptr_i(alloc_ptr),
      .alloc_info_i(top_lq_alloc_info_i),
      .atomic_commit_i(|entry_atomic_retiring),
      .sb_lq_wb_done_i(sb_lq_wb_done_i),
      .load_barrier_valid_o(lq_agu_load_barrier_valid_o),
      .load_barrier_o(lq_agu_load_barrier_o),
      .sfence_valid_o(lq_agu_sfence_valid_o),
      .sfence_lq_o(lq_agu_sfence_lq_o),
      .sfence_sq_o(lq_agu_sfence_sq_o),
      .atomic_pending_o(atomic_pending)
  );

  // Entry fields and their update
  rdl_lq_entries u_entries (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .head_index_i(head_q.index),
      .retired_i(retired_q),
      .top_lq_alloc_valid_i(top_lq_alloc_valid_i),
      .alloc_ptr_i(alloc_ptr),
      .top_lq_alloc_info_i(top_lq_alloc_info_i),
      .top_lq_retire_valid_i(top_lq_retire_valid_i),
      .retire_ptr_i(retire_ptr),
      .flush_drop_i(flush_drop),
      .agu_lq_issue_grant_ag_i(agu_lq_issue_grant_ag_i),
      .candidate_onehot_i(candidate_onehot),
      .agu_lq_park_valid_ag_i(agu_lq_park_valid_ag_i),
      .agu_lq_park_ag_i(agu_lq_park_ag_i),
      .agu_lq_result_valid_wb_i(agu_lq_result_valid_wb_i),
      .agu_lq_result_wb_i(agu_lq_result_wb_i),
      .agu_lq_held_valid_wb_i(agu_lq_held_valid_wb_i),
      .agu_lq_part_index_data_i(agu_lq_part_index_data_i),
      .lq_agu_part_data_o(lq_agu_part_data_o),
      .lq_agu_part_lanes_data_o(lq_agu_part_lanes_data_o),
      .top_lq_color_valid_i(top_lq_color_valid_i),
      .top_lq_color_index_i(top_lq_color_index_i),
      .top_lq_color_i(top_lq_color_i),
      .mdp_lq_color_enable_i(mdp_lq_color_enable_i),
      .sq_lq_data_valid_i(sq_lq_data_valid_i),
      .sq_lq_head_i(sq_lq_head_i),
      .sb_lq_valid_i(sb_lq_valid_i),
      .mshr_lq_busy_i(mshr_lq_busy_i),
      .tlb_lq_walk_busy_i(tlb_lq_walk_busy_i),
      .entry_stores_known_i(entry_stores_known),
      .entry_held_i(entry_held),
      .entry_color_low_i(entry_color_low),
      .entry_eligible_i(entry_eligible),
      .side_room_i(side_room),
      .atomic_pending_i(atomic_pending),
      .side_valid_i(side_valid),
      .side_owner_i(side_owner),
      .lq_rchk_load_o(lq_rchk_load_o),
      .lq_rchk_load_lanes_o(lq_rchk_load_lanes_o),
      .rchk_lq_set_i(rchk_lq_set_i),
      .rchk_lq_clear_i(rchk_lq_clear_i),
      .rchk_lq_setter_i(rchk_lq_setter_i),
      .top_lq_setter_color_i(top_lq_setter_color_i),
      .rchk_lq_mark_i(rchk_lq_mark_i),
      .lq_rchk_exception_o(lq_rchk_exception_o),
      .lq_rchk_marked_o(lq_rchk_marked_o),
      .lq_rchk_oldest_o(lq_rchk_oldest_o),
      .entry_state_o(entry_state),
      .entry_info_o(entry_info),
      .entry_addr_o(entry_addr),
      .entry_addr_fault_o(entry_addr_fault),
      .entry_translated_o(entry_translated),
      .entry_color_o(entry_color),
      .entry_ordered_o(entry_ordered),
      .entry_marked_o(entry_marked),
      .entry_oldest_o(entry_oldest),
      .entry_exception_o(entry_exception),
      .entry_issue_color_o(entry_issue_color),
      .entry_setter_o(entry_setter),
      .entry_setter_color_o(entry_setter_color),
      .entry_part_o(entry_part),
      .entry_replay_part_o(entry_replay_part),
      .entry_retiring_o(entry_retiring),
      .entry_leave_o(entry_leave),
      .part_fault_o(part_fault),
      .entry_atomic_retiring_o(entry_atomic_retiring),
      .fence_stay_o(fence_stay),
      .sfence_stay_o(sfence_stay),
      .load_class_stay_o(load_class_stay),
      .entry_boundary_o(entry_boundary)
  );

  // Predictor index of each entry, in register files written at allocation
  // One copy is read at the next head, for the retiring and committed entries, which are the head
  // and the one after it. The other is read at the collision that the predictor takes, and its
  // output stands in for the index register of that collision.
  localparam int unsigned FIELD_FLOP_LIMIT_BITS = 64;

  logic [DISPATCH_WIDTH-1:0][LQ_INDEX_WIDTH-1:0] alloc_index;
  mdp_index_t [DISPATCH_WIDTH-1:0] alloc_mdp_index;
  mdp_index_t [1:0] head_mdp_index;
  mdp_index_t [1:0] collision_mdp_index;
  logic collision_parity_q;

  always_comb begin
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      alloc_index[slot] = alloc_ptr[slot].index;
      alloc_mdp_index[slot] = top_lq_alloc_info_i[slot].mdp_index;
    end
  end

  rdl_rf_pair #(
      .DEPTH(LQ_DEPTH),
      .WIDTH(MDP_INDEX_WIDTH),
      .WRITE_COUNT(DISPATCH_WIDTH),
      .FLOP_LIMIT_BITS(FIELD_FLOP_LIMIT_BITS),
      .WRITE_BYPASS(1'b1)
  ) u_head_mdp_index (
      .clk_i(clk_i),
      .write_valid_i(top_lq_alloc_valid_i),
      .write_index_i(alloc_index),
      .write_data_i(alloc_mdp_index),
      .read_enable_i(1'b1),
      .read_index_i(head_d.index),
      .read_data_o(head_mdp_index)
  );

  rdl_rf_pair #(
      .DEPTH(LQ_DEPTH),
      .WIDTH(MDP_INDEX_WIDTH),
      .WRITE_COUNT(DISPATCH_WIDTH),
      .FLOP_LIMIT_BITS(FIELD_FLOP_LIMIT_BITS)
  ) u_collision_mdp_index (
      .clk_i(clk_i),
      .write_valid_i(top_lq_alloc_valid_i),
      .write_index_i(alloc_index),
      .write_data_i(alloc_mdp_index),
      .read_enable_i(top_lq_collision_take_i),
      .read_index_i(lq_top_collision_o.index.index),
      .read_data_o(collision_mdp_index)
  );

  always_ff @(posedge clk_i) begin
    if (top_lq_collision_take_i) begin
      collision_parity_q <= lq_top_collision_o.index.index[0];
    end
  end

  assign lq_top_collision_load_index_o = collision_mdp_index[collision_parity_q];

  // Load retire status and predictor fields
  rdl_lq_status u_status (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .head_i(head_q),
      .tail_i(tail_q),
      .entry_ptr_i(entry_ptr),
      .retire_ptr_i(retire_ptr),
      .entry_retiring_i(entry_retiring),
      .entry_state_i(entry_state),
      .entry_info_i(entry_info),
      .entry_ordered_i(entry_ordered),
      .entry_marked_i(entry_marked),
      .entry_oldest_i(entry_oldest),
      .entry_exception_i(entry_exception),
      .entry_color_i(entry_color),
      .entry_issue_color_i(entry_issue_color),
      .entry_setter_i(entry_setter),
      .entry_setter_color_i(entry_setter_color),
      .head_mdp_index_i(head_mdp_index),
      .sq_lq_check_ptr_i(sq_lq_check_ptr_i),
      .sq_lq_head_i(sq_lq_head_i),
      .rchk_lq_replay_i(rchk_lq_replay_i),
      .top_lq_flush_valid_i(top_lq_flush_valid_i),
      .top_lq_flush_index_i(top_lq_flush_index_i),
      .lq_top_status_o(lq_top_status_o),
      .lq_top_retire_train_o(lq_top_retire_train_o),
      .lq_top_collision_o(lq_top_collision_o)
  );

  // Read the committed entry for the store buffer
  // The committed entry is the head or the one after it, whose index comes from the head pair.
  always_comb begin
    lq_top_commit_info_o = entry_info[top_lq_commit_index_i];
    lq_top_commit_info_o.mdp_index = head_mdp_index[top_lq_commit_index_i[0]];
  end
  assign lq_top_commit_addr_o = entry_addr[top_lq_commit_index_i];

  // Retire indices are checked by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{top_lq_retire_index_i};
  // verilator lint_on UNUSEDSIGNAL

endmodule
