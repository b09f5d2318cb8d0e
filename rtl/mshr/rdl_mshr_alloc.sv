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

  localparam int unsigned ALLOC_RANK_WIDTH = $clog2(PIPE_COUNT + 1);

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

  // Find the lowest pipe asking for the same line
  // A pipe that shares its line with a lower pipe follows that pipe's answer. The comparisons do
  // not look at the MSHRs, so they run beside the entry match.
  logic [PIPE_COUNT-1:0] request_follows;
  logic [PIPE_COUNT-1:0][PIPE_COUNT-1:0] request_leader;

  always_comb begin
    request_follows = '0;
    request_leader  = '0;
    for (int p = 0; p < PIPE_COUNT; p++) begin
      for (int q = p - 1; q >= 0; q--) begin
        if (agu_mshr_req_valid_data_i[p] && agu_mshr_req_valid_data_i[q] &&
            (agu_mshr_req_data_i[p].line_addr == agu_mshr_req_data_i[q].line_addr)) begin
          request_follows[p] = 1'b1;
          request_leader[p] = '0;
          request_leader[p][q] = 1'b1;
        end
      end
    end
  end

  // Rank the new lines by pipe
  // Two new lines are allocated at most. The third gets no MSHR and its pipe retries.
  logic [PIPE_COUNT-1:0] request_new;
  logic [PIPE_COUNT-1:0][ALLOC_RANK_WIDTH-1:0] request_rank;
  logic [PIPE_COUNT-1:0] request_alloc;
  mshr_id_t [PIPE_COUNT-1:0] alloc_id;

  always_comb begin
    for (int p = 0; p < PIPE_COUNT; p++) begin
      request_new[p] = agu_mshr_req_valid_data_i[p] && !request_merge[p] &&
          !request_blocked[p] && !request_follows[p];
    end
    for (int p = 0; p < PIPE_COUNT; p++) begin
      request_rank[p] = '0;
      for (int q = 0; q < p; q++) begin
        request_rank[p] = request_rank[p] + ALLOC_RANK_WIDTH'(request_new[q]);
      end
      request_alloc[p] = request_new[p] && (request_rank[p] == '0 ? first_free_valid :
          (request_rank[p] == ALLOC_RANK_WIDTH'(1)) && second_free_valid);
      alloc_id[p] = (request_rank[p] == '0) ? first_free_id : second_free_id;
    end
  end

  // Answer every pipe
  mshr_resp_t [PIPE_COUNT-1:0] own_answer;

  always_comb begin
    own_answer = '0;
    for (int p = 0; p < PIPE_COUNT; p++) begin
      if (agu_mshr_req_valid_data_i[p] && request_merge[p]) begin
        own_answer[p] = '{accepted: 1'b1, id: merge_id[p]};
      end else if (request_alloc[p]) begin
        own_answer[p] = '{accepted: 1'b1, id: alloc_id[p]};
      end
    end
  end

  always_comb begin
    for (int p = 0; p < PIPE_COUNT; p++) begin
      mshr_agu_resp_data_o[p] = own_answer[p];
      for (int q = 0; q < p; q++) begin
        if (request_leader[p][q]) begin
          mshr_agu_resp_data_o[p] = own_answer[q];
        end
      end
    end
  end

  assign request_alloc_o = request_alloc;
  assign alloc_id_o = alloc_id;

endmodule
