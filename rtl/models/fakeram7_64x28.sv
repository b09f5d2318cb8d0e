// 64 x 28 SRAM macro model

module fakeram7_64x28 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [5:0] addr_in,
    input logic [27:0] wd_in,
    output logic [27:0] rd_out
);

  logic [27:0] mem[64];

  // Access one word per enabled edge
  // An unknown enable or address makes every word it may write, and the read data, unknown, so
  // that a four-state run sees the access.
  always_ff @(posedge clk) begin
    if ((ce_in === 1'b1) && (we_in === 1'b1) && !$isunknown(addr_in)) begin
      mem[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if ((ce_in === 1'b1) && (we_in === 1'b0)) begin
      rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      if (we_in !== 1'b0) begin
        for (int word = 0; word < 64; word++) begin
          if ($isunknown(addr_in) || (addr_in == 6'(word))) begin
            mem[word] <= 'x;
          end
        end
      end
      rd_out <= 'x;
    end
  end

endmodule
