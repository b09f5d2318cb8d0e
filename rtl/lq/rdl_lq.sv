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

  // Entry array
  lq_state_e entry_state_q[LQ_DEPTH];
  lq_kept_info_t entry_info_q[LQ_DEPTH];
  addr_t entry_addr_q[LQ_DEPTH];
  logic entry_addr_fault_q[LQ_DEPTH];
  logic entry_translated_q[LQ_DEPTH];
  data_t entry_outcome_q[LQ_DEPTH];
  wait_t entry_wait[LQ_DEPTH];

  // Split load with one part performed, and whether that part is the second
  logic entry_part_q[LQ_DEPTH];
  logic entry_part_second_q[LQ_DEPTH];

  // Retire check and predictor fields
  entry_color_t entry_color_q[LQ_DEPTH];
  byte_mask_t entry_exception_q[LQ_DEPTH];
  logic entry_marked_q[LQ_DEPTH];
  logic entry_oldest_q[LQ_DEPTH];
  logic entry_ordered_q[LQ_DEPTH];
  color_t entry_issue_color_q[LQ_DEPTH];
  mdp_index_t entry_setter_q[LQ_DEPTH];
  color_t entry_setter_color_q[LQ_DEPTH];
  logic [LQ_DEPTH-1:0] entry_retiring;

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

  // Packed views of the entry fields for the select and status logic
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

  always_comb begin
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      entry_state[entry] = entry_state_q[entry];
      entry_info[entry] = lq_read_info(entry_info_q[entry]);
      entry_addr[entry] = entry_addr_q[entry];
      entry_addr_fault[entry] = entry_addr_fault_q[entry];
      entry_translated[entry] = entry_translated_q[entry];
      entry_color[entry] = entry_color_q[entry];
      entry_ordered[entry] = entry_ordered_q[entry];
      entry_marked[entry] = entry_marked_q[entry];
      entry_oldest[entry] = entry_oldest_q[entry];
      entry_exception[entry] = entry_exception_q[entry];
      entry_issue_color[entry] = entry_issue_color_q[entry];
      entry_setter[entry] = entry_setter_q[entry];
      entry_setter_color[entry] = entry_setter_color_q[entry];
      entry_part[entry] = entry_part_q[entry];
      entry_replay_part[entry] = '{
          valid: entry_part_q[entry],
          second: entry_part_q[entry] && !entry_part_second_q[entry]
      };
    end
  end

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

  // Wait release levels, less the eligibility term which each entry adds
  function automatic logic wait_released(wait_t wait_on);
    sq_ptr_t store;
    logic store_data_valid;
    store = sq_ptr_t'(wait_on.id[SQ_INDEX_WIDTH:0]);
    store_data_valid = (store.index < SQ_INDEX_WIDTH'(SQ_DEPTH)) && sq_lq_data_valid_i[store.index];
    case (wait_on.kind)
      WAIT_FILL: return !mshr_lq_busy_i[wait_on.id[MSHR_ID_WIDTH-1:0]];
      WAIT_MSHR_FREE: return !(&mshr_lq_busy_i);
      WAIT_STORE_DATA: return store_data_valid || sq_ptr_older(store, sq_lq_head_i);
      WAIT_SQ_LEAVE: return sq_ptr_older(store, sq_lq_head_i);
      WAIT_SB_DRAIN: return !sb_lq_valid_i[wait_on.id[SB_INDEX_WIDTH-1:0]];
      WAIT_WALK: return !tlb_lq_walk_busy_i;
      WAIT_ELIGIBLE, WAIT_SIDE_TABLE: return 1'b0;
      // Events with no wake-up input in this release are retried at once
      default: return 1'b1;
    endcase
  endfunction

  // Release of the waits arriving with this cycle's results
  logic [PIPE_COUNT-1:0] result_released;
  logic [PIPE_COUNT-1:0] result_waits_eligible;
  logic [PIPE_COUNT-1:0] result_waits_side;

  always_comb begin
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      result_released[pipe] = wait_released(agu_lq_result_wb_i[pipe].wait_on);
      result_waits_eligible[pipe] = (agu_lq_result_wb_i[pipe].wait_on.kind == WAIT_ELIGIBLE);
      result_waits_side[pipe] = (agu_lq_result_wb_i[pipe].wait_on.kind == WAIT_SIDE_TABLE);
    end
  end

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
          (entry_info_q[cross_take_index[pipe]].opcode.op == MEM_LOAD) &&
          ((agu_lq_result_wb_i[pipe].performed && !entry_part[cross_take_index[pipe]] &&
            lq_crosses_page(
        entry_info_q[cross_take_index[pipe]].opcode.size,
        agu_lq_result_wb_i[pipe].addr[PAGE_OFFSET_WIDTH-1:0]
      )) || (agu_lq_result_wb_i[pipe].part.valid && !agu_lq_result_wb_i[pipe].performed)) &&
          (entry_state_q[cross_take_index[pipe]] != LQ_EMPTY) &&
          !entry_leave[cross_take_index[pipe]];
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

  // The outcome field holds the loaded lanes of a performed load and the wait of any other
  // result. Only a waiting entry reads the wait, and the retire check reads the lanes of
  // performed entries only. A split load with one part performed keeps that part's lanes and
  // packs its wait into lane 0 after a first part, or lane 7 after a second part, which that
  // part never uses.
  always_comb begin
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      if (entry_part_q[entry]) begin
        entry_wait[entry] = lq_part_wait_unpack(entry_part_second_q[entry] ?
            entry_outcome_q[entry][XLEN-1-:8] : entry_outcome_q[entry][7:0]);
      end else begin
        entry_wait[entry] = wait_t'(entry_outcome_q[entry][$bits(wait_t)-1:0]);
      end
    end
  end

  // Lanes of the performed part for the part that replays alone
  always_comb begin
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      lq_agu_part_data_o[pipe] = entry_part_q[agu_lq_part_index_data_i[pipe].index];
      lq_agu_part_lanes_data_o[pipe] = entry_outcome_q[agu_lq_part_index_data_i[pipe].index];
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

  // Byte masks of both parts, from the size and the address
  byte_mask_t  [LQ_DEPTH-1:0] entry_byte_mask;
  byte_mask_t  [LQ_DEPTH-1:0] entry_second_mask;
  side_index_t [LQ_DEPTH-1:0] entry_side;

  function automatic data_t expand_lanes(byte_mask_t mask);
    data_t lanes;
    for (int lane = 0; lane < DW_BYTES; lane++) begin
      lanes[lane*8+:8] = {8{mask[lane]}};
    end
    return lanes;
  endfunction

  // Per-entry update
  for (genvar entry = 0; entry < LQ_DEPTH; entry++) begin : g_entry
    logic [DISPATCH_WIDTH-1:0] alloc_hit;
    logic [RETIRE_WIDTH-1:0] retire_hit;
    logic [PIPE_COUNT-1:0] park_hit;
    logic [PIPE_COUNT-1:0] result_hit;
    logic [PIPE_COUNT-1:0] held_hit;
    logic [PIPE_COUNT-1:0] grant_hit;
    logic [DISPATCH_WIDTH-1:0] color_hit;
    color_t color_value;
    lq_info_t alloc_info;
    // Wrap bits of the pipe indices are checked by the bound checker only. The byte mask of a
    // result follows from the size and address, which the checker also asserts.
    // verilator lint_off UNUSEDSIGNAL
    park_t park;
    lq_result_t result;
    lq_result_t held;
    // verilator lint_on UNUSEDSIGNAL
    logic part_result;
    logic split_result;
    logic result_reads;
    data_t side_lanes;
    logic [7:0] packed_wait;
    logic held_released;
    logic release_level;
    logic entry_live;
    logic entry_atomic;
    logic entry_commits;
    lq_state_e state_d;
    logic entry_stays;

    // Decode requests aimed at this entry
    always_comb begin
      alloc_info = top_lq_alloc_info_i[0];
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        alloc_hit[slot] = top_lq_alloc_valid_i[slot] &&
            (alloc_ptr[slot].index == LQ_INDEX_WIDTH'(entry));
        if (alloc_hit[slot]) begin
          alloc_info = top_lq_alloc_info_i[slot];
        end
      end
      for (int slot = 0; slot < RETIRE_WIDTH; slot++) begin
        retire_hit[slot] = top_lq_retire_valid_i[slot] &&
            (retire_ptr[slot].index == LQ_INDEX_WIDTH'(entry));
      end
      color_value = top_lq_color_i[0];
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        color_hit[slot] = top_lq_color_valid_i[slot] &&
            (top_lq_color_index_i[slot].index == LQ_INDEX_WIDTH'(entry));
        if (color_hit[slot]) begin
          color_value = top_lq_color_i[slot];
        end
      end
      park   = agu_lq_park_ag_i[0];
      result = agu_lq_result_wb_i[0];
      held   = agu_lq_result_wb_i[0];
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        park_hit[pipe] = agu_lq_park_valid_ag_i[pipe] &&
            (agu_lq_park_ag_i[pipe].index[LQ_INDEX_WIDTH-1:0] == LQ_INDEX_WIDTH'(entry));
        result_hit[pipe] = agu_lq_result_valid_wb_i[pipe] &&
            (agu_lq_result_wb_i[pipe].index.index == LQ_INDEX_WIDTH'(entry));
        held_hit[pipe] = agu_lq_held_valid_wb_i[pipe] &&
            (agu_lq_result_wb_i[pipe].index.index == LQ_INDEX_WIDTH'(entry));
        grant_hit[pipe] = agu_lq_issue_grant_ag_i[pipe] && candidate_onehot[pipe][entry];
        if (held_hit[pipe]) begin
          held = agu_lq_result_wb_i[pipe];
        end
        if (park_hit[pipe]) begin
          park = agu_lq_park_ag_i[pipe];
        end
        if (result_hit[pipe]) begin
          result = agu_lq_result_wb_i[pipe];
        end
      end
    end

    // Check the wait being written as well as the one held
    always_comb begin
      held_released = wait_released(entry_wait[entry]) ||
          ((entry_wait[entry].kind == WAIT_ELIGIBLE) && entry_eligible[entry]) ||
          ((entry_wait[entry].kind == WAIT_SIDE_TABLE) && side_room[entry]);
      release_level = held_released;
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        if (result_hit[pipe]) begin
          release_level = result_released[pipe] || (result_waits_side[pipe] && side_room[entry]) ||
              (result_waits_eligible[pipe] && !entry_held[entry] && (entry_atomic ||
              entry_stores_known[entry] || (mdp_lq_color_enable_i && entry_color_low[entry])));
        end
      end
    end

    assign entry_live = (entry_state_q[entry] != LQ_EMPTY);
    assign entry_atomic = lq_op_atomic(entry_info_q[entry].opcode.op);
    assign entry_commits = lq_op_commits(entry_info_q[entry].opcode.op);
    assign entry_retiring[entry] = |retire_hit;
    assign entry_leave[entry] = (|retire_hit) || flush_drop[entry];
    assign entry_atomic_retiring[entry] = entry_atomic && (|retire_hit);

    // Tell a part performed alone from a lone part's result and from a whole split load
    // Both parts of a split result were read, the first two cycles before the result, so the
    // oldest bit also needs the head to have stayed in the last cycle.
    assign part_result = (|result_hit) && result.part.valid && !result.performed &&
        !result.exception;
    assign split_result = !entry_part_q[entry] && (split_second_mask(
        entry_info_q[entry].opcode.size, result.addr[DW_OFFSET_WIDTH-1:0]
    ) != '0);
    assign result_reads = (|result_hit) && (result.performed || part_result);
    assign part_fault[entry] = (|result_hit) && result.exception && entry_part_q[entry];
    assign packed_wait = lq_part_wait_pack(result.wait_on);
    assign side_lanes = entry_outcome_q[entry] & expand_lanes(
        entry_part_second_q[entry] ? entry_second_mask[entry] : entry_byte_mask[entry]
    );

    // Next state: allocation, then flush and retire, then pipe events
    // A FENCE has no operand, so it waits for its commit at once. An SFENCE.VMA waits once its
    // address is parked or has passed a pipe, and an atomic once it has translated.
    always_comb begin
      state_d = entry_state_q[entry];
      if (|alloc_hit) begin
        state_d = (alloc_info.opcode.op == MEM_FENCE) ? LQ_COMMIT_WAIT : LQ_ADDR_WAIT;
      end else if (flush_drop[entry] || (|retire_hit)) begin
        state_d = LQ_EMPTY;
      end else if (entry_live) begin
        if (|result_hit) begin
          if (result.exception) begin
            state_d = LQ_FAULTED;
          end else if (result.performed) begin
            state_d = entry_commits ? LQ_COMMIT_WAIT : LQ_PERFORMED;
          end else begin
            state_d = release_level ? LQ_READY : LQ_WAITING;
          end
        end else if (|park_hit) begin
          state_d = (entry_info_q[entry].opcode.op == MEM_SFENCE) ? LQ_COMMIT_WAIT : LQ_READY;
        end else if (|grant_hit) begin
          state_d = LQ_IN_FLIGHT;
        end else if ((entry_state_q[entry] == LQ_WAITING) && release_level) begin
          state_d = LQ_READY;
        end
      end
    end

    // Update control fields
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_state_q[entry] <= LQ_EMPTY;
        entry_color_q[entry] <= '0;
        entry_exception_q[entry] <= '0;
        entry_marked_q[entry] <= 1'b0;
        entry_ordered_q[entry] <= 1'b0;
        entry_part_q[entry] <= 1'b0;
      end else begin
        if (state_d != entry_state_q[entry]) begin
          entry_state_q[entry] <= state_d;
        end
        if (|alloc_hit) begin
          entry_color_q[entry] <= '0;
        end else if (|color_hit) begin
          entry_color_q[entry] <= '{valid: 1'b1, color: color_value};
        end
        if (|alloc_hit) begin
          entry_exception_q[entry] <= '0;
        end else if ((rchk_lq_set_i[entry] | rchk_lq_clear_i[entry]) != '0) begin
          entry_exception_q[entry] <= (entry_exception_q[entry] & ~rchk_lq_clear_i[entry]) |
              rchk_lq_set_i[entry];
        end
        if (|alloc_hit) begin
          entry_marked_q[entry] <= 1'b0;
        end else if (rchk_lq_mark_i[entry] || (result_reads && result.marked && !entry_commits)) begin
          entry_marked_q[entry] <= 1'b1;
        end
        // Keep the ordered bit of a performed part while the other part waits
        if (|alloc_hit) begin
          entry_ordered_q[entry] <= 1'b0;
        end else if ((|result_hit) && !(entry_part_q[entry] && !result.performed)) begin
          entry_ordered_q[entry] <= result_reads && result.ordered && !entry_commits &&
              (!entry_part_q[entry] || entry_ordered_q[entry]);
        end
        if ((|alloc_hit) || entry_leave[entry]) begin
          entry_part_q[entry] <= 1'b0;
        end else if (|result_hit) begin
          entry_part_q[entry] <= !result.exception && (entry_part_q[entry] || part_result);
        end
      end
    end

    // Report the barriers this entry still holds in the next cycle
    // An allocated entry was empty or is flushed now, so allocation need not be decoded here.
    assign entry_stays = entry_live && !flush_drop[entry] && !(|retire_hit);
    assign fence_stay[entry] = entry_stays && lq_fence_orders(entry_info_q[entry].opcode);
    assign sfence_stay[entry] = entry_stays && (entry_info_q[entry].opcode.op == MEM_SFENCE);
    assign load_class_stay[entry] = entry_stays &&
        (entry_info_q[entry].opcode.op inside {MEM_LOAD, MEM_LR, MEM_AMO});
    assign entry_boundary[entry] = entry_info_q[entry].sq_boundary;

    // Update data fields
    always_ff @(posedge clk_i) begin
      if (|alloc_hit) begin
        entry_info_q[entry] <= lq_keep_info(alloc_info);
      end
      if (|alloc_hit) begin
        entry_addr_fault_q[entry] <= 1'b0;
      end else if (|park_hit) begin
        entry_addr_fault_q[entry] <= park.addr_fault;
      end
      // A second part performed alone keeps the first part's VA, which its held first part wrote
      if ((|result_hit) && !(part_result && result.part.second)) begin
        entry_addr_q[entry] <= result.addr;
      end else if (|held_hit) begin
        entry_addr_q[entry] <= held.addr;
      end else if (|park_hit) begin
        entry_addr_q[entry] <= park.addr;
      end
      if (|alloc_hit) begin
        entry_translated_q[entry] <= 1'b0;
      end else if ((|result_hit) && !(part_result && result.part.second)) begin
        entry_translated_q[entry] <= result.translated;
      end else if (|held_hit) begin
        entry_translated_q[entry] <= held.translated;
      end else if (|park_hit) begin
        entry_translated_q[entry] <= 1'b0;
      end

      // Write the lanes and the wait, keeping the lanes of a part performed alone
      if (part_result) begin
        entry_outcome_q[entry] <= result.part.second ? {packed_wait, result.lanes[XLEN-9:0]} :
            {entry_outcome_q[entry][XLEN-1:8], packed_wait};
      end else if ((|result_hit) && entry_part_q[entry] && result.performed) begin
        entry_outcome_q[entry] <= result.lanes | side_lanes;
      end else if ((|result_hit) && entry_part_q[entry]) begin
        entry_outcome_q[entry] <= entry_part_second_q[entry] ?
            {packed_wait, entry_outcome_q[entry][XLEN-9:0]} :
            {entry_outcome_q[entry][XLEN-1:8], packed_wait};
      end else if (|result_hit) begin
        entry_outcome_q[entry] <= result.performed ? result.lanes : data_t'(result.wait_on);
      end else if (|held_hit) begin
        entry_outcome_q[entry] <= held.lanes;
      end
      if (part_result) begin
        entry_part_second_q[entry] <= result.part.second;
      end

      // Set the oldest bit only if it held when the first part was read
      if (result_reads) begin
        entry_oldest_q[entry] <= (head_q.index == LQ_INDEX_WIDTH'(entry)) && !atomic_pending &&
            !(split_result && retired_q) && (!entry_part_q[entry] || entry_oldest_q[entry]);
        entry_issue_color_q[entry] <= result.issue_color;
      end
      if (rchk_lq_setter_i[entry].valid) begin
        entry_setter_q[entry] <= rchk_lq_setter_i[entry].mdp_index;
        entry_setter_color_q[entry] <= top_lq_setter_color_i[entry];
      end
    end
  end

  // Present performed loads and performed parts to the retire check
  // Both masks follow from the size and the address, and a page-crossing load names the side
  // table entry it owns. A split load with a part performed alone shows that part's mask, and
  // names the side table entry that holds its page number.
  logic [LQ_DEPTH-1:0] entry_first_done;
  logic [LQ_DEPTH-1:0] entry_second_done;

  always_comb begin
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      entry_byte_mask[entry] =
          size_byte_mask(entry_info_q[entry].opcode.size, entry_addr_q[entry][DW_OFFSET_WIDTH-1:0]);
      entry_second_mask[entry] = split_second_mask(entry_info_q[entry].opcode.size,
                                                   entry_addr_q[entry][DW_OFFSET_WIDTH-1:0]);
      entry_side[entry] = '0;
      for (int k = 0; k < SIDE_TABLE_DEPTH; k++) begin
        if (side_valid[k] && (side_owner[k] == LQ_INDEX_WIDTH'(entry))) begin
          entry_side[entry] = side_index_t'(k);
        end
      end
      entry_first_done[entry] = (entry_state_q[entry] == LQ_PERFORMED) ||
          (entry_part_q[entry] && !entry_part_second_q[entry]);
      entry_second_done[entry] = (entry_state_q[entry] == LQ_PERFORMED) ||
          (entry_part_q[entry] && entry_part_second_q[entry]);
      lq_rchk_load_o[entry] = '{
          performed: (entry_state_q[entry] == LQ_PERFORMED) || entry_part_q[entry],
          sq_boundary: entry_info_q[entry].sq_boundary,
          dw_addr: entry_addr_q[entry][PADDR_WIDTH-1:DW_OFFSET_WIDTH],
          second_mask: entry_second_done[entry] ? entry_second_mask[entry] : '0,
          page_cross:
          !
          entry_part_q[entry]
          &&
          lq_crosses_page
          (
            entry_info_q[entry].opcode.size, entry_addr_q[entry][PAGE_OFFSET_WIDTH-1:0]
          ),
          side: entry_side[entry],
          part: '{valid: entry_part_q[entry], second: entry_part_second_q[entry]},
          byte_mask: entry_first_done[entry] ? entry_byte_mask[entry] : '0
      };
      lq_rchk_load_lanes_o[entry] = entry_outcome_q[entry];
      lq_rchk_exception_o[entry] = entry_exception_q[entry];
      lq_rchk_marked_o[entry] = entry_marked_q[entry];
      lq_rchk_oldest_o[entry] = entry_oldest_q[entry];
    end
  end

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
    lq_top_commit_info_o = lq_read_info(entry_info_q[top_lq_commit_index_i]);
    lq_top_commit_info_o.mdp_index = head_mdp_index[top_lq_commit_index_i[0]];
  end
  assign lq_top_commit_addr_o = entry_addr_q[top_lq_commit_index_i];

  // Retire indices are checked by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{top_lq_retire_index_i};
  // verilator lint_on UNUSEDSIGNAL

endmodule
