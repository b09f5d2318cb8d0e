// MSHR victim write-back buffer

module rdl_mshr_victim
  import rdl_pkg::*;
  import rdl_mshr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Dirty eviction offered to the cache
    input logic evict_fire_i,
    input logic line_dirty_i,
    input set_index_t evict_set_i,

    // Evicted line returned by the cache
    input logic capture_valid_i,
    input victim_id_t capture_id_i,
    input dc_line_resp_t dc_mshr_line_resp_i,

    // PutM sent and acknowledged
    input logic put_done_i,
    input victim_id_t put_done_id_i,
    input logic put_ack_i,
    input victim_id_t put_ack_id_i,

    // Entry state
    output victim_phase_e [VICTIM_COUNT-1:0] victim_phase_o,
    output victim_entry_t [VICTIM_COUNT-1:0] victim_o,
    output logic victim_free_valid_o,
    output victim_id_t victim_free_id_o,
    output logic put_found_o,
    output victim_id_t put_id_o,

    // Snoops
    input line_addr_t coh_mshr_snoop_line_i,
    output logic [VICTIM_COUNT-1:0] mshr_coh_victim_hit_o,
    output line_data_t [VICTIM_COUNT-1:0] mshr_top_victim_data_o
);

  victim_phase_e [VICTIM_COUNT-1:0] victim_phase_q;
  victim_entry_t [VICTIM_COUNT-1:0] victim_q;

  // Lowest entry in one phase
  typedef struct packed {
    logic found;
    victim_id_t id;
  } victim_pick_t;

  function automatic victim_pick_t lowest_in_phase(victim_phase_e [VICTIM_COUNT-1:0] phases,
                                                   victim_phase_e phase);
    victim_pick_t pick;
    pick = '0;
    for (int v = VICTIM_COUNT - 1; v >= 0; v--) begin
      if (phases[v] == phase) begin
        pick = '{found: 1'b1, id: victim_id_t'(v)};
      end
    end
    return pick;
  endfunction

  // Pick a free entry and the next PutM
  victim_pick_t free_pick;
  victim_pick_t put_pick;
  logic victim_free_valid;
  victim_id_t victim_free_id;
  logic put_found;
  victim_id_t put_id;

  assign free_pick = lowest_in_phase(victim_phase_q, VICTIM_FREE);
  assign put_pick = lowest_in_phase(victim_phase_q, VICTIM_PUT);
  assign victim_free_valid = free_pick.found;
  assign victim_free_id = free_pick.id;
  assign put_found = put_pick.found;
  assign put_id = put_pick.id;

  // Victim entries
  for (genvar v = 0; v < VICTIM_COUNT; v++) begin : g_victim
    logic claim;
    logic capture;
    logic put_done;
    logic put_ack;

    assign claim = evict_fire_i && line_dirty_i && (victim_free_id == victim_id_t'(v));
    assign capture = capture_valid_i && (capture_id_i == victim_id_t'(v));
    assign put_done = put_done_i && (put_done_id_i == victim_id_t'(v));
    assign put_ack = put_ack_i && (put_ack_id_i == victim_id_t'(v));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        victim_phase_q[v] <= VICTIM_FREE;
      end else if (claim) begin
        victim_phase_q[v] <= VICTIM_READ;
      end else if (capture && (dc_mshr_line_resp_i.state == MESI_M)) begin
        victim_phase_q[v] <= VICTIM_PUT;
      end else if (capture) begin
        victim_phase_q[v] <= VICTIM_FREE;
      end else if (put_done) begin
        victim_phase_q[v] <= VICTIM_ACK;
      end else if (put_ack) begin
        victim_phase_q[v] <= VICTIM_FREE;
      end
    end

    always_ff @(posedge clk_i) begin
      if (claim) begin
        victim_q[v].set <= evict_set_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (capture) begin
        victim_q[v].tag  <= dc_mshr_line_resp_i.tag;
        victim_q[v].data <= dc_mshr_line_resp_i.data;
      end
    end
  end

  // A snoop finds a victim once its tag is captured, up to the PutAck
  for (genvar v = 0; v < VICTIM_COUNT; v++) begin : g_victim_data
    assign mshr_top_victim_data_o[v] = victim_q[v].data;
    assign mshr_coh_victim_hit_o[v] = ((victim_phase_q[v] == VICTIM_PUT) ||
        (victim_phase_q[v] == VICTIM_ACK)) &&
        ({victim_q[v].tag, victim_q[v].set} == coh_mshr_snoop_line_i);
  end

  assign victim_phase_o = victim_phase_q;
  assign victim_o = victim_q;
  assign victim_free_valid_o = victim_free_valid;
  assign victim_free_id_o = victim_free_id;
  assign put_found_o = put_found;
  assign put_id_o = put_id;

endmodule
