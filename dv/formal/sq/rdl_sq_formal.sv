// Store queue proof harness

module rdl_sq_formal
  import rdl_pkg::*;
  import rdl_rchk_pkg::*;
  import rdl_sq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [DISPATCH_WIDTH-1:0] top_sq_alloc_valid_i,
    input sq_info_t [DISPATCH_WIDTH-1:0] top_sq_alloc_info_i,
    input sq_ptr_t [PIPE_COUNT-1:0] agu_sq_info_index_ag_i,
    input logic agu_sq_issue_grant_ag_i,
    input logic [PIPE_COUNT-1:0] agu_sq_park_valid_ag_i,
    input park_t [PIPE_COUNT-1:0] agu_sq_park_ag_i,
    input logic [DISPATCH_WIDTH-1:0] top_sq_color_valid_i,
    input sq_ptr_t [DISPATCH_WIDTH-1:0] top_sq_color_index_i,
    input color_t [DISPATCH_WIDTH-1:0] top_sq_color_i,
    input logic top_sq_data_valid_i,
    input data_issue_t top_sq_data_i,
    input logic [PIPE_COUNT-1:0] agu_sq_result_valid_wb_i,
    input sq_result_t [PIPE_COUNT-1:0] agu_sq_result_wb_i,
    input store_way_t [PIPE_COUNT-1:0] agu_sq_way_wb_i,
    input dc_way_drop_t dc_way_drop_i,
    input logic [PIPE_COUNT-1:0] agu_sq_fwd_valid_tag_i,
    input fwd_req_t [PIPE_COUNT-1:0] agu_sq_fwd_tag_i,
    input logic [RETIRE_WIDTH-1:0] top_sq_retire_valid_i,
    input sq_ptr_t [RETIRE_WIDTH-1:0] top_sq_retire_index_i,
    input logic top_sq_flush_valid_i,
    input sq_ptr_t top_sq_flush_index_i,
    input logic sb_sq_commit_ready_i,
    input logic [RETIRE_WIDTH-1:0] rchk_sq_store_set_i,
    input logic sb_sq_atomic_check_valid_i,
    input atomic_check_t sb_sq_atomic_check_i,
    input logic tlb_sq_walk_busy_i
);

  // Pointers are plain counters modulo two laps when the depth is a power of two
  localparam int unsigned PTR_WIDTH = SQ_INDEX_WIDTH + 1;
  localparam int unsigned DATA_WIDTH = 2;

  // Address states, as encoded in rdl_sq
  localparam logic [2:0] STATE_PENDING = 3'd0;
  localparam logic [2:0] STATE_PARKED = 3'd1;
  localparam logic [2:0] STATE_FLIGHT = 3'd2;
  localparam logic [2:0] STATE_KNOWN = 3'd3;
  localparam logic [2:0] STATE_FAULT = 3'd4;
  localparam logic [2:0] STATE_PARKED_VA_FAULT = 3'd5;
  localparam logic [2:0] STATE_FLIGHT_VA_FAULT = 3'd6;

  typedef logic [PTR_WIDTH-1:0] count_ptr_t;
  typedef logic [DATA_WIDTH-1:0] small_data_t;
  typedef logic [DW_ADDR_WIDTH-1:0] dw_addr_t;

  if (SQ_DEPTH != (1 << SQ_INDEX_WIDTH)) begin : g_depth
    $error("the harness needs a power-of-two queue depth, build with RDL_FORMAL_SMALL");
  end

  sq_ptr_t sq_top_tail_o;
  logic [SQ_INDEX_WIDTH:0] sq_top_free_count_o;
  sq_info_t [PIPE_COUNT-1:0] sq_agu_info_ag_o;
  logic sq_agu_issue_valid_ag_o;
  sq_issue_t sq_agu_issue_ag_o;
  entry_color_t [RETIRE_WIDTH-1:0] sq_top_check_color_o;
  fwd_resp_t [PIPE_COUNT-1:0] sq_agu_fwd_data_o;
  logic sq_lq_oldest_unknown_valid_o;
  sq_ptr_t sq_lq_oldest_unknown_o;
  logic [SQ_DEPTH-1:0] sq_lq_data_valid_o;
  sq_ptr_t sq_lq_head_o;
  sq_ptr_t sq_lq_check_ptr_o;
  logic [RETIRE_WIDTH-1:0] sq_rchk_stage_valid_o;
  rchk_store_t [RETIRE_WIDTH-1:0] sq_rchk_stage_o;
  data_t [RETIRE_WIDTH-1:0] sq_rchk_stage_lanes_o;
  logic [RETIRE_WIDTH-1:0] sq_rchk_check_valid_o;
  logic sq_sb_atomic_check_ready_o;
  logic sq_sb_commit_valid_o;
  sb_commit_t sq_sb_commit_o;
  logic sq_top_leave_valid_o;
  sq_leave_train_t sq_top_leave_train_o;

  rdl_sq u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .top_sq_alloc_valid_i(top_sq_alloc_valid_i),
      .top_sq_alloc_info_i(top_sq_alloc_info_i),
      .sq_top_tail_o(sq_top_tail_o),
      .sq_top_free_count_o(sq_top_free_count_o),
      .agu_sq_info_index_ag_i(agu_sq_info_index_ag_i),
      .sq_agu_info_ag_o(sq_agu_info_ag_o),
      .sq_agu_issue_valid_ag_o(sq_agu_issue_valid_ag_o),
      .sq_agu_issue_ag_o(sq_agu_issue_ag_o),
      .agu_sq_issue_grant_ag_i(agu_sq_issue_grant_ag_i),
      .agu_sq_park_valid_ag_i(agu_sq_park_valid_ag_i),
      .agu_sq_park_ag_i(agu_sq_park_ag_i),
      .top_sq_color_valid_i(top_sq_color_valid_i),
      .top_sq_color_index_i(top_sq_color_index_i),
      .top_sq_color_i(top_sq_color_i),
      .sq_top_check_color_o(sq_top_check_color_o),
      .top_sq_data_valid_i(top_sq_data_valid_i),
      .top_sq_data_i(top_sq_data_i),
      .agu_sq_result_valid_wb_i(agu_sq_result_valid_wb_i),
      .agu_sq_result_wb_i(agu_sq_result_wb_i),
      .agu_sq_way_wb_i(agu_sq_way_wb_i),
      .dc_way_drop_i(dc_way_drop_i),
      .tlb_sq_walk_busy_i(tlb_sq_walk_busy_i),
      .agu_sq_fwd_valid_tag_i(agu_sq_fwd_valid_tag_i),
      .agu_sq_fwd_tag_i(agu_sq_fwd_tag_i),
      .sq_agu_fwd_data_o(sq_agu_fwd_data_o),
      .sq_lq_oldest_unknown_valid_o(sq_lq_oldest_unknown_valid_o),
      .sq_lq_oldest_unknown_o(sq_lq_oldest_unknown_o),
      .sq_lq_data_valid_o(sq_lq_data_valid_o),
      .sq_lq_head_o(sq_lq_head_o),
      .sq_lq_check_ptr_o(sq_lq_check_ptr_o),
      .sq_rchk_stage_valid_o(sq_rchk_stage_valid_o),
      .sq_rchk_stage_o(sq_rchk_stage_o),
      .sq_rchk_stage_lanes_o(sq_rchk_stage_lanes_o),
      .sq_rchk_check_valid_o(sq_rchk_check_valid_o),
      .rchk_sq_store_set_i(rchk_sq_store_set_i),
      .sb_sq_atomic_check_valid_i(sb_sq_atomic_check_valid_i),
      .sb_sq_atomic_check_i(sb_sq_atomic_check_i),
      .sq_sb_atomic_check_ready_o(sq_sb_atomic_check_ready_o),
      .top_sq_retire_valid_i(top_sq_retire_valid_i),
      .top_sq_retire_index_i(top_sq_retire_index_i),
      .top_sq_flush_valid_i(top_sq_flush_valid_i),
      .top_sq_flush_index_i(top_sq_flush_index_i),
      .sq_sb_commit_valid_o(sq_sb_commit_valid_o),
      .sq_sb_commit_o(sq_sb_commit_o),
      .sb_sq_commit_ready_i(sb_sq_commit_ready_i),
      .sq_top_leave_valid_o(sq_top_leave_valid_o),
      .sq_top_leave_train_o(sq_top_leave_train_o)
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

  // Byte lanes of both parts of a store, written out again from the access size
  function automatic logic [2*DW_BYTES-1:0] access_bytes(mem_size_e size,
                                                         logic [DW_OFFSET_WIDTH-1:0] offset);
    logic [2*DW_BYTES-1:0] wide;
    wide = ((2 * DW_BYTES)'(1) << (1 << size)) - (2 * DW_BYTES)'(1);
    return wide << offset;
  endfunction

  function automatic byte_mask_t store_bytes(mem_size_e size, logic [DW_OFFSET_WIDTH-1:0] offset);
    return byte_mask_t'(access_bytes(size, offset));
  endfunction

  function automatic byte_mask_t second_bytes(mem_size_e size, logic [DW_OFFSET_WIDTH-1:0] offset);
    return byte_mask_t'(access_bytes(size, offset) >> DW_BYTES);
  endfunction

  // Doubleword of the second part, the next one in the page or the first of the next page
  function automatic dw_addr_t second_doubleword(addr_t addr, logic [PPN_WIDTH-1:0] next_page);
    if (&addr[PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH]) begin
      return {next_page, {(PAGE_OFFSET_WIDTH - DW_OFFSET_WIDTH) {1'b0}}};
    end
    return dw_addr_t'(addr[PADDR_WIDTH-1:DW_OFFSET_WIDTH]) + dw_addr_t'(1);
  endfunction

  // The pipes see the info without the MDP index, which the queue keeps in register files
  function automatic sq_info_t pipe_view(sq_info_t full);
    sq_info_t view;
    view = full;
    view.mdp_index = '0;
    return view;
  endfunction

  // Read the entry array
  logic [SQ_DEPTH-1:0] valid;
  logic [SQ_DEPTH-1:0] data_valid;
  logic [SQ_DEPTH-1:0][2:0] addr_state;
  sq_info_t [SQ_DEPTH-1:0] info;
  addr_t [SQ_DEPTH-1:0] addr;
  logic [SQ_DEPTH-1:0] addr_fault;
  data_t [SQ_DEPTH-1:0] data;

  for (genvar e = 0; e < SQ_DEPTH; e++) begin : g_read
    assign valid[e] = u_dut.valid[e];
    assign data_valid[e] = u_dut.data_valid_q[e];
    assign addr_state[e] = (u_dut.addr_state_q[e] == STATE_PARKED_VA_FAULT) ? STATE_PARKED :
        (u_dut.addr_state_q[e] == STATE_FLIGHT_VA_FAULT) ? STATE_FLIGHT : u_dut.addr_state_q[e];
    assign info[e] = u_dut.entry_info[e];
    assign addr[e] = u_dut.addr_q[e];
    assign addr_fault[e] = (u_dut.addr_state_q[e] == STATE_PARKED_VA_FAULT) ||
        (u_dut.addr_state_q[e] == STATE_FLIGHT_VA_FAULT);
    assign data[e] = u_dut.data_q[e];
  end

  // Reference queue, kept by counting
  count_ptr_t ref_head_q;
  count_ptr_t ref_retire_q;
  count_ptr_t ref_tail_q;
  logic [SQ_DEPTH-1:0] ref_live_q;
  logic [SQ_DEPTH-1:0] ref_data_valid_q;
  logic [SQ_DEPTH-1:0][2:0] ref_state_q;
  sq_info_t [SQ_DEPTH-1:0] ref_info_q;
  addr_t [SQ_DEPTH-1:0] ref_addr_q;
  logic [SQ_DEPTH-1:0] ref_addr_fault_q;
  small_data_t [SQ_DEPTH-1:0] ref_data_q;
  logic [SQ_DEPTH-1:0][PPN_WIDTH-1:0] ref_next_page_q;
  logic [SQ_DEPTH-1:0] ref_walk_q;
  logic [SQ_DEPTH-1:0] ref_fresh_q;
  logic walk_busy_q;
  logic ref_second_q;

  count_ptr_t occupancy;
  count_ptr_t [SQ_DEPTH-1:0] entry_age;
  count_ptr_t [SQ_DEPTH-1:0] entry_pointer;
  logic [SQ_DEPTH-1:0] in_span;
  logic [SQ_DEPTH-1:0] committed;
  logic [SQ_DEPTH-1:0] unknown;
  logic [SQ_DEPTH-1:0] parked;
  logic [SQ_DEPTH-1:0] known;
  logic [SQ_DEPTH-1:0] split;
  logic [SQ_DEPTH-1:0] page_cross;
  logic [SQ_DEPTH-1:0] owns_side_entry;
  byte_mask_t [SQ_DEPTH-1:0] entry_bytes;
  byte_mask_t [SQ_DEPTH-1:0] entry_second_bytes;
  dw_addr_t [SQ_DEPTH-1:0] entry_dw;
  dw_addr_t [SQ_DEPTH-1:0] entry_second_dw;
  logic [CROSS_COUNT_WIDTH-1:0] side_free;

  always_comb begin
    occupancy = ref_tail_q - ref_head_q;
    side_free = CROSS_COUNT_WIDTH'(CROSS_ENTRIES);
    for (int e = 0; e < SQ_DEPTH; e++) begin
      entry_age[e] = count_ptr_t'(e) - {1'b0, ref_head_q[SQ_INDEX_WIDTH-1:0]};
      entry_age[e][SQ_INDEX_WIDTH] = 1'b0;
      entry_pointer[e] = ref_head_q + entry_age[e];
      in_span[e] = entry_age[e] < occupancy;
      committed[e] = entry_age[e] < (ref_retire_q - ref_head_q);
      unknown[e] = ref_live_q[e] && (ref_state_q[e] <= STATE_FLIGHT);
      parked[e] = ref_live_q[e] && (ref_state_q[e] == STATE_PARKED);
      known[e] = ref_live_q[e] && (ref_state_q[e] == STATE_KNOWN);
      entry_bytes[e] = store_bytes(ref_info_q[e].opcode.size, ref_addr_q[e][DW_OFFSET_WIDTH-1:0]);
      entry_second_bytes[e] = second_bytes(ref_info_q[e].opcode.size,
                                           ref_addr_q[e][DW_OFFSET_WIDTH-1:0]);
      split[e] = entry_second_bytes[e] != '0;
      page_cross[e] = split[e] && (&ref_addr_q[e][PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH]);
      owns_side_entry[e] = known[e] && page_cross[e];
      entry_dw[e] = dw_addr_t'(ref_addr_q[e][PADDR_WIDTH-1:DW_OFFSET_WIDTH]);
      entry_second_dw[e] = second_doubleword(ref_addr_q[e], ref_next_page_q[e]);
      side_free = side_free - CROSS_COUNT_WIDTH'(owns_side_entry[e]);
    end
  end

  // Parked stores that may be offered: parked in AG in the last cycle, or neither waiting for a
  // walk that is still busy nor refused by the side table
  // The pick counts an entry freed by the last cycle's commit as taken
  logic [SQ_DEPTH-1:0] side_refused;
  logic [SQ_DEPTH-1:0] offered;
  logic ref_cross_freed_q;
  logic [CROSS_COUNT_WIDTH-1:0] side_free_pick;

  always_comb begin
    side_free_pick = side_free;
    if (ref_cross_freed_q && (side_free != '0)) begin
      side_free_pick = side_free - 1'b1;
    end
    for (int e = 0; e < SQ_DEPTH; e++) begin
      side_refused[e] = page_cross[e] &&
          !((side_free_pick >= CROSS_COUNT_WIDTH'(2)) ||
            ((side_free_pick == CROSS_COUNT_WIDTH'(1)) && (entry_pointer[e] == ref_retire_q)));
      offered[e] = parked[e] &&
          (ref_fresh_q[e] || (!(walk_busy_q && ref_walk_q[e]) && !side_refused[e]));
    end
  end

  // Oldest unknown and oldest offered entries, by age
  logic unknown_found;
  logic [SQ_INDEX_WIDTH-1:0] unknown_index;
  logic offered_found;
  logic [SQ_INDEX_WIDTH-1:0] offered_index;

  always_comb begin
    unknown_found = 1'b0;
    unknown_index = '0;
    offered_found = 1'b0;
    offered_index = '0;
    for (int age = SQ_DEPTH - 1; age >= 0; age--) begin
      for (int e = 0; e < SQ_DEPTH; e++) begin
        if (entry_age[e] == count_ptr_t'(age)) begin
          if (unknown[e]) begin
            unknown_found = 1'b1;
            unknown_index = SQ_INDEX_WIDTH'(e);
          end
          if (offered[e]) begin
            offered_found = 1'b1;
            offered_index = SQ_INDEX_WIDTH'(e);
          end
        end
      end
    end
  end

  // Count this cycle's requests
  count_ptr_t retire_count;
  count_ptr_t alloc_count;
  count_ptr_t retire_after;
  count_ptr_t alloc_base;
  count_ptr_t [DISPATCH_WIDTH-1:0] alloc_pointer;
  logic commit_transfer;
  logic commit_fire;
  logic [SQ_DEPTH-1:0] dropped;
  logic [SQ_DEPTH-1:0] allocated;
  sq_info_t [SQ_DEPTH-1:0] allocated_info;
  logic [SQ_INDEX_WIDTH-1:0] head_index;

  // A split store leaves with its second transfer
  assign head_index = ref_head_q[SQ_INDEX_WIDTH-1:0];
  assign commit_transfer = sq_sb_commit_valid_o && sb_sq_commit_ready_i;
  assign commit_fire = commit_transfer && (!split[head_index] || ref_second_q);

  always_comb begin
    retire_count = '0;
    for (int slot = 0; slot < RETIRE_WIDTH; slot++) begin
      retire_count = retire_count + count_ptr_t'(top_sq_retire_valid_i[slot]);
    end
    retire_after = ref_retire_q + retire_count;
    alloc_base   = top_sq_flush_valid_i ? count_ptr_t'(top_sq_flush_index_i) : ref_tail_q;
    alloc_count  = '0;
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      alloc_pointer[slot] = alloc_base + alloc_count;
      alloc_count = alloc_count + count_ptr_t'(top_sq_alloc_valid_i[slot]);
    end
    for (int e = 0; e < SQ_DEPTH; e++) begin
      dropped[e] = top_sq_flush_valid_i &&
          ((entry_pointer[e] - count_ptr_t'(top_sq_flush_index_i)) <
           (ref_tail_q - count_ptr_t'(top_sq_flush_index_i)));
      allocated[e] = 1'b0;
      allocated_info[e] = ref_info_q[e];
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        if (top_sq_alloc_valid_i[slot] &&
            (alloc_pointer[slot][SQ_INDEX_WIDTH-1:0] == SQ_INDEX_WIDTH'(e))) begin
          allocated[e] = 1'b1;
          allocated_info[e] = top_sq_alloc_info_i[slot];
          allocated_info[e].opcode.fence_pred = '0;
          allocated_info[e].opcode.fence_succ = '0;
        end
      end
    end
  end

  // Decode parks, results and data per entry
  logic [SQ_DEPTH-1:0] park_hit;
  logic [SQ_DEPTH-1:0] result_hit;
  logic [SQ_DEPTH-1:0] result_walk;
  logic [SQ_DEPTH-1:0] data_hit;
  logic [SQ_DEPTH-1:0][2:0] next_state;
  addr_t [SQ_DEPTH-1:0] next_addr;
  logic [SQ_DEPTH-1:0] next_addr_fault;
  logic [SQ_DEPTH-1:0][PPN_WIDTH-1:0] next_page;

  always_comb begin
    for (int e = 0; e < SQ_DEPTH; e++) begin
      park_hit[e] = 1'b0;
      result_hit[e] = 1'b0;
      result_walk[e] = 1'b0;
      next_state[e] = ref_state_q[e];
      next_addr[e] = ref_addr_q[e];
      next_addr_fault[e] = ref_addr_fault_q[e];
      next_page[e] = ref_next_page_q[e];
      data_hit[e] = top_sq_data_valid_i && (top_sq_data_i.index.index == SQ_INDEX_WIDTH'(e));
      for (int p = 0; p < PIPE_COUNT; p++) begin
        if (agu_sq_park_valid_ag_i[p] &&
            (agu_sq_park_ag_i[p].index[SQ_INDEX_WIDTH-1:0] == SQ_INDEX_WIDTH'(e))) begin
          park_hit[e] = 1'b1;
          next_addr[e] = agu_sq_park_ag_i[p].addr;
          next_addr_fault[e] = agu_sq_park_ag_i[p].addr_fault;
        end
      end
      for (int p = 0; p < PIPE_COUNT; p++) begin
        if (agu_sq_result_valid_wb_i[p] && (agu_sq_result_wb_i[p].index.index == SQ_INDEX_WIDTH'(e))) begin
          result_hit[e] = 1'b1;
          result_walk[e] = agu_sq_result_wb_i[p].wait_on.kind == WAIT_WALK;
          next_addr[e] = agu_sq_result_wb_i[p].addr;
          next_addr_fault[e] = 1'b0;
          next_page[e] = agu_sq_result_wb_i[p].second_ppn;
          next_state[e] = agu_sq_result_wb_i[p].exception ? STATE_FAULT :
              (agu_sq_result_wb_i[p].done ? STATE_KNOWN : STATE_PARKED);
        end
      end
      if (allocated[e]) begin
        next_state[e] = STATE_PENDING;
      end else if (!result_hit[e] && park_hit[e]) begin
        next_state[e] = STATE_PARKED;
      end else if (!result_hit[e] && agu_sq_issue_grant_ag_i && offered_found &&
                   (offered_index == SQ_INDEX_WIDTH'(e))) begin
        next_state[e] = STATE_FLIGHT;
      end
    end
  end

  // Stage the two oldest unchecked stores that hold address and data
  // A split store is staged alone in slot 0, with its second part in slot 1.
  count_ptr_t ref_stage_q;
  count_ptr_t ref_check_q;
  logic [RETIRE_WIDTH-1:0] ref_check_valid_q;
  logic ref_pair_q;
  logic [RETIRE_WIDTH-1:0] stage_ready;
  logic [RETIRE_WIDTH-1:0] stage_split;
  logic [RETIRE_WIDTH-1:0][SQ_INDEX_WIDTH-1:0] stage_entry;
  logic [RETIRE_WIDTH-1:0] stage_expect;
  logic stage_pair;
  count_ptr_t stage_count;
  count_ptr_t live_span;
  logic stage_flushed;

  always_comb begin
    live_span = (top_sq_flush_valid_i ? count_ptr_t'(top_sq_flush_index_i) : ref_tail_q) - ref_head_q;
    for (int k = 0; k < RETIRE_WIDTH; k++) begin
      count_ptr_t pointer;
      pointer = ref_stage_q + count_ptr_t'(k);
      stage_entry[k] = pointer[SQ_INDEX_WIDTH-1:0];
      stage_ready[k] = ((pointer - ref_head_q) < live_span) && known[stage_entry[k]] &&
          (ref_data_valid_q[stage_entry[k]] || data_hit[stage_entry[k]]);
      stage_split[k] = split[stage_entry[k]];
    end
    stage_pair = stage_ready[0] && stage_split[0];
    stage_expect = {stage_pair || (stage_ready[0] && stage_ready[1] && !stage_split[1]),
                    stage_ready[0]};
    stage_count = count_ptr_t'(stage_expect[0]) + count_ptr_t'(stage_expect[1] && !stage_pair);
    stage_flushed = top_sq_flush_valid_i &&
        ((count_ptr_t'(top_sq_flush_index_i) - ref_head_q) < (ref_stage_q - ref_head_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_stage_q <= '0;
      ref_check_q <= '0;
      ref_check_valid_q <= '0;
      ref_pair_q <= 1'b0;
    end else begin
      ref_stage_q <= stage_flushed ? count_ptr_t'(top_sq_flush_index_i) : ref_stage_q + stage_count;
      ref_check_q <= stage_flushed ? count_ptr_t'(top_sq_flush_index_i) : ref_stage_q;
      ref_check_valid_q <= stage_expect;
      ref_pair_q <= stage_pair;
    end
  end

  mdp_index_t [SQ_DEPTH-1:0] stage_rf_word;

  for (genvar e = 0; e < SQ_DEPTH; e++) begin : g_stage_rf
    assign stage_rf_word[e] = u_dut.u_stage_mdp_index.g_bank[e%2].u_rf.g_flops.storage_q[e/2];
  end

  // Stores only, so the atomic check port is never ready
  always_comb begin
    if (rst_ni) begin
      assume (top_sq_alloc_info_i[0].opcode.op == MEM_STORE);
      assume (top_sq_alloc_info_i[1].opcode.op == MEM_STORE);
      assert (!sq_sb_atomic_check_ready_o);
      assert (sq_rchk_stage_valid_o == stage_expect);
      assert (sq_rchk_check_valid_o == ref_check_valid_q);
      assert (u_dut.u_stage.check_pair_q == ref_pair_q);
      assert (count_ptr_t'(sq_lq_check_ptr_o) == ref_check_q);
      assert (count_ptr_t'(u_dut.stage_ptr_q) == ref_stage_q);
      for (int e = 0; e < SQ_DEPTH; e++) begin
        if (ref_live_q[e]) begin
          assert (ref_info_q[e].opcode.op == MEM_STORE);
        end
      end
      // The registered upper mask names the entries at or above the head index
      for (int e = 0; e < SQ_DEPTH; e++) begin
        assert (u_dut.upper_q[e] == (SQ_INDEX_WIDTH'(e) >= head_index));
      end
      // The staged stores take their MDP index from the stage copy of the register file, whose
      // bank words of the live entries hold their allocated index
      for (int e = 0; e < SQ_DEPTH; e++) begin
        if (ref_live_q[e]) begin
          assert (stage_rf_word[e] == ref_info_q[e].mdp_index);
        end
      end
      for (int k = 0; k < RETIRE_WIDTH; k++) begin
        if (stage_expect[k]) begin
          assert (sq_rchk_stage_o[k].mdp_index ==
                  ref_info_q[stage_entry[(k == 1) && stage_pair ? 0 : k]].mdp_index);
        end
      end
      assert ((ref_check_q - ref_head_q) <= (ref_stage_q - ref_head_q));
      assert ((ref_stage_q - ref_head_q) <= occupancy);
      for (int k = 0; k < RETIRE_WIDTH; k++) begin
        if (stage_expect[k]) begin
          assert (count_ptr_t'(sq_rchk_stage_o[k].sq_ptr) ==
                  ref_stage_q + count_ptr_t'((k == 1) && !stage_pair));
          assert (sq_rchk_stage_o[k].dw_addr ==
                  (((k == 1) && stage_pair) ? entry_second_dw[stage_entry[0]] : entry_dw[stage_entry[k]]));
          assert (sq_rchk_stage_o[k].byte_mask ==
                  (((k == 1) && stage_pair) ? entry_second_bytes[stage_entry[0]] : entry_bytes[stage_entry[k]]));
        end
      end
    end
  end

  // Advance the reference queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_head_q <= '0;
      ref_retire_q <= '0;
      ref_tail_q <= '0;
      ref_live_q <= '0;
      ref_data_valid_q <= '0;
      ref_state_q <= '0;
      ref_walk_q <= '0;
      ref_fresh_q <= '0;
      walk_busy_q <= 1'b0;
      ref_second_q <= 1'b0;
      ref_cross_freed_q <= 1'b0;
    end else begin
      ref_cross_freed_q <= commit_fire && owns_side_entry[head_index];
      ref_head_q   <= ref_head_q + count_ptr_t'(commit_fire);
      ref_retire_q <= retire_after;
      ref_tail_q   <= alloc_base + alloc_count;
      walk_busy_q  <= tlb_sq_walk_busy_i;
      if (commit_transfer) begin
        ref_second_q <= split[head_index] && !ref_second_q;
      end
      for (int e = 0; e < SQ_DEPTH; e++) begin
        ref_live_q[e] <= allocated[e] ||
            (ref_live_q[e] && !dropped[e] && !(commit_fire && (entry_age[e] == '0)));
        ref_data_valid_q[e] <= !allocated[e] && (ref_data_valid_q[e] || data_hit[e]);
        ref_state_q[e] <= next_state[e];
        if (allocated[e] || result_hit[e] || !tlb_sq_walk_busy_i) begin
          ref_walk_q[e] <= !allocated[e] && result_hit[e] && result_walk[e];
        end
        ref_fresh_q[e] <= park_hit[e] && !result_hit[e];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ref_info_q <= allocated_info;
    for (int e = 0; e < SQ_DEPTH; e++) begin
      if (park_hit[e] || result_hit[e]) begin
        ref_addr_q[e] <= next_addr[e];
        ref_addr_fault_q[e] <= next_addr_fault[e];
      end
      if (result_hit[e]) begin
        ref_next_page_q[e] <= next_page[e];
      end
      if (data_hit[e]) begin
        ref_data_q[e] <= small_data_t'(top_sq_data_i.data);
      end
    end
  end

  // Environment: retire, flush and allocation stay inside the queue
  always_comb begin
    if (rst_ni) begin
      assume (retire_count <= (ref_tail_q - ref_retire_q));
      for (int slot = 0; slot < RETIRE_WIDTH; slot++) begin
        count_ptr_t retiring;
        retiring = ref_retire_q + ((slot == 1) ? count_ptr_t'(top_sq_retire_valid_i[0]) : '0);
        if (top_sq_retire_valid_i[slot]) begin
          assume (known[retiring[SQ_INDEX_WIDTH-1:0]]);
        end
      end
      if (top_sq_flush_valid_i) begin
        assume ((count_ptr_t'(top_sq_flush_index_i) - retire_after) <= (ref_tail_q - retire_after));
      end
      assume ({1'b0, alloc_count} <= {1'b0, count_ptr_t'(SQ_DEPTH)} -
              {1'b0, alloc_base - ref_head_q});
    end
  end

  // Environment: the load pipe carries no store operand, so the AGU holds its store-side lanes
  // at zero
  always_comb begin
    for (int p = ADDR_PIPE_COUNT; p < PIPE_COUNT; p++) begin
      assume (agu_sq_info_index_ag_i[p] == '0);
      assume (!agu_sq_park_valid_ag_i[p] && (agu_sq_park_ag_i[p] == '0));
      assume (!agu_sq_result_valid_wb_i[p] && (agu_sq_result_wb_i[p] == '0));
      assume (agu_sq_way_wb_i[p] == '0);
    end
  end

  // Environment: parks, results and data name live entries in the right state
  always_comb begin
    if (rst_ni) begin
      for (int p = 0; p < PIPE_COUNT; p++) begin
        logic [SQ_INDEX_WIDTH-1:0] park_index;
        logic [SQ_INDEX_WIDTH-1:0] result_index;
        park_index   = agu_sq_park_ag_i[p].index[SQ_INDEX_WIDTH-1:0];
        result_index = agu_sq_result_wb_i[p].index.index;
        if (agu_sq_park_valid_ag_i[p]) begin
          assume (ref_live_q[park_index] && (ref_state_q[park_index] == STATE_PENDING));
          assume (count_ptr_t'(agu_sq_park_ag_i[p].index) == entry_pointer[park_index]);
        end
        if (agu_sq_result_valid_wb_i[p]) begin
          assume (ref_live_q[result_index] && ((ref_state_q[result_index] == STATE_PENDING) ||
                  (ref_state_q[result_index] == STATE_FLIGHT)));
          assume (count_ptr_t'(agu_sq_result_wb_i[p].index) == entry_pointer[result_index]);
        end
        // A finished store carries the lanes of both its parts
        if (agu_sq_result_valid_wb_i[p] && agu_sq_result_wb_i[p].done &&
            !agu_sq_result_wb_i[p].exception) begin
          assume (agu_sq_result_wb_i[p].byte_mask ==
                  (store_bytes(ref_info_q[result_index].opcode.size,
                               agu_sq_result_wb_i[p].addr[DW_OFFSET_WIDTH-1:0]) |
                   second_bytes(ref_info_q[result_index].opcode.size,
                                agu_sq_result_wb_i[p].addr[DW_OFFSET_WIDTH-1:0])));
        end
      end
      assume (!(agu_sq_park_valid_ag_i[0] && agu_sq_park_valid_ag_i[1]) ||
              (agu_sq_park_ag_i[0].index != agu_sq_park_ag_i[1].index));
      assume (!(agu_sq_result_valid_wb_i[0] && agu_sq_result_valid_wb_i[1]) ||
              (agu_sq_result_wb_i[0].index != agu_sq_result_wb_i[1].index));
      assume (!agu_sq_issue_grant_ag_i || sq_agu_issue_valid_ag_o);
      if (top_sq_data_valid_i) begin
        assume (ref_live_q[top_sq_data_i.index.index] && !ref_data_valid_q[top_sq_data_i.index.index]);
        assume (count_ptr_t'(top_sq_data_i.index) == entry_pointer[top_sq_data_i.index.index]);
      end
    end
    // Two-bit store data
    assume (top_sq_data_i.data[XLEN-1:DATA_WIDTH] == '0);
  end

  // Environment: a page-crossing store finishes only when the side table can take it
  // The pipes give the last free entry only to the oldest unretired store, pipe 0 first. They
  // decide a cycle earlier, against no more free entries than the queue holds now.
  always_comb begin
    logic [CROSS_COUNT_WIDTH-1:0] free;
    free = side_free;
    if (rst_ni) begin
      for (int p = 0; p < PIPE_COUNT; p++) begin
        logic [SQ_INDEX_WIDTH-1:0] result_index;
        result_index = agu_sq_result_wb_i[p].index.index;
        if (agu_sq_result_valid_wb_i[p] && agu_sq_result_wb_i[p].done &&
            !agu_sq_result_wb_i[p].exception && !dropped[result_index] &&
            (second_bytes(ref_info_q[result_index].opcode.size,
                          agu_sq_result_wb_i[p].addr[DW_OFFSET_WIDTH-1:0]) != '0) &&
            (&agu_sq_result_wb_i[p].addr[PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH])) begin
          assume ((free >= CROSS_COUNT_WIDTH'(2)) ||
                  ((free == CROSS_COUNT_WIDTH'(1)) && (entry_pointer[result_index] == ref_retire_q)));
          free = free - CROSS_COUNT_WIDTH'(1);
        end
      end
    end
  end

  // Queue order and occupancy
  always_comb begin
    if (rst_ni) begin
      assert (count_ptr_t'(u_dut.head) == ref_head_q);
      assert (count_ptr_t'(u_dut.retire_ptr_q) == ref_retire_q);
      assert (count_ptr_t'(u_dut.tail) == ref_tail_q);
      assert (count_ptr_t'(sq_top_tail_o) == ref_tail_q);
      assert (count_ptr_t'(sq_lq_head_o) == ref_head_q);
      assert (occupancy <= count_ptr_t'(SQ_DEPTH));
      assert ((ref_retire_q - ref_head_q) <= occupancy);
      assert ({1'b0, sq_top_free_count_o} == {1'b0, count_ptr_t'(SQ_DEPTH)} - {1'b0, occupancy});
      for (int e = 0; e < SQ_DEPTH; e++) begin
        assert (valid[e] == ref_live_q[e]);
        assert (ref_live_q[e] == in_span[e]);
        assert (sq_lq_data_valid_o[e] == (ref_live_q[e] && ref_data_valid_q[e]));
        assert (u_dut.walk_wait_q[e] == ref_walk_q[e]);
        if (ref_live_q[e]) begin
          assert (info[e] == pipe_view(ref_info_q[e]));
          assert (addr_state[e] == ref_state_q[e]);
          assert (data_valid[e] == ref_data_valid_q[e]);
          if (ref_state_q[e] != STATE_PENDING) begin
            assert (addr[e] == ref_addr_q[e]);
            assert (addr_fault[e] == ref_addr_fault_q[e]);
          end
          if (ref_data_valid_q[e]) begin
            assert (data[e] == data_t'(ref_data_q[e]));
          end
        end
        if (committed[e]) begin
          assert (known[e]);
        end
      end
    end
  end

  // Side table: every finished page-crossing store holds exactly one entry with the page of its
  // second part, every valid entry belongs to such a store, and a full table holds a store that
  // is not younger than the oldest unretired one
  logic [CROSS_ENTRIES-1:0] side_valid;
  logic [CROSS_ENTRIES-1:0][SQ_INDEX_WIDTH-1:0] side_owner;
  logic [CROSS_ENTRIES-1:0][PPN_WIDTH-1:0] side_page;
  logic [CROSS_ENTRIES-1:0] side_owner_unretired;

  for (genvar k = 0; k < CROSS_ENTRIES; k++) begin : g_side
    assign side_valid[k] = u_dut.u_cross.valid_q[k];
    assign side_owner[k] = u_dut.u_cross.owner_q[k];
    assign side_page[k] = u_dut.u_cross.ppn_q[k];
    assign side_owner_unretired[k] = entry_age[side_owner[k]] > (ref_retire_q - ref_head_q);
  end

  always_comb begin
    if (rst_ni) begin
      assert (!u_dut.cross_take_dropped);
      for (int k = 0; k < CROSS_ENTRIES; k++) begin
        if (side_valid[k]) begin
          assert (owns_side_entry[side_owner[k]]);
          assert (side_page[k] == ref_next_page_q[side_owner[k]]);
        end
      end
      for (int e = 0; e < SQ_DEPTH; e++) begin
        if (owns_side_entry[e]) begin
          assert ((side_valid[0] && (side_owner[0] == SQ_INDEX_WIDTH'(e))) !=
                  (side_valid[1] && (side_owner[1] == SQ_INDEX_WIDTH'(e))));
        end
      end
      if (&side_valid) begin
        assert (side_owner[0] != side_owner[1]);
        assert (!(&side_owner_unretired));
      end
    end
  end

  // Oldest unknown address and oldest offered store
  always_comb begin
    if (rst_ni) begin
      assert (sq_lq_oldest_unknown_valid_o == unknown_found);
      if (unknown_found) begin
        assert (count_ptr_t'(sq_lq_oldest_unknown_o) == entry_pointer[unknown_index]);
      end
      assert (sq_agu_issue_valid_ag_o == offered_found);
      if (offered_found) begin
        assert (count_ptr_t'(sq_agu_issue_ag_o.index) == entry_pointer[offered_index]);
        assert (sq_agu_issue_ag_o.info == pipe_view(ref_info_q[offered_index]));
        assert (sq_agu_issue_ag_o.addr == ref_addr_q[offered_index]);
        assert (sq_agu_issue_ag_o.addr_fault == ref_addr_fault_q[offered_index]);
      end
    end
  end

  // Forwarding reference, youngest older store with a part that overlaps the load at TAG
  typedef struct packed {
    logic lookup;
    logic overlap;
    logic covers;
    logic data_present;
    logic second;
    count_ptr_t store;
    small_data_t data;
    logic [DW_OFFSET_WIDTH-1:0] offset;
  } fwd_expect_t;

  fwd_expect_t [PIPE_COUNT-1:0] fwd_expect;
  fwd_expect_t [PIPE_COUNT-1:0] fwd_expect_q;

  always_comb begin
    for (int p = 0; p < PIPE_COUNT; p++) begin
      dw_addr_t load_dw;
      load_dw = dw_addr_t'(agu_sq_fwd_tag_i[p].paddr >> DW_OFFSET_WIDTH);
      fwd_expect[p] = '0;
      fwd_expect[p].lookup = agu_sq_fwd_valid_tag_i[p];
      for (int age = 0; age < SQ_DEPTH; age++) begin
        for (int e = 0; e < SQ_DEPTH; e++) begin
          count_ptr_t gap;
          byte_mask_t part_bytes;
          gap = count_ptr_t'(agu_sq_fwd_tag_i[p].sq_boundary) - entry_pointer[e];
          part_bytes = '0;
          if (entry_dw[e] == load_dw) begin
            part_bytes = entry_bytes[e];
          end else if (split[e] && (entry_second_dw[e] == load_dw)) begin
            part_bytes = entry_second_bytes[e];
          end
          if ((entry_age[e] == count_ptr_t'(age)) && known[e] && (gap != '0) &&
              (gap <= count_ptr_t'(SQ_DEPTH)) &&
              ((part_bytes & agu_sq_fwd_tag_i[p].byte_mask) != '0)) begin
            fwd_expect[p].overlap = agu_sq_fwd_valid_tag_i[p];
            fwd_expect[p].covers = (agu_sq_fwd_tag_i[p].byte_mask & ~part_bytes) == '0;
            fwd_expect[p].data_present = ref_data_valid_q[e];
            fwd_expect[p].second = entry_dw[e] != load_dw;
            fwd_expect[p].store = entry_pointer[e];
            fwd_expect[p].data = ref_data_q[e];
            fwd_expect[p].offset = ref_addr_q[e][DW_OFFSET_WIDTH-1:0];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_expect_q <= '0;
    end else begin
      fwd_expect_q <= fwd_expect;
    end
  end

  // Forwarding answer in DATA
  // Two-bit data sits in the lowest byte, so the rotation to the store's lanes is a shift.
  always_comb begin
    if (rst_ni) begin
      for (int p = 0; p < PIPE_COUNT; p++) begin
        assert (sq_agu_fwd_data_o[p].overlap == fwd_expect_q[p].overlap);
        assert (sq_agu_fwd_data_o[p].hit == (fwd_expect_q[p].overlap && fwd_expect_q[p].covers &&
                fwd_expect_q[p].data_present));
        if (sq_agu_fwd_data_o[p].hit) begin
          assert (fwd_expect_q[p].covers);
          assert (sq_agu_fwd_data_o[p].lanes ==
                  (data_t'(fwd_expect_q[p].data) << {fwd_expect_q[p].offset, 3'b000}));
        end
        if (!fwd_expect_q[p].overlap || (fwd_expect_q[p].covers && fwd_expect_q[p].data_present))
        begin
          assert (sq_agu_fwd_data_o[p].wait_on.kind == WAIT_NONE);
        end else begin
          assert (sq_agu_fwd_data_o[p].wait_on.kind ==
                  (fwd_expect_q[p].covers ? WAIT_STORE_DATA : WAIT_SQ_LEAVE));
          assert (sq_agu_fwd_data_o[p].wait_on.id == WAIT_ID_WIDTH'(fwd_expect_q[p].store));
        end
      end
    end
  end

  // A way that meets a matching drop is unknown from the next cycle, unless the entry was
  // written again in that cycle
  logic [SQ_DEPTH-1:0] way_drop_hit_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      way_drop_hit_q[i] <= rst_ni && dc_way_drop_i.valid && u_dut.way_q[i].known
          && (dc_way_drop_i.way == u_dut.way_q[i].way)
          && (dc_way_drop_i.set == u_dut.addr_q[i][LINE_OFFSET_WIDTH+:SET_INDEX_WIDTH])
          && !u_dut.alloc_hit[i] && !u_dut.result_hit[i];
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int i = 0; i < SQ_DEPTH; i++) begin
        if (way_drop_hit_q[i]) begin
          assert (!u_dut.way_q[i].known);
        end
      end
      cover (way_drop_hit_q != '0);
    end
  end

  // Committed stores leave from the head in order, a split store in two transfers
  always_comb begin
    if (rst_ni) begin
      assert (sq_sb_commit_valid_o == ((ref_retire_q != ref_head_q) && ref_data_valid_q[head_index] &&
              (ref_check_q != ref_head_q)));
      assert (u_dut.u_commit.commit_second_q == ref_second_q);
      if (ref_second_q) begin
        assert (split[head_index] && (ref_retire_q != ref_head_q));
      end
      if (sq_sb_commit_valid_o) begin
        assert (sq_sb_commit_o.dw_addr ==
                (ref_second_q ? entry_second_dw[head_index] : entry_dw[head_index]));
        assert (sq_sb_commit_o.byte_mask ==
                (ref_second_q ? entry_second_bytes[head_index] : entry_bytes[head_index]));
        assert (sq_sb_commit_o.lanes ==
                (data_t'(ref_data_q[head_index]) << {ref_addr_q[head_index][DW_OFFSET_WIDTH-1:0], 3'b000}));
      end
    end
  end

  // Reach a full queue, a forwarding hit, a partial cover, a commit with a flush, a store one
  // lap behind the boundary, a wrapped oldest unknown address, split stores in the check, the
  // commit and forwarding, a full side table and candidates held back
  always_comb begin
    if (rst_ni) begin
      cover (occupancy == count_ptr_t'(SQ_DEPTH));
      cover (sq_agu_fwd_data_o[0].hit && (sq_agu_fwd_data_o[0].lanes != '0));
      cover (sq_agu_fwd_data_o[1].wait_on.kind == WAIT_SQ_LEAVE);
      cover (sq_agu_fwd_data_o[LOAD_PIPE].hit && (sq_agu_fwd_data_o[LOAD_PIPE].lanes != '0));
      cover (sq_agu_fwd_data_o[LOAD_PIPE].wait_on.kind == WAIT_STORE_DATA);
      cover (commit_fire && top_sq_flush_valid_i && (alloc_count == 2));
      cover ((occupancy == count_ptr_t'(SQ_DEPTH)) && fwd_expect[0].overlap &&
             (count_ptr_t'(agu_sq_fwd_tag_i[0].sq_boundary) == ref_tail_q) &&
             (fwd_expect[0].store == ref_head_q));
      cover (unknown_found && (unknown_index < head_index));
      cover (stage_expect == 2'b11);
      cover ((ref_retire_q != ref_head_q) && ref_data_valid_q[head_index] && (ref_check_q == ref_head_q));
      cover (stage_pair);
      cover (commit_transfer && ref_second_q && page_cross[head_index]);
      cover (sq_agu_fwd_data_o[0].hit && fwd_expect_q[0].second);
      cover (&side_valid);
      cover (parked[0] && walk_busy_q && ref_walk_q[0] && sq_agu_issue_valid_ag_o);
      cover (parked[0] && side_refused[0] && !ref_fresh_q[0] && sq_agu_issue_valid_ag_o);
    end
  end

endmodule
