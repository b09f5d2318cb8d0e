// Memory port monitor

module rdl_mdp_monitor
  import rdl_mdp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Pipe slots lost to color alone
    input logic [MDP_IDLE_WIDTH-1:0] top_mdp_idle_slots_i,

    input logic [MDP_MONITOR_WIDTH-1:0] csr_mdp_window_i,
    input logic [MDP_MONITOR_WIDTH-1:0] csr_mdp_threshold_i,

    output logic monitor_color_low_o
);

  localparam int unsigned SUM_WIDTH = MDP_MONITOR_WIDTH + 1;

  typedef logic [MDP_MONITOR_WIDTH-1:0] monitor_count_t;
  typedef logic [SUM_WIDTH-1:0] monitor_sum_t;

  logic [MDP_IDLE_WIDTH-1:0] idle_slots_q;
  monitor_count_t cycle_count_q;
  monitor_count_t slot_count_q;

  // Register the idle slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_slots_q <= '0;
    end else begin
      idle_slots_q <= top_mdp_idle_slots_i;
    end
  end

  // Compare the running sums
  monitor_sum_t slot_sum;
  monitor_sum_t cycle_next;
  logic window_end;
  logic restart;

  assign slot_sum = {1'b0, slot_count_q} + monitor_sum_t'(idle_slots_q);
  assign cycle_next = {1'b0, cycle_count_q} + monitor_sum_t'(1);
  // A threshold of zero turns the monitor off rather than firing every cycle.
  assign monitor_color_low_o = (csr_mdp_threshold_i != '0)
      && (slot_sum >= {1'b0, csr_mdp_threshold_i});
  assign window_end = (cycle_next >= {1'b0, csr_mdp_window_i});
  assign restart = monitor_color_low_o || window_end;

  // Start a new window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_count_q <= '0;
      slot_count_q  <= '0;
    end else if (restart) begin
      cycle_count_q <= '0;
      slot_count_q  <= '0;
    end else begin
      cycle_count_q <= cycle_next[MDP_MONITOR_WIDTH-1:0];
      slot_count_q  <= slot_sum[MDP_MONITOR_WIDTH-1:0];
    end
  end

endmodule
