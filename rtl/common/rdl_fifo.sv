// Small FIFO with registered flags

module rdl_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic push_valid_i,
    input T push_data_i,
    output logic push_ready_o,

    output logic pop_valid_o,
    output T pop_data_o,
    input logic pop_ready_i
);

  localparam int unsigned PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);

  T storage_q[DEPTH];
  logic [PTR_WIDTH-1:0] read_ptr_q;
  logic [PTR_WIDTH-1:0] write_ptr_q;
  logic [COUNT_WIDTH-1:0] count_q;
  logic active_q;
  logic push;
  logic pop;

  assign push = push_valid_i & push_ready_o;
  assign pop = pop_valid_o & pop_ready_i;
  assign push_ready_o = active_q && (count_q != COUNT_WIDTH'(DEPTH));
  assign pop_valid_o = (count_q != '0);

  // Read the head entry
  // A one-entry FIFO reads entry 0 by name, because its one-bit pointer could name an entry past the end.
  if (DEPTH == 1) begin : g_read_single
    assign pop_data_o = storage_q[0];
  end else begin : g_read_indexed
    assign pop_data_o = storage_q[read_ptr_q];
  end

  // Hold ready low in reset and in the first cycle after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Advance pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == PTR_WIDTH'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == PTR_WIDTH'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Store entries
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (push && (write_ptr_q == PTR_WIDTH'(entry))) begin
        storage_q[entry] <= push_data_i;
      end
    end
  end

endmodule
