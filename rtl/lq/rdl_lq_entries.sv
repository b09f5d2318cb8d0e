// Load queue entries

module rdl_lq_entries
  import rdl_pkg::*;
  import rdl_lq_pkg::*;
  import rdl_rchk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Queue pointers, allocation, retire and flush
    input logic [LQ_INDEX_WIDTH-1:0] head_index_i,
    input logic retired_i,
    input logic [DISPATCH_WIDTH-1:0] top_lq_alloc_valid_i,
    input lq_ptr_t [DISPATCH_WIDTH-1:0] alloc_ptr_i,
    input lq_info_t [DISPATCH_WIDTH-1:0] top_lq_alloc_info_i,
    input logic [RETIRE_WIDTH-1:0] top_lq_retire_valid_i,
    input lq_ptr_t [RETIRE_WIDTH-1:0] retire_ptr_i,
    input logic [LQ_DEPTH-1:0] flush_drop_i,

    // Grants of the replay candidates
    input logic [PIPE_COUNT-1:0] agu_lq_issue_grant_ag_i,
    input logic [PIPE_COUNT-1:0][LQ_DEPTH-1:0] candidate_onehot_i,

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

    // Wake-up levels
    input logic [SQ_DEPTH-1:0] sq_lq_data_valid_i,
    input sq_ptr_t sq_lq_head_i,
    input logic [SB_DEPTH-1:0] sb_lq_valid_i,
    input logic [MSHR_COUNT-1:0] mshr_lq_busy_i,
    input logic tlb_lq_walk_busy_i,

    // Eligibility, barriers and side table room
    input logic [LQ_DEPTH-1:0] entry_stores_known_i,
    input logic [LQ_DEPTH-1:0] entry_held_i,
    input logic [LQ_DEPTH-1:0] entry_color_low_i,
    input logic [LQ_DEPTH-1:0] entry_eligible_i,
    input logic [LQ_DEPTH-1:0] side_room_i,
    input logic atomic_pending_i,

    // Side table entries and their owners
    input logic [SIDE_TABLE_DEPTH-1:0] side_valid_i,
    input logic [SIDE_TABLE_DEPTH-1:0][LQ_INDEX_WIDTH-1:0] side_owner_i,

    // Retire check
    output rchk_load_t [LQ_DEPTH-1:0] lq_rchk_load_o,
    output data_t [LQ_DEPTH-1:0] lq_rchk_load_lanes_o,
    input byte_mask_t [LQ_DEPTH-1:0] rchk_lq_set_i,
    input byte_mask_t [LQ_DEPTH-1:0] rchk_lq_clear_i,
    input rchk_setter_t [LQ_DEPTH-1:0] rchk_lq_setter_i,
    input color_t [LQ_DEPTH-1:0] top_lq_setter_color_i,
    input logic [LQ_DEPTH-1:0] rchk_lq_mark_i,
    output byte_mask_t [LQ_DEPTH-1:0] lq_rchk_exception_o,
    output logic [LQ_DEPTH-1:0] lq_rchk_marked_o,
    output logic [LQ_DEPTH-1:0] lq_rchk_oldest_o,

    // Entry fields
    output lq_state_e [LQ_DEPTH-1:0] entry_state_o,
    output lq_info_t [LQ_DEPTH-1:0] entry_info_o,
    output addr_t [LQ_DEPTH-1:0] entry_addr_o,
    output logic [LQ_DEPTH-1:0] entry_addr_fault_o,
    output logic [LQ_DEPTH-1:0] entry_translated_o,
    output entry_color_t [LQ_DEPTH-1:0] entry_color_o,
    output logic [LQ_DEPTH-1:0] entry_ordered_o,
    output logic [LQ_DEPTH-1:0] entry_marked_o,
    output logic [LQ_DEPTH-1:0] entry_oldest_o,
    output byte_mask_t [LQ_DEPTH-1:0] entry_exception_o,
    output color_t [LQ_DEPTH-1:0] entry_issue_color_o,
    output mdp_index_t [LQ_DEPTH-1:0] entry_setter_o,
    output color_t [LQ_DEPTH-1:0] entry_setter_color_o,
    output logic [LQ_DEPTH-1:0] entry_part_o,
    output lq_part_t [LQ_DEPTH-1:0] entry_replay_part_o,

    // Entries that leave, and the barriers and loads that stay
    output logic [LQ_DEPTH-1:0] entry_retiring_o,
    output logic [LQ_DEPTH-1:0] entry_leave_o,
    output logic [LQ_DEPTH-1:0] part_fault_o,
    output logic [LQ_DEPTH-1:0] entry_atomic_retiring_o,
    output logic [LQ_DEPTH-1:0] fence_stay_o,
    output logic [LQ_DEPTH-1:0] sfence_stay_o,
    output logic [LQ_DEPTH-1:0] load_class_stay_o,
    output sq_ptr_t [LQ_DEPTH-1:0] entry_boundary_o
);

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

  // Present packed views of the entry fields
  always_comb begin
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      entry_state_o[entry] = entry_state_q[entry];
      entry_info_o[entry] = lq_read_info(entry_info_q[entry]);
      entry_addr_o[entry] = entry_addr_q[entry];
      entry_addr_fault_o[entry] = entry_addr_fault_q[entry];
      entry_translated_o[entry] = entry_translated_q[entry];
      entry_color_o[entry] = entry_color_q[entry];
      entry_ordered_o[entry] = entry_ordered_q[entry];
      entry_marked_o[entry] = entry_marked_q[entry];
      entry_oldest_o[entry] = entry_oldest_q[entry];
      entry_exception_o[entry] = entry_exception_q[entry];
      entry_issue_color_o[entry] = entry_issue_color_q[entry];
      entry_setter_o[entry] = entry_setter_q[entry];
      entry_setter_color_o[entry] = entry_setter_color_q[entry];
      entry_part_o[entry] = entry_part_q[entry];
      entry_replay_part_o[entry] = '{
          valid: entry_part_q[entry],
          second: entry_part_q[entry] && !entry_part_second_q[entry]
      };
    end
  end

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
            (alloc_ptr_i[slot].index == LQ_INDEX_WIDTH'(entry));
        if (alloc_hit[slot]) begin
          alloc_info = top_lq_alloc_info_i[slot];
        end
      end
      for (int slot = 0; slot < RETIRE_WIDTH; slot++) begin
        retire_hit[slot] = top_lq_retire_valid_i[slot] &&
            (retire_ptr_i[slot].index == LQ_INDEX_WIDTH'(entry));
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
        grant_hit[pipe] = agu_lq_issue_grant_ag_i[pipe] && candidate_onehot_i[pipe][entry];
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
          ((entry_wait[entry].kind == WAIT_ELIGIBLE) && entry_eligible_i[entry]) ||
          ((entry_wait[entry].kind == WAIT_SIDE_TABLE) && side_room_i[entry]);
      release_level = held_released;
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        if (result_hit[pipe]) begin
          release_level = result_released[pipe] || (result_waits_side[pipe] && side_room_i[entry]) ||
              (result_waits_eligible[pipe] && !entry_held_i[entry] && (entry_atomic ||
              entry_stores_known_i[entry] || (mdp_lq_color_enable_i && entry_color_low_i[entry])));
        end
      end
    end

    assign entry_live = (entry_state_q[entry] != LQ_EMPTY);
    assign entry_atomic = lq_op_atomic(entry_info_q[entry].opcode.op);
    assign entry_commits = lq_op_commits(entry_info_q[entry].opcode.op);
    assign entry_retiring_o[entry] = |retire_hit;
    assign entry_leave_o[entry] = (|retire_hit) || flush_drop_i[entry];
    assign entry_atomic_retiring_o[entry] = entry_atomic && (|retire_hit);

    // Tell a part performed alone from a lone part's result and from a whole split load
    // Both parts of a split result were read, the first two cycles before the result, so the
    // oldest bit also needs the head to have stayed in the last cycle.
    assign part_result = (|result_hit) && result.part.valid && !result.performed &&
        !result.exception;
    assign split_result = !entry_part_q[entry] && (split_second_mask(
        entry_info_q[entry].opcode.size, result.addr[DW_OFFSET_WIDTH-1:0]
    ) != '0);
    assign result_reads = (|result_hit) && (result.performed || part_result);
    assign part_fault_o[entry] = (|result_hit) && result.exception && entry_part_q[entry];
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
      end else if (flush_drop_i[entry] || (|retire_hit)) begin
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
        if ((|alloc_hit) || entry_leave_o[entry]) begin
          entry_part_q[entry] <= 1'b0;
        end else if (|result_hit) begin
          entry_part_q[entry] <= !result.exception && (entry_part_q[entry] || part_result);
        end
      end
    end

    // Report the barriers this entry still holds in the next cycle
    // An allocated entry was empty or is flushed now, so allocation need not be decoded here.
    assign entry_stays = entry_live && !flush_drop_i[entry] && !(|retire_hit);
    assign fence_stay_o[entry] = entry_stays && lq_fence_orders(entry_info_q[entry].opcode);
    assign sfence_stay_o[entry] = entry_stays && (entry_info_q[entry].opcode.op == MEM_SFENCE);
    assign load_class_stay_o[entry] = entry_stays &&
        (entry_info_q[entry].opcode.op inside {MEM_LOAD, MEM_LR, MEM_AMO});
    assign entry_boundary_o[entry] = entry_info_q[entry].sq_boundary;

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
        entry_oldest_q[entry] <= (head_index_i == LQ_INDEX_WIDTH'(entry)) && !atomic_pending_i &&
            !(split_result && retired_i) && (!entry_part_q[entry] || entry_oldest_q[entry]);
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
        if (side_valid_i[k] && (side_owner_i[k] == LQ_INDEX_WIDTH'(entry))) begin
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

endmodule
