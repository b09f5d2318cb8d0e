// Load queue barrier pointers

module rdl_lq_barrier
  import rdl_pkg::*;
  import rdl_lq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Next cycle's head and the barrier entries that stay
    input lq_ptr_t head_next_i,
    input logic [LQ_DEPTH-1:0] fence_stay_i,
    input logic [LQ_DEPTH-1:0] sfence_stay_i,
    input sq_ptr_t [LQ_DEPTH-1:0] boundary_i,

    // Allocation in dispatch order
    input logic [DISPATCH_WIDTH-1:0] alloc_valid_i,
    input lq_ptr_t [DISPATCH_WIDTH-1:0] alloc_ptr_i,
    input lq_info_t [DISPATCH_WIDTH-1:0] alloc_info_i,

    // Commit and writeback of atomics
    input logic atomic_commit_i,
    input logic sb_lq_wb_done_i,

    // Oldest barrier of each kind
    output logic load_barrier_valid_o,
    output lq_ptr_t load_barrier_o,
    output logic sfence_valid_o,
    output lq_ptr_t sfence_lq_o,
    output sq_ptr_t sfence_sq_o,
    output logic atomic_pending_o
);

  // Find the oldest barriers already queued, a cycle ahead
  // A load waits for either kind of barrier, every other operation only for an SFENCE.VMA. The
  // entries allocated in this cycle are left out of the select and registered on their own below,
  // because the select behind the dispatch decode does not fit in the cycle.
  logic load_valid_d;
  logic [LQ_INDEX_WIDTH-1:0] load_index_d;
  logic sfence_valid_d;
  logic [LQ_DEPTH-1:0] sfence_onehot_d;
  logic [LQ_INDEX_WIDTH-1:0] sfence_index_d;
  sq_ptr_t sfence_sq_d;

  // Only the index is used
  // verilator lint_off UNUSEDSIGNAL
  logic [LQ_DEPTH-1:0] load_onehot_d;
  // verilator lint_on UNUSEDSIGNAL

  rdl_lq_select #(
      .ENTRY_COUNT(LQ_DEPTH)
  ) u_load_select (
      .request_i(fence_stay_i | sfence_stay_i),
      .head_index_i(head_next_i.index),
      .valid_o(load_valid_d),
      .onehot_o(load_onehot_d),
      .index_o(load_index_d)
  );

  rdl_lq_select #(
      .ENTRY_COUNT(LQ_DEPTH)
  ) u_sfence_select (
      .request_i(sfence_stay_i),
      .head_index_i(head_next_i.index),
      .valid_o(sfence_valid_d),
      .onehot_o(sfence_onehot_d),
      .index_o(sfence_index_d)
  );

  // Read the SQ pointer of the oldest SFENCE.VMA, which owns the SQ entry at its boundary
  always_comb begin
    sfence_sq_d = '0;
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      sfence_sq_d = sfence_sq_d | ({$bits(sq_ptr_t) {sfence_onehot_d[entry]}} & boundary_i[entry]);
    end
  end

  logic queued_load_valid_q;
  lq_ptr_t queued_load_q;
  logic queued_sfence_valid_q;
  lq_ptr_t queued_sfence_lq_q;
  sq_ptr_t queued_sfence_sq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_load_valid_q <= 1'b0;
      queued_load_q <= '0;
      queued_sfence_valid_q <= 1'b0;
      queued_sfence_lq_q <= '0;
      queued_sfence_sq_q <= '0;
    end else begin
      queued_load_valid_q <= load_valid_d;
      queued_load_q <= lq_entry_pointer(load_index_d, head_next_i);
      queued_sfence_valid_q <= sfence_valid_d;
      queued_sfence_lq_q <= lq_entry_pointer(sfence_index_d, head_next_i);
      queued_sfence_sq_q <= sfence_sq_d;
    end
  end

  // Register the oldest barrier of each kind among the allocated entries
  logic [DISPATCH_WIDTH-1:0] alloc_load_barrier;
  logic [DISPATCH_WIDTH-1:0] alloc_sfence;
  logic dispatched_load_valid_d;
  lq_ptr_t dispatched_load_d;
  logic dispatched_sfence_valid_d;
  lq_ptr_t dispatched_sfence_lq_d;
  sq_ptr_t dispatched_sfence_sq_d;

  always_comb begin
    dispatched_load_valid_d = 1'b0;
    dispatched_load_d = alloc_ptr_i[0];
    dispatched_sfence_valid_d = 1'b0;
    dispatched_sfence_lq_d = alloc_ptr_i[0];
    dispatched_sfence_sq_d = alloc_info_i[0].sq_boundary;
    for (int slot = DISPATCH_WIDTH - 1; slot >= 0; slot--) begin
      alloc_sfence[slot] = alloc_valid_i[slot] && (alloc_info_i[slot].opcode.op == MEM_SFENCE);
      alloc_load_barrier[slot] = alloc_sfence[slot] ||
          (alloc_valid_i[slot] && lq_fence_orders(alloc_info_i[slot].opcode));
      if (alloc_load_barrier[slot]) begin
        dispatched_load_valid_d = 1'b1;
        dispatched_load_d = alloc_ptr_i[slot];
      end
      if (alloc_sfence[slot]) begin
        dispatched_sfence_valid_d = 1'b1;
        dispatched_sfence_lq_d = alloc_ptr_i[slot];
        dispatched_sfence_sq_d = alloc_info_i[slot].sq_boundary;
      end
    end
  end

  logic dispatched_load_valid_q;
  lq_ptr_t dispatched_load_q;
  logic dispatched_sfence_valid_q;
  lq_ptr_t dispatched_sfence_lq_q;
  sq_ptr_t dispatched_sfence_sq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatched_load_valid_q <= 1'b0;
      dispatched_load_q <= '0;
      dispatched_sfence_valid_q <= 1'b0;
      dispatched_sfence_lq_q <= '0;
      dispatched_sfence_sq_q <= '0;
    end else begin
      dispatched_load_valid_q   <= dispatched_load_valid_d;
      dispatched_sfence_valid_q <= dispatched_sfence_valid_d;
      if (dispatched_load_valid_d) begin
        dispatched_load_q <= dispatched_load_d;
      end
      if (dispatched_sfence_valid_d) begin
        dispatched_sfence_lq_q <= dispatched_sfence_lq_d;
        dispatched_sfence_sq_q <= dispatched_sfence_sq_d;
      end
    end
  end

  // Take the queued barrier first, because every allocated entry is younger
  assign load_barrier_valid_o = queued_load_valid_q || dispatched_load_valid_q;
  assign load_barrier_o = queued_load_valid_q ? queued_load_q : dispatched_load_q;
  assign sfence_valid_o = queued_sfence_valid_q || dispatched_sfence_valid_q;
  assign sfence_lq_o = queued_sfence_valid_q ? queued_sfence_lq_q : dispatched_sfence_lq_q;
  assign sfence_sq_o = queued_sfence_valid_q ? queued_sfence_sq_q : dispatched_sfence_sq_q;

  // Track a committed LR, SC or AMO until the store buffer writes it back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atomic_pending_o <= 1'b0;
    end else if (atomic_commit_i) begin
      atomic_pending_o <= 1'b1;
    end else if (sb_lq_wb_done_i) begin
      atomic_pending_o <= 1'b0;
    end
  end

endmodule
