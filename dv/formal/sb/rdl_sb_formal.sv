// Store buffer drain order proof

module rdl_sb_formal
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic sq_sb_commit_valid_i,
    input sb_commit_t sq_sb_commit_i,
    input logic agu_sb_drain_grant_ag_i,
    input logic agu_sb_drain_result_valid_wb_i,
    input sb_drain_result_t agu_sb_drain_result_wb_i,
    input store_way_t agu_sb_drain_way_wb_i,
    input logic dc_sb_drain_start_ready_i,
    input logic dc_sb_drain_done_i,
    input logic [PIPE_COUNT-1:0] agu_sb_fwd_valid_tag_i,
    input fwd_req_t [PIPE_COUNT-1:0] agu_sb_fwd_tag_i,
    input logic [MSHR_COUNT-1:0] mshr_sb_busy_i,
    input logic top_sb_barrier_valid_i,
    input sb_barrier_t top_sb_barrier_i,
    input sq_ptr_t sq_sb_head_i,
    input line_data_t dc_sb_drain_line_wb_i,
    input logic coh_sb_resv_valid_i,
    input line_addr_t coh_sb_resv_line_i,
    input logic sq_sb_atomic_check_ready_i,
    input logic tlb_sb_sfence_done_i,
    input logic agu_sb_wb_ready_i,
    input dc_way_drop_t dc_way_drop_i,
    input logic read_go
);

  localparam int unsigned GROUPS = SB_DEPTH;
  localparam int unsigned COUNT_WIDTH = SB_INDEX_WIDTH + 1;
  localparam int unsigned LOOKUP_STAGES = 3;

  typedef logic [1:0] byte_value_t;
  typedef logic [SB_INDEX_WIDTH:0] sb_ptr_t;

  typedef struct packed {
    line_addr_t line;
    line_mask_t mask;
    byte_value_t [LINE_BYTES-1:0] data;
    store_way_t way;
    logic started;
  } group_t;

  typedef struct packed {
    logic valid;
    logic [BANK_COUNT-1:0] banks;
  } drain_stage_t;

  typedef struct packed {
    logic valid;
    logic [WAY_COUNT-1:0] dropped;
  } lookup_stage_t;

  if (SB_DEPTH != 2) begin : g_depth_check
    $error("rdl_sb_formal is written for a two-entry store buffer");
  end

  logic sb_sq_commit_ready_o;
  logic sb_agu_drain_valid_ag_o;
  logic sb_agu_drain_urgent_ag_o;
  sb_drain_req_t sb_agu_drain_ag_o;
  sb_index_t sb_agu_drain_head_o;
  line_data_t sb_dc_drain_data_o;
  line_mask_t sb_dc_drain_mask_o;
  logic sb_dc_drain_start_valid_o;
  dc_drain_start_t sb_dc_drain_start_o;
  line_data_t sb_dc_drain_next_data_o;
  fwd_resp_t [PIPE_COUNT-1:0] sb_agu_fwd_data_o;
  logic [SB_DEPTH-1:0] sb_lq_valid_o;
  logic sb_top_empty_o;
  logic sb_lq_fence_active_o;
  logic sb_coh_lr_valid_o;
  line_addr_t sb_coh_lr_line_o;
  logic sb_coh_sc_valid_o;
  logic sb_sq_atomic_check_valid_o;
  atomic_check_t sb_sq_atomic_check_o;
  logic sb_tlb_sfence_valid_o;
  sfence_req_t sb_tlb_sfence_o;
  logic sb_agu_wb_valid_o;
  writeback_t sb_agu_wb_o;
  dc_way_drop_t sb_dc_head_way_o;

  rdl_sb u_dut (.*);

  // Hold reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // Cache drain pipeline: a read stage that waits for its banks and a write stage of one cycle
  drain_stage_t read_q;
  drain_stage_t write_q;
  logic start_fire;
  logic [BANK_COUNT-1:0] start_banks;

  assign start_fire  = sb_dc_drain_start_valid_o && dc_sb_drain_start_ready_i;
  assign start_banks = sb_dc_drain_start_o.full_banks | sb_dc_drain_start_o.partial_banks;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= '0;
      write_q <= '0;
    end else begin
      write_q <= (read_q.valid && read_go) ? read_q : '0;
      if (start_fire) begin
        read_q <= '{valid: 1'b1, banks: start_banks};
      end else if (read_go) begin
        read_q <= '0;
      end
    end
  end

  // Lookup pipe: each grant is answered in WB three cycles later, and a way dropped on the way
  // comes back unknown
  lookup_stage_t [LOOKUP_STAGES:1] lookup_q;
  logic [WAY_COUNT-1:0] drop_now;
  set_index_t head_set;

  assign head_set = u_dut.line_q[u_dut.head][SET_INDEX_WIDTH-1:0];

  always_comb begin
    drop_now = '0;
    if (dc_way_drop_i.valid && (dc_way_drop_i.set == head_set)) begin
      drop_now[dc_way_drop_i.way] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q <= '0;
    end else begin
      lookup_q[1] <= '{valid: agu_sb_drain_grant_ag_i, dropped: drop_now};
      for (int s = 2; s <= LOOKUP_STAGES; s++) begin
        lookup_q[s] <= '{valid: lookup_q[s-1].valid, dropped: lookup_q[s-1].dropped | drop_now};
      end
    end
  end

  logic [WAY_COUNT-1:0] lookup_dropped;

  assign lookup_dropped = lookup_q[LOOKUP_STAGES].dropped | drop_now;

  // Environment: plain stores only, two-bit data in every byte
  always_comb begin
    assume (!top_sb_barrier_valid_i);
    for (int b = 0; b < DW_BYTES; b++) begin
      assume (sq_sb_commit_i.lanes[b*8+2+:6] == '0);
    end
    assume (!agu_sb_drain_grant_ag_i || sb_agu_drain_valid_ag_o);
    assume (agu_sb_drain_result_valid_wb_i == lookup_q[LOOKUP_STAGES].valid);
    if (agu_sb_drain_result_valid_wb_i) begin
      assume (agu_sb_drain_result_wb_i.index == sb_agu_drain_head_o);
      if (!agu_sb_drain_result_wb_i.done) begin
        assume (agu_sb_drain_result_wb_i.wait_on.kind inside {WAIT_RETRY, WAIT_FILL, WAIT_MSHR_FREE});
      end
      if (agu_sb_drain_way_wb_i.known) begin
        assume (agu_sb_drain_result_wb_i.done);
        assume (!lookup_dropped[agu_sb_drain_way_wb_i.way]);
      end
    end
    assume (!dc_sb_drain_start_ready_i || !read_q.valid || read_go);
    assume (!read_go || read_q.valid);
    assume (dc_sb_drain_done_i == write_q.valid);
    // No line leaves its way while the drain pipeline holds an entry
    assume (!dc_way_drop_i.valid || (!read_q.valid && !write_q.valid));
  end

  // Shadow FIFO of committed stores, one group per store buffer entry
  // The store buffer chooses whether a store merges, so the harness takes that choice from it.
  // Each group also keeps the way last reported for its line, by a store or by a lookup, and
  // forgets it when the cache reports that the line left that way.
  group_t [GROUPS-1:0] group_q;
  logic [COUNT_WIDTH-1:0] count_q;
  logic commit_fire;
  logic merge;
  line_addr_t commit_line;
  line_mask_t commit_mask;
  byte_value_t [LINE_BYTES-1:0] commit_values;
  logic [COUNT_WIDTH-1:0] youngest;
  logic [COUNT_WIDTH-1:0] first_unstarted;
  line_mask_t write_mask;
  line_mask_t bank_bytes;
  line_mask_t start_bytes;
  line_mask_t read_bytes;

  assign commit_fire = sq_sb_commit_valid_i && sb_sq_commit_ready_o;
  assign merge = u_dut.merge;
  assign commit_line = sq_sb_commit_i.dw_addr[DW_ADDR_WIDTH-1:BANK_INDEX_WIDTH];
  assign commit_mask = line_mask_t'(sq_sb_commit_i.byte_mask)
      << {sq_sb_commit_i.dw_addr[BANK_INDEX_WIDTH-1:0], 3'b000};
  assign youngest = count_q - 1'b1;

  function automatic logic same_way(dc_way_drop_t drop, line_addr_t line, store_way_t way);
    return drop.valid && way.known && (drop.set == line[SET_INDEX_WIDTH-1:0])
        && (drop.way == way.way);
  endfunction

  always_comb begin
    first_unstarted = COUNT_WIDTH'(GROUPS);
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if ((COUNT_WIDTH'(g) < count_q) && !group_q[g].started) begin
        first_unstarted = COUNT_WIDTH'(g);
      end
    end
    for (int b = 0; b < LINE_BYTES; b++) begin
      commit_values[b] = sq_sb_commit_i.lanes[(b%DW_BYTES)*8+:2];
      bank_bytes[b] = write_q.banks[b/DW_BYTES];
      start_bytes[b] = start_banks[b/DW_BYTES];
      read_bytes[b] = read_q.banks[b/DW_BYTES];
      write_mask[b] = sb_dc_drain_mask_o[b] && write_q.banks[b/DW_BYTES];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
      count_q <= '0;
    end else begin
      group_t [GROUPS-1:0] groups;
      logic [COUNT_WIDTH-1:0] count;
      store_way_t youngest_way;
      store_way_t commit_way;
      logic lookup_taken;
      groups = group_q;
      count  = count_q;

      // Forget ways that the cache reports as left
      for (int g = 0; g < GROUPS; g++) begin
        if (same_way(dc_way_drop_i, groups[g].line, groups[g].way)) begin
          groups[g].way.known = 1'b0;
        end
      end

      youngest_way = groups[youngest].way;

      // Take the way of the head's lookup, unless the head has started with the way of a store
      lookup_taken = agu_sb_drain_result_valid_wb_i && agu_sb_drain_way_wb_i.known && (count != '0)
          && !groups[0].started && !(start_fire && (first_unstarted == '0));
      if (lookup_taken) begin
        groups[0].way = agu_sb_drain_way_wb_i;
      end

      // Mark the group that starts
      if (start_fire && (first_unstarted < count)) begin
        groups[first_unstarted].started = 1'b1;
      end

      // Add the store to the youngest group or start a group
      if (commit_fire && merge && (count != '0)) begin
        groups[youngest].mask = groups[youngest].mask | commit_mask;
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (commit_mask[b]) groups[youngest].data[b] = commit_values[b];
        end
        // A store that coalesces into an entry with no way gives it its own way. A store without
        // one leaves a lookup result of the same cycle in place.
        commit_way = '{
            known:
            sq_sb_commit_i.way.known
            && !
            same_way
            (
              dc_way_drop_i, commit_line, sq_sb_commit_i.way
            ),
            way: sq_sb_commit_i.way.way
        };
        if (!youngest_way.known && (commit_way.known || !(lookup_taken && (youngest == '0)))) begin
          groups[youngest].way = commit_way;
        end
      end else if (commit_fire && !merge && (count < COUNT_WIDTH'(GROUPS))) begin
        groups[count] = '{
            line: commit_line,
            mask: commit_mask,
            data: '0,
            way: '0,
            started: 1'b0
        };
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (commit_mask[b]) groups[count].data[b] = commit_values[b];
        end
        if (sq_sb_commit_i.way.known && !same_way(
                dc_way_drop_i, commit_line, sq_sb_commit_i.way
            )) begin
          groups[count].way = sq_sb_commit_i.way;
        end
        count = count + 1'b1;
      end

      // Retire the oldest group at its write
      if (dc_sb_drain_done_i && (count_q != '0)) begin
        for (int g = 0; g < GROUPS - 1; g++) begin
          groups[g] = groups[g+1];
        end
        groups[GROUPS-1] = '0;
        count = count - 1'b1;
      end

      group_q <= groups;
      count_q <= count;
    end
  end

  // Ways reported for one line agree until the line leaves
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      if ((COUNT_WIDTH'(g) < count_q) && group_q[g].way.known) begin
        if (commit_fire && sq_sb_commit_i.way.known && (commit_line == group_q[g].line)) begin
          assume (sq_sb_commit_i.way.way == group_q[g].way.way);
        end
        if (agu_sb_drain_result_valid_wb_i && agu_sb_drain_way_wb_i.known && (g == 0)) begin
          assume (agu_sb_drain_way_wb_i.way == group_q[g].way.way);
        end
      end
    end
  end

  // Each committed store reaches the banks once, in commit order, with its own bytes, in the way
  // that holds its line
  always_comb begin
    if (rst_ni) begin
      if (commit_fire && merge) begin
        assert (count_q != '0);
        assert (group_q[youngest].line == commit_line);
        assert (!group_q[youngest].started);
        if (start_fire && (first_unstarted == youngest)) begin
          assert ((commit_mask & ~start_bytes) == '0);
        end
      end
      if (commit_fire && !merge) begin
        assert ((count_q - COUNT_WIDTH'(dc_sb_drain_done_i && (count_q != '0)))
                < COUNT_WIDTH'(GROUPS));
      end
      if (start_fire) begin
        assert (first_unstarted < count_q);
        assert (sb_dc_drain_start_o.set == group_q[first_unstarted].line[SET_INDEX_WIDTH-1:0]);
        assert (group_q[first_unstarted].way.known);
        assert (sb_dc_drain_start_o.way == group_q[first_unstarted].way.way);
      end
      if (dc_sb_drain_done_i) begin
        assert (count_q != '0);
        assert (group_q[0].started);
        assert (write_mask == group_q[0].mask);
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (group_q[0].mask[b]) begin
            assert (sb_dc_drain_data_o[b*8+:8] == {6'b0, group_q[0].data[b]});
          end
        end
      end
      if (sb_top_empty_o) begin
        assert (count_q == '0);
      end
    end
  end

  // Tie the groups to the entries from the head, so that the induction closes
  function automatic sb_ptr_t head_offset(sb_index_t index, sb_index_t from);
    sb_index_t offset;
    offset = index - from;
    return {1'b0, offset};
  endfunction

  sb_index_t head;
  sb_ptr_t start_distance;
  sb_ptr_t tail_distance;
  logic [COUNT_WIDTH-1:0] started_count;

  assign head = u_dut.head;
  assign start_distance = u_dut.start_ptr_q - u_dut.head_ptr;
  assign tail_distance = u_dut.tail_ptr - u_dut.head_ptr;
  assign started_count = COUNT_WIDTH'(read_q.valid) + COUNT_WIDTH'(write_q.valid);

  always_comb begin
    if (rst_ni) begin
      assert (!u_dut.drain_atomic_q && !u_dut.barrier_busy && !u_dut.barrier_own_entry);
      assert (count_q <= COUNT_WIDTH'(GROUPS));
      assert (tail_distance == sb_ptr_t'(count_q));
      assert (start_distance <= tail_distance);
      assert (sb_ptr_t'(started_count) == start_distance);
      assert (!write_q.valid || !read_q.valid || (count_q == 2));
      for (int i = 0; i < SB_DEPTH; i++) begin
        assert (u_dut.valid[i] == (head_offset(sb_index_t'(i), head) < tail_distance));
      end
      for (int g = 0; g < GROUPS; g++) begin
        if (COUNT_WIDTH'(g) < count_q) begin
          assert (group_q[g].started == (sb_ptr_t'(g) < start_distance));
          assert (u_dut.line_q[head+sb_index_t'(g)] == group_q[g].line);
          assert (u_dut.mask_q[head+sb_index_t'(g)] == group_q[g].mask);
          assert (u_dut.way_q[head+sb_index_t'(g)].known == group_q[g].way.known);
          if (group_q[g].way.known) begin
            assert (u_dut.way_q[head+sb_index_t'(g)].way == group_q[g].way.way);
          end
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (group_q[g].mask[b]) begin
              assert (u_dut.data_q[head+sb_index_t'(g)][b*8+:8] == {6'b0, group_q[g].data[b]});
            end
          end
        end else begin
          assert (group_q[g] == '0);
        end
      end
      if (write_q.valid) begin
        assert ((u_dut.mask_q[head] & ~bank_bytes) == '0);
      end
      if (read_q.valid) begin
        assert ((u_dut.mask_q[head+sb_index_t'(write_q.valid)] & ~read_bytes) == '0);
      end
    end
  end

  // Reach a merge, a start behind a started entry, a lookup, and a merge in the start cycle
  always_comb begin
    if (rst_ni) begin
      cover (commit_fire && merge && (count_q == 2));
      cover (start_fire && write_q.valid);
      cover (agu_sb_drain_result_valid_wb_i && agu_sb_drain_way_wb_i.known);
      cover (commit_fire && merge && start_fire);
      cover (dc_sb_drain_done_i && (count_q == 2) && (group_q[0].line == group_q[1].line));
    end
  end

endmodule
