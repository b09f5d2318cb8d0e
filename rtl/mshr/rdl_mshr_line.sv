// MSHR line operations on the cache

module rdl_mshr_line
  import rdl_pkg::*;
  import rdl_mshr_pkg::*;
#(
    localparam int unsigned HALF_WIDTH = LINE_WIDTH / BEAT_COUNT
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries
    input mshr_phase_e [MSHR_COUNT-1:0] phase_i,
    input line_parts_t [MSHR_COUNT-1:0] entry_line_i,
    input way_index_t [MSHR_COUNT-1:0] way_i,
    input logic [MSHR_COUNT-1:0] entry_reserves_way_i,

    // Fill buffer and free victim entry
    input logic [BEAT_COUNT-1:0] fill_half_valid_i,
    input mshr_id_t fill_owner_i,
    input mesi_e fill_state_i,
    input logic [BEAT_COUNT-1:0][HALF_WIDTH-1:0] fill_data_i,
    input logic victim_free_valid_i,
    input victim_id_t victim_free_id_i,

    // Victim choice
    output set_index_t mshr_dc_victim_set_o,
    output logic [WAY_COUNT-1:0] mshr_dc_victim_exclude_o,
    input logic dc_mshr_victim_valid_i,
    input way_index_t dc_mshr_victim_way_i,
    input mesi_e dc_mshr_victim_state_i,

    // Line operations
    output logic mshr_dc_line_valid_o,
    output dc_line_req_t mshr_dc_line_o,
    input logic dc_mshr_line_ready_i,
    input logic dc_mshr_line_resp_valid_i,
    input logic dc_mshr_line_done_i,

    // Operation offered now
    output line_op_e line_op_o,
    output mshr_id_t line_id_o,
    output way_index_t line_way_o,
    output logic line_dirty_o,
    output logic fill_fire_o,
    output logic upgrade_fire_o,
    output logic evict_fire_o,

    // Operation held or in flight
    output logic line_present_o,
    output logic line_busy_o,
    output line_op_e line_op_held_o,
    output mshr_id_t line_owner_o,
    output way_index_t line_way_held_o,
    output logic line_dirty_held_o,
    output victim_id_t line_victim_o
);

  // Held operation and eviction pointer
  logic line_present_q;
  logic line_busy_q;
  line_op_e line_op_q;
  mshr_id_t line_owner_q;
  way_index_t line_way_q;
  logic line_dirty_q;
  victim_id_t line_victim_q;
  mshr_id_t evict_next_q;

  // Victim query for the next waiting entry
  logic evict_found;
  mshr_id_t evict_id;
  set_index_t evict_set;
  logic [WAY_COUNT-1:0] evict_exclude;

  always_comb begin
    evict_found = 1'b0;
    evict_id = evict_next_q;
    for (int n = MSHR_COUNT - 1; n >= 0; n--) begin
      if (phase_i[evict_next_q+mshr_id_t'(n)] == MSHR_VICTIM) begin
        evict_found = 1'b1;
        evict_id = evict_next_q + mshr_id_t'(n);
      end
    end
  end

  assign evict_set = entry_line_i[evict_id].set;

  always_comb begin
    evict_exclude = '0;
    for (int k = 0; k < MSHR_COUNT; k++) begin
      if (entry_reserves_way_i[k] && (entry_line_i[k].set == evict_set)) begin
        evict_exclude[way_i[k]] = 1'b1;
      end
    end
  end

  assign mshr_dc_victim_set_o = evict_set;
  assign mshr_dc_victim_exclude_o = evict_exclude;

  // Pending upgrade grant
  logic upgrade_found;
  mshr_id_t upgrade_id;

  always_comb begin
    upgrade_found = 1'b0;
    upgrade_id = '0;
    for (int k = MSHR_COUNT - 1; k >= 0; k--) begin
      if (phase_i[k] == MSHR_UPGRADE) begin
        upgrade_found = 1'b1;
        upgrade_id = mshr_id_t'(k);
      end
    end
  end

  // Choose a fill, an upgrade or an eviction, in that order
  logic fill_full;
  logic evict_dirty;
  logic evict_ready;
  logic evict_port;
  logic line_fire;
  logic fill_fire;
  logic upgrade_fire;
  logic evict_fire;
  line_op_e line_op;
  mshr_id_t line_id;
  way_index_t line_way;
  logic line_dirty;

  assign fill_full = &fill_half_valid_i;
  assign evict_dirty = (dc_mshr_victim_state_i == MESI_M);
  assign evict_ready = evict_found && dc_mshr_victim_valid_i && (!evict_dirty || victim_free_valid_i);
  assign evict_port = !line_present_q && !line_busy_q && !fill_full && !upgrade_found;

  always_comb begin
    line_op = LINE_EVICT;
    line_id = evict_id;
    line_way = dc_mshr_victim_way_i;
    line_dirty = evict_dirty;
    if (line_present_q) begin
      line_op = line_op_q;
      line_id = line_owner_q;
      line_way = line_way_q;
      line_dirty = line_dirty_q;
    end else if (fill_full) begin
      line_op = LINE_FILL;
      line_id = fill_owner_i;
      line_way = way_i[fill_owner_i];
      line_dirty = 1'b0;
    end else if (upgrade_found) begin
      line_op = LINE_UPGRADE;
      line_id = upgrade_id;
      line_way = way_i[upgrade_id];
      line_dirty = 1'b0;
    end
  end

  // Offer the request, held unchanged until ready
  always_comb begin
    mshr_dc_line_o = '0;
    mshr_dc_line_o.op = line_op;
    mshr_dc_line_o.set = entry_line_i[line_id].set;
    mshr_dc_line_o.way = line_way;
    mshr_dc_line_o.tag = entry_line_i[line_id].tag;
    unique case (line_op)
      LINE_FILL: begin
        mshr_dc_line_o.state = fill_state_i;
        mshr_dc_line_o.data  = fill_data_i;
      end
      LINE_UPGRADE: mshr_dc_line_o.state = MESI_M;
      default: mshr_dc_line_o.state = MESI_I;
    endcase
  end

  assign mshr_dc_line_valid_o = line_present_q ||
      (!line_busy_q && (fill_full || upgrade_found || evict_ready));
  assign line_fire = mshr_dc_line_valid_o && dc_mshr_line_ready_i;
  assign fill_fire = line_fire && (line_op == LINE_FILL);
  assign upgrade_fire = line_fire && (line_op == LINE_UPGRADE);
  assign evict_fire = line_fire && (line_op == LINE_EVICT);

  // Track the operation offered and in flight
  logic line_finish;

  assign line_finish = line_busy_q &&
      ((line_op_q == LINE_EVICT) ? dc_mshr_line_resp_valid_i : dc_mshr_line_done_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_present_q <= 1'b0;
      line_busy_q <= 1'b0;
      line_op_q <= LINE_EVICT;
      line_owner_q <= '0;
      line_way_q <= '0;
      line_dirty_q <= 1'b0;
      line_victim_q <= '0;
    end else begin
      line_present_q <= mshr_dc_line_valid_o && !dc_mshr_line_ready_i;
      if (line_fire || line_finish) begin
        line_busy_q <= line_fire;
      end
      if (mshr_dc_line_valid_o) begin
        line_op_q <= line_op;
        line_owner_q <= line_id;
        line_way_q <= line_way;
        line_dirty_q <= line_dirty;
        line_victim_q <= victim_free_id_i;
      end
    end
  end

  // Rotate past an entry once it has been tried
  // An eviction that the cache holds off is taken from the line operation register, so the
  // pointer moves past the held owner then. Otherwise the lowest entries after the pointer win
  // every time and an entry further on can wait for ever behind misses to a busy set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_next_q <= '0;
    end else if (evict_fire) begin
      evict_next_q <= line_id + 1'b1;
    end else if (evict_found && evict_port && !evict_ready) begin
      evict_next_q <= evict_id + 1'b1;
    end
  end

  assign line_op_o = line_op;
  assign line_id_o = line_id;
  assign line_way_o = line_way;
  assign line_dirty_o = line_dirty;
  assign fill_fire_o = fill_fire;
  assign upgrade_fire_o = upgrade_fire;
  assign evict_fire_o = evict_fire;
  assign line_present_o = line_present_q;
  assign line_busy_o = line_busy_q;
  assign line_op_held_o = line_op_q;
  assign line_owner_o = line_owner_q;
  assign line_way_held_o = line_way_q;
  assign line_dirty_held_o = line_dirty_q;
  assign line_victim_o = line_victim_q;

endmodule
