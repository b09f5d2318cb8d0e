// Color-set memory dependence predictor

module rdl_mdp
  import rdl_pkg::*;
  import rdl_mdp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Dispatch reads, slot 0 older
    input logic [DISPATCH_WIDTH-1:0] top_mdp_read_valid_i,
    input mdp_read_t [DISPATCH_WIDTH-1:0] top_mdp_read_i,
    output logic mdp_top_dispatch_ready_o,

    // Color results, one cycle after the read
    output logic [DISPATCH_WIDTH-1:0] mdp_top_result_valid_o,
    output mdp_result_t [DISPATCH_WIDTH-1:0] mdp_top_result_o,

    // Flush
    input logic   top_mdp_flush_valid_i,
    input flush_t top_mdp_flush_i,

    // Control and status registers
    input mdp_mode_e csr_mdp_mode_i,
    input logic [MDP_MONITOR_WIDTH-1:0] csr_mdp_window_i,
    input logic [MDP_MONITOR_WIDTH-1:0] csr_mdp_threshold_i,
    input logic csr_mdp_clear_i,
    output logic mdp_top_busy_o,

    // Scheduling color for the queues
    output color_t mdp_top_global_color_o,
    output logic   mdp_top_color_enable_o,

    // Watch the port utilization
    input logic [MDP_IDLE_WIDTH-1:0] top_mdp_idle_slots_i,

    // Queue retire updates
    input logic top_mdp_success_valid_i,
    input mdp_success_t top_mdp_success_i,
    input logic top_mdp_collision_valid_i,
    input mdp_collision_t top_mdp_collision_i,
    output logic mdp_top_collision_ready_o,

    // Count events
    output mdp_count_t mdp_top_deferred_count_o,
    output mdp_count_t mdp_top_update_count_o,
    output mdp_count_t mdp_top_drop_count_o
);

  localparam mdp_row_t SWEEP_LAST_ROW = mdp_row_t'(MDP_ROW_COUNT - 1);

  // Clear the banks after reset or a request
  logic sweep_busy_q;
  mdp_row_t sweep_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_busy_q <= 1'b1;
      sweep_row_q  <= '0;
    end else if (csr_mdp_clear_i) begin
      sweep_busy_q <= 1'b1;
      sweep_row_q  <= '0;
    end else if (sweep_busy_q) begin
      sweep_busy_q <= (sweep_row_q != SWEEP_LAST_ROW);
      sweep_row_q  <= sweep_row_q + mdp_row_t'(1);
    end
  end

  // Serve dispatch reads
  logic [MDP_BANK_COUNT-1:0] read_bank_enable;
  mdp_row_t [MDP_BANK_COUNT-1:0] read_bank_row;
  mdp_word_t [MDP_BANK_COUNT-1:0] bank_read_data;
  logic [1:0] read_deferred_count;

  rdl_mdp_read u_read (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .top_mdp_read_valid_i(top_mdp_read_valid_i),
      .top_mdp_read_i(top_mdp_read_i),
      .mdp_top_dispatch_ready_o(mdp_top_dispatch_ready_o),
      .top_mdp_flush_valid_i(top_mdp_flush_valid_i),
      .top_mdp_flush_i(top_mdp_flush_i),
      .sweep_read_busy_i(sweep_busy_q),
      .read_bank_enable_o(read_bank_enable),
      .read_bank_row_o(read_bank_row),
      .bank_read_data_i(bank_read_data),
      .mdp_top_result_valid_o(mdp_top_result_valid_o),
      .mdp_top_result_o(mdp_top_result_o),
      .read_deferred_count_o(read_deferred_count)
  );

  // Queue retire updates
  logic update_bank_write_valid;
  mdp_update_t update_bank_write;
  logic update_drop;

  rdl_mdp_update u_update (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .csr_mdp_mode_i(csr_mdp_mode_i),
      .top_mdp_success_valid_i(top_mdp_success_valid_i),
      .top_mdp_success_i(top_mdp_success_i),
      .top_mdp_collision_valid_i(top_mdp_collision_valid_i),
      .top_mdp_collision_i(top_mdp_collision_i),
      .mdp_top_collision_ready_o(mdp_top_collision_ready_o),
      .sweep_update_busy_i(sweep_busy_q),
      .read_bank_enable_i(read_bank_enable),
      .read_bank_row_i(read_bank_row),
      .update_bank_write_valid_o(update_bank_write_valid),
      .update_bank_write_o(update_bank_write),
      .update_drop_o(update_drop)
  );

  // Drive the bank write ports
  // Each data pin gets its own gate from the slot decode, because a color bit replicated to every
  // slot of both banks loads 64 macro pins and missed the clock by over 400 ps.
  logic [MDP_BANK_COUNT-1:0] bank_write_enable;
  mdp_row_t bank_write_row;
  mdp_word_t [MDP_BANK_COUNT-1:0] bank_write_data;
  mdp_word_t bank_write_mask;
  logic [MDP_WORD_WIDTH/COLOR_WIDTH-1:0] write_slot;

  always_comb begin
    for (int bank = 0; bank < MDP_BANK_COUNT; bank++) begin
      bank_write_enable[bank] = sweep_busy_q ||
          (update_bank_write_valid && (index_bank(update_bank_write.mdp_index) == 1'(bank)));
    end

    write_slot = '0;
    write_slot[index_slot(update_bank_write.mdp_index)] = !sweep_busy_q;

    for (int bank = 0; bank < MDP_BANK_COUNT; bank++) begin
      for (int slot = 0; slot < MDP_WORD_WIDTH / COLOR_WIDTH; slot++) begin
        bank_write_data[bank][slot*COLOR_WIDTH+:COLOR_WIDTH] =
            update_bank_write.color & {COLOR_WIDTH{write_slot[slot]}};
      end
    end

    for (int slot = 0; slot < MDP_WORD_WIDTH / COLOR_WIDTH; slot++) begin
      bank_write_mask[slot*COLOR_WIDTH+:COLOR_WIDTH] = {COLOR_WIDTH{sweep_busy_q || write_slot[slot]}};
    end

    bank_write_row = sweep_busy_q ? sweep_row_q : index_row(update_bank_write.mdp_index);
  end

  // Hold the colors in two register files
  for (genvar bank = 0; bank < MDP_BANK_COUNT; bank++) begin : g_bank
    rdl_rf_1r1w #(
        .DEPTH(MDP_ROW_COUNT),
        .WIDTH(MDP_WORD_WIDTH)
    ) u_colors (
        .clk_i(clk_i),
        .read_enable_i(read_bank_enable[bank]),
        .read_addr_i(read_bank_row[bank]),
        .read_data_o(bank_read_data[bank]),
        .write_enable_i(bank_write_enable[bank]),
        .write_addr_i(bank_write_row),
        .write_data_i(bank_write_data[bank]),
        .write_mask_i(bank_write_mask)
    );
  end

  // Watch the port utilization
  logic monitor_color_low;

  rdl_mdp_monitor u_monitor (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .top_mdp_idle_slots_i(top_mdp_idle_slots_i),
      .csr_mdp_window_i(csr_mdp_window_i),
      .csr_mdp_threshold_i(csr_mdp_threshold_i),
      .monitor_color_low_o(monitor_color_low)
  );

  // Move the global color
  color_t global_color_q;
  color_t global_color_d;
  logic   aggressive;

  assign aggressive = (csr_mdp_mode_i == MDP_AGGRESSIVE);

  // The monitor acts first, then the entering stores in age order.
  always_comb begin
    global_color_d = global_color_q;
    if (monitor_color_low) begin
      global_color_d = aggressive ? MDP_COLOR_MAX : color_increment(global_color_q);
    end
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      if (mdp_top_result_valid_o[k] && mdp_top_result_o[k].sq_valid) begin
        if (aggressive) begin
          if (mdp_top_result_o[k].color == MDP_COLOR_MAX) begin
            global_color_d = color_decrement(global_color_d);
          end
        end else if (mdp_top_result_o[k].color < global_color_d) begin
          global_color_d = mdp_top_result_o[k].color;
        end
      end
    end
    if (csr_mdp_clear_i) begin
      global_color_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_color_q <= '0;
    end else begin
      global_color_q <= global_color_d;
    end
  end

  // Count events
  // The deferred reads and dropped updates are counted a cycle late, because both are decided
  // at the end of long paths and the 16-bit adders would add to them.
  mdp_count_t deferred_count_q;
  mdp_count_t update_count_q;
  mdp_count_t drop_count_q;
  logic [1:0] deferred_event_q;
  logic drop_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deferred_count_q <= '0;
      update_count_q <= '0;
      drop_count_q <= '0;
      deferred_event_q <= '0;
      drop_event_q <= 1'b0;
    end else begin
      deferred_event_q <= read_deferred_count;
      drop_event_q <= update_drop;
      if (deferred_event_q != '0) begin
        deferred_count_q <= deferred_count_q + mdp_count_t'(deferred_event_q);
      end
      if (update_bank_write_valid) begin
        update_count_q <= update_count_q + mdp_count_t'(1);
      end
      if (drop_event_q) begin
        drop_count_q <= drop_count_q + mdp_count_t'(1);
      end
    end
  end

  assign mdp_top_busy_o = sweep_busy_q;
  assign mdp_top_global_color_o = global_color_q;
  assign mdp_top_color_enable_o = (csr_mdp_mode_i == MDP_BASIC) || aggressive;
  assign mdp_top_deferred_count_o = deferred_count_q;
  assign mdp_top_update_count_o = update_count_q;
  assign mdp_top_drop_count_o = drop_count_q;

endmodule
