// Page-crossing side table of the load queue

module rdl_lq_cross
  import rdl_pkg::*;
  import rdl_lq_pkg::*;
  import rdl_rchk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Entries that retire or are flushed in this cycle
    input logic [LQ_DEPTH-1:0] entry_leave_i,

    // Page-crossing loads performed at WB
    input logic [PIPE_COUNT-1:0] take_valid_i,
    input logic [PIPE_COUNT-1:0][LQ_INDEX_WIDTH-1:0] take_index_i,
    input ppn_t [PIPE_COUNT-1:0] take_ppn_i,

    // Next cycle's head, the load-class entries that stay and this cycle's allocation
    input lq_ptr_t head_next_i,
    input logic [LQ_DEPTH-1:0] load_class_stay_i,
    input logic [DISPATCH_WIDTH-1:0] alloc_valid_i,
    input lq_ptr_t [DISPATCH_WIDTH-1:0] alloc_ptr_i,
    input lq_info_t [DISPATCH_WIDTH-1:0] alloc_info_i,

    // Table, free entries and the oldest load-class entry
    output logic [SIDE_TABLE_DEPTH-1:0] valid_o,
    output logic [SIDE_TABLE_DEPTH-1:0][LQ_INDEX_WIDTH-1:0] owner_o,
    output ppn_t [SIDE_TABLE_DEPTH-1:0] ppn_o,
    output logic [SIDE_INDEX_WIDTH:0] free_after_take_o,
    output logic oldest_load_valid_o,
    output lq_ptr_t oldest_load_o,
    output logic take_dropped_o
);

  localparam int unsigned COUNT_WIDTH = SIDE_INDEX_WIDTH + 1;

  logic [SIDE_TABLE_DEPTH-1:0] valid_q;
  logic [SIDE_TABLE_DEPTH-1:0] valid_d;
  logic [SIDE_TABLE_DEPTH-1:0][LQ_INDEX_WIDTH-1:0] owner_q;
  ppn_t [SIDE_TABLE_DEPTH-1:0] ppn_q;
  logic [SIDE_TABLE_DEPTH-1:0] write;
  logic [SIDE_TABLE_DEPTH-1:0][LQ_INDEX_WIDTH-1:0] write_owner;
  ppn_t [SIDE_TABLE_DEPTH-1:0] write_ppn;

  // Free the entries of loads that retire or are flushed
  logic [SIDE_TABLE_DEPTH-1:0] release_entry;

  always_comb begin
    for (int k = 0; k < SIDE_TABLE_DEPTH; k++) begin
      release_entry[k] = entry_leave_i[owner_q[k]];
    end
  end

  // Give each take the first entry that was free at the start of the cycle
  logic [PIPE_COUNT-1:0] placed;

  always_comb begin
    write = '0;
    write_owner = owner_q;
    write_ppn = ppn_q;
    placed = '0;
    for (int p = 0; p < PIPE_COUNT; p++) begin
      for (int k = 0; k < SIDE_TABLE_DEPTH; k++) begin
        if (take_valid_i[p] && !placed[p] && !valid_q[k] && !write[k]) begin
          write[k] = 1'b1;
          write_owner[k] = take_index_i[p];
          write_ppn[k] = take_ppn_i[p];
          placed[p] = 1'b1;
        end
      end
    end
    valid_d = (valid_q & ~release_entry) | write;
  end

  assign take_dropped_o = |(take_valid_i & ~placed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (valid_d != valid_q) begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < SIDE_TABLE_DEPTH; k++) begin
      if (write[k]) begin
        owner_q[k] <= write_owner[k];
        ppn_q[k]   <= write_ppn[k];
      end
    end
  end

  // Count the entries left for DATA after this cycle's takes
  always_comb begin
    free_after_take_o = COUNT_WIDTH'(SIDE_TABLE_DEPTH);
    for (int k = 0; k < SIDE_TABLE_DEPTH; k++) begin
      free_after_take_o = free_after_take_o - COUNT_WIDTH'(valid_q[k] || write[k]);
    end
  end

  assign valid_o = valid_q;
  assign owner_o = owner_q;
  assign ppn_o   = ppn_q;

  // Find the oldest load-class entry a cycle ahead
  // Only this load may take the last free entry, so the oldest page-crossing load always gets one.
  // The entries allocated in this cycle are registered on their own and used only when no older
  // entry stays, as for the barrier pointers, to keep the dispatch decode off the select.
  logic queued_valid_d;
  logic [LQ_INDEX_WIDTH-1:0] queued_index_d;

  // Only the index is used
  // verilator lint_off UNUSEDSIGNAL
  logic [LQ_DEPTH-1:0] queued_onehot_d;
  // verilator lint_on UNUSEDSIGNAL

  rdl_lq_select #(
      .ENTRY_COUNT(LQ_DEPTH)
  ) u_oldest_select (
      .request_i(load_class_stay_i),
      .head_index_i(head_next_i.index),
      .valid_o(queued_valid_d),
      .onehot_o(queued_onehot_d),
      .index_o(queued_index_d)
  );

  // Pick the first load-class allocation, slot 0 first
  logic dispatched_valid_d;
  lq_ptr_t dispatched_d;

  always_comb begin
    dispatched_valid_d = 1'b0;
    dispatched_d = alloc_ptr_i[0];
    for (int slot = DISPATCH_WIDTH - 1; slot >= 0; slot--) begin
      if (alloc_valid_i[slot] && (alloc_info_i[slot].opcode.op inside {MEM_LOAD, MEM_LR, MEM_AMO}))
      begin
        dispatched_valid_d = 1'b1;
        dispatched_d = alloc_ptr_i[slot];
      end
    end
  end

  logic queued_valid_q;
  lq_ptr_t queued_q;
  logic dispatched_valid_q;
  lq_ptr_t dispatched_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_valid_q <= 1'b0;
      queued_q <= '0;
      dispatched_valid_q <= 1'b0;
      dispatched_q <= '0;
    end else begin
      queued_valid_q <= queued_valid_d;
      queued_q <= lq_entry_pointer(queued_index_d, head_next_i);
      dispatched_valid_q <= dispatched_valid_d;
      if (dispatched_valid_d) begin
        dispatched_q <= dispatched_d;
      end
    end
  end

  assign oldest_load_valid_o = queued_valid_q || dispatched_valid_q;
  assign oldest_load_o = queued_valid_q ? queued_q : dispatched_q;

endmodule
