// Atomic memory operation ALU

module rdl_sb_amo
  import rdl_pkg::*;
(
    input mem_op_e op_i,
    input amo_op_e amo_i,
    input mem_size_e size_i,
    input logic word_high_i,
    input data_t old_dw_i,
    input data_t operand_i,

    output data_t new_lanes_o,
    output data_t old_value_o
);

  localparam int unsigned WORD_WIDTH = 32;

  logic word;
  logic is_signed;
  logic [WORD_WIDTH-1:0] old_word;
  data_t old_value;
  data_t old_wide;
  data_t operand_wide;
  data_t sum;
  logic less;
  data_t result;

  assign word = (size_i == SIZE_WORD);
  assign is_signed = (amo_i == AMO_MIN) || (amo_i == AMO_MAX);

  // Pick the word the operation reads
  assign old_word = word_high_i ? old_dw_i[XLEN-1:WORD_WIDTH] : old_dw_i[WORD_WIDTH-1:0];
  assign old_value = word ? {{WORD_WIDTH{old_word[WORD_WIDTH-1]}}, old_word} : old_dw_i;

  // Widen both sides for the compare
  always_comb begin
    old_wide = old_dw_i;
    operand_wide = operand_i;
    if (word) begin
      old_wide = {{WORD_WIDTH{is_signed && old_word[WORD_WIDTH-1]}}, old_word};
      operand_wide = {
        {WORD_WIDTH{is_signed && operand_i[WORD_WIDTH-1]}}, operand_i[WORD_WIDTH-1:0]
      };
    end
  end

  assign sum = old_wide + operand_wide;
  assign less = is_signed ? ($signed(old_wide) < $signed(operand_wide)) : (old_wide < operand_wide);

  // Compute the value to write
  always_comb begin
    result = operand_wide;
    if (op_i == MEM_AMO) begin
      case (amo_i)
        AMO_ADD: result = sum;
        AMO_XOR: result = old_wide ^ operand_wide;
        AMO_AND: result = old_wide & operand_wide;
        AMO_OR: result = old_wide | operand_wide;
        AMO_MIN, AMO_MINU: result = less ? old_wide : operand_wide;
        AMO_MAX, AMO_MAXU: result = less ? operand_wide : old_wide;
        default: result = operand_wide;
      endcase
    end
  end

  // Place a word result in both halves, so the byte mask picks its lanes
  assign new_lanes_o = word ? {2{result[WORD_WIDTH-1:0]}} : result;
  assign old_value_o = old_value;

endmodule
