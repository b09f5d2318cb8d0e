// RAM wrapper testbench

module tb_rdl_ram;

  localparam int unsigned LANE_COUNT = 5;
  localparam int unsigned CYCLES = 20000;

  logic clk;
  logic run;
  int   checks[LANE_COUNT];
  int   errors[LANE_COUNT];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Macro shapes, then shapes built from flip-flops
  tb_rdl_ram_lane #(
      .REGFILE(1'b0),
      .DEPTH  (256),
      .WIDTH  (64)
  ) u_sram_256x64 (
      .clk_i(clk),
      .run_i(run),
      .checks_o(checks[0]),
      .errors_o(errors[0])
  );

  tb_rdl_ram_lane #(
      .REGFILE(1'b0),
      .DEPTH  (64),
      .WIDTH  (28)
  ) u_sram_64x28 (
      .clk_i(clk),
      .run_i(run),
      .checks_o(checks[1]),
      .errors_o(errors[1])
  );

  tb_rdl_ram_lane #(
      .REGFILE(1'b0),
      .DEPTH  (16),
      .WIDTH  (12)
  ) u_sram_16x12 (
      .clk_i(clk),
      .run_i(run),
      .checks_o(checks[2]),
      .errors_o(errors[2])
  );

  tb_rdl_ram_lane #(
      .REGFILE(1'b1),
      .DEPTH  (64),
      .WIDTH  (64)
  ) u_rf_64x64 (
      .clk_i(clk),
      .run_i(run),
      .checks_o(checks[3]),
      .errors_o(errors[3])
  );

  tb_rdl_ram_lane #(
      .REGFILE(1'b1),
      .DEPTH  (32),
      .WIDTH  (40)
  ) u_rf_32x40 (
      .clk_i(clk),
      .run_i(run),
      .checks_o(checks[4]),
      .errors_o(errors[4])
  );

  initial begin
    int total_checks;
    int total_errors;
    run = 1'b0;
    $display("[0] case ram: %0d cycles on %0d wrapper shapes", CYCLES, LANE_COUNT);
    repeat (2) @(negedge clk);
    run = 1'b1;
    for (int cycle = 1; cycle <= CYCLES; cycle++) begin
      @(negedge clk);
      if ((cycle % 5000) == 0) begin
        $display("[%0d] progress", cycle);
      end
    end
    run = 1'b0;
    repeat (2) @(negedge clk);
    total_checks = 0;
    total_errors = 0;
    for (int lane = 0; lane < LANE_COUNT; lane++) begin
      $display("lane %0d: %0d reads checked, %0d errors", lane, checks[lane], errors[lane]);
      total_checks += checks[lane];
      total_errors += errors[lane];
      if (checks[lane] == 0) begin
        total_errors++;
        $display("lane %0d checked no read", lane);
      end
    end
    if (total_errors != 0) begin
      $display("TEST dc.ram FAIL %0d errors", total_errors);
    end else begin
      $display("TEST dc.ram PASS");
    end
    $finish;
  end

endmodule
