// MSHR fill buffer

module rdl_mshr_fill
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Grant beats
    input logic beat_valid_i,
    input logic beat_i,
    input cluster_resp_op_e beat_op_i,
    input mshr_id_t beat_owner_i,
    input logic [BEAT_WIDTH-1:0] beat_data_i,

    // Line written to the cache
    input logic fill_fire_i,

    // Buffer contents
    output logic [BEAT_COUNT-1:0] fill_half_valid_o,
    output mshr_id_t fill_owner_o,
    output mesi_e fill_state_o,
    output logic [BEAT_COUNT-1:0][BEAT_WIDTH-1:0] fill_data_o
);

  logic [BEAT_COUNT-1:0] fill_half_valid_q;
  mshr_id_t fill_owner_q;
  mesi_e fill_state_q;
  logic [BEAT_COUNT-1:0][BEAT_WIDTH-1:0] fill_data_q;

  // Collect the beats of one grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_half_valid_q <= '0;
      fill_owner_q <= '0;
      fill_state_q <= MESI_I;
    end else if (fill_fire_i) begin
      fill_half_valid_q <= '0;
    end else if (beat_valid_i) begin
      fill_half_valid_q[beat_i] <= 1'b1;
      fill_owner_q <= beat_owner_i;
      unique case (beat_op_i)
        RESP_GRANT_S: fill_state_q <= MESI_S;
        RESP_GRANT_E: fill_state_q <= MESI_E;
        default: fill_state_q <= MESI_M;
      endcase
    end
  end

  for (genvar b = 0; b < BEAT_COUNT; b++) begin : g_fill_data
    always_ff @(posedge clk_i) begin
      if (beat_valid_i && (beat_i == 1'(b))) begin
        fill_data_q[b] <= beat_data_i;
      end
    end
  end

  assign fill_half_valid_o = fill_half_valid_q;
  assign fill_owner_o = fill_owner_q;
  assign fill_state_o = fill_state_q;
  assign fill_data_o = fill_data_q;

endmodule
