// RAM wrapper test lane

module tb_rdl_ram_lane #(
    parameter bit REGFILE = 1'b0,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 28
) (
    input  logic clk_i,
    input  logic run_i,
    output int   checks_o,
    output int   errors_o
);

  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH);

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [ADDR_WIDTH-1:0] addr_t;

  logic read_enable;
  addr_t read_addr;
  logic write_enable;
  addr_t write_addr;
  word_t write_data;
  word_t write_mask;
  word_t read_data;

  // Memory model with a known flag per bit
  word_t model_word[DEPTH];
  word_t model_known[DEPTH];
  logic expect_valid;
  word_t expect_word;
  word_t expect_known;

  function automatic word_t random_word();
    word_t word;
    logic [31:0] chunk;
    chunk = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      if ((bit_index % 32) == 0) begin
        chunk = $urandom;
      end
      word[bit_index] = chunk[bit_index%32];
    end
    return word;
  endfunction

  if (REGFILE) begin : g_regfile
    rdl_rf_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i(clk_i),
        .read_enable_i(read_enable),
        .read_addr_i(read_addr),
        .read_data_o(read_data),
        .write_enable_i(write_enable),
        .write_addr_i(write_addr),
        .write_data_i(write_data),
        .write_mask_i(write_mask)
    );
  end else begin : g_single_port
    rdl_sram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i(clk_i),
        .enable_i(read_enable || write_enable),
        .write_i(write_enable),
        .addr_i(write_enable ? write_addr : read_addr),
        .wdata_i(write_data),
        .rdata_o(read_data)
    );
  end

  initial begin
    checks_o = 0;
    errors_o = 0;
    expect_valid = 1'b0;
    read_enable = 1'b0;
    write_enable = 1'b0;
    for (int index = 0; index < DEPTH; index++) begin
      model_known[index] = '0;
    end
    forever begin
      @(negedge clk_i);

      // Check the read of the previous edge
      if (expect_valid) begin
        checks_o++;
        if (((read_data ^ expect_word) & expect_known) != '0) begin
          errors_o++;
          if (errors_o <= 3) begin
            $display("ERROR %s %0dx%0d read %h, expected %h under known bits %h",
                     REGFILE ? "register file" : "sram", DEPTH, WIDTH, read_data, expect_word,
                     expect_known);
          end
        end
      end
      expect_valid = 1'b0;

      // Drive a read and a write; a single port does one of them
      read_enable = run_i && ($urandom_range(99, 0) < 60);
      read_addr = addr_t'($urandom_range(DEPTH - 1, 0));
      write_enable = run_i && ($urandom_range(99, 0) < 40);
      write_addr = addr_t'($urandom_range(DEPTH - 1, 0));
      write_data = random_word();
      write_mask = REGFILE ? random_word() : '1;
      if (!REGFILE && write_enable) begin
        read_enable = 1'b0;
      end

      // A read of the word written on the same edge is unknown
      if (read_enable && !(write_enable && (write_addr == read_addr))) begin
        expect_valid = 1'b1;
        expect_word  = model_word[read_addr];
        expect_known = model_known[read_addr];
      end
      if (write_enable) begin
        model_word[write_addr] = (write_data & write_mask) | (model_word[write_addr] & ~write_mask);
        model_known[write_addr] |= write_mask;
      end
    end
  end

endmodule
