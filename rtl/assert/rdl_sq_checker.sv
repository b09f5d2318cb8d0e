// Store queue assertions

module rdl_sq_checker
  import rdl_pkg::*;
  import rdl_sq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // verilator lint_off UNUSEDSIGNAL
    // Only some fields of the wide structures are checked
    // Ports
    input logic sq_agu_issue_valid_ag_o,
    input sq_issue_t sq_agu_issue_ag_o,
    input logic agu_sq_issue_grant_ag_i,
    input sq_ptr_t [PIPE_COUNT-1:0] agu_sq_info_index_ag_i,
    input logic [PIPE_COUNT-1:0] agu_sq_park_valid_ag_i,
    input park_t [PIPE_COUNT-1:0] agu_sq_park_ag_i,
    input logic top_sq_data_valid_i,
    input data_issue_t top_sq_data_i,
    input logic [PIPE_COUNT-1:0] agu_sq_result_valid_wb_i,
    input sq_result_t [PIPE_COUNT-1:0] agu_sq_result_wb_i,
    input store_way_t [PIPE_COUNT-1:0] agu_sq_way_wb_i,
    input logic sq_lq_oldest_unknown_valid_o,
    input sq_ptr_t sq_lq_oldest_unknown_o,
    input logic [RETIRE_WIDTH-1:0] top_sq_retire_valid_i,
    input sq_ptr_t [RETIRE_WIDTH-1:0] top_sq_retire_index_i,
    input logic top_sq_flush_valid_i,
    input sq_ptr_t top_sq_flush_index_i,
    input logic sq_sb_commit_valid_o,
    input sb_commit_t sq_sb_commit_o,
    input logic sb_sq_commit_ready_i,
    input logic [RETIRE_WIDTH-1:0] sq_rchk_stage_valid_o,
    input logic sb_sq_atomic_check_valid_i,
    input atomic_check_t sb_sq_atomic_check_i,
    input logic sq_sb_atomic_check_ready_o,

    // Internal state
    input sq_ptr_t head,
    input sq_ptr_t tail,
    input sq_ptr_t retire_ptr_q,
    input sq_ptr_t alloc_base,
    input logic [SQ_INDEX_WIDTH:0] alloc_count,
    input logic [SQ_INDEX_WIDTH:0] retire_count,
    input logic [SQ_DEPTH-1:0] valid,
    input logic [SQ_DEPTH-1:0] data_valid_q,
    input logic [SQ_DEPTH-1:0] pending,
    input logic [SQ_DEPTH-1:0] flight,
    input logic [SQ_DEPTH-1:0] known,
    input logic [SQ_DEPTH-1:0] unknown,
    input logic [SQ_DEPTH-1:0] walk_wait_q,
    input logic [SQ_DEPTH-1:0] issue_pick,
    input logic [SQ_DEPTH-1:0] unknown_pick,
    input logic [PIPE_COUNT-1:0][SQ_DEPTH-1:0] fwd_onehot,
    input sq_info_t entry_info[SQ_DEPTH],
    input logic [SQ_DEPTH-1:0] store_op,
    input logic [SQ_DEPTH-1:0] atomic_op,
    input sq_ptr_t stage_ptr_q,
    input logic stage_behind_head,
    input sq_ptr_t check_ptr_q,
    input cross_table_t cross_table,
    input logic [ADDR_PIPE_COUNT-1:0] cross_take,
    input logic cross_take_dropped
    // verilator lint_on UNUSEDSIGNAL
);

  default clocking @(posedge clk_i);
  endclocking

  // verilator lint_off SYNCASYNCNET
  // Assertions are disabled during reset, which the design uses asynchronously
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  // Distance from one pointer forward to another, modulo two laps
  function automatic int unsigned ahead(sq_ptr_t from, sq_ptr_t to);
    return int'(sq_ptr_distance(from, to));
  endfunction

  // Live entry named by a pointer
  function automatic logic names_entry(sq_ptr_t ptr, sq_ptr_t queue_head, sq_ptr_t queue_tail,
                                       logic [SQ_DEPTH-1:0] queue_valid);
    return (ptr.index < SQ_INDEX_WIDTH'(SQ_DEPTH)) && queue_valid[ptr.index] &&
        (ahead(queue_head, ptr) < ahead(queue_head, queue_tail));
  endfunction

  // Rebuild the valid bits from the pointers
  logic [SQ_DEPTH-1:0] valid_expected;

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      valid_expected[i] = ahead(head, '{wrap: head.wrap, index: SQ_INDEX_WIDTH'(i)}) <
          ahead(head, tail);
      if (SQ_INDEX_WIDTH'(i) < head.index) begin
        valid_expected[i] = ahead(head, '{wrap: ~head.wrap, index: SQ_INDEX_WIDTH'(i)}) <
            ahead(head, tail);
      end
    end
  end

  // Queue invariants
  a_pointer_range :
  assert property ((head.index < SQ_INDEX_WIDTH'(SQ_DEPTH))
      && (tail.index < SQ_INDEX_WIDTH'(SQ_DEPTH))
      && (retire_ptr_q.index < SQ_INDEX_WIDTH'(SQ_DEPTH)));
  a_depth :
  assert property (ahead(head, tail) <= SQ_DEPTH);
  a_retire_inside :
  assert property (ahead(head, retire_ptr_q) <= ahead(head, tail));
  a_valid_matches_pointers :
  assert property (valid == valid_expected);
  a_committed_known :
  assert property ((head != retire_ptr_q) && store_op[head.index] |-> known[head.index]);

  // Allocation and flush
  a_alloc_fits :
  assert property (ahead(head, alloc_base) + int'(alloc_count) <= SQ_DEPTH);
  a_flush_keeps_committed :
  assert property (top_sq_flush_valid_i |-> ahead(
      retire_ptr_q, top_sq_flush_index_i
  ) <= ahead(
      retire_ptr_q, tail
  ));
  a_retire_before_flush :
  assert property (top_sq_flush_valid_i |-> ahead(
      retire_ptr_q, top_sq_flush_index_i
  ) >= retire_count);

  // Retire names the next uncommitted stores in order
  a_retire_slot0 :
  assert property (top_sq_retire_valid_i[0] |-> top_sq_retire_index_i[0] == retire_ptr_q);
  a_retire_slot1 :
  assert property (top_sq_retire_valid_i[1] |-> top_sq_retire_index_i[1] == sq_ptr_add(
      retire_ptr_q, {{SQ_INDEX_WIDTH{1'b0}}, top_sq_retire_valid_i[0]}
  ));
  a_retire_inside_queue :
  assert property (int'(retire_count) <= ahead(retire_ptr_q, tail));
  for (genvar slot = 0; slot < RETIRE_WIDTH; slot++) begin : g_retire
    a_retire_address_known :
    assert property (top_sq_retire_valid_i[slot] && store_op[top_sq_retire_index_i[slot].index] |->
        known[top_sq_retire_index_i[slot].index]);
  end

  // Keep every store-side lane of the load pipe at zero
  for (genvar p = ADDR_PIPE_COUNT; p < PIPE_COUNT; p++) begin : g_load_pipe
    a_load_pipe_no_park :
    assert property (!agu_sq_park_valid_ag_i[p] && (agu_sq_park_ag_i[p] == '0));
    a_load_pipe_no_result :
    assert property (!agu_sq_result_valid_wb_i[p] && (agu_sq_result_wb_i[p] == '0));
    a_load_pipe_no_way :
    assert property (agu_sq_way_wb_i[p] == '0);
    a_load_pipe_no_info :
    assert property (agu_sq_info_index_ag_i[p] == '0);
  end

  for (genvar p = 0; p < PIPE_COUNT; p++) begin : g_fwd_pipe
    a_fwd_onehot :
    assert property ($onehot0(fwd_onehot[p]));
  end

  // Parks, results and data name live entries in the right state
  for (genvar p = 0; p < ADDR_PIPE_COUNT; p++) begin : g_pipe
    a_park_pending :
    assert property (agu_sq_park_valid_ag_i[p] |-> names_entry(
        sq_ptr_t'(agu_sq_park_ag_i[p].index), head, tail, valid
    ) && pending[agu_sq_park_ag_i[p].index[SQ_INDEX_WIDTH-1:0]]);
    a_result_outstanding :
    assert property (agu_sq_result_valid_wb_i[p] |-> names_entry(
        agu_sq_result_wb_i[p].index, head, tail, valid
    ) && (pending[agu_sq_result_wb_i[p].index.index] || flight[agu_sq_result_wb_i[p].index.index]));
    a_result_wait_kind :
    assert property (agu_sq_result_valid_wb_i[p] && !agu_sq_result_wb_i[p].done
        && !agu_sq_result_wb_i[p].exception |->
        agu_sq_result_wb_i[p].wait_on.kind inside {WAIT_RETRY, WAIT_WALK, WAIT_SIDE_TABLE});
    a_result_byte_mask :
    assert property (agu_sq_result_valid_wb_i[p] && agu_sq_result_wb_i[p].done
        && !agu_sq_result_wb_i[p].exception |->
        agu_sq_result_wb_i[p].byte_mask == (size_byte_mask(
        entry_info[agu_sq_result_wb_i[p].index.index].opcode.size,
        agu_sq_result_wb_i[p].addr[DW_OFFSET_WIDTH-1:0]
    ) | second_lanes(
        entry_info[agu_sq_result_wb_i[p].index.index].opcode.size,
        agu_sq_result_wb_i[p].addr[DW_OFFSET_WIDTH-1:0]
    )));
  end

  a_parks_distinct :
  assert property (agu_sq_park_valid_ag_i[0] && agu_sq_park_valid_ag_i[1] |->
      agu_sq_park_ag_i[0].index != agu_sq_park_ag_i[1].index);
  a_results_distinct :
  assert property (agu_sq_result_valid_wb_i[0] && agu_sq_result_valid_wb_i[1] |->
      agu_sq_result_wb_i[0].index != agu_sq_result_wb_i[1].index);
  a_data_once :
  assert property (top_sq_data_valid_i |-> names_entry(
      top_sq_data_i.index, head, tail, valid
  ) && !data_valid_q[top_sq_data_i.index.index]);

  // Replay candidate
  a_issue_onehot :
  assert property ($onehot0(issue_pick));
  a_issue_valid :
  assert property (sq_agu_issue_valid_ag_o == (issue_pick != '0));
  a_issue_grant :
  assert property (agu_sq_issue_grant_ag_i |-> sq_agu_issue_valid_ag_o);
  a_issue_wrap :
  assert property (sq_agu_issue_valid_ag_o |-> sq_agu_issue_ag_o.index == sq_ptr_t'(
      {(sq_agu_issue_ag_o.index.index >= head.index) ? head.wrap : ~head.wrap,
       sq_agu_issue_ag_o.index.index}));

  // Oldest unknown address
  a_unknown_onehot :
  assert property ($onehot0(unknown_pick));
  a_unknown_entry :
  assert property (sq_lq_oldest_unknown_valid_o && !stage_behind_head |->
      unknown[sq_lq_oldest_unknown_o.index]);
  a_unknown_atomic :
  assert property (stage_behind_head |->
      sq_lq_oldest_unknown_valid_o && (sq_lq_oldest_unknown_o == stage_ptr_q));
  a_unknown_wrap :
  assert property (sq_lq_oldest_unknown_valid_o && !stage_behind_head |->
      sq_lq_oldest_unknown_o == sq_ptr_t'(
      {(sq_lq_oldest_unknown_o.index >= head.index) ? head.wrap : ~head.wrap,
       sq_lq_oldest_unknown_o.index}));
  a_unknown_valid :
  assert property (sq_lq_oldest_unknown_valid_o == ((unknown != '0) || stage_behind_head));
  for (genvar i = 0; i < SQ_DEPTH; i++) begin : g_unknown
    a_unknown_oldest :
    assert property (unknown[i] && !stage_behind_head |-> !sq_ptr_older(
        sq_ptr_t'({
          (SQ_INDEX_WIDTH'(i) >= head.index) ? head.wrap : ~head.wrap, SQ_INDEX_WIDTH'(i)
        }),
        sq_lq_oldest_unknown_o
    ));
  end

  // Commit handshake
  // The way alone may change while the payload waits, and only to unknown
  a_commit_hold :
  assert property (sq_sb_commit_valid_o && !sb_sq_commit_ready_i |=>
      sq_sb_commit_valid_o && $stable(sq_sb_commit_o.dw_addr) &&
      $stable(sq_sb_commit_o.byte_mask) && $stable(sq_sb_commit_o.lanes) &&
      $stable(sq_sb_commit_o.way.way) && !$rose(sq_sb_commit_o.way.known));
  a_commit_head :
  assert property (sq_sb_commit_valid_o |-> (head != retire_ptr_q) &&
      (data_valid_q[head.index] || (entry_info[head.index].opcode.op == MEM_LR)));
  a_commit_checked :
  assert property (sq_sb_commit_valid_o |->
      sq_ptr_older(head, check_ptr_q) || atomic_op[head.index]);

  // Store check pointers
  a_check_follows_stage :
  assert property (ahead(check_ptr_q, stage_ptr_q) <= RETIRE_WIDTH);
  a_stage_inside_queue :
  assert property ((ahead(stage_ptr_q, head) <= SB_DEPTH) ||
      (ahead(head, stage_ptr_q) <= ahead(head, tail)));
  a_stage_in_order :
  assert property (sq_rchk_stage_valid_o[1] |-> sq_rchk_stage_valid_o[0]);
  a_atomic_names_stage :
  assert property (sb_sq_atomic_check_valid_i && sq_sb_atomic_check_ready_o |->
      sb_sq_atomic_check_i.sq_index == stage_ptr_q);

  // Properties also proved by the formal harness at four entries

  // Entry pointers take their wrap bit from the head
  sq_ptr_t [SQ_DEPTH-1:0] entry_pointer;
  logic [SQ_DEPTH-1:0] parked;

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      entry_pointer[i] = '{
          wrap: (SQ_INDEX_WIDTH'(i) >= head.index) ? head.wrap : ~head.wrap,
          index: SQ_INDEX_WIDTH'(i)
      };
    end
    parked = unknown & ~pending & ~flight;
  end

  // The registered upper mask names the entries at or above the head index
  for (genvar i = 0; i < SQ_DEPTH; i++) begin : g_upper
    a_upper_head :
    assert property (rdl_sq.upper_q[i] == (SQ_INDEX_WIDTH'(i) >= head.index));
  end

  // Page-crossing stores that the side table would refuse in this cycle
  // An entry freed by the commit of the last cycle still counts as taken, because the pick was
  // made before the commit handshake.
  logic [SQ_DEPTH-1:0] cross_held_back;
  logic commit_freed_q;

  always_ff @(posedge clk_i) begin
    commit_freed_q <= 1'b0;
    for (int k = 0; k < CROSS_ENTRIES; k++) begin
      if (rdl_sq.commit_fire && cross_table[k].valid && (cross_table[k].owner == head.index)) begin
        commit_freed_q <= 1'b1;
      end
    end
  end

  always_comb begin
    int unsigned free;
    free = CROSS_ENTRIES;
    for (int k = 0; k < CROSS_ENTRIES; k++) begin
      free = free - int'(cross_table[k].valid);
    end
    if (commit_freed_q && (free != 0)) begin
      free = free - 1;
    end
    for (int i = 0; i < SQ_DEPTH; i++) begin
      cross_held_back[i] = crosses_page(entry_info[i].opcode.size,
                                        rdl_sq.addr_q[i][PAGE_OFFSET_WIDTH-1:0]) &&
          !((free >= 2) || ((free == 1) && (retire_ptr_q.index == SQ_INDEX_WIDTH'(i))));
    end
  end

  // Replay candidate is the oldest parked store that neither waits for a walk nor is held back by
  // the side table
  a_issue_parked :
  assert property (sq_agu_issue_valid_ag_o |-> parked[sq_agu_issue_ag_o.index.index] &&
      (sq_agu_issue_ag_o.info == entry_info[sq_agu_issue_ag_o.index.index]));
  for (genvar i = 0; i < SQ_DEPTH; i++) begin : g_issue_oldest
    a_issue_oldest :
    assert property (parked[i] && !walk_wait_q[i] && !cross_held_back[i] &&
        (sq_agu_issue_ag_o.index.index != SQ_INDEX_WIDTH'(i)) |->
        sq_agu_issue_valid_ag_o && sq_ptr_older(
        sq_agu_issue_ag_o.index, entry_pointer[i]
    ));
  end

  // Youngest older overlapping store of each lookup, in age order from the head
  typedef struct packed {
    logic overlap;
    logic covers;
    logic data_present;
    sq_ptr_t store;
    data_t lanes;
  } fwd_expect_t;

  fwd_expect_t [PIPE_COUNT-1:0] fwd_expect;

  always_comb begin
    for (int p = 0; p < PIPE_COUNT; p++) begin
      fwd_req_t lookup;
      lookup = rdl_sq.agu_sq_fwd_tag_i[p];
      fwd_expect[p] = '0;
      for (int age = 0; age < SQ_DEPTH; age++) begin
        logic [SQ_INDEX_WIDTH:0] position;
        logic [SQ_INDEX_WIDTH-1:0] i;
        paddr_t store_addr;
        byte_mask_t store_bytes;
        position = {1'b0, head.index} + (SQ_INDEX_WIDTH + 1)'(age);
        if (position >= (SQ_INDEX_WIDTH + 1)'(SQ_DEPTH)) begin
          position = position - (SQ_INDEX_WIDTH + 1)'(SQ_DEPTH);
        end
        i = SQ_INDEX_WIDTH'(position);
        store_addr = rdl_sq.addr_q[i][PADDR_WIDTH-1:0];
        store_bytes = '0;
        if (store_addr[PADDR_WIDTH-1:DW_OFFSET_WIDTH] == lookup.paddr[PADDR_WIDTH-1:DW_OFFSET_WIDTH])
        begin
          store_bytes = size_byte_mask(entry_info[i].opcode.size, store_addr[DW_OFFSET_WIDTH-1:0]);
        end else if (second_dw(
                store_addr[PADDR_WIDTH-1:DW_OFFSET_WIDTH],
                crosses_page(entry_info[i].opcode.size, store_addr[PAGE_OFFSET_WIDTH-1:0]),
                cross_ppn_of(cross_table, i)
            ) == lookup.paddr[PADDR_WIDTH-1:DW_OFFSET_WIDTH]) begin
          store_bytes = second_lanes(entry_info[i].opcode.size, store_addr[DW_OFFSET_WIDTH-1:0]);
        end
        if (known[i] && sq_ptr_older(
                entry_pointer[i], lookup.sq_boundary
            ) && ((store_bytes & lookup.byte_mask) != '0)) begin
          fwd_expect[p] = '{
              overlap: 1'b1,
              covers: (lookup.byte_mask & ~store_bytes) == '0,
              data_present: data_valid_q[i],
              store: entry_pointer[i],
              lanes: rotate_lanes(rdl_sq.data_q[i], store_addr[DW_OFFSET_WIDTH-1:0])
          };
        end
      end
    end
  end

  // Forward from the youngest older store only when it covers the load and has data
  for (genvar p = 0; p < PIPE_COUNT; p++) begin : g_fwd_expect
    a_fwd_overlap :
    assert property (rdl_sq.agu_sq_fwd_valid_tag_i[p] |=>
        rdl_sq.sq_agu_fwd_data_o[p].overlap == $past(
        fwd_expect[p].overlap
    ));
    a_fwd_hit :
    assert property (rdl_sq.agu_sq_fwd_valid_tag_i[p] |=> rdl_sq.sq_agu_fwd_data_o[p].hit == $past(
        fwd_expect[p].overlap && fwd_expect[p].covers && fwd_expect[p].data_present
    ));
    a_fwd_lanes :
    assert property (rdl_sq.agu_sq_fwd_valid_tag_i[p] |=> !rdl_sq.sq_agu_fwd_data_o[p].hit ||
        (rdl_sq.sq_agu_fwd_data_o[p].lanes == $past(
        fwd_expect[p].lanes
    )));
    a_fwd_wait_store :
    assert property (rdl_sq.agu_sq_fwd_valid_tag_i[p] |=> !rdl_sq.sq_agu_fwd_data_o[p].overlap ||
        rdl_sq.sq_agu_fwd_data_o[p].hit ||
        (rdl_sq.sq_agu_fwd_data_o[p].wait_on.id == WAIT_ID_WIDTH'($past(
        fwd_expect[p].store
    ))));
  end

  // Committed stores leave from the head, one at a time and in order, a split store in two
  // transfers, first part first
  logic commit_second;
  logic head_split;
  addr_t head_addr;
  mem_size_e head_size;

  assign commit_second = rdl_sq.u_commit.commit_second_q;
  assign head_addr = rdl_sq.addr_q[head.index];
  assign head_size = entry_info[head.index].opcode.size;
  assign head_split = store_op[head.index] &&
      crosses_dw(head_size, head_addr[DW_OFFSET_WIDTH-1:0]);

  a_commit_advance :
  assert property (1'b1 |=> head == $past(
      (sq_sb_commit_valid_o && sb_sq_commit_ready_i && (!head_split || commit_second)) ?
          sq_ptr_add(head, (SQ_INDEX_WIDTH + 1)'(1)) : head
  ));
  a_commit_second_split :
  assert property (commit_second |-> head_split && sq_sb_commit_valid_o);
  a_commit_payload :
  assert property (sq_sb_commit_valid_o && store_op[head.index] |->
      (sq_sb_commit_o.dw_addr == (commit_second ? second_dw(
      head_addr[PADDR_WIDTH-1:DW_OFFSET_WIDTH],
      crosses_page(head_size, head_addr[PAGE_OFFSET_WIDTH-1:0]),
      cross_ppn_of(cross_table, head.index)
  ) : head_addr[PADDR_WIDTH-1:DW_OFFSET_WIDTH])) &&
      (sq_sb_commit_o.byte_mask == (commit_second ?
       second_lanes(head_size, head_addr[DW_OFFSET_WIDTH-1:0]) :
       size_byte_mask(head_size, head_addr[DW_OFFSET_WIDTH-1:0]))) &&
      (sq_sb_commit_o.lanes == rotate_lanes(rdl_sq.data_q[head.index],
                                            head_addr[DW_OFFSET_WIDTH-1:0])));

  // Every page-crossing store that finishes finds a side table entry, and each entry belongs
  // to one live page-crossing store
  a_cross_take_placed :
  assert property (!cross_take_dropped);
  for (genvar k = 0; k < CROSS_ENTRIES; k++) begin : g_cross
    a_cross_owner_live :
    assert property (cross_table[k].valid |-> valid[cross_table[k].owner] &&
        crosses_page(entry_info[cross_table[k].owner].opcode.size,
                     rdl_sq.addr_q[cross_table[k].owner][PAGE_OFFSET_WIDTH-1:0]));
    if (k > 0) begin : g_unique
      a_cross_owner_unique :
      assert property (cross_table[k].valid && cross_table[0].valid |->
          cross_table[k].owner != cross_table[0].owner);
    end
  end

  // Keep the page of the second part that each finished store was given
  logic [SQ_DEPTH-1:0][PPN_WIDTH-1:0] result_page_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < ADDR_PIPE_COUNT; p++) begin
      if (agu_sq_result_valid_wb_i[p] && agu_sq_result_wb_i[p].done) begin
        result_page_q[agu_sq_result_wb_i[p].index.index] <= agu_sq_result_wb_i[p].second_ppn;
      end
    end
  end

  // Every finished page-crossing store owns a side table entry with the page of its second part
  for (genvar i = 0; i < SQ_DEPTH; i++) begin : g_cross_store
    logic owned;

    always_comb begin
      owned = 1'b0;
      for (int k = 0; k < CROSS_ENTRIES; k++) begin
        owned |= cross_table[k].valid && (cross_table[k].owner == SQ_INDEX_WIDTH'(i));
      end
    end

    a_cross_owned :
    assert property (known[i] && store_op[i] &&
        crosses_page(entry_info[i].opcode.size, rdl_sq.addr_q[i][PAGE_OFFSET_WIDTH-1:0]) |-> owned);
  end
  for (genvar k = 0; k < CROSS_ENTRIES; k++) begin : g_cross_page
    a_cross_page :
    assert property (cross_table[k].valid |->
        cross_table[k].ppn == result_page_q[cross_table[k].owner]);
  end

  // A full side table holds a store that is not younger than the oldest unretired one, so that
  // store can always take an entry once the committed ones have left
  logic [CROSS_ENTRIES-1:0] owner_unretired;

  always_comb begin
    for (int k = 0; k < CROSS_ENTRIES; k++) begin
      owner_unretired[k] = ahead(head, entry_pointer[cross_table[k].owner]) > ahead(head, retire_ptr_q);
    end
  end

  a_cross_full_oldest :
  assert property (&{cross_table[1].valid, cross_table[0].valid} |-> !(&owner_unretired));

  // Parked stores held back by a busy walk or by the side table are not offered, unless parked
  // from AG in the last cycle
  logic [SQ_DEPTH-1:0] parked_fresh;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_fresh <= '0;
    end else begin
      for (int i = 0; i < SQ_DEPTH; i++) begin
        parked_fresh[i] <= rdl_sq.park_hit[i] && !rdl_sq.result_hit[i];
      end
    end
  end

  a_issue_walk_held :
  assert property (sq_agu_issue_valid_ag_o |->
      !($past(rdl_sq.tlb_sq_walk_busy_i) && walk_wait_q[sq_agu_issue_ag_o.index.index]));
  a_issue_side_held :
  assert property (sq_agu_issue_valid_ag_o && !parked_fresh[sq_agu_issue_ag_o.index.index] |->
      !cross_held_back[sq_agu_issue_ag_o.index.index]);

  // A split store is checked alone, its first part in slot 0 and its second in slot 1
  sq_index_t stage_index;
  logic stage_atomic;
  addr_t stage_addr;
  mem_size_e stage_size;

  assign stage_index = stage_ptr_q.index;
  assign stage_atomic = sb_sq_atomic_check_valid_i && sq_sb_atomic_check_ready_o;
  assign stage_addr = rdl_sq.addr_q[stage_index];
  assign stage_size = entry_info[stage_index].opcode.size;

  a_stage_split_pair :
  assert property (sq_rchk_stage_valid_o[0] && !stage_atomic && store_op[stage_index] &&
      crosses_dw(stage_size, stage_addr[DW_OFFSET_WIDTH-1:0]) |->
      sq_rchk_stage_valid_o[1] &&
      (rdl_sq.sq_rchk_stage_o[0].sq_ptr == stage_ptr_q) &&
      (rdl_sq.sq_rchk_stage_o[1].sq_ptr == stage_ptr_q) &&
      (rdl_sq.sq_rchk_stage_o[1].dw_addr == second_dw(
      stage_addr[PADDR_WIDTH-1:DW_OFFSET_WIDTH],
      crosses_page(stage_size, stage_addr[PAGE_OFFSET_WIDTH-1:0]),
      result_page_q[stage_index]
  )) && (rdl_sq.sq_rchk_stage_o[1].byte_mask ==
         second_lanes(stage_size, stage_addr[DW_OFFSET_WIDTH-1:0])));

endmodule

bind rdl_sq rdl_sq_checker u_checker (.*);
