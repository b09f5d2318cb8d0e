// Load queue eligibility and replay candidates

module rdl_lq_issue
  import rdl_pkg::*;
  import rdl_lq_pkg::*;
(
    // Queue pointers
    input logic [LQ_INDEX_WIDTH-1:0] head_index_i,
    input lq_ptr_t [LQ_DEPTH-1:0] entry_ptr_i,

    // Entry fields
    input lq_state_e [LQ_DEPTH-1:0] entry_state_i,
    input lq_info_t [LQ_DEPTH-1:0] entry_info_i,
    input addr_t [LQ_DEPTH-1:0] entry_addr_i,
    input logic [LQ_DEPTH-1:0] entry_addr_fault_i,
    input logic [LQ_DEPTH-1:0] entry_translated_i,
    input entry_color_t [LQ_DEPTH-1:0] entry_color_i,
    input lq_part_t [LQ_DEPTH-1:0] entry_part_i,

    // Older store addresses and colors
    input logic sq_lq_oldest_unknown_valid_i,
    input sq_ptr_t sq_lq_oldest_unknown_i,
    input logic mdp_lq_color_enable_i,
    input color_t mdp_lq_global_color_i,

    // Barriers
    input logic sb_lq_fence_active_i,
    input logic load_barrier_valid_i,
    input lq_ptr_t load_barrier_i,
    input logic sfence_valid_i,
    input lq_ptr_t sfence_i,

    // Eligibility of each entry
    output logic [LQ_DEPTH-1:0] entry_stores_known_o,
    output logic [LQ_DEPTH-1:0] entry_held_o,
    output logic [LQ_DEPTH-1:0] entry_color_low_o,
    output logic [LQ_DEPTH-1:0] entry_eligible_o,
    output logic lq_agu_color_held_ag_o,

    // Replay candidates, oldest first
    output logic [PIPE_COUNT-1:0] lq_agu_issue_valid_ag_o,
    output lq_issue_t [PIPE_COUNT-1:0] lq_agu_issue_ag_o,
    output logic [PIPE_COUNT-1:0][LQ_DEPTH-1:0] candidate_onehot_o,

    // Entry fields for fresh operands
    input lq_ptr_t [PIPE_COUNT-1:0] agu_lq_info_index_ag_i,
    output lq_info_t [PIPE_COUNT-1:0] lq_agu_info_ag_o,
    output entry_color_t [PIPE_COUNT-1:0] lq_agu_color_ag_o
);

  // Hold operations younger than a barrier, or every one while a committed barrier waits
  // An LR, SC or AMO only translates in the pipe, so it waits for an SFENCE.VMA alone, and it does
  // not wait for older store addresses.
  logic [LQ_DEPTH-1:0] entry_atomic;
  logic [LQ_DEPTH-1:0] entry_load;

  always_comb begin
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      entry_atomic[entry] = lq_op_atomic(entry_info_i[entry].opcode.op);
      entry_load[entry] = entry_info_i[entry].opcode.op == MEM_LOAD;
      entry_held_o[entry] = sb_lq_fence_active_i || (entry_atomic[entry] ?
          (sfence_valid_i && lq_ptr_older(sfence_i, entry_ptr_i[entry])) :
          (load_barrier_valid_i && lq_ptr_older(load_barrier_i, entry_ptr_i[entry])));
    end
  end

  // Eligible when older store addresses are known, or by color
  logic [LQ_DEPTH-1:0] entry_color_held;

  always_comb begin
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      entry_stores_known_o[entry] = !sq_lq_oldest_unknown_valid_i ||
          !sq_ptr_older(sq_lq_oldest_unknown_i, entry_info_i[entry].sq_boundary);
      entry_color_low_o[entry] = entry_color_i[entry].valid &&
          (entry_color_i[entry].color <= mdp_lq_global_color_i);
      entry_eligible_o[entry] = !entry_held_o[entry] && (entry_atomic[entry] ||
          entry_stores_known_o[entry] || (mdp_lq_color_enable_i && entry_color_low_o[entry]));
      entry_color_held[entry] = (entry_state_i[entry] == LQ_READY) &&
          entry_load[entry] && !entry_held_o[entry] &&
          !entry_stores_known_o[entry] && entry_color_i[entry].valid &&
          !entry_color_low_o[entry];
    end
  end

  assign lq_agu_color_held_ag_o = |entry_color_held;

  // Pick the three oldest ready entries
  logic [LQ_DEPTH-1:0] ready_request;
  logic [PIPE_COUNT-1:0] pick_valid;
  logic [PIPE_COUNT-1:0][LQ_DEPTH-1:0] pick_onehot;
  // The candidates are read through their one-hot vectors
  // verilator lint_off UNUSEDSIGNAL
  logic [PIPE_COUNT-1:0][LQ_INDEX_WIDTH-1:0] pick_index;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      ready_request[entry] = (entry_state_i[entry] == LQ_READY) && entry_eligible_o[entry];
    end
  end

  rdl_lq_select #(
      .ENTRY_COUNT(LQ_DEPTH),
      .PICK_COUNT (PIPE_COUNT)
  ) u_candidate_select (
      .request_i(ready_request),
      .head_index_i(head_index_i),
      .valid_o(pick_valid),
      .onehot_o(pick_onehot),
      .index_o(pick_index)
  );

  // Offer a pick past the address pipes only when it is a plain load
  // The AGU gives the candidates the free pipes in order, so such a pick can only land in the load
  // pipe. An LR or AMO there is withheld rather than searched past, which keeps the third pick at
  // the depth of the first two.
  always_comb begin
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (pipe < ADDR_PIPE_COUNT) begin
        candidate_onehot_o[pipe] = pick_onehot[pipe];
        lq_agu_issue_valid_ag_o[pipe] = pick_valid[pipe];
      end else begin
        candidate_onehot_o[pipe] = pick_onehot[pipe] & entry_load;
        lq_agu_issue_valid_ag_o[pipe] = |candidate_onehot_o[pipe];
      end
    end
  end

  // Read candidate fields through one-hot AND-OR
  lq_issue_t [LQ_DEPTH-1:0] entry_issue;

  always_comb begin
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      entry_issue[entry].index = entry_ptr_i[entry];
      entry_issue[entry].info = entry_info_i[entry];
      entry_issue[entry].addr = entry_addr_i[entry];
      entry_issue[entry].addr_fault = entry_addr_fault_i[entry];
      entry_issue[entry].translated = entry_translated_i[entry];
      entry_issue[entry].part = entry_part_i[entry];
    end
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      lq_agu_issue_ag_o[pipe] = '0;
      for (int entry = 0; entry < LQ_DEPTH; entry++) begin
        lq_agu_issue_ag_o[pipe] = lq_agu_issue_ag_o[pipe] |
            ({$bits(lq_issue_t) {candidate_onehot_o[pipe][entry]}} & entry_issue[entry]);
      end
    end
  end

  // Entry fields for fresh operands
  always_comb begin
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      lq_agu_info_ag_o[pipe]  = entry_info_i[agu_lq_info_index_ag_i[pipe].index];
      lq_agu_color_ag_o[pipe] = entry_color_i[agu_lq_info_index_ag_i[pipe].index];
    end
  end

endmodule
