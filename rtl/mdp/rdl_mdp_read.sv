// Predictor dispatch reads

module rdl_mdp_read
  import rdl_pkg::*;
  import rdl_mdp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Dispatch reads, slot 0 older
    input logic [DISPATCH_WIDTH-1:0] top_mdp_read_valid_i,
    input mdp_read_t [DISPATCH_WIDTH-1:0] top_mdp_read_i,
    output logic mdp_top_dispatch_ready_o,

    // Flush
    input logic   top_mdp_flush_valid_i,
    input flush_t top_mdp_flush_i,

    // Clear sweep
    input logic sweep_read_busy_i,

    // Bank read ports
    output logic [MDP_BANK_COUNT-1:0] read_bank_enable_o,
    output mdp_row_t [MDP_BANK_COUNT-1:0] read_bank_row_o,
    input mdp_word_t [MDP_BANK_COUNT-1:0] bank_read_data_i,

    // Color results
    output logic [DISPATCH_WIDTH-1:0] mdp_top_result_valid_o,
    output mdp_result_t [DISPATCH_WIDTH-1:0] mdp_top_result_o,

    // New reads sent to the deferred queue
    output logic [1:0] read_deferred_count_o
);

  localparam int unsigned PTR_WIDTH = $clog2(MDP_DEFER_DEPTH);
  localparam int unsigned COUNT_WIDTH = PTR_WIDTH + 1;
  // The queue grows by at most one read a cycle. A ready seen by the top level in cycle t admits
  // reads that arrive here in cycle t+2, so keep room for three cycles of growth.
  localparam int unsigned ADMIT_CYCLES = 3;
  localparam int unsigned READY_LIMIT = MDP_DEFER_DEPTH - ADMIT_CYCLES;

  typedef logic [PTR_WIDTH-1:0] defer_ptr_t;
  typedef logic [COUNT_WIDTH-1:0] defer_count_t;

  typedef struct packed {
    logic valid;
    logic from_queue;
    mdp_read_t read;
  } candidate_t;

  typedef struct packed {
    logic bank;
    mdp_slot_t slot;
    logic lq_valid;
    lq_ptr_t lq_index;
    logic sq_valid;
    sq_ptr_t sq_index;
  } stage_t;

  mdp_read_t defer_entry_q[MDP_DEFER_DEPTH];
  defer_ptr_t defer_head_q;
  defer_count_t defer_count_q;
  logic dispatch_ready_q;

  logic [DISPATCH_WIDTH-1:0] stage_valid_q;
  stage_t [DISPATCH_WIDTH-1:0] stage_q;
  logic stage_zero_q;

  // Compact the new reads
  logic [DISPATCH_WIDTH-1:0] new_valid;
  mdp_read_t [DISPATCH_WIDTH-1:0] new_read;
  mdp_read_t [DISPATCH_WIDTH-1:0] queue_read;
  logic [1:0] new_total;

  assign new_valid[0] = |top_mdp_read_valid_i;
  assign new_valid[1] = &top_mdp_read_valid_i;
  assign new_read[0] = top_mdp_read_valid_i[0] ? top_mdp_read_i[0] : top_mdp_read_i[1];
  assign new_read[1] = top_mdp_read_i[1];
  assign new_total = {1'b0, new_valid[0]} + {1'b0, new_valid[1]};
  assign queue_read[0] = defer_entry_q[defer_head_q];
  assign queue_read[1] = defer_entry_q[defer_head_q+defer_ptr_t'(1)];

  // Take the two oldest reads
  candidate_t [DISPATCH_WIDTH-1:0] candidate;

  always_comb begin
    if (defer_count_q >= defer_count_t'(2)) begin
      candidate[0] = '{valid: 1'b1, from_queue: 1'b1, read: queue_read[0]};
      candidate[1] = '{valid: 1'b1, from_queue: 1'b1, read: queue_read[1]};
    end else if (defer_count_q == defer_count_t'(1)) begin
      candidate[0] = '{valid: 1'b1, from_queue: 1'b1, read: queue_read[0]};
      candidate[1] = '{valid: new_valid[0], from_queue: 1'b0, read: new_read[0]};
    end else begin
      candidate[0] = '{valid: new_valid[0], from_queue: 1'b0, read: new_read[0]};
      candidate[1] = '{valid: new_valid[1], from_queue: 1'b0, read: new_read[1]};
    end
  end

  // Pair reads in one word or across banks
  mdp_index_t first_index;
  mdp_index_t second_index;
  logic same_word;
  logic other_bank;
  logic pair_fits;
  logic [DISPATCH_WIDTH-1:0] serve;
  logic [1:0] queue_served;
  logic [1:0] new_served;
  logic [1:0] push_count;

  assign first_index = candidate[0].read.mdp_index;
  assign second_index = candidate[1].read.mdp_index;
  assign same_word = (index_word(first_index) == index_word(second_index));
  assign other_bank = (index_bank(first_index) != index_bank(second_index));
  assign pair_fits = same_word || other_bank;
  assign serve[0] = candidate[0].valid;
  assign serve[1] = candidate[1].valid && pair_fits;
  assign queue_served = {1'b0, serve[0] && candidate[0].from_queue}
      + {1'b0, serve[1] && candidate[1].from_queue};
  assign new_served = {1'b0, serve[0] && !candidate[0].from_queue}
      + {1'b0, serve[1] && !candidate[1].from_queue};
  assign push_count = new_total - new_served;

  // Drive the bank read ports
  always_comb begin
    for (int bank = 0; bank < MDP_BANK_COUNT; bank++) begin
      logic hit0;
      logic hit1;
      hit0 = serve[0] && (index_bank(candidate[0].read.mdp_index) == 1'(bank));
      hit1 = serve[1] && (index_bank(candidate[1].read.mdp_index) == 1'(bank));
      read_bank_enable_o[bank] = !sweep_read_busy_i && (hit0 || hit1);
      read_bank_row_o[bank] = hit0 ? index_row(candidate[0].read.mdp_index) :
          index_row(candidate[1].read.mdp_index);
    end
  end

  // Find the first flushed entry
  defer_count_t keep_count;
  defer_count_t kept_after;

  always_comb begin
    keep_count = defer_count_q;
    for (int i = MDP_DEFER_DEPTH - 1; i >= 0; i--) begin
      if (top_mdp_flush_valid_i && (defer_count_t'(i) < defer_count_q) && entry_flushed(
              defer_entry_q[defer_head_q+defer_ptr_t'(i)], top_mdp_flush_i
          )) begin
        keep_count = defer_count_t'(i);
      end
    end
    kept_after = (keep_count > defer_count_t'(queue_served))
        ? keep_count - defer_count_t'(queue_served) : '0;
  end

  // Queue the reads left over
  defer_ptr_t head_d;
  defer_ptr_t push_base;
  defer_count_t count_d;
  mdp_read_t [DISPATCH_WIDTH-1:0] push_read;

  assign head_d = defer_head_q + defer_ptr_t'(queue_served);
  assign push_base = head_d + defer_ptr_t'(kept_after);
  assign count_d = kept_after + defer_count_t'(push_count);
  assign push_read[0] = new_served[0] ? new_read[1] : new_read[0];
  assign push_read[1] = new_read[1];

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      if (push_count > 2'(k)) begin
        defer_entry_q[push_base+defer_ptr_t'(k)] <= push_read[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      defer_head_q <= '0;
      defer_count_q <= '0;
      dispatch_ready_q <= 1'b0;
    end else begin
      defer_head_q <= head_d;
      defer_count_q <= count_d;
      dispatch_ready_q <= (count_d <= defer_count_t'(READY_LIMIT));
    end
  end

  // Hold the served reads for the read data
  logic [DISPATCH_WIDTH-1:0] stage_valid_d;

  always_comb begin
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      stage_valid_d[k] = serve[k] && !(top_mdp_flush_valid_i && candidate[k].from_queue
          && entry_flushed(candidate[k].read, top_mdp_flush_i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= stage_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      if (serve[k]) begin
        stage_q[k].bank <= index_bank(candidate[k].read.mdp_index);
        stage_q[k].slot <= index_slot(candidate[k].read.mdp_index);
        stage_q[k].lq_valid <= candidate[k].read.lq_valid;
        stage_q[k].lq_index <= candidate[k].read.lq_index;
        stage_q[k].sq_valid <= candidate[k].read.sq_valid;
        stage_q[k].sq_index <= candidate[k].read.sq_index;
      end
    end
    if (serve[0]) begin
      stage_zero_q <= sweep_read_busy_i;
    end
  end

  // Pick each color from its word
  always_comb begin
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      mdp_word_t word;
      word = bank_read_data_i[stage_q[k].bank];
      mdp_top_result_o[k].color = stage_zero_q ? '0 : word[2*stage_q[k].slot+:COLOR_WIDTH];
      mdp_top_result_o[k].lq_valid = stage_q[k].lq_valid;
      mdp_top_result_o[k].lq_index = stage_q[k].lq_index;
      mdp_top_result_o[k].sq_valid = stage_q[k].sq_valid;
      mdp_top_result_o[k].sq_index = stage_q[k].sq_index;
      mdp_top_result_valid_o[k] = stage_valid_q[k] && !(top_mdp_flush_valid_i && read_flushed(
        stage_q[k].lq_valid,
        stage_q[k].lq_index,
        stage_q[k].sq_valid,
        stage_q[k].sq_index,
        top_mdp_flush_i
      ));
    end
  end

  assign mdp_top_dispatch_ready_o = dispatch_ready_q;
  assign read_deferred_count_o = push_count;

endmodule
