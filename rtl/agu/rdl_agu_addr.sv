// Address add and checks

module rdl_agu_addr
  import rdl_pkg::*;
(
    input data_t base_i,
    input logic [OFFSET_WIDTH-1:0] offset_i,
    input mem_size_e size_i,
    input logic store_i,
    input logic translate_i,
    input logic sv48_i,

    output data_t vaddr_o,
    output logic exception_o,
    output exc_cause_e cause_o
);

  localparam int unsigned BARE_TOP_BIT = PADDR_WIDTH;
  localparam int unsigned SV39_TOP_BIT = 38;
  localparam int unsigned SV48_TOP_BIT = 47;

  data_t offset_extended;
  data_t carry_into;
  logic  sign;
  logic  bare_fault;
  logic  sv39_fault;
  logic  sv48_fault;
  logic  misaligned;
  logic  range_fault;

  assign sign = offset_i[OFFSET_WIDTH-1];
  assign offset_extended = {{(XLEN - OFFSET_WIDTH) {sign}}, offset_i};
  assign vaddr_o = base_i + offset_extended;

  // Recover the carries from the sum bits
  assign carry_into = vaddr_o ^ base_i ^ offset_extended;

  // The fault feeds slot arbitration, so it is not taken from a reduction of the sum. The upper
  // bits of the sum are the upper base bits plus the offset sign plus one carry, and the checks
  // on the base run in parallel with the add.
  function automatic logic upper_zero(logic [XLEN-1:0] base, int unsigned low, logic carry,
                                      logic negative);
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

  function automatic logic upper_one(logic [XLEN-1:0] base, int unsigned low, logic carry,
                                     logic negative);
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
  assign bare_fault = !upper_zero(base_i, BARE_TOP_BIT, carry_into[BARE_TOP_BIT], sign);
  assign sv39_fault = !upper_zero(
      base_i, SV39_TOP_BIT, carry_into[SV39_TOP_BIT], sign
  ) && !upper_one(
      base_i, SV39_TOP_BIT, carry_into[SV39_TOP_BIT], sign
  );
  assign sv48_fault = !upper_zero(
      base_i, SV48_TOP_BIT, carry_into[SV48_TOP_BIT], sign
  ) && !upper_one(
      base_i, SV48_TOP_BIT, carry_into[SV48_TOP_BIT], sign
  );
  assign range_fault = translate_i ? (sv48_i ? sv48_fault : sv39_fault) : bare_fault;

  // Check the doubleword boundary
  assign misaligned = !size_fits_dw(size_i, vaddr_o[DW_OFFSET_WIDTH-1:0]);

  // Rank misaligned above page and access faults
  assign exception_o = misaligned || range_fault;

  always_comb begin
    if (misaligned) begin
      cause_o = store_i ? CAUSE_STORE_MISALIGNED : CAUSE_LOAD_MISALIGNED;
    end else if (translate_i) begin
      cause_o = store_i ? CAUSE_STORE_PAGE : CAUSE_LOAD_PAGE;
    end else begin
      cause_o = store_i ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
    end
  end

endmodule
