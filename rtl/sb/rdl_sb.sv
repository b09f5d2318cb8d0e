// Committed store buffer

module rdl_sb
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Committed stores from the SQ
    input logic sq_sb_commit_valid_i,
    input sb_commit_t sq_sb_commit_i,
    output logic sb_sq_commit_ready_o,

    // Head lookups and atomics in the pipes
    output logic sb_agu_drain_valid_ag_o,
    output logic sb_agu_drain_urgent_ag_o,
    output sb_drain_req_t sb_agu_drain_ag_o,
    input logic agu_sb_drain_grant_ag_i,
    input logic agu_sb_drain_result_valid_wb_i,
    input sb_drain_result_t agu_sb_drain_result_wb_i,
    input store_way_t agu_sb_drain_way_wb_i,
    output sb_index_t sb_agu_drain_head_o,

    // Head entry bytes for the drain write
    output line_data_t sb_dc_drain_data_o,
    output line_mask_t sb_dc_drain_mask_o,

    // Drains beside the pipes
    output logic sb_dc_drain_start_valid_o,
    output dc_drain_start_t sb_dc_drain_start_o,
    input logic dc_sb_drain_start_ready_i,
    output line_data_t sb_dc_drain_next_data_o,
    input logic dc_sb_drain_done_i,

    // Forwarding
    input logic [PIPE_COUNT-1:0] agu_sb_fwd_valid_tag_i,
    input fwd_req_t [PIPE_COUNT-1:0] agu_sb_fwd_tag_i,
    output fwd_resp_t [PIPE_COUNT-1:0] sb_agu_fwd_data_o,

    // Ownership wait
    input logic [MSHR_COUNT-1:0] mshr_sb_busy_i,

    // Line ways
    input  dc_way_drop_t dc_way_drop_i,
    output dc_way_drop_t sb_dc_head_way_o,

    // Occupancy
    output logic [SB_DEPTH-1:0] sb_lq_valid_o,
    output logic sb_top_empty_o,

    // Committed atomic, FENCE or SFENCE.VMA
    input logic top_sb_barrier_valid_i,
    input sb_barrier_t top_sb_barrier_i,
    input sq_ptr_t sq_sb_head_i,
    output logic sb_lq_fence_active_o,

    // Old bytes of the doublewords a drain read
    input line_data_t dc_sb_drain_line_wb_i,

    // Reservation
    output logic sb_coh_lr_valid_o,
    output line_addr_t sb_coh_lr_line_o,
    output logic sb_coh_sc_valid_o,
    input logic coh_sb_resv_valid_i,
    input line_addr_t coh_sb_resv_line_i,

    // Atomic check
    output logic sb_sq_atomic_check_valid_o,
    output atomic_check_t sb_sq_atomic_check_o,
    input logic sq_sb_atomic_check_ready_i,

    // SFENCE.VMA
    output logic sb_tlb_sfence_valid_o,
    output sfence_req_t sb_tlb_sfence_o,
    input logic tlb_sb_sfence_done_i,

    // Writeback of atomics and fences
    output logic sb_agu_wb_valid_o,
    output writeback_t sb_agu_wb_o,
    input logic agu_sb_wb_ready_i
);

  localparam int unsigned LINE_DW_COUNT = LINE_BYTES / DW_BYTES;

  typedef logic [SB_DEPTH-1:0] entry_mask_t;
  typedef logic [BANK_INDEX_WIDTH-1:0] dw_index_t;
  typedef logic [SB_INDEX_WIDTH:0] sb_ptr_t;

  typedef enum logic [1:0] {
    DRAIN_REQUEST   = 2'd0,
    DRAIN_FLIGHT    = 2'd1,
    DRAIN_WAIT_FILL = 2'd2,
    DRAIN_WAIT_FREE = 2'd3
  } drain_state_e;

  typedef struct packed {
    logic overlap;
    logic covers;
    logic atomic;
    sb_index_t entry;
    dw_index_t dw;
  } fwd_pick_t;

  // Pick the youngest set bit, counting from the head
  function automatic entry_mask_t pick_youngest(entry_mask_t mask, entry_mask_t upper);
    logic [2*SB_DEPTH-1:0] ordered;
    logic [2*SB_DEPTH-1:0] first;
    logic seen;
    ordered = {mask & ~upper, mask};
    seen = 1'b0;
    for (int k = 2 * SB_DEPTH - 1; k >= 0; k--) begin
      first[k] = ordered[k] & ~seen;
      seen = seen | ordered[k];
    end
    return first[SB_DEPTH-1:0] | first[2*SB_DEPTH-1:SB_DEPTH];
  endfunction

  function automatic sb_index_t onehot_index(entry_mask_t onehot);
    sb_index_t index;
    index = '0;
    for (int i = 0; i < SB_DEPTH; i++) begin
      if (onehot[i]) begin
        index = index | sb_index_t'(i);
      end
    end
    return index;
  endfunction

  // Buffer order and drain control
  logic [SB_INDEX_WIDTH:0] head_ptr;
  logic [SB_INDEX_WIDTH:0] tail_ptr;
  sb_index_t head;
  sb_index_t tail;
  entry_mask_t valid;
  logic empty;
  logic full;
  logic drain_done;
  logic lookup_done;
  logic alloc;
  sb_ptr_t start_ptr_q;
  sb_index_t start_entry;
  logic start_fire;
  logic fresh_q;
  logic lookup_way;
  logic drain_atomic_q;
  drain_state_e drain_state_q;
  mshr_id_t drain_fill_id_q;

  // Entry fields
  line_addr_t line_q[SB_DEPTH];
  line_data_t data_q[SB_DEPTH];
  line_mask_t mask_q[SB_DEPTH];
  store_way_t way_q[SB_DEPTH];

  // Keep the ring, one allocation and one drain per cycle
  rdl_ring_ptr #(
      .DEPTH(SB_DEPTH),
      .INDEX_WIDTH(SB_INDEX_WIDTH)
  ) u_ring (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .pop_i(drain_done),
      .rewind_valid_i(1'b0),
      .rewind_ptr_i('0),
      .push_count_i((SB_INDEX_WIDTH + 1)'(alloc)),
      .head_o(head_ptr),
      .tail_o(tail_ptr),
      // verilator lint_off PINCONNECTEMPTY
      // The buffer is never flushed, so the rewind outputs repeat the tail and the valid bits, and
      // the flags below compare the pointers, which is shallower than the occupancy count
      .push_base_o(),
      .tail_next_o(),
      .used_o(),
      .kept_o(),
      // verilator lint_on PINCONNECTEMPTY
      .live_o(valid)
  );

  assign head = head_ptr[SB_INDEX_WIDTH-1:0];
  assign tail = tail_ptr[SB_INDEX_WIDTH-1:0];
  assign empty = (head_ptr == tail_ptr);
  assign full = (head == tail) && (head_ptr[SB_INDEX_WIDTH] != tail_ptr[SB_INDEX_WIDTH]);
  assign start_entry = start_ptr_q[SB_INDEX_WIDTH-1:0];
  assign sb_lq_valid_o = valid;
  assign sb_top_empty_o = empty;
  assign sb_agu_drain_head_o = head;

  // Atomic and fence slot
  logic barrier_busy;
  logic barrier_own_entry;
  logic atomic_drain_valid;
  line_addr_t atomic_drain_line;
  logic [BANK_COUNT-1:0] atomic_drain_banks;
  logic atomic_drain_done;
  data_t atomic_write_lanes;
  byte_mask_t atomic_write_mask;
  logic atomic_fwd_active;
  logic [DW_ADDR_WIDTH-1:0] atomic_fwd_dw_addr;
  byte_mask_t atomic_fwd_mask;

  rdl_sb_atomic u_atomic (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .top_sb_barrier_valid_i(top_sb_barrier_valid_i),
      .top_sb_barrier_i(top_sb_barrier_i),
      .busy_o(barrier_busy),
      .own_entry_o(barrier_own_entry),
      .ring_empty_i(empty),
      .sq_sb_head_i(sq_sb_head_i),
      .atomic_drain_valid_o(atomic_drain_valid),
      .atomic_drain_line_o(atomic_drain_line),
      .atomic_drain_banks_o(atomic_drain_banks),
      .atomic_drain_done_i(atomic_drain_done),
      .dc_sb_drain_line_wb_i(dc_sb_drain_line_wb_i),
      .atomic_write_lanes_o(atomic_write_lanes),
      .atomic_write_mask_o(atomic_write_mask),
      .atomic_fwd_active_o(atomic_fwd_active),
      .atomic_fwd_dw_addr_o(atomic_fwd_dw_addr),
      .atomic_fwd_mask_o(atomic_fwd_mask),
      .sb_coh_lr_valid_o(sb_coh_lr_valid_o),
      .sb_coh_lr_line_o(sb_coh_lr_line_o),
      .sb_coh_sc_valid_o(sb_coh_sc_valid_o),
      .coh_sb_resv_valid_i(coh_sb_resv_valid_i),
      .coh_sb_resv_line_i(coh_sb_resv_line_i),
      .sb_sq_atomic_check_valid_o(sb_sq_atomic_check_valid_o),
      .sb_sq_atomic_check_o(sb_sq_atomic_check_o),
      .sq_sb_atomic_check_ready_i(sq_sb_atomic_check_ready_i),
      .sb_tlb_sfence_valid_o(sb_tlb_sfence_valid_o),
      .sb_tlb_sfence_o(sb_tlb_sfence_o),
      .tlb_sb_sfence_done_i(tlb_sb_sfence_done_i),
      .sb_agu_wb_valid_o(sb_agu_wb_valid_o),
      .sb_agu_wb_o(sb_agu_wb_o),
      .agu_sb_wb_ready_i(agu_sb_wb_ready_i),
      .sb_lq_fence_active_o(sb_lq_fence_active_o)
  );

  // Ask a pipe to look up the head whose way is unknown, or to perform the atomic
  // The head is looked up only while nothing has started, and an atomic asks only while the ring
  // is empty, so one lookup at a time is in the pipe.
  logic drain_grant;
  logic head_lookup;
  line_mask_t atomic_line_mask;

  assign head_lookup = !empty && (start_ptr_q == head_ptr) && !way_q[head].known;
  assign sb_agu_drain_valid_ag_o = (head_lookup || atomic_drain_valid)
      && (drain_state_q == DRAIN_REQUEST);
  assign sb_agu_drain_urgent_ag_o = full || barrier_busy;
  assign drain_grant = sb_agu_drain_valid_ag_o & agu_sb_drain_grant_ag_i;
  assign lookup_done = agu_sb_drain_result_valid_wb_i & agu_sb_drain_result_wb_i.done
      & ~drain_atomic_q & (agu_sb_drain_result_wb_i.index == head);
  assign atomic_drain_done = agu_sb_drain_result_valid_wb_i & agu_sb_drain_result_wb_i.done
      & drain_atomic_q;
  assign drain_done = dc_sb_drain_done_i;

  assign sb_agu_drain_ag_o.index = head;
  assign sb_agu_drain_ag_o.line_addr = empty ? atomic_drain_line : line_q[head];
  assign sb_agu_drain_ag_o.banks = empty ? atomic_drain_banks : '0;

  // Write the atomic's bytes in place of the head's
  assign atomic_line_mask = line_mask_t'(atomic_write_mask) << {atomic_fwd_dw_addr[BANK_INDEX_WIDTH-1:0], 3'b000};
  assign sb_dc_drain_data_o = drain_atomic_q ? {LINE_DW_COUNT{atomic_write_lanes}} : data_q[head];
  assign sb_dc_drain_mask_o = drain_atomic_q ? atomic_line_mask : mask_q[head];
  assign sb_dc_drain_next_data_o = data_q[head+1'b1];

  // Offer the next entry with a known way to the drain pipeline
  logic [BANK_COUNT-1:0] start_written;
  logic [BANK_COUNT-1:0] start_full;

  always_comb begin
    for (int dw = 0; dw < LINE_DW_COUNT; dw++) begin
      start_written[dw] = (mask_q[start_entry][dw*DW_BYTES+:DW_BYTES] != '0);
      start_full[dw] = (mask_q[start_entry][dw*DW_BYTES+:DW_BYTES] == '1);
    end
  end

  assign sb_dc_drain_start_valid_o = (start_ptr_q != tail_ptr) && way_q[start_entry].known;
  assign sb_dc_drain_start_o = '{
          set: line_q[start_entry][SET_INDEX_WIDTH-1:0],
          way: way_q[start_entry].way,
          full_banks: start_full,
          partial_banks: start_written & ~start_full,
          reserve: full || barrier_busy,
          fresh: fresh_q && (start_ptr_q == head_ptr)
      };
  assign start_fire = sb_dc_drain_start_valid_o && dc_sb_drain_start_ready_i;

  // Decide the next drain state
  // Each lookup or atomic waits in the pipe for its result, and a failed one holds the next
  // request until its wait is released.
  drain_state_e drain_state_d;
  drain_state_e drain_wait_state;
  logic drain_released;

  always_comb begin
    drain_released = 1'b1;
    case (agu_sb_drain_result_wb_i.wait_on.kind)
      WAIT_FILL: drain_released = !mshr_sb_busy_i[mshr_id_t'(agu_sb_drain_result_wb_i.wait_on.id)];
      WAIT_MSHR_FREE: drain_released = (mshr_sb_busy_i != '1);
      default: drain_released = 1'b1;
    endcase
    drain_wait_state = (agu_sb_drain_result_wb_i.wait_on.kind == WAIT_FILL) ? DRAIN_WAIT_FILL
                                                                            : DRAIN_WAIT_FREE;

    drain_state_d = drain_state_q;
    case (drain_state_q)
      DRAIN_REQUEST: begin
        if (drain_grant) begin
          drain_state_d = DRAIN_FLIGHT;
        end
      end
      DRAIN_FLIGHT: begin
        if (agu_sb_drain_result_valid_wb_i) begin
          if (agu_sb_drain_result_wb_i.done || drain_released) begin
            drain_state_d = DRAIN_REQUEST;
          end else begin
            drain_state_d = drain_wait_state;
          end
        end
      end
      DRAIN_WAIT_FILL: begin
        if (!mshr_sb_busy_i[drain_fill_id_q]) begin
          drain_state_d = DRAIN_REQUEST;
        end
      end
      default: begin
        if (mshr_sb_busy_i != '1) begin
          drain_state_d = DRAIN_REQUEST;
        end
      end
    endcase
  end

  // Merge into the youngest entry or allocate a new one
  sb_index_t youngest;
  logic youngest_offered;
  logic youngest_open;
  logic youngest_dw_written;
  dw_index_t commit_dw;
  logic merge;
  logic commit_fire;
  sb_index_t commit_entry;
  line_addr_t commit_line;
  line_mask_t commit_mask;
  line_data_t commit_data;
  line_data_t commit_bits;

  assign youngest = tail - 1'b1;
  assign commit_line = sq_sb_commit_i.dw_addr[DW_ADDR_WIDTH-1:BANK_INDEX_WIDTH];
  assign commit_mask = line_mask_t'(sq_sb_commit_i.byte_mask)
      << {sq_sb_commit_i.dw_addr[BANK_INDEX_WIDTH-1:0], 3'b000};
  assign commit_data = {LINE_DW_COUNT{sq_sb_commit_i.lanes}};

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      commit_bits[b*8+:8] = {8{commit_mask[b]}};
    end
  end

  // Merge into an entry offered for a start only within the doublewords it already holds. The
  // start of this cycle fixes those banks, and the cache writes them from the entry's bytes of
  // later cycles, so the merge needs no look at the start ready. A started entry takes no more
  // stores.
  assign commit_dw = sq_sb_commit_i.dw_addr[BANK_INDEX_WIDTH-1:0];
  assign youngest_offered = (start_ptr_q == tail_ptr - 1'b1) && way_q[youngest].known;
  assign youngest_open = (start_ptr_q != tail_ptr);
  assign youngest_dw_written = (mask_q[youngest][commit_dw*DW_BYTES+:DW_BYTES] != '0);
  assign merge = youngest_open && (line_q[youngest] == commit_line)
      && (!youngest_offered || youngest_dw_written);
  // Take and drop the SQ entry of the operation in the slot, which is no store
  assign sb_sq_commit_ready_o = merge || !full || barrier_own_entry;
  assign commit_fire = sq_sb_commit_valid_i & sb_sq_commit_ready_o & ~barrier_own_entry;
  assign alloc = commit_fire & ~merge;
  assign commit_entry = merge ? youngest : tail;

  // Update drain control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_ptr_q     <= '0;
      fresh_q         <= 1'b0;
      drain_atomic_q  <= 1'b0;
      drain_state_q   <= DRAIN_REQUEST;
      drain_fill_id_q <= '0;
    end else begin
      if (start_fire) begin
        start_ptr_q <= start_ptr_q + 1'b1;
      end
      if (start_fire) begin
        fresh_q <= 1'b0;
      end else if (lookup_way) begin
        fresh_q <= 1'b1;
      end else if (!way_q[head].known) begin
        fresh_q <= 1'b0;
      end
      if (drain_grant) begin
        drain_atomic_q <= empty;
      end else if (agu_sb_drain_result_valid_wb_i && drain_atomic_q) begin
        drain_atomic_q <= 1'b0;
      end
      drain_state_q <= drain_state_d;
      if (agu_sb_drain_result_valid_wb_i) begin
        drain_fill_id_q <= mshr_id_t'(agu_sb_drain_result_wb_i.wait_on.id);
      end
    end
  end

  // Write entry fields
  for (genvar i = 0; i < SB_DEPTH; i++) begin : g_entry
    logic write;

    assign write = commit_fire && (commit_entry == sb_index_t'(i));

    always_ff @(posedge clk_i) begin
      if (alloc && (tail == sb_index_t'(i))) begin
        line_q[i] <= commit_line;
      end
      if (write) begin
        mask_q[i] <= merge ? (mask_q[i] | commit_mask) : commit_mask;
      end
    end

    always_ff @(posedge clk_i) begin
      if (write) begin
        data_q[i] <= (data_q[i] & ~commit_bits) | (commit_data & commit_bits);
      end
    end
  end

  // Keep the way of each entry's line while it is held in E or M
  // A way on the commit port is compared with the drop of this cycle as the entry's own is, so
  // a line that goes in the cycle of the commit is not written with its old way.
  store_way_t commit_way;


  function automatic logic way_dropped(dc_way_drop_t drop, set_index_t set, store_way_t way);
    return drop.valid && way.known && (drop.set == set) && (drop.way == way.way);
  endfunction

  assign commit_way = '{
          known:
          sq_sb_commit_i.way.known
          && !
          way_dropped
          (
              dc_way_drop_i, commit_line[SET_INDEX_WIDTH-1:0], sq_sb_commit_i.way
          ),
          way: sq_sb_commit_i.way.way
      };

  // Take the way of the head's own lookup, which the pipe has already compared with the drops
  // A head that a coalescing store gave a way may start while its lookup is still in the pipe
  assign lookup_way = lookup_done && agu_sb_drain_way_wb_i.known && (start_ptr_q == head_ptr)
      && !start_fire;

  for (genvar i = 0; i < SB_DEPTH; i++) begin : g_way
    logic write;
    logic keep;
    logic lookup_here;

    assign write = commit_fire && (commit_entry == sb_index_t'(i));
    assign keep = way_q[i].known && !way_dropped(
        dc_way_drop_i, line_q[i][SET_INDEX_WIDTH-1:0], way_q[i]
    );
    assign lookup_here = lookup_way && (head == sb_index_t'(i));

    // A coalescing store without a way leaves the head's lookup result of the same cycle in
    // place, so the head is not looked up twice. Both ways were compared with this cycle's drop.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        way_q[i] <= '0;
      end else if (write && !merge) begin
        way_q[i] <= commit_way;
      end else if (write && !keep && (commit_way.known || !lookup_here)) begin
        way_q[i] <= commit_way;
      end else if (lookup_here) begin
        way_q[i] <= agu_sb_drain_way_wb_i;
      end else if (!keep) begin
        way_q[i].known <= 1'b0;
      end
    end
  end

  assign sb_dc_head_way_o = '{
          valid: !empty && way_q[head].known,
          set: line_q[head][SET_INDEX_WIDTH-1:0],
          way: way_q[head].way
      };

  // Find the youngest overlapping entry
  fwd_pick_t [PIPE_COUNT-1:0] fwd_pick;
  fwd_pick_t [PIPE_COUNT-1:0] fwd_pick_q;
  entry_mask_t upper;
  entry_mask_t [PIPE_COUNT-1:0] fwd_match;
  entry_mask_t [PIPE_COUNT-1:0] fwd_onehot;
  sb_index_t [PIPE_COUNT-1:0] fwd_index;
  byte_mask_t fwd_bytes[PIPE_COUNT][SB_DEPTH];

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      upper[i] = sb_index_t'(i) >= head;
    end
    for (int p = 0; p < PIPE_COUNT; p++) begin
      for (int i = 0; i < SB_DEPTH; i++) begin
        fwd_bytes[p][i] = mask_q[i][agu_sb_fwd_tag_i[p].paddr[LINE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH]*
            DW_BYTES+:DW_BYTES];
        fwd_match[p][i] = valid[i]
            && (line_q[i] == agu_sb_fwd_tag_i[p].paddr[PADDR_WIDTH-1:LINE_OFFSET_WIDTH])
            && ((fwd_bytes[p][i] & agu_sb_fwd_tag_i[p].byte_mask) != '0);
      end
      fwd_onehot[p] = pick_youngest(fwd_match[p], upper);
      fwd_index[p] = onehot_index(fwd_onehot[p]);
      fwd_pick[p].overlap = agu_sb_fwd_valid_tag_i[p] && (fwd_match[p] != '0);
      fwd_pick[p].covers = (agu_sb_fwd_tag_i[p].byte_mask & ~fwd_bytes[p][fwd_index[p]]) == '0;
      fwd_pick[p].atomic = agu_sb_fwd_valid_tag_i[p] && atomic_fwd_active
          && (agu_sb_fwd_tag_i[p].paddr[PADDR_WIDTH-1:DW_OFFSET_WIDTH] == atomic_fwd_dw_addr)
          && ((agu_sb_fwd_tag_i[p].byte_mask & atomic_fwd_mask) != '0);
      fwd_pick[p].entry = fwd_index[p];
      fwd_pick[p].dw = agu_sb_fwd_tag_i[p].paddr[LINE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH];
    end
  end

  // Hold the pick for DATA
  for (genvar p = 0; p < PIPE_COUNT; p++) begin : g_fwd
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fwd_pick_q[p] <= '0;
      end else if (agu_sb_fwd_valid_tag_i[p] || fwd_pick_q[p].overlap || fwd_pick_q[p].atomic) begin
        fwd_pick_q[p] <= fwd_pick[p];
      end
    end
  end

  // Answer in DATA from the held pick
  // Bytes under the load cannot change between TAG and DATA. A store merged in the TAG cycle
  // does not overlap the load, or the SQ answer would have been used, and a freed entry is
  // rewritten no earlier than the end of DATA.
  always_comb begin
    for (int p = 0; p < PIPE_COUNT; p++) begin
      sb_agu_fwd_data_o[p].overlap = fwd_pick_q[p].overlap;
      sb_agu_fwd_data_o[p].hit = fwd_pick_q[p].overlap & fwd_pick_q[p].covers;
      sb_agu_fwd_data_o[p].lanes = data_q[fwd_pick_q[p].entry][fwd_pick_q[p].dw*XLEN+:XLEN];
      sb_agu_fwd_data_o[p].wait_on = '{kind: WAIT_NONE, id: '0};
      if (fwd_pick_q[p].overlap && !fwd_pick_q[p].covers) begin
        sb_agu_fwd_data_o[p].wait_on = '{
            kind: WAIT_SB_DRAIN,
            id: WAIT_ID_WIDTH'(fwd_pick_q[p].entry)
        };
      end

      // An SC or AMO is younger than every entry, and its bytes exist only once written
      if (fwd_pick_q[p].atomic) begin
        sb_agu_fwd_data_o[p].overlap = 1'b1;
        sb_agu_fwd_data_o[p].hit = 1'b0;
        sb_agu_fwd_data_o[p].wait_on = '{kind: WAIT_RETRY, id: '0};
      end
    end
  end

endmodule
