// Oldest-first select

module rdl_lq_select #(
    parameter  int unsigned ENTRY_COUNT = 32,
    parameter  int unsigned PICK_COUNT  = 1,
    localparam int unsigned INDEX_WIDTH = $clog2(ENTRY_COUNT)
) (
    input logic [ENTRY_COUNT-1:0] request_i,
    input logic [INDEX_WIDTH-1:0] head_index_i,

    output logic [PICK_COUNT-1:0] valid_o,
    output logic [PICK_COUNT-1:0][ENTRY_COUNT-1:0] onehot_o,
    output logic [PICK_COUNT-1:0][INDEX_WIDTH-1:0] index_o
);

  localparam int unsigned ORDER_WIDTH = 2 * ENTRY_COUNT;
  localparam int unsigned COUNT_WIDTH = $clog2(PICK_COUNT + 1);

  typedef logic [COUNT_WIDTH-1:0] count_t;

  // Bits at or above the head are the older half
  logic [ENTRY_COUNT-1:0] from_head_mask;
  logic [ORDER_WIDTH-1:0] age_order;

  always_comb begin
    for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
      from_head_mask[entry] = (INDEX_WIDTH'(entry) >= head_index_i);
    end
  end

  // Lay the requests out oldest first
  assign age_order = {request_i & ~from_head_mask, request_i & from_head_mask};

  // Add two request counts, saturating at the pick count
  function automatic count_t count_add(count_t low, count_t high);
    logic [COUNT_WIDTH:0] sum;
    sum = {1'b0, low} + {1'b0, high};
    return (sum >= (COUNT_WIDTH + 1)'(PICK_COUNT)) ? count_t'(PICK_COUNT) : count_t'(sum);
  endfunction

  // Count the requests up to each bit with a log-depth prefix of saturating adds
  // Every pick then decodes its own count, so the picks come out in parallel rather than one
  // after the other. With one pick the count is one bit and the prefix is a prefix OR.
  function automatic logic [ORDER_WIDTH-1:0][COUNT_WIDTH-1:0] prefix_count(
      logic [ORDER_WIDTH-1:0] value);
    logic [ORDER_WIDTH-1:0][COUNT_WIDTH-1:0] result;
    logic [ORDER_WIDTH-1:0][COUNT_WIDTH-1:0] shifted;
    for (int bit_index = 0; bit_index < ORDER_WIDTH; bit_index++) begin
      result[bit_index] = count_t'(value[bit_index]);
    end
    for (int shift = 1; shift < ORDER_WIDTH; shift = shift * 2) begin
      shifted = result;
      for (int bit_index = shift; bit_index < ORDER_WIDTH; bit_index++) begin
        result[bit_index] = count_add(shifted[bit_index-shift], shifted[bit_index]);
      end
    end
    return result;
  endfunction

  function automatic logic [INDEX_WIDTH-1:0] onehot_index(logic [ENTRY_COUNT-1:0] onehot);
    logic [INDEX_WIDTH-1:0] index;
    index = '0;
    for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
      index = index | ({INDEX_WIDTH{onehot[entry]}} & INDEX_WIDTH'(entry));
    end
    return index;
  endfunction

  // Requests before each bit
  logic [ORDER_WIDTH-1:0][COUNT_WIDTH-1:0] count_through;
  logic [ORDER_WIDTH-1:0][COUNT_WIDTH-1:0] count_before;

  assign count_through = prefix_count(age_order);

  always_comb begin
    count_before[0] = '0;
    for (int bit_index = 1; bit_index < ORDER_WIDTH; bit_index++) begin
      count_before[bit_index] = count_through[bit_index-1];
    end
  end

  // Pick k is the request with k requests before it, folded back onto entries
  logic [PICK_COUNT-1:0][ORDER_WIDTH-1:0] pick_order;

  always_comb begin
    for (int pick = 0; pick < PICK_COUNT; pick++) begin
      for (int bit_index = 0; bit_index < ORDER_WIDTH; bit_index++) begin
        pick_order[pick][bit_index] = age_order[bit_index] &&
            (count_before[bit_index] == count_t'(pick));
      end
      valid_o[pick] = (count_through[ORDER_WIDTH-1] > count_t'(pick));
      onehot_o[pick] = pick_order[pick][ENTRY_COUNT-1:0] |
          pick_order[pick][ORDER_WIDTH-1:ENTRY_COUNT];
      index_o[pick] = onehot_index(onehot_o[pick]);
    end
  end

endmodule
