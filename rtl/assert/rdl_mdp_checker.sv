// Predictor assertions

module rdl_mdp_checker
  import rdl_pkg::*;
  import rdl_mdp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [DISPATCH_WIDTH-1:0] top_mdp_read_valid_i,
    input logic mdp_top_dispatch_ready_o,
    input logic top_mdp_flush_valid_i,
    input flush_t top_mdp_flush_i,
    input logic [MDP_IDLE_WIDTH-1:0] top_mdp_idle_slots_i,
    input logic top_mdp_collision_valid_i,
    input mdp_collision_t top_mdp_collision_i,
    input logic mdp_top_collision_ready_o,

    input logic sweep_busy_q,
    input mdp_row_t sweep_row_q,
    input logic [MDP_BANK_COUNT-1:0] read_bank_enable,
    input mdp_row_t [MDP_BANK_COUNT-1:0] read_bank_row,
    input logic [MDP_BANK_COUNT-1:0] bank_write_enable,
    input mdp_row_t bank_write_row,
    input logic update_bank_write_valid,

    input logic [$clog2(MDP_DEFER_DEPTH):0] defer_count_q,
    input logic [$clog2(MDP_DEFER_DEPTH)-1:0] defer_head_q,
    input mdp_read_t defer_entry_q[MDP_DEFER_DEPTH],
    input logic [$clog2(MDP_UPDATE_DEPTH):0] update_count_q
);

  localparam int unsigned DEFER_PTR_WIDTH = $clog2(MDP_DEFER_DEPTH);

  default clocking @(posedge clk_i);
  endclocking

  // verilator lint_off SYNCASYNCNET
  // Properties are off during reset, which the design applies asynchronously
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  // Reads only behind a ready seen two cycles earlier
  a_read_admitted :
  assert property ((|top_mdp_read_valid_i) |-> $past(mdp_top_dispatch_ready_o, 2));

  // Queue bounds
  a_defer_bound :
  assert property (defer_count_q <= ($clog2(MDP_DEFER_DEPTH) + 1)'(MDP_DEFER_DEPTH));

  a_ready_has_room :
  assert property (mdp_top_dispatch_ready_o |-> defer_count_q <= ($clog2(
      MDP_DEFER_DEPTH
  ) + 1)'(MDP_DEFER_DEPTH - 3));

  a_update_bound :
  assert property (update_count_q <= ($clog2(MDP_UPDATE_DEPTH) + 1)'(MDP_UPDATE_DEPTH));

  // Collision handshake holds until taken
  a_collision_hold :
  assert property (top_mdp_collision_valid_i && !mdp_top_collision_ready_o |=>
      top_mdp_collision_valid_i && $stable(
      top_mdp_collision_i
  ));

  // Monitor input range, counted against the two-wide rate and not the three pipes
  a_idle_range :
  assert property (top_mdp_idle_slots_i <= MDP_IDLE_WIDTH'(DISPATCH_WIDTH));

  // A word is never read and written on one edge
  for (genvar bank = 0; bank < MDP_BANK_COUNT; bank++) begin : g_bank
    a_read_write_apart :
    assert property (read_bank_enable[bank] && bank_write_enable[bank] |->
        read_bank_row[bank] != bank_write_row);
  end

  // Sweep owns the write ports and ends on the last row
  a_sweep_alone :
  assert property (sweep_busy_q |-> !update_bank_write_valid && (read_bank_enable == '0));

  a_sweep_length :
  assert property ($fell(sweep_busy_q) |-> $past(sweep_row_q) == mdp_row_t'(MDP_ROW_COUNT - 1));

  // Flushed reads form the young end of the deferred queue
  for (genvar older = 0; older < MDP_DEFER_DEPTH; older++) begin : g_older
    for (genvar younger = older + 1; younger < MDP_DEFER_DEPTH; younger++) begin : g_younger
      logic [DEFER_PTR_WIDTH-1:0] older_slot;
      logic [DEFER_PTR_WIDTH-1:0] younger_slot;
      logic older_flushed;
      logic younger_flushed;

      assign older_slot = defer_head_q + DEFER_PTR_WIDTH'(older);
      assign younger_slot = defer_head_q + DEFER_PTR_WIDTH'(younger);
      assign older_flushed = read_flushed(
          defer_entry_q[older_slot].lq_valid,
          defer_entry_q[older_slot].lq_index,
          defer_entry_q[older_slot].sq_valid,
          defer_entry_q[older_slot].sq_index,
          top_mdp_flush_i
      );
      assign younger_flushed = read_flushed(
          defer_entry_q[younger_slot].lq_valid,
          defer_entry_q[younger_slot].lq_index,
          defer_entry_q[younger_slot].sq_valid,
          defer_entry_q[younger_slot].sq_index,
          top_mdp_flush_i
      );

      a_flush_suffix :
      assert property (top_mdp_flush_valid_i && (defer_count_q > ($clog2(
          MDP_DEFER_DEPTH
      ) + 1)'(younger)) && older_flushed |-> younger_flushed);
    end
  end

endmodule

bind rdl_mdp rdl_mdp_checker u_checker (
    .*,
    .defer_count_q (u_read.defer_count_q),
    .defer_head_q  (u_read.defer_head_q),
    .defer_entry_q (u_read.defer_entry_q),
    .update_count_q(u_update.count_q)
);
