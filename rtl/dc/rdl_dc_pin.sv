// Data cache fill pins

module rdl_dc_pin
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Fill state write
    input logic fill_valid_i,
    input set_index_t fill_set_i,
    input way_index_t fill_way_i,

    // Victim set and its pinned ways
    input set_index_t mshr_dc_victim_set_i,
    output logic [WAY_COUNT-1:0] pin_exclude_o,

    // Snoop set
    input set_index_t snoop_set_i,
    output logic dc_coh_snoop_pinned_o
);

  localparam int unsigned PIN_COUNT = 8;
  localparam int unsigned PIN_INDEX_WIDTH = $clog2(PIN_COUNT);
  localparam int unsigned PIN_TIMER_WIDTH = 4;
  localparam logic [PIN_TIMER_WIDTH-1:0] PIN_LAST = 4'd15;

  logic [PIN_COUNT-1:0] pin_valid_q;
  logic [PIN_COUNT-1:0][PIN_TIMER_WIDTH-1:0] pin_timer_q;
  set_index_t [PIN_COUNT-1:0] pin_set_q;
  way_index_t [PIN_COUNT-1:0] pin_way_q;
  logic [PIN_INDEX_WIDTH-1:0] pin_next_q;

  // Pin each filled way for 16 cycles after its state write. Fills are at
  // least two cycles apart, so eight pins in turn never cut a live one short.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_next_q <= '0;
    end else if (fill_valid_i) begin
      pin_next_q <= pin_next_q + 1'b1;
    end
  end

  for (genvar pin = 0; pin < PIN_COUNT; pin++) begin : g_pin
    logic pin_start;

    assign pin_start = fill_valid_i && (pin_next_q == PIN_INDEX_WIDTH'(pin));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pin_valid_q[pin] <= 1'b0;
        pin_timer_q[pin] <= '0;
      end else if (pin_start) begin
        pin_valid_q[pin] <= 1'b1;
        pin_timer_q[pin] <= PIN_LAST;
      end else if (pin_valid_q[pin]) begin
        pin_valid_q[pin] <= (pin_timer_q[pin] != '0);
        pin_timer_q[pin] <= pin_timer_q[pin] - 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (pin_start) begin
        pin_set_q[pin] <= fill_set_i;
        pin_way_q[pin] <= fill_way_i;
      end
    end
  end

  // Keep pinned ways of the victim set out of the choice
  always_comb begin
    pin_exclude_o = '0;
    for (int pin = 0; pin < PIN_COUNT; pin++) begin
      if (pin_valid_q[pin] && (pin_set_q[pin] == mshr_dc_victim_set_i)) begin
        pin_exclude_o[pin_way_q[pin]] = 1'b1;
      end
    end
  end

  // Tell the agent that the snoop's set holds a pinned line
  always_comb begin
    dc_coh_snoop_pinned_o = 1'b0;
    for (int pin = 0; pin < PIN_COUNT; pin++) begin
      dc_coh_snoop_pinned_o |= pin_valid_q[pin] && (pin_set_q[pin] == snoop_set_i);
    end
  end

endmodule
