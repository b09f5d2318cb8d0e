// Queue field store in two register-file banks

module rdl_rf_pair #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 12,
    parameter int unsigned WRITE_COUNT = 2,
    parameter int unsigned FLOP_LIMIT_BITS = 4096,
    parameter bit WRITE_BYPASS = 1'b0,
    localparam int unsigned INDEX_WIDTH = $clog2(DEPTH)
) (
    input logic clk_i,

    // Writes of one cycle name entries of different parity
    input logic [WRITE_COUNT-1:0] write_valid_i,
    input logic [WRITE_COUNT-1:0][INDEX_WIDTH-1:0] write_index_i,
    input logic [WRITE_COUNT-1:0][WIDTH-1:0] write_data_i,

    // Read an entry and the next one, returned by parity a cycle later
    input logic read_enable_i,
    input logic [INDEX_WIDTH-1:0] read_index_i,
    output logic [1:0][WIDTH-1:0] read_data_o
);

  localparam int unsigned BANK_DEPTH = DEPTH / 2;
  localparam int unsigned BANK_ADDR_WIDTH = $clog2(BANK_DEPTH);

  // Pair the entry with the next one, wrapping at the end of the queue
  logic [INDEX_WIDTH-1:0] next_index;

  assign next_index = (read_index_i == INDEX_WIDTH'(DEPTH - 1)) ? '0 : read_index_i + 1'b1;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic write_enable;
    logic [INDEX_WIDTH-1:0] write_index;
    logic [WIDTH-1:0] write_data;
    logic [INDEX_WIDTH-1:0] read_index;
    logic [WIDTH-1:0] bank_data;

    // Pick the write to this bank
    always_comb begin
      write_enable = 1'b0;
      write_index  = write_index_i[0];
      write_data   = write_data_i[0];
      for (int port = 0; port < WRITE_COUNT; port++) begin
        if (write_valid_i[port] && (write_index_i[port][0] == 1'(bank))) begin
          write_enable = 1'b1;
          write_index  = write_index_i[port];
          write_data   = write_data_i[port];
        end
      end
    end

    assign read_index = (read_index_i[0] == 1'(bank)) ? read_index_i : next_index;

    rdl_rf_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WIDTH),
        .FLOP_LIMIT_BITS(FLOP_LIMIT_BITS)
    ) u_rf (
        .clk_i(clk_i),
        .read_enable_i(read_enable_i),
        .read_addr_i(BANK_ADDR_WIDTH'(read_index >> 1)),
        .read_data_o(bank_data),
        .write_enable_i(write_enable),
        .write_addr_i(BANK_ADDR_WIDTH'(write_index >> 1)),
        .write_data_i(write_data),
        .write_mask_i('1)
    );

    // Return the word written on the edge of the read, which the bank leaves unknown
    if (WRITE_BYPASS) begin : g_bypass
      logic bypass_valid_q;
      logic [WIDTH-1:0] bypass_data_q;

      always_ff @(posedge clk_i) begin
        if (read_enable_i) begin
          bypass_valid_q <= write_enable && ((write_index >> 1) == (read_index >> 1));
          bypass_data_q  <= write_data;
        end
      end

      assign read_data_o[bank] = bypass_valid_q ? bypass_data_q : bank_data;
    end else begin : g_direct
      assign read_data_o[bank] = bank_data;
    end
  end

endmodule
