// Store check proof harness

module rdl_rchk_formal
  import rdl_pkg::*;
  import rdl_rchk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [STAGE_COUNT-1:0] sq_rchk_stage_valid_i,
    input rchk_store_t [STAGE_COUNT-1:0] sq_rchk_stage_i,
    input logic [STAGE_COUNT-1:0][DW_BYTES-1:0][1:0] sq_rchk_stage_lanes_i,
    input logic [STAGE_COUNT-1:0] sq_rchk_check_valid_i,
    input rchk_load_t [3:0] lq_rchk_load_i,
    input logic [3:0][DW_BYTES-1:0][1:0] lq_rchk_load_lanes_i,
    input ppn_t [SIDE_TABLE_DEPTH-1:0] lq_rchk_side_ppn_i,
    input rchk_line_event_t dc_rchk_line_event_i,
    input logic [PIPE_COUNT-1:0][MARK_STAGE_COUNT-1:0] agu_rchk_line_valid_i,
    input line_addr_t [PIPE_COUNT-1:0][MARK_STAGE_COUNT-1:0] agu_rchk_line_i,
    input byte_mask_t [3:0] lq_rchk_exception_i,
    input logic [3:0] lq_rchk_marked_i,
    input logic [3:0] lq_rchk_oldest_i
);

  localparam int unsigned ENTRIES = 4;
  localparam int unsigned LANE_WIDTH = 2;

  byte_mask_t [ENTRIES-1:0] rchk_lq_set_o;
  byte_mask_t [ENTRIES-1:0] rchk_lq_clear_o;
  rchk_setter_t [ENTRIES-1:0] rchk_lq_setter_o;
  logic [STAGE_COUNT-1:0] rchk_mdp_store_set_o;
  mdp_index_t [STAGE_COUNT-1:0] rchk_mdp_store_index_o;
  logic [ENTRIES-1:0] rchk_lq_mark_o;
  logic [PIPE_COUNT-1:0][MARK_STAGE_COUNT-1:0] rchk_agu_line_mark_o;
  logic [ENTRIES-1:0] rchk_lq_replay_o;

  rdl_rchk #(
      .LQ_ENTRIES(ENTRIES),
      .BYTE_WIDTH(LANE_WIDTH)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .sq_rchk_stage_valid_i(sq_rchk_stage_valid_i),
      .sq_rchk_stage_i(sq_rchk_stage_i),
      .sq_rchk_stage_lanes_i(sq_rchk_stage_lanes_i),
      .sq_rchk_check_valid_i(sq_rchk_check_valid_i),
      .lq_rchk_load_i(lq_rchk_load_i),
      .lq_rchk_load_lanes_i(lq_rchk_load_lanes_i),
      .lq_rchk_side_ppn_i(lq_rchk_side_ppn_i),
      .rchk_lq_set_o(rchk_lq_set_o),
      .rchk_lq_clear_o(rchk_lq_clear_o),
      .rchk_lq_setter_o(rchk_lq_setter_o),
      .rchk_mdp_store_set_o(rchk_mdp_store_set_o),
      .rchk_mdp_store_index_o(rchk_mdp_store_index_o),
      .dc_rchk_line_event_i(dc_rchk_line_event_i),
      .rchk_lq_mark_o(rchk_lq_mark_o),
      .agu_rchk_line_valid_i(agu_rchk_line_valid_i),
      .agu_rchk_line_i(agu_rchk_line_i),
      .rchk_agu_line_mark_o(rchk_agu_line_mark_o),
      .lq_rchk_exception_i(lq_rchk_exception_i),
      .lq_rchk_marked_i(lq_rchk_marked_i),
      .lq_rchk_oldest_i(lq_rchk_oldest_i),
      .rchk_lq_replay_o(rchk_lq_replay_o)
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

  // Reference copy of the staged stores
  logic [1:0] ref_valid_q;
  rchk_store_t ref_older_q;
  rchk_store_t ref_younger_q;
  logic [DW_BYTES-1:0][LANE_WIDTH-1:0] ref_older_lanes_q;
  logic [DW_BYTES-1:0][LANE_WIDTH-1:0] ref_younger_lanes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_valid_q <= 2'b00;
    end else begin
      ref_valid_q <= sq_rchk_stage_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sq_rchk_stage_valid_i[0]) begin
      ref_older_q <= sq_rchk_stage_i[0];
      ref_older_lanes_q <= sq_rchk_stage_lanes_i[0];
    end
    if (sq_rchk_stage_valid_i[1]) begin
      ref_younger_q <= sq_rchk_stage_i[1];
      ref_younger_lanes_q <= sq_rchk_stage_lanes_i[1];
    end
  end

  // Check only staged stores, in order, the younger one in slot 1, or the two doublewords of
  // one split store under one pointer
  always_comb begin
    assume (!sq_rchk_check_valid_i[1] || sq_rchk_check_valid_i[0]);
    assume (!sq_rchk_check_valid_i[0] || ref_valid_q[0]);
    assume (!sq_rchk_check_valid_i[1] || ref_valid_q[1]);
    assume (!ref_valid_q[1] || sq_ptr_older(ref_older_q.sq_ptr, ref_younger_q.sq_ptr) ||
            ((ref_older_q.sq_ptr == ref_younger_q.sq_ptr) &&
             (ref_older_q.dw_addr != ref_younger_q.dw_addr)));
  end

  // Doubleword of the second part of a split load: the next one, or doubleword 0 of the page
  // that the side table names. A part performed alone lies in its side table page, one
  // doubleword after or before the page offset of the other part, which dw_addr names.
  localparam int unsigned PAGE_DW = PAGE_OFFSET_WIDTH - DW_OFFSET_WIDTH;

  function automatic dw_addr_t first_dw(rchk_load_t load);
    logic [PAGE_DW-1:0] offset;
    offset = load.dw_addr[PAGE_DW-1:0] - PAGE_DW'(1);
    if (load.part.valid && !load.part.second) begin
      return {lq_rchk_side_ppn_i[load.side], offset};
    end
    return load.dw_addr;
  endfunction

  function automatic dw_addr_t second_dw(rchk_load_t load);
    logic [PAGE_DW-1:0] offset;
    offset = load.dw_addr[PAGE_DW-1:0] + PAGE_DW'(1);
    if (load.part.valid) begin
      return load.part.second ? {lq_rchk_side_ppn_i[load.side], offset} : load.dw_addr;
    end
    if (load.page_cross) begin
      return {lq_rchk_side_ppn_i[load.side], (PAGE_OFFSET_WIDTH - DW_OFFSET_WIDTH)'(0)};
    end
    return load.dw_addr + dw_addr_t'(1);
  endfunction

  // Load byte in the store's doubleword, in either part
  function automatic logic load_byte_in(rchk_store_t store, rchk_load_t load, int unsigned lane);
    return ((store.dw_addr == first_dw(load)) && load.byte_mask[lane]) ||
        ((store.dw_addr == second_dw(load)) && load.second_mask[lane]);
  endfunction

  // A part marks the load when the event names its line: the first part of any load and a part
  // performed alone whatever their masks, any other part when its mask is not empty
  function automatic logic part_in_line(rchk_load_t load, logic second, line_addr_t line);
    logic counts;
    counts = second ? (load.second_mask != '0) : (load.byte_mask != '0);
    if ((!load.part.valid && !second) || (load.part.valid && (load.part.second == second))) begin
      counts = 1'b1;
    end
    return counts && (((second ? second_dw(load) : first_dw(load)) >> DW_LINE_LSB) ==
                      DW_ADDR_WIDTH'(line));
  endfunction

  // Store writes this load byte
  function automatic logic writes_byte(logic checked, rchk_store_t store, rchk_load_t load,
                                       int unsigned lane);
    if (!checked || !load.performed) begin
      return 1'b0;
    end
    if (!sq_ptr_older(store.sq_ptr, load.sq_boundary)) begin
      return 1'b0;
    end
    return store.byte_mask[lane] && load_byte_in(store, load, lane);
  endfunction

  // Expected result, from the youngest checked store that writes each byte
  byte_mask_t [ENTRIES-1:0] ref_set;
  byte_mask_t [ENTRIES-1:0] ref_clear;
  logic [ENTRIES-1:0] ref_older_sets;
  logic [ENTRIES-1:0] ref_younger_sets;
  logic [ENTRIES-1:0] ref_untouched;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      ref_set[e] = '0;
      ref_clear[e] = '0;
      ref_older_sets[e] = 1'b0;
      ref_younger_sets[e] = 1'b0;
      for (int b = 0; b < DW_BYTES; b++) begin
        if (writes_byte(sq_rchk_check_valid_i[1], ref_younger_q, lq_rchk_load_i[e], b)) begin
          if (ref_younger_lanes_q[b] == lq_rchk_load_lanes_i[e][b]) begin
            ref_clear[e][b] = 1'b1;
          end else begin
            ref_set[e][b] = 1'b1;
            ref_younger_sets[e] = 1'b1;
          end
        end else if (writes_byte(
                sq_rchk_check_valid_i[0], ref_older_q, lq_rchk_load_i[e], b
            )) begin
          if (ref_older_lanes_q[b] == lq_rchk_load_lanes_i[e][b]) begin
            ref_clear[e][b] = 1'b1;
          end else begin
            ref_set[e][b] = 1'b1;
            ref_older_sets[e] = 1'b1;
          end
        end
      end
      ref_untouched[e] = !lq_rchk_load_i[e].performed ||
          ((!sq_rchk_check_valid_i[0] ||
            !sq_ptr_older(ref_older_q.sq_ptr, lq_rchk_load_i[e].sq_boundary)) &&
          (!sq_rchk_check_valid_i[1] ||
           !sq_ptr_older(ref_younger_q.sq_ptr, lq_rchk_load_i[e].sq_boundary)));
    end
  end

  // Check result per load entry
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      assert (rchk_lq_set_o[e] == ref_set[e]);
      assert (rchk_lq_clear_o[e] == ref_clear[e]);
      assert (rchk_lq_setter_o[e].valid == (ref_older_sets[e] || ref_younger_sets[e]));
      if (ref_younger_sets[e]) begin
        assert (rchk_lq_setter_o[e].mdp_index == ref_younger_q.mdp_index);
      end else if (ref_older_sets[e]) begin
        assert (rchk_lq_setter_o[e].mdp_index == ref_older_q.mdp_index);
      end
      if (ref_untouched[e]) begin
        assert (rchk_lq_set_o[e] == '0);
        assert (rchk_lq_clear_o[e] == '0);
        assert (!rchk_lq_setter_o[e].valid);
      end
    end
  end

  // Loads older than both checked stores are untouched, and a load between them takes the older
  // store's result alone, even on bytes that the younger store also writes
  logic [ENTRIES-1:0] ref_before;
  logic [ENTRIES-1:0] ref_between;
  byte_mask_t [ENTRIES-1:0] ref_older_set;
  byte_mask_t [ENTRIES-1:0] ref_older_clear;
  byte_mask_t [ENTRIES-1:0] ref_younger_touch;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      ref_before[e] = sq_rchk_check_valid_i[0] &&
          !sq_ptr_older(ref_older_q.sq_ptr, lq_rchk_load_i[e].sq_boundary) &&
          (!sq_rchk_check_valid_i[1] ||
           !sq_ptr_older(ref_younger_q.sq_ptr, lq_rchk_load_i[e].sq_boundary));
      ref_between[e] = sq_rchk_check_valid_i[1] &&
          sq_ptr_older(ref_older_q.sq_ptr, lq_rchk_load_i[e].sq_boundary) &&
          !sq_ptr_older(ref_younger_q.sq_ptr, lq_rchk_load_i[e].sq_boundary);
      for (int b = 0; b < DW_BYTES; b++) begin
        ref_older_set[e][b] = writes_byte(1'b1, ref_older_q, lq_rchk_load_i[e], b) &&
            (ref_older_lanes_q[b] != lq_rchk_load_lanes_i[e][b]);
        ref_older_clear[e][b] = writes_byte(1'b1, ref_older_q, lq_rchk_load_i[e], b) &&
            (ref_older_lanes_q[b] == lq_rchk_load_lanes_i[e][b]);
        ref_younger_touch[e][b] = lq_rchk_load_i[e].performed &&
            ref_younger_q.byte_mask[b] && load_byte_in(ref_younger_q, lq_rchk_load_i[e], b);
      end
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (ref_before[e]) begin
        assert (rchk_lq_set_o[e] == '0);
        assert (rchk_lq_clear_o[e] == '0);
        assert (!rchk_lq_setter_o[e].valid);
      end
      if (ref_between[e]) begin
        assert (rchk_lq_set_o[e] == ref_older_set[e]);
        assert (rchk_lq_clear_o[e] == ref_older_clear[e]);
        assert (rchk_lq_setter_o[e].valid == (ref_older_set[e] != '0));
        if (ref_older_set[e] != '0) begin
          assert (rchk_lq_setter_o[e].mdp_index == ref_older_q.mdp_index);
        end
      end
    end
  end

  // Check result per checked store
  always_comb begin
    assert (rchk_mdp_store_set_o[0] == (|ref_older_sets));
    assert (rchk_mdp_store_set_o[1] == (|ref_younger_sets));
    if (ref_valid_q[0]) begin
      assert (rchk_mdp_store_index_o[0] == ref_older_q.mdp_index);
    end
    if (ref_valid_q[1]) begin
      assert (rchk_mdp_store_index_o[1] == ref_younger_q.mdp_index);
    end
  end

  // Mark rule
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      assert (rchk_lq_mark_o[e] == (dc_rchk_line_event_i.valid && lq_rchk_load_i[e].performed &&
          (part_in_line(lq_rchk_load_i[e], 1'b0, dc_rchk_line_event_i.line_addr) ||
           part_in_line(lq_rchk_load_i[e], 1'b1, dc_rchk_line_event_i.line_addr))));
    end
    for (int p = 0; p < PIPE_COUNT; p++) begin
      for (int t = 0; t < MARK_STAGE_COUNT; t++) begin
        assert (rchk_agu_line_mark_o[p][t] == (dc_rchk_line_event_i.valid &&
            agu_rchk_line_valid_i[p][t] && (agu_rchk_line_i[p][t] == dc_rchk_line_event_i.line_addr)));
      end
    end
  end

  // Retire decision
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      assert (rchk_lq_replay_o[e] == ((lq_rchk_exception_i[e] != '0) ||
          (lq_rchk_marked_i[e] && !lq_rchk_oldest_i[e])));
    end
  end

  // Reach both outcomes of a paired check, a mark, loads older than the checked stores, and
  // both doublewords of a split store setting bits
  always_comb begin
    cover (sq_rchk_check_valid_i == 2'b11 && (ref_set[0] != '0) && (ref_clear[0] != '0));
    cover (ref_younger_sets[1] && ref_older_sets[1]);
    cover (rchk_lq_mark_o[2] && rchk_agu_line_mark_o[1][MARK_WB]);
    cover (ref_before[0] && lq_rchk_load_i[0].performed &&
        ((lq_rchk_load_i[0].byte_mask & ref_older_q.byte_mask) != '0) &&
        (lq_rchk_load_i[0].dw_addr == ref_older_q.dw_addr));
    cover (ref_between[1] && ((ref_older_set[1] & ref_younger_touch[1]) != '0));
    cover (ref_between[3] && ((ref_older_clear[3] & ref_younger_touch[3]) != '0));
    cover (sq_rchk_check_valid_i == 2'b11 && (ref_older_q.sq_ptr == ref_younger_q.sq_ptr) &&
        (ref_set[0] != '0) && (ref_set[1] != '0));
    cover (!lq_rchk_load_i[0].page_cross &&
        ((ref_set[0] & lq_rchk_load_i[0].second_mask) != '0) &&
        ((ref_clear[0] & lq_rchk_load_i[0].byte_mask) != '0));
    cover (lq_rchk_load_i[1].page_cross && lq_rchk_load_i[1].side &&
        ((ref_set[1] & lq_rchk_load_i[1].second_mask) != '0));
    cover (rchk_lq_mark_o[2] && lq_rchk_load_i[2].page_cross &&
        ((lq_rchk_load_i[2].dw_addr >> DW_LINE_LSB) !=
         DW_ADDR_WIDTH'(dc_rchk_line_event_i.line_addr)));
    cover (lq_rchk_load_i[0].part.valid && !lq_rchk_load_i[0].part.second &&
        (lq_rchk_load_i[0].second_mask == '0) && ((ref_set[0] & lq_rchk_load_i[0].byte_mask) != '0) &&
        (lq_rchk_load_i[0].dw_addr[PAGE_DW-1:0] == '0));
    cover (lq_rchk_load_i[1].part.valid && lq_rchk_load_i[1].part.second && lq_rchk_load_i[1].side &&
        (lq_rchk_load_i[1].byte_mask == '0) && ((ref_clear[1] & lq_rchk_load_i[1].second_mask) != '0));
    cover (rchk_lq_mark_o[3] && lq_rchk_load_i[3].part.valid && (lq_rchk_load_i[3].byte_mask == '0) &&
        ((lq_rchk_load_i[3].dw_addr >> DW_LINE_LSB) != DW_ADDR_WIDTH'(dc_rchk_line_event_i.line_addr)));
  end

endmodule
