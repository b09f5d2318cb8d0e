// Coherence agent

module rdl_coh
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // MSHR side
    input logic mshr_coh_req_valid_i,
    input cluster_req_t mshr_coh_req_i,
    output logic coh_mshr_req_ready_o,
    output logic coh_mshr_resp_valid_o,
    output cluster_resp_t coh_mshr_resp_o,
    input logic mshr_coh_resp_ready_i,
    input logic mshr_coh_grant_ack_valid_i,
    input cluster_sresp_t mshr_coh_grant_ack_i,
    output logic coh_mshr_grant_ack_ready_o,

    // Victim entries seen by snoops
    output line_addr_t coh_mshr_snoop_line_o,
    input logic [VICTIM_COUNT-1:0] mshr_coh_victim_hit_i,
    input line_data_t [VICTIM_COUNT-1:0] mshr_coh_victim_data_i,

    // Snoop lookups in the cache
    output logic coh_dc_snoop_valid_o,
    output cluster_snoop_t coh_dc_snoop_o,
    input logic dc_coh_snoop_accept_i,
    input logic dc_coh_snoop_pinned_i,
    input logic dc_coh_snoop_result_valid_i,
    input mesi_e dc_coh_snoop_state_i,
    input line_data_t dc_coh_snoop_data_i,
    output logic [BEAT_COUNT-1:0] coh_dc_snoop_data_wait_o,
    input logic dc_coh_line_gone_valid_i,
    input line_addr_t dc_coh_line_gone_i,

    // Reservation for the store buffer
    input logic sb_coh_lr_valid_i,
    input line_addr_t sb_coh_lr_line_i,
    input logic sb_coh_sc_valid_i,
    output logic coh_sb_resv_valid_o,
    output line_addr_t coh_sb_resv_line_o,

    // Cluster side, behind the port buffers. The snoop response register is the port register.
    output logic coh_top_req_valid_o,
    output cluster_req_t coh_top_req_o,
    input logic top_coh_req_ready_i,
    input logic top_coh_resp_valid_i,
    input cluster_resp_t top_coh_resp_i,
    output logic coh_top_resp_ready_o,
    input logic top_coh_snoop_valid_i,
    input cluster_snoop_t top_coh_snoop_i,
    output logic coh_top_snoop_ready_o,
    output logic coh_top_snoop_inv_o,
    output logic coh_top_sresp_valid_o,
    output cluster_sresp_t coh_top_sresp_o,
    input logic top_coh_sresp_ready_i
);

  localparam int unsigned PIN_WAIT_CYCLES = 16;
  localparam int unsigned LR_WAIT_CYCLES = 64;
  localparam int unsigned PIN_WAIT_WIDTH = $clog2(PIN_WAIT_CYCLES + 1);
  localparam int unsigned LR_WAIT_WIDTH = $clog2(LR_WAIT_CYCLES + 1);

  typedef enum logic [1:0] {
    SNOOP_IDLE   = 2'd0,
    SNOOP_LOOKUP = 2'd1,
    SNOOP_FIRST  = 2'd2,
    SNOOP_SECOND = 2'd3
  } snoop_phase_e;

  snoop_phase_e phase_q;
  logic state_m_q;
  logic [VICTIM_COUNT-1:0] victim_hit_q;
  logic with_data;
  logic [BEAT_COUNT-1:0] data_wait_q;
  logic [PIN_WAIT_WIDTH-1:0] pin_wait_q;
  logic [LR_WAIT_WIDTH-1:0] lr_wait_q;

  logic sresp_valid_q;
  cluster_sresp_t sresp_q;
  logic sresp_free;
  logic sresp_load;
  cluster_sresp_t sresp_next;
  logic grant_ack_ready;
  logic grant_ack_load;
  logic beat_load;
  logic beat_index;
  logic [BEAT_WIDTH-1:0] beat_data;

  logic resv_valid;
  line_addr_t resv_line;
  logic resv_hold;
  logic pin_hold;
  logic lr_hold;
  logic snoop_done;

  // Requests
  assign coh_top_req_valid_o = mshr_coh_req_valid_i;
  assign coh_top_req_o = mshr_coh_req_i;
  assign coh_mshr_req_ready_o = top_coh_req_ready_i;

  // Responses
  assign coh_mshr_resp_valid_o = top_coh_resp_valid_i;
  assign coh_mshr_resp_o = top_coh_resp_i;
  assign coh_top_resp_ready_o = mshr_coh_resp_ready_i;

  // Reservation
  rdl_coh_resv #(
      .HOLD_CYCLES(LR_WAIT_CYCLES)
  ) u_resv (
      .clk_i,
      .rst_ni,
      .sb_coh_lr_valid_i,
      .sb_coh_lr_line_i,
      .sb_coh_sc_valid_i,
      .line_gone_valid_i(dc_coh_line_gone_valid_i),
      .line_gone_i(dc_coh_line_gone_i),
      .resv_valid_o(resv_valid),
      .resv_line_o(resv_line),
      .resv_hold_o(resv_hold)
  );

  assign coh_sb_resv_valid_o = resv_valid;
  assign coh_sb_resv_line_o = resv_line;

  // Hold the snoop at the head, each kind of hold for a bounded number of cycles in all
  assign pin_hold = dc_coh_snoop_pinned_i && (pin_wait_q != PIN_WAIT_WIDTH'(PIN_WAIT_CYCLES));
  assign lr_hold = resv_hold && (resv_line == top_coh_snoop_i.line_addr) &&
      (lr_wait_q != LR_WAIT_WIDTH'(LR_WAIT_CYCLES));

  // Start the lookup of the head snoop
  assign coh_dc_snoop_valid_o = top_coh_snoop_valid_i && (phase_q == SNOOP_IDLE) && !pin_hold &&
      !lr_hold;
  assign coh_dc_snoop_o = top_coh_snoop_i;
  assign coh_mshr_snoop_line_o = top_coh_snoop_i.line_addr;

  // Count the cycles each hold has cost the head snoop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_wait_q <= '0;
      lr_wait_q  <= '0;
    end else if (snoop_done) begin
      pin_wait_q <= '0;
      lr_wait_q  <= '0;
    end else if (top_coh_snoop_valid_i && (phase_q == SNOOP_IDLE)) begin
      if (pin_hold) begin
        pin_wait_q <= pin_wait_q + 1'b1;
      end
      if (lr_hold) begin
        lr_wait_q <= lr_wait_q + 1'b1;
      end
    end
  end

  // Load the response register when it is empty or being taken
  // Beat 0 or the SnpAck is loaded in the cycle after the lookup result, beat 1 when beat 0
  // is taken. A GrantAck enters only while no snoop response is due, and only into an empty
  // register, so the L2's ready does not reach into the MSHRs.
  assign with_data = state_m_q || (|victim_hit_q);
  assign sresp_free = !sresp_valid_q || top_coh_sresp_ready_i;
  assign beat_load = sresp_free && ((phase_q == SNOOP_FIRST) || (phase_q == SNOOP_SECOND));
  assign beat_index = (phase_q == SNOOP_SECOND);
  assign snoop_done = beat_load && (beat_index || !with_data);
  assign grant_ack_ready = !sresp_valid_q && ((phase_q == SNOOP_IDLE) || (phase_q == SNOOP_LOOKUP));
  assign grant_ack_load = mshr_coh_grant_ack_valid_i && grant_ack_ready;
  assign sresp_load = beat_load || grant_ack_load;

  // Take the beat from the bank outputs or from the victim entry
  always_comb begin
    beat_data = '0;
    if (state_m_q) begin
      beat_data = dc_coh_snoop_data_i[beat_index*BEAT_WIDTH+:BEAT_WIDTH];
    end
    for (int v = 0; v < VICTIM_COUNT; v++) begin
      if (victim_hit_q[v]) begin
        beat_data = mshr_coh_victim_data_i[v][beat_index*BEAT_WIDTH+:BEAT_WIDTH];
      end
    end
  end

  always_comb begin
    sresp_next = mshr_coh_grant_ack_i;
    if (beat_load) begin
      sresp_next = '0;
      sresp_next.op = with_data ? SRESP_SNOOP_ACK_DATA : SRESP_SNOOP_ACK;
      sresp_next.line_addr = top_coh_snoop_i.line_addr;
      sresp_next.beat = beat_index;
      sresp_next.data = with_data ? beat_data : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sresp_valid_q <= 1'b0;
    end else if (sresp_load) begin
      sresp_valid_q <= 1'b1;
    end else if (top_coh_sresp_ready_i) begin
      sresp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sresp_load) begin
      sresp_q <= sresp_next;
    end
  end

  assign coh_top_sresp_valid_o = sresp_valid_q;
  assign coh_top_sresp_o = sresp_q;
  assign coh_mshr_grant_ack_ready_o = grant_ack_ready;
  assign coh_top_snoop_ready_o = snoop_done;

  // Tell the request port that a SNOOP_INV is in the cache, from its slot to its result
  assign coh_top_snoop_inv_o = (phase_q == SNOOP_LOOKUP) && (top_coh_snoop_i.op == SNOOP_INV);

  // Snoop phases
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= SNOOP_IDLE;
    end else begin
      unique case (phase_q)
        SNOOP_IDLE: begin
          if (coh_dc_snoop_valid_o && dc_coh_snoop_accept_i) begin
            phase_q <= SNOOP_LOOKUP;
          end
        end
        SNOOP_LOOKUP: begin
          if (dc_coh_snoop_result_valid_i) begin
            phase_q <= SNOOP_FIRST;
          end
        end
        SNOOP_FIRST: begin
          if (beat_load) begin
            phase_q <= with_data ? SNOOP_SECOND : SNOOP_IDLE;
          end
        end
        default: begin
          if (beat_load) begin
            phase_q <= SNOOP_IDLE;
          end
        end
      endcase
    end
  end

  // Keep the outcome of the lookup
  always_ff @(posedge clk_i) begin
    if ((phase_q == SNOOP_LOOKUP) && dc_coh_snoop_result_valid_i) begin
      state_m_q <= (dc_coh_snoop_state_i == MESI_M);
      victim_hit_q <= mshr_coh_victim_hit_i;
    end
  end

  // Tell the cache which beats of its banks are still to be taken, so it keeps them idle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_wait_q <= '0;
    end else if ((phase_q == SNOOP_LOOKUP) && dc_coh_snoop_result_valid_i) begin
      data_wait_q <= {BEAT_COUNT{dc_coh_snoop_state_i == MESI_M}};
    end else if (beat_load) begin
      data_wait_q[beat_index] <= 1'b0;
    end
  end

  assign coh_dc_snoop_data_wait_o = data_wait_q;

endmodule
