// Store buffer assertions

module rdl_sb_checker
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // verilator lint_off UNUSEDSIGNAL
    // Only some fields of the wide structures are checked
    // Ports
    input logic sq_sb_commit_valid_i,
    input logic sb_sq_commit_ready_o,
    input logic sb_agu_drain_valid_ag_o,
    input logic sb_agu_drain_urgent_ag_o,
    input sb_drain_req_t sb_agu_drain_ag_o,
    input logic agu_sb_drain_grant_ag_i,
    input logic agu_sb_drain_result_valid_wb_i,
    input sb_drain_result_t agu_sb_drain_result_wb_i,
    input sb_index_t sb_agu_drain_head_o,
    input line_data_t sb_dc_drain_data_o,
    input line_mask_t sb_dc_drain_mask_o,
    input logic sb_dc_drain_start_valid_o,
    input dc_drain_start_t sb_dc_drain_start_o,
    input logic dc_sb_drain_start_ready_i,
    input logic dc_sb_drain_done_i,
    input logic [MSHR_COUNT-1:0] mshr_sb_busy_i,
    input logic sb_top_empty_o,
    input logic top_sb_barrier_valid_i,
    input logic sb_sq_atomic_check_valid_o,
    input atomic_check_t sb_sq_atomic_check_o,
    input logic sq_sb_atomic_check_ready_i,
    input logic sb_tlb_sfence_valid_o,
    input logic sb_agu_wb_valid_o,
    input writeback_t sb_agu_wb_o,
    input logic agu_sb_wb_ready_i,

    // Internal state
    input logic [SB_DEPTH-1:0] valid,
    input sb_index_t head,
    input sb_index_t tail,
    input logic [SB_INDEX_WIDTH:0] head_ptr,
    input logic [SB_INDEX_WIDTH:0] tail_ptr,
    input logic [SB_INDEX_WIDTH:0] start_ptr_q,
    input sb_index_t start_entry,
    input store_way_t way_q[SB_DEPTH],
    input line_addr_t line_q[SB_DEPTH],
    input logic fresh_q,
    input logic drain_requesting,
    input logic drain_in_flight,
    input logic drain_grant,
    input logic drain_done,
    input logic lookup_done,
    input logic merge,
    input logic alloc,
    input logic commit_fire,
    input sb_index_t commit_entry,
    input logic [BANK_INDEX_WIDTH-1:0] commit_dw,
    input logic [PIPE_COUNT-1:0][SB_DEPTH-1:0] fwd_onehot,
    input logic atomic_drain_valid,
    input logic atomic_drain_done,
    input logic drain_atomic_q,
    input logic barrier_busy
    // verilator lint_on UNUSEDSIGNAL
);

  default clocking @(posedge clk_i);
  endclocking

  // verilator lint_off SYNCASYNCNET
  // Assertions are disabled during reset, which the design uses asynchronously
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  // Rebuild the valid bits from head, tail and fullness
  logic [SB_DEPTH-1:0] valid_expected;
  logic full;

  assign full = valid[head] && (head == tail);

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      if (head == tail) begin
        valid_expected[i] = full;
      end else if (head < tail) begin
        valid_expected[i] = (sb_index_t'(i) >= head) && (sb_index_t'(i) < tail);
      end else begin
        valid_expected[i] = (sb_index_t'(i) >= head) || (sb_index_t'(i) < tail);
      end
    end
  end

  // Buffer invariants
  a_valid_matches_pointers :
  assert property (valid == valid_expected);
  a_empty :
  assert property (sb_top_empty_o == (valid == '0));
  a_urgent_full :
  assert property (sb_agu_drain_urgent_ag_o == ((valid == '1) || barrier_busy));

  // Head, start and tail pointers stay in that order, with at most two entries started
  logic [SB_INDEX_WIDTH:0] start_distance;
  logic [SB_INDEX_WIDTH:0] tail_distance;

  assign start_distance = start_ptr_q - head_ptr;
  assign tail_distance = tail_ptr - head_ptr;

  a_pointer_order :
  assert property ((start_distance <= tail_distance) && (start_distance <= 2));

  // Commit handshake
  a_ready_when_room :
  assert property ((valid != '1) |-> sb_sq_commit_ready_o);
  a_one_action :
  assert property (commit_fire |-> merge != alloc);
  a_merge_youngest :
  assert property (merge |-> valid[commit_entry] && (commit_entry == tail - 1'b1));

  // A store never merges into a started entry, and into an offered one only within its banks
  a_merge_open :
  assert property (commit_fire && merge |-> (start_distance < tail_distance));
  a_merge_start_banks :
  assert property (commit_fire && merge && sb_dc_drain_start_valid_o
      && (commit_entry == start_entry) |->
      sb_dc_drain_start_o.full_banks[commit_dw] || sb_dc_drain_start_o.partial_banks[commit_dw]);
  a_started_head_stable :
  assert property ((start_distance != '0) && !drain_done && !drain_atomic_q |=> $stable(
      sb_dc_drain_mask_o
  ) && $stable(
      sb_dc_drain_data_o
  ));

  // Starts carry a known way, in order, and the head leaves only after it started
  a_start_known_way :
  assert property (sb_dc_drain_start_valid_o |-> way_q[start_entry].known
      && (sb_dc_drain_start_o.way == way_q[start_entry].way)
      && (sb_dc_drain_start_o.set == line_q[start_entry][SET_INDEX_WIDTH-1:0]));
  a_start_banks :
  assert property (sb_dc_drain_start_valid_o |->
      ((sb_dc_drain_start_o.full_banks & sb_dc_drain_start_o.partial_banks) == '0)
      && ((sb_dc_drain_start_o.full_banks | sb_dc_drain_start_o.partial_banks) != '0));
  a_done_started :
  assert property (drain_done |-> (start_distance != '0));
  a_fresh_head :
  assert property (sb_dc_drain_start_valid_o && sb_dc_drain_start_o.fresh |->
      (start_entry == head));

  // A started entry keeps its way, because the cache reports no drop for its line meanwhile
  a_started_way_kept :
  assert property ((start_distance != '0) |-> way_q[head].known);

  // Drain request and result
  a_drain_entry :
  assert property (sb_agu_drain_valid_ag_o |-> valid[sb_agu_drain_ag_o.index] || (valid == '0));
  a_drain_grant :
  assert property (agu_sb_drain_grant_ag_i |-> sb_agu_drain_valid_ag_o);
  a_drain_hold :
  assert property (sb_agu_drain_valid_ag_o && !agu_sb_drain_grant_ag_i && !commit_fire
      |=> sb_agu_drain_valid_ag_o && $stable(
      sb_agu_drain_ag_o.index
  ) && $stable(
      sb_agu_drain_ag_o.line_addr
  ));
  a_drain_banks :
  assert property (sb_agu_drain_valid_ag_o |-> (sb_agu_drain_ag_o.banks != '0) == (valid == '0));
  a_lookup_head_only :
  assert property (sb_agu_drain_valid_ag_o && (valid != '0) |->
      (sb_agu_drain_ag_o.index == head) && (start_distance == '0) && !way_q[head].known);
  a_result_live :
  assert property (agu_sb_drain_result_valid_wb_i |-> valid[agu_sb_drain_result_wb_i.index]
      || drain_atomic_q);
  a_done_head :
  assert property (agu_sb_drain_result_valid_wb_i && agu_sb_drain_result_wb_i.done |->
      (agu_sb_drain_result_wb_i.index == head) && drain_in_flight);
  a_result_wait_kind :
  assert property (agu_sb_drain_result_valid_wb_i && !agu_sb_drain_result_wb_i.done |->
      agu_sb_drain_result_wb_i.wait_on.kind inside {WAIT_RETRY, WAIT_FILL, WAIT_MSHR_FREE});

  // Atomics and fences
  a_one_barrier :
  assert property (top_sb_barrier_valid_i |-> !barrier_busy);
  a_atomic_alone :
  assert property (atomic_drain_valid |-> (valid == '0));
  a_atomic_no_commit :
  assert property (drain_atomic_q && !drain_requesting |-> !commit_fire);
  a_atomic_one_dw :
  assert property (atomic_drain_done |-> $countones(sb_dc_drain_mask_o) <= DW_BYTES);
  a_check_hold :
  assert property (sb_sq_atomic_check_valid_o && !sq_sb_atomic_check_ready_i |=>
      sb_sq_atomic_check_valid_o && $stable(
      sb_sq_atomic_check_o
  ));
  a_check_before_wb :
  assert property (sb_sq_atomic_check_valid_o |-> !sb_agu_wb_valid_o);
  a_wb_hold :
  assert property (sb_agu_wb_valid_o && !agu_sb_wb_ready_i |=> sb_agu_wb_valid_o && $stable(
      sb_agu_wb_o
  ));
  a_sfence_pulse :
  assert property (sb_tlb_sfence_valid_o |=> !sb_tlb_sfence_valid_o);

  // Forwarding picks at most one entry
  for (genvar p = 0; p < PIPE_COUNT; p++) begin : g_pipe
    a_fwd_onehot :
    assert property ($onehot0(fwd_onehot[p]));
  end

  // Drain order against a shadow FIFO of committed stores
  // Each group stands for one entry and holds the bytes of the stores merged into it. The bank
  // write of the head must carry exactly the oldest group's bytes, within the banks of its start.
  typedef struct packed {
    line_addr_t line;
    line_mask_t mask;
    line_data_t data;
  } drain_group_t;

  drain_group_t [SB_DEPTH-1:0] group_q;
  logic [SB_INDEX_WIDTH:0] group_count_q;
  logic [SB_INDEX_WIDTH:0] group_youngest;
  logic [SB_DEPTH-1:0][BANK_COUNT-1:0] start_banks_q;
  line_addr_t [SB_DEPTH-1:0] start_line_q;
  line_addr_t store_line;
  line_mask_t store_mask;
  line_mask_t write_mask;
  line_data_t write_bits;
  logic group_write;

  assign group_youngest = group_count_q - 1'b1;
  assign store_line = rdl_sb.sq_sb_commit_i.dw_addr[DW_ADDR_WIDTH-1:BANK_INDEX_WIDTH];
  assign store_mask = line_mask_t'(rdl_sb.sq_sb_commit_i.byte_mask)
      << {rdl_sb.sq_sb_commit_i.dw_addr[BANK_INDEX_WIDTH-1:0], 3'b000};
  assign group_write = drain_done && (group_count_q != '0);

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      write_mask[b] = sb_dc_drain_mask_o[b] && start_banks_q[head][b/DW_BYTES];
      write_bits[b*8+:8] = {8{group_q[0].mask[b]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
      group_count_q <= '0;
      start_banks_q <= '0;
      start_line_q <= '0;
    end else begin
      drain_group_t [SB_DEPTH-1:0] groups;
      logic [SB_INDEX_WIDTH:0] count;
      groups = group_q;
      count  = group_count_q;

      // Add the store to the youngest group or start a group
      if (commit_fire && merge && (count != '0)) begin
        groups[group_youngest].mask = groups[group_youngest].mask | store_mask;
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (store_mask[b]) begin
            groups[group_youngest].data[b*8+:8] = rdl_sb.sq_sb_commit_i.lanes[(b%DW_BYTES)*8+:8];
          end
        end
      end else if (commit_fire && !merge && (count < (SB_INDEX_WIDTH + 1)'(SB_DEPTH))) begin
        groups[count] = '{line: store_line, mask: store_mask, data: '0};
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (store_mask[b]) begin
            groups[count].data[b*8+:8] = rdl_sb.sq_sb_commit_i.lanes[(b%DW_BYTES)*8+:8];
          end
        end
        count = count + 1'b1;
      end

      // Retire the oldest group at its bank write
      if (group_write) begin
        for (int g = 0; g < SB_DEPTH - 1; g++) begin
          groups[g] = groups[g+1];
        end
        groups[SB_DEPTH-1] = '0;
        count = count - 1'b1;
      end
      group_q <= groups;
      group_count_q <= count;

      // Keep the banks and line of each entry's start
      if (sb_dc_drain_start_valid_o && dc_sb_drain_start_ready_i) begin
        start_banks_q[start_entry] <= sb_dc_drain_start_o.full_banks
            | sb_dc_drain_start_o.partial_banks;
        start_line_q[start_entry] <= line_q[start_entry];
      end
    end
  end

  a_drain_group_room :
  assert property (commit_fire && !merge |->
      (group_count_q - (SB_INDEX_WIDTH + 1)'(group_write)) < (SB_INDEX_WIDTH + 1)'(SB_DEPTH));
  a_drain_merge_line :
  assert property (commit_fire && merge |->
      (group_count_q != '0) && (group_q[group_youngest].line == store_line)
      && !(drain_done && (group_count_q == 1)));
  a_drain_in_order :
  assert property (drain_done |-> (group_count_q != '0)
      && (start_line_q[head] == group_q[0].line)
      && (write_mask == group_q[0].mask)
      && ((sb_dc_drain_data_o & write_bits) == group_q[0].data));
  a_drain_nothing_left :
  assert property (sb_top_empty_o |-> (group_count_q == '0));

endmodule

bind rdl_sb rdl_sb_checker u_checker (
    .*,
    .way_q(way_q),
    .line_q(line_q),
    .drain_requesting(drain_state_q == DRAIN_REQUEST),
    .drain_in_flight (drain_state_q == DRAIN_FLIGHT)
);
