// MSHR proof harness

module rdl_mshr_formal
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [PIPE_COUNT-1:0] agu_mshr_req_valid_data_i,
    input mshr_req_t [PIPE_COUNT-1:0] agu_mshr_req_data_i,
    input logic dc_mshr_victim_valid_i,
    input way_index_t dc_mshr_victim_way_i,
    input mesi_e dc_mshr_victim_state_i,
    input logic dc_mshr_line_ready_i,
    input logic dc_mshr_line_resp_valid_i,
    input dc_line_resp_t dc_mshr_line_resp_i,
    input logic dc_mshr_line_done_i,
    input logic coh_mshr_req_ready_i,
    input logic coh_mshr_resp_valid_i,
    input cluster_resp_t coh_mshr_resp_i,
    input logic coh_mshr_grant_ack_ready_i,
    input logic drain_slot_write_i,
    input logic track_pick_i
);

  typedef logic [VICTIM_ID_WIDTH-1:0] victim_id_t;

  typedef struct packed {
    logic valid;
    cache_tag_t tag;
    mesi_e state;
  } slot_copy_t;

  mshr_resp_t [PIPE_COUNT-1:0] mshr_agu_resp_data_o;
  logic [MSHR_COUNT-1:0] mshr_busy_o;
  set_index_t mshr_dc_victim_set_o;
  logic [WAY_COUNT-1:0] mshr_dc_victim_exclude_o;
  logic mshr_dc_line_valid_o;
  dc_line_req_t mshr_dc_line_o;
  logic mshr_coh_req_valid_o;
  cluster_req_t mshr_coh_req_o;
  logic mshr_coh_resp_ready_o;
  logic mshr_coh_grant_ack_valid_o;
  cluster_sresp_t mshr_coh_grant_ack_o;

  rdl_mshr u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .agu_mshr_req_valid_data_i(agu_mshr_req_valid_data_i),
      .agu_mshr_req_data_i(agu_mshr_req_data_i),
      .mshr_agu_resp_data_o(mshr_agu_resp_data_o),
      .mshr_busy_o(mshr_busy_o),
      .mshr_dc_victim_set_o(mshr_dc_victim_set_o),
      .mshr_dc_victim_exclude_o(mshr_dc_victim_exclude_o),
      .dc_mshr_victim_valid_i(dc_mshr_victim_valid_i),
      .dc_mshr_victim_way_i(dc_mshr_victim_way_i),
      .dc_mshr_victim_state_i(dc_mshr_victim_state_i),
      .mshr_dc_line_valid_o(mshr_dc_line_valid_o),
      .mshr_dc_line_o(mshr_dc_line_o),
      .dc_mshr_line_ready_i(dc_mshr_line_ready_i),
      .dc_mshr_line_resp_valid_i(dc_mshr_line_resp_valid_i),
      .dc_mshr_line_resp_i(dc_mshr_line_resp_i),
      .dc_mshr_line_done_i(dc_mshr_line_done_i),
      .mshr_coh_req_valid_o(mshr_coh_req_valid_o),
      .mshr_coh_req_o(mshr_coh_req_o),
      .coh_mshr_req_ready_i(coh_mshr_req_ready_i),
      .coh_mshr_resp_valid_i(coh_mshr_resp_valid_i),
      .coh_mshr_resp_i(coh_mshr_resp_i),
      .mshr_coh_resp_ready_o(mshr_coh_resp_ready_o),
      .mshr_coh_grant_ack_valid_o(mshr_coh_grant_ack_valid_o),
      .mshr_coh_grant_ack_o(mshr_coh_grant_ack_o),
      .coh_mshr_grant_ack_ready_i(coh_mshr_grant_ack_ready_i),
      .dc_mshr_snoop_inv_valid_i(1'b0),
      .dc_mshr_snoop_inv_line_i('0),
      .coh_mshr_snoop_line_i('0),
      .mshr_coh_victim_hit_o(),
      .mshr_top_victim_data_o()
  );

  // Hold reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Pick the watched slot. These registers have no reset and hold their value, so the solver
  // chooses one set and way for the whole run and the proof covers every slot.
  set_index_t slot_set;
  way_index_t slot_way;

  always_ff @(posedge clk_i) begin
    slot_set <= slot_set;
    slot_way <= slot_way;
  end

  // Decode the handshakes
  logic line_taken;
  logic req_fire;
  logic req_get;
  logic resp_fire;
  logic resp_grant;
  logic resp_data;
  victim_id_t resp_victim;

  assign line_taken = mshr_dc_line_valid_o && dc_mshr_line_ready_i;
  assign req_fire = mshr_coh_req_valid_o && coh_mshr_req_ready_i;
  assign req_get = mshr_coh_req_o.op != REQ_PUT_M;
  assign resp_fire = coh_mshr_resp_valid_i && mshr_coh_resp_ready_o;
  assign resp_grant = coh_mshr_resp_i.op != RESP_PUT_ACK;
  assign resp_data = resp_grant && (coh_mshr_resp_i.op != RESP_GRANT_M_CLEAN);
  assign resp_victim = VICTIM_ID_WIDTH'(coh_mshr_resp_i.txn_id - txn_id_t'(TXN_VICTIM_BASE));

  // Follow the watched slot's tag and state
  slot_copy_t slot_q;
  slot_copy_t slot_d;
  slot_copy_t [2:0] slot_seen_q;
  line_addr_t slot_line;
  logic slot_offered;
  logic slot_evict_dirty;

  assign slot_line = {slot_q.tag, slot_set};
  assign slot_offered = mshr_dc_line_valid_o && (mshr_dc_line_o.op == LINE_EVICT) &&
      (mshr_dc_line_o.set == slot_set) && (mshr_dc_line_o.way == slot_way);
  assign slot_evict_dirty = line_taken && slot_offered && slot_q.valid && (slot_q.state == MESI_M);

  always_comb begin
    slot_d = slot_q;
    if (drain_slot_write_i && slot_q.valid && (slot_q.state == MESI_E) && !slot_offered) begin
      slot_d.state = MESI_M;
    end
    if (line_taken && (mshr_dc_line_o.set == slot_set) && (mshr_dc_line_o.way == slot_way)) begin
      unique case (mshr_dc_line_o.op)
        LINE_EVICT: slot_d.valid = 1'b0;
        LINE_FILL: begin
          slot_d.valid = (mshr_dc_line_o.state != MESI_I);
          slot_d.tag   = mshr_dc_line_o.tag;
          slot_d.state = mshr_dc_line_o.state;
        end
        LINE_UPGRADE: slot_d.state = MESI_M;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      slot_seen_q <= '0;
    end else begin
      slot_q <= slot_d;
      slot_seen_q <= {slot_seen_q[1:0], slot_q};
    end
  end

  // Keep the dirty decision of an offered eviction, from the victim answer in its first cycle
  logic offer_held_q;
  logic offer_dirty_q;
  logic offer_dirty;

  assign offer_dirty = offer_held_q ? offer_dirty_q : (dc_mshr_victim_state_i == MESI_M);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_held_q  <= 1'b0;
      offer_dirty_q <= 1'b0;
    end else begin
      offer_held_q  <= mshr_dc_line_valid_o && !dc_mshr_line_ready_i;
      offer_dirty_q <= offer_dirty;
    end
  end

  // Track the line operation in flight
  logic op_open_q;
  line_op_e op_kind_q;
  set_index_t op_set_q;
  logic op_dirty_q;
  logic op_slot_hit_q;
  slot_copy_t op_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_open_q <= 1'b0;
      op_kind_q <= LINE_EVICT;
      op_set_q <= '0;
      op_dirty_q <= 1'b0;
      op_slot_hit_q <= 1'b0;
      op_slot_q <= '0;
    end else if (line_taken) begin
      op_open_q <= 1'b1;
      op_kind_q <= mshr_dc_line_o.op;
      op_set_q <= mshr_dc_line_o.set;
      op_dirty_q <= offer_dirty;
      op_slot_hit_q <= slot_offered;
      op_slot_q <= slot_q;
    end else if (dc_mshr_line_resp_valid_i || dc_mshr_line_done_i) begin
      op_open_q <= 1'b0;
    end
  end

  // Constrain the cache
  always_comb begin
    // Only the operation in flight is answered, once
    assume (!dc_mshr_line_resp_valid_i || (op_open_q && (op_kind_q == LINE_EVICT)));
    assume (!dc_mshr_line_done_i || (op_open_q && (op_kind_q != LINE_EVICT)));

    // The victim is never an excluded way
    assume (!dc_mshr_victim_valid_i || !mshr_dc_victim_exclude_o[dc_mshr_victim_way_i]);

    // The victim answer gives the state held in that way
    if (dc_mshr_victim_valid_i && (mshr_dc_victim_set_o == slot_set) &&
        (dc_mshr_victim_way_i == slot_way)) begin
      assume (dc_mshr_victim_state_i == (slot_q.valid ? slot_q.state : MESI_I));
    end

    // An eviction returns the state of the victim answer, because drains wait for it
    if (dc_mshr_line_resp_valid_i) begin
      assume ((dc_mshr_line_resp_i.state == MESI_M) == op_dirty_q);
    end

    // An eviction returns the tag and state held in its way
    if (dc_mshr_line_resp_valid_i && op_slot_hit_q) begin
      assume (dc_mshr_line_resp_i.state == (op_slot_q.valid ? op_slot_q.state : MESI_I));
      if (op_slot_q.valid) begin
        assume (dc_mshr_line_resp_i.tag == op_slot_q.tag);
      end
    end
  end

  // Constrain the pipes by their tag read two cycles before the request. A fill shows in the
  // slot one cycle before a real tag read sees it, so a miss may also follow the older copy.
  cache_tag_t [PIPE_COUNT-1:0] request_tag;
  logic [PIPE_COUNT-1:0][2:1] request_seen;

  for (genvar p = 0; p < PIPE_COUNT; p++) begin : g_request_seen
    assign request_tag[p] = agu_mshr_req_data_i[p].line_addr[LINE_ADDR_WIDTH-1:SET_INDEX_WIDTH];
    for (genvar h = 1; h < 3; h++) begin : g_history
      assign request_seen[p][h] = slot_seen_q[h].valid && (slot_seen_q[h].tag == request_tag[p]);
    end
  end

  always_comb begin
    for (int p = 0; p < PIPE_COUNT; p++) begin
      if (agu_mshr_req_valid_data_i[p] &&
          (agu_mshr_req_data_i[p].line_addr[SET_INDEX_WIDTH-1:0] == slot_set)) begin
        if (agu_mshr_req_data_i[p].want_m && agu_mshr_req_data_i[p].holds_shared &&
            (agu_mshr_req_data_i[p].shared_way == slot_way)) begin
          // An upgrade names the way that holds the line in S
          assume (request_seen[p][1] && (slot_seen_q[1].state == MESI_S));
        end else begin
          // Any other request finds the line outside this way
          assume (!request_seen[p][1] || !request_seen[p][2]);
        end
      end
    end
  end

  // Track Gets, grant beats and PutM beats in flight
  logic [MSHR_COUNT-1:0] get_open_q;
  logic [MSHR_COUNT-1:0] get_upgrade_q;
  logic grant_half_q;
  txn_id_t grant_txn_q;
  cluster_resp_op_e grant_op_q;
  logic [VICTIM_COUNT-1:0] put_half_q;
  logic [VICTIM_COUNT-1:0] put_wait_q;
  line_addr_t [VICTIM_COUNT-1:0] put_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      get_open_q <= '0;
      get_upgrade_q <= '0;
      grant_half_q <= 1'b0;
      grant_txn_q <= '0;
      grant_op_q <= RESP_GRANT_S;
      put_half_q <= '0;
      put_wait_q <= '0;
      put_line_q <= '0;
    end else begin
      // Record Gets and PutM beats
      if (req_fire && req_get) begin
        get_open_q[mshr_id_t'(mshr_coh_req_o.txn_id)] <= 1'b1;
        get_upgrade_q[mshr_id_t'(mshr_coh_req_o.txn_id)] <=
            (mshr_coh_req_o.op == REQ_GET_M) && mshr_coh_req_o.holds_shared;
      end
      for (int v = 0; v < VICTIM_COUNT; v++) begin
        if (req_fire && !req_get && (mshr_coh_req_o.txn_id == txn_id_t'(TXN_VICTIM_BASE + v))) begin
          put_half_q[v] <= !mshr_coh_req_o.beat;
          put_wait_q[v] <= mshr_coh_req_o.beat;
          put_line_q[v] <= mshr_coh_req_o.line_addr;
        end
      end

      // Close grants and PutAcks
      if (resp_fire && resp_data && !coh_mshr_resp_i.beat) begin
        grant_half_q <= 1'b1;
        grant_txn_q  <= coh_mshr_resp_i.txn_id;
        grant_op_q   <= coh_mshr_resp_i.op;
      end
      if (resp_fire && resp_grant && (!resp_data || coh_mshr_resp_i.beat)) begin
        grant_half_q <= 1'b0;
        get_open_q[mshr_id_t'(coh_mshr_resp_i.txn_id)] <= 1'b0;
      end
      if (resp_fire && !resp_grant) begin
        put_wait_q[resp_victim] <= 1'b0;
      end
    end
  end

  // Constrain the cluster responses
  always_comb begin
    if (coh_mshr_resp_valid_i) begin
      // Responses use defined kinds
      assume (coh_mshr_resp_i.op inside {RESP_GRANT_S, RESP_GRANT_E, RESP_GRANT_M,
                                         RESP_GRANT_M_CLEAN, RESP_PUT_ACK});
      // A grant answers a Get in flight
      if (resp_grant) begin
        assume (coh_mshr_resp_i.txn_id < txn_id_t'(MSHR_COUNT));
        assume (get_open_q[mshr_id_t'(coh_mshr_resp_i.txn_id)]);
      end
      // A clean GrantM answers only an upgrade
      if (coh_mshr_resp_i.op == RESP_GRANT_M_CLEAN) begin
        assume (get_upgrade_q[mshr_id_t'(coh_mshr_resp_i.txn_id)]);
        assume (!grant_half_q);
      end
      // Grant beats come in order and are not interleaved with another grant
      if (resp_data) begin
        assume (coh_mshr_resp_i.beat == grant_half_q);
        if (grant_half_q) begin
          assume (coh_mshr_resp_i.txn_id == grant_txn_q);
          assume (coh_mshr_resp_i.op == grant_op_q);
        end
      end
      // A PutAck answers a complete PutM
      if (!resp_grant) begin
        assume (coh_mshr_resp_i.txn_id >= txn_id_t'(TXN_VICTIM_BASE));
        assume (coh_mshr_resp_i.txn_id < txn_id_t'(TXN_VICTIM_BASE + VICTIM_COUNT));
        assume (put_wait_q[resp_victim]);
      end
    end
  end

  // Follow one dirty eviction of the slot, chosen by the solver, until its PutAck
  logic track_q;
  logic track_away_q;
  line_addr_t track_line_q;
  logic track_start;

  assign track_start = !track_q && !track_away_q && slot_evict_dirty && track_pick_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= 1'b0;
      track_away_q <= 1'b0;
      track_line_q <= '0;
    end else if (track_start) begin
      track_q <= 1'b1;
      track_away_q <= 1'b1;
      track_line_q <= slot_line;
    end else begin
      if (resp_fire && !resp_grant && (put_line_q[resp_victim] == track_line_q)) begin
        track_q <= 1'b0;
      end
      if (line_taken && (mshr_dc_line_o.op == LINE_FILL) &&
          ({mshr_dc_line_o.tag, mshr_dc_line_o.set} == track_line_q)) begin
        track_away_q <= 1'b0;
      end
    end
  end

  // Keep the followed line out of other ways until it is filled again, as a line has one way
  logic track_set_hit;

  assign track_set_hit = (op_set_q == track_line_q[SET_INDEX_WIDTH-1:0]);

  always_comb begin
    if (dc_mshr_line_resp_valid_i && track_away_q && track_set_hit &&
        (dc_mshr_line_resp_i.state != MESI_I)) begin
      assume (dc_mshr_line_resp_i.tag != track_line_q[LINE_ADDR_WIDTH-1:SET_INDEX_WIDTH]);
    end
  end

  // Remember the answers for one cycle
  logic [PIPE_COUNT-1:0] answer_q;
  mshr_id_t [PIPE_COUNT-1:0] answer_id_q;
  line_addr_t [PIPE_COUNT-1:0] answer_line_q;
  logic [PIPE_COUNT-1:0] answer_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_q <= '0;
      answer_id_q <= '0;
      answer_line_q <= '0;
      answer_busy_q <= '0;
    end else begin
      for (int p = 0; p < PIPE_COUNT; p++) begin
        answer_q[p] <= mshr_agu_resp_data_o[p].accepted;
        answer_id_q[p] <= mshr_agu_resp_data_o[p].id;
        answer_line_q[p] <= agu_mshr_req_data_i[p].line_addr;
        answer_busy_q[p] <= mshr_busy_o[mshr_agu_resp_data_o[p].id];
      end
    end
  end

  // Read the entry line addresses
  line_addr_t [MSHR_COUNT-1:0] entry_line;

  for (genvar k = 0; k < MSHR_COUNT; k++) begin : g_entry
    assign entry_line[k] = u_dut.entry_q[k].line_addr;
  end

  // Check that no two busy MSHRs hold one line
  always_comb begin
    if (rst_ni) begin
      for (int i = 0; i < MSHR_COUNT; i++) begin
        for (int j = i + 1; j < MSHR_COUNT; j++) begin
          if (mshr_busy_o[i] && mshr_busy_o[j]) begin
            assert (entry_line[i] != entry_line[j]);
          end
        end
      end
    end
  end

  // Check that an answer names a busy MSHR holding the line, from the next cycle for a new one
  always_comb begin
    if (rst_ni) begin
      for (int p = 0; p < PIPE_COUNT; p++) begin
        if (mshr_agu_resp_data_o[p].accepted) begin
          assert (agu_mshr_req_valid_data_i[p]);
          if (mshr_busy_o[mshr_agu_resp_data_o[p].id]) begin
            assert (entry_line[mshr_agu_resp_data_o[p].id] == agu_mshr_req_data_i[p].line_addr);
          end
        end
        if (answer_q[p] && !answer_busy_q[p]) begin
          assert (mshr_busy_o[answer_id_q[p]]);
          assert (entry_line[answer_id_q[p]] == answer_line_q[p]);
        end
      end
    end
  end

  // Check that no Get leaves for a line whose dirty copy waits for its PutAck
  always_comb begin
    if (rst_ni && req_fire && req_get) begin
      assert (!slot_evict_dirty || (mshr_coh_req_o.line_addr != slot_line));
      assert (!track_q || (mshr_coh_req_o.line_addr != track_line_q));
    end
  end

  // Check that one line operation is in flight at a time
  always_comb begin
    if (rst_ni && op_open_q) begin
      assert (!mshr_dc_line_valid_o);
    end
  end

  // Name the phase encodings. They repeat those of rdl_mshr, whose enums the harness cannot
  // reach by hierarchical name.
  typedef logic [2:0] phase_t;
  typedef logic [1:0] victim_phase_t;

  localparam phase_t PHASE_IDLE = 3'd0;
  localparam phase_t PHASE_VICTIM = 3'd1;
  localparam phase_t PHASE_GET = 3'd2;
  localparam phase_t PHASE_GRANT = 3'd3;
  localparam phase_t PHASE_UPGRADE = 3'd4;
  localparam phase_t PHASE_WRITE = 3'd5;
  localparam phase_t PHASE_SETTLE = 3'd6;
  localparam victim_phase_t VICTIM_FREE = 2'd0;
  localparam victim_phase_t VICTIM_READ = 2'd1;
  localparam victim_phase_t VICTIM_PUT = 2'd2;
  localparam victim_phase_t VICTIM_ACK = 2'd3;

  phase_t [MSHR_COUNT-1:0] phase;
  set_index_t [MSHR_COUNT-1:0] entry_set;
  logic [MSHR_COUNT-1:0] reserves;
  victim_phase_t [VICTIM_COUNT-1:0] victim_phase;
  line_addr_t [VICTIM_COUNT-1:0] victim_line;
  logic [VICTIM_COUNT-1:0] victim_tracked;
  logic fill_full;
  logic slot_em;

  for (genvar k = 0; k < MSHR_COUNT; k++) begin : g_helper_entry
    assign phase[k] = u_dut.phase_q[k];
    assign entry_set[k] = entry_line[k][SET_INDEX_WIDTH-1:0];
    assign reserves[k] = u_dut.entry_reserves_way[k];
  end

  for (genvar v = 0; v < VICTIM_COUNT; v++) begin : g_helper_victim
    assign victim_phase[v] = u_dut.victim_phase_q[v];
    assign victim_line[v] = {u_dut.victim_q[v].tag, u_dut.victim_q[v].set};
    assign victim_tracked[v] =
        ((victim_phase[v] == VICTIM_READ) && op_slot_hit_q &&
         (u_dut.line_victim_q == VICTIM_ID_WIDTH'(v)) &&
         ({op_slot_q.tag, slot_set} == track_line_q)) ||
        (((victim_phase[v] == VICTIM_PUT) || (victim_phase[v] == VICTIM_ACK)) &&
         (victim_line[v] == track_line_q));
  end

  assign fill_full = &u_dut.fill_half_valid_q;
  assign slot_em   = slot_q.valid && ((slot_q.state == MESI_E) || (slot_q.state == MESI_M));

  // Hold the entry phases and counters in range
  always_comb begin
    if (rst_ni) begin
      for (int k = 0; k < MSHR_COUNT; k++) begin
        assert (phase[k] <= PHASE_SETTLE);
        if (phase[k] == PHASE_SETTLE) begin
          assert (u_dut.settle_q[k] <= 2'd2);
          assert ((u_dut.settle_q[k] != 2'd0) || u_dut.ack_pending_q[k]);
          assert (u_dut.ack_pending_q[k] || (u_dut.settle_q[k] == 2'd1));
        end else begin
          assert (!u_dut.ack_pending_q[k]);
        end
        if ((phase[k] != PHASE_IDLE) && u_dut.entry_q[k].holds_shared) begin
          assert (u_dut.entry_q[k].want_m);
          assert (phase[k] != PHASE_VICTIM);
        end
        assert (!get_open_q[k] || (phase[k] == PHASE_GRANT));
        if (phase[k] == PHASE_GRANT) begin
          assert (get_open_q[k] || (fill_full && (u_dut.fill_owner_q == mshr_id_t'(k))));
        end
        if (get_open_q[k]) begin
          assert (get_upgrade_q[k] == (u_dut.entry_q[k].want_m && u_dut.entry_q[k].holds_shared));
        end
      end
      for (int i = 0; i < MSHR_COUNT; i++) begin
        for (int j = i + 1; j < MSHR_COUNT; j++) begin
          if ((phase[i] != PHASE_IDLE) && (phase[j] != PHASE_IDLE)) begin
            assert (entry_line[i] != entry_line[j]);
          end
        end
      end
      if (u_dut.ack_stall_q) begin
        assert (u_dut.ack_pending_q[u_dut.ack_id_q]);
      end
    end
  end

  // Tie the fill buffer to the grant beats
  always_comb begin
    if (rst_ni) begin
      assert (u_dut.fill_half_valid_q != 2'b10);
      if (u_dut.fill_half_valid_q != 2'b00) begin
        assert (phase[u_dut.fill_owner_q] == PHASE_GRANT);
      end
      assert (grant_half_q == (u_dut.fill_half_valid_q == 2'b01));
      if (grant_half_q) begin
        assert (grant_txn_q == txn_id_t'(u_dut.fill_owner_q));
        assert (get_open_q[u_dut.fill_owner_q]);
        assert (grant_op_q inside {RESP_GRANT_S, RESP_GRANT_E, RESP_GRANT_M});
      end
      if (fill_full) begin
        assert (!get_open_q[u_dut.fill_owner_q]);
      end
    end
  end

  // Tie the line operation register to the port record
  always_comb begin
    if (rst_ni) begin
      assert (u_dut.line_busy_q == op_open_q);
      assert (u_dut.line_present_q == offer_held_q);
      assert (u_dut.line_op_q inside {LINE_EVICT, LINE_FILL, LINE_UPGRADE});
      if (u_dut.line_busy_q) begin
        assert (!u_dut.line_present_q);
        assert (u_dut.line_op_q == op_kind_q);
        if (u_dut.line_op_q != LINE_EVICT) begin
          assert (phase[u_dut.line_owner_q] == PHASE_WRITE);
        end else begin
          assert (u_dut.line_dirty_q == op_dirty_q);
        end
      end
      if (u_dut.line_present_q) begin
        unique case (u_dut.line_op_q)
          LINE_FILL: begin
            assert (fill_full);
            assert (u_dut.line_owner_q == u_dut.fill_owner_q);
            assert (u_dut.line_way_q == u_dut.way_q[u_dut.line_owner_q]);
          end
          LINE_UPGRADE: begin
            assert (phase[u_dut.line_owner_q] == PHASE_UPGRADE);
            assert (u_dut.line_way_q == u_dut.way_q[u_dut.line_owner_q]);
          end
          default: begin
            assert (phase[u_dut.line_owner_q] == PHASE_VICTIM);
            assert (u_dut.line_dirty_q == offer_dirty_q);
            if (u_dut.line_dirty_q) begin
              assert (u_dut.victim_free_valid);
            end
            for (int k = 0; k < MSHR_COUNT; k++) begin
              if (reserves[k] && (entry_set[k] == entry_set[u_dut.line_owner_q])) begin
                assert (u_dut.way_q[k] != u_dut.line_way_q);
              end
            end
          end
        endcase
      end
    end
  end

  // Tie the victim entries to the PutM beats
  always_comb begin
    if (rst_ni) begin
      for (int v = 0; v < VICTIM_COUNT; v++) begin
        assert ((victim_phase[v] == VICTIM_READ) ==
                (u_dut.line_busy_q && (u_dut.line_op_q == LINE_EVICT) && u_dut.line_dirty_q &&
                 (u_dut.line_victim_q == VICTIM_ID_WIDTH'(v))));
        assert (put_wait_q[v] == (victim_phase[v] == VICTIM_ACK));
        assert (put_half_q[v] == (u_dut.put_second_q &&
                                  (u_dut.req_victim_q == VICTIM_ID_WIDTH'(v))));
        if (put_half_q[v] || put_wait_q[v]) begin
          assert (put_line_q[v] == victim_line[v]);
        end
        if (victim_phase[v] == VICTIM_READ) begin
          assert (u_dut.victim_q[v].set == op_set_q);
        end
      end
      if (u_dut.put_second_q) begin
        assert (u_dut.req_put_q);
        assert (victim_phase[u_dut.req_victim_q] == VICTIM_PUT);
      end
      if (u_dut.req_stall_q && u_dut.req_put_q) begin
        assert (victim_phase[u_dut.req_victim_q] == VICTIM_PUT);
      end
      if (u_dut.req_stall_q && !u_dut.req_put_q) begin
        assert (phase[u_dut.req_mshr_q] == PHASE_GET);
      end
    end
  end

  // Tie the entries to the watched slot and the followed line
  always_comb begin
    if (rst_ni) begin
      if (op_slot_hit_q) begin
        assert (op_set_q == slot_set);
      end
      if (u_dut.line_present_q && slot_offered) begin
        assert (u_dut.line_dirty_q == (slot_q.valid && (slot_q.state == MESI_M)));
      end
      for (int k = 0; k < MSHR_COUNT; k++) begin
        // A line in E or M has finished its miss
        if (slot_em && (phase[k] != PHASE_IDLE) && (entry_line[k] == slot_line)) begin
          assert ((phase[k] == PHASE_WRITE) || (phase[k] == PHASE_SETTLE));
        end
        // A reserved way holds nothing or the entry's own line
        if (reserves[k] && (entry_set[k] == slot_set) && (u_dut.way_q[k] == slot_way) &&
            slot_q.valid) begin
          assert (slot_line == entry_line[k]);
        end
        // A line in the slot sits in its entry's reserved way, unless it is leaving
        if (reserves[k] && slot_q.valid && (slot_line == entry_line[k])) begin
          assert ((u_dut.way_q[k] == slot_way) ||
                  (!u_dut.entry_q[k].holds_shared && (phase[k] inside {PHASE_GET, PHASE_GRANT}) &&
                   u_dut.line_present_q && slot_offered));
        end
        // Only one entry reserves the slot
        for (int j = k + 1; j < MSHR_COUNT; j++) begin
          if (reserves[k] && reserves[j] && (entry_set[k] == slot_set) &&
              (entry_set[j] == slot_set) && (u_dut.way_q[k] == slot_way)) begin
            assert (u_dut.way_q[j] != slot_way);
          end
        end
        // An upgrade keeps its S copy until its own operation
        if (u_dut.entry_q[k].holds_shared && (entry_set[k] == slot_set) &&
            (u_dut.way_q[k] == slot_way) &&
            (phase[k] inside {PHASE_GET, PHASE_GRANT, PHASE_UPGRADE})) begin
          assert (slot_q.valid);
          assert (slot_q.state == MESI_S);
        end
        // Any other miss finds its line gone, or leaving
        if (!u_dut.entry_q[k].holds_shared && slot_q.valid && (entry_line[k] == slot_line) &&
            (phase[k] inside {PHASE_VICTIM, PHASE_GET, PHASE_GRANT})) begin
          assert (u_dut.line_present_q);
          assert (slot_offered);
        end
      end

      if (track_q) begin
        assert (track_away_q);
        assert (track_line_q[SET_INDEX_WIDTH-1:0] == slot_set);
        assert (|victim_tracked);
        assert (!slot_q.valid || (slot_line != track_line_q));
        if (u_dut.req_stall_q && !u_dut.req_put_q) begin
          assert (entry_line[u_dut.req_mshr_q] != track_line_q);
        end
        for (int k = 0; k < MSHR_COUNT; k++) begin
          if (entry_line[k] == track_line_q) begin
            assert (phase[k] inside {PHASE_IDLE, PHASE_VICTIM, PHASE_GET, PHASE_SETTLE});
          end
        end
      end
    end
  end

  // Check that no more than two entries are allocated in a cycle
  always_comb begin
    if (rst_ni) begin
      assert ($countones(u_dut.request_alloc) <= 2);
    end
  end

  // Name the three-pipe cases: every pipe on one new line, and a third new line refused while an
  // entry is free
  logic three_same_new;
  logic third_refused_free;

  assign three_same_new = (&agu_mshr_req_valid_data_i) &&
      (agu_mshr_req_data_i[1].line_addr == agu_mshr_req_data_i[0].line_addr) &&
      (agu_mshr_req_data_i[2].line_addr == agu_mshr_req_data_i[0].line_addr) &&
      (u_dut.request_alloc == 3'b001);
  assign third_refused_free = (u_dut.request_alloc == 3'b011) && agu_mshr_req_valid_data_i[2] &&
      !mshr_agu_resp_data_o[2].accepted && ($countones(u_dut.entry_free) > 2);

  // Reach two allocations, a merge, an upgrade, the PutM of a followed line and both
  // three-pipe cases
  always_comb begin
    if (rst_ni) begin
      cover ($countones(u_dut.request_alloc) == 2);
      cover (three_same_new && mshr_agu_resp_data_o[2].accepted);
      cover (third_refused_free);
      cover (mshr_agu_resp_data_o[0].accepted && mshr_busy_o[mshr_agu_resp_data_o[0].id]);
      cover (line_taken && (mshr_dc_line_o.op == LINE_UPGRADE));
      cover (track_q && mshr_coh_req_valid_o && !req_get && mshr_coh_req_o.beat);
    end
  end

`ifdef RDL_MSHR_COVER_DEEP
  // Reach a new miss for the followed line while its dirty copy waits for the PutAck
  logic [MSHR_COUNT-1:0] waits_for_track;

  for (genvar k = 0; k < MSHR_COUNT; k++) begin : g_waits
    assign waits_for_track[k] = (phase[k] == PHASE_GET) && (entry_line[k] == track_line_q);
  end

  always_comb begin
    if (rst_ni) begin
      cover (track_q && (|waits_for_track));
    end
  end
`endif

endmodule
