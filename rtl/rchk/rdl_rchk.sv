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

  // Compare every load entry
  logic [LQ_ENTRIES-1:0][STAGE_COUNT-1:0] entry_store_set;

  for (genvar e = 0; e < LQ_ENTRIES; e++) begin : g_entry
    rdl_rchk_entry #(
        .BYTE_WIDTH(BYTE_WIDTH)
    ) u_entry (
        .check_fire_i(check_fire),
        .store_i(stage_q),
        .store_lanes_i(stage_lanes_q),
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

  // Mark performed loads to the line
  for (genvar e = 0; e < LQ_ENTRIES; e++) begin : g_mark
    assign rchk_lq_mark_o[e] = dc_rchk_line_event_i.valid && lq_rchk_load_i[e].performed &&
        (lq_rchk_load_i[e].dw_addr[DW_ADDR_WIDTH-1:DW_LINE_LSB] == dc_rchk_line_event_i.line_addr);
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
