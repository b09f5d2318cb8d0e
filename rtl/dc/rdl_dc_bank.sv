// Data cache bank

module rdl_dc_bank
  import rdl_pkg::*;
#(
    parameter int unsigned WORD_ADDR_WIDTH = SET_INDEX_WIDTH + WAY_INDEX_WIDTH - 1
) (
    input logic clk_i,

    input logic access_valid_i,
    input logic access_write_i,
    input logic access_half_i,
    input logic [WORD_ADDR_WIDTH-1:0] access_addr_i,
    input data_t access_wdata_i,

    output data_t read_data_o
);

  localparam int unsigned HALF_COUNT = 2;
  localparam int unsigned WORD_COUNT = 1 << WORD_ADDR_WIDTH;

  data_t [HALF_COUNT-1:0] half_read_data;
  logic read_half_q;

  // Ways 0-3 in one macro, ways 4-7 in the other
  for (genvar half = 0; half < HALF_COUNT; half++) begin : g_half
    rdl_sram_1p #(
        .DEPTH(WORD_COUNT),
        .WIDTH(XLEN)
    ) u_sram (
        .clk_i(clk_i),
        .enable_i(access_valid_i && (access_half_i == half[0])),
        .write_i(access_write_i),
        .addr_i(access_addr_i),
        .wdata_i(access_wdata_i),
        .rdata_o(half_read_data[half])
    );
  end

  // Remember which macro was read
  always_ff @(posedge clk_i) begin
    if (access_valid_i && !access_write_i) begin
      read_half_q <= access_half_i;
    end
  end

  assign read_data_o = half_read_data[read_half_q];

endmodule
