// Load queue checker

module rdl_lq_checker
  import rdl_pkg::*;
  import rdl_lq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [DISPATCH_WIDTH-1:0] top_lq_alloc_valid_i,
    input lq_ptr_t lq_top_tail_o,
    input logic [LQ_INDEX_WIDTH:0] lq_top_free_count_o,
    input logic [PIPE_COUNT-1:0] lq_agu_issue_valid_ag_o,
    input lq_issue_t [PIPE_COUNT-1:0] lq_agu_issue_ag_o,
    input logic [PIPE_COUNT-1:0] agu_lq_issue_grant_ag_i,
    input logic [PIPE_COUNT-1:0] agu_lq_park_valid_ag_i,
    input park_t [PIPE_COUNT-1:0] agu_lq_park_ag_i,
    input logic [PIPE_COUNT-1:0] agu_lq_result_valid_wb_i,
    input lq_result_t [PIPE_COUNT-1:0] agu_lq_result_wb_i,
    input logic [RETIRE_WIDTH-1:0] top_lq_retire_valid_i,
    input lq_ptr_t [RETIRE_WIDTH-1:0] top_lq_retire_index_i,
    input logic top_lq_flush_valid_i,
    input lq_ptr_t top_lq_flush_index_i,
    input retire_status_t lq_top_status_o,
    input lq_collision_t lq_top_collision_o,

    // Internal state
    input lq_state_e entry_state_q[LQ_DEPTH],
    input logic entry_ordered_q[LQ_DEPTH],
    input logic entry_marked_q[LQ_DEPTH],
    input logic entry_oldest_q[LQ_DEPTH],
    input lq_ptr_t head_q,
    input lq_ptr_t tail_q,
    input logic [LQ_DEPTH-1:0] flush_drop
);

  localparam int unsigned COUNT_WIDTH = LQ_INDEX_WIDTH + 1;

  // Rebuild the queue span from the pointers
  logic [COUNT_WIDTH-1:0] occupancy;
  logic [COUNT_WIDTH-1:0] live_count;
  logic [LQ_DEPTH-1:0] in_span;
  lq_ptr_t [LQ_DEPTH-1:0] entry_ptr;

  assign occupancy = lq_ptr_distance(head_q, tail_q);

  always_comb begin
    live_count = '0;
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      entry_ptr[entry].index = LQ_INDEX_WIDTH'(entry);
      entry_ptr[entry].wrap = (LQ_INDEX_WIDTH'(entry) >= head_q.index) ? head_q.wrap : ~head_q.wrap;
      in_span[entry] = lq_ptr_older(entry_ptr[entry], tail_q);
      live_count = live_count + COUNT_WIDTH'(entry_state_q[entry] != LQ_EMPTY);
    end
  end

  // Count requests per cycle
  logic [COUNT_WIDTH-1:0] alloc_count;
  logic [COUNT_WIDTH-1:0] retire_count;
  lq_ptr_t [RETIRE_WIDTH-1:0] retire_expected;
  lq_ptr_t alloc_base;
  lq_ptr_t head_after_retire;

  always_comb begin
    alloc_count = '0;
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      alloc_count = alloc_count + COUNT_WIDTH'(top_lq_alloc_valid_i[slot]);
    end
    retire_count = '0;
    for (int slot = 0; slot < RETIRE_WIDTH; slot++) begin
      retire_expected[slot] = lq_ptr_add(head_q, retire_count);
      retire_count = retire_count + COUNT_WIDTH'(top_lq_retire_valid_i[slot]);
    end
    alloc_base = top_lq_flush_valid_i ? top_lq_flush_index_i : tail_q;
    head_after_retire = lq_ptr_add(head_q, retire_count);
  end

  // Queue span
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy <= COUNT_WIDTH'(LQ_DEPTH))
  else $error("LQ occupancy %0d over depth", occupancy);

  assert property (@(posedge clk_i) disable iff (!rst_ni) live_count == occupancy)
  else $error("LQ holds %0d live entries for span %0d", live_count, occupancy);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lq_top_free_count_o == COUNT_WIDTH'(LQ_DEPTH) - occupancy)
  else $error("LQ free count %0d does not match span", lq_top_free_count_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) lq_top_tail_o == tail_q)
  else $error("LQ tail output is not the tail register");

  for (genvar entry = 0; entry < LQ_DEPTH; entry++) begin : g_span
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (occupancy == COUNT_WIDTH'(LQ_DEPTH)) ||
        (in_span[entry] == (entry_state_q[entry] != LQ_EMPTY)))
    else $error("LQ entry %0d liveness does not match the span", entry);
  end

  // Allocation and flush
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_count <= COUNT_WIDTH'(LQ_DEPTH) - lq_ptr_distance(
      head_q, alloc_base
  ))
  else $error("LQ allocation overflows the queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni) top_lq_flush_valid_i |-> lq_ptr_distance(
      head_after_retire, top_lq_flush_index_i
  ) <= lq_ptr_distance(
      head_after_retire, tail_q
  ))
  else $error("LQ flush index outside the unretired span");

  // Retire in order, complete entries only
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_count <= occupancy)
  else $error("LQ retires more entries than it holds");

  for (genvar slot = 0; slot < RETIRE_WIDTH; slot++) begin : g_retire
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        top_lq_retire_valid_i[slot] |-> top_lq_retire_index_i[slot] == retire_expected[slot])
    else $error("LQ retire slot %0d names an entry other than the head", slot);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        top_lq_retire_valid_i[slot] |->
        lq_state_complete(
        entry_state_q[retire_expected[slot].index]
    ))
    else $error("LQ retire slot %0d on an entry that is not complete", slot);
  end

  // Parks and results name live entries in the expected states
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_pipe
    logic [LQ_INDEX_WIDTH-1:0] park_index;
    logic [LQ_INDEX_WIDTH-1:0] result_index;
    logic park_wrap;
    lq_state_e result_state;
    assign park_index = agu_lq_park_ag_i[pipe].index[LQ_INDEX_WIDTH-1:0];
    assign park_wrap = agu_lq_park_ag_i[pipe].index[LQ_INDEX_WIDTH];
    assign result_index = agu_lq_result_wb_i[pipe].index.index;
    assign result_state = entry_state_q[result_index];

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        agu_lq_park_valid_ag_i[pipe] && !flush_drop[park_index] |->
        (entry_state_q[park_index] == LQ_ADDR_WAIT) && (park_wrap == entry_ptr[park_index].wrap))
    else
      $error("LQ park on pipe %0d names entry %0d, which waits for no address", pipe, park_index);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        agu_lq_result_valid_wb_i[pipe] && !flush_drop[result_index] |->
        ((result_state == LQ_ADDR_WAIT) || (result_state == LQ_IN_FLIGHT)) &&
        (agu_lq_result_wb_i[pipe].index.wrap == entry_ptr[result_index].wrap))
    else
      $error(
          "LQ result on pipe %0d names entry %0d, which has no load in a pipe", pipe, result_index
      );

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        agu_lq_result_valid_wb_i[pipe] |->
        !(agu_lq_result_wb_i[pipe].performed && agu_lq_result_wb_i[pipe].exception))
    else $error("LQ result on pipe %0d is both performed and an exception", pipe);

    // The queue rebuilds the byte mask from the size and address
    // A part that replayed alone carries the lanes of that part only.
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        agu_lq_result_valid_wb_i[pipe] && agu_lq_result_wb_i[pipe].performed &&
        !flush_drop[result_index] && !rdl_lq.u_entries.entry_part_q[result_index] |->
        agu_lq_result_wb_i[pipe].byte_mask == size_byte_mask(
        rdl_lq.u_entries.entry_info_q[result_index].opcode.size,
        agu_lq_result_wb_i[pipe].addr[DW_OFFSET_WIDTH-1:0]
    ))
    else $error("LQ result on pipe %0d reads bytes other than its size and address name", pipe);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        agu_lq_result_valid_wb_i[pipe] && !agu_lq_result_wb_i[pipe].performed &&
        !agu_lq_result_wb_i[pipe].exception |->
        agu_lq_result_wb_i[pipe].wait_on.kind != WAIT_NONE)
    else $error("LQ result on pipe %0d has no outcome", pipe);

    // Candidate handshake
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        agu_lq_issue_grant_ag_i[pipe] |-> lq_agu_issue_valid_ag_o[pipe])
    else $error("LQ grant on candidate %0d, which is not valid", pipe);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lq_agu_issue_valid_ag_o[pipe] |->
        (entry_state_q[lq_agu_issue_ag_o[pipe].index.index] == LQ_READY))
    else $error("LQ candidate %0d is not a ready entry", pipe);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        agu_lq_issue_grant_ag_i[pipe] && !flush_drop[lq_agu_issue_ag_o[pipe].index.index] |=>
        entry_state_q[$past(
        lq_agu_issue_ag_o[pipe].index.index
    )] == LQ_IN_FLIGHT)
    else $error("LQ granted candidate %0d is not in flight", pipe);
  end

  for (genvar pipe = 1; pipe < PIPE_COUNT; pipe++) begin : g_pipe_pair
    for (genvar other = 0; other < pipe; other++) begin : g_other
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(agu_lq_park_valid_ag_i[other] && agu_lq_park_valid_ag_i[pipe] &&
            (agu_lq_park_ag_i[other].index == agu_lq_park_ag_i[pipe].index)))
      else $error("LQ parks from pipes %0d and %0d name one entry", other, pipe);

      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(agu_lq_result_valid_wb_i[other] && agu_lq_result_valid_wb_i[pipe] &&
            (agu_lq_result_wb_i[other].index == agu_lq_result_wb_i[pipe].index)))
      else $error("LQ results from pipes %0d and %0d name one entry", other, pipe);
    end

    // Candidates are ordered and distinct
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lq_agu_issue_valid_ag_o[pipe] |-> lq_agu_issue_valid_ag_o[pipe-1] &&
        lq_ptr_older(
        lq_agu_issue_ag_o[pipe-1].index, lq_agu_issue_ag_o[pipe].index
    ))
    else $error("LQ candidates %0d and %0d out of age order", pipe - 1, pipe);
  end

  // The load pipe sees plain loads only: its parks, its results and the candidate only it can take
  for (genvar pipe = ADDR_PIPE_COUNT; pipe < PIPE_COUNT; pipe++) begin : g_load_pipe
    a_load_pipe_candidate_plain :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lq_agu_issue_valid_ag_o[pipe] |->
        lq_agu_issue_ag_o[pipe].info.opcode.op == MEM_LOAD)
    else $error("LQ candidate %0d for the load pipe is not a plain load", pipe);

    a_load_pipe_park_plain :
    assert property (@(posedge clk_i) disable iff (!rst_ni) agu_lq_park_valid_ag_i[pipe] &&
        !flush_drop[agu_lq_park_ag_i[pipe].index[LQ_INDEX_WIDTH-1:0]] |->
        rdl_lq.u_entries.entry_info_q[agu_lq_park_ag_i[pipe].index[LQ_INDEX_WIDTH-1:0]].opcode.op ==
        MEM_LOAD)
    else $error("LQ park from the load pipe names an entry that is not a plain load");

    a_load_pipe_result_plain :
    assert property (@(posedge clk_i) disable iff (!rst_ni) agu_lq_result_valid_wb_i[pipe] &&
        !flush_drop[agu_lq_result_wb_i[pipe].index.index] |->
        rdl_lq.u_entries.entry_info_q[agu_lq_result_wb_i[pipe].index.index].opcode.op == MEM_LOAD)
    else $error("LQ result from the load pipe names an entry that is not a plain load");
  end

  // Load retire status
  assert property (@(posedge clk_i) disable iff (!rst_ni) lq_ptr_distance(
      head_q, lq_top_status_o.ready_index
  ) <= lq_ptr_distance(
      head_q, tail_q
  ))
  else $error("LQ ready index outside the queue span");

  // A replay names a performed entry that may not retire
  assert property (@(posedge clk_i) disable iff (!rst_ni) lq_top_status_o.replay_valid |->
      (entry_state_q[lq_top_status_o.replay_index.index] == LQ_PERFORMED) &&
      (lq_ptr_distance(
      head_q, lq_top_status_o.replay_index
  ) < lq_ptr_distance(
      head_q, tail_q
  )) && !lq_ptr_older(
      lq_top_status_o.replay_index, lq_top_status_o.ready_index
  ))
  else $error("LQ replay names an entry that is not performed or may retire");

  // An ordered load replays on a mark alone, never on exception bits
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lq_top_status_o.replay_valid && entry_ordered_q[lq_top_status_o.replay_index.index] |->
      entry_marked_q[lq_top_status_o.replay_index.index] &&
      !entry_oldest_q[lq_top_status_o.replay_index.index])
  else $error("LQ replays ordered entry %0d without a mark", lq_top_status_o.replay_index.index);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lq_top_collision_o.valid |-> !entry_ordered_q[lq_top_collision_o.index.index])
  else $error("LQ names ordered entry %0d as a collision", lq_top_collision_o.index.index);

  // Control outputs known out of reset
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {lq_top_tail_o, lq_top_free_count_o, lq_agu_issue_valid_ag_o, lq_top_status_o}
  ))
  else $error("LQ control output unknown");

  // Properties also proved by the formal harness at four entries

  // Pointer update from this cycle's retire, flush and allocation
  lq_ptr_t [DISPATCH_WIDTH-1:0] alloc_expected;
  lq_ptr_t tail_expected;

  always_comb begin
    logic [COUNT_WIDTH-1:0] earlier;
    earlier = '0;
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      alloc_expected[slot] = lq_ptr_add(alloc_base, earlier);
      earlier = earlier + COUNT_WIDTH'(top_lq_alloc_valid_i[slot]);
    end
    tail_expected = lq_ptr_add(alloc_base, alloc_count);
  end

  a_head_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> head_q == $past(
      head_after_retire
  ))
  else $error("LQ head did not advance by the retire count");

  a_tail_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> tail_q == $past(tail_expected))
  else $error("LQ tail is not the allocation base plus the allocation count");

  for (genvar slot = 0; slot < DISPATCH_WIDTH; slot++) begin : g_alloc_info
    a_alloc_info :
    assert property (@(posedge clk_i) disable iff (!rst_ni) top_lq_alloc_valid_i[slot] |=>
        rdl_lq.u_entries.entry_info_q[$past(
        alloc_expected[slot].index
    )] == lq_keep_info(
        $past(rdl_lq.top_lq_alloc_info_i[slot])
    ))
    else $error("LQ allocation slot %0d did not write its entry", slot);
  end

  // Ready entries that may issue, by the conservative rule or by color, unless a barrier holds them
  // An atomic waits for an SFENCE.VMA only and never for older store addresses.
  logic [LQ_DEPTH-1:0] ready_eligible;
  logic [LQ_DEPTH-1:0] entry_atomic;

  always_comb begin
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      logic stores_known;
      logic color_low;
      logic held;
      entry_atomic[entry] = lq_op_atomic(rdl_lq.u_entries.entry_info_q[entry].opcode.op);
      held = rdl_lq.sb_lq_fence_active_i || (entry_atomic[entry] ?
          (rdl_lq.lq_agu_sfence_valid_o && lq_ptr_older(rdl_lq.lq_agu_sfence_lq_o, entry_ptr[entry])
          ) : (rdl_lq.lq_agu_load_barrier_valid_o &&
               lq_ptr_older(rdl_lq.lq_agu_load_barrier_o, entry_ptr[entry])));
      stores_known = !rdl_lq.sq_lq_oldest_unknown_valid_i || !sq_ptr_older(
          rdl_lq.sq_lq_oldest_unknown_i, rdl_lq.u_entries.entry_info_q[entry].sq_boundary);
      color_low = rdl_lq.mdp_lq_color_enable_i && rdl_lq.u_entries.entry_color_q[entry].valid &&
          (rdl_lq.u_entries.entry_color_q[entry].color <= rdl_lq.mdp_lq_global_color_i);
      ready_eligible[entry] = (entry_state_q[entry] == LQ_READY) && !held &&
          (entry_atomic[entry] || stores_known || color_low);
    end
  end

  // Candidates are the two oldest eligible ready entries
  a_first_candidate_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lq_agu_issue_valid_ag_o[0] == (ready_eligible != '0))
  else $error("LQ first candidate valid does not match the eligible ready entries");

  a_second_candidate_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lq_agu_issue_valid_ag_o[1] == ($countones(
      ready_eligible
  ) > 1))
  else $error("LQ second candidate valid does not match the eligible ready entries");

  // Find the eligible ready entry with every address pipe candidate older than it
  logic past_address_valid;
  logic [LQ_INDEX_WIDTH-1:0] past_address_index;

  always_comb begin
    int found;
    found = 0;
    past_address_valid = 1'b0;
    past_address_index = '0;
    for (int offset = 0; offset < LQ_DEPTH; offset++) begin
      logic [LQ_INDEX_WIDTH-1:0] entry;
      entry = head_q.index + LQ_INDEX_WIDTH'(offset);
      if (ready_eligible[entry]) begin
        if (found == ADDR_PIPE_COUNT) begin
          past_address_valid = 1'b1;
          past_address_index = entry;
        end
        found++;
      end
    end
  end

  a_third_candidate_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lq_agu_issue_valid_ag_o[ADDR_PIPE_COUNT] == (past_address_valid &&
      (rdl_lq.u_entries.entry_info_q[past_address_index].opcode.op == MEM_LOAD)))
  else $error("LQ load pipe candidate valid does not match the third eligible ready entry");

  a_third_candidate_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lq_agu_issue_valid_ag_o[ADDR_PIPE_COUNT] |->
      (lq_agu_issue_ag_o[ADDR_PIPE_COUNT].index.index == past_address_index))
  else $error("LQ load pipe candidate is not the third eligible ready entry");

  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_candidate
    a_candidate_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lq_agu_issue_valid_ag_o[pipe] |->
        ready_eligible[lq_agu_issue_ag_o[pipe].index.index] &&
        (lq_agu_issue_ag_o[pipe].index == entry_ptr[lq_agu_issue_ag_o[pipe].index.index]) &&
        (lq_agu_issue_ag_o[pipe].info ==
         lq_read_info(
        rdl_lq.u_entries.entry_info_q[lq_agu_issue_ag_o[pipe].index.index]
    )))
    else $error("LQ candidate %0d is not an eligible ready entry", pipe);

    a_candidate_conservative :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lq_agu_issue_valid_ag_o[pipe] && !rdl_lq.mdp_lq_color_enable_i &&
        !lq_op_atomic(
        lq_agu_issue_ag_o[pipe].info.opcode.op
    ) |-> !(rdl_lq.sq_lq_oldest_unknown_valid_i && sq_ptr_older(
        rdl_lq.sq_lq_oldest_unknown_i, lq_agu_issue_ag_o[pipe].info.sq_boundary
    )))
    else $error("LQ candidate %0d issues past an older unknown store address", pipe);
  end

  for (genvar entry = 0; entry < LQ_DEPTH; entry++) begin : g_candidate_oldest
    a_first_candidate_oldest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ready_eligible[entry] && (lq_agu_issue_ag_o[0].index.index != LQ_INDEX_WIDTH'(entry)) |->
        lq_ptr_older(
        lq_agu_issue_ag_o[0].index, entry_ptr[entry]
    ))
    else $error("LQ entry %0d is older than the first candidate", entry);

    a_second_candidate_oldest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ready_eligible[entry] && lq_agu_issue_valid_ag_o[1] &&
        (lq_agu_issue_ag_o[0].index.index != LQ_INDEX_WIDTH'(entry)) &&
        (lq_agu_issue_ag_o[1].index.index != LQ_INDEX_WIDTH'(entry)) |->
        lq_ptr_older(
        lq_agu_issue_ag_o[1].index, entry_ptr[entry]
    ))
    else $error("LQ entry %0d is older than the second candidate", entry);
  end

  // Barrier pointers name the oldest barrier of their kind
  for (genvar entry = 0; entry < LQ_DEPTH; entry++) begin : g_barrier
    logic live;
    logic fence_orders;
    logic sfence;

    assign live = entry_state_q[entry] != LQ_EMPTY;
    assign fence_orders = live && lq_fence_orders(rdl_lq.u_entries.entry_info_q[entry].opcode);
    assign sfence = live && (rdl_lq.u_entries.entry_info_q[entry].opcode.op == MEM_SFENCE);

    a_load_barrier_oldest :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fence_orders || sfence |->
        rdl_lq.lq_agu_load_barrier_valid_o &&
        !lq_ptr_older(
        entry_ptr[entry], rdl_lq.lq_agu_load_barrier_o
    ))
    else $error("LQ barrier entry %0d is older than the load barrier or not covered", entry);

    a_sfence_barrier_oldest :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sfence |->
        rdl_lq.lq_agu_sfence_valid_o && !lq_ptr_older(
        entry_ptr[entry], rdl_lq.lq_agu_sfence_lq_o
    ))
    else $error("LQ SFENCE.VMA entry %0d is older than the SFENCE.VMA barrier", entry);

    // A FENCE needs no operand, and SFENCE.VMA and atomics never perform as loads
    a_fence_waits_commit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        live && (rdl_lq.u_entries.entry_info_q[entry].opcode.op == MEM_FENCE) |->
        entry_state_q[entry] == LQ_COMMIT_WAIT)
    else $error("LQ FENCE entry %0d left the commit wait", entry);

    a_sfence_parks :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sfence |->
        (entry_state_q[entry] == LQ_ADDR_WAIT) || (entry_state_q[entry] == LQ_COMMIT_WAIT))
    else $error("LQ SFENCE.VMA entry %0d entered a pipe", entry);

    a_atomic_not_performed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) live && entry_atomic[entry] |->
        (entry_state_q[entry] != LQ_PERFORMED))
    else $error("LQ atomic entry %0d performed as a load", entry);
  end

  for (genvar entry = 0; entry < LQ_DEPTH; entry++) begin : g_barrier_valid
    a_load_barrier_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rdl_lq.lq_agu_load_barrier_valid_o &&
        (rdl_lq.lq_agu_load_barrier_o.index == LQ_INDEX_WIDTH'(entry)) |->
        (entry_state_q[entry] != LQ_EMPTY) &&
        (lq_fence_orders(
        rdl_lq.u_entries.entry_info_q[entry].opcode
    ) || (rdl_lq.u_entries.entry_info_q[entry].opcode.op == MEM_SFENCE)))
    else $error("LQ load barrier names entry %0d, which is no barrier", entry);
  end

  // Side table entries belong to performed page-crossing loads
  a_side_take_placed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rdl_lq.side_take_dropped)
  else $error("LQ side table dropped the take of a page-crossing load");

  for (genvar k = 0; k < SIDE_TABLE_DEPTH; k++) begin : g_side
    a_side_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rdl_lq.side_valid[k] |->
        rdl_lq.u_entries.entry_part_q[rdl_lq.side_owner[k]] ||
        ((entry_state_q[rdl_lq.side_owner[k]] == LQ_PERFORMED) && lq_crosses_page(
        rdl_lq.u_entries.entry_info_q[rdl_lq.side_owner[k]].opcode.size,
        rdl_lq.u_entries.entry_addr_q[rdl_lq.side_owner[k]][PAGE_OFFSET_WIDTH-1:0]
    )))
    else $error("LQ side table entry %0d has no performed page-crossing owner", k);
  end

  // A split load with one part performed is a live load that owns a side table entry, and
  // its other part replays alone
  for (genvar entry = 0; entry < LQ_DEPTH; entry++) begin : g_part
    logic owns_side;

    always_comb begin
      owns_side = 1'b0;
      for (int k = 0; k < SIDE_TABLE_DEPTH; k++) begin
        owns_side = owns_side || (rdl_lq.side_valid[k] &&
            (rdl_lq.side_owner[k] == LQ_INDEX_WIDTH'(entry)));
      end
    end

    a_part_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rdl_lq.u_entries.entry_part_q[entry] |->
        (entry_state_q[entry] inside {LQ_READY, LQ_IN_FLIGHT, LQ_WAITING, LQ_PERFORMED}) &&
        (rdl_lq.u_entries.entry_info_q[entry].opcode.op == MEM_LOAD) && owns_side &&
        !size_fits_dw(
        rdl_lq.u_entries.entry_info_q[entry].opcode.size,
        rdl_lq.u_entries.entry_addr_q[entry][DW_OFFSET_WIDTH-1:0]
    ))
    else $error("LQ entry %0d holds a performed part but is no waiting split load", entry);
  end

  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_held
    a_held_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rdl_lq.agu_lq_held_valid_wb_i[pipe] &&
        !flush_drop[rdl_lq.agu_lq_result_wb_i[pipe].index.index] |->
        (entry_state_q[rdl_lq.agu_lq_result_wb_i[pipe].index.index] inside
         {LQ_ADDR_WAIT, LQ_IN_FLIGHT}) && !rdl_lq.u_entries.entry_part_q[rdl_lq.agu_lq_result_wb_i[pipe].index.index])
    else $error("LQ held first part on pipe %0d names an entry that is not in a pipe", pipe);

    a_part_result_split :
    assert property (@(posedge clk_i) disable iff (!rst_ni) agu_lq_result_valid_wb_i[pipe] &&
        agu_lq_result_wb_i[pipe].part.valid |-> !agu_lq_result_wb_i[pipe].performed &&
        !agu_lq_result_wb_i[pipe].exception &&
        !rdl_lq.u_entries.entry_part_q[agu_lq_result_wb_i[pipe].index.index])
    else $error("LQ part result on pipe %0d is not one part of a whole split load", pipe);
  end

  a_side_owners_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (&rdl_lq.side_valid) |->
      (rdl_lq.side_owner[0] != rdl_lq.side_owner[SIDE_TABLE_DEPTH-1]))
  else $error("LQ side table holds two entries for one load");

  // Only the oldest load-class entry takes the last free side table entry
  logic [PIPE_COUNT-1:0] side_last_take;

  always_comb begin
    int free;
    free = 0;
    for (int k = 0; k < SIDE_TABLE_DEPTH; k++) begin
      free = free + int'(!rdl_lq.side_valid[k]);
    end
    for (int p = 0; p < PIPE_COUNT; p++) begin
      side_last_take[p] = rdl_lq.cross_take[p] && (free == 1);
      if (rdl_lq.cross_take[p]) begin
        free = free - 1;
      end
    end
  end

  for (genvar p = 0; p < PIPE_COUNT; p++) begin : g_side_last
    a_side_last_oldest :
    assert property (@(posedge clk_i) disable iff (!rst_ni) side_last_take[p] |->
        rdl_lq.lq_agu_oldest_load_valid_o &&
        (rdl_lq.lq_agu_oldest_load_o.index == rdl_lq.cross_take_index[p]))
    else $error("LQ pipe %0d took the last side table entry for a load that is not the oldest", p);
  end

  // The ready index passes every entry that waits for its commit
  a_commit_wait_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (lq_top_status_o.ready_index != tail_q) && !top_lq_flush_valid_i |->
      entry_state_q[lq_top_status_o.ready_index.index] != LQ_COMMIT_WAIT)
  else $error("LQ ready index stops at an entry that waits for its commit");

  // Proof rules without a name above, restated under labels for the simulator runs
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_proof_grant
    a_grant_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        agu_lq_issue_grant_ag_i[pipe] && !flush_drop[lq_agu_issue_ag_o[pipe].index.index] |=>
        entry_state_q[$past(
        lq_agu_issue_ag_o[pipe].index.index
    )] == LQ_IN_FLIGHT);
  end

  a_ready_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lq_ptr_distance(
      head_q, lq_top_status_o.ready_index
  ) <= lq_ptr_distance(
      head_q, tail_q
  ));

  a_replay_performed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lq_top_status_o.replay_valid |->
      (entry_state_q[lq_top_status_o.replay_index.index] == LQ_PERFORMED) &&
      (lq_top_status_o.replay_index == entry_ptr[lq_top_status_o.replay_index.index]));

