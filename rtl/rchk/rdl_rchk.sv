// Value-matched store check

module rdl_rchk
  import rdl_pkg::*;
  import rdl_rchk_pkg::*;
#(
    parameter int unsigned LQ_ENTRIES = LQ_DEPTH,
    parameter int unsigned BYTE_WIDTH = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Next cycle's two oldest unchecked stores, oldest first
    input logic [STAGE_COUNT-1:0] sq_rchk_stage_valid_i,
    input rchk_store_t [STAGE_COUNT-1:0] sq_rchk_stage_i,
    input logic [STAGE_COUNT-1:0][DW_BYTES-1:0][BYTE_WIDTH-1:0] sq_rchk_stage_lanes_i,

    // Staged stores checked this cycle, entry 0 then 1
    input logic [STAGE_COUNT-1:0] sq_rchk_check_valid_i,

    // Load entries
    input rchk_load_t [LQ_ENTRIES-1:0] lq_rchk_load_i,
    input logic [LQ_ENTRIES-1:0][DW_BYTES-1:0][BYTE_WIDTH-1:0] lq_rchk_load_lanes_i,
    input ppn_t [SIDE_TABLE_DEPTH-1:0] lq_rchk_side_ppn_i,

    // Check result per load entry
    output byte_mask_t   [LQ_ENTRIES-1:0] rchk_lq_set_o,
    output byte_mask_t   [LQ_ENTRIES-1:0] rchk_lq_clear_o,
    output rchk_setter_t [LQ_ENTRIES-1:0] rchk_lq_setter_o,

    // Check result per checked store
    output logic [STAGE_COUNT-1:0] rchk_mdp_store_set_o,
    output mdp_index_t [STAGE_COUNT-1:0] rchk_mdp_store_index_o,

    // Line invalidations and evictions
    input rchk_line_event_t dc_rchk_line_event_i,
    output logic [LQ_ENTRIES-1:0] rchk_lq_mark_o,
    input logic [PIPE_COUNT-1:0][MARK_STAGE_COUNT-1:0] agu_rchk_line_valid_i,
    input line_addr_t [PIPE_COUNT-1:0][MARK_STAGE_COUNT-1:0] agu_rchk_line_i,
    output logic [PIPE_COUNT-1:0][MARK_STAGE_COUNT-1:0] rchk_agu_line_mark_o,

    // Retire decision
    input byte_mask_t [LQ_ENTRIES-1:0] lq_rchk_exception_i,
    input logic [LQ_ENTRIES-1:0] lq_rchk_marked_i,
    input logic [LQ_ENTRIES-1:0] lq_rchk_oldest_i,
    output logic [LQ_ENTRIES-1:0] rchk_lq_replay_o
);

  typedef logic [DW_BYTES-1:0][BYTE_WIDTH-1:0] lanes_t;

  // Subtract one with a prefix borrow, because a plain decrement synthesizes as a ripple chain
  function automatic dw_addr_t dw_before(dw_addr_t dw);
    dw_addr_t borrow;
    borrow = ~dw;
    for (int unsigned span = 1; span < DW_ADDR_WIDTH; span = span * 2) begin
      for (int unsigned bit_index = DW_ADDR_WIDTH - 1; bit_index >= span; bit_index--) begin
        borrow[bit_index] = borrow[bit_index] & borrow[bit_index-span];
      end
    end
    return dw ^ {borrow[DW_ADDR_WIDTH-2:0], 1'b1};
  endfunction

  // Take the line before through its doubleword 0, whose decrement borrows into the line bits
  function automatic line_addr_t line_before(line_addr_t line);
    return line_addr_t'(dw_before({line, DW_LINE_LSB'(0)}) >> DW_LINE_LSB);
  endfunction

  // Hold the staged stores
  logic [STAGE_COUNT-1:0] stage_valid_q;
  rchk_store_t [STAGE_COUNT-1:0] stage_q;
  lanes_t [STAGE_COUNT-1:0] stage_lanes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= sq_rchk_stage_valid_i;
    end
  end

  for (genvar s = 0; s < STAGE_COUNT; s++) begin : g_stage
    always_ff @(posedge clk_i) begin
      if (sq_rchk_stage_valid_i[s]) begin
        stage_q[s] <= sq_rchk_stage_i[s];
        stage_lanes_q[s] <= sq_rchk_stage_lanes_i[s];
      end
    end
  end

  // Check only staged slots
  logic [STAGE_COUNT-1:0] check_fire;

  assign check_fire = sq_rchk_check_valid_i & stage_valid_q;

  // Find the second parts each staged store can meet
  // One shared decrement per store stands in for an increment per load entry. A part performed
  // alone lies in a side table page, one doubleword from the page offset of the other part.
  dw_addr_t [STAGE_COUNT-1:0] store_dw_before;
  logic [STAGE_COUNT-1:0][DW_PAGE_WIDTH-1:0] store_dw_after;
  logic [STAGE_COUNT-1:0][SIDE_TABLE_DEPTH-1:0] store_side_page;
  logic [STAGE_COUNT-1:0][SIDE_TABLE_DEPTH-1:0] store_side_hit;

  always_comb begin
    for (int s = 0; s < STAGE_COUNT; s++) begin
      store_dw_before[s] = dw_before(stage_q[s].dw_addr);
      store_dw_after[s]  = stage_q[s].dw_addr[DW_PAGE_WIDTH-1:0] + DW_PAGE_WIDTH'(1);
      for (int k = 0; k < SIDE_TABLE_DEPTH; k++) begin
        store_side_page[s][k] =
            stage_q[s].dw_addr[DW_ADDR_WIDTH-1:DW_PAGE_WIDTH] == lq_rchk_side_ppn_i[k];
        store_side_hit[s][k] = (stage_q[s].dw_addr[DW_PAGE_WIDTH-1:0] == '0) &&
            store_side_page[s][k];
      end
    end
  end

  // Compare every load entry
  logic [LQ_ENTRIES-1:0][STAGE_COUNT-1:0] entry_store_set;

  for (genvar e = 0; e < LQ_ENTRIES; e++) begin : g_entry
    rdl_rchk_entry #(
        .BYTE_WIDTH(BYTE_WIDTH)
    ) u_entry (
        .check_fire_i(check_fire),
        .store_i(stage_q),
        .store_lanes_i(stage_lanes_q),
        .store_dw_before_i(store_dw_before),
        .store_side_hit_i(store_side_hit),
        .store_side_page_i(store_side_page),
        .store_dw_after_i(store_dw_after),
        .load_i(lq_rchk_load_i[e]),
        .load_lanes_i(lq_rchk_load_lanes_i[e]),
        .set_o(rchk_lq_set_o[e]),
        .clear_o(rchk_lq_clear_o[e]),
        .setter_o(rchk_lq_setter_o[e]),
        .store_set_o(entry_store_set[e])
    );
  end

  // Report each checked store that set a bit
  always_comb begin
    rchk_mdp_store_set_o = '0;
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      rchk_mdp_store_set_o = rchk_mdp_store_set_o | entry_store_set[e];
    end
  end

  for (genvar s = 0; s < STAGE_COUNT; s++) begin : g_store_index
    assign rchk_mdp_store_index_o[s] = stage_q[s].mdp_index;
  end

  // Mark performed loads with a part in the line
  line_addr_t event_line_before;
  logic [SIDE_TABLE_DEPTH-1:0] event_side_page;
  logic [SIDE_TABLE_DEPTH-1:0] event_side_hit;
  logic [LINE_PAGE_WIDTH-1:0] event_line_index;
  logic [LINE_PAGE_WIDTH-1:0] event_line_index_after;
  logic [LINE_PAGE_WIDTH-1:0] event_line_index_before;

  always_comb begin
    event_line_before = line_before(dc_rchk_line_event_i.line_addr);
    event_line_index = dc_rchk_line_event_i.line_addr[LINE_PAGE_WIDTH-1:0];
    event_line_index_after = event_line_index + LINE_PAGE_WIDTH'(1);
    event_line_index_before = event_line_index - LINE_PAGE_WIDTH'(1);
    for (int k = 0; k < SIDE_TABLE_DEPTH; k++) begin
      event_side_page[k] = dc_rchk_line_event_i.line_addr[LINE_ADDR_WIDTH-1:LINE_PAGE_WIDTH] ==
          lq_rchk_side_ppn_i[k];
      event_side_hit[k] = (event_line_index == '0) && event_side_page[k];
    end
  end

  for (genvar e = 0; e < LQ_ENTRIES; e++) begin : g_mark
    // The boundary and the first mask do not decide a mark
    // verilator lint_off UNUSEDSIGNAL
    rchk_load_t load;
    // verilator lint_on UNUSEDSIGNAL
    line_addr_t first_line;
    logic [LINE_PAGE_WIDTH-1:0] line_index;
    logic first_hit;
    logic second_hit;
    logic side_line_hit;
    logic part_hit;

    assign load = lq_rchk_load_i[e];
    assign first_line = load.dw_addr[DW_ADDR_WIDTH-1:DW_LINE_LSB];
    assign first_hit = first_line == dc_rchk_line_event_i.line_addr;
    assign second_hit = (load.second_mask != '0) && (load.page_cross ? event_side_hit[load.side] :
        ((&load.dw_addr[DW_LINE_LSB-1:0]) && (first_line == event_line_before)));

    // Place the part performed alone in its side table page, in the line before or after the
    // other part's when the two parts lie in different lines
    assign line_index = load.dw_addr[DW_PAGE_WIDTH-1:DW_LINE_LSB];
    always_comb begin
      if (load.part.second) begin
        side_line_hit = (&load.dw_addr[DW_LINE_LSB-1:0]) ?
            (event_line_index_before == line_index) : (event_line_index == line_index);
      end else begin
        side_line_hit = (load.dw_addr[DW_LINE_LSB-1:0] == '0) ?
            (event_line_index_after == line_index) : (event_line_index == line_index);
      end
    end
    assign part_hit = (event_side_page[load.side] && side_line_hit) || (first_hit &&
        ((load.part.second ? load.byte_mask : load.second_mask) != '0));

    assign rchk_lq_mark_o[e] = dc_rchk_line_event_i.valid && load.performed &&
        (load.part.valid ? part_hit : (first_hit || second_hit));
  end

  // Mark loads in the pipes
  for (genvar p = 0; p < PIPE_COUNT; p++) begin : g_pipe
    for (genvar t = 0; t < MARK_STAGE_COUNT; t++) begin : g_pipe_stage
      assign rchk_agu_line_mark_o[p][t] = dc_rchk_line_event_i.valid &&
          agu_rchk_line_valid_i[p][t] && (agu_rchk_line_i[p][t] == dc_rchk_line_event_i.line_addr);
    end
  end

  // Replay a load with a set bit, or marked while not oldest
  for (genvar e = 0; e < LQ_ENTRIES; e++) begin : g_replay
    assign rchk_lq_replay_o[e] = (|lq_rchk_exception_i[e]) ||
        (lq_rchk_marked_i[e] && !lq_rchk_oldest_i[e]);
  end

endmodule
