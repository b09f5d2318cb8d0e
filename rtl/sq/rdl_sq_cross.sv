// Page-crossing side table of the store queue

module rdl_sq_cross
  import rdl_pkg::*;
  import rdl_sq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Owners that stay, and the head that leaves
    input sq_mask_t live_i,
    input logic commit_fire_i,
    input sq_index_t head_index_i,

    // Page-crossing stores done at WB
    input logic [ADDR_PIPE_COUNT-1:0] take_valid_i,
    input sq_index_t [ADDR_PIPE_COUNT-1:0] take_index_i,
    input logic [ADDR_PIPE_COUNT-1:0][PPN_WIDTH-1:0] take_ppn_i,

    // Table and free entries
    output cross_table_t table_o,
    output logic [CROSS_COUNT_WIDTH-1:0] free_after_take_o,
    output logic [CROSS_COUNT_WIDTH-1:0] free_kept_o,
    output logic take_dropped_o
);

  logic [CROSS_ENTRIES-1:0] valid_q;
  logic [CROSS_ENTRIES-1:0] valid_d;
  sq_index_t [CROSS_ENTRIES-1:0] owner_q;
  logic [CROSS_ENTRIES-1:0][PPN_WIDTH-1:0] ppn_q;
  logic [CROSS_ENTRIES-1:0] write;
  sq_index_t [CROSS_ENTRIES-1:0] write_owner;
  logic [CROSS_ENTRIES-1:0][PPN_WIDTH-1:0] write_ppn;

  // Free the entries of flushed owners and of the store that leaves
  logic [CROSS_ENTRIES-1:0] owner_gone;
  logic [CROSS_ENTRIES-1:0] release_entry;

  always_comb begin
    for (int k = 0; k < CROSS_ENTRIES; k++) begin
      owner_gone[k] = !(|(live_i & index_onehot(owner_q[k])));
      release_entry[k] = owner_gone[k] || (commit_fire_i && (head_index_i == owner_q[k]));
    end
  end

  // Give each take the first entry that was free at the start of the cycle
  logic [ADDR_PIPE_COUNT-1:0] placed;

  always_comb begin
    write = '0;
    write_owner = owner_q;
    write_ppn = ppn_q;
    placed = '0;
    for (int p = 0; p < ADDR_PIPE_COUNT; p++) begin
      for (int k = 0; k < CROSS_ENTRIES; k++) begin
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
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < CROSS_ENTRIES; k++) begin
      if (write[k]) begin
        owner_q[k] <= write_owner[k];
        ppn_q[k] <= write_ppn[k];
      end
    end
  end

  // Count free entries
  // The kept count leaves out the entry that the commit frees, so the issue pick does not wait for
  // the store buffer handshake. Such an entry counts as free one cycle later.
  always_comb begin
    free_after_take_o = CROSS_COUNT_WIDTH'(CROSS_ENTRIES);
    free_kept_o = CROSS_COUNT_WIDTH'(CROSS_ENTRIES);
    for (int k = 0; k < CROSS_ENTRIES; k++) begin
      free_after_take_o = free_after_take_o - CROSS_COUNT_WIDTH'(valid_q[k] || write[k]);
      free_kept_o = free_kept_o - CROSS_COUNT_WIDTH'((valid_q[k] && !owner_gone[k]) || write[k]);
    end
  end

  always_comb begin
    for (int k = 0; k < CROSS_ENTRIES; k++) begin
      table_o[k] = '{valid: valid_q[k], owner: owner_q[k], ppn: ppn_q[k]};
    end
  end

endmodule
