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
    input logic agu_sb_wb_ready_i
);

  localparam int unsigned GROUPS = SB_DEPTH;
  localparam int unsigned COUNT_WIDTH = SB_INDEX_WIDTH + 1;
  localparam int unsigned DRAIN_STAGES = 3;

  typedef logic [1:0] byte_value_t;

  typedef struct packed {
    line_addr_t line;
    line_mask_t mask;
    byte_value_t [LINE_BYTES-1:0] data;
  } group_t;

  typedef struct packed {
    logic valid;
    sb_index_t index;
    line_addr_t line;
    logic [BANK_COUNT-1:0] banks;
  } drain_stage_t;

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

  // Environment: plain stores only, two-bit data in every byte, and a pipe that answers each
  // grant in WB three cycles later and writes only the head
  drain_stage_t [DRAIN_STAGES:1] stage_q;
  drain_stage_t granted;

  assign granted = '{
          valid: agu_sb_drain_grant_ag_i,
          index: sb_agu_drain_ag_o.index,
          line: sb_agu_drain_ag_o.line_addr,
          banks: sb_agu_drain_ag_o.banks
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q[1] <= granted;
      for (int s = 2; s <= DRAIN_STAGES; s++) begin
        stage_q[s] <= stage_q[s-1];
      end
    end
  end

  always_comb begin
    assume (!top_sb_barrier_valid_i);
    for (int b = 0; b < DW_BYTES; b++) begin
      assume (sq_sb_commit_i.lanes[b*8+2+:6] == '0);
    end
    assume (!agu_sb_drain_grant_ag_i || sb_agu_drain_valid_ag_o);
    assume (agu_sb_drain_result_valid_wb_i == stage_q[DRAIN_STAGES].valid);
    if (agu_sb_drain_result_valid_wb_i) begin
      assume (agu_sb_drain_result_wb_i.index == stage_q[DRAIN_STAGES].index);
      if (agu_sb_drain_result_wb_i.done) begin
        assume (agu_sb_drain_result_wb_i.index == sb_agu_drain_head_o);
      end else begin
        assume (agu_sb_drain_result_wb_i.wait_on.kind inside {WAIT_RETRY, WAIT_FILL, WAIT_MSHR_FREE});
      end
    end
  end

  // Shadow FIFO of committed stores, one group per store buffer entry
  // The store buffer chooses whether a store merges, so the harness takes that choice from it
  // and checks every other part of the outcome against its own record.
  group_t [GROUPS-1:0] group_q;
  logic [COUNT_WIDTH-1:0] count_q;
  logic commit_fire;
  logic merge;
  logic bank_write;
  line_addr_t commit_line;
  line_mask_t commit_mask;
  byte_value_t [LINE_BYTES-1:0] commit_values;
  line_mask_t bank_mask;
  logic [COUNT_WIDTH-1:0] youngest;

  assign commit_fire = sq_sb_commit_valid_i && sb_sq_commit_ready_o;
  assign merge = u_dut.merge;
  assign bank_write = agu_sb_drain_result_valid_wb_i && agu_sb_drain_result_wb_i.done;
  assign commit_line = sq_sb_commit_i.dw_addr[DW_ADDR_WIDTH-1:BANK_INDEX_WIDTH];
  assign commit_mask = line_mask_t'(sq_sb_commit_i.byte_mask)
      << {sq_sb_commit_i.dw_addr[BANK_INDEX_WIDTH-1:0], 3'b000};
  assign youngest = count_q - 1'b1;

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      commit_values[b] = sq_sb_commit_i.lanes[(b%DW_BYTES)*8+:2];
      bank_mask[b] = sb_dc_drain_mask_o[b] && stage_q[DRAIN_STAGES].banks[b/DW_BYTES];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
      count_q <= '0;
    end else begin
      group_t [GROUPS-1:0] groups;
      logic [COUNT_WIDTH-1:0] count;
      groups = group_q;
      count  = count_q;

      // Add the store to the youngest group or start a group
      if (commit_fire && merge) begin
        groups[youngest].mask = groups[youngest].mask | commit_mask;
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (commit_mask[b]) groups[youngest].data[b] = commit_values[b];
        end
      end else if (commit_fire && (count < COUNT_WIDTH'(GROUPS))) begin
        groups[count] = '{line: commit_line, mask: commit_mask, data: '0};
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (commit_mask[b]) groups[count].data[b] = commit_values[b];
        end
        count = count + 1'b1;
      end

      // Retire the oldest group at its bank write
      if (bank_write && (count_q != '0)) begin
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

  // Each committed store reaches the banks once, in commit order, with its own bytes
  always_comb begin
    if (rst_ni) begin
      if (commit_fire && merge) begin
        assert (count_q != '0);
        assert (group_q[youngest].line == commit_line);
        assert (!(bank_write && (count_q == 1)));
      end
      if (commit_fire && !merge) begin
        assert ((count_q - COUNT_WIDTH'(bank_write && (count_q != '0))) < COUNT_WIDTH'(GROUPS));
      end
      if (bank_write) begin
        assert (count_q != '0);
        assert (stage_q[DRAIN_STAGES].line == group_q[0].line);
        assert (bank_mask == group_q[0].mask);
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
  // A group's line, mask and bytes are those of its entry, a granted entry takes no store
  // outside the banks of its grant, every drain in the pipe names a live entry, the head is
  // offered again only after its drains in the pipe have left, and the atomic slot stays idle.
  typedef logic [SB_INDEX_WIDTH:0] sb_ptr_t;

  // Distance of an entry from the head, counted in entries
  function automatic sb_ptr_t head_offset(sb_index_t index, sb_index_t from);
    sb_index_t offset;
    offset = index - from;
    return {1'b0, offset};
  endfunction

  sb_index_t head;
  logic [COUNT_WIDTH-1:0] occupancy;
  sb_ptr_t closed_distance;

  sb_ptr_t request_distance;
  sb_ptr_t tail_distance;

  assign closed_distance = u_dut.closed_ptr_q - u_dut.head_ptr;
  assign request_distance = u_dut.request_ptr_q - u_dut.head_ptr;
  assign tail_distance = u_dut.tail_ptr - u_dut.head_ptr;

  assign head = u_dut.head;
  assign occupancy = COUNT_WIDTH'($countones(u_dut.valid));

  always_comb begin
    if (rst_ni) begin
      assert (count_q == occupancy);
      assert (!u_dut.drain_atomic_q && !u_dut.barrier_busy && !u_dut.barrier_own_entry);
      assert (tail_distance == sb_ptr_t'(count_q));
      assert (request_distance <= closed_distance);
      assert (closed_distance <= tail_distance);
      for (int i = 0; i < SB_DEPTH; i++) begin
        assert (u_dut.valid[i] == (head_offset(sb_index_t'(i), head) < tail_distance));
      end
      for (int g = 0; g < GROUPS; g++) begin
        if (COUNT_WIDTH'(g) < count_q) begin
          assert (u_dut.line_q[head+sb_index_t'(g)] == group_q[g].line);
          assert (u_dut.mask_q[head+sb_index_t'(g)] == group_q[g].mask);
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (group_q[g].mask[b]) begin
              assert (u_dut.data_q[head+sb_index_t'(g)][b*8+:8] == {6'b0, group_q[g].data[b]});
            end
          end
        end else begin
          assert (group_q[g] == '0);
        end
      end
      for (int s = 1; s <= DRAIN_STAGES; s++) begin
        if (stage_q[s].valid) begin
          assert (u_dut.valid[stage_q[s].index]);
          assert (head_offset(stage_q[s].index, head) < closed_distance);
          assert ((head_offset(stage_q[s].index, head) != '0) || (request_distance != '0));
          assert (stage_q[s].line == u_dut.line_q[stage_q[s].index]);
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (u_dut.mask_q[stage_q[s].index][b]) begin
              assert (stage_q[s].banks[b/DW_BYTES]);
            end
          end
        end
      end
    end
  end

  // Reach a merge, a drain behind a failed head, and a merge in the cycle of a grant
  always_comb begin
    if (rst_ni) begin
      cover (commit_fire && merge && (count_q == 2));
      cover (bank_write && (count_q == 2) && group_q[0].line == group_q[1].line);
      cover (agu_sb_drain_result_valid_wb_i && !agu_sb_drain_result_wb_i.done
             && stage_q[DRAIN_STAGES - 1].valid);
      cover (commit_fire && merge && agu_sb_drain_grant_ag_i);
    end
  end

endmodule
