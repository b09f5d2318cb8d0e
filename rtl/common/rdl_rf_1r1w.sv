// One-read one-write register file wrapper

module rdl_rf_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned FLOP_LIMIT_BITS = 4096
) (
    input logic clk_i,

    input logic read_enable_i,
    input logic [$clog2(DEPTH)-1:0] read_addr_i,
    output logic [WIDTH-1:0] read_data_o,

    input logic write_enable_i,
    input logic [$clog2(DEPTH)-1:0] write_addr_i,
    input logic [WIDTH-1:0] write_data_i,
    input logic [WIDTH-1:0] write_mask_i
);

  if ((DEPTH == 64) && (WIDTH == 64)) begin : g_fakeregfile_64x64
    fakeregfile_64x64 u_macro (
        .rclk(clk_i),
        .wclk(clk_i),
        .ren_in(read_enable_i),
        .raddr_in(read_addr_i),
        .rdata_out(read_data_o),
        .wen_in(write_enable_i),
        .waddr_in(write_addr_i),
        .wdata_in(write_data_i),
        .wmask_in(write_mask_i)
    );
  end else if ((DEPTH * WIDTH) <= FLOP_LIMIT_BITS) begin : g_flops
    logic [WIDTH-1:0] storage_q[DEPTH];

    // Write the masked bits
    always_ff @(posedge clk_i) begin
      if (write_enable_i) begin
        storage_q[write_addr_i] <= (write_data_i & write_mask_i) |
            (storage_q[write_addr_i] & ~write_mask_i);
      end
    end

    // Register the read word
    always_ff @(posedge clk_i) begin
      if (read_enable_i) begin
        read_data_o <= storage_q[read_addr_i];
      end
    end
  end else if ((DEPTH <= 32) && (WIDTH <= 46)) begin : g_fakeregfile_32x46
    // Pad the address and the word, and never write the unused bits
    logic [45:0] read_word;

    fakeregfile_32x46 u_macro (
        .rclk(clk_i),
        .wclk(clk_i),
        .ren_in(read_enable_i),
        .raddr_in(5'(read_addr_i)),
        .rdata_out(read_word),
        .wen_in(write_enable_i),
        .waddr_in(5'(write_addr_i)),
        .wdata_in(46'(write_data_i)),
        .wmask_in(46'(write_mask_i))
    );

    assign read_data_o = read_word[WIDTH-1:0];

    // verilator lint_off UNUSEDSIGNAL
    logic unused_read_bits;
    assign unused_read_bits = ^read_word;
    // verilator lint_on UNUSEDSIGNAL
  end else begin : g_no_macro
    $fatal(
        1, "rdl_rf_1r1w: no macro for %0d x %0d, and it is too large for flip-flops", DEPTH, WIDTH
    );
  end

endmodule