endmodule

bind rdl_lq rdl_lq_checker u_lq_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .top_lq_alloc_valid_i(top_lq_alloc_valid_i),
    .lq_top_tail_o(lq_top_tail_o),
    .lq_top_free_count_o(lq_top_free_count_o),
    .lq_agu_issue_valid_ag_o(lq_agu_issue_valid_ag_o),
    .lq_agu_issue_ag_o(lq_agu_issue_ag_o),
    .agu_lq_issue_grant_ag_i(agu_lq_issue_grant_ag_i),
    .agu_lq_park_valid_ag_i(agu_lq_park_valid_ag_i),
    .agu_lq_park_ag_i(agu_lq_park_ag_i),
    .agu_lq_result_valid_wb_i(agu_lq_result_valid_wb_i),
    .agu_lq_result_wb_i(agu_lq_result_wb_i),
    .top_lq_retire_valid_i(top_lq_retire_valid_i),
    .top_lq_retire_index_i(top_lq_retire_index_i),
    .top_lq_flush_valid_i(top_lq_flush_valid_i),
    .top_lq_flush_index_i(top_lq_flush_index_i),
    .lq_top_status_o(lq_top_status_o),
    .lq_top_collision_o(lq_top_collision_o),
    .entry_state_q(u_entries.entry_state_q),
    .entry_ordered_q(u_entries.entry_ordered_q),
    .entry_marked_q(u_entries.entry_marked_q),
    .entry_oldest_q(u_entries.entry_oldest_q),
    .head_q(head_q),
    .tail_q(tail_q),
    .flush_drop(flush_drop)
);
