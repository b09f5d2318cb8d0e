// Store queue

module rdl_sq
  import rdl_pkg::*;
  import rdl_rchk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation in dispatch order
    input logic [DISPATCH_WIDTH-1:0] top_sq_alloc_valid_i,
    input sq_info_t [DISPATCH_WIDTH-1:0] top_sq_alloc_info_i,
    output sq_ptr_t sq_top_tail_o,
    output logic [SQ_INDEX_WIDTH:0] sq_top_free_count_o,

    // Entry fields for fresh operands
    input  sq_ptr_t  [PIPE_COUNT-1:0] agu_sq_info_index_ag_i,
    output sq_info_t [PIPE_COUNT-1:0] sq_agu_info_ag_o,

    // Issue candidate for parked store addresses
    output logic sq_agu_issue_valid_ag_o,
    output sq_issue_t sq_agu_issue_ag_o,
    input logic agu_sq_issue_grant_ag_i,

    // Parked fresh operands
    input logic  [PIPE_COUNT-1:0] agu_sq_park_valid_ag_i,
    input park_t [PIPE_COUNT-1:0] agu_sq_park_ag_i,

    // Predictor colors
    input logic [DISPATCH_WIDTH-1:0] top_sq_color_valid_i,
    input sq_ptr_t [DISPATCH_WIDTH-1:0] top_sq_color_index_i,
    input color_t [DISPATCH_WIDTH-1:0] top_sq_color_i,
    output entry_color_t [RETIRE_WIDTH-1:0] sq_top_retire_color_o,

    // Store data
    input logic top_sq_data_valid_i,
    input data_issue_t top_sq_data_i,

    // Pipe results
    input logic [PIPE_COUNT-1:0] agu_sq_result_valid_wb_i,
    input sq_result_t [PIPE_COUNT-1:0] agu_sq_result_wb_i,

    // Forwarding
    input logic [PIPE_COUNT-1:0] agu_sq_fwd_valid_tag_i,
    input fwd_req_t [PIPE_COUNT-1:0] agu_sq_fwd_tag_i,
    output fwd_resp_t [PIPE_COUNT-1:0] sq_agu_fwd_data_o,

    // State seen by the load queue
    output logic sq_lq_oldest_unknown_valid_o,
    output sq_ptr_t sq_lq_oldest_unknown_o,
    output logic [SQ_DEPTH-1:0] sq_lq_data_valid_o,
    output sq_ptr_t sq_lq_head_o,
    output sq_ptr_t sq_lq_retire_ptr_o,

    // Next cycle's two oldest uncommitted stores for the retire check
    output logic [RETIRE_WIDTH-1:0] sq_rchk_stage_valid_o,
    output rchk_store_t [RETIRE_WIDTH-1:0] sq_rchk_stage_o,
    output data_t [RETIRE_WIDTH-1:0] sq_rchk_stage_lanes_o,

    // Retire and flush
    input logic [RETIRE_WIDTH-1:0] top_sq_retire_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Retire indices are only checked by the bound checker
    input sq_ptr_t [RETIRE_WIDTH-1:0] top_sq_retire_index_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic top_sq_flush_valid_i,
    input sq_ptr_t top_sq_flush_index_i,

    // Commit to the store buffer
    output logic sq_sb_commit_valid_o,
    output sb_commit_t sq_sb_commit_o,
    input logic sb_sq_commit_ready_i
);

  typedef logic [SQ_DEPTH-1:0] entry_mask_t;
  typedef logic [SQ_INDEX_WIDTH-1:0] sq_index_t;

  typedef enum logic [2:0] {
    ADDR_PENDING = 3'd0,
    ADDR_PARKED  = 3'd1,
    ADDR_FLIGHT  = 3'd2,
    ADDR_KNOWN   = 3'd3,
    ADDR_FAULT   = 3'd4
  } addr_state_e;

  typedef struct packed {
    logic overlap;
    logic covers;
    logic data_present;
    sq_ptr_t store;
  } fwd_pick_t;

  // Mark entries from one pointer up to, not including, another
  function automatic entry_mask_t span_mask(sq_ptr_t from, sq_ptr_t to);
    entry_mask_t mask;
    for (int i = 0; i < SQ_DEPTH; i++) begin
      if (from.wrap == to.wrap) begin
        mask[i] = (sq_index_t'(i) >= from.index) && (sq_index_t'(i) < to.index);
      end else begin
        mask[i] = (sq_index_t'(i) >= from.index) || (sq_index_t'(i) < to.index);
      end
    end
    return mask;
  endfunction

  // Pick the oldest set bit, counting from the head
  function automatic entry_mask_t pick_oldest(entry_mask_t mask, entry_mask_t upper);
    logic [2*SQ_DEPTH-1:0] ordered;
    logic [2*SQ_DEPTH-1:0] first;
    logic seen;
    ordered = {mask, mask & upper};
    seen = 1'b0;
    for (int k = 0; k < 2 * SQ_DEPTH; k++) begin
      first[k] = ordered[k] & ~seen;
      seen = seen | ordered[k];
    end
    return first[SQ_DEPTH-1:0] | first[2*SQ_DEPTH-1:SQ_DEPTH];
  endfunction

  // Pick the youngest set bit, counting from the head
  function automatic entry_mask_t pick_youngest(entry_mask_t mask, entry_mask_t upper);
    logic [2*SQ_DEPTH-1:0] ordered;
    logic [2*SQ_DEPTH-1:0] first;
    logic seen;
    ordered = {mask & ~upper, mask};
    seen = 1'b0;
    for (int k = 2 * SQ_DEPTH - 1; k >= 0; k--) begin
      first[k] = ordered[k] & ~seen;
      seen = seen | ordered[k];
    end
    return first[SQ_DEPTH-1:0] | first[2*SQ_DEPTH-1:SQ_DEPTH];
  endfunction

  function automatic sq_index_t onehot_index(entry_mask_t onehot);
    sq_index_t index;
    index = '0;
    for (int i = 0; i < SQ_DEPTH; i++) begin
      if (onehot[i]) begin
        index = index | sq_index_t'(i);
      end
    end
    return index;
  endfunction

  // Queue pointers
  sq_ptr_t head_q;
  sq_ptr_t tail_q;
  sq_ptr_t retire_ptr_q;

  // Entry control
  entry_mask_t valid_q;
  entry_mask_t data_valid_q;
  addr_state_e addr_state_q[SQ_DEPTH];

  // Entry fields, with the VA in addr_q until the PA is known
  sq_info_t info_q[SQ_DEPTH];
  addr_t addr_q[SQ_DEPTH];
  logic addr_fault_q[SQ_DEPTH];
  data_t data_q[SQ_DEPTH];
  entry_color_t color_q[SQ_DEPTH];

  // Derive per-entry views from registers
  entry_mask_t upper;
  entry_mask_t entry_wrap;
  entry_mask_t pending;
  entry_mask_t parked;
  entry_mask_t flight;
  entry_mask_t known;
  entry_mask_t unknown;
  byte_mask_t entry_byte_mask[SQ_DEPTH];

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      upper[i] = sq_index_t'(i) >= head_q.index;
      entry_wrap[i] = upper[i] ? head_q.wrap : ~head_q.wrap;
      pending[i] = valid_q[i] && (addr_state_q[i] == ADDR_PENDING);
      parked[i] = valid_q[i] && (addr_state_q[i] == ADDR_PARKED);
      flight[i] = valid_q[i] && (addr_state_q[i] == ADDR_FLIGHT);
      known[i] = valid_q[i] && (addr_state_q[i] == ADDR_KNOWN);
      entry_byte_mask[i] = known[i] ?
          size_byte_mask(info_q[i].opcode.size, addr_q[i][DW_OFFSET_WIDTH-1:0]) : '0;
    end
    unknown = pending | parked | flight;
  end

  // Report pointers and free entries
  assign sq_top_tail_o = tail_q;
  assign sq_top_free_count_o = (SQ_INDEX_WIDTH + 1)'(SQ_DEPTH) - sq_ptr_distance(head_q, tail_q);
  assign sq_lq_head_o = head_q;
  assign sq_lq_retire_ptr_o = retire_ptr_q;
  assign sq_lq_data_valid_o = data_valid_q & valid_q;

  // Read entry fields for fresh operands
  always_comb begin
    for (int p = 0; p < PIPE_COUNT; p++) begin
      sq_agu_info_ag_o[p] = info_q[agu_sq_info_index_ag_i[p].index];
    end
  end

  // Select the oldest unknown address
  entry_mask_t unknown_pick;
  sq_index_t   unknown_index;

  assign unknown_pick = pick_oldest(unknown, upper);
  assign unknown_index = onehot_index(unknown_pick);
  assign sq_lq_oldest_unknown_valid_o = |unknown;
  assign sq_lq_oldest_unknown_o = '{wrap: entry_wrap[unknown_index], index: unknown_index};

  // Select the oldest parked address
  entry_mask_t issue_pick;
  sq_index_t issue_index;
  logic issue_fire;

  assign issue_pick = pick_oldest(parked, upper);
  assign issue_index = onehot_index(issue_pick);
  assign issue_fire = sq_agu_issue_valid_ag_o & agu_sq_issue_grant_ag_i;
  assign sq_agu_issue_valid_ag_o = |parked;

  always_comb begin
    sq_agu_issue_ag_o.index = '{wrap: entry_wrap[issue_index], index: issue_index};
    sq_agu_issue_ag_o.info = info_q[issue_index];
    sq_agu_issue_ag_o.addr = addr_q[issue_index];
    sq_agu_issue_ag_o.addr_fault = addr_fault_q[issue_index];
  end

  // Present the committed head
  logic head_committed;
  logic commit_fire;
  data_t head_data;
  logic [DW_OFFSET_WIDTH-1:0] head_offset;

  assign head_committed = (head_q != retire_ptr_q);
  assign head_data = data_q[head_q.index];
  assign head_offset = addr_q[head_q.index][DW_OFFSET_WIDTH-1:0];
  assign sq_sb_commit_valid_o = head_committed & data_valid_q[head_q.index];
  assign commit_fire = sq_sb_commit_valid_o & sb_sq_commit_ready_i;

  always_comb begin
    sq_sb_commit_o.dw_addr = addr_q[head_q.index][PADDR_WIDTH-1:DW_OFFSET_WIDTH];
    sq_sb_commit_o.byte_mask = entry_byte_mask[head_q.index];
    sq_sb_commit_o.lanes = head_data << {head_offset, 3'b000};
  end

  // Find the youngest older overlapping store
  fwd_pick_t   [PIPE_COUNT-1:0] fwd_pick;
  fwd_pick_t   [PIPE_COUNT-1:0] fwd_pick_q;
  entry_mask_t [PIPE_COUNT-1:0] fwd_match;
  entry_mask_t [PIPE_COUNT-1:0] fwd_onehot;
  sq_index_t   [PIPE_COUNT-1:0] fwd_index;

  // An entry exactly one lap behind the boundary counts as older, because a full queue can
  // hold the head there when the boundary equals the tail.
  always_comb begin
    for (int p = 0; p < PIPE_COUNT; p++) begin
      for (int i = 0; i < SQ_DEPTH; i++) begin
        fwd_match[p][i] =
            ((entry_wrap[i] == agu_sq_fwd_tag_i[p].sq_boundary.wrap) ?
             (sq_index_t'(i) < agu_sq_fwd_tag_i[p].sq_boundary.index) :
             (sq_index_t'(i) >= agu_sq_fwd_tag_i[p].sq_boundary.index))
            && (addr_q[i][PADDR_WIDTH-1:DW_OFFSET_WIDTH] ==
                agu_sq_fwd_tag_i[p].paddr[PADDR_WIDTH-1:DW_OFFSET_WIDTH])
            && ((entry_byte_mask[i] & agu_sq_fwd_tag_i[p].byte_mask) != '0);
      end
      fwd_onehot[p] = pick_youngest(fwd_match[p], upper);
      fwd_index[p] = onehot_index(fwd_onehot[p]);
      fwd_pick[p].overlap = agu_sq_fwd_valid_tag_i[p] && (fwd_match[p] != '0);
      fwd_pick[p].covers = (agu_sq_fwd_tag_i[p].byte_mask & ~entry_byte_mask[fwd_index[p]]) == '0;
      fwd_pick[p].data_present = data_valid_q[fwd_index[p]];
      fwd_pick[p].store = '{wrap: entry_wrap[fwd_index[p]], index: fwd_index[p]};
    end
  end

  // Hold the pick for DATA
  for (genvar p = 0; p < PIPE_COUNT; p++) begin : g_fwd
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fwd_pick_q[p] <= '0;
      end else if (agu_sq_fwd_valid_tag_i[p] || fwd_pick_q[p].overlap) begin
        fwd_pick_q[p] <= fwd_pick[p];
      end
    end
  end

  // Answer in DATA from the held pick
  // The picked entry keeps its address and data through DATA even if it leaves at the end of
  // TAG, because a reused entry is written no earlier than the cycle after its allocation.
  always_comb begin
    for (int p = 0; p < PIPE_COUNT; p++) begin
      sq_agu_fwd_data_o[p].overlap = fwd_pick_q[p].overlap;
      sq_agu_fwd_data_o[p].hit =
          fwd_pick_q[p].overlap & fwd_pick_q[p].covers & fwd_pick_q[p].data_present;
      sq_agu_fwd_data_o[p].lanes = data_q[fwd_pick_q[p].store.index]
          << {addr_q[fwd_pick_q[p].store.index][DW_OFFSET_WIDTH-1:0], 3'b000};
      sq_agu_fwd_data_o[p].wait_on = '{kind: WAIT_NONE, id: '0};
      if (fwd_pick_q[p].overlap && !fwd_pick_q[p].covers) begin
        sq_agu_fwd_data_o[p].wait_on = '{
            kind: WAIT_SQ_LEAVE,
            id: WAIT_ID_WIDTH'(fwd_pick_q[p].store)
        };
      end else if (fwd_pick_q[p].overlap && !fwd_pick_q[p].data_present) begin
        sq_agu_fwd_data_o[p].wait_on = '{
            kind: WAIT_STORE_DATA,
            id: WAIT_ID_WIDTH'(fwd_pick_q[p].store)
        };
      end
    end
  end

  // Apply flush before allocation
  sq_ptr_t alloc_base;
  sq_ptr_t [DISPATCH_WIDTH-1:0] alloc_ptr;
  logic [SQ_INDEX_WIDTH:0] alloc_count;
  entry_mask_t flushed;
  entry_mask_t alloc_hit;
  sq_info_t alloc_info[SQ_DEPTH];

  assign alloc_base = top_sq_flush_valid_i ? top_sq_flush_index_i : tail_q;
  assign flushed = top_sq_flush_valid_i ? span_mask(top_sq_flush_index_i, tail_q) : '0;

  always_comb begin
    alloc_count = '0;
    alloc_hit   = '0;
    for (int i = 0; i < SQ_DEPTH; i++) begin
      alloc_info[i] = top_sq_alloc_info_i[0];
    end
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      alloc_ptr[slot] = sq_ptr_add(alloc_base, alloc_count);
      if (top_sq_alloc_valid_i[slot]) begin
        alloc_hit[alloc_ptr[slot].index]  = 1'b1;
        alloc_info[alloc_ptr[slot].index] = top_sq_alloc_info_i[slot];
      end
      alloc_count = alloc_count + (SQ_INDEX_WIDTH + 1)'(top_sq_alloc_valid_i[slot]);
    end
  end

  // Count retired stores
  logic [SQ_INDEX_WIDTH:0] retire_count;

  always_comb begin
    retire_count = '0;
    for (int slot = 0; slot < RETIRE_WIDTH; slot++) begin
      retire_count = retire_count + (SQ_INDEX_WIDTH + 1)'(top_sq_retire_valid_i[slot]);
    end
  end

  // Advance pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      retire_ptr_q <= '0;
    end else begin
      if (commit_fire) begin
        head_q <= sq_ptr_add(head_q, (SQ_INDEX_WIDTH + 1)'(1));
      end
      if (top_sq_flush_valid_i || (alloc_count != '0)) begin
        tail_q <= sq_ptr_add(alloc_base, alloc_count);
      end
      if (retire_count != '0) begin
        retire_ptr_q <= sq_ptr_add(retire_ptr_q, retire_count);
      end
    end
  end

  // Read the dispatch colors of the retiring stores
  always_comb begin
    for (int slot = 0; slot < RETIRE_WIDTH; slot++) begin
      sq_top_retire_color_o[slot] =
          color_q[sq_ptr_add(retire_ptr_q, (SQ_INDEX_WIDTH+1)'(slot)).index];
    end
  end

  // Decode per-entry events
  sq_ptr_t [PIPE_COUNT-1:0] park_ptr;
  entry_mask_t live;
  entry_mask_t park_hit;
  entry_mask_t result_hit;
  entry_mask_t data_hit;
  entry_mask_t freed;
  addr_state_e result_state[SQ_DEPTH];
  addr_t event_addr[SQ_DEPTH];
  logic event_addr_fault[SQ_DEPTH];

  always_comb begin
    for (int p = 0; p < PIPE_COUNT; p++) begin
      park_ptr[p] = sq_ptr_t'(agu_sq_park_ag_i[p].index);
    end
    for (int i = 0; i < SQ_DEPTH; i++) begin
      live[i] = valid_q[i] & ~flushed[i];
      freed[i] = commit_fire && (head_q.index == sq_index_t'(i));
      data_hit[i] = top_sq_data_valid_i && (top_sq_data_i.index.index == sq_index_t'(i));
      park_hit[i] = 1'b0;
      result_hit[i] = 1'b0;
      result_state[i] = ADDR_PARKED;
      event_addr[i] = '0;
      event_addr_fault[i] = 1'b0;

      for (int p = 0; p < PIPE_COUNT; p++) begin
        if (agu_sq_park_valid_ag_i[p] && (park_ptr[p].index == sq_index_t'(i))) begin
          park_hit[i] = 1'b1;
          event_addr[i] = agu_sq_park_ag_i[p].addr;
          event_addr_fault[i] = agu_sq_park_ag_i[p].addr_fault;
        end
      end

      // A wait result carries the VA so the entry can be replayed
      for (int p = 0; p < PIPE_COUNT; p++) begin
        if (agu_sq_result_valid_wb_i[p] && (agu_sq_result_wb_i[p].index.index == sq_index_t'(i))) begin
          result_hit[i] = 1'b1;
          event_addr[i] = agu_sq_result_wb_i[p].addr;
          event_addr_fault[i] = 1'b0;
          if (agu_sq_result_wb_i[p].exception) begin
            result_state[i] = ADDR_FAULT;
          end else if (agu_sq_result_wb_i[p].done) begin
            result_state[i] = ADDR_KNOWN;
          end else begin
            result_state[i] = ADDR_PARKED;
          end
        end
      end
    end
  end

  // Stage the next oldest uncommitted stores with this cycle's writes applied
  sq_ptr_t retire_ptr_d;
  sq_ptr_t tail_d;
  addr_t [SQ_DEPTH-1:0] addr_next;
  data_t [SQ_DEPTH-1:0] data_next;

  assign retire_ptr_d = sq_ptr_add(retire_ptr_q, retire_count);
  assign tail_d = sq_ptr_add(alloc_base, alloc_count);

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      addr_next[i] = (park_hit[i] || result_hit[i]) ? event_addr[i] : addr_q[i];
      data_next[i] = data_hit[i] ? top_sq_data_i.data : data_q[i];
    end
    for (int slot = 0; slot < RETIRE_WIDTH; slot++) begin
      sq_ptr_t stage_ptr;
      mem_size_e stage_size;
      mdp_index_t stage_index;
      paddr_t stage_addr;
      stage_ptr   = sq_ptr_add(retire_ptr_d, (SQ_INDEX_WIDTH + 1)'(slot));
      stage_size  = info_q[stage_ptr.index].opcode.size;
      stage_index = info_q[stage_ptr.index].mdp_index;
      if (alloc_hit[stage_ptr.index]) begin
        stage_size  = alloc_info[stage_ptr.index].opcode.size;
        stage_index = alloc_info[stage_ptr.index].mdp_index;
      end
      stage_addr = addr_next[stage_ptr.index][PADDR_WIDTH-1:0];
      sq_rchk_stage_valid_o[slot] = sq_ptr_older(stage_ptr, tail_d);
      sq_rchk_stage_o[slot] = '{
          sq_ptr: stage_ptr,
          dw_addr: stage_addr[PADDR_WIDTH-1:DW_OFFSET_WIDTH],
          byte_mask: size_byte_mask(stage_size, stage_addr[DW_OFFSET_WIDTH-1:0]),
          mdp_index: stage_index
      };
      sq_rchk_stage_lanes_o[slot] = data_next[stage_ptr.index] << {stage_addr[DW_OFFSET_WIDTH-1:0], 3'b000};
    end
  end

  // Update entry control
  for (genvar i = 0; i < SQ_DEPTH; i++) begin : g_entry
    logic [DISPATCH_WIDTH-1:0] color_hit;
    color_t color_value;

    always_comb begin
      color_value = top_sq_color_i[0];
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        color_hit[slot] = top_sq_color_valid_i[slot] &&
            (top_sq_color_index_i[slot].index == sq_index_t'(i));
        if (color_hit[slot]) begin
          color_value = top_sq_color_i[slot];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        color_q[i] <= '0;
      end else if (alloc_hit[i]) begin
        color_q[i] <= '0;
      end else if (|color_hit) begin
        color_q[i] <= '{valid: 1'b1, color: color_value};
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i] <= 1'b0;
        data_valid_q[i] <= 1'b0;
        addr_state_q[i] <= ADDR_PENDING;
      end else begin
        valid_q[i] <= alloc_hit[i] | (live[i] & ~freed[i]);
        if (alloc_hit[i] || data_hit[i]) begin
          data_valid_q[i] <= ~alloc_hit[i];
        end
        if (alloc_hit[i]) begin
          addr_state_q[i] <= ADDR_PENDING;
        end else if (result_hit[i]) begin
          addr_state_q[i] <= result_state[i];
        end else if (park_hit[i]) begin
          addr_state_q[i] <= ADDR_PARKED;
        end else if (issue_fire && issue_pick[i]) begin
          addr_state_q[i] <= ADDR_FLIGHT;
        end
      end
    end

    // Write entry fields
    always_ff @(posedge clk_i) begin
      if (alloc_hit[i]) begin
        info_q[i] <= alloc_info[i];
      end
      if (park_hit[i] || result_hit[i]) begin
        addr_q[i] <= event_addr[i];
        addr_fault_q[i] <= event_addr_fault[i];
      end
      if (data_hit[i]) begin
        data_q[i] <= top_sq_data_i.data;
      end
    end
  end

endmodule
