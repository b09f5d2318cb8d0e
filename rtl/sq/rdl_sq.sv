// Store queue entries

module rdl_sq
  import rdl_pkg::*;
  import rdl_rchk_pkg::*;
  import rdl_sq_pkg::*;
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
    output entry_color_t [RETIRE_WIDTH-1:0] sq_top_check_color_o,

    // Store data
    input logic top_sq_data_valid_i,
    input data_issue_t top_sq_data_i,

    // Pipe results
    input logic [PIPE_COUNT-1:0] agu_sq_result_valid_wb_i,
    input sq_result_t [PIPE_COUNT-1:0] agu_sq_result_wb_i,
    input store_way_t [PIPE_COUNT-1:0] agu_sq_way_wb_i,
    input logic tlb_sq_walk_busy_i,

    // Lines that left their way or lost E or M
    input dc_way_drop_t dc_way_drop_i,

    // Forwarding
    input logic [PIPE_COUNT-1:0] agu_sq_fwd_valid_tag_i,
    input fwd_req_t [PIPE_COUNT-1:0] agu_sq_fwd_tag_i,
    output fwd_resp_t [PIPE_COUNT-1:0] sq_agu_fwd_data_o,

    // State seen by the load queue
    output logic sq_lq_oldest_unknown_valid_o,
    output sq_ptr_t sq_lq_oldest_unknown_o,
    output logic [SQ_DEPTH-1:0] sq_lq_data_valid_o,
    output sq_ptr_t sq_lq_head_o,
    output sq_ptr_t sq_lq_check_ptr_o,

    // Next cycle's two oldest unchecked stores, and the staged ones checked in this cycle
    output logic [RETIRE_WIDTH-1:0] sq_rchk_stage_valid_o,
    output rchk_store_t [RETIRE_WIDTH-1:0] sq_rchk_stage_o,
    output data_t [RETIRE_WIDTH-1:0] sq_rchk_stage_lanes_o,
    output logic [RETIRE_WIDTH-1:0] sq_rchk_check_valid_o,
    input logic [RETIRE_WIDTH-1:0] rchk_sq_store_set_i,

    // Atomic performed at the store buffer head
    input logic sb_sq_atomic_check_valid_i,
    input atomic_check_t sb_sq_atomic_check_i,
    output logic sq_sb_atomic_check_ready_o,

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
    input logic sb_sq_commit_ready_i,

    // Predictor fields of the store leaving for the store buffer
    output logic sq_top_leave_valid_o,
    output sq_leave_train_t sq_top_leave_train_o,

    // Operand of a committed atomic or SFENCE.VMA
    input logic [SQ_INDEX_WIDTH-1:0] top_sq_commit_index_i,
    output data_t sq_top_commit_data_o,

    // Page-crossing side table room for stores in DATA
    output logic [CROSS_COUNT_WIDTH-1:0] sq_agu_cross_free_o,
    output sq_ptr_t sq_agu_retire_ptr_o
);

  typedef sq_mask_t entry_mask_t;

  // The last two states hold a parked VA that came with its fault flag
  typedef enum logic [2:0] {
    ADDR_PENDING         = 3'd0,
    ADDR_PARKED          = 3'd1,
    ADDR_FLIGHT          = 3'd2,
    ADDR_KNOWN           = 3'd3,
    ADDR_FAULT           = 3'd4,
    ADDR_PARKED_VA_FAULT = 3'd5,
    ADDR_FLIGHT_VA_FAULT = 3'd6
  } addr_state_e;


  // Queue pointers
  sq_ptr_t head;
  sq_ptr_t tail;
  sq_ptr_t alloc_base;
  logic [SQ_INDEX_WIDTH:0] used;
  logic [SQ_INDEX_WIDTH:0] alloc_count;
  logic commit_fire;
  sq_ptr_t stage_ptr_d;
  sq_ptr_t check_ptr_q;
  logic atomic_wait_next;

  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker and the proof harness only
  sq_ptr_t retire_ptr_q;
  logic [SQ_INDEX_WIDTH:0] retire_count;
  sq_ptr_t stage_ptr_q;
  logic stage_behind_head;
  sq_mask_t [PIPE_COUNT-1:0] fwd_onehot;
  logic cross_take_dropped;
  entry_mask_t unknown_pick;
  // verilator lint_on UNUSEDSIGNAL

  // Entry control, valid from the pointers
  entry_mask_t valid;
  entry_mask_t live;
  entry_mask_t data_valid_q;
  entry_mask_t set_bits_q;
  entry_mask_t walk_wait_q;
  addr_state_e addr_state_q[SQ_DEPTH];

  // Entry fields, with the VA in addr_q until the PA is known
  entry_info_t info_q[SQ_DEPTH];
  sq_info_t entry_info[SQ_DEPTH];
  addr_t addr_q[SQ_DEPTH];
  store_way_t way_q[SQ_DEPTH];
  store_way_t head_way;
  entry_mask_t translated_q;
  data_t data_q[SQ_DEPTH];
  entry_color_t color_q[SQ_DEPTH];

  // Keep head and tail, applying a flush before allocation
  // The kept mask holds the valid entries that a flush in this cycle does not drop.
  rdl_ring_ptr #(
      .DEPTH(SQ_DEPTH),
      .INDEX_WIDTH(SQ_INDEX_WIDTH)
  ) u_ring (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .pop_i(commit_fire),
      .rewind_valid_i(top_sq_flush_valid_i),
      .rewind_ptr_i(top_sq_flush_index_i),
      .push_count_i(alloc_count),
      .head_o(head),
      .tail_o(tail),
      .push_base_o(alloc_base),
      // verilator lint_off PINCONNECTEMPTY
      // Allocation starts from the push base, so the next tail is not needed
      .tail_next_o(),
      // verilator lint_on PINCONNECTEMPTY
      .used_o(used),
      .live_o(valid),
      .kept_o(live)
  );

  // Derive per-entry views from registers
  entry_mask_t upper;
  entry_mask_t entry_wrap;
  entry_mask_t pending;
  entry_mask_t parked;
  entry_mask_t flight;
  entry_mask_t known;
  entry_mask_t unknown;
  entry_mask_t va_fault;
  entry_mask_t store_op;
  entry_mask_t atomic_op;
  entry_mask_t empty_op;
  byte_mask_t  entry_byte_mask[SQ_DEPTH];
  entry_mask_t entry_cross;
  byte_mask_t [SQ_DEPTH-1:0] second_mask_view;

  // Packed views for the forwarding, check and commit blocks
  addr_t [SQ_DEPTH-1:0] addr_view;
  data_t [SQ_DEPTH-1:0] data_view;
  byte_mask_t [SQ_DEPTH-1:0] byte_mask_view;
  mem_size_e [SQ_DEPTH-1:0] size_view;
  entry_color_t [SQ_DEPTH-1:0] color_view;

  // Keep the entries at or above the head index in a register, so the picks do not start with a
  // compare of the head pointer. The head moves by one entry at most, on the commit.
  entry_mask_t upper_q;
  entry_mask_t upper_after_pop;
  sq_index_t index_after_pop;

  assign index_after_pop = sq_ptr_add(head, (SQ_INDEX_WIDTH + 1)'(1)).index;

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      upper_after_pop[i] = sq_index_t'(i) >= index_after_pop;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_q <= '1;
    end else if (commit_fire) begin
      upper_q <= upper_after_pop;
    end
  end

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      upper[i] = upper_q[i];
      entry_wrap[i] = upper[i] ? head.wrap : ~head.wrap;
      pending[i] = valid[i] && (addr_state_q[i] == ADDR_PENDING);
      parked[i] = valid[i] &&
          ((addr_state_q[i] == ADDR_PARKED) || (addr_state_q[i] == ADDR_PARKED_VA_FAULT));
      flight[i] = valid[i] &&
          ((addr_state_q[i] == ADDR_FLIGHT) || (addr_state_q[i] == ADDR_FLIGHT_VA_FAULT));
      va_fault[i] = (addr_state_q[i] == ADDR_PARKED_VA_FAULT) ||
          (addr_state_q[i] == ADDR_FLIGHT_VA_FAULT);
      known[i] = valid[i] && (addr_state_q[i] == ADDR_KNOWN);
      store_op[i] = info_q[i].op == MEM_STORE;
      atomic_op[i] = (info_q[i].op == MEM_SC) || (info_q[i].op == MEM_AMO);
      empty_op[i] = (info_q[i].op == MEM_LR) || (info_q[i].op == MEM_SFENCE);
      entry_info[i] = read_info(info_q[i]);
      entry_byte_mask[i] = known[i] ?
          size_byte_mask(info_q[i].size, addr_q[i][DW_OFFSET_WIDTH-1:0]) : '0;
      entry_cross[i] = crosses_page(info_q[i].size, addr_q[i][PAGE_OFFSET_WIDTH-1:0]);
      second_mask_view[i] = known[i] ?
          second_lanes(info_q[i].size, addr_q[i][DW_OFFSET_WIDTH-1:0]) : '0;
      addr_view[i] = addr_q[i];
      data_view[i] = data_q[i];
      byte_mask_view[i] = entry_byte_mask[i];
      size_view[i] = info_q[i].size;
      color_view[i] = color_q[i];
    end
    // LR, SC, AMO and SFENCE.VMA take their address in the LQ entry. An SC or AMO still counts
    // as unknown, because a load that passes it must not be taken as ordered.
    unknown = (pending | parked | flight) & (store_op | atomic_op);
  end

  // Report pointers and free entries
  assign sq_top_tail_o = tail;
  assign sq_top_free_count_o = (SQ_INDEX_WIDTH + 1)'(SQ_DEPTH) - used;
  assign sq_lq_head_o = head;
  assign sq_lq_check_ptr_o = check_ptr_q;
  assign sq_lq_data_valid_o = data_valid_q & valid;

  // Read entry fields for fresh operands
  entry_mask_t [ADDR_PIPE_COUNT-1:0] info_select;

  always_comb begin
    sq_agu_info_ag_o = '0;
    for (int p = 0; p < ADDR_PIPE_COUNT; p++) begin
      info_select[p] = index_onehot(agu_sq_info_index_ag_i[p].index);
      for (int i = 0; i < SQ_DEPTH; i++) begin
        sq_agu_info_ag_o[p] |= entry_info[i] & {$bits(sq_info_t) {info_select[p][i]}};
      end
    end
  end

  // Present the replay candidate picked in the last cycle
  sq_ptr_t issue_ptr;
  entry_mask_t issue_pick;
  logic issue_fire;

  always_comb begin
    sq_agu_issue_ag_o = '0;
    sq_agu_issue_ag_o.index = issue_ptr;
    for (int i = 0; i < SQ_DEPTH; i++) begin
      sq_agu_issue_ag_o.info |= entry_info[i] & {$bits(sq_info_t) {issue_pick[i]}};
      sq_agu_issue_ag_o.addr |= addr_q[i] & {$bits(addr_t) {issue_pick[i]}};
      sq_agu_issue_ag_o.addr_fault |= va_fault[i] & issue_pick[i];
      sq_agu_issue_ag_o.translated |= translated_q[i] & issue_pick[i];
    end
  end

  // Allocate from the tail left by a flush
  sq_ptr_t [DISPATCH_WIDTH-1:0] alloc_ptr;
  entry_mask_t alloc_hit;
  sq_info_t alloc_info[SQ_DEPTH];

  always_comb begin
    alloc_count = '0;
    alloc_hit   = '0;
    for (int i = 0; i < SQ_DEPTH; i++) begin
      alloc_info[i] = top_sq_alloc_info_i[0];
    end
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      alloc_ptr[slot] = sq_ptr_add(alloc_base, alloc_count);
      for (int i = 0; i < SQ_DEPTH; i++) begin
        if (top_sq_alloc_valid_i[slot] && (alloc_ptr[slot].index == sq_index_t'(i))) begin
          alloc_hit[i]  = 1'b1;
          alloc_info[i] = top_sq_alloc_info_i[slot];
        end
      end
      alloc_count = alloc_count + (SQ_INDEX_WIDTH + 1)'(top_sq_alloc_valid_i[slot]);
    end
  end

  // Decode per-entry events
  // Only the address pipes carry store operands, so the load pipe's lanes are not read.
  sq_ptr_t [ADDR_PIPE_COUNT-1:0] park_ptr;
  entry_mask_t park_hit;
  entry_mask_t result_hit;
  entry_mask_t data_hit;
  entry_mask_t result_walk;
  entry_mask_t result_translated;
  addr_state_e result_state[SQ_DEPTH];
  addr_t park_addr[SQ_DEPTH];
  logic park_addr_fault[SQ_DEPTH];
  addr_t result_addr[SQ_DEPTH];
  addr_t event_addr[SQ_DEPTH];

  always_comb begin
    for (int p = 0; p < ADDR_PIPE_COUNT; p++) begin
      park_ptr[p] = sq_ptr_t'(agu_sq_park_ag_i[p].index);
    end
    for (int i = 0; i < SQ_DEPTH; i++) begin
      data_hit[i] = top_sq_data_valid_i && (top_sq_data_i.index.index == sq_index_t'(i));
      park_hit[i] = 1'b0;
      result_hit[i] = 1'b0;
      result_walk[i] = 1'b0;
      result_translated[i] = 1'b0;
      result_state[i] = ADDR_PARKED;
      park_addr[i] = '0;
      park_addr_fault[i] = 1'b0;
      result_addr[i] = '0;

      for (int p = 0; p < ADDR_PIPE_COUNT; p++) begin
        if (agu_sq_park_valid_ag_i[p] && (park_ptr[p].index == sq_index_t'(i))) begin
          park_hit[i] = 1'b1;
          park_addr[i] = agu_sq_park_ag_i[p].addr;
          park_addr_fault[i] = agu_sq_park_ag_i[p].addr_fault;
        end
      end

      // A wait result carries the VA so the entry can be replayed
      for (int p = 0; p < ADDR_PIPE_COUNT; p++) begin
        if (agu_sq_result_valid_wb_i[p] && (agu_sq_result_wb_i[p].index.index == sq_index_t'(i))) begin
          result_hit[i]  = 1'b1;
          result_addr[i] = agu_sq_result_wb_i[p].addr;
          result_walk[i] = agu_sq_result_wb_i[p].wait_on.kind == WAIT_WALK;
          result_translated[i] = agu_sq_result_wb_i[p].translated;
          if (agu_sq_result_wb_i[p].exception) begin
            result_state[i] = ADDR_FAULT;
          end else if (agu_sq_result_wb_i[p].done) begin
            result_state[i] = ADDR_KNOWN;
          end else begin
            result_state[i] = ADDR_PARKED;
          end
        end
      end

      event_addr[i] = result_hit[i] ? result_addr[i] : park_addr[i];
    end
  end

  // Find the unknown addresses of the next cycle
  entry_mask_t unknown_next;
  logic [DISPATCH_WIDTH-1:0] alloc_store;

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      unknown_next[i] = live[i] && (result_hit[i] ? (result_state[i] == ADDR_PARKED) : unknown[i]);
    end
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      alloc_store[slot] = top_sq_alloc_valid_i[slot] &&
          (top_sq_alloc_info_i[slot].opcode.op inside {MEM_STORE, MEM_SC, MEM_AMO});
    end
  end

  // Hold back page-crossing stores that the side table could not take in the next cycle
  // A store parked in AG is not tested, to keep the late park off this path. If it is granted
  // while the table is full, DATA sends it back with WAIT_SIDE_TABLE.
  sq_index_t retire_index_next;
  entry_mask_t cross_blocked;
  logic [CROSS_COUNT_WIDTH-1:0] cross_free_kept;

  assign retire_index_next = sq_ptr_add(retire_ptr_q, retire_count).index;

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      cross_blocked[i] = crosses_page(
          info_q[i].size, result_hit[i] ? result_addr[i][PAGE_OFFSET_WIDTH-1:0] :
                                          addr_q[i][PAGE_OFFSET_WIDTH-1:0])
          && !((cross_free_kept >= CROSS_COUNT_WIDTH'(2)) ||
               ((cross_free_kept == CROSS_COUNT_WIDTH'(1)) &&
                (retire_index_next == sq_index_t'(i))));
    end
  end

  // Find the parked entries that stay parked
  entry_mask_t parked_stay;
  logic [ADDR_PIPE_COUNT-1:0] park_live;

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      // A store that missed the DTLB stays out of the pick until the walk ends
      parked_stay[i] = live[i] && (result_hit[i] ? (result_state[i] == ADDR_PARKED) : parked[i])
          && !(tlb_sq_walk_busy_i && (result_hit[i] ? result_walk[i] : walk_wait_q[i]))
          && !cross_blocked[i];
    end
    for (int p = 0; p < ADDR_PIPE_COUNT; p++) begin
      park_live[p] = agu_sq_park_valid_ag_i[p] &&
          (|(live & ~result_hit & index_onehot(park_ptr[p].index)));
    end
  end

  rdl_sq_pick u_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .upper_i(upper),
      .entry_wrap_i(entry_wrap),
      .unknown_next_i(unknown_next),
      .parked_stay_i(parked_stay),
      .park_live_i(park_live),
      .park_ptr_i(park_ptr),
      .issue_grant_i(agu_sq_issue_grant_ag_i),
      .alloc_store_i(alloc_store),
      .alloc_ptr_i(alloc_ptr),
      .atomic_wait_next_i(atomic_wait_next),
      .stage_ptr_next_i(stage_ptr_d),
      .issue_valid_o(sq_agu_issue_valid_ag_o),
      .issue_ptr_o(issue_ptr),
      .issue_pick_o(issue_pick),
      .issue_fire_o(issue_fire),
      .unknown_pick_o(unknown_pick),
      .oldest_unknown_valid_o(sq_lq_oldest_unknown_valid_o),
      .oldest_unknown_o(sq_lq_oldest_unknown_o)
  );

  // Take a side table entry for each page-crossing store done at WB
  // DATA only lets such a store finish when the table has room for it. Allocation never reaches
  // a live entry, so the dispatch decode is kept off this path.
  cross_table_t cross_table;
  logic [ADDR_PIPE_COUNT-1:0] cross_take;
  sq_index_t [ADDR_PIPE_COUNT-1:0] cross_take_index;
  logic [ADDR_PIPE_COUNT-1:0][PPN_WIDTH-1:0] cross_take_ppn;
  logic [CROSS_COUNT_WIDTH-1:0] cross_free_after_take;

  always_comb begin
    for (int p = 0; p < ADDR_PIPE_COUNT; p++) begin
      cross_take_index[p] = agu_sq_result_wb_i[p].index.index;
      cross_take_ppn[p] = agu_sq_result_wb_i[p].second_ppn;
      cross_take[p] = agu_sq_result_valid_wb_i[p] && agu_sq_result_wb_i[p].done &&
          !agu_sq_result_wb_i[p].exception &&
          (&agu_sq_result_wb_i[p].addr[PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH]) &&
          ((agu_sq_result_wb_i[p].byte_mask &
            ~(byte_mask_t'('1) << agu_sq_result_wb_i[p].addr[DW_OFFSET_WIDTH-1:0])) != '0) &&
          (|(live & index_onehot(cross_take_index[p])));
    end
  end

  rdl_sq_cross u_cross (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .live_i(live),
      .commit_fire_i(commit_fire),
      .head_index_i(head.index),
      .take_valid_i(cross_take),
      .take_index_i(cross_take_index),
      .take_ppn_i(cross_take_ppn),
      .table_o(cross_table),
      .free_after_take_o(cross_free_after_take),
      .free_kept_o(cross_free_kept),
      .take_dropped_o(cross_take_dropped)
  );

  assign sq_agu_cross_free_o = cross_free_after_take;
  assign sq_agu_retire_ptr_o = retire_ptr_q;

  // Forwarding search
  rdl_sq_fwd u_fwd (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .upper_i(upper),
      .entry_wrap_i(entry_wrap),
      .data_valid_i(data_valid_q),
      .addr_i(addr_view),
      .byte_mask_i(byte_mask_view),
      .second_mask_i(second_mask_view),
      .cross_i(entry_cross),
      .cross_table_i(cross_table),
      .data_i(data_view),
      .agu_sq_fwd_valid_tag_i(agu_sq_fwd_valid_tag_i),
      .agu_sq_fwd_tag_i(agu_sq_fwd_tag_i),
      .sq_agu_fwd_data_o(sq_agu_fwd_data_o),
      .fwd_onehot_o(fwd_onehot)
  );

  // Predictor index of each entry, in register files written at allocation
  // The stage copy is read at the next stage pointer, for the two staged entries. The commit copy
  // is read at the head, because the next head is the head or the entry after it, and the commit
  // handshake is then kept off the read address.
  localparam int unsigned FIELD_FLOP_LIMIT_BITS = 64;

  logic [DISPATCH_WIDTH-1:0][SQ_INDEX_WIDTH-1:0] alloc_index;
  mdp_index_t [DISPATCH_WIDTH-1:0] alloc_mdp_index;
  mdp_index_t [1:0] stage_mdp_index;
  mdp_index_t [1:0] head_mdp_index;

  always_comb begin
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      alloc_index[slot] = alloc_ptr[slot].index;
      alloc_mdp_index[slot] = top_sq_alloc_info_i[slot].mdp_index;
    end
  end

  rdl_rf_pair #(
      .DEPTH(SQ_DEPTH),
      .WIDTH(MDP_INDEX_WIDTH),
      .WRITE_COUNT(DISPATCH_WIDTH),
      .FLOP_LIMIT_BITS(FIELD_FLOP_LIMIT_BITS),
      .WRITE_BYPASS(1'b1)
  ) u_stage_mdp_index (
      .clk_i(clk_i),
      .write_valid_i(top_sq_alloc_valid_i),
      .write_index_i(alloc_index),
      .write_data_i(alloc_mdp_index),
      .read_enable_i(1'b1),
      .read_index_i(stage_ptr_d.index),
      .read_data_o(stage_mdp_index)
  );

  rdl_rf_pair #(
      .DEPTH(SQ_DEPTH),
      .WIDTH(MDP_INDEX_WIDTH),
      .WRITE_COUNT(DISPATCH_WIDTH),
      .FLOP_LIMIT_BITS(FIELD_FLOP_LIMIT_BITS),
      .WRITE_BYPASS(1'b1)
  ) u_head_mdp_index (
      .clk_i(clk_i),
      .write_valid_i(top_sq_alloc_valid_i),
      .write_index_i(alloc_index),
      .write_data_i(alloc_mdp_index),
      .read_enable_i(1'b1),
      .read_index_i(head.index),
      .read_data_o(head_mdp_index)
  );

  // Check pointer and staging
  rdl_sq_stage u_stage (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .head_i(head),
      .alloc_base_i(alloc_base),
      .commit_fire_i(commit_fire),
      .store_op_i(store_op),
      .empty_op_i(empty_op),
      .known_i(known),
      .data_valid_i(data_valid_q),
      .data_hit_i(data_hit),
      .write_data_i(top_sq_data_i.data),
      .size_i(size_view),
      .stage_mdp_index_i(stage_mdp_index),
      .addr_i(addr_view),
      .data_i(data_view),
      .color_i(color_view),
      .cross_table_i(cross_table),
      .top_sq_flush_valid_i(top_sq_flush_valid_i),
      .top_sq_flush_index_i(top_sq_flush_index_i),
      .stage_ptr_o(stage_ptr_q),
      .stage_ptr_next_o(stage_ptr_d),
      .check_ptr_o(check_ptr_q),
      .stage_behind_head_o(stage_behind_head),
      .atomic_wait_next_o(atomic_wait_next),
      .sq_rchk_stage_valid_o(sq_rchk_stage_valid_o),
      .sq_rchk_stage_o(sq_rchk_stage_o),
      .sq_rchk_stage_lanes_o(sq_rchk_stage_lanes_o),
      .sq_rchk_check_valid_o(sq_rchk_check_valid_o),
      .rchk_sq_store_set_i(rchk_sq_store_set_i),
      .sq_top_check_color_o(sq_top_check_color_o),
      .set_bits_o(set_bits_q),
      .sb_sq_atomic_check_valid_i(sb_sq_atomic_check_valid_i),
      .sb_sq_atomic_check_i(sb_sq_atomic_check_i),
      .sq_sb_atomic_check_ready_o(sq_sb_atomic_check_ready_o)
  );

  // Retire and commit
  rdl_sq_commit u_commit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .head_i(head),
      .check_ptr_i(check_ptr_q),
      .data_valid_i(data_valid_q),
      .store_op_i(store_op),
      .atomic_op_i(atomic_op),
      .empty_op_i(empty_op),
      .set_bits_i(set_bits_q),
      .addr_i(addr_view),
      .byte_mask_i(byte_mask_view),
      .second_mask_i(second_mask_view),
      .cross_i(entry_cross),
      .cross_table_i(cross_table),
      .data_i(data_view),
      .head_mdp_index_i(head_mdp_index),
      .color_i(color_view),
      .head_way_i(head_way),
      .top_sq_retire_valid_i(top_sq_retire_valid_i),
      .retire_ptr_o(retire_ptr_q),
      .retire_count_o(retire_count),
      .sq_sb_commit_valid_o(sq_sb_commit_valid_o),
      .sq_sb_commit_o(sq_sb_commit_o),
      .sb_sq_commit_ready_i(sb_sq_commit_ready_i),
      .commit_fire_o(commit_fire),
      .sq_top_leave_valid_o(sq_top_leave_valid_o),
      .sq_top_leave_train_o(sq_top_leave_train_o),
      .top_sq_commit_index_i(top_sq_commit_index_i),
      .sq_top_commit_data_o(sq_top_commit_data_o)
  );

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
        data_valid_q[i] <= 1'b0;
        addr_state_q[i] <= ADDR_PENDING;
        walk_wait_q[i] <= 1'b0;
      end else begin
        if (alloc_hit[i] || result_hit[i] || !tlb_sq_walk_busy_i) begin
          walk_wait_q[i] <= !alloc_hit[i] && result_hit[i] && result_walk[i];
        end
        if (alloc_hit[i] || data_hit[i]) begin
          data_valid_q[i] <= ~alloc_hit[i];
        end
        if (alloc_hit[i]) begin
          addr_state_q[i] <= ADDR_PENDING;
        end else if (result_hit[i]) begin
          addr_state_q[i] <= result_state[i];
        end else if (park_hit[i]) begin
          addr_state_q[i] <= park_addr_fault[i] ? ADDR_PARKED_VA_FAULT : ADDR_PARKED;
        end else if (issue_fire && issue_pick[i]) begin
          addr_state_q[i] <= va_fault[i] ? ADDR_FLIGHT_VA_FAULT : ADDR_FLIGHT;
        end
      end
    end

    // Write entry fields
    always_ff @(posedge clk_i) begin
      if (alloc_hit[i]) begin
        info_q[i] <= keep_info(alloc_info[i]);
      end
      if (park_hit[i] || result_hit[i]) begin
        addr_q[i] <= event_addr[i];
      end
      if (alloc_hit[i]) begin
        translated_q[i] <= 1'b0;
      end else if (result_hit[i]) begin
        translated_q[i] <= result_translated[i];
      end else if (park_hit[i]) begin
        translated_q[i] <= 1'b0;
      end
      if (data_hit[i]) begin
        data_q[i] <= top_sq_data_i.data;
      end
    end
  end

  // Record the way of a store that found its line in E or M, and drop it when the line goes
  // The pipe has already dropped a match in the WB cycle, so a result needs no compare here.
  store_way_t result_way[SQ_DEPTH];

  // Select the head's way by comparing every index, so that no read passes the last entry
  always_comb begin
    head_way = '0;
    for (int i = 0; i < SQ_DEPTH; i++) begin
      if (head.index == sq_index_t'(i)) begin
        head_way = way_q[i];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      result_way[i] = '0;
      for (int p = 0; p < ADDR_PIPE_COUNT; p++) begin
        if (agu_sq_result_valid_wb_i[p] && (agu_sq_result_wb_i[p].index.index == sq_index_t'(i))
            && agu_sq_result_wb_i[p].done && !agu_sq_result_wb_i[p].exception) begin
          result_way[i] = agu_sq_way_wb_i[p];
        end
      end
    end
  end

  for (genvar i = 0; i < SQ_DEPTH; i++) begin : g_way
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        way_q[i] <= '0;
      end else if (alloc_hit[i]) begin
        way_q[i] <= '0;
      end else if (result_hit[i]) begin
        way_q[i] <= result_way[i];
      end else if (dc_way_drop_i.valid && (dc_way_drop_i.way == way_q[i].way)
                   && (dc_way_drop_i.set == addr_q[i][LINE_OFFSET_WIDTH+:SET_INDEX_WIDTH])) begin
        way_q[i].known <= 1'b0;
      end
    end
  end

endmodule
