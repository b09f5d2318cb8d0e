// Predictor update queue

module rdl_mdp_update
  import rdl_pkg::*;
  import rdl_mdp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input mdp_mode_e csr_mdp_mode_i,

    // Retire updates
    input logic top_mdp_success_valid_i,
    input mdp_success_t top_mdp_success_i,
    input logic top_mdp_collision_valid_i,
    input mdp_collision_t top_mdp_collision_i,
    output logic mdp_top_collision_ready_o,

    // Clear sweep owns the write ports
    input logic sweep_update_busy_i,

    // Words read in this cycle
    input logic [MDP_BANK_COUNT-1:0] read_bank_enable_i,
    input mdp_row_t [MDP_BANK_COUNT-1:0] read_bank_row_i,

    // Table write
    output logic update_bank_write_valid_o,
    output mdp_update_t update_bank_write_o,

    // Success update lost to a full queue
    output logic update_drop_o
);

  localparam int unsigned PTR_WIDTH = $clog2(MDP_UPDATE_DEPTH);
  localparam int unsigned COUNT_WIDTH = PTR_WIDTH + 1;
  localparam int unsigned PUSH_WIDTH = 3;

  typedef logic [PTR_WIDTH-1:0] update_ptr_t;
  typedef logic [COUNT_WIDTH-1:0] update_count_t;

  mdp_update_t entry_q[MDP_UPDATE_DEPTH];
  update_ptr_t head_q;
  update_count_t count_q;

  // Compute the collision colors
  logic aggressive;
  color_t load_color;
  color_t store_color;

  assign aggressive  = (csr_mdp_mode_i == MDP_AGGRESSIVE);
  assign load_color  = color_increment(top_mdp_collision_i.load_issue_color);
  assign store_color = aggressive ? MDP_COLOR_MAX : load_color - color_t'(1);

  // Filter updates that change nothing
  logic collision_fire;
  logic store_push;
  logic load_push;
  logic success_wanted;
  logic success_push;
  update_count_t free_count;
  update_count_t collision_count;

  assign free_count = update_count_t'(MDP_UPDATE_DEPTH) - count_q;
  assign mdp_top_collision_ready_o = (free_count >= update_count_t'(2));
  assign collision_fire = top_mdp_collision_valid_i && mdp_top_collision_ready_o;
  assign store_push = collision_fire && (store_color != top_mdp_collision_i.store_dispatch_color);
  assign load_push = collision_fire;
  assign collision_count = update_count_t'(store_push) + update_count_t'(load_push);

  // Stores keep their color under the aggressive policy
  assign success_wanted = top_mdp_success_valid_i
      && !(top_mdp_success_i.store && aggressive)
      && (top_mdp_success_i.new_color != top_mdp_success_i.dispatch_color);
  assign success_push = success_wanted && (free_count > collision_count);
  assign update_drop_o = success_wanted && !success_push;

  // Order the pushes, store before load
  mdp_update_t [PUSH_WIDTH-1:0] push_entry;
  logic [PUSH_WIDTH-1:0] push_valid;
  mdp_update_t [PUSH_WIDTH-1:0] push_packed;
  logic [1:0] push_count;

  assign push_valid = {success_push, load_push, store_push};
  assign push_entry[0] = '{mdp_index: top_mdp_collision_i.store_index, color: store_color};
  assign push_entry[1] = '{mdp_index: top_mdp_collision_i.load_index, color: load_color};
  assign push_entry[2] = '{
          mdp_index: top_mdp_success_i.mdp_index,
          color: top_mdp_success_i.new_color
      };

  always_comb begin
    push_packed = push_entry;
    push_count  = '0;
    for (int k = 0; k < PUSH_WIDTH; k++) begin
      if (push_valid[k]) begin
        push_packed[push_count] = push_entry[k];
        push_count = push_count + 2'd1;
      end
    end
  end

  // Write the head unless its word is being read
  mdp_update_t head_entry;
  logic head_bank;
  logic head_blocked;
  logic pop;

  assign head_entry = entry_q[head_q];
  assign head_bank = index_bank(head_entry.mdp_index);
  assign head_blocked = read_bank_enable_i[head_bank] && (read_bank_row_i[head_bank] == index_row(
      head_entry.mdp_index
  ));
  assign pop = (count_q != '0) && !sweep_update_busy_i && !head_blocked;

  // Advance the queue
  update_ptr_t tail;

  assign tail = head_q + update_ptr_t'(count_q);

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < PUSH_WIDTH; k++) begin
      if (push_count > 2'(k)) begin
        entry_q[tail+update_ptr_t'(k)] <= push_packed[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + update_ptr_t'(pop);
      count_q <= count_q + update_count_t'(push_count) - update_count_t'(pop);
    end
  end

  assign update_bank_write_valid_o = pop;
  assign update_bank_write_o = head_entry;

endmodule
