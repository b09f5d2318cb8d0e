// Single-port RAM wrapper

module rdl_sram_1p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 28
) (
    input logic clk_i,
    input logic enable_i,
    input logic write_i,
    input logic [$clog2(DEPTH)-1:0] addr_i,
    input logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  if ((DEPTH == 256) && (WIDTH == 64)) begin : g_fakeram_256x64
    fakeram_256x64 u_macro (
        .clk(clk_i),
        .ce_in(enable_i),
        .we_in(write_i),
        .addr_in(addr_i),
        .wd_in(wdata_i),
        .rd_out(rdata_o)
    );
  end else if ((DEPTH == 64) && (WIDTH == 28)) begin : g_fakeram7_64x28
    fakeram7_64x28 u_macro (
        .clk(clk_i),
        .ce_in(enable_i),
        .we_in(write_i),
        .addr_in(addr_i),
        .wd_in(wdata_i),
        .rd_out(rdata_o)
    );
  end else if ((DEPTH * WIDTH) <= FLOP_LIMIT_BITS) begin : g_flops
    logic [WIDTH-1:0] storage_q[DEPTH];

    // Write a word
    always_ff @(posedge clk_i) begin
      if (enable_i && write_i) begin
        storage_q[addr_i] <= wdata_i;
      end
    end

    // Register the read word
    always_ff @(posedge clk_i) begin
      if (enable_i && !write_i) begin
        rdata_o <= storage_q[addr_i];
      end
    end
  end else begin : g_no_macro
    $fatal(
        1, "rdl_sram_1p: no macro for %0d x %0d, and it is too large for flip-flops", DEPTH, WIDTH
    );
  end

endmodule
