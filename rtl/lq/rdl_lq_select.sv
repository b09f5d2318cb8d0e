// Oldest-first two-way select

module rdl_lq_select #(
    parameter  int unsigned ENTRY_COUNT = 32,
    localparam int unsigned INDEX_WIDTH = $clog2(ENTRY_COUNT)
) (
    input logic [ENTRY_COUNT-1:0] request_i,
    input logic [INDEX_WIDTH-1:0] head_index_i,

    output logic first_valid_o,
    output logic [ENTRY_COUNT-1:0] first_onehot_o,
    output logic [INDEX_WIDTH-1:0] first_index_o,
    output logic second_valid_o,
    output logic [ENTRY_COUNT-1:0] second_onehot_o,
    output logic [INDEX_WIDTH-1:0] second_index_o
);

  localparam int unsigned ORDER_WIDTH = 2 * ENTRY_COUNT;

  // Bits at or above the head are the older half
  logic [ENTRY_COUNT-1:0] from_head_mask;
  logic [ORDER_WIDTH-1:0] age_order;
  logic [ORDER_WIDTH-1:0] first_order;
  logic [ORDER_WIDTH-1:0] rest_order;
  logic [ORDER_WIDTH-1:0] second_order;

  always_comb begin
    for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
      from_head_mask[entry] = (INDEX_WIDTH'(entry) >= head_index_i);
    end
  end

  // Lay the requests out oldest first
  assign age_order = {request_i & ~from_head_mask, request_i & from_head_mask};

  // Log-depth prefix OR, so each pick is a few gate levels rather than a ripple
  function automatic logic [ORDER_WIDTH-1:0] prefix_or(logic [ORDER_WIDTH-1:0] value);
    logic [ORDER_WIDTH-1:0] result;
    result = value;
    for (int shift = 1; shift < ORDER_WIDTH; shift = shift * 2) begin
      result = result | (result << shift);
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

  // Pick the oldest, then the oldest of the rest
  assign first_order = age_order & ~(prefix_or(age_order) << 1);
  assign rest_order = age_order & ~first_order;
  assign second_order = rest_order & ~(prefix_or(rest_order) << 1);

  // Fold both halves back onto entries
  assign first_valid_o = |age_order;
  assign first_onehot_o = first_order[ENTRY_COUNT-1:0] | first_order[ORDER_WIDTH-1:ENTRY_COUNT];
  assign first_index_o = onehot_index(first_onehot_o);
  assign second_valid_o = |rest_order;
  assign second_onehot_o = second_order[ENTRY_COUNT-1:0] | second_order[ORDER_WIDTH-1:ENTRY_COUNT];
  assign second_index_o = onehot_index(second_onehot_o);

endmodule
