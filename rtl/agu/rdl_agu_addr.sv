// Address add and checks

module rdl_agu_addr
  import rdl_pkg::*;
(
    input data_t base_i,
    input logic [OFFSET_WIDTH-1:0] offset_i,
    input mem_size_e size_i,
    input logic store_i,
    input logic atomic_i,
    input logic atomic_store_i,
    input logic translate_i,
    input logic sv48_i,

    output data_t vaddr_o,
    output logic exception_o,
    output logic range_fault_o,
    output exc_cause_e cause_o,
    output logic split_o
);

  localparam int unsigned HIGH_WIDTH = XLEN - OFFSET_WIDTH;
  localparam int unsigned BARE_TOP_BIT = PADDR_WIDTH;
  localparam int unsigned SV39_TOP_BIT = 38;
  localparam int unsigned SV48_TOP_BIT = 47;

  typedef logic [HIGH_WIDTH-1:0] high_t;

  logic sign;
  logic [OFFSET_WIDTH-1:0] low_sum;
  logic low_carry;
  high_t base_high;
  high_t high_plus;
  high_t high_minus;
  high_t high_sum;
  logic [DW_OFFSET_WIDTH-1:0] dw_offset;
  logic bare_fault;
  logic sv39_fault;
  logic sv48_fault;
  logic crossing;
  logic unaligned;
  logic misaligned;
  logic store_class;
  logic range_fault;

  assign sign = offset_i[OFFSET_WIDTH-1];
  assign base_high = base_i[XLEN-1:OFFSET_WIDTH];

  // Add the page offset part on a prefix carry tree
  // Synthesis builds a ripple adder for this width, which delays the range check by a full add.
  function automatic logic [OFFSET_WIDTH:0] prefix_add(logic [OFFSET_WIDTH-1:0] left,
                                                       logic [OFFSET_WIDTH-1:0] right);
    logic [OFFSET_WIDTH-1:0] half_sum;
    logic [OFFSET_WIDTH-1:0] carry_out;
    logic [OFFSET_WIDTH-1:0] group_propagate;
    half_sum = left ^ right;
    carry_out = left & right;
    group_propagate = half_sum;
    for (int unsigned span = 1; span < OFFSET_WIDTH; span = span * 2) begin
      for (int unsigned bit_index = OFFSET_WIDTH - 1; bit_index >= span; bit_index--) begin
        carry_out[bit_index] = carry_out[bit_index]
            | (group_propagate[bit_index] & carry_out[bit_index-span]);
        group_propagate[bit_index] = group_propagate[bit_index] & group_propagate[bit_index-span];
      end
    end
    return {carry_out[OFFSET_WIDTH-1], half_sum ^ {carry_out[OFFSET_WIDTH-2:0], 1'b0}};
  endfunction

  assign {low_carry, low_sum} = prefix_add(base_i[OFFSET_WIDTH-1:0], offset_i);

  // Flag, for each upper bit, that every base bit below it is one (or zero)
  function automatic high_t below_all(high_t bits);
    high_t level;
    level = bits;
    for (int unsigned span = 1; span < HIGH_WIDTH; span = span * 2) begin
      for (int unsigned bit_index = HIGH_WIDTH - 1; bit_index >= span; bit_index--) begin
        level[bit_index] = level[bit_index] & level[bit_index-span];
      end
    end
    return {level[HIGH_WIDTH-2:0], 1'b1};
  endfunction

  // Pick the upper part from the base and its neighbours
  // The increment and decrement are written as prefix terms rather than with + and -, because
  // synthesis shares two operators under one select and that puts the low carry in front of a
  // 52-bit add.
  assign high_plus  = base_high ^ below_all(base_high);
  assign high_minus = base_high ^ below_all(~base_high);

  always_comb begin
    high_sum = base_high;
    if (low_carry && !sign) begin
      high_sum = high_plus;
    end else if (!low_carry && sign) begin
      high_sum = high_minus;
    end
  end

  assign vaddr_o = {high_sum, low_sum};

  // Carry into a bit of the upper part, from the low carry and a reduction of the base
  function automatic logic carry_into(data_t base, int unsigned top, logic carry, logic negative);
    logic all_one;
    logic any_one;
    all_one = 1'b1;
    any_one = 1'b0;
    for (int unsigned bit_index = OFFSET_WIDTH; bit_index < top; bit_index++) begin
      all_one &= base[bit_index];
      any_one |= base[bit_index];
    end
    return negative ? (carry || any_one) : (carry && all_one);
  endfunction

  // Test the upper bits of the sum for zero, given the carry into them
  function automatic logic upper_zero(data_t base, int unsigned low, logic carry, logic negative);
    logic all_zero;
    logic all_one;
    logic only_low_set;
    all_zero = 1'b1;
    all_one = 1'b1;
    only_low_set = base[low];
    for (int unsigned bit_index = low; bit_index < XLEN; bit_index++) begin
      all_zero &= !base[bit_index];
      all_one &= base[bit_index];
      if (bit_index != low) begin
        only_low_set &= !base[bit_index];
      end
    end
    if (negative == carry) begin
      return all_zero;
    end
    return negative ? only_low_set : all_one;
  endfunction

  // Test the upper bits of the sum for all ones, given the carry into them
  function automatic logic upper_one(data_t base, int unsigned low, logic carry, logic negative);
    logic all_zero;
    logic all_one;
    logic only_low_clear;
    all_zero = 1'b1;
    all_one = 1'b1;
    only_low_clear = !base[low];
    for (int unsigned bit_index = low; bit_index < XLEN; bit_index++) begin
      all_zero &= !base[bit_index];
      all_one &= base[bit_index];
      if (bit_index != low) begin
        only_low_clear &= base[bit_index];
      end
    end
    if (negative == carry) begin
      return all_one;
    end
    return negative ? all_zero : only_low_clear;
  endfunction

  // Check the address range
  logic bare_carry;
  logic sv39_carry;
  logic sv48_carry;

  assign bare_carry = carry_into(base_i, BARE_TOP_BIT, low_carry, sign);
  assign sv39_carry = carry_into(base_i, SV39_TOP_BIT, low_carry, sign);
  assign sv48_carry = carry_into(base_i, SV48_TOP_BIT, low_carry, sign);

  assign bare_fault = !upper_zero(base_i, BARE_TOP_BIT, bare_carry, sign);
  assign sv39_fault = !upper_zero(
      base_i, SV39_TOP_BIT, sv39_carry, sign
  ) && !upper_one(
      base_i, SV39_TOP_BIT, sv39_carry, sign
  );
  assign sv48_fault = !upper_zero(
      base_i, SV48_TOP_BIT, sv48_carry, sign
  ) && !upper_one(
      base_i, SV48_TOP_BIT, sv48_carry, sign
  );
  assign range_fault = translate_i ? (sv48_i ? sv48_fault : sv39_fault) : bare_fault;

  // Check the doubleword boundary on a three-bit add
  assign dw_offset = base_i[DW_OFFSET_WIDTH-1:0] + offset_i[DW_OFFSET_WIDTH-1:0];
  assign crossing = !size_fits_dw(size_i, dw_offset);

  always_comb begin
    case (size_i)
      SIZE_BYTE: unaligned = 1'b0;
      SIZE_HALF: unaligned = dw_offset[0];
      SIZE_WORD: unaligned = |dw_offset[1:0];
      default:   unaligned = |dw_offset;
    endcase
  end

  // Split loads and stores, and fault atomics off their natural alignment
  assign misaligned = atomic_i && unaligned;
  assign store_class = atomic_i ? atomic_store_i : store_i;
  assign split_o = crossing && !atomic_i;

  // Rank misaligned above page and access faults
  assign exception_o = misaligned || range_fault;
  assign range_fault_o = range_fault;

  always_comb begin
    if (misaligned) begin
      cause_o = store_class ? CAUSE_STORE_MISALIGNED : CAUSE_LOAD_MISALIGNED;
    end else if (translate_i) begin
      cause_o = store_class ? CAUSE_STORE_PAGE : CAUSE_LOAD_PAGE;
    end else begin
      cause_o = store_class ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
    end
  end

endmodule
