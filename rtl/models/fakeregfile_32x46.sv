// 32 x 46 register file macro model

module fakeregfile_32x46 (
    input logic rclk,
    input logic wclk,
    input logic ren_in,
    input logic [4:0] raddr_in,
    output logic [45:0] rdata_out,
    input logic wen_in,
    input logic [4:0] waddr_in,
    input logic [45:0] wdata_in,
    input logic [45:0] wmask_in
);

  logic [45:0] mem[32];

  // Write the masked bits
  // An unknown enable or address makes the masked bits of every word it may write unknown, so
  // that a four-state run sees the write.
  always_ff @(posedge wclk) begin
    if ((wen_in === 1'b1) && !$isunknown(waddr_in)) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (int word = 0; word < 32; word++) begin
        if ($isunknown(waddr_in) || (waddr_in == 5'(word))) begin
          mem[word] <= ('x & wmask_in) | (mem[word] & ~wmask_in);
        end
      end
    end
  end

  // Read, unknown when the same word is written on this edge
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

endmodule
