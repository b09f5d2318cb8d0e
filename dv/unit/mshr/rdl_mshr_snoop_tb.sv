// MSHR snoop paths testbench

module rdl_mshr_snoop_tb;
  import rdl_pkg::*;

  localparam int HALF_WIDTH = LINE_WIDTH / BEAT_COUNT;
  localparam int WAIT_LIMIT = 50;

  `include "tb_rdl_mshr_ports.svh"

  // Grant acknowledgements are always taken
  assign coh_mshr_grant_ack_ready = 1'b1;

  int errors = 0;
  int cycle = 0;
  string case_name;
  string first_error;

  // Requests seen leaving on the request channel
  cluster_req_t sent[$];

  always @(posedge clk_i) begin
    cycle++;
    if (rst_ni && mshr_coh_req_valid && coh_mshr_req_ready) begin
      sent.push_back(mshr_coh_req);
    end
  end

  function automatic void fail(string reason);
    errors++;
    if (errors == 1) begin
      first_error = reason;
    end
    if (errors <= 5) begin
      $display("[%0d] ERROR %s", cycle, reason);
    end
  endfunction

  function automatic line_data_t random_line();
    line_data_t line;
    for (int word = 0; word < LINE_WIDTH / 32; word++) begin
      line[word*32+:32] = $urandom;
    end
    return line;
  endfunction

  task automatic idle_inputs();
    idle_pipe_and_cache(1'b1);
    coh_mshr_req_ready = 1'b0;
    coh_mshr_resp_valid = 1'b0;
    coh_mshr_resp = '0;
    dc_mshr_snoop_inv_valid = 1'b0;
    dc_mshr_snoop_inv_line = '0;
    coh_mshr_snoop_line = '0;
  endtask

  // Send one miss from pipe 0 and return its MSHR
  task automatic miss(line_addr_t line, logic want_m, logic holds_shared, way_index_t shared_way,
                      logic snoop_now, output mshr_id_t id);
    @(negedge clk_i);
    agu_mshr_req_valid_data[0] = 1'b1;
    agu_mshr_req_data[0] = '{
        line_addr: line,
        want_m: want_m,
        holds_shared: holds_shared,
        shared_way: shared_way
    };
    dc_mshr_snoop_inv_valid = snoop_now;
    dc_mshr_snoop_inv_line = line;
    #1;
    if (!mshr_agu_resp_data[0].accepted) begin
      fail("miss not accepted");
    end
    id = mshr_agu_resp_data[0].id;
    @(negedge clk_i);
    agu_mshr_req_valid_data = '0;
    dc_mshr_snoop_inv_valid = 1'b0;
  endtask

  // Take the eviction the MSHRs offer and answer it with the given state
  task automatic take_eviction(cache_tag_t tag, mesi_e state, line_data_t data);
    int waited;
    waited = 0;
    while (!(mshr_dc_line_valid && (mshr_dc_line.op == LINE_EVICT)) && (waited < WAIT_LIMIT)) begin
      @(negedge clk_i);
      waited++;
    end
    if (waited == WAIT_LIMIT) begin
      fail("no eviction offered");
      return;
    end
    dc_mshr_line_ready = 1'b1;
    @(negedge clk_i);
    dc_mshr_line_ready = 1'b0;
    dc_mshr_line_resp_valid = 1'b1;
    dc_mshr_line_resp = '{tag: tag, state: state, data: data};
    @(negedge clk_i);
    dc_mshr_line_resp_valid = 1'b0;
  endtask

  // Let the request channel take what is offered for a few cycles
  task automatic open_requests(int cycles);
    coh_mshr_req_ready = 1'b1;
    repeat (cycles) @(negedge clk_i);
    coh_mshr_req_ready = 1'b0;
  endtask

  task automatic respond(cluster_resp_op_e op, txn_id_t txn_id, logic beat, line_data_t data);
    coh_mshr_resp_valid = 1'b1;
    coh_mshr_resp = '{
        op: op,
        txn_id: txn_id,
        beat: beat,
        data: beat ? data[LINE_WIDTH-1:HALF_WIDTH] : data[HALF_WIDTH-1:0]
    };
    do begin
      #1;
      if (!mshr_coh_resp_ready) begin
        @(negedge clk_i);
      end
    end while (!mshr_coh_resp_ready);
    @(negedge clk_i);
    coh_mshr_resp_valid = 1'b0;
  endtask

  // A dirty victim answers snoops from the read until its PutAck
  task automatic case_victim();
    mshr_id_t   id;
    cache_tag_t victim_tag;
    line_addr_t victim_line;
    line_data_t data;
    victim_tag = cache_tag_t'($urandom);
    victim_line = {victim_tag, set_index_t'(9)};
    data = random_line();
    dc_mshr_victim_way = way_index_t'(4);
    dc_mshr_victim_state = MESI_M;
    coh_mshr_snoop_line = victim_line;
    miss({cache_tag_t'($urandom), set_index_t'(9)}, 1'b0, 1'b0, '0, 1'b0, id);
    take_eviction(victim_tag, MESI_M, data);
    #1;
    if (mshr_coh_victim_hit != 2'b01) begin
      fail($sformatf("victim hit %b after the read, expected 01", mshr_coh_victim_hit));
    end else if (mshr_top_victim_data[0] != data) begin
      fail("victim entry data differs from the evicted line");
    end
    coh_mshr_snoop_line = victim_line ^ line_addr_t'(1);
    #1;
    if (mshr_coh_victim_hit != '0) begin
      fail("victim hit for another line");
    end
    coh_mshr_snoop_line = victim_line;

    // The PutM still leaves after a snoop took the data, and the entry answers until PutAck
    open_requests(6);
    #1;
    if (mshr_coh_victim_hit != 2'b01) begin
      fail("victim entry stopped answering before its PutAck");
    end
    begin
      int puts;
      puts = 0;
      foreach (sent[index]) begin
        if (sent[index].op == REQ_PUT_M) begin
          puts++;
        end
      end
      if (puts != 2) begin
        fail($sformatf("%0d PutM beats sent, expected 2", puts));
      end
    end
    respond(RESP_PUT_ACK, txn_id_t'(TXN_VICTIM_BASE), 1'b0, '0);
    #1;
    if (mshr_coh_victim_hit != '0) begin
      fail("victim entry answers after its PutAck");
    end
  endtask

  // A dirty victim taken by a snoop before its read is dropped without a PutM
  task automatic case_cancel();
    mshr_id_t   id;
    cache_tag_t victim_tag;
    victim_tag = cache_tag_t'($urandom);
    dc_mshr_victim_way = way_index_t'(2);
    dc_mshr_victim_state = MESI_M;
    coh_mshr_snoop_line = {victim_tag, set_index_t'(11)};
    miss({cache_tag_t'($urandom), set_index_t'(11)}, 1'b0, 1'b0, '0, 1'b0, id);
    take_eviction(victim_tag, MESI_S, '0);
    #1;
    if (u_mshr.victim_phase_q[0] != 2'd0) begin
      fail("victim entry kept after the snoop took its line");
    end
    if (mshr_coh_victim_hit != '0) begin
      fail("dropped victim answers a snoop");
    end
    open_requests(6);
    foreach (sent[index]) begin
      if (sent[index].op == REQ_PUT_M) begin
        fail("PutM sent for a line a snoop took");
      end
    end
  endtask

  // An upgrade whose S copy a snoop takes in its request cycle asks for data
  task automatic case_upgrade_same_cycle();
    mshr_id_t   id;
    line_addr_t line;
    line = {cache_tag_t'($urandom), set_index_t'(13)};
    dc_mshr_victim_way = way_index_t'(1);
    dc_mshr_victim_state = MESI_I;
    miss(line, 1'b1, 1'b1, way_index_t'(5), 1'b1, id);
    take_eviction('0, MESI_I, '0);
    open_requests(4);
    if ((sent.size() != 1) || (sent[0].op != REQ_GET_M) || sent[0].holds_shared ||
        (sent[0].line_addr != line)) begin
      fail("upgrade hit by a snoop did not leave as a GetM for data");
    end
  endtask

  // Wait for the fill of a data grant and check its way, data and state
  task automatic expect_fill(way_index_t way, line_data_t data, string what);
    int waited;
    waited = 0;
    while (!(mshr_dc_line_valid && (mshr_dc_line.op == LINE_FILL)) && (waited < WAIT_LIMIT)) begin
      @(negedge clk_i);
      waited++;
    end
    if ((waited == WAIT_LIMIT) || (mshr_dc_line.way != way) || (mshr_dc_line.data != data) ||
        (mshr_dc_line.state != MESI_M)) begin
      fail($sformatf("data grant of %s did not fill way %0d", what, way));
    end
  endtask

  // Pulse a SNOOP_INV report for one line
  task automatic snoop_inv(line_addr_t line);
    dc_mshr_snoop_inv_valid = 1'b1;
    dc_mshr_snoop_inv_line  = line;
    @(negedge clk_i);
    dc_mshr_snoop_inv_valid = 1'b0;
  endtask

  // An upgrade already taken by the request channel keeps its bit there, and fills its own
  // way from the data grant
  task automatic case_upgrade_offered();
    mshr_id_t   id;
    line_addr_t line;
    line_data_t data;
    line = {cache_tag_t'($urandom), set_index_t'(15)};
    data = random_line();
    miss(line, 1'b1, 1'b1, way_index_t'(6), 1'b0, id);
    open_requests(2);
    $display("[%0d] %0d requests taken before the snoop", cycle, sent.size());
    if ((sent.size() != 1) || (sent[0].op != REQ_GET_M) || !sent[0].holds_shared ||
        (sent[0].line_addr != line)) begin
      fail("upgrade did not leave as a GetM with holds_shared");
    end
    snoop_inv(line);
    open_requests(2);
    if (sent.size() != 1) begin
      fail($sformatf("%0d requests sent after the snoop, expected none", sent.size() - 1));
    end
    respond(RESP_GRANT_M, txn_id_t'(id), 1'b0, data);
    respond(RESP_GRANT_M, txn_id_t'(id), 1'b1, data);
    expect_fill(way_index_t'(6), data, "the snooped upgrade");
  endtask

  // An upgrade stalled at the MSHR output while the port is full has not been offered to the
  // L2, so a SNOOP_INV of its line clears the bit before it leaves
  task automatic case_upgrade_stalled();
    mshr_id_t   id;
    line_addr_t line;
    line_data_t data;
    line = {cache_tag_t'($urandom), set_index_t'(17)};
    data = random_line();
    miss(line, 1'b1, 1'b1, way_index_t'(3), 1'b0, id);
    repeat (2) @(negedge clk_i);
    if (!mshr_coh_req_valid || (mshr_coh_req.op != REQ_GET_M) || !mshr_coh_req.holds_shared) begin
      fail("upgrade not waiting at the MSHR output with holds_shared");
    end
    $display("[%0d] upgrade stalled at the output, snooping its line", cycle);
    snoop_inv(line);
    repeat (2) @(negedge clk_i);
    open_requests(2);
    $display("[%0d] %0d requests taken after the snoop", cycle, sent.size());
    if ((sent.size() != 1) || (sent[0].op != REQ_GET_M) || (sent[0].line_addr != line)) begin
      fail("stalled upgrade did not leave as one GetM");
    end else if (sent[0].holds_shared) begin
      fail("stalled upgrade left with holds_shared after a snoop took its S copy");
    end
    respond(RESP_GRANT_M, txn_id_t'(id), 1'b0, data);
    respond(RESP_GRANT_M, txn_id_t'(id), 1'b1, data);
    expect_fill(way_index_t'(3), data, "the stalled upgrade");
  endtask

  initial begin
    if (!$value$plusargs("case=%s", case_name)) begin
      case_name = "snoop_victim";
    end
    $display("[0] case %s", case_name);
    idle_inputs();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (3) @(negedge clk_i);
    case (case_name)
      "snoop_victim": case_victim();
      "snoop_cancel": case_cancel();
      "snoop_upgrade_same_cycle": case_upgrade_same_cycle();
      "snoop_upgrade_offered": case_upgrade_offered();
      "snoop_upgrade_stalled": case_upgrade_stalled();
      default: fail($sformatf("unknown case %s", case_name));
    endcase
    repeat (5) @(negedge clk_i);
    if (errors != 0) begin
      $display("TEST mshr.%s FAIL %0d mismatches, first: %s", case_name, errors, first_error);
    end else begin
      $display("TEST mshr.%s PASS", case_name);
    end
    $finish;
  end

endmodule
