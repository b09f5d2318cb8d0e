// Load queue proof harness

module rdl_lq_formal
  import rdl_pkg::*;
  import rdl_lq_pkg::*;
  import rdl_rchk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [DISPATCH_WIDTH-1:0] top_lq_alloc_valid_i,
    input lq_info_t [DISPATCH_WIDTH-1:0] top_lq_alloc_info_i,
    input lq_ptr_t [PIPE_COUNT-1:0] agu_lq_info_index_ag_i,
    input logic [PIPE_COUNT-1:0] agu_lq_issue_grant_ag_i,
    input logic [PIPE_COUNT-1:0] agu_lq_park_valid_ag_i,
    input park_t [PIPE_COUNT-1:0] agu_lq_park_ag_i,
    input logic [PIPE_COUNT-1:0] agu_lq_result_valid_wb_i,
    input lq_result_t [PIPE_COUNT-1:0] agu_lq_result_wb_i,
    input logic [PIPE_COUNT-1:0] agu_lq_held_valid_wb_i,
    input lq_ptr_t [PIPE_COUNT-1:0] agu_lq_part_index_data_i,
    input logic [DISPATCH_WIDTH-1:0] top_lq_color_valid_i,
    input lq_ptr_t [DISPATCH_WIDTH-1:0] top_lq_color_index_i,
    input color_t [DISPATCH_WIDTH-1:0] top_lq_color_i,
    input logic mdp_lq_color_enable_i,
    input color_t mdp_lq_global_color_i,
    input logic sq_lq_oldest_unknown_valid_i,
    input sq_ptr_t sq_lq_oldest_unknown_i,
    input sq_ptr_t sq_lq_check_ptr_i,
    input logic [SQ_DEPTH-1:0] sq_lq_data_valid_i,
    input sq_ptr_t sq_lq_head_i,
    input logic [SB_DEPTH-1:0] sb_lq_valid_i,
    input logic [MSHR_COUNT-1:0] mshr_lq_busy_i,
    input logic sb_lq_fence_active_i,
    input logic sb_lq_wb_done_i,
    input logic [RETIRE_WIDTH-1:0] top_lq_retire_valid_i,
    input lq_ptr_t [RETIRE_WIDTH-1:0] top_lq_retire_index_i,
    input logic top_lq_flush_valid_i,
    input lq_ptr_t top_lq_flush_index_i,
    input byte_mask_t [LQ_DEPTH-1:0] rchk_lq_set_i,
    input byte_mask_t [LQ_DEPTH-1:0] rchk_lq_clear_i,
    input rchk_setter_t [LQ_DEPTH-1:0] rchk_lq_setter_i,
    input color_t [LQ_DEPTH-1:0] top_lq_setter_color_i,
    input logic [LQ_DEPTH-1:0] rchk_lq_mark_i,
    input logic [LQ_DEPTH-1:0] rchk_lq_replay_i
);

  // Pointers are plain counters modulo two laps when the depth is a power of two
  localparam int unsigned PTR_WIDTH = LQ_INDEX_WIDTH + 1;
  localparam int unsigned LAP = 2 * LQ_DEPTH;

  typedef logic [PTR_WIDTH-1:0] count_ptr_t;
  typedef logic [SQ_INDEX_WIDTH:0] sq_count_ptr_t;

  if ((LQ_DEPTH != (1 << LQ_INDEX_WIDTH)) || (SQ_DEPTH != (1 << SQ_INDEX_WIDTH))) begin : g_depth
    $error("the harness needs power-of-two queue depths, build with RDL_FORMAL_SMALL");
  end

  lq_ptr_t lq_top_tail_o;
  logic [LQ_INDEX_WIDTH:0] lq_top_free_count_o;
  lq_info_t [PIPE_COUNT-1:0] lq_agu_info_ag_o;
  logic [PIPE_COUNT-1:0] lq_agu_issue_valid_ag_o;
  lq_issue_t [PIPE_COUNT-1:0] lq_agu_issue_ag_o;
  entry_color_t [PIPE_COUNT-1:0] lq_agu_color_ag_o;
  logic lq_agu_color_held_ag_o;
  rchk_load_t [LQ_DEPTH-1:0] lq_rchk_load_o;
  data_t [LQ_DEPTH-1:0] lq_rchk_load_lanes_o;
  byte_mask_t [LQ_DEPTH-1:0] lq_rchk_exception_o;
  logic [LQ_DEPTH-1:0] lq_rchk_marked_o;
  logic [LQ_DEPTH-1:0] lq_rchk_oldest_o;
  retire_status_t lq_top_status_o;
  lq_retire_train_t [RETIRE_WIDTH-1:0] lq_top_retire_train_o;
  lq_collision_t lq_top_collision_o;
  logic lq_agu_load_barrier_valid_o;
  lq_ptr_t lq_agu_load_barrier_o;
  logic lq_agu_sfence_valid_o;
  lq_ptr_t lq_agu_sfence_lq_o;
  sq_ptr_t lq_agu_sfence_sq_o;
  logic [SIDE_INDEX_WIDTH:0] lq_agu_cross_free_o;
  logic lq_agu_oldest_load_valid_o;
  lq_ptr_t lq_agu_oldest_load_o;
  ppn_t [SIDE_TABLE_DEPTH-1:0] lq_rchk_side_ppn_o;
  logic [PIPE_COUNT-1:0] lq_agu_part_data_o;
  data_t [PIPE_COUNT-1:0] lq_agu_part_lanes_data_o;

  rdl_lq u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .top_lq_alloc_valid_i(top_lq_alloc_valid_i),
      .top_lq_alloc_info_i(top_lq_alloc_info_i),
      .lq_top_tail_o(lq_top_tail_o),
      .lq_top_free_count_o(lq_top_free_count_o),
      .agu_lq_info_index_ag_i(agu_lq_info_index_ag_i),
      .lq_agu_info_ag_o(lq_agu_info_ag_o),
      .lq_agu_issue_valid_ag_o(lq_agu_issue_valid_ag_o),
      .lq_agu_issue_ag_o(lq_agu_issue_ag_o),
      .agu_lq_issue_grant_ag_i(agu_lq_issue_grant_ag_i),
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
      .mdp_lq_global_color_i(mdp_lq_global_color_i),
      .lq_agu_color_ag_o(lq_agu_color_ag_o),
      .lq_agu_color_held_ag_o(lq_agu_color_held_ag_o),
      .sq_lq_oldest_unknown_valid_i(sq_lq_oldest_unknown_valid_i),
      .sq_lq_oldest_unknown_i(sq_lq_oldest_unknown_i),
      .sq_lq_check_ptr_i(sq_lq_check_ptr_i),
      .sq_lq_data_valid_i(sq_lq_data_valid_i),
      .sq_lq_head_i(sq_lq_head_i),
      .sb_lq_valid_i(sb_lq_valid_i),
      .mshr_lq_busy_i(mshr_lq_busy_i),
      .tlb_lq_walk_busy_i(1'b0),
      .sb_lq_fence_active_i(sb_lq_fence_active_i),
      .sb_lq_wb_done_i(sb_lq_wb_done_i),
      .lq_agu_load_barrier_valid_o(lq_agu_load_barrier_valid_o),
      .lq_agu_load_barrier_o(lq_agu_load_barrier_o),
      .lq_agu_sfence_valid_o(lq_agu_sfence_valid_o),
      .lq_agu_sfence_lq_o(lq_agu_sfence_lq_o),
      .lq_agu_sfence_sq_o(lq_agu_sfence_sq_o),
      .lq_agu_cross_free_o(lq_agu_cross_free_o),
      .lq_agu_oldest_load_valid_o(lq_agu_oldest_load_valid_o),
      .lq_agu_oldest_load_o(lq_agu_oldest_load_o),
      .top_lq_retire_valid_i(top_lq_retire_valid_i),
      .top_lq_retire_index_i(top_lq_retire_index_i),
      .top_lq_flush_valid_i(top_lq_flush_valid_i),
      .top_lq_flush_index_i(top_lq_flush_index_i),
      .lq_rchk_load_o(lq_rchk_load_o),
      .lq_rchk_load_lanes_o(lq_rchk_load_lanes_o),
      .lq_rchk_side_ppn_o(lq_rchk_side_ppn_o),
      .rchk_lq_set_i(rchk_lq_set_i),
      .rchk_lq_clear_i(rchk_lq_clear_i),
      .rchk_lq_setter_i(rchk_lq_setter_i),
      .top_lq_setter_color_i(top_lq_setter_color_i),
      .rchk_lq_mark_i(rchk_lq_mark_i),
      .lq_rchk_exception_o(lq_rchk_exception_o),
      .lq_rchk_marked_o(lq_rchk_marked_o),
      .lq_rchk_oldest_o(lq_rchk_oldest_o),
      .rchk_lq_replay_i(rchk_lq_replay_i),
      .lq_top_status_o(lq_top_status_o),
      .lq_top_retire_train_o(lq_top_retire_train_o),
      .lq_top_collision_o(lq_top_collision_o)
  );

  // Hold reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Read the entry array
  lq_state_e [LQ_DEPTH-1:0] state;
  lq_info_t [LQ_DEPTH-1:0] info;
  entry_color_t [LQ_DEPTH-1:0] color;
  addr_t [LQ_DEPTH-1:0] addr;
  logic [LQ_DEPTH-1:0] addr_fault;

  for (genvar e = 0; e < LQ_DEPTH; e++) begin : g_read
    assign state[e] = u_dut.u_entries.entry_state_q[e];
    assign info[e] = lq_read_info(u_dut.u_entries.entry_info_q[e]);
    assign color[e] = u_dut.u_entries.entry_color_q[e];
    assign addr[e] = u_dut.u_entries.entry_addr_q[e];
    assign addr_fault[e] = u_dut.u_entries.entry_addr_fault_q[e];
  end

  // Reference queue, kept by counting
  count_ptr_t ref_head_q;
  count_ptr_t ref_tail_q;
  logic [LQ_DEPTH-1:0] ref_live_q;
  lq_info_t [LQ_DEPTH-1:0] ref_info_q;
  logic [LQ_DEPTH-1:0] ref_part_q;
  logic [LQ_DEPTH-1:0] ref_part_second_q;

  count_ptr_t occupancy;
  count_ptr_t [LQ_DEPTH-1:0] entry_age;
  count_ptr_t [LQ_DEPTH-1:0] entry_pointer;
  logic [LQ_DEPTH-1:0] in_span;

  always_comb begin
    occupancy = ref_tail_q - ref_head_q;
    for (int e = 0; e < LQ_DEPTH; e++) begin
      entry_age[e] = count_ptr_t'(e) - {1'b0, ref_head_q[LQ_INDEX_WIDTH-1:0]};
      entry_age[e][LQ_INDEX_WIDTH] = 1'b0;
      entry_pointer[e] = ref_head_q + entry_age[e];
      in_span[e] = entry_age[e] < occupancy;
    end
  end

  // Count this cycle's requests
  count_ptr_t retire_count;
  count_ptr_t alloc_count;
  count_ptr_t head_after_retire;
  count_ptr_t alloc_base;
  count_ptr_t [DISPATCH_WIDTH-1:0] alloc_pointer;
  logic [LQ_DEPTH-1:0] retired;
  logic [LQ_DEPTH-1:0] dropped;
  logic [LQ_DEPTH-1:0] allocated;
  lq_info_t [LQ_DEPTH-1:0] allocated_info;

  always_comb begin
    retire_count = '0;
    for (int slot = 0; slot < RETIRE_WIDTH; slot++) begin
      retire_count = retire_count + count_ptr_t'(top_lq_retire_valid_i[slot]);
    end
    head_after_retire = ref_head_q + retire_count;
    alloc_base = top_lq_flush_valid_i ? count_ptr_t'(top_lq_flush_index_i) : ref_tail_q;
    alloc_count = '0;
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      alloc_pointer[slot] = alloc_base + alloc_count;
      alloc_count = alloc_count + count_ptr_t'(top_lq_alloc_valid_i[slot]);
    end
    for (int e = 0; e < LQ_DEPTH; e++) begin
      retired[e] = entry_age[e] < retire_count;
      dropped[e] = top_lq_flush_valid_i &&
          ((entry_pointer[e] - count_ptr_t'(top_lq_flush_index_i)) <
           (ref_tail_q - count_ptr_t'(top_lq_flush_index_i)));
      allocated[e] = 1'b0;
      allocated_info[e] = ref_info_q[e];
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        if (top_lq_alloc_valid_i[slot] &&
            (alloc_pointer[slot][LQ_INDEX_WIDTH-1:0] == LQ_INDEX_WIDTH'(e))) begin
          allocated[e] = 1'b1;
          allocated_info[e] = top_lq_alloc_info_i[slot];
        end
      end
    end
  end

  // Advance the reference queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_head_q <= '0;
      ref_tail_q <= '0;
      ref_live_q <= '0;
    end else begin
      ref_head_q <= head_after_retire;
      ref_tail_q <= alloc_base + alloc_count;
      ref_live_q <= (ref_live_q & ~retired & ~dropped) | allocated;
    end
  end

  always_ff @(posedge clk_i) begin
    ref_info_q <= allocated_info;
  end

  // Store older than a load's boundary
  function automatic logic store_older(sq_ptr_t store, sq_ptr_t boundary);
    sq_count_ptr_t gap;
    gap = sq_count_ptr_t'(boundary) - sq_count_ptr_t'(store);
    return (gap != '0) && (gap <= sq_count_ptr_t'(SQ_DEPTH));
  endfunction

  // Environment: retire, flush and allocation stay inside the queue
  always_comb begin
    if (rst_ni) begin
      assume (retire_count <= occupancy);
      for (int e = 0; e < LQ_DEPTH; e++) begin
        if (retired[e]) begin
          assume (lq_state_complete(state[e]));
        end
      end
      if (top_lq_flush_valid_i) begin
        assume ((count_ptr_t'(top_lq_flush_index_i) - head_after_retire) <=
                (ref_tail_q - head_after_retire));
      end
      assume ({1'b0, alloc_count} <= {1'b0, count_ptr_t'(LQ_DEPTH)} -
              {1'b0, alloc_base - ref_head_q});
    end
  end

  // Environment: parks, results and grants name entries in the right state
  always_comb begin
    if (rst_ni) begin
      for (int p = 0; p < PIPE_COUNT; p++) begin
        logic [LQ_INDEX_WIDTH-1:0] park_index;
        logic [LQ_INDEX_WIDTH-1:0] result_index;
        park_index   = agu_lq_park_ag_i[p].index[LQ_INDEX_WIDTH-1:0];
        result_index = agu_lq_result_wb_i[p].index.index;
        if (agu_lq_park_valid_ag_i[p] && !dropped[park_index]) begin
          assume (state[park_index] == LQ_ADDR_WAIT);
          assume (count_ptr_t'(agu_lq_park_ag_i[p].index) == entry_pointer[park_index]);
        end
        if (agu_lq_result_valid_wb_i[p] && !dropped[result_index]) begin
          assume ((state[result_index] == LQ_ADDR_WAIT) || (state[result_index] == LQ_IN_FLIGHT));
          if (info[result_index].opcode.op == MEM_SFENCE) begin
            assume (agu_lq_result_wb_i[p].performed);
          end
          assume (count_ptr_t'(agu_lq_result_wb_i[p].index) == entry_pointer[result_index]);
        end
        if (agu_lq_result_valid_wb_i[p]) begin
          assume (!(agu_lq_result_wb_i[p].performed && agu_lq_result_wb_i[p].exception));
          assume (agu_lq_result_wb_i[p].performed || agu_lq_result_wb_i[p].exception ||
                  (agu_lq_result_wb_i[p].wait_on.kind != WAIT_NONE));
        end

        // A part performed alone comes from a whole split load, and a part that replays alone
        // reports as a whole access. The held first part shares its pipe's WB with no result.
        if (agu_lq_result_valid_wb_i[p] && agu_lq_result_wb_i[p].part.valid) begin
          assume (!agu_lq_result_wb_i[p].performed && !agu_lq_result_wb_i[p].exception);
          assume (info[result_index].opcode.op == MEM_LOAD);
          assume (!ref_part_q[result_index]);
          assume (!size_fits_dw(
              info[result_index].opcode.size, agu_lq_result_wb_i[p].addr[DW_OFFSET_WIDTH-1:0]));
        end
        if (agu_lq_result_valid_wb_i[p] && ref_part_q[result_index]) begin
          assume (!size_fits_dw(
              info[result_index].opcode.size, agu_lq_result_wb_i[p].addr[DW_OFFSET_WIDTH-1:0]));
        end
        if (agu_lq_held_valid_wb_i[p]) begin
          assume (!agu_lq_result_valid_wb_i[p]);
          assume (!dropped[result_index]);
          assume ((state[result_index] == LQ_ADDR_WAIT) || (state[result_index] == LQ_IN_FLIGHT));
          assume (info[result_index].opcode.op == MEM_LOAD);
          assume (!ref_part_q[result_index]);
          assume (count_ptr_t'(agu_lq_result_wb_i[p].index) == entry_pointer[result_index]);
          assume (!size_fits_dw(
              info[result_index].opcode.size, agu_lq_result_wb_i[p].addr[DW_OFFSET_WIDTH-1:0]));
        end
        assume (!agu_lq_issue_grant_ag_i[p] || lq_agu_issue_valid_ag_o[p]);
      end
      for (int p = 1; p < PIPE_COUNT; p++) begin
        for (int q = 0; q < p; q++) begin
          assume (!(agu_lq_park_valid_ag_i[q] && agu_lq_park_valid_ag_i[p]) ||
                  (agu_lq_park_ag_i[q].index != agu_lq_park_ag_i[p].index));
          assume (!((agu_lq_result_valid_wb_i[q] || agu_lq_held_valid_wb_i[q]) &&
                    (agu_lq_result_valid_wb_i[p] || agu_lq_held_valid_wb_i[p])) ||
                  (agu_lq_result_wb_i[q].index != agu_lq_result_wb_i[p].index));
        end
      end

      // The load pipe carries plain loads only
      for (int p = ADDR_PIPE_COUNT; p < PIPE_COUNT; p++) begin
        if (agu_lq_park_valid_ag_i[p] && !dropped[agu_lq_park_ag_i[p].index[LQ_INDEX_WIDTH-1:0]])
        begin
          assume (info[agu_lq_park_ag_i[p].index[LQ_INDEX_WIDTH-1:0]].opcode.op == MEM_LOAD);
        end
        if ((agu_lq_result_valid_wb_i[p] || agu_lq_held_valid_wb_i[p]) &&
            !dropped[agu_lq_result_wb_i[p].index.index]) begin
          assume (info[agu_lq_result_wb_i[p].index.index].opcode.op == MEM_LOAD);
        end
      end
    end
  end

  // Queue order and occupancy
  always_comb begin
    if (rst_ni) begin
      assert (count_ptr_t'(u_dut.head_q) == ref_head_q);
      assert (count_ptr_t'(u_dut.tail_q) == ref_tail_q);
      assert (count_ptr_t'(lq_top_tail_o) == ref_tail_q);
      assert (occupancy <= count_ptr_t'(LQ_DEPTH));
      assert ({1'b0, lq_top_free_count_o} == {1'b0, count_ptr_t'(LQ_DEPTH)} - {1'b0, occupancy});
      for (int e = 0; e < LQ_DEPTH; e++) begin
        assert ((state[e] != LQ_EMPTY) == ref_live_q[e]);
        assert (ref_live_q[e] == in_span[e]);
        if (ref_live_q[e]) begin
          assert (u_dut.u_entries.entry_info_q[e] == lq_keep_info(ref_info_q[e]));
        end
      end
    end
  end

  // The MDP index of each retiring load comes from the head copy of the register file. The bank
  // words of the live entries and the pair read at the head hold their allocated index.
  mdp_index_t [LQ_DEPTH-1:0] head_rf_word;

  for (genvar e = 0; e < LQ_DEPTH; e++) begin : g_head_rf
    assign head_rf_word[e] = u_dut.u_head_mdp_index.g_bank[e%2].u_rf.g_flops.storage_q[e/2];
  end

  always_comb begin
    if (rst_ni) begin
      for (int e = 0; e < LQ_DEPTH; e++) begin
        if (ref_live_q[e]) begin
          assert (head_rf_word[e] == ref_info_q[e].mdp_index);
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (ref_live_q[LQ_INDEX_WIDTH'(ref_head_q+count_ptr_t'(k))]) begin
          assert (u_dut.head_mdp_index[(ref_head_q[0]+k)%2] ==
                  ref_info_q[LQ_INDEX_WIDTH'(ref_head_q+count_ptr_t'(k))].mdp_index);
        end
      end
      for (int slot = 0; slot < RETIRE_WIDTH; slot++) begin
        if (top_lq_retire_valid_i[slot]) begin
          assert (lq_top_retire_train_o[slot].mdp_index ==
                  ref_info_q[LQ_INDEX_WIDTH'(
                      ref_head_q + count_ptr_t'((slot != 0) && top_lq_retire_valid_i[0])
                  )].mdp_index);
        end
      end
    end
  end

  // Barriers: a live FENCE with W before and R after, or SFENCE.VMA, holds every younger load, and
  // an SFENCE.VMA also holds every younger atomic. A committed barrier holds every entry.
  logic [LQ_DEPTH-1:0] atomic;
  logic [LQ_DEPTH-1:0] load_barrier;
  logic [LQ_DEPTH-1:0] sfence;
  logic [LQ_DEPTH-1:0] held;

  always_comb begin
    for (int e = 0; e < LQ_DEPTH; e++) begin
      atomic[e] = info[e].opcode.op inside {MEM_LR, MEM_SC, MEM_AMO};
      sfence[e] = ref_live_q[e] && (info[e].opcode.op == MEM_SFENCE);
      load_barrier[e] = sfence[e] || (ref_live_q[e] && (info[e].opcode.op == MEM_FENCE) &&
          info[e].opcode.fence_pred[FENCE_W] && info[e].opcode.fence_succ[FENCE_R] &&
          (info[e].opcode.amo != amo_op_e'(FENCE_MODE_TSO)));
    end
    for (int e = 0; e < LQ_DEPTH; e++) begin
      held[e] = sb_lq_fence_active_i;
      for (int f = 0; f < LQ_DEPTH; f++) begin
        if ((entry_age[f] < entry_age[e]) && (atomic[e] ? sfence[f] : load_barrier[f])) begin
          held[e] = 1'b1;
        end
      end
    end
  end

  // Eligibility, conservative rule and color rule
  logic [LQ_DEPTH-1:0] stores_known;
  logic [LQ_DEPTH-1:0] eligible;
  logic [LQ_DEPTH-1:0] request;

  always_comb begin
    for (int e = 0; e < LQ_DEPTH; e++) begin
      stores_known[e] = !sq_lq_oldest_unknown_valid_i ||
          !store_older(sq_lq_oldest_unknown_i, info[e].sq_boundary);
      // An atomic only translates, so it does not wait for older store addresses
      eligible[e] = !held[e] && (atomic[e] || stores_known[e] || (mdp_lq_color_enable_i &&
          color[e].valid && (color[e].color <= mdp_lq_global_color_i)));
      request[e] = (state[e] == LQ_READY) && eligible[e];
    end
  end

  // Find the three oldest requests by age
  // The third goes only to the load pipe, so it counts only when it is a plain load.
  logic [PIPE_COUNT-1:0] pick_valid;
  logic [PIPE_COUNT-1:0][LQ_INDEX_WIDTH-1:0] pick_index;
  logic third_found;

  always_comb begin
    pick_valid = '0;
    pick_index = '0;
    for (int age = LQ_DEPTH - 1; age >= 0; age--) begin
      for (int e = 0; e < LQ_DEPTH; e++) begin
        if (request[e] && (entry_age[e] == count_ptr_t'(age))) begin
          for (int p = PIPE_COUNT - 1; p > 0; p--) begin
            pick_valid[p] = pick_valid[p-1];
            pick_index[p] = pick_index[p-1];
          end
          pick_valid[0] = 1'b1;
          pick_index[0] = LQ_INDEX_WIDTH'(e);
        end
      end
    end
    third_found = pick_valid[ADDR_PIPE_COUNT];
    for (int p = ADDR_PIPE_COUNT; p < PIPE_COUNT; p++) begin
      pick_valid[p] = pick_valid[p] && (info[pick_index[p]].opcode.op == MEM_LOAD);
    end
  end

  // Oldest-first candidates, one entry per pipe slot
  always_comb begin
    if (rst_ni) begin
      for (int p = 0; p < PIPE_COUNT; p++) begin
        assert (lq_agu_issue_valid_ag_o[p] == pick_valid[p]);
        assert ((u_dut.candidate_onehot[p] & (u_dut.candidate_onehot[p] - 1'b1)) == '0);
        assert ((u_dut.candidate_onehot[p] != '0) == pick_valid[p]);
        if (pick_valid[p]) begin
          assert (u_dut.candidate_onehot[p][pick_index[p]]);
          assert (count_ptr_t'(lq_agu_issue_ag_o[p].index) == entry_pointer[pick_index[p]]);
          assert (lq_agu_issue_ag_o[p].info == info[pick_index[p]]);
          assert (lq_agu_issue_ag_o[p].addr == addr[pick_index[p]]);
          assert (lq_agu_issue_ag_o[p].addr_fault == addr_fault[pick_index[p]]);
        end
        if (lq_agu_issue_valid_ag_o[p] && !mdp_lq_color_enable_i &&
            !(lq_agu_issue_ag_o[p].info.opcode.op inside {MEM_LR, MEM_SC, MEM_AMO})) begin
          assert (!sq_lq_oldest_unknown_valid_i ||
                  !store_older(sq_lq_oldest_unknown_i, lq_agu_issue_ag_o[p].info.sq_boundary));
        end
      end
      for (int p = 1; p < PIPE_COUNT; p++) begin
        for (int q = 0; q < p; q++) begin
          assert ((u_dut.candidate_onehot[q] & u_dut.candidate_onehot[p]) == '0);
        end
      end
    end
  end

  // A granted candidate is in flight next cycle
  logic [PIPE_COUNT-1:0] granted_q;
  logic [PIPE_COUNT-1:0][LQ_INDEX_WIDTH-1:0] granted_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= '0;
    end else begin
      for (int p = 0; p < PIPE_COUNT; p++) begin
        granted_q[p] <= agu_lq_issue_grant_ag_i[p] && !dropped[pick_index[p]] &&
            !allocated[pick_index[p]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    granted_index_q <= pick_index;
  end

  always_comb begin
    if (rst_ni) begin
      for (int p = 0; p < PIPE_COUNT; p++) begin
        if (granted_q[p]) begin
          assert (state[granted_index_q[p]] == LQ_IN_FLIGHT);
        end
      end
    end
  end

  // Entries that commit never perform as loads, and a FENCE or SFENCE.VMA never enters a pipe
  always_comb begin
    if (rst_ni) begin
      for (int e = 0; e < LQ_DEPTH; e++) begin
        if (ref_live_q[e] && (info[e].opcode.op == MEM_FENCE)) begin
          assert (state[e] == LQ_COMMIT_WAIT);
        end
        if (sfence[e]) begin
          assert ((state[e] == LQ_ADDR_WAIT) || (state[e] == LQ_COMMIT_WAIT));
        end
        if (ref_live_q[e] && atomic[e]) begin
          assert (state[e] != LQ_PERFORMED);
        end
        if (ref_live_q[e] && (state[e] == LQ_COMMIT_WAIT)) begin
          assert (info[e].opcode.op inside {MEM_LR, MEM_SC, MEM_AMO, MEM_FENCE, MEM_SFENCE});
        end
      end
    end
  end

  // Retire status stays inside the queue, and passes every entry that waits for its commit
  always_comb begin
    if (rst_ni) begin
      assert ((count_ptr_t'(lq_top_status_o.ready_index) - ref_head_q) <= occupancy);
      if (!top_lq_flush_valid_i && ((count_ptr_t'(lq_top_status_o.ready_index) - ref_head_q) <
                                    occupancy)) begin
        assert (state[lq_top_status_o.ready_index.index] != LQ_COMMIT_WAIT);
      end
      if (lq_top_status_o.replay_valid) begin
        assert (state[lq_top_status_o.replay_index.index] == LQ_PERFORMED);
        assert (count_ptr_t'(lq_top_status_o.replay_index) ==
                entry_pointer[lq_top_status_o.replay_index.index]);
      end
    end
  end

  // Reference of the split loads with one part performed: set by a part result, kept by the
  // results of the part that replays alone, and cleared by a fault, a retire or a flush
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ref_part_q <= '0;
    end else begin
      for (int e = 0; e < LQ_DEPTH; e++) begin
        for (int p = 0; p < PIPE_COUNT; p++) begin
          if (agu_lq_result_valid_wb_i[p] && (agu_lq_result_wb_i[p].index.index == e)) begin
            if (agu_lq_result_wb_i[p].exception) begin
              ref_part_q[e] <= 1'b0;
            end else if (agu_lq_result_wb_i[p].part.valid) begin
              ref_part_q[e] <= 1'b1;
              ref_part_second_q[e] <= agu_lq_result_wb_i[p].part.second;
            end
          end
        end
        if (retired[e] || dropped[e] || allocated[e]) begin
          ref_part_q[e] <= 1'b0;
        end
      end
    end
  end

  // The performed part is seen by the retire check with its own mask only, and the other part
  // is the replay candidate
  always_comb begin
    if (rst_ni) begin
      for (int e = 0; e < LQ_DEPTH; e++) begin
        assert (u_dut.u_entries.entry_part_q[e] == (ref_part_q[e] && ref_live_q[e]));
        assert (!ref_part_q[e] || ref_live_q[e]);
        if (ref_part_q[e] && ref_live_q[e]) begin
          assert (info[e].opcode.op == MEM_LOAD);
          assert (state[e] inside {LQ_READY, LQ_IN_FLIGHT, LQ_WAITING, LQ_PERFORMED});
          assert (lq_rchk_load_o[e].performed);
          assert (lq_rchk_load_o[e].part.valid);
          assert (lq_rchk_load_o[e].part.second == ref_part_second_q[e]);
          assert (u_dut.u_entries.entry_part_second_q[e] == ref_part_second_q[e]);
          assert (!lq_rchk_load_o[e].page_cross);
          if (state[e] != LQ_PERFORMED) begin
            assert ((ref_part_second_q[e] ? lq_rchk_load_o[e].byte_mask :
                     lq_rchk_load_o[e].second_mask) == '0);
          end
        end
        if (ref_live_q[e] && !ref_part_q[e]) begin
          assert (!lq_rchk_load_o[e].part.valid);
        end
        if (state[e] == LQ_EMPTY) begin
          assert (!lq_rchk_load_o[e].performed);
        end
      end
      for (int p = 0; p < PIPE_COUNT; p++) begin
        if (lq_agu_issue_valid_ag_o[p]) begin
          assert (lq_agu_issue_ag_o[p].part.valid == ref_part_q[pick_index[p]]);
          if (ref_part_q[pick_index[p]]) begin
            assert (lq_agu_issue_ag_o[p].part.second == !ref_part_second_q[pick_index[p]]);
          end
        end
      end
    end
  end

  // Side table: the oldest load-class entry, found by age
  logic ref_oldest_valid;
  logic [LQ_INDEX_WIDTH-1:0] ref_oldest_index;
  logic [LQ_DEPTH-1:0] load_class;
  logic [LQ_DEPTH-1:0] page_cross;

  always_comb begin
    ref_oldest_valid = 1'b0;
    ref_oldest_index = '0;
    for (int e = 0; e < LQ_DEPTH; e++) begin
      load_class[e] = ref_live_q[e] && (info[e].opcode.op inside {MEM_LOAD, MEM_LR, MEM_AMO});
      page_cross[e] = (info[e].opcode.op == MEM_LOAD) &&
          lq_crosses_page(info[e].opcode.size, addr[e][PAGE_OFFSET_WIDTH-1:0]);
    end
    for (int age = LQ_DEPTH - 1; age >= 0; age--) begin
      for (int e = 0; e < LQ_DEPTH; e++) begin
        if (load_class[e] && (entry_age[e] == count_ptr_t'(age))) begin
          ref_oldest_valid = 1'b1;
          ref_oldest_index = LQ_INDEX_WIDTH'(e);
        end
      end
    end
  end

  // Environment: the pipe lets a page-crossing load perform only when the table has room at the
  // start of the cycle, the last entry only for the oldest load-class entry, pipe 0 first
  logic [PIPE_COUNT-1:0] take;
  int side_free;

  always_comb begin
    side_free = 0;
    for (int k = 0; k < SIDE_TABLE_DEPTH; k++) begin
      side_free = side_free + int'(!u_dut.u_cross.valid_q[k]);
    end
    for (int p = 0; p < PIPE_COUNT; p++) begin
      logic [LQ_INDEX_WIDTH-1:0] index;
      index = agu_lq_result_wb_i[p].index.index;
      take[p] = agu_lq_result_valid_wb_i[p] && !agu_lq_result_wb_i[p].exception &&
          (info[index].opcode.op == MEM_LOAD) && ((agu_lq_result_wb_i[p].performed &&
          !ref_part_q[index] && lq_crosses_page(
          info[index].opcode.size, agu_lq_result_wb_i[p].addr[PAGE_OFFSET_WIDTH-1:0]
          )) || agu_lq_result_wb_i[p].part.valid) && !dropped[index] && !retired[index];
      if (rst_ni && take[p]) begin
        assume ((side_free >= 2) || ((side_free == 1) && ref_oldest_valid &&
                                     (index == ref_oldest_index)));
        side_free = side_free - 1;
      end
    end
  end

  // The table never drops a take, each entry belongs to one performed page-crossing load, the
  // oldest pointer names the oldest load-class entry, and a full table always holds the entry
  // of the oldest load-class entry, so that one is never shut out
  always_comb begin
    if (rst_ni) begin
      logic oldest_owns;
      assert (!u_dut.side_take_dropped);
      assert (lq_agu_oldest_load_valid_o == ref_oldest_valid);
      if (ref_oldest_valid) begin
        assert (lq_agu_oldest_load_o.index == ref_oldest_index);
        assert (count_ptr_t'(lq_agu_oldest_load_o) == entry_pointer[ref_oldest_index]);
      end
      oldest_owns = 1'b0;
      for (int k = 0; k < SIDE_TABLE_DEPTH; k++) begin
        if (u_dut.u_cross.valid_q[k] && !ref_part_q[u_dut.u_cross.owner_q[k]]) begin
          assert (state[u_dut.u_cross.owner_q[k]] == LQ_PERFORMED);
          assert (page_cross[u_dut.u_cross.owner_q[k]]);
        end
        if (u_dut.u_cross.valid_q[k]) begin
          if (ref_oldest_valid && (u_dut.u_cross.owner_q[k] == ref_oldest_index)) begin
            oldest_owns = 1'b1;
          end
        end
      end
      if (&u_dut.u_cross.valid_q) begin
        assert (u_dut.u_cross.owner_q[0] != u_dut.u_cross.owner_q[1]);
        assert (oldest_owns);
      end
      for (int e = 0; e < LQ_DEPTH; e++) begin
        if (ref_live_q[e] && (((state[e] == LQ_PERFORMED) && page_cross[e]) || ref_part_q[e])) begin
          assert ((u_dut.u_cross.valid_q[0] && (u_dut.u_cross.owner_q[0] == LQ_INDEX_WIDTH'(e))) ||
                  (u_dut.u_cross.valid_q[1] && (u_dut.u_cross.owner_q[1] == LQ_INDEX_WIDTH'(e))));
        end
      end
    end
  end

  // Reach a full queue, a flush with allocation and retire, wrapped candidates, a replay and
  // loads held back or issued while a store address is unknown
  always_comb begin
    if (rst_ni) begin
      cover (occupancy == count_ptr_t'(LQ_DEPTH));
      cover (top_lq_flush_valid_i && (alloc_count == 2) && (retire_count == 2));
      cover (&lq_agu_issue_valid_ag_o && (pick_index[1] < pick_index[0]));
      cover (&lq_agu_issue_valid_ag_o && (pick_index[2] < pick_index[1]));
      cover (&agu_lq_issue_grant_ag_i);
      cover (third_found && !lq_agu_issue_valid_ag_o[2]);
      cover (take[LOAD_PIPE] && (take[0] || take[1]));
      cover (lq_top_status_o.replay_valid);
      cover (!mdp_lq_color_enable_i && sq_lq_oldest_unknown_valid_i && lq_agu_issue_valid_ag_o[0]);
      cover (!mdp_lq_color_enable_i && ((state[0] == LQ_READY) && !stores_known[0]) &&
             lq_agu_issue_valid_ag_o[0]);
      cover ((state[1] == LQ_READY) && !atomic[1] && stores_known[1] && held[1] &&
             !sb_lq_fence_active_i && lq_agu_issue_valid_ag_o[0]);
      cover ((state[0] == LQ_COMMIT_WAIT) && (lq_top_status_o.ready_index.index != 0) &&
             (ref_live_q[1] && atomic[1]));
      cover ((&u_dut.u_cross.valid_q) && (take == '0) && (state[2] == LQ_PERFORMED) &&
             page_cross[2]);
      cover (ref_part_q[1] && ref_live_q[1] && (state[1] == LQ_WAITING) && ref_part_q[2] &&
             ref_live_q[2] && (state[2] == LQ_PERFORMED));
      cover (ref_part_q[0] && ref_part_second_q[0] && lq_agu_issue_valid_ag_o[0] &&
             (pick_index[0] == 0));
    end
  end

endmodule
