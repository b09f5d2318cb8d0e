// Load queue barrier pointers

module rdl_lq_barrier
  import rdl_pkg::*;
  import rdl_lq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Next cycle's head and barrier entries
    input lq_ptr_t head_next_i,
    input logic [LQ_DEPTH-1:0] fence_next_i,
    input logic [LQ_DEPTH-1:0] sfence_next_i,
    input sq_ptr_t [LQ_DEPTH-1:0] boundary_next_i,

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

  // Find the oldest barriers a cycle ahead, so that eligibility compares against registers
  // A load waits for either kind of barrier, every other operation only for an SFENCE.VMA.
  logic load_valid_d;
  logic [LQ_INDEX_WIDTH-1:0] load_index_d;
  logic sfence_valid_d;
  logic [LQ_DEPTH-1:0] sfence_onehot_d;
  logic [LQ_INDEX_WIDTH-1:0] sfence_index_d;
  sq_ptr_t sfence_sq_d;
  // Only the oldest barrier of each kind is used
  // verilator lint_off UNUSEDSIGNAL
  logic [LQ_DEPTH-1:0] load_onehot_d;
  logic load_second_valid;
  logic [LQ_DEPTH-1:0] load_second_onehot;
  logic [LQ_INDEX_WIDTH-1:0] load_second_index;
  logic sfence_second_valid;
  logic [LQ_DEPTH-1:0] sfence_second_onehot;
  logic [LQ_INDEX_WIDTH-1:0] sfence_second_index;
  // verilator lint_on UNUSEDSIGNAL

  rdl_lq_select #(
      .ENTRY_COUNT(LQ_DEPTH)
  ) u_load_select (
      .request_i(fence_next_i | sfence_next_i),
      .head_index_i(head_next_i.index),
      .first_valid_o(load_valid_d),
      .first_onehot_o(load_onehot_d),
      .first_index_o(load_index_d),
      .second_valid_o(load_second_valid),
      .second_onehot_o(load_second_onehot),
      .second_index_o(load_second_index)
  );

  rdl_lq_select #(
      .ENTRY_COUNT(LQ_DEPTH)
  ) u_sfence_select (
      .request_i(sfence_next_i),
      .head_index_i(head_next_i.index),
      .first_valid_o(sfence_valid_d),
      .first_onehot_o(sfence_onehot_d),
      .first_index_o(sfence_index_d),
      .second_valid_o(sfence_second_valid),
      .second_onehot_o(sfence_second_onehot),
      .second_index_o(sfence_second_index)
  );

  // Read the SQ pointer of the oldest SFENCE.VMA, which owns the SQ entry at its boundary
  always_comb begin
    sfence_sq_d = '0;
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      sfence_sq_d = sfence_sq_d |
          ({$bits(sq_ptr_t) {sfence_onehot_d[entry]}} & boundary_next_i[entry]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_barrier_valid_o <= 1'b0;
      load_barrier_o <= '0;
      sfence_valid_o <= 1'b0;
      sfence_lq_o <= '0;
      sfence_sq_o <= '0;
    end else begin
      load_barrier_valid_o <= load_valid_d;
      load_barrier_o <= lq_entry_pointer(load_index_d, head_next_i);
      sfence_valid_o <= sfence_valid_d;
      sfence_lq_o <= lq_entry_pointer(sfence_index_d, head_next_i);
      sfence_sq_o <= sfence_sq_d;
    end
  end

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
