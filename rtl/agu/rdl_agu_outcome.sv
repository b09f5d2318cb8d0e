// DATA stage outcome

module rdl_agu_outcome
  import rdl_pkg::*;
  import rdl_agu_pkg::*;
(
    // Operation in DATA
    input logic drain_i,
    input logic store_i,
    input logic store_class_i,
    input logic exception_i,
    input exc_cause_e cause_i,
    input logic walk_wait_i,
    input logic [DW_OFFSET_WIDTH-1:0] offset_i,
    input byte_mask_t lane_mask_i,
    input data_t other_lanes_i,
    input mem_size_e size_i,
    input logic is_unsigned_i,
    input logic hit_i,
    input mesi_e state_i,
    input logic bank_grant_i,

    // Answers in DATA
    input logic pmp_fault_i,
    input data_t bank_data_i,
    input fwd_resp_t sq_answer_i,
    input fwd_resp_t sb_answer_i,
    input mshr_resp_t mshr_answer_i,

    output logic exception_o,
    output exc_cause_e cause_o,
    output logic done_o,
    output logic miss_o,
    output wait_t wait_on_o,
    output data_t value_o
);

  localparam wait_t NO_WAIT = '{kind: WAIT_NONE, id: '0};

  logic  owned;
  logic  pmp_fault;
  data_t lanes;

  function automatic data_t extend_load(data_t value, mem_size_e size, logic is_unsigned);
    case (size)
      SIZE_BYTE: return {{(XLEN - 8) {!is_unsigned && value[7]}}, value[7:0]};
      SIZE_HALF: return {{(XLEN - 16) {!is_unsigned && value[15]}}, value[15:0]};
      SIZE_WORD: return {{(XLEN - 32) {!is_unsigned && value[31]}}, value[31:0]};
      default:   return value;
    endcase
  endfunction

  assign owned = hit_i && ((state_i == MESI_E) || (state_i == MESI_M));

  // Add the PMP fault last
  assign pmp_fault = pmp_fault_i && !drain_i && !exception_i && !walk_wait_i;
  assign exception_o = !drain_i && (exception_i || pmp_fault);

  always_comb begin
    if (exception_i) begin
      cause_o = cause_i;
    end else begin
      cause_o = store_class_i ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
    end
  end

  // Decide in the documented order
  always_comb begin
    done_o = 1'b0;
    miss_o = 1'b0;
    wait_on_o = NO_WAIT;
    lanes = bank_data_i;
    if (drain_i) begin
      if (owned && bank_grant_i) begin
        done_o = 1'b1;
      end else if (owned) begin
        wait_on_o.kind = WAIT_RETRY;
      end else begin
        miss_o = 1'b1;
      end
    end else if (exception_o) begin
      done_o = 1'b0;
    end else if (walk_wait_i) begin
      wait_on_o.kind = WAIT_WALK;
    end else if (store_i) begin
      done_o = 1'b1;
    end else if (sq_answer_i.overlap) begin
      lanes = sq_answer_i.lanes;
      done_o = sq_answer_i.hit;
      wait_on_o = sq_answer_i.hit ? NO_WAIT : sq_answer_i.wait_on;
    end else if (sb_answer_i.overlap) begin
      lanes = sb_answer_i.lanes;
      done_o = sb_answer_i.hit;
      wait_on_o = sb_answer_i.hit ? NO_WAIT : sb_answer_i.wait_on;
    end else if (hit_i && bank_grant_i) begin
      done_o = 1'b1;
    end else if (hit_i) begin
      wait_on_o.kind = WAIT_RETRY;
    end else begin
      miss_o = 1'b1;
    end

    // Wait on the MSHR that took the miss, or on any MSHR
    if (miss_o) begin
      if (mshr_answer_i.accepted) begin
        wait_on_o = '{kind: WAIT_FILL, id: WAIT_ID_WIDTH'(mshr_answer_i.id)};
      end else begin
        wait_on_o = '{kind: WAIT_MSHR_FREE, id: '0};
      end
    end
  end

  // Align and extend the load value
  // The value is rotated rather than shifted, so the lanes of the second part of a split load
  // land above those of the first.
  assign value_o = extend_load(
      rotate_right_bytes(
          (lanes & expand_mask(lane_mask_i)) | other_lanes_i, offset_i
      ),
      size_i,
      is_unsigned_i
  );

endmodule
