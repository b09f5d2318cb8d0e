// MSHR allocation and merge

module rdl_mshr_alloc
  import rdl_pkg::*;
  import rdl_mshr_pkg::*;
(
    // Miss requests, DATA stage
    input logic [PIPE_COUNT-1:0] agu_mshr_req_valid_data_i,
    input mshr_req_t [PIPE_COUNT-1:0] agu_mshr_req_data_i,
    output mshr_resp_t [PIPE_COUNT-1:0] mshr_agu_resp_data_o,

    // Entry status
    input logic [MSHR_COUNT-1:0] entry_free_i,
    input logic [MSHR_COUNT-1:0] entry_busy_i,
    input logic [MSHR_COUNT-1:0] entry_settled_i,
    input line_parts_t [MSHR_COUNT-1:0] entry_line_i,

    // Allocation of each pipe
    output logic [PIPE_COUNT-1:0] request_alloc_o,
    output mshr_id_t [PIPE_COUNT-1:0] alloc_id_o
);

  // Match the line of each pipe
  logic [PIPE_COUNT-1:0] request_merge;
  logic [PIPE_COUNT-1:0] request_blocked;
  mshr_id_t [PIPE_COUNT-1:0] merge_id;

  always_comb begin
    request_merge = '0;
    request_blocked = '0;
    merge_id = '0;
    for (int p = 0; p < PIPE_COUNT; p++) begin
      for (int k = 0; k < MSHR_COUNT; k++) begin
        if (!entry_free_i[k] && (entry_line_i[k] == agu_mshr_req_data_i[p].line_addr)) begin
          request_merge[p]   = request_merge[p] | entry_busy_i[k];
          request_blocked[p] = request_blocked[p] | entry_settled_i[k];
          if (entry_busy_i[k]) begin
            merge_id[p] = mshr_id_t'(k);
          end
        end
      end
    end
  end

  // Pick two free entries, lowest first
  logic first_free_valid;
  logic second_free_valid;
  mshr_id_t first_free_id;
  mshr_id_t second_free_id;

  always_comb begin
    first_free_valid = 1'b0;
    second_free_valid = 1'b0;
    first_free_id = '0;
    second_free_id = '0;
    for (int k = MSHR_COUNT - 1; k >= 0; k--) begin
      if (entry_free_i[k]) begin
        second_free_valid = first_free_valid;
        second_free_id = first_free_id;
        first_free_valid = 1'b1;
        first_free_id = mshr_id_t'(k);
      end
    end
  end

  // Answer both pipes
  logic same_line;
  logic [PIPE_COUNT-1:0] request_alloc;
  mshr_id_t [PIPE_COUNT-1:0] alloc_id;

  assign same_line = (&agu_mshr_req_valid_data_i) &&
      (agu_mshr_req_data_i[0].line_addr == agu_mshr_req_data_i[1].line_addr);

  assign request_alloc[0] = agu_mshr_req_valid_data_i[0] && !request_merge[0] &&
      !request_blocked[0] && first_free_valid;
  assign alloc_id[0] = first_free_id;
  assign request_alloc[1] = agu_mshr_req_valid_data_i[1] && !request_merge[1] &&
      !request_blocked[1] && !same_line &&
      (request_alloc[0] ? second_free_valid : first_free_valid);
  assign alloc_id[1] = request_alloc[0] ? second_free_id : first_free_id;

  always_comb begin
    mshr_agu_resp_data_o = '0;
    for (int p = 0; p < PIPE_COUNT; p++) begin
      if (agu_mshr_req_valid_data_i[p] && request_merge[p]) begin
        mshr_agu_resp_data_o[p] = '{accepted: 1'b1, id: merge_id[p]};
      end else if (request_alloc[p]) begin
        mshr_agu_resp_data_o[p] = '{accepted: 1'b1, id: alloc_id[p]};
      end
    end
    if (same_line && !request_merge[1] && request_alloc[0]) begin
      mshr_agu_resp_data_o[1] = '{accepted: 1'b1, id: alloc_id[0]};
    end
  end

  assign request_alloc_o = request_alloc;
  assign alloc_id_o = alloc_id;

endmodule
