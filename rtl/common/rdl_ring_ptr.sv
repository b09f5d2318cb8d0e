// Ring queue head and tail

module rdl_ring_ptr #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned INDEX_WIDTH = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // Head advance by one entry
    input logic pop_i,

    // Tail rewind, applied before the push
    input logic rewind_valid_i,
    input logic [INDEX_WIDTH:0] rewind_ptr_i,
    input logic [INDEX_WIDTH:0] push_count_i,

    // Pointers carry a wrap bit above the index
    output logic [INDEX_WIDTH:0] head_o,
    output logic [INDEX_WIDTH:0] tail_o,
    output logic [INDEX_WIDTH:0] push_base_o,
    output logic [INDEX_WIDTH:0] tail_next_o,
    output logic [INDEX_WIDTH:0] used_o,

    // Entries from the head up to the tail, and up to the push base
    output logic [DEPTH-1:0] live_o,
    output logic [DEPTH-1:0] kept_o
);

  typedef logic [INDEX_WIDTH:0] ptr_t;
  typedef logic [INDEX_WIDTH-1:0] index_t;

  // Advance a pointer, toggling the wrap bit past the last entry
  function automatic ptr_t ptr_add(ptr_t ptr, ptr_t count);
    logic [INDEX_WIDTH+1:0] sum;
    sum = {2'b00, ptr[INDEX_WIDTH-1:0]} + {1'b0, count};
    if (sum >= (INDEX_WIDTH + 2)'(DEPTH)) begin
      return {~ptr[INDEX_WIDTH], index_t'(sum - (INDEX_WIDTH + 2)'(DEPTH))};
    end
    return {ptr[INDEX_WIDTH], index_t'(sum)};
  endfunction

  // Mark entries from one pointer up to, not including, another
  function automatic logic [DEPTH-1:0] span_mask(ptr_t from, ptr_t to);
    logic [DEPTH-1:0] mask;
    for (int i = 0; i < DEPTH; i++) begin
      if (from[INDEX_WIDTH] == to[INDEX_WIDTH]) begin
        mask[i] = (index_t'(i) >= from[INDEX_WIDTH-1:0]) && (index_t'(i) < to[INDEX_WIDTH-1:0]);
      end else begin
        mask[i] = (index_t'(i) >= from[INDEX_WIDTH-1:0]) || (index_t'(i) < to[INDEX_WIDTH-1:0]);
      end
    end
    return mask;
  endfunction

  ptr_t head_q;
  ptr_t tail_q;

  // Rewind, then push
  assign push_base_o = rewind_valid_i ? rewind_ptr_i : tail_q;
  assign tail_next_o = ptr_add(push_base_o, push_count_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (pop_i) begin
        head_q <= ptr_add(head_q, ptr_t'(1));
      end
      if (rewind_valid_i || (push_count_i != '0)) begin
        tail_q <= tail_next_o;
      end
    end
  end

  // Report occupancy
  assign head_o = head_q;
  assign tail_o = tail_q;
  assign used_o = (head_q[INDEX_WIDTH] == tail_q[INDEX_WIDTH]) ?
      ({1'b0, tail_q[INDEX_WIDTH-1:0]} - {1'b0, head_q[INDEX_WIDTH-1:0]}) :
      (ptr_t'(DEPTH) - {1'b0, head_q[INDEX_WIDTH-1:0]} + {1'b0, tail_q[INDEX_WIDTH-1:0]});
  assign live_o = span_mask(head_q, tail_q);
  assign kept_o = span_mask(head_q, push_base_o);

endmodule
