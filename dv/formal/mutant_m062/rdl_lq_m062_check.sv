// Entry 0 order bit check for mutant m062

module rdl_lq_m062_check
  import rdl_pkg::*;
  import rdl_lq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic write_i,
    input lq_state_e state_i,
    input logic part_i,
    input logic replay_i,
    input logic [RETIRE_WIDTH-1:0] retire_valid_i,
    input lq_ptr_t [RETIRE_WIDTH-1:0] retire_ptr_i,
    input logic [RETIRE_WIDTH-1:0] train_ordered_i
);

  // Track the time from reset to the first write of the bit
  logic unwritten_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unwritten_q <= 1'b1;
    end else if (write_i) begin
      unwritten_q <= 1'b0;
    end
  end

  // Until the first write the entry stays empty and no qualified output reads the bit. The
  // first write does not read it either, because the entry holds no performed part.
  always_comb begin
    if (rst_ni && unwritten_q) begin
      assert (state_i == LQ_EMPTY);
      assert (!part_i);
      assert (!replay_i);
      for (int slot = 0; slot < RETIRE_WIDTH; slot++) begin
        assert (!(retire_valid_i[slot] && (retire_ptr_i[slot].index == '0)));
      end
    end
  end

  // Reach the retire of an ordered load from entry 0
  always_comb begin
    if (rst_ni) begin
      cover (retire_valid_i[0] && (retire_ptr_i[0].index == '0) && train_ordered_i[0]);
    end
  end

endmodule

bind rdl_lq rdl_lq_m062_check u_m062 (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .write_i((|u_entries.g_entry[0].alloc_hit) || (|u_entries.g_entry[0].result_hit)),
    .state_i(u_entries.entry_state_q[0]),
    .part_i(u_entries.entry_part_q[0]),
    .replay_i(u_status.replay_onehot[0]),
    .retire_valid_i(top_lq_retire_valid_i),
    .retire_ptr_i(retire_ptr),
    .train_ordered_i({lq_top_retire_train_o[1].ordered, lq_top_retire_train_o[0].ordered})
);
