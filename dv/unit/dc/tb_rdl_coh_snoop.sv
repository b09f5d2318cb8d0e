// Snoop path testbench

module tb_rdl_coh_snoop;
  import rdl_pkg::*;

  localparam int PIN_CYCLES = 16;
  localparam int LR_HOLD_CYCLES = 64;
  // From the snoop reaching the agent to its first response transfer on the port register
  localparam int IDLE_LATENCY = 5;
  localparam int WATCHDOG_CYCLES = 20000;

  typedef logic [WAY_COUNT-1:0] way_mask_t;

  // Response seen leaving the port register
  typedef struct {
    cluster_sresp_op_e op;
    line_addr_t line;
    line_data_t data;
    int first_push;
  } response_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  `include "tb_rdl_dc_ports.svh"

  // Every request names its own banks in the hint
  always_comb begin
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      agu_dc_bank_hint_tag[pipe] =
          agu_dc_bank_req_valid_tag[pipe] ? agu_dc_bank_req_tag[pipe].banks : '0;
    end
  end

  // No store buffer drains here
  assign sb_dc_drain_start_valid = 1'b0;
  assign sb_dc_drain_start = '0;
  assign sb_dc_drain_next_data = '0;
  assign sb_dc_head_way = '0;

  // Pipe side lookups carry no tag here
  assign agu_dc_lookup_tag_tag = '0;

  // Agent side of the MSHRs
  line_addr_t coh_mshr_snoop_line;
  logic [VICTIM_COUNT-1:0] mshr_coh_victim_hit;
  line_data_t [VICTIM_COUNT-1:0] mshr_coh_victim_data;

  // Reservation
  logic sb_coh_lr_valid;
  line_addr_t sb_coh_lr_line;
  logic sb_coh_sc_valid;
  logic coh_sb_resv_valid;
  line_addr_t coh_sb_resv_line;

  // Cluster side
  logic coh_top_req_valid;
  cluster_req_t coh_top_req;
  logic coh_mshr_req_ready;
  logic coh_mshr_resp_valid;
  cluster_resp_t coh_mshr_resp;
  logic coh_top_resp_ready;
  logic coh_mshr_grant_ack_ready;
  logic snoop_valid;
  cluster_snoop_t snoop;
  logic coh_top_snoop_ready;
  logic coh_top_sresp_valid;
  cluster_sresp_t coh_top_sresp;
  logic sresp_ready;

  rdl_coh u_coh (
      .clk_i(clk),
      .rst_ni(rst_n),
      .mshr_coh_req_valid_i(1'b0),
      .mshr_coh_req_i('0),
      .coh_mshr_req_ready_o(coh_mshr_req_ready),
      .coh_mshr_resp_valid_o(coh_mshr_resp_valid),
      .coh_mshr_resp_o(coh_mshr_resp),
      .mshr_coh_resp_ready_i(1'b1),
      .mshr_coh_grant_ack_valid_i(1'b0),
      .mshr_coh_grant_ack_i('0),
      .coh_mshr_grant_ack_ready_o(coh_mshr_grant_ack_ready),
      .coh_mshr_snoop_line_o(coh_mshr_snoop_line),
      .mshr_coh_victim_hit_i(mshr_coh_victim_hit),
      .mshr_coh_victim_data_i(mshr_coh_victim_data),
      .coh_dc_snoop_valid_o(coh_dc_snoop_valid),
      .coh_dc_snoop_o(coh_dc_snoop),
      .dc_coh_snoop_accept_i(dc_coh_snoop_accept),
      .dc_coh_snoop_pinned_i(dc_coh_snoop_pinned),
      .dc_coh_snoop_result_valid_i(dc_coh_snoop_result_valid),
      .dc_coh_snoop_state_i(dc_coh_snoop_state),
      .dc_coh_snoop_data_i(dc_coh_snoop_data),
      .dc_coh_line_gone_valid_i(dc_top_line_gone_valid),
      .dc_coh_line_gone_i(dc_top_line_gone),
      .sb_coh_lr_valid_i(sb_coh_lr_valid),
      .sb_coh_lr_line_i(sb_coh_lr_line),
      .sb_coh_sc_valid_i(sb_coh_sc_valid),
      .coh_sb_resv_valid_o(coh_sb_resv_valid),
      .coh_sb_resv_line_o(coh_sb_resv_line),
      .coh_top_req_valid_o(coh_top_req_valid),
      .coh_top_req_o(coh_top_req),
      .top_coh_req_ready_i(1'b1),
      .top_coh_resp_valid_i(1'b0),
      .top_coh_resp_i('0),
      .coh_top_resp_ready_o(coh_top_resp_ready),
      .top_coh_snoop_valid_i(snoop_valid),
      .top_coh_snoop_i(snoop),
      .coh_top_snoop_ready_o(coh_top_snoop_ready),
      .coh_top_snoop_inv_o(),
      .coh_top_sresp_valid_o(coh_top_sresp_valid),
      .coh_top_sresp_o(coh_top_sresp),
      .top_coh_sresp_ready_i(sresp_ready),
      .coh_dc_snoop_data_wait_o(coh_dc_snoop_data_wait)
  );

  // Model of the cache lines the test wrote
  mesi_e model_state[SET_COUNT][WAY_COUNT];
  cache_tag_t model_tag[SET_COUNT][WAY_COUNT];
  line_data_t model_data[SET_COUNT][WAY_COUNT];

  // Victim entries the test offers to the agent
  logic [VICTIM_COUNT-1:0] victim_valid;
  line_addr_t victim_line[VICTIM_COUNT];

  // L2 side of the snoop response port: takes a transfer when ready, which is random or held low
  response_t responses[$];
  response_t building;
  int pop_percent = 100;
  bit ready_held = 0;
  bit offered = 0;
  int offer_cycle = 0;
  int transfers_taken = 0;
  int cycle = 0;
  int errors = 0;
  string case_name;
  string first_error;

  // Line gone events seen
  line_addr_t gone_lines[$];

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

  function automatic line_addr_t line_of(cache_tag_t tag, set_index_t set);
    return {tag, set};
  endfunction

  // Victim hits follow the offered entries
  always_comb begin
    for (int v = 0; v < VICTIM_COUNT; v++) begin
      mshr_coh_victim_hit[v] = victim_valid[v] && (victim_line[v] == coh_mshr_snoop_line);
    end
  end

  // Response collection
  logic pop_now;

  assign sresp_ready = pop_now && !ready_held;

  always @(negedge clk) begin
    pop_now <= ($urandom_range(99, 0) < pop_percent);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (dc_top_line_gone_valid) begin
        gone_lines.push_back(dc_top_line_gone);
      end

      // Pop the snoop port buffer when the agent has taken the last beat
      if (coh_top_snoop_ready) begin
        snoop_valid <= 1'b0;
      end
      if (coh_top_sresp_valid && !offered) begin
        offered = 1;
        offer_cycle = cycle;
      end
      if (coh_top_sresp_valid && sresp_ready) begin
        offered = 0;
        transfers_taken++;
        if (coh_top_sresp.op == SRESP_GRANT_ACK) begin
          fail("GrantAck with no MSHR traffic");
        end
        if (!coh_top_sresp.beat) begin
          building.op = coh_top_sresp.op;
          building.line = coh_top_sresp.line_addr;
          building.data = '0;
          building.first_push = offer_cycle;
        end
        if (coh_top_sresp.op == SRESP_SNOOP_ACK_DATA) begin
          building.data[coh_top_sresp.beat*BEAT_WIDTH+:BEAT_WIDTH] = coh_top_sresp.data;
        end
        if ((coh_top_sresp.op != SRESP_SNOOP_ACK_DATA) || coh_top_sresp.beat) begin
          responses.push_back(building);
        end
      end
    end
  end

  // Quiet pipe and MSHR inputs
  task automatic idle_inputs();
    load_pipe_enable = 1'b1;
    agu_dc_tag_read_valid_ag = '0;
    agu_dc_tag_read_set_ag = '0;
    agu_dc_bank_req_valid_tag = '0;
    agu_dc_bank_req_tag = '0;
    agu_dc_drain_write_valid_wb = 1'b0;
    agu_dc_drain_write_wb = '0;
    sb_dc_drain_data = '0;
    sb_dc_drain_mask = '0;
    mshr_dc_victim_set = '0;
    mshr_dc_victim_exclude = '0;
    mshr_dc_line_valid = 1'b0;
    mshr_dc_line = '0;
    sb_coh_lr_valid = 1'b0;
    sb_coh_lr_line = '0;
    sb_coh_sc_valid = 1'b0;
    snoop_valid = 1'b0;
    snoop = '0;
    victim_valid = '0;
    mshr_coh_victim_data = '0;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Write a line through the fill path and return the cycle of its state write
  task automatic fill(set_index_t set, way_index_t way, cache_tag_t tag, mesi_e state,
                      line_data_t data, output int state_write);
    @(negedge clk);
    mshr_dc_line_valid = 1'b1;
    mshr_dc_line = '0;
    mshr_dc_line.op = LINE_FILL;
    mshr_dc_line.set = set;
    mshr_dc_line.way = way;
    mshr_dc_line.tag = tag;
    mshr_dc_line.state = state;
    mshr_dc_line.data = data;
    do begin
      @(posedge clk);
    end while (!dc_mshr_line_ready);
    @(negedge clk);
    mshr_dc_line_valid = 1'b0;
    state_write = cycle;
    model_state[set][way] = state;
    model_tag[set][way] = tag;
    model_data[set][way] = data;
    wait_cycles(2);
  endtask

  // Evict a line through the line port
  task automatic evict(set_index_t set, way_index_t way);
    @(negedge clk);
    mshr_dc_line_valid = 1'b1;
    mshr_dc_line = '0;
    mshr_dc_line.op = LINE_EVICT;
    mshr_dc_line.set = set;
    mshr_dc_line.way = way;
    do begin
      @(posedge clk);
    end while (!dc_mshr_line_ready);
    @(negedge clk);
    mshr_dc_line_valid = 1'b0;
    model_state[set][way] = MESI_I;
    wait_cycles(2);
  endtask

  // Offer a snoop at the head of the port buffer until it is taken
  task automatic start_snoop(cluster_snoop_op_e op, line_addr_t line, output int start);
    @(negedge clk);
    snoop_valid = 1'b1;
    snoop.op = op;
    snoop.line_addr = line;
    start = cycle + 1;
  endtask

  task automatic wait_response(output response_t response);
    int limit;
    limit = cycle + 400;
    while ((responses.size() == 0) && (cycle < limit)) begin
      @(posedge clk);
      if (coh_top_snoop_ready) begin
        @(negedge clk);
        snoop_valid = 1'b0;
      end
    end
    @(negedge clk);
    snoop_valid = 1'b0;
    if (responses.size() == 0) begin
      fail("no snoop response within 400 cycles");
      response = '{op: SRESP_GRANT_ACK, line: '0, data: '0, first_push: cycle};
    end else begin
      response = responses.pop_front();
    end
  endtask

  // Expected outcome from the model
  task automatic check_snoop(cluster_snoop_op_e op, line_addr_t line, response_t response);
    set_index_t set;
    cache_tag_t tag;
    int hit_way;
    logic with_data;
    line_data_t expected_data;
    set = line[SET_INDEX_WIDTH-1:0];
    tag = line[LINE_ADDR_WIDTH-1:SET_INDEX_WIDTH];
    hit_way = -1;
    for (int way = 0; way < WAY_COUNT; way++) begin
      if ((model_state[set][way] != MESI_I) && (model_tag[set][way] == tag)) begin
        hit_way = way;
      end
    end
    with_data = 1'b0;
    expected_data = '0;
    if ((hit_way >= 0) && (model_state[set][hit_way] == MESI_M)) begin
      with_data = 1'b1;
      expected_data = model_data[set][hit_way];
    end else if (hit_way < 0) begin
      for (int v = 0; v < VICTIM_COUNT; v++) begin
        if (victim_valid[v] && (victim_line[v] == line)) begin
          with_data = 1'b1;
          expected_data = mshr_coh_victim_data[v];
        end
      end
    end
    if (response.line != line) begin
      fail($sformatf("response line %h, expected %h", response.line, line));
    end
    if (response.op != (with_data ? SRESP_SNOOP_ACK_DATA : SRESP_SNOOP_ACK)) begin
      fail($sformatf("response %s, expected data %b", response.op.name(), with_data));
    end else if (with_data && (response.data != expected_data)) begin
      fail("response data differs from the line");
    end

    // State after the snoop and the line gone event
    wait_cycles(2);
    if (hit_way >= 0) begin
      mesi_e expected_state;
      logic  expect_gone;
      expected_state = (op == SNOOP_INV) ? MESI_I : MESI_S;
      expect_gone = (op == SNOOP_INV);
      if (u_dc.state_q[set][hit_way] != expected_state) begin
        fail($sformatf(
             "state %0d after %s, expected %0d",
             u_dc.state_q[set][hit_way],
             op.name(),
             expected_state
             ));
      end
      model_state[set][hit_way] = expected_state;
      if (expect_gone != ((gone_lines.size() == 1) && (gone_lines[0] == line))) begin
        fail(
            $sformatf(
            "%0d line gone events after %s, expected %0d", gone_lines.size(), op.name(), expect_gone
            ));
      end
    end else if (gone_lines.size() != 0) begin
      fail("line gone event for a snoop that missed");
    end
    gone_lines.delete();
  endtask

  task automatic run_snoop(cluster_snoop_op_e op, line_addr_t line, output int latency);
    int start;
    response_t response;
    start_snoop(op, line, start);
    wait_response(response);
    latency = response.first_push - start;
    check_snoop(op, line, response);
  endtask

  // Every state against both snoops, with and without backpressure
  task automatic case_states();
    mesi_e states[4] = '{MESI_M, MESI_E, MESI_S, MESI_I};
    int latency;
    int state_write;
    int worst;
    worst = 0;
    for (int pass = 0; pass < 2; pass++) begin
      pop_percent = (pass == 0) ? 100 : 30;
      for (int op = 0; op < 2; op++) begin
        for (int index = 0; index < 4; index++) begin
          set_index_t set;
          cache_tag_t tag;
          set = set_index_t'(8 * pass + 4 * op + index);
          tag = cache_tag_t'($urandom);
          if (states[index] != MESI_I) begin
            fill(set, way_index_t'($urandom_range(7, 0)), tag, states[index], random_line(),
                 state_write);
          end
          wait_cycles(PIN_CYCLES + 2);
          run_snoop(cluster_snoop_op_e'(op), line_of(tag, set), latency);
          $display("[%0d] %s of a line in state %0d: latency %0d", cycle,
                   cluster_snoop_op_e'(op) == SNOOP_INV ? "SnpInv" : "SnpShared", index, latency);
          if ((pass == 0) && (latency != IDLE_LATENCY)) begin
            fail($sformatf(
                 "idle snoop took %0d cycles to its response, expected %0d", latency, IDLE_LATENCY
                 ));
          end
          worst = (latency > worst) ? latency : worst;
        end
      end
    end

    // SnpShared of an M line, then SnpShared and SnpInv of the S copy
    begin
      cache_tag_t tag;
      int state_write;
      tag = cache_tag_t'($urandom);
      fill(set_index_t'(20), way_index_t'(3), tag, MESI_M, random_line(), state_write);
      wait_cycles(PIN_CYCLES + 2);
      run_snoop(SNOOP_SHARED, line_of(tag, 20), latency);
      run_snoop(SNOOP_SHARED, line_of(tag, 20), latency);
      run_snoop(SNOOP_INV, line_of(tag, 20), latency);
    end
    $display("MEASURE coh.snoop_latency_internal %0d cycles idle, %0d worst with backpressure",
             IDLE_LATENCY, worst);
  endtask

  // Lines in victim entries answer with their data
  task automatic case_victim();
    int latency;
    int state_write;
    cache_tag_t tag;
    line_data_t data;
    tag  = cache_tag_t'($urandom);
    data = random_line();
    fill(set_index_t'(30), way_index_t'(5), tag, MESI_M, data, state_write);
    wait_cycles(PIN_CYCLES + 2);

    // Evict the line, then offer it in a victim entry as the MSHRs do after the read
    evict(set_index_t'(30), way_index_t'(5));
    gone_lines.delete();
    victim_valid[1] = 1'b1;
    victim_line[1] = line_of(tag, 30);
    mshr_coh_victim_data[1] = data;
    run_snoop(SNOOP_INV, line_of(tag, 30), latency);
    run_snoop(SNOOP_SHARED, line_of(tag, 30), latency);
    victim_valid = '0;
    run_snoop(SNOOP_INV, line_of(tag, 30), latency);
  endtask

  // A fill pins its way against victim choice and holds snoops to its set
  task automatic case_pin();
    int state_write;
    int start;
    response_t response;
    cache_tag_t tag;
    cache_tag_t other_tag;
    tag = cache_tag_t'($urandom);
    other_tag = tag + 1'b1;
    fill(set_index_t'(40), way_index_t'(2), other_tag, MESI_E, random_line(), state_write);
    wait_cycles(PIN_CYCLES + 2);

    // Offer every way but the one about to be filled as excluded
    mshr_dc_victim_set = set_index_t'(40);
    mshr_dc_victim_exclude = ~way_mask_t'(8'b0100_0000);
    fill(set_index_t'(40), way_index_t'(6), tag, MESI_M, random_line(), state_write);
    start_snoop(SNOOP_INV, line_of(other_tag, 40), start);
    for (int wait_cycle = 0; wait_cycle < PIN_CYCLES; wait_cycle++) begin
      if ((cycle <= state_write + PIN_CYCLES) && dc_mshr_victim_valid) begin
        fail($sformatf("pinned way offered as victim %0d cycles after its fill", cycle - state_write
             ));
      end
      @(negedge clk);
    end
    wait_response(response);
    if (!dc_mshr_victim_valid || (dc_mshr_victim_way != 6)) begin
      fail("way not offered as victim after its pin");
    end
    mshr_dc_victim_exclude = '0;
    $display("[%0d] snoop in a pinned set answered %0d cycles after the fill", cycle,
             response.first_push - state_write);
    if (response.first_push < state_write + PIN_CYCLES + 1) begin
      fail("snoop answered while its set was pinned");
    end
    if (response.first_push > state_write + PIN_CYCLES + IDLE_LATENCY + 2) begin
      fail("snoop held past the end of the pin");
    end
    check_snoop(SNOOP_INV, line_of(other_tag, 40), response);

    // A second fill in the set does not hold the waiting snoop past its 16 cycles
    fill(set_index_t'(41), way_index_t'(3), other_tag, MESI_E, random_line(), state_write);
    wait_cycles(PIN_CYCLES + 2);
    fill(set_index_t'(41), way_index_t'(1), tag, MESI_S, random_line(), state_write);
    start_snoop(SNOOP_INV, line_of(other_tag, 41), start);
    wait_cycles(8);
    fill(set_index_t'(41), way_index_t'(5), tag + cache_tag_t'(2), MESI_E, random_line(), state_write);
    wait_response(response);
    $display("[%0d] snoop under two pins answered %0d cycles after it arrived", cycle,
             response.first_push - start);
    if (response.first_push > start + PIN_CYCLES + IDLE_LATENCY + 2) begin
      fail("a second pin held the snoop again");
    end
    check_snoop(SNOOP_INV, line_of(other_tag, 41), response);
  endtask

  // Drive one drain from TAG to its write, merging new bytes into the line
  task automatic drain(set_index_t set, way_index_t way, logic [BANK_COUNT-1:0] banks,
                       line_data_t data, line_mask_t mask, output logic granted);
    @(negedge clk);
    agu_dc_bank_req_valid_tag[0] = 1'b1;
    agu_dc_bank_req_tag[0] = '{banks: banks, set: set, way: way, drain: 1'b1, yields: '0};
    #1;
    granted = dc_agu_bank_grant_tag[0];
    @(negedge clk);
    agu_dc_bank_req_valid_tag[0] = 1'b0;
    if (!granted) begin
      return;
    end
    @(negedge clk);
    agu_dc_drain_write_valid_wb = 1'b1;
    agu_dc_drain_write_wb = '{set: set, way: way, banks: banks};
    sb_dc_drain_data = data;
    sb_dc_drain_mask = mask;
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      if (banks[bank]) begin
        for (int byte_index = 0; byte_index < DW_BYTES; byte_index++) begin
          int line_byte;
          line_byte = bank * DW_BYTES + byte_index;
          if (mask[line_byte]) begin
            model_data[set][way][line_byte*8+:8] = data[line_byte*8+:8];
          end
        end
      end
    end
    model_state[set][way] = MESI_M;
    @(negedge clk);
    agu_dc_drain_write_valid_wb = 1'b0;
  endtask

  // A drain in flight finishes before the snoop reads, and no drain starts under a snoop
  task automatic case_drain();
    int state_write;
    int start;
    int latency;
    logic granted;
    response_t response;
    cache_tag_t tag;
    tag = cache_tag_t'($urandom);
    fill(set_index_t'(50), way_index_t'(1), tag, MESI_E, random_line(), state_write);
    wait_cycles(PIN_CYCLES + 2);

    // Snoop arrives while the drain is between TAG and its write
    fork
      drain(set_index_t'(50), way_index_t'(1), 8'b0000_0110, random_line(), {$urandom, $urandom},
            granted);
      begin
        wait_cycles(2);
        snoop_valid = 1'b1;
        snoop.op = SNOOP_SHARED;
        snoop.line_addr = line_of(tag, 50);
        start = cycle;
      end
    join
    if (!granted) begin
      fail("drain ahead of the snoop was not granted");
    end
    wait_response(response);
    $display("[%0d] snoop behind a drain answered after %0d cycles", cycle,
             response.first_push - start);
    check_snoop(SNOOP_SHARED, line_of(tag, 50), response);

    // A drain offered while a snoop waits is refused and retried later
    fill(set_index_t'(51), way_index_t'(4), tag, MESI_M, random_line(), state_write);
    wait_cycles(PIN_CYCLES + 2);
    start_snoop(SNOOP_INV, line_of(tag, 51), start);
    drain(set_index_t'(51), way_index_t'(4), 8'b1000_0000, random_line(), '1, granted);
    if (granted) begin
      fail("drain granted while a snoop was pending");
    end
    wait_response(response);
    check_snoop(SNOOP_INV, line_of(tag, 51), response);
    latency = response.first_push - start;
    $display("[%0d] drain refused under a snoop, snoop latency %0d", cycle, latency);
  endtask

  // Put one drain's bytes into the model line
  task automatic model_drain(set_index_t set, way_index_t way, logic [BANK_COUNT-1:0] banks,
                             line_data_t data, line_mask_t mask);
    for (int line_byte = 0; line_byte < LINE_BYTES; line_byte++) begin
      if (banks[line_byte/DW_BYTES] && mask[line_byte]) begin
        model_data[set][way][line_byte*8+:8] = data[line_byte*8+:8];
      end
    end
    model_state[set][way] = MESI_M;
  endtask

  // Two drains in consecutive cycles, on other banks of one line, with an invalidation offered at
  // each cycle around them. A granted drain writes before the snoop reads the line, and a drain
  // offered while the snoop waits is refused. The snoop leaves the way invalid for the next fill.
  task automatic case_drain_pair();
    localparam set_index_t SET = set_index_t'(52);
    localparam way_index_t WAY = way_index_t'(2);
    localparam logic [BANK_COUNT-1:0] BANKS_A = 8'b0000_0011;
    localparam logic [BANK_COUNT-1:0] BANKS_B = 8'b0000_1100;
    int state_write;
    int start;
    int between;
    int both;
    response_t response;
    cache_tag_t tag;
    line_data_t data_a;
    line_data_t data_b;
    line_mask_t mask_a;
    line_mask_t mask_b;
    logic granted_a;
    logic granted_b;
    tag = cache_tag_t'($urandom);
    between = 0;
    both = 0;
    for (int offset = 0; offset < 5; offset++) begin
      fill(SET, WAY, tag, MESI_E, random_line(), state_write);
      wait_cycles(PIN_CYCLES + 2);
      data_a = random_line();
      data_b = random_line();
      mask_a = {$urandom, $urandom};
      mask_b = {$urandom, $urandom};
      fork
        begin
          // A in TAG, then B in TAG while A is in DATA
          @(negedge clk);
          agu_dc_bank_req_valid_tag[0] = 1'b1;
          agu_dc_bank_req_tag[0] = '{banks: BANKS_A, set: SET, way: WAY, drain: 1'b1, yields: '0};
          #1;
          granted_a = dc_agu_bank_grant_tag[0];
          @(negedge clk);
          agu_dc_bank_req_tag[0] = '{banks: BANKS_B, set: SET, way: WAY, drain: 1'b1, yields: '0};
          #1;
          granted_b = dc_agu_bank_grant_tag[0];
          @(negedge clk);
          agu_dc_bank_req_valid_tag[0] = 1'b0;
          agu_dc_drain_write_valid_wb = granted_a;
          agu_dc_drain_write_wb = '{set: SET, way: WAY, banks: BANKS_A};
          sb_dc_drain_data = data_a;
          sb_dc_drain_mask = mask_a;
          @(negedge clk);
          agu_dc_drain_write_valid_wb = granted_b;
          agu_dc_drain_write_wb = '{set: SET, way: WAY, banks: BANKS_B};
          sb_dc_drain_data = data_b;
          sb_dc_drain_mask = mask_b;
          @(negedge clk);
          agu_dc_drain_write_valid_wb = 1'b0;
        end
        begin
          wait_cycles(offset);
          start_snoop(SNOOP_INV, line_of(tag, SET), start);
        end
      join
      if (granted_a) model_drain(SET, WAY, BANKS_A, data_a, mask_a);
      if (granted_b) model_drain(SET, WAY, BANKS_B, data_b, mask_b);
      if (granted_a && !granted_b) between++;
      if (granted_a && granted_b) both++;
      if (!granted_a && granted_b) fail("the younger drain was granted without the older one");
      wait_response(response);
      $display("[%0d] snoop offered at offset %0d: drains granted %b%b, answered after %0d cycles",
               cycle, offset, granted_a, granted_b, response.first_push - start);
      check_snoop(SNOOP_INV, line_of(tag, SET), response);
    end
    if (between == 0 || both == 0) begin
      fail($sformatf("snoop between the drains %0d times, after both %0d times", between, both));
    end
  endtask

  // Snoop tags come from the load pipe's copy, or from pipe 0's with the load pipe off. Every
  // pipe whose port is free reads another set in each cycle, so a compare on the wrong copy
  // would see the wrong set's tags.
  task automatic case_copy();
    int blocks_seen[PIPE_COUNT];
    foreach (blocks_seen[pipe]) blocks_seen[pipe] = 0;
    for (int round = 0; round < 16; round++) begin
      bit enable;
      int expected_copy;
      int start;
      int state_write;
      int busy_cycles;
      response_t response;
      set_index_t set;
      cache_tag_t tag;
      mesi_e state;
      enable = (round % 2) == 0;
      expected_copy = enable ? LOAD_PIPE : 0;
      set = set_index_t'(2 * round);
      tag = cache_tag_t'($urandom);
      state = mesi_e'(1 + (round / 2) % 3);
      fill(set, way_index_t'($urandom_range(WAY_COUNT - 1, 0)), tag, state, random_line(),
           state_write);
      fill(set ^ 6'd1, way_index_t'($urandom_range(WAY_COUNT - 1, 0)), tag,
           mesi_e'($urandom_range(3, 1)), random_line(), state_write);
      wait_cycles(PIN_CYCLES + 2);
      load_pipe_enable = enable;
      start_snoop((round % 4) < 2 ? SNOOP_SHARED : SNOOP_INV, line_of(tag, set), start);
      busy_cycles = 0;
      while ((responses.size() == 0) && (busy_cycles < 40)) begin
        #1;
        for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
          agu_dc_tag_read_valid_ag[pipe] = !dc_agu_tag_block_ag[pipe];
          agu_dc_tag_read_set_ag[pipe] = set ^ 6'd1;
        end
        if (dc_agu_tag_block_ag != '0) begin
          if (dc_agu_tag_block_ag != (PIPE_COUNT'(1) << expected_copy)) begin
            fail($sformatf("load pipe %s: snoop blocked tag ports %b, expected pipe %0d only",
                           enable ? "on" : "off", dc_agu_tag_block_ag, expected_copy));
          end
          blocks_seen[expected_copy]++;
        end
        @(negedge clk);
        busy_cycles++;
      end
      agu_dc_tag_read_valid_ag = '0;
      wait_response(response);
      check_snoop((round % 4) < 2 ? SNOOP_SHARED : SNOOP_INV, line_of(tag, set), response);
    end
    load_pipe_enable = 1'b1;
    $display("[%0d] snoop tag reads on the load pipe's copy %0d, on pipe 0's copy %0d", cycle,
             blocks_seen[LOAD_PIPE], blocks_seen[0]);
    if ((blocks_seen[LOAD_PIPE] != 8) || (blocks_seen[0] != 8)) begin
      fail("each snoop must block exactly one tag port for one cycle");
    end
  endtask

  // SnpAckData with the register held: beat 0 stays until taken, then beat 1 follows. Loads
  // on the banks of a beat not yet taken are refused, the other banks serve loads.
  task automatic case_backpressure();
    int holds[4] = '{1, 2, 5, 9};
    int refused;
    int served;
    refused = 0;
    served = 0;
    foreach (holds[index]) begin
      for (int held_beat = 0; held_beat < BEAT_COUNT; held_beat++) begin
        int start;
        int state_write;
        int beat0_cycle;
        int beat1_cycle;
        set_index_t set;
        way_index_t way;
        cache_tag_t tag;
        line_data_t data;
        response_t response;
        set = set_index_t'(8 * index + 2 * held_beat + 1);
        way = way_index_t'($urandom_range(WAY_COUNT - 1, 0));
        tag = cache_tag_t'($urandom);
        data = random_line();
        fill(set, way, tag, MESI_M, data, state_write);
        wait_cycles(PIN_CYCLES + 2);
        start_snoop(held_beat == 0 ? SNOOP_SHARED : SNOOP_INV, line_of(tag, set), start);
        ready_held = 1;

        // Wait for the beat to hold, then keep it for the chosen number of cycles
        while (!(coh_top_sresp_valid && (coh_top_sresp.beat == held_beat[0]))) begin
          if (coh_top_sresp_valid && (coh_top_sresp.beat == 1'b0)) begin
            ready_held = 0;
          end
          @(negedge clk);
        end
        ready_held = 1;
        for (int hold = 0; hold < holds[index]; hold++) begin
          logic [BANK_COUNT-1:0] bank;
          bit expected;
          bank = BANK_COUNT'(1) << $urandom_range(BANK_COUNT - 1, 0);
          agu_dc_bank_req_valid_tag[LOAD_PIPE] = 1'b1;
          agu_dc_bank_req_tag[LOAD_PIPE] = '{banks: bank, set: set ^ 6'd1, way: way,
                                             drain: 1'b0, yields: '0};
          #1;
          expected = (held_beat == 0) ? ((bank & 8'hF0) == '0) : 1'b1;
          if (dc_agu_bank_grant_tag[LOAD_PIPE] !== expected) begin
            fail($sformatf("beat %0d held: load on banks %b granted %b, expected %b", held_beat,
                           bank, dc_agu_bank_grant_tag[LOAD_PIPE], expected));
          end
          if (expected) served++;
          else refused++;
          @(negedge clk);
          agu_dc_bank_req_valid_tag[LOAD_PIPE] = 1'b0;
        end
        beat0_cycle = -1;
        beat1_cycle = -1;
        ready_held = 0;
        wait_response(response);
        $display("[%0d] beat %0d held %0d cycles: response %s after %0d cycles", cycle, held_beat,
                 holds[index], response.op.name(), response.first_push - start);
        check_snoop(held_beat == 0 ? SNOOP_SHARED : SNOOP_INV, line_of(tag, set), response);
      end
    end
    $display("[%0d] loads refused on a waiting beat's banks %0d, served beside it %0d", cycle,
             refused, served);
    if ((refused == 0) || (served == 0)) begin
      fail("the held beats met no refused and served loads");
    end
  endtask

  // Reservation rules and the LR hold
  task automatic lr(line_addr_t line);
    @(negedge clk);
    sb_coh_lr_valid = 1'b1;
    sb_coh_lr_line  = line;
    @(negedge clk);
    sb_coh_lr_valid = 1'b0;
  endtask

  task automatic sc();
    @(negedge clk);
    sb_coh_sc_valid = 1'b1;
    @(negedge clk);
    sb_coh_sc_valid = 1'b0;
  endtask

  task automatic expect_resv(logic valid, line_addr_t line, string when);
    if ((coh_sb_resv_valid !== valid) || (valid && (coh_sb_resv_line !== line))) begin
      fail($sformatf(
           "reservation %b %h %s, expected %b %h",
           coh_sb_resv_valid,
           coh_sb_resv_line,
           when,
           valid,
           line
           ));
    end
  endtask

  task automatic case_resv();
    int state_write;
    int start;
    int lr_cycle;
    response_t response;
    cache_tag_t tag;
    line_addr_t line;
    tag  = cache_tag_t'($urandom);
    line = line_of(tag, 60);
    fill(set_index_t'(60), way_index_t'(0), tag, MESI_M, random_line(), state_write);
    wait_cycles(PIN_CYCLES + 2);
    expect_resv(1'b0, line, "after reset");

    // LR sets, SC clears
    lr(line);
    expect_resv(1'b1, line, "after LR");
    sc();
    expect_resv(1'b0, line, "after SC");

    // SnpShared keeps the reservation and is held by the window
    lr(line);
    lr_cycle = cycle;
    start_snoop(SNOOP_SHARED, line, start);
    wait_response(response);
    $display("[%0d] SnpShared under an LR hold answered %0d cycles after the LR", cycle,
             response.first_push - lr_cycle);
    if (response.first_push < lr_cycle + LR_HOLD_CYCLES) begin
      fail("SnpShared answered inside the LR hold");
    end
    if (response.first_push > lr_cycle + LR_HOLD_CYCLES + IDLE_LATENCY + 3) begin
      fail("SnpShared held past the LR hold");
    end
    check_snoop(SNOOP_SHARED, line, response);
    expect_resv(1'b1, line, "after SnpShared");

    // An SC ends the hold at once
    lr(line);
    lr_cycle = cycle;
    start_snoop(SNOOP_INV, line, start);
    wait_cycles(10);
    sc();
    wait_response(response);
    $display("[%0d] SnpInv after the SC answered %0d cycles after the LR", cycle,
             response.first_push - lr_cycle);
    if (response.first_push > lr_cycle + 12 + IDLE_LATENCY + 3) begin
      fail("snoop still held after the SC");
    end
    check_snoop(SNOOP_INV, line, response);

    // SnpInv of the reserved line clears it, after its hold
    fill(set_index_t'(60), way_index_t'(0), tag, MESI_E, random_line(), state_write);
    wait_cycles(PIN_CYCLES + 2);
    lr(line);
    lr_cycle = cycle;
    start_snoop(SNOOP_INV, line, start);
    wait_response(response);
    check_snoop(SNOOP_INV, line, response);
    expect_resv(1'b0, line, "after SnpInv");

    // An eviction of the line clears it
    fill(set_index_t'(60), way_index_t'(0), tag, MESI_S, random_line(), state_write);
    lr(line);
    evict(set_index_t'(60), way_index_t'(0));
    gone_lines.delete();
    expect_resv(1'b0, line, "after eviction");

    // A spinning LR cannot hold one snoop past its budget
    fill(set_index_t'(60), way_index_t'(0), tag, MESI_M, random_line(), state_write);
    wait_cycles(PIN_CYCLES + 2);
    lr(line);
    lr_cycle = cycle;
    start_snoop(SNOOP_INV, line, start);
    fork
      begin
        for (int spin = 0; spin < 12; spin++) begin
          wait_cycles(20);
          if (coh_sb_resv_valid) begin
            lr(line);
          end
        end
      end
      wait_response(response);
    join_any
    $display("[%0d] SnpInv against a spinning LR answered %0d cycles after the first LR", cycle,
             response.first_push - lr_cycle);
    if (response.first_push > lr_cycle + LR_HOLD_CYCLES + IDLE_LATENCY + 3) begin
      fail("a spinning LR held the snoop twice");
    end
    wait fork;
    check_snoop(SNOOP_INV, line, response);
  endtask

  // A snoop held by a pin still waits once for an LR that the fill served
  task automatic case_pin_lr();
    int state_write;
    int start;
    int lr_cycle;
    response_t response;
    cache_tag_t tag;
    line_addr_t line;
    tag  = cache_tag_t'($urandom);
    line = line_of(tag, 62);
    fill(set_index_t'(62), way_index_t'(7), tag, MESI_M, random_line(), state_write);
    start_snoop(SNOOP_INV, line, start);
    wait_cycles(5);
    lr(line);
    lr_cycle = cycle;
    wait_cycles(30);
    sc();
    wait_response(response);
    $display("[%0d] snoop held by a pin and an LR answered %0d cycles after the fill", cycle,
             response.first_push - state_write);
    if (response.first_push < lr_cycle + 30) begin
      fail("snoop took the line before the SC of the LR the fill served");
    end
    if (response.first_push > lr_cycle + 32 + IDLE_LATENCY + 3) begin
      fail("snoop held after the SC");
    end
    check_snoop(SNOOP_INV, line, response);
  endtask

  // Spin on LR and SC to a pinned line while a snoop to it waits
  task automatic case_pin_lr_spin();
    int state_write;
    int start;
    bit spinning;
    response_t response;
    cache_tag_t tag;
    line_addr_t line;
    tag  = cache_tag_t'($urandom);
    line = line_of(tag, 61);
    fill(set_index_t'(61), way_index_t'(5), tag, MESI_M, random_line(), state_write);
    start_snoop(SNOOP_INV, line, start);
    spinning = 1'b1;
    fork
      while (spinning) begin
        lr(line);
        sc();
      end
    join_none
    wait_response(response);
    spinning = 1'b0;
    wait_cycles(6);
    $display("[%0d] snoop under a spinning LR answered %0d cycles after the fill", cycle,
             response.first_push - state_write);
    if (response.first_push > state_write + PIN_CYCLES + LR_HOLD_CYCLES + IDLE_LATENCY + 8) begin
      fail("snoop held again after its pin and its LR hold");
    end
    check_snoop(SNOOP_INV, line, response);
  endtask

  initial begin
    if (!$value$plusargs("case=%s", case_name)) begin
      case_name = "snoop_states";
    end
    $display("[0] case %s", case_name);
    idle_inputs();
    for (int set = 0; set < SET_COUNT; set++) begin
      for (int way = 0; way < WAY_COUNT; way++) begin
        model_state[set][way] = MESI_I;
      end
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    case (case_name)
      "snoop_states": case_states();
      "snoop_victim": case_victim();
      "snoop_pin": case_pin();
      "snoop_drain": case_drain();
      "snoop_drain_pair": case_drain_pair();
      "snoop_resv": case_resv();
      "snoop_pin_lr": case_pin_lr();
      "snoop_pin_lr_spin": case_pin_lr_spin();
      "snoop_copy": case_copy();
      "snoop_backpressure": case_backpressure();
      default: fail($sformatf("unknown case %s", case_name));
    endcase
    wait_cycles(5);

    if (errors != 0) begin
      $display("TEST dc.%s FAIL %0d mismatches, first: %s", case_name, errors, first_error);
    end else begin
      $display("TEST dc.%s PASS", case_name);
    end
    $finish;
  end

  // Stop a hung case
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST dc.%s FAIL watchdog after %0d cycles", case_name, WATCHDOG_CYCLES);
    $finish;
  end

endmodule
