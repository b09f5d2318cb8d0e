// Predictor updates at retire

module rdl_top_train
  import rdl_pkg::*;
  import rdl_lq_pkg::*;
  import rdl_mdp_pkg::*;
  import rdl_rchk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Retiring loads, slot 0 older
    input logic [RETIRE_WIDTH-1:0] top_lq_retire_valid_i,
    input lq_retire_train_t [RETIRE_WIDTH-1:0] lq_top_retire_train_i,

    // Checked store leaving for the store buffer
    input logic sq_top_leave_valid_i,
    input sq_leave_train_t sq_top_leave_train_i,

    // Replay named by the load queue
    input lq_collision_t lq_top_collision_i,
    output logic top_lq_collision_take_o,
    input mdp_index_t lq_top_collision_load_index_i,
    input logic top_flush_valid_i,

    // Predictor
    input mdp_mode_e csr_mdp_mode_i,
    input color_t mdp_top_global_color_i,
    output logic top_mdp_success_valid_o,
    output mdp_success_t top_mdp_success_o,
    output logic top_mdp_collision_valid_o,
    output mdp_collision_t top_mdp_collision_o,
    input logic mdp_top_collision_ready_i
);

  // Build a success update for each retiring plain load and for the leaving store. An ordered load
  // gets none, because it never tested its color and the global color would undo the raise of its
  // last collision. An LR, SC, AMO, FENCE or SFENCE.VMA gets none either, because it tested no
  // color, and a FENCE entry can hold the issue color of an earlier load or one unknown since reset.
  // A store is trained when it leaves, because its check may come after its retire.
  localparam int unsigned UPDATE_COUNT = RETIRE_WIDTH + 1;

  logic [UPDATE_COUNT-1:0] success_wanted;
  mdp_success_t [UPDATE_COUNT-1:0] success;

  always_comb begin
    for (int slot = 0; slot < RETIRE_WIDTH; slot++) begin
      success[slot] = '{
          mdp_index: lq_top_retire_train_i[slot].mdp_index,
          store: 1'b0,
          new_color: lq_top_retire_train_i[slot].issue_color,
          dispatch_color: lq_top_retire_train_i[slot].dispatch_color.color
      };
      success_wanted[slot] = top_lq_retire_valid_i[slot] && lq_top_retire_train_i[slot].plain_load &&
          !lq_top_retire_train_i[slot].ordered && (!lq_top_retire_train_i[slot].dispatch_color.valid ||
          (lq_top_retire_train_i[slot].issue_color !=
           lq_top_retire_train_i[slot].dispatch_color.color));
    end
    success[RETIRE_WIDTH] = '{
        mdp_index: sq_top_leave_train_i.mdp_index,
        store: 1'b1,
        new_color: mdp_top_global_color_i,
        dispatch_color: sq_top_leave_train_i.dispatch_color.color
    };
    success_wanted[RETIRE_WIDTH] = sq_top_leave_valid_i && !sq_top_leave_train_i.set_bits &&
        (csr_mdp_mode_i != MDP_AGGRESSIVE) && (!sq_top_leave_train_i.dispatch_color.valid ||
        (mdp_top_global_color_i != sq_top_leave_train_i.dispatch_color.color));
  end

  // Send the first success update that changes the table
  always_comb begin
    top_mdp_success_valid_o = 1'b0;
    top_mdp_success_o = success[0];
    for (int slot = UPDATE_COUNT - 1; slot >= 0; slot--) begin
      if (success_wanted[slot]) begin
        top_mdp_success_valid_o = 1'b1;
        top_mdp_success_o = success[slot];
      end
    end
    // A missing dispatch color must not suppress the write
    if (top_mdp_success_valid_o && (top_mdp_success_o.new_color == top_mdp_success_o.dispatch_color)) begin
      top_mdp_success_o.dispatch_color = ~top_mdp_success_o.new_color;
    end
  end

  // Hold one collision until the predictor takes it
  logic collision_valid_q;
  color_t load_color_q;
  mdp_index_t store_index_q;
  color_t store_color_q;
  logic sent_valid_q;
  lq_ptr_t sent_index_q;
  logic collision_new;

  assign collision_new = lq_top_collision_i.valid && !top_flush_valid_i &&
      !(sent_valid_q && (sent_index_q == lq_top_collision_i.index)) &&
      (!collision_valid_q || mdp_top_collision_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collision_valid_q <= 1'b0;
      sent_valid_q <= 1'b0;
    end else begin
      if (collision_new) begin
        collision_valid_q <= 1'b1;
      end else if (mdp_top_collision_ready_i) begin
        collision_valid_q <= 1'b0;
      end
      if (top_flush_valid_i) begin
        sent_valid_q <= 1'b0;
      end else if (collision_new) begin
        sent_valid_q <= 1'b1;
      end
    end
  end

  // The load index is read from the load queue on the take and held there
  always_ff @(posedge clk_i) begin
    if (collision_new) begin
      load_color_q  <= lq_top_collision_i.load_issue_color;
      store_index_q <= lq_top_collision_i.store_index;
      store_color_q <= lq_top_collision_i.store_dispatch_color;
      sent_index_q  <= lq_top_collision_i.index;
    end
  end

  assign top_lq_collision_take_o = collision_new;
  assign top_mdp_collision_valid_o = collision_valid_q;

  assign top_mdp_collision_o = '{
          load_index: lq_top_collision_load_index_i,
          load_issue_color: load_color_q,
          store_index: store_index_q,
          store_dispatch_color: store_color_q
      };

endmodule
