// LR reservation and snoop hold window

module rdl_coh_resv
  import rdl_pkg::*;
#(
    parameter int unsigned HOLD_CYCLES = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Atomics at the store buffer head
    input logic sb_coh_lr_valid_i,
    input line_addr_t sb_coh_lr_line_i,
    input logic sb_coh_sc_valid_i,

    // Lines leaving the cache
    input logic line_gone_valid_i,
    input line_addr_t line_gone_i,

    // Reservation and hold window
    output logic resv_valid_o,
    output line_addr_t resv_line_o,
    output logic resv_hold_o
);

  localparam int unsigned TIMER_WIDTH = $clog2(HOLD_CYCLES);
  localparam logic [TIMER_WIDTH-1:0] TIMER_LAST = TIMER_WIDTH'(HOLD_CYCLES - 1);

  logic valid_q;
  line_addr_t line_q;
  logic window_q;
  logic [TIMER_WIDTH-1:0] timer_q;
  logic lost;

  // An eviction or an invalidation of the line in the cycle of an LR still clears it, because
  // the LR read the line before it left.
  assign lost = valid_q && line_gone_valid_i && (line_gone_i == line_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      window_q <= 1'b0;
      timer_q  <= '0;
    end else if (sb_coh_lr_valid_i &&
                 !(line_gone_valid_i && (line_gone_i == sb_coh_lr_line_i))) begin
      valid_q  <= 1'b1;
      window_q <= 1'b1;
      timer_q  <= TIMER_LAST;
    end else if (sb_coh_lr_valid_i || sb_coh_sc_valid_i || lost) begin
      valid_q  <= 1'b0;
      window_q <= 1'b0;
    end else if (window_q) begin
      window_q <= (timer_q != '0);
      timer_q  <= timer_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sb_coh_lr_valid_i) begin
      line_q <= sb_coh_lr_line_i;
    end
  end

  assign resv_valid_o = valid_q;
  assign resv_line_o  = line_q;
  assign resv_hold_o  = window_q;

endmodule
