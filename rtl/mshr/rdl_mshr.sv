// Miss status holding registers

module rdl_mshr
  import rdl_pkg::*;
  import rdl_mshr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Miss requests, DATA stage
    input logic [PIPE_COUNT-1:0] agu_mshr_req_valid_data_i,
    input mshr_req_t [PIPE_COUNT-1:0] agu_mshr_req_data_i,
    output mshr_resp_t [PIPE_COUNT-1:0] mshr_agu_resp_data_o,
    output logic [MSHR_COUNT-1:0] mshr_busy_o,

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
    input dc_line_resp_t dc_mshr_line_resp_i,
    input logic dc_mshr_line_done_i,

    // Cluster messages through the coherence agent
    output logic mshr_coh_req_valid_o,
    output cluster_req_t mshr_coh_req_o,
    input logic coh_mshr_req_ready_i,
    input logic coh_mshr_resp_valid_i,
    input cluster_resp_t coh_mshr_resp_i,
    output logic mshr_coh_resp_ready_o,
    output logic mshr_coh_grant_ack_valid_o,
    output cluster_sresp_t mshr_coh_grant_ack_o,
    input logic coh_mshr_grant_ack_ready_i,

    // Snoops
    input logic dc_mshr_snoop_inv_valid_i,
    input line_addr_t dc_mshr_snoop_inv_line_i,
    input line_addr_t coh_mshr_snoop_line_i,
    output logic [VICTIM_COUNT-1:0] mshr_coh_victim_hit_o,

    // Victim lines for the request port skid and snoop answers
    output line_data_t [VICTIM_COUNT-1:0] mshr_top_victim_data_o
);

  localparam int unsigned SETTLE_WIDTH = 2;
  localparam logic [SETTLE_WIDTH-1:0] SETTLE_LAST = 2'd2;
  localparam int unsigned HALF_WIDTH = LINE_WIDTH / BEAT_COUNT;
  localparam int unsigned EVICT_HISTORY = 2;

  // Entry state
  mshr_phase_e [MSHR_COUNT-1:0] phase_q;
  logic [MSHR_COUNT-1:0][SETTLE_WIDTH-1:0] settle_q;
  logic [MSHR_COUNT-1:0] ack_pending_q;
  mshr_entry_t [MSHR_COUNT-1:0] entry_q;
  way_index_t [MSHR_COUNT-1:0] way_q;

  // Victim and fill buffer registers, read from their own modules
  victim_phase_e [VICTIM_COUNT-1:0] victim_phase_q;
  victim_entry_t [VICTIM_COUNT-1:0] victim_q;

  logic [BEAT_COUNT-1:0] fill_half_valid_q;
  mshr_id_t fill_owner_q;
  mesi_e fill_state_q;
  logic [BEAT_COUNT-1:0][HALF_WIDTH-1:0] fill_data_q;

  // Line operation held or in flight, from its own module
  // The held flag is read only by the checker and the proof.
  // verilator lint_off UNUSEDSIGNAL
  logic line_present_q;
  // verilator lint_on UNUSEDSIGNAL
  logic line_busy_q;
  line_op_e line_op_q;
  mshr_id_t line_owner_q;
  way_index_t line_way_q;
  logic line_dirty_q;
  victim_id_t line_victim_q;

  logic [EVICT_HISTORY-1:0] evict_history_q;
  mshr_id_t get_next_q;
  logic req_stall_q;
  logic req_put_q;
  mshr_id_t req_mshr_q;
  victim_id_t req_victim_q;
  logic put_second_q;
  logic ack_stall_q;
  mshr_id_t ack_id_q;

  // Entry status
  logic [MSHR_COUNT-1:0] entry_free;
  logic [MSHR_COUNT-1:0] entry_busy;
  logic [MSHR_COUNT-1:0] entry_settled;
  logic [MSHR_COUNT-1:0] entry_reserves_way;

  for (genvar k = 0; k < MSHR_COUNT; k++) begin : g_status
    assign entry_free[k] = (phase_q[k] == MSHR_IDLE);
    assign entry_settled[k] = (phase_q[k] == MSHR_SETTLE) && (settle_q[k] == SETTLE_LAST);
    assign entry_busy[k] = !entry_free[k] && !entry_settled[k];
    assign entry_reserves_way[k] = (phase_q[k] == MSHR_GET) || (phase_q[k] == MSHR_GRANT) ||
        (phase_q[k] == MSHR_UPGRADE) || (phase_q[k] == MSHR_WRITE);
  end

  assign mshr_busy_o = entry_busy;

  // Line match per pipe
  line_parts_t [PIPE_COUNT-1:0] request_line;

  for (genvar p = 0; p < PIPE_COUNT; p++) begin : g_request_line
    assign request_line[p] = agu_mshr_req_data_i[p].line_addr;
  end

  // Allocate or merge the miss of each pipe
  logic [PIPE_COUNT-1:0] request_alloc;
  mshr_id_t [PIPE_COUNT-1:0] alloc_id;
  line_parts_t [MSHR_COUNT-1:0] entry_line;

  for (genvar k = 0; k < MSHR_COUNT; k++) begin : g_entry_line
    assign entry_line[k] = entry_q[k].line_addr;
  end

  rdl_mshr_alloc u_alloc (
      .agu_mshr_req_valid_data_i,
      .agu_mshr_req_data_i,
      .mshr_agu_resp_data_o,
      .entry_free_i(entry_free),
      .entry_busy_i(entry_busy),
      .entry_settled_i(entry_settled),
      .entry_line_i(entry_line),
      .request_alloc_o(request_alloc),
      .alloc_id_o(alloc_id)
  );

  // Choose and track the line operations on the cache
  logic victim_free_valid;
  victim_id_t victim_free_id;
  line_op_e line_op;
  mshr_id_t line_id;
  way_index_t line_way;
  logic line_dirty;
  logic fill_fire;
  logic upgrade_fire;
  logic evict_fire;

  rdl_mshr_line u_line (
      .clk_i,
      .rst_ni,
      .phase_i(phase_q),
      .entry_line_i(entry_line),
      .way_i(way_q),
      .entry_reserves_way_i(entry_reserves_way),
      .fill_half_valid_i(fill_half_valid_q),
      .fill_owner_i(fill_owner_q),
      .fill_state_i(fill_state_q),
      .fill_data_i(fill_data_q),
      .victim_free_valid_i(victim_free_valid),
      .victim_free_id_i(victim_free_id),
      .mshr_dc_victim_set_o,
      .mshr_dc_victim_exclude_o,
      .dc_mshr_victim_valid_i,
      .dc_mshr_victim_way_i,
      .dc_mshr_victim_state_i,
      .mshr_dc_line_valid_o,
      .mshr_dc_line_o,
      .dc_mshr_line_ready_i,
      .dc_mshr_line_resp_valid_i,
      .dc_mshr_line_done_i,
      .line_op_o(line_op),
      .line_id_o(line_id),
      .line_way_o(line_way),
      .line_dirty_o(line_dirty),
      .fill_fire_o(fill_fire),
      .upgrade_fire_o(upgrade_fire),
      .evict_fire_o(evict_fire),
      .line_present_o(line_present_q),
      .line_busy_o(line_busy_q),
      .line_op_held_o(line_op_q),
      .line_owner_o(line_owner_q),
      .line_way_held_o(line_way_q),
      .line_dirty_held_o(line_dirty_q),
      .line_victim_o(line_victim_q)
  );

  // Remember recent evictions
  // Only the cycles are kept. No line operation is offered in the cycle after a fire, so the
  // held owner and way still name the evicted line in both cycles the history covers.
  logic request_stale;
  logic [PIPE_COUNT-1:0] request_upgrade;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_history_q <= '0;
    end else begin
      evict_history_q <= {evict_history_q[0], evict_fire};
    end
  end

  // Drop the S copy claim of an upgrade whose way is offered for eviction or was evicted in
  // the last two cycles, or whose line a snoop invalidates now, because the pipe read its tags
  // before the line left.
  always_comb begin
    request_stale   = 1'b0;
    request_upgrade = '0;
    for (int p = 0; p < PIPE_COUNT; p++) begin
      request_stale = mshr_dc_line_valid_o && (line_op == LINE_EVICT) &&
          (entry_q[line_id].line_addr.set == request_line[p].set) &&
          (line_way == agu_mshr_req_data_i[p].shared_way);
      request_stale = request_stale || ((|evict_history_q) &&
          (entry_q[line_owner_q].line_addr.set == request_line[p].set) &&
          (line_way_q == agu_mshr_req_data_i[p].shared_way));
      request_stale = request_stale || (dc_mshr_snoop_inv_valid_i &&
          (dc_mshr_snoop_inv_line_i == agu_mshr_req_data_i[p].line_addr));
      request_upgrade[p] = agu_mshr_req_data_i[p].want_m && agu_mshr_req_data_i[p].holds_shared &&
          !request_stale;
    end
  end

  // Hold a Get whose line waits in a victim entry
  logic [MSHR_COUNT-1:0] get_held;

  always_comb begin
    get_held = '0;
    for (int k = 0; k < MSHR_COUNT; k++) begin
      for (int v = 0; v < VICTIM_COUNT; v++) begin
        if (victim_phase_q[v] == VICTIM_READ) begin
          get_held[k] = get_held[k] || (victim_q[v].set == entry_q[k].line_addr.set);
        end else if (victim_phase_q[v] != VICTIM_FREE) begin
          get_held[k] = get_held[k] || ({victim_q[v].tag, victim_q[v].set} == entry_q[k].line_addr);
        end
      end
    end
  end

  // Pick the next Get
  logic get_found;
  mshr_id_t get_id;

  always_comb begin
    get_found = 1'b0;
    get_id = get_next_q;
    for (int n = MSHR_COUNT - 1; n >= 0; n--) begin
      if ((phase_q[get_next_q+mshr_id_t'(n)] == MSHR_GET) && !get_held[get_next_q+mshr_id_t'(n)]) begin
        get_found = 1'b1;
        get_id = get_next_q + mshr_id_t'(n);
      end
    end
  end

  // Pick the next PutM
  logic put_found;
  victim_id_t put_id;

  // Drive the request channel
  // A stalled request is presented again, only losing holds_shared to a SNOOP_INV of its line.
  // Its Get is not re-checked against the victims, because a line with an MSHR is never a victim.
  logic req_put;
  mshr_id_t req_mshr;
  victim_id_t req_victim;
  logic req_fire;

  always_comb begin
    req_put = 1'b0;
    req_mshr = get_id;
    req_victim = put_id;
    if (put_second_q || req_stall_q) begin
      req_put = req_put_q;
      req_mshr = req_mshr_q;
      req_victim = req_victim_q;
    end else if (put_found) begin
      req_put = 1'b1;
    end
  end

  assign mshr_coh_req_valid_o = put_second_q || req_stall_q || put_found || get_found;
  assign req_fire = mshr_coh_req_valid_o && coh_mshr_req_ready_i;

  always_comb begin
    mshr_coh_req_o = '0;
    if (req_put) begin
      mshr_coh_req_o.op = REQ_PUT_M;
      mshr_coh_req_o.txn_id = txn_id_t'(TXN_VICTIM_BASE) + txn_id_t'(req_victim);
      mshr_coh_req_o.line_addr = {victim_q[req_victim].tag, victim_q[req_victim].set};
      mshr_coh_req_o.beat = put_second_q;
      mshr_coh_req_o.data = put_second_q ? victim_q[req_victim].data[LINE_WIDTH-1:HALF_WIDTH] :
          victim_q[req_victim].data[HALF_WIDTH-1:0];
    end else begin
      mshr_coh_req_o.op = entry_q[req_mshr].want_m ? REQ_GET_M : REQ_GET_S;
      mshr_coh_req_o.holds_shared = entry_q[req_mshr].holds_shared;
      mshr_coh_req_o.txn_id = txn_id_t'(req_mshr);
      mshr_coh_req_o.line_addr = entry_q[req_mshr].line_addr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_stall_q <= 1'b0;
      req_put_q <= 1'b0;
      req_mshr_q <= '0;
      req_victim_q <= '0;
      put_second_q <= 1'b0;
      get_next_q <= '0;
    end else begin
      req_stall_q <= mshr_coh_req_valid_o && !coh_mshr_req_ready_i;
      if (mshr_coh_req_valid_o) begin
        req_put_q <= req_put;
        req_mshr_q <= req_mshr;
        req_victim_q <= req_victim;
      end
      if (req_fire && req_put) begin
        put_second_q <= !put_second_q;
      end
      if (req_fire && !req_put) begin
        get_next_q <= req_mshr + 1'b1;
      end
    end
  end

  // Accept responses
  logic resp_fire;
  logic resp_put_ack;
  logic resp_clean;
  logic resp_data;
  mshr_id_t resp_mshr;
  victim_id_t resp_victim;

  assign resp_put_ack = (coh_mshr_resp_i.op == RESP_PUT_ACK);
  assign resp_clean = (coh_mshr_resp_i.op == RESP_GRANT_M_CLEAN);
  assign resp_data = !resp_put_ack && !resp_clean;
  assign resp_mshr = mshr_id_t'(coh_mshr_resp_i.txn_id);
  assign resp_victim = victim_id_t'(coh_mshr_resp_i.txn_id - txn_id_t'(TXN_VICTIM_BASE));
  assign mshr_coh_resp_ready_o = !resp_data || !fill_half_valid_q[coh_mshr_resp_i.beat];
  assign resp_fire = coh_mshr_resp_valid_i && mshr_coh_resp_ready_o;

  // Fill buffer
  rdl_mshr_fill u_fill (
      .clk_i,
      .rst_ni,
      .beat_valid_i(resp_fire && resp_data),
      .beat_i(coh_mshr_resp_i.beat),
      .beat_op_i(coh_mshr_resp_i.op),
      .beat_owner_i(resp_mshr),
      .beat_data_i(coh_mshr_resp_i.data),
      .fill_fire_i(fill_fire),
      .fill_half_valid_o(fill_half_valid_q),
      .fill_owner_o(fill_owner_q),
      .fill_state_o(fill_state_q),
      .fill_data_o(fill_data_q)
  );

  // Pick the next GrantAck
  logic ack_found;
  mshr_id_t ack_id;
  logic ack_fire;

  always_comb begin
    ack_found = 1'b0;
    ack_id = '0;
    for (int k = MSHR_COUNT - 1; k >= 0; k--) begin
      if (ack_pending_q[k]) begin
        ack_found = 1'b1;
        ack_id = mshr_id_t'(k);
      end
    end
    if (ack_stall_q) begin
      ack_id = ack_id_q;
    end
  end

  assign mshr_coh_grant_ack_valid_o = ack_stall_q || ack_found;
  assign ack_fire = mshr_coh_grant_ack_valid_o && coh_mshr_grant_ack_ready_i;

  always_comb begin
    mshr_coh_grant_ack_o = '0;
    mshr_coh_grant_ack_o.op = SRESP_GRANT_ACK;
    mshr_coh_grant_ack_o.txn_id = txn_id_t'(ack_id);
    mshr_coh_grant_ack_o.line_addr = entry_q[ack_id].line_addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_stall_q <= 1'b0;
      ack_id_q <= '0;
    end else begin
      ack_stall_q <= mshr_coh_grant_ack_valid_o && !coh_mshr_grant_ack_ready_i;
      if (mshr_coh_grant_ack_valid_o) begin
        ack_id_q <= ack_id;
      end
    end
  end

  // Entry phases
  for (genvar k = 0; k < MSHR_COUNT; k++) begin : g_entry
    logic [PIPE_COUNT-1:0] alloc_pipe;
    logic alloc;
    logic done;
    line_addr_t alloc_line;
    logic request_want_m;
    way_index_t request_way;
    logic upgrade;
    mshr_phase_e phase_d;
    logic [SETTLE_WIDTH-1:0] settle_d;
    logic ack_pending_d;

    // Take the fields of the one pipe that allocates this entry
    always_comb begin
      alloc_line = '0;
      request_want_m = 1'b0;
      request_way = '0;
      upgrade = 1'b0;
      for (int p = 0; p < PIPE_COUNT; p++) begin
        alloc_pipe[p] = request_alloc[p] && (alloc_id[p] == mshr_id_t'(k));
        if (alloc_pipe[p]) begin
          alloc_line = alloc_line | agu_mshr_req_data_i[p].line_addr;
          request_want_m = request_want_m | agu_mshr_req_data_i[p].want_m;
          request_way = request_way | agu_mshr_req_data_i[p].shared_way;
          upgrade = upgrade | request_upgrade[p];
        end
      end
    end

    assign alloc = |alloc_pipe;
    assign done = line_busy_q && (line_op_q != LINE_EVICT) && dc_mshr_line_done_i &&
        (line_owner_q == mshr_id_t'(k));

    always_comb begin
      phase_d = phase_q[k];
      settle_d = settle_q[k];
      ack_pending_d = ack_pending_q[k];
      unique case (phase_q[k])
        MSHR_IDLE: begin
          if (alloc) begin
            phase_d = upgrade ? MSHR_GET : MSHR_VICTIM;
          end
        end
        MSHR_VICTIM: begin
          if (evict_fire && (line_id == mshr_id_t'(k))) begin
            phase_d = MSHR_GET;
          end
        end
        MSHR_GET: begin
          if (req_fire && !req_put && (req_mshr == mshr_id_t'(k))) begin
            phase_d = MSHR_GRANT;
          end
        end
        MSHR_GRANT: begin
          if (fill_fire && (fill_owner_q == mshr_id_t'(k))) begin
            phase_d = MSHR_WRITE;
          end else if (resp_fire && resp_clean && (resp_mshr == mshr_id_t'(k))) begin
            phase_d = MSHR_UPGRADE;
          end
        end
        MSHR_UPGRADE: begin
          if (upgrade_fire && (line_id == mshr_id_t'(k))) begin
            phase_d = MSHR_WRITE;
          end
        end
        MSHR_WRITE: begin
          if (done) begin
            phase_d = MSHR_SETTLE;
            settle_d = '0;
            ack_pending_d = 1'b1;
          end
        end
        MSHR_SETTLE: begin
          if (ack_fire && (ack_id == mshr_id_t'(k))) begin
            ack_pending_d = 1'b0;
          end
          if (settle_q[k] != SETTLE_LAST) begin
            settle_d = settle_q[k] + 1'b1;
          end
          if ((settle_q[k] != '0) && !ack_pending_d) begin
            phase_d = MSHR_IDLE;
          end
        end
        default: phase_d = MSHR_IDLE;
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        phase_q[k] <= MSHR_IDLE;
        settle_q[k] <= '0;
        ack_pending_q[k] <= 1'b0;
      end else begin
        phase_q[k] <= phase_d;
        settle_q[k] <= settle_d;
        ack_pending_q[k] <= ack_pending_d;
      end
    end

    // A snoop that invalidates the S copy turns the upgrade into a GetM for data. The bit is
    // cleared even while the GetM stalls here, because only the request port knows whether the
    // L2 has seen it, and the port keeps a GetM it already offers unchanged.
    always_ff @(posedge clk_i) begin
      if (alloc) begin
        entry_q[k] <= '{line_addr: alloc_line, want_m: request_want_m, holds_shared: upgrade};
      end else if (dc_mshr_snoop_inv_valid_i &&
                   (entry_q[k].line_addr == dc_mshr_snoop_inv_line_i)) begin
        entry_q[k].holds_shared <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc || (evict_fire && (line_id == mshr_id_t'(k)))) begin
        way_q[k] <= alloc ? request_way : line_way;
      end
    end
  end

  // Victim write-back buffer
  rdl_mshr_victim u_victim (
      .clk_i,
      .rst_ni,
      .evict_fire_i(evict_fire),
      .line_dirty_i(line_dirty),
      .evict_set_i(entry_q[line_id].line_addr.set),
      .capture_valid_i(line_busy_q && (line_op_q == LINE_EVICT) && line_dirty_q &&
                       dc_mshr_line_resp_valid_i),
      .capture_id_i(line_victim_q),
      .dc_mshr_line_resp_i,
      .put_done_i(req_fire && req_put && put_second_q),
      .put_done_id_i(req_victim),
      .put_ack_i(resp_fire && resp_put_ack),
      .put_ack_id_i(resp_victim),
      .victim_phase_o(victim_phase_q),
      .victim_o(victim_q),
      .victim_free_valid_o(victim_free_valid),
      .victim_free_id_o(victim_free_id),
      .put_found_o(put_found),
      .put_id_o(put_id),
      .coh_mshr_snoop_line_i,
      .mshr_coh_victim_hit_o,
      .mshr_top_victim_data_o
  );

endmodule
