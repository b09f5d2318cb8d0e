// Store buffer drain pipeline

module rdl_dc_drain
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Start offered by the store buffer
    input logic start_valid_i,
    input dc_drain_start_t start_i,
    output logic start_ready_o,
    output logic start_fire_o,

    // Cache activity that keeps a drain from starting
    input logic snoop_taken_i,
    input logic snoop_waiting_i,
    input logic line_waiting_i,
    input logic line_busy_i,
    input logic state_write_busy_i,

    // Read stage
    output logic read_valid_o,
    output logic read_reserve_o,
    output set_index_t read_set_o,
    output way_index_t read_way_o,
    output logic [BANK_COUNT-1:0] read_full_banks_o,
    output logic [BANK_COUNT-1:0] read_partial_banks_o,
    input logic read_grant_i,

    // Write stage
    output logic write_valid_o,
    output set_index_t write_set_o,
    output way_index_t write_way_o,
    output logic [BANK_COUNT-1:0] write_banks_o
);

  localparam int unsigned WAIT_LIMIT = 8;
  localparam int unsigned WAIT_WIDTH = $clog2(WAIT_LIMIT + 1);
  localparam int unsigned SNOOP_WAIT_LIMIT = 3;

  logic read_valid_q;
  logic read_reserve_q;
  set_index_t read_set_q;
  way_index_t read_way_q;
  logic [BANK_COUNT-1:0] read_full_q;
  logic [BANK_COUNT-1:0] read_partial_q;
  logic [WAIT_WIDTH-1:0] read_wait_q;
  logic write_valid_q;
  set_index_t write_set_q;
  way_index_t write_way_q;
  logic [BANK_COUNT-1:0] write_banks_q;
  logic [1:0] snoop_wait_q;
  logic snoop_overdue;

  // Count how long the oldest snoop has waited to be taken
  // Cycles in which an earlier snoop holds the slot do not count, so drains still start between
  // snoops that arrive back to back.
  assign snoop_overdue = (snoop_wait_q == 2'(SNOOP_WAIT_LIMIT));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_wait_q <= '0;
    end else if (!snoop_waiting_i) begin
      snoop_wait_q <= '0;
    end else if (!snoop_overdue && !snoop_taken_i) begin
      snoop_wait_q <= snoop_wait_q + 1'b1;
    end
  end

  // Start when the state port is free and the read stage moves on
  // A fresh start follows the head's own lookup, and the slots stay closed for it, so waiting
  // snoops and line operations do not hold it back.
  assign start_ready_o = !snoop_taken_i && !line_busy_i && !state_write_busy_i
      && (!read_valid_q || read_grant_i)
      && (start_i.fresh || (!line_waiting_i && !snoop_overdue));
  assign start_fire_o = start_valid_i && start_ready_o;

  // Reserve the banks when the store buffer asks, when the slot is wanted or after a long wait
  assign read_valid_o = read_valid_q;
  assign read_reserve_o = read_reserve_q || snoop_waiting_i || line_waiting_i
      || (read_wait_q == WAIT_WIDTH'(WAIT_LIMIT));
  assign read_set_o = read_set_q;
  assign read_way_o = read_way_q;
  assign read_full_banks_o = read_full_q;
  assign read_partial_banks_o = read_partial_q;

  // Advance the stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q  <= 1'b0;
      read_wait_q   <= '0;
      write_valid_q <= 1'b0;
    end else begin
      if (start_fire_o) begin
        read_valid_q <= 1'b1;
      end else if (read_grant_i) begin
        read_valid_q <= 1'b0;
      end
      if (start_fire_o || read_grant_i) begin
        read_wait_q <= '0;
      end else if (read_valid_q && (read_wait_q != WAIT_WIDTH'(WAIT_LIMIT))) begin
        read_wait_q <= read_wait_q + 1'b1;
      end
      write_valid_q <= read_valid_q && read_grant_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_fire_o) begin
      read_reserve_q <= start_i.reserve;
      read_set_q     <= start_i.set;
      read_way_q     <= start_i.way;
      read_full_q    <= start_i.full_banks;
      read_partial_q <= start_i.partial_banks;
    end
    if (read_valid_q && read_grant_i) begin
      write_set_q   <= read_set_q;
      write_way_q   <= read_way_q;
      write_banks_q <= read_partial_q;
    end
  end

  assign write_valid_o = write_valid_q;
  assign write_set_o   = write_set_q;
  assign write_way_o   = write_way_q;
  assign write_banks_o = write_banks_q;

endmodule
