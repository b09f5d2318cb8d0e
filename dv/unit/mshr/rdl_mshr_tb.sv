// MSHR and coherence agent testbench

module rdl_mshr_tb;
  import rdl_pkg::*;

  localparam int unsigned HALF_WIDTH = LINE_WIDTH / BEAT_COUNT;
  localparam longint WATCHDOG_CYCLES = 3000;
  localparam longint NEVER = -1000;
  localparam int unsigned MSHR_ALLOC_LIMIT = 2;

  `include "tb_rdl_mshr_ports.svh"

  // The cache reports no snoop invalidations here
  assign dc_mshr_snoop_inv_valid = 1'b0;
  assign dc_mshr_snoop_inv_line = '0;

  // Coherence agent ports
  logic coh_top_req_valid;
  cluster_req_t coh_top_req;
  logic top_coh_req_ready;
  logic top_coh_resp_valid;
  cluster_resp_t top_coh_resp;
  logic coh_top_resp_ready;
  logic top_coh_snoop_valid;
  cluster_snoop_t top_coh_snoop;
  logic coh_top_snoop_ready;
  logic coh_top_sresp_valid;
  cluster_sresp_t coh_top_sresp;
  logic top_coh_sresp_ready;
  logic coh_dc_snoop_valid;
  cluster_snoop_t coh_dc_snoop;
  logic coh_sb_resv_valid;
  line_addr_t coh_sb_resv_line;
  logic [BEAT_COUNT-1:0] coh_dc_snoop_data_wait;

  rdl_coh u_coh (
      .clk_i,
      .rst_ni,
      .mshr_coh_req_valid_i(mshr_coh_req_valid),
      .mshr_coh_req_i(mshr_coh_req),
      .coh_mshr_req_ready_o(coh_mshr_req_ready),
      .coh_mshr_resp_valid_o(coh_mshr_resp_valid),
      .coh_mshr_resp_o(coh_mshr_resp),
      .mshr_coh_resp_ready_i(mshr_coh_resp_ready),
      .mshr_coh_grant_ack_valid_i(mshr_coh_grant_ack_valid),
      .mshr_coh_grant_ack_i(mshr_coh_grant_ack),
      .coh_mshr_grant_ack_ready_o(coh_mshr_grant_ack_ready),
      .coh_mshr_snoop_line_o(coh_mshr_snoop_line),
      .mshr_coh_victim_hit_i(mshr_coh_victim_hit),
      .mshr_coh_victim_data_i(mshr_top_victim_data),
      .coh_dc_snoop_valid_o(coh_dc_snoop_valid),
      .coh_dc_snoop_o(coh_dc_snoop),
      .dc_coh_snoop_accept_i(1'b0),
      .dc_coh_snoop_pinned_i(1'b0),
      .dc_coh_snoop_result_valid_i(1'b0),
      .dc_coh_snoop_state_i(MESI_I),
      .dc_coh_snoop_data_i('0),
      .coh_dc_snoop_data_wait_o(coh_dc_snoop_data_wait),
      .dc_coh_line_gone_valid_i(1'b0),
      .dc_coh_line_gone_i('0),
      .sb_coh_lr_valid_i(1'b0),
      .sb_coh_lr_line_i('0),
      .sb_coh_sc_valid_i(1'b0),
      .coh_sb_resv_valid_o(coh_sb_resv_valid),
      .coh_sb_resv_line_o(coh_sb_resv_line),
      .coh_top_req_valid_o(coh_top_req_valid),
      .coh_top_req_o(coh_top_req),
      .top_coh_req_ready_i(top_coh_req_ready),
      .top_coh_resp_valid_i(top_coh_resp_valid),
      .top_coh_resp_i(top_coh_resp),
      .coh_top_resp_ready_o(coh_top_resp_ready),
      .top_coh_snoop_valid_i(top_coh_snoop_valid),
      .top_coh_snoop_i(top_coh_snoop),
      .coh_top_snoop_ready_o(coh_top_snoop_ready),
      .coh_top_snoop_inv_o(),
      .coh_top_sresp_valid_o(coh_top_sresp_valid),
      .coh_top_sresp_o(coh_top_sresp),
      .top_coh_sresp_ready_i(top_coh_sresp_ready)
  );

  // Random numbers
  longint unsigned rng_state;

  function automatic int unsigned random_below(int unsigned limit);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return int'((rng_state >> 11) % longint'(limit));
  endfunction

  function automatic bit chance(int unsigned percent);
    return random_below(100) < percent;
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int word = 0; word < LINE_WIDTH / 32; word++) begin
      value[word*32+:32] = random_below(32'hffff_ffff);
    end
    return value;
  endfunction

  // Test settings
  string test_name;
  int unsigned request_percent;
  int unsigned same_line_percent;
  int unsigned merge_percent;
  int unsigned want_m_percent;
  int unsigned upgrade_percent;
  int unsigned dirty_percent;
  int unsigned set_pool;
  int unsigned tag_pool;
  int unsigned line_ready_percent;
  int unsigned victim_stall_percent;
  int unsigned oldest_way_percent;
  bit prefer_dirty_victim;
  int unsigned req_ready_percent;
  int unsigned sresp_ready_percent;
  int unsigned resp_idle_percent;
  int unsigned grant_delay_max;
  int unsigned put_ack_delay_min;
  int unsigned put_ack_delay_max;
  bit grants_first;
  bit prefill_dirty;
  int unsigned burst_count;
  int unsigned group_percent;
  longint traffic_cycles;
  longint reset_cycle;

  // Run state
  longint cycle;
  longint last_progress;
  bit failed;
  string fail_reason;
  bit traffic_on;

  // Coverage counts
  int unsigned count_alloc;
  int unsigned count_merge;
  int unsigned count_same_cycle;
  int unsigned count_refused;
  int unsigned count_dirty_evict;
  int unsigned count_clean_evict;
  int unsigned count_upgrade;
  int unsigned count_demoted;
  int unsigned count_fill;
  int unsigned count_fill_before_put_ack;
  int unsigned count_get_after_put_ack;
  int unsigned count_resets;
  int unsigned count_miss_while_put_held;
  int unsigned count_get_held;
  int unsigned count_hold_refill;
  int unsigned count_same_three;
  int unsigned count_third_refused;
  int unsigned count_three_new[4];

  // Victim hold script state
  typedef enum int {
    HOLD_SETUP,
    HOLD_MISS_OTHER,
    HOLD_WAIT_EVICT,
    HOLD_MISS_LINE,
    HOLD_KEEP,
    HOLD_WAIT_FILL,
    HOLD_DONE
  } hold_step_e;

  localparam int unsigned HOLD_ROUNDS = 2;
  localparam int unsigned HOLD_EXTRA_CYCLES = 20;
  localparam int unsigned HOLD_MIN_HELD_CYCLES = 20;

  bit hold_requests;
  hold_step_e hold_step;
  int unsigned hold_round;
  longint hold_release_at;
  line_addr_t hold_line;
  line_addr_t hold_other;
  line_data_t hold_data;
  bit hold_refilled;

  task automatic fail(string reason);
    if (!failed) begin
      failed = 1'b1;
      fail_reason = $sformatf("cycle %0d: %s", cycle, reason);
      $display("[%0d] error: %s", cycle, reason);
    end
  endtask

  // Cache model
  cache_tag_t cache_tag[SET_COUNT][WAY_COUNT];
  mesi_e cache_state[SET_COUNT][WAY_COUNT];
  line_data_t cache_data[SET_COUNT][WAY_COUNT];
  cache_tag_t old_tag[SET_COUNT][WAY_COUNT];
  mesi_e old_state[SET_COUNT][WAY_COUNT];
  longint visible_from[SET_COUNT][WAY_COUNT];
  longint evicted_at[SET_COUNT][WAY_COUNT];
  bit fill_reserved[SET_COUNT][WAY_COUNT];
  bit evict_offered[SET_COUNT][WAY_COUNT];
  bit upgrade_reserved[SET_COUNT][WAY_COUNT];
  int unsigned evicts_waiting[SET_COUNT];

  function automatic line_addr_t make_line(int unsigned set, cache_tag_t tag);
    return {tag, set_index_t'(set)};
  endfunction

  function automatic set_index_t set_of(line_addr_t line);
    return line[SET_INDEX_WIDTH-1:0];
  endfunction

  function automatic cache_tag_t tag_of(line_addr_t line);
    return line[LINE_ADDR_WIDTH-1:SET_INDEX_WIDTH];
  endfunction

  task automatic cache_write(int unsigned set, int unsigned way, cache_tag_t tag, mesi_e state,
                             line_data_t data, longint from_cycle);
    old_tag[set][way] = cache_tag[set][way];
    old_state[set][way] = cache_state[set][way];
    cache_tag[set][way] = tag;
    cache_state[set][way] = state;
    cache_data[set][way] = data;
    visible_from[set][way] = from_cycle;
  endtask

  // A pipe reads tags two cycles before it asks for an MSHR
  function automatic int pipe_view(line_addr_t line, output mesi_e state);
    int unsigned set = set_of(line);
    for (int way = 0; way < WAY_COUNT; way++) begin
      cache_tag_t tag = cache_tag[set][way];
      mesi_e seen = cache_state[set][way];
      if (visible_from[set][way] > cycle - 2) begin
        tag  = old_tag[set][way];
        seen = old_state[set][way];
      end
      if (seen != MESI_I && tag == tag_of(line)) begin
        state = seen;
        return way;
      end
    end
    state = MESI_I;
    return -1;
  endfunction

  // Pending cache answers
  typedef enum int {
    EVENT_RESP,
    EVENT_WRITE,
    EVENT_DONE
  } cache_event_e;

  typedef struct {
    longint at;
    cache_event_e kind;
    int id;
    dc_line_resp_t resp;
  } cache_event_t;

  bit line_valid_before;
  bit line_ready_before;
  dc_line_req_t line_before;

  cache_event_t cache_events[$];

  // MSHR model
  typedef struct {
    bit valid;
    line_addr_t line;
    bit want_m;
    bit upgrade;
    int unsigned way;
    longint alloc;
    bit get_sent;
    bit granted;
    logic [2:0] grant;
    line_data_t grant_data;
    bit written;
    bit done_seen;
    longint done;
    bit acked;
  } model_mshr_t;

  model_mshr_t model_mshr[MSHR_COUNT];

  function automatic bit model_busy(int unsigned id);
    return model_mshr[id].valid && (cycle > model_mshr[id].alloc) &&
        (!model_mshr[id].done_seen || cycle <= model_mshr[id].done + 2);
  endfunction

  function automatic int model_find(line_addr_t line);
    for (int id = 0; id < MSHR_COUNT; id++) begin
      if (model_mshr[id].valid && model_mshr[id].line == line) begin
        return id;
      end
    end
    return -1;
  endfunction

  // Lines that left dirty and are not yet acknowledged
  typedef struct {
    line_data_t data;
    bit put_seen;
    int unsigned victim;
  } dirty_line_t;

  dirty_line_t dirty_lines[line_addr_t];

  // L2 model
  line_data_t memory[line_addr_t];
  bit line_locked[line_addr_t];

  typedef struct {
    bit valid;
    logic [1:0] op;
    bit holds_shared;
    line_addr_t line;
    longint ready_at;
    bit granted;
  } l2_txn_t;

  l2_txn_t l2_txn[MSHR_COUNT];

  typedef struct {
    int unsigned victim;
    longint ready_at;
  } put_ack_t;

  put_ack_t put_acks[$];
  bit resp_presented;
  cluster_resp_t resp_message;
  bit second_beat_pending;
  cluster_resp_t second_beat;
  bit fill_half[BEAT_COUNT];
  bit fill_half_start[BEAT_COUNT];
  int unsigned fill_owner;
  bit put_first_seen;
  cluster_req_t put_first;
  bit req_stalled;
  cluster_req_t req_stalled_message;
  bit ack_stalled;
  cluster_sresp_t ack_stalled_message;
  bit sresp_held;
  cluster_sresp_t sresp_held_message;

  function automatic line_data_t memory_read(line_addr_t line);
    line_data_t value;
    if (memory.exists(line)) begin
      return memory[line];
    end
    for (int word = 0; word < LINE_WIDTH / 32; word++) begin
      value[word*32+:32] = (32'(line) * 32'h9e37_79b1) ^ (32'(word) * 32'h85eb_ca6b) ^ 32'h5bd1_e995;
    end
    return value;
  endfunction

  // Clear every model
  task automatic clear_models();
    for (int set = 0; set < SET_COUNT; set++) begin
      evicts_waiting[set] = 0;
      for (int way = 0; way < WAY_COUNT; way++) begin
        cache_tag[set][way] = '0;
        cache_state[set][way] = MESI_I;
        cache_data[set][way] = '0;
        old_tag[set][way] = '0;
        old_state[set][way] = MESI_I;
        visible_from[set][way] = NEVER;
        evicted_at[set][way] = NEVER;
        fill_reserved[set][way] = 1'b0;
        upgrade_reserved[set][way] = 1'b0;
        evict_offered[set][way] = 1'b0;
      end
    end
    cache_events.delete();
    line_valid_before = 1'b0;
    line_ready_before = 1'b0;
    for (int id = 0; id < MSHR_COUNT; id++) begin
      model_mshr[id] = '{default: '0};
      l2_txn[id] = '{default: '0};
    end
    dirty_lines.delete();
    line_locked.delete();
    put_acks.delete();
    resp_presented = 1'b0;
    second_beat_pending = 1'b0;
    fill_half[0] = 1'b0;
    fill_half[1] = 1'b0;
    put_first_seen = 1'b0;
    req_stalled = 1'b0;
    ack_stalled = 1'b0;
    sresp_held = 1'b0;
  endtask

  // Fill every way with a dirty line
  task automatic prefill();
    for (int set = 0; set < SET_COUNT; set++) begin
      for (int way = 0; way < WAY_COUNT; way++) begin
        cache_write(set, way, cache_tag_t'(32'h100 + way), MESI_M, random_line(), NEVER);
      end
    end
  endtask

  // Drive the pipes
  int unsigned burst_left;

  // Send new lines on every pipe at once, at a rate that alternates between heavy and light so
  // the number of free MSHRs sweeps its range
  task automatic drive_group();
    int unsigned percent = ((cycle / 150) % 2 == 0) ? group_percent : group_percent / 6;
    if (!chance(percent)) begin
      return;
    end
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      line_addr_t line;
      mesi_e seen;
      int way;
      bit fresh;
      int unsigned tries = 0;
      do begin
        line = make_line(random_below(SET_COUNT), cache_tag_t'(32'h200 + random_below(tag_pool)));
        way = pipe_view(line, seen);
        fresh = (seen == MESI_I) && (model_find(line) < 0);
        for (int lower = 0; lower < pipe; lower++) begin
          if (agu_mshr_req_data[lower].line_addr == line) begin
            fresh = 1'b0;
          end
        end
        tries++;
      end while (!fresh && tries < 20);
      if (!fresh) begin
        continue;
      end
      agu_mshr_req_valid_data[pipe] = 1'b1;
      agu_mshr_req_data[pipe] = '{
          line_addr: line,
          want_m: chance(want_m_percent),
          holds_shared: 1'b0,
          shared_way: way_index_t'(random_below(WAY_COUNT))
      };
    end
  endtask

  task automatic drive_requests();
    agu_mshr_req_valid_data = '0;
    agu_mshr_req_data = '0;
    if (!traffic_on) begin
      return;
    end
    if (test_name == "victim_hold") begin
      drive_hold_script();
      return;
    end
    if (group_percent != 0) begin
      drive_group();
      return;
    end
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      line_addr_t line;
      mesi_e seen;
      int way;
      bit pick_merge = chance(merge_percent);
      // A burst sends no more new lines in a cycle than can be allocated, so none is refused
      if (burst_count != 0) begin
        if (burst_left == 0 || pipe >= MSHR_ALLOC_LIMIT) begin
          continue;
        end
      end else if (!chance(request_percent)) begin
        continue;
      end
      // Copy the request of a random lower pipe
      if (pipe != 0 && (agu_mshr_req_valid_data & ((1 << pipe) - 1)) != '0 &&
          chance(same_line_percent)) begin
        int source;
        do begin
          source = random_below(pipe);
        end while (!agu_mshr_req_valid_data[source]);
        agu_mshr_req_valid_data[pipe] = 1'b1;
        agu_mshr_req_data[pipe] = agu_mshr_req_data[source];
        continue;
      end
      line = make_line(
          random_below(
              set_pool
          ) * (SET_COUNT / set_pool),
          cache_tag_t'(32'h200 + random_below(
              tag_pool))
      );
      if (burst_count != 0) begin
        int unsigned index = burst_count - burst_left;
        line = make_line((set_pool == 1) ? 0 : index * (SET_COUNT / burst_count),
                         cache_tag_t'(32'h200 + index));
      end
      if (pick_merge) begin
        int id = random_below(MSHR_COUNT);
        if (model_busy(id)) begin
          line = model_mshr[id].line;
        end
      end
      way = pipe_view(line, seen);
      if (seen == MESI_I) begin
        agu_mshr_req_valid_data[pipe] = 1'b1;
        agu_mshr_req_data[pipe] = '{
            line_addr: line,
            want_m: chance(want_m_percent),
            holds_shared: 1'b0,
            shared_way: way_index_t'(random_below(WAY_COUNT))
        };
      end else if (seen == MESI_S && chance(upgrade_percent)) begin
        agu_mshr_req_valid_data[pipe] = 1'b1;
        agu_mshr_req_data[pipe] = '{
            line_addr: line,
            want_m: 1'b1,
            holds_shared: 1'b1,
            shared_way: way_index_t'(way)
        };
      end
      if (burst_count != 0 && agu_mshr_req_valid_data[pipe]) begin
        burst_left--;
      end
    end
  endtask

  // Drive the cache side
  task automatic drive_cache();
    int unsigned set = mshr_dc_victim_set;
    int unsigned candidates[$];
    // Ready is a register that rises a cycle after the request, never twice in a row
    dc_mshr_line_ready = line_valid_before && !line_ready_before && chance(line_ready_percent);
    dc_mshr_line_resp_valid = 1'b0;
    dc_mshr_line_resp = '0;
    dc_mshr_line_done = 1'b0;
    foreach (cache_events[index]) begin
      if (cache_events[index].at == cycle) begin
        if (cache_events[index].kind == EVENT_DONE) begin
          dc_mshr_line_done = 1'b1;
        end else if (cache_events[index].kind == EVENT_RESP) begin
          dc_mshr_line_resp_valid = 1'b1;
          dc_mshr_line_resp = cache_events[index].resp;
        end
      end
    end
    for (int way = 0; way < WAY_COUNT; way++) begin
      if (!mshr_dc_victim_exclude[way]) begin
        candidates.push_back(way);
      end
    end
    dc_mshr_victim_valid = (candidates.size() != 0) && !chance(victim_stall_percent);
    if (!(line_valid_before && !line_ready_before)) begin
      for (int way = 0; way < WAY_COUNT; way++) begin
        evict_offered[set][way] = 1'b0;
      end
    end
    dc_mshr_victim_way   = '0;
    dc_mshr_victim_state = MESI_I;
    if (candidates.size() != 0) begin
      int unsigned way = candidates[random_below(candidates.size())];
      // Prefer the way changed longest ago, as a pseudo-LRU would
      if (chance(oldest_way_percent)) begin
        foreach (candidates[index]) begin
          if (visible_from[set][candidates[index]] < visible_from[set][way]) begin
            way = candidates[index];
          end
        end
      end
      // Offer a dirty way first, else the lowest allowed way
      if (prefer_dirty_victim) begin
        way = candidates[0];
        foreach (candidates[index]) begin
          if (cache_state[set][candidates[index]] == MESI_M) begin
            way = candidates[index];
            break;
          end
        end
      end
      dc_mshr_victim_way = way_index_t'(way);
      dc_mshr_victim_state = cache_state[set][way];
      evict_offered[set][way] = evict_offered[set][way] || dc_mshr_victim_valid;
    end
  endtask

  // Drive the L2 side
  task automatic drive_l2();
    top_coh_req_ready = chance(req_ready_percent) && !hold_requests;
    top_coh_sresp_ready = chance(sresp_ready_percent);
    top_coh_snoop_valid = 1'b0;
    top_coh_snoop = '0;
    if (!resp_presented && !chance(resp_idle_percent)) begin
      int grant_id = -1;
      int put_ack_index = -1;
      int start = random_below(MSHR_COUNT);
      for (int n = 0; n < MSHR_COUNT; n++) begin
        int id = (start + n) % MSHR_COUNT;
        if (grant_id < 0 && l2_txn[id].valid && !l2_txn[id].granted &&
            l2_txn[id].ready_at <= cycle && !line_locked.exists(
                l2_txn[id].line
            )) begin
          grant_id = id;
        end
      end
      foreach (put_acks[index]) begin
        if (put_ack_index < 0 && put_acks[index].ready_at <= cycle) begin
          put_ack_index = index;
        end
      end
      if (second_beat_pending && (put_ack_index < 0 || chance(70))) begin
        resp_presented = 1'b1;
        resp_message   = second_beat;
      end else if (put_ack_index >= 0 && (grant_id < 0 || second_beat_pending ||
                                          (!grants_first && chance(
              50
          )))) begin
        resp_presented = 1'b1;
        resp_message = '0;
        resp_message.op = RESP_PUT_ACK;
        resp_message.txn_id = txn_id_t'(TXN_VICTIM_BASE + put_acks[put_ack_index].victim);
      end else if (grant_id >= 0 && !second_beat_pending) begin
        l2_txn_t txn = l2_txn[grant_id];
        line_data_t data = memory_read(txn.line);
        resp_presented = 1'b1;
        resp_message = '0;
        resp_message.txn_id = txn_id_t'(grant_id);
        if (txn.op == REQ_GET_S) begin
          resp_message.op = chance(50) ? RESP_GRANT_S : RESP_GRANT_E;
        end else if (txn.holds_shared) begin
          resp_message.op = RESP_GRANT_M_CLEAN;
        end else begin
          resp_message.op = RESP_GRANT_M;
        end
        if (resp_message.op != RESP_GRANT_M_CLEAN) begin
          resp_message.data = data[HALF_WIDTH-1:0];
          second_beat = resp_message;
          second_beat.beat = 1'b1;
          second_beat.data = data[LINE_WIDTH-1:HALF_WIDTH];
        end
      end
    end
    top_coh_resp_valid = resp_presented;
    top_coh_resp = resp_message;
  endtask

  // Check the pipe answers against the model
  int alloc_pipe[PIPE_COUNT];

  task automatic check_requests();
    bit taken[MSHR_COUNT] = '{default: 1'b0};
    int new_lines = 0;
    int free_before = 0;
    int same_leader = -1;
    int distinct_new = 0;
    for (int k = 0; k < MSHR_COUNT; k++) begin
      if (!model_mshr[k].valid) begin
        free_before++;
      end
    end
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      mshr_resp_t answer = mshr_agu_resp_data[pipe];
      line_addr_t line = agu_mshr_req_data[pipe].line_addr;
      int id = model_find(line);
      int leader = -1;
      alloc_pipe[pipe] = -1;
      if (!agu_mshr_req_valid_data[pipe]) begin
        if (answer.accepted) begin
          fail($sformatf("pipe %0d answered without a request", pipe));
        end
        continue;
      end
      for (int lower = pipe - 1; lower >= 0; lower--) begin
        if (agu_mshr_req_valid_data[lower] && agu_mshr_req_data[lower].line_addr == line) begin
          leader = lower;
        end
      end
      if (id >= 0) begin
        if (model_busy(id)) begin
          if (!answer.accepted || answer.id != mshr_id_t'(id)) begin
            fail($sformatf("pipe %0d line %h should merge into MSHR %0d", pipe, line, id));
          end
          count_merge++;
        end else if (answer.accepted) begin
          fail($sformatf("pipe %0d line %h accepted while MSHR %0d still holds it", pipe, line, id
               ));
        end
      end else if (leader >= 0) begin
        if (answer != mshr_agu_resp_data[leader]) begin
          fail($sformatf("pipes %0d and %0d asked for one new line and got different answers",
                         leader, pipe));
        end
        if (answer.accepted) begin
          count_same_cycle++;
          if (pipe == 2 && leader == 0 && agu_mshr_req_data[1].line_addr == line &&
              agu_mshr_req_valid_data[1]) begin
            count_same_three++;
          end
        end
      end else begin
        int free_count = 0;
        new_lines++;
        distinct_new++;
        for (int k = 0; k < MSHR_COUNT; k++) begin
          if (!model_mshr[k].valid && !taken[k]) begin
            free_count++;
          end
        end
        if (new_lines > MSHR_ALLOC_LIMIT) begin
          if (answer.accepted) begin
            fail($sformatf("pipe %0d got a third new MSHR in one cycle", pipe));
          end
          if (free_count != 0) begin
            count_third_refused++;
          end
        end else if (free_count == 0) begin
          if (answer.accepted) begin
            fail($sformatf("pipe %0d accepted with no free MSHR", pipe));
          end
          count_refused++;
        end else if (!answer.accepted) begin
          fail($sformatf("pipe %0d refused with %0d free MSHRs", pipe, free_count));
        end else if (model_mshr[answer.id].valid || taken[answer.id]) begin
          fail($sformatf("pipe %0d given MSHR %0d, which is in use", pipe, answer.id));
        end else begin
          taken[answer.id] = 1'b1;
          alloc_pipe[pipe] = answer.id;
        end
      end
    end
    if (distinct_new == PIPE_COUNT && free_before <= 3) begin
      count_three_new[free_before]++;
    end
  endtask

  // Record new MSHRs
  task automatic apply_allocations();
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (alloc_pipe[pipe] >= 0) begin
        mshr_req_t request = agu_mshr_req_data[pipe];
        int id = alloc_pipe[pipe];
        int unsigned set = set_of(request.line_addr);
        bit upgrade = request.want_m && request.holds_shared;
        // An upgrade whose way is offered for eviction or was just evicted is a plain miss
        bit offered = mshr_dc_line_valid && mshr_dc_line.op == LINE_EVICT &&
            mshr_dc_line.set == set_index_t'(set) && mshr_dc_line.way == request.shared_way;
        if (upgrade && (offered || evicted_at[set][request.shared_way] >= cycle - 2)) begin
          upgrade = 1'b0;
          count_demoted++;
        end
        model_mshr[id] = '{default: '0};
        model_mshr[id].valid = 1'b1;
        model_mshr[id].line = request.line_addr;
        model_mshr[id].want_m = request.want_m;
        model_mshr[id].upgrade = upgrade;
        model_mshr[id].way = request.shared_way;
        model_mshr[id].alloc = cycle;
        if (upgrade) begin
          upgrade_reserved[set][request.shared_way] = 1'b1;
          count_upgrade++;
        end
        count_alloc++;
        last_progress = cycle;
      end
    end
  endtask

  // Check a line operation
  task automatic check_line_operation();
    dc_line_req_t op = mshr_dc_line;
    int unsigned  set = op.set;
    int unsigned  way = op.way;
    line_addr_t   line = make_line(set, op.tag);
    if (line_valid_before && !line_ready_before && (!mshr_dc_line_valid || op != line_before)) begin
      fail("line request changed before it was taken");
    end
    line_valid_before = mshr_dc_line_valid;
    line_ready_before = dc_mshr_line_ready;
    line_before = op;
    if (!(mshr_dc_line_valid && dc_mshr_line_ready)) begin
      return;
    end
    last_progress = cycle;
    case (op.op)
      LINE_EVICT: begin
        int waiting = 0;
        for (int id = 0; id < MSHR_COUNT; id++) begin
          if (model_mshr[id].valid && !model_mshr[id].upgrade && !model_mshr[id].get_sent && set_of(
                  model_mshr[id].line
              ) == set_index_t'(set)) begin
            waiting++;
          end
        end
        if (waiting <= int'(evicts_waiting[set])) begin
          fail($sformatf("eviction in set %0d that no MSHR needs", set));
        end
        if (!evict_offered[set][way]) begin
          fail("eviction does not use a victim the cache offered");
        end
        if (fill_reserved[set][way] || upgrade_reserved[set][way]) begin
          fail($sformatf("eviction of reserved way %0d in set %0d", way, set));
        end
        cache_events.push_back('{at: cycle + 1, kind: EVENT_RESP, id: -1,
                               resp: '{
                                   tag: cache_tag[set][way],
                                   state: cache_state[set][way],
                                   data: cache_data[set][way]
                               }
                               });
        if (cache_state[set][way] == MESI_M) begin
          line_addr_t victim_line = make_line(set, cache_tag[set][way]);
          dirty_lines[victim_line] = '{data: cache_data[set][way], put_seen: 1'b0, victim: 0};
          count_dirty_evict++;
        end else begin
          count_clean_evict++;
        end
        cache_write(set, way, cache_tag[set][way], MESI_I, cache_data[set][way], cycle + 1);
        evicted_at[set][way] = cycle;
        fill_reserved[set][way] = 1'b1;
        evicts_waiting[set]++;
      end
      LINE_FILL: begin
        int id = fill_owner;
        mesi_e expected;
        if (!(fill_half[0] && fill_half[1])) begin
          fail("line fill without a full fill buffer");
          return;
        end
        case (cluster_resp_op_e'(model_mshr[id].grant))
          RESP_GRANT_S: expected = MESI_S;
          RESP_GRANT_E: expected = MESI_E;
          default: expected = MESI_M;
        endcase
        if (!model_mshr[id].valid || model_mshr[id].line != line) begin
          fail($sformatf("fill of line %h does not match MSHR %0d", line, id));
        end else if (op.state != expected) begin
          fail($sformatf("fill of line %h in state %0d, grant asks %0d", line, op.state, expected));
        end else if (op.data != model_mshr[id].grant_data) begin
          fail($sformatf("fill of line %h carries the wrong data", line));
        end else if (!fill_reserved[set][way] || cache_state[set][way] != MESI_I) begin
          fail($sformatf("fill of line %h into way %0d that was not evicted for it", line, way));
        end
        for (int other = 0; other < WAY_COUNT; other++) begin
          if (other != way && cache_state[set][other] != MESI_I &&
              cache_tag[set][other] == op.tag) begin
            fail($sformatf("fill of line %h duplicates way %0d", line, other));
          end
        end
        fill_half[0] = 1'b0;
        fill_half[1] = 1'b0;
        model_mshr[id].written = 1'b1;
        model_mshr[id].way = way;
        check_hold_refill(line, op.data);
        if (put_acks.size() != 0) begin
          count_fill_before_put_ack++;
        end
        cache_events.push_back('{at: cycle + 1, kind: EVENT_WRITE, id: id, resp: '0});
        cache_events.push_back('{at: cycle + 2, kind: EVENT_DONE, id: id, resp: '0});
      end
      LINE_UPGRADE: begin
        int found = -1;
        for (int id = 0; id < MSHR_COUNT; id++) begin
          if (model_mshr[id].valid && model_mshr[id].upgrade && model_mshr[id].granted &&
              !model_mshr[id].written && model_mshr[id].line == line &&
              model_mshr[id].way == way) begin
            found = id;
          end
        end
        if (found < 0) begin
          fail($sformatf("upgrade of line %h way %0d has no granted MSHR", line, way));
          return;
        end
        if (op.state != MESI_M || cache_state[set][way] != MESI_S ||
            cache_tag[set][way] != op.tag) begin
          fail($sformatf("upgrade of line %h does not find it in S", line));
        end
        model_mshr[found].written = 1'b1;
        cache_write(set, way, cache_tag[set][way], MESI_M, cache_data[set][way], cycle + 1);
        cache_events.push_back('{at: cycle + 1, kind: EVENT_DONE, id: found, resp: '0});
      end
      default: fail("unknown line operation");
    endcase
  endtask

  // Apply tag writes and done pulses due this cycle
  task automatic apply_line_events();
    foreach (cache_events[index]) begin
      cache_event_t item = cache_events[index];
      int id = item.id;
      if (item.at != cycle || item.kind == EVENT_RESP) begin
        continue;
      end
      if (item.kind == EVENT_WRITE) begin
        int unsigned set = set_of(model_mshr[id].line);
        mesi_e state;
        case (cluster_resp_op_e'(model_mshr[id].grant))
          RESP_GRANT_S: state = MESI_S;
          RESP_GRANT_E: state = MESI_E;
          default: state = MESI_M;
        endcase
        cache_write(set, model_mshr[id].way, tag_of(model_mshr[id].line), state,
                    model_mshr[id].grant_data, cycle + 1);
      end else begin
        int unsigned set = set_of(model_mshr[id].line);
        fill_reserved[set][model_mshr[id].way] = 1'b0;
        upgrade_reserved[set][model_mshr[id].way] = 1'b0;
        model_mshr[id].done_seen = 1'b1;
        model_mshr[id].done = cycle;
        count_fill++;
      end
    end
  endtask

  // Check the request channel
  task automatic check_cluster_requests();
    cluster_req_t message = coh_top_req;
    if (coh_top_req_valid != mshr_coh_req_valid || coh_top_req != mshr_coh_req ||
        coh_mshr_req_ready != top_coh_req_ready) begin
      fail("request channel is not passed straight through");
    end
    if (req_stalled && (!coh_top_req_valid || message != req_stalled_message)) begin
      fail("request changed while stalled");
    end
    req_stalled = coh_top_req_valid && !top_coh_req_ready;
    req_stalled_message = message;
    if (!(coh_top_req_valid && top_coh_req_ready)) begin
      return;
    end
    last_progress = cycle;
    if (put_first_seen) begin
      if (message.op != REQ_PUT_M || !message.beat || message.txn_id != put_first.txn_id ||
          message.line_addr != put_first.line_addr) begin
        fail("PutM beat 0 was not followed by its beat 1");
      end
    end
    case (message.op)
      REQ_GET_S, REQ_GET_M: begin
        int id = message.txn_id;
        int unsigned set = set_of(message.line_addr);
        if (id >= MSHR_COUNT || !model_mshr[id].valid || model_mshr[id].get_sent ||
            model_mshr[id].line != message.line_addr) begin
          fail($sformatf("Get for line %h with txn %0d matches no MSHR", message.line_addr, id));
          return;
        end
        if ((message.op == REQ_GET_M) != model_mshr[id].want_m ||
            message.holds_shared != model_mshr[id].upgrade) begin
          fail($sformatf("Get for line %h has the wrong kind", message.line_addr));
        end
        if (!model_mshr[id].upgrade) begin
          if (evicts_waiting[set] == 0) begin
            fail($sformatf("Get for line %h before its victim was evicted", message.line_addr));
          end else begin
            evicts_waiting[set]--;
          end
        end
        if (dirty_lines.exists(message.line_addr)) begin
          fail($sformatf("Get for line %h before the PutAck of its write-back", message.line_addr));
        end
        model_mshr[id].get_sent = 1'b1;
        l2_txn[id] = '{
            valid: 1'b1,
            op: message.op,
            holds_shared: message.holds_shared,
            line: message.line_addr,
            ready_at: cycle + 1 + random_below(grant_delay_max + 1),
            granted: 1'b0
        };
      end
      REQ_PUT_M: begin
        int victim = int'(message.txn_id) - TXN_VICTIM_BASE;
        if (victim < 0 || victim >= VICTIM_COUNT) begin
          fail("PutM with a bad txn id");
          return;
        end
        if (!message.beat) begin
          put_first_seen = 1'b1;
          put_first = message;
          if (!dirty_lines.exists(
                  message.line_addr
              ) || dirty_lines[message.line_addr].put_seen) begin
            fail($sformatf("PutM for line %h that was not evicted dirty", message.line_addr));
          end
        end else begin
          line_data_t data = {message.data, put_first.data};
          if (!put_first_seen) begin
            fail("PutM beat 1 without beat 0");
          end else if (dirty_lines.exists(message.line_addr)) begin
            if (dirty_lines[message.line_addr].data != data) begin
              fail($sformatf("PutM for line %h carries the wrong data", message.line_addr));
            end
            dirty_lines[message.line_addr].put_seen = 1'b1;
            dirty_lines[message.line_addr].victim = victim;
            memory[message.line_addr] = data;
            put_acks.push_back('{victim: victim,
                               ready_at:
                               cycle
                               +
                               put_ack_delay_min
                               +
                               random_below
                               (
                                   put_ack_delay_max - put_ack_delay_min + 1
                               )
                               });
          end
          put_first_seen = 1'b0;
        end
      end
      default: fail("unknown request op");
    endcase
  endtask

  // Check the response channel
  task automatic check_cluster_responses();
    if (coh_mshr_resp_valid != top_coh_resp_valid || coh_mshr_resp != top_coh_resp ||
        coh_top_resp_ready != mshr_coh_resp_ready) begin
      fail("response channel is not passed straight through");
    end
    if (!top_coh_resp_valid) begin
      return;
    end
    if (resp_message.op == RESP_PUT_ACK && !coh_top_resp_ready) begin
      fail("PutAck not taken at once");
    end
    if (resp_message.op != RESP_PUT_ACK && resp_message.op != RESP_GRANT_M_CLEAN &&
        coh_top_resp_ready == fill_half_start[resp_message.beat]) begin
      fail($sformatf(
           "grant beat %0d ready %0d with the fill half %s",
           resp_message.beat,
           coh_top_resp_ready,
           fill_half_start[resp_message.beat] ? "full" : "free"
           ));
    end
    if (!coh_top_resp_ready) begin
      return;
    end
    last_progress  = cycle;
    resp_presented = 1'b0;
    if (resp_message.op == RESP_PUT_ACK) begin
      int victim = int'(resp_message.txn_id) - TXN_VICTIM_BASE;
      foreach (dirty_lines[line]) begin
        if (dirty_lines[line].put_seen && int'(dirty_lines[line].victim) == victim) begin
          dirty_lines.delete(line);
          break;
        end
      end
      foreach (put_acks[index]) begin
        if (int'(put_acks[index].victim) == victim) begin
          put_acks.delete(index);
          break;
        end
      end
    end else begin
      int id = resp_message.txn_id;
      if (!resp_message.beat) begin
        model_mshr[id].granted = 1'b1;
        model_mshr[id].grant = resp_message.op;
        l2_txn[id].granted = 1'b1;
        line_locked[l2_txn[id].line] = 1'b1;
      end
      if (resp_message.op != RESP_GRANT_M_CLEAN) begin
        model_mshr[id].grant_data[resp_message.beat*HALF_WIDTH+:HALF_WIDTH] = resp_message.data;
        fill_half[resp_message.beat] = 1'b1;
        fill_owner = id;
        second_beat_pending = !resp_message.beat;
      end
    end
  endtask

  // Check the GrantAck channel and the snoop response register
  task automatic check_grant_acks();
    cluster_sresp_t message;

    // Check that a stalled GrantAck holds at the MSHR
    if (ack_stalled && (!mshr_coh_grant_ack_valid || mshr_coh_grant_ack != ack_stalled_message))
    begin
      fail("GrantAck changed while stalled");
    end
    ack_stalled = mshr_coh_grant_ack_valid && !coh_mshr_grant_ack_ready;
    ack_stalled_message = mshr_coh_grant_ack;

    // Compare the port with the register model
    if (coh_top_sresp_valid !== sresp_held) begin
      fail($sformatf("snoop response port valid %0d, model register holds %0d",
                     coh_top_sresp_valid, sresp_held));
    end else if (sresp_held && coh_top_sresp != sresp_held_message) begin
      fail($sformatf("snoop response port carries txn %0d line %h, model holds txn %0d line %h",
                     coh_top_sresp.txn_id, coh_top_sresp.line_addr, sresp_held_message.txn_id,
                     sresp_held_message.line_addr));
    end

    // No snoop is sent here, so only a held GrantAck may lower the ready
    if (coh_mshr_grant_ack_ready !== !sresp_held) begin
      fail($sformatf("GrantAck ready %0d while the model register holds %0d",
                     coh_mshr_grant_ack_ready, sresp_held));
    end

    // Let the L2 take the held GrantAck. Match it by its line, because its MSHR may already
    // have sent a new Get with the same txn id.
    if (coh_top_sresp_valid && top_coh_sresp_ready) begin
      last_progress = cycle;
      message = coh_top_sresp;
      if (message.op != SRESP_GRANT_ACK || !line_locked.exists(message.line_addr)) begin
        fail($sformatf("GrantAck for line %h reached the L2 without a grant", message.line_addr));
      end else begin
        int id = message.txn_id;
        line_locked.delete(message.line_addr);
        if (id < MSHR_COUNT && l2_txn[id].valid && l2_txn[id].granted &&
            l2_txn[id].line == message.line_addr) begin
          l2_txn[id].valid = 1'b0;
        end
      end
      sresp_held = 1'b0;
    end

    // Load a GrantAck that the agent accepts
    if (!(mshr_coh_grant_ack_valid && coh_mshr_grant_ack_ready)) begin
      return;
    end
    last_progress = cycle;
    message = mshr_coh_grant_ack;
    if (message.op != SRESP_GRANT_ACK || message.txn_id >= MSHR_COUNT) begin
      fail("snoop response that is not a GrantAck of an MSHR");
    end else begin
      int id = message.txn_id;
      if (!model_mshr[id].valid || !model_mshr[id].done_seen || model_mshr[id].acked ||
          model_mshr[id].line != message.line_addr) begin
        fail($sformatf("GrantAck for txn %0d line %h out of turn", id, message.line_addr));
      end
      model_mshr[id].acked = 1'b1;
    end
    sresp_held = 1'b1;
    sresp_held_message = message;
  endtask

  // Free MSHRs whose busy time and GrantAck are over
  task automatic retire_model_mshrs();
    for (int id = 0; id < MSHR_COUNT; id++) begin
      if (model_mshr[id].valid && model_mshr[id].done_seen && model_mshr[id].acked &&
          cycle >= model_mshr[id].done + 2) begin
        model_mshr[id].valid = 1'b0;
      end
    end
  endtask

  // Check the victim exclusion
  task automatic check_exclusion();
    int unsigned set = mshr_dc_victim_set;
    for (int way = 0; way < WAY_COUNT; way++) begin
      bit reserved = fill_reserved[set][way] || upgrade_reserved[set][way];
      if (mshr_dc_victim_exclude[way] != reserved) begin
        fail($sformatf(
             "set %0d way %0d exclude %0d, model reserves %0d",
             set,
             way,
             mshr_dc_victim_exclude[way],
             reserved
             ));
      end
    end
  endtask

  // Dirty some lines as stores would
  task automatic make_dirty();
    int unsigned set;
    int unsigned way;
    // The cache refuses drains while a line request is offered
    if (!chance(dirty_percent) || mshr_dc_line_valid) begin
      return;
    end
    set = random_below(set_pool) * (SET_COUNT / set_pool);
    way = random_below(WAY_COUNT);
    if ((cache_state[set][way] == MESI_E || cache_state[set][way] == MESI_M) &&
        !fill_reserved[set][way] && !upgrade_reserved[set][way] &&
        visible_from[set][way] <= cycle - 3) begin
      cache_state[set][way] = MESI_M;
      cache_data[set][way]  = random_line();
    end
  endtask

  // Evict dirty line X by a miss on Y in its set, hold its PutM by backpressure, then miss on X
  task automatic hold_request(line_addr_t line, bit want_m);
    agu_mshr_req_valid_data[0] = 1'b1;
    agu_mshr_req_data[0] = '{
        line_addr: line,
        want_m: want_m,
        holds_shared: 1'b0,
        shared_way: way_index_t'(random_below(WAY_COUNT))
    };
  endtask

  task automatic drive_hold_script();
    int unsigned set;
    mesi_e seen;
    case (hold_step)
      HOLD_SETUP: begin
        set = 5 + 20 * hold_round;
        hold_line = make_line(set, cache_tag_t'(32'h300 + hold_round));
        hold_other = make_line(set, cache_tag_t'(32'h380 + hold_round));
        hold_data = random_line();
        cache_write(set, 0, tag_of(hold_line), MESI_M, hold_data, NEVER);
        hold_requests = 1'b1;
        hold_refilled = 1'b0;
        hold_step = HOLD_MISS_OTHER;
        $display("[%0d] round %0d: line %h dirty in set %0d, miss on %h", cycle, hold_round,
                 hold_line, set, hold_other);
      end
      HOLD_MISS_OTHER: begin
        if (model_find(hold_other) >= 0) begin
          hold_step = HOLD_WAIT_EVICT;
        end else begin
          hold_request(hold_other, 1'b0);
        end
      end
      HOLD_WAIT_EVICT: begin
        if (dirty_lines.exists(hold_line)) begin
          hold_step = HOLD_MISS_LINE;
        end
      end
      HOLD_MISS_LINE: begin
        if (model_find(hold_line) >= 0) begin
          if (dirty_lines.exists(hold_line) && !dirty_lines[hold_line].put_seen) begin
            count_miss_while_put_held++;
          end
          hold_release_at = cycle + HOLD_EXTRA_CYCLES;
          hold_step = HOLD_KEEP;
          $display("[%0d] round %0d: miss on %h taken while its PutM waits", cycle, hold_round,
                   hold_line);
        end else if ((pipe_view(
                hold_line, seen
            ) < 0) && mshr_coh_req_valid && (mshr_coh_req.op == REQ_PUT_M) &&
                (mshr_coh_req.line_addr == hold_line)) begin
          hold_request(hold_line, hold_round[0]);
        end
      end
      HOLD_KEEP: begin
        if (cycle >= hold_release_at) begin
          hold_requests = 1'b0;
          hold_step = HOLD_WAIT_FILL;
          $display("[%0d] round %0d: request channel released", cycle, hold_round);
        end
      end
      HOLD_WAIT_FILL: begin
        if (hold_refilled && (model_find(hold_line) < 0) && (model_find(hold_other) < 0)) begin
          hold_round++;
          hold_step = (hold_round == HOLD_ROUNDS) ? HOLD_DONE : HOLD_SETUP;
        end
      end
      default: ;
    endcase
  endtask

  // Count cycles in which the Get for X could have gone but was held for the PutAck
  task automatic observe_hold();
    int id;
    if (test_name != "victim_hold" || hold_step != HOLD_WAIT_FILL) begin
      return;
    end
    id = model_find(hold_line);
    if (id < 0 || model_mshr[id].get_sent || !dirty_lines.exists(
            hold_line
        ) || !dirty_lines[hold_line].put_seen) begin
      return;
    end
    if (!top_coh_req_ready || coh_top_req_valid || mshr_dc_line_valid || evicts_waiting[set_of(
            hold_line
        )] == 0) begin
      return;
    end
    for (int other = 0; other < MSHR_COUNT; other++) begin
      if (other != id && model_mshr[other].valid && !model_mshr[other].get_sent) begin
        return;
      end
    end
    count_get_held++;
  endtask

  // Check that the refill of X carries the data it was evicted with
  task automatic check_hold_refill(line_addr_t line, line_data_t data);
    if (test_name != "victim_hold" || line != hold_line || hold_step < HOLD_KEEP) begin
      return;
    end
    if (data != hold_data) begin
      fail($sformatf("line %h came back without the data it was evicted with", line));
    end else begin
      count_hold_refill++;
      hold_refilled = 1'b1;
    end
  endtask

  function automatic bit model_idle();
    for (int id = 0; id < MSHR_COUNT; id++) begin
      if (model_mshr[id].valid) begin
        return 1'b0;
      end
    end
    return (dirty_lines.size() == 0) && (cache_events.size() == 0) && !resp_presented &&
        !sresp_held;
  endfunction

  // Check that a written-back line stays in its victim entry until the PutAck, because the
  // request port skid reads PutM data from there
  task automatic check_victim_hold();
    foreach (dirty_lines[line]) begin
      if (dirty_lines[line].put_seen &&
          mshr_top_victim_data[dirty_lines[line].victim] != dirty_lines[line].data) begin
        fail($sformatf("victim %0d lost line %h before its PutAck", dirty_lines[line].victim, line
             ));
      end
    end
  endtask

  // One cycle of checks after the inputs settle
  task automatic check_cycle();
    observe_hold();
    if (mshr_busy !== mshr_busy) begin
      fail("busy has unknown bits");
    end
    for (int id = 0; id < MSHR_COUNT; id++) begin
      if (mshr_busy[id] != model_busy(id)) begin
        fail($sformatf("busy[%0d] is %0d, model says %0d", id, mshr_busy[id], model_busy(id)));
      end
    end
    if (coh_top_snoop_ready) begin
      fail("snoop ready is high");
    end
    if (coh_dc_snoop_data_wait !== '0) begin
      fail($sformatf("snoop data wait is %b with no SnpAckData in flight", coh_dc_snoop_data_wait));
    end
    fill_half_start = fill_half;
    check_exclusion();
    check_requests();
    check_line_operation();
    apply_line_events();
    check_cluster_requests();
    check_victim_hold();
    check_cluster_responses();
    check_grant_acks();
    apply_allocations();
    retire_model_mshrs();
    make_dirty();
    cache_events = cache_events.find(item) with (item.at > cycle);
  endtask

  // Settings per test
  task automatic configure();
    request_percent = 30;
    same_line_percent = 20;
    merge_percent = 20;
    want_m_percent = 30;
    upgrade_percent = 50;
    dirty_percent = 30;
    set_pool = 4;
    tag_pool = 14;
    line_ready_percent = 70;
    victim_stall_percent = 10;
    oldest_way_percent = 70;
    req_ready_percent = 70;
    sresp_ready_percent = 70;
    resp_idle_percent = 20;
    grant_delay_max = 20;
    put_ack_delay_min = 1;
    put_ack_delay_max = 30;
    grants_first = 1'b0;
    prefill_dirty = 1'b0;
    prefer_dirty_victim = 1'b0;
    hold_requests = 1'b0;
    hold_step = HOLD_SETUP;
    hold_round = 0;
    burst_count = 0;
    group_percent = 0;
    traffic_cycles = 4000;
    reset_cycle = -1;
    case (test_name)
      "single": begin
        request_percent = 2;
        line_ready_percent = 100;
        victim_stall_percent = 0;
        req_ready_percent = 100;
        sresp_ready_percent = 100;
        resp_idle_percent = 0;
        grant_delay_max = 3;
      end
      "merge": begin
        request_percent = 40;
        same_line_percent = 60;
        merge_percent = 70;
        set_pool = 2;
        tag_pool = 10;
      end
      "full": begin
        request_percent = 90;
        same_line_percent = 0;
        merge_percent = 0;
        set_pool = 64;
        tag_pool = 40;
        grant_delay_max = 60;
      end
      "dirty": begin
        dirty_percent = 90;
        want_m_percent = 60;
        put_ack_delay_min = 40;
        put_ack_delay_max = 120;
        grants_first = 1'b1;
      end
      "all_dirty": begin
        prefill_dirty = 1'b1;
        burst_count = 8;
        set_pool = 64;
        tag_pool = 200;
        merge_percent = 0;
        same_line_percent = 0;
        put_ack_delay_min = 300;
        put_ack_delay_max = 400;
        grants_first = 1'b1;
        traffic_cycles = 50;
      end
      "all_dirty_one_set": begin
        prefill_dirty = 1'b1;
        oldest_way_percent = 100;
        burst_count = 8;
        set_pool = 1;
        tag_pool = 200;
        merge_percent = 0;
        same_line_percent = 0;
        put_ack_delay_min = 300;
        put_ack_delay_max = 400;
        grants_first = 1'b1;
        traffic_cycles = 50;
      end
      "same_line3": begin
        request_percent = 40;
        same_line_percent = 100;
        merge_percent = 0;
        set_pool = 8;
        tag_pool = 30;
      end
      "three_lines": begin
        group_percent = 60;
        merge_percent = 0;
        same_line_percent = 0;
        tag_pool = 200;
        grant_delay_max = 30;
        traffic_cycles = 6000;
      end
      "reset": begin
        reset_cycle = 1500;
        line_ready_percent = 50;
      end
      "victim_hold": begin
        dirty_percent = 0;
        prefer_dirty_victim = 1'b1;
        victim_stall_percent = 0;
        put_ack_delay_min = 60;
        put_ack_delay_max = 90;
        grants_first = 1'b1;
        traffic_cycles = 1500;
      end
      default: begin
        if (!test_name.substr(0, 5).compare("random")) begin
          request_percent = 45;
          line_ready_percent = 50;
          req_ready_percent = 50;
          sresp_ready_percent = 50;
          resp_idle_percent = 30;
          tag_pool = 12;
        end else begin
          fail($sformatf("unknown test %s", test_name));
        end
      end
    endcase
  endtask

  // Per-test coverage that must be reached
  task automatic check_coverage();
    if (count_alloc == 0 || count_fill == 0) begin
      fail("no miss was served");
    end
    case (test_name)
      "merge": if (count_same_cycle == 0 || count_merge == 0) fail("no merge was seen");
      "full":  if (count_refused == 0) fail("the MSHRs never filled up");
      "same_line3": if (count_same_three == 0) fail("no three misses to one new line in a cycle");
      "three_lines": begin
        for (int free = 0; free < 4; free++) begin
          if (count_three_new[free] == 0) begin
            fail($sformatf("no three new lines in a cycle with %0d MSHRs free", free));
          end
        end
        if (count_third_refused == 0) fail("no third line was refused with MSHRs free");
      end
      "dirty": begin
        if (count_dirty_evict == 0) fail("no dirty eviction");
        if (count_fill_before_put_ack == 0) fail("no grant went ahead of a PutAck");
      end
      "all_dirty": begin
        if (count_alloc != 8 || count_dirty_evict != 8) fail("burst did not make 8 dirty misses");
        if (count_fill_before_put_ack == 0) fail("no grant went ahead of a PutAck");
      end
      "all_dirty_one_set": begin
        if (count_alloc != 8 || count_dirty_evict != 8) fail("burst did not make 8 dirty misses");
        if (count_fill_before_put_ack == 0) fail("no grant went ahead of a PutAck");
      end
      "reset": if (count_resets == 0) fail("reset was not applied");
      "victim_hold": begin
        if (hold_round != HOLD_ROUNDS) fail("the victim hold rounds did not finish");
        if (count_miss_while_put_held != HOLD_ROUNDS) fail("no miss arrived while its PutM waited");
        if (count_get_held < HOLD_MIN_HELD_CYCLES) fail("the Get was never held on a free channel");
        if (count_hold_refill != HOLD_ROUNDS) fail("the held line did not come back");
      end
      default: ;
    endcase
    if (!test_name.substr(0, 5).compare("random")) begin
      if (count_dirty_evict == 0 || count_upgrade == 0 || count_merge == 0) begin
        fail("random traffic missed dirty evictions, upgrades or merges");
      end
    end
  endtask

  // Main sequence
  initial begin
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ (longint'(seed) << 17) ^ longint'(seed);
    failed = 1'b0;
    cycle = 0;
    configure();
    $display("mshr.%s: seed %0d, %0d traffic cycles", test_name, seed, traffic_cycles);
    clear_models();
    if (prefill_dirty) begin
      prefill();
    end
    burst_left = burst_count;
    traffic_on = 1'b0;
    idle_pipe_and_cache(1'b0);
    top_coh_req_ready = 1'b0;
    top_coh_resp_valid = 1'b0;
    top_coh_resp = '0;
    top_coh_snoop_valid = 1'b0;
    top_coh_snoop = '0;
    top_coh_sresp_ready = 1'b0;
    rst_ni = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    last_progress = 0;
    traffic_on = 1'b1;

    while (!failed) begin
      @(negedge clk_i);
      cycle++;
      if (cycle == reset_cycle) begin
        $display("[%0d] reset in mid-traffic", cycle);
        rst_ni = 1'b0;
        clear_models();
        count_resets++;
        agu_mshr_req_valid_data = '0;
        top_coh_resp_valid = 1'b0;
        dc_mshr_line_resp_valid = 1'b0;
        dc_mshr_line_done = 1'b0;
        repeat (3) @(negedge clk_i);
        cycle += 3;
        rst_ni = 1'b1;
        #1;
        if (mshr_busy != '0 || mshr_coh_req_valid || mshr_dc_line_valid ||
            mshr_coh_grant_ack_valid || coh_top_sresp_valid || coh_dc_snoop_data_wait != '0) begin
          fail("unit not idle after reset");
        end
        last_progress = cycle;
      end
      if (cycle == traffic_cycles) begin
        $display("[%0d] traffic stops, draining", cycle);
        traffic_on = 1'b0;
      end
      if (cycle % 1000 == 0) begin
        $display("[%0d] %0d misses, %0d merges, %0d fills, %0d dirty evictions", cycle,
                 count_alloc, count_merge, count_fill, count_dirty_evict);
      end
      drive_requests();
      drive_cache();
      drive_l2();
      #1;
      check_cycle();
      if (!traffic_on && model_idle() && mshr_busy == '0) begin
        break;
      end
      if (cycle - last_progress > WATCHDOG_CYCLES) begin
        fail("no progress, the unit hangs");
      end
    end

    // Let the bound checkers sample the failing cycle before the run stops
    if (failed) begin
      repeat (2) @(posedge clk_i);
    end
    if (!failed) begin
      check_coverage();
    end
    $display("mshr.%s: %0d misses, %0d merges (%0d same cycle), %0d refused, %0d upgrades",
             test_name, count_alloc, count_merge, count_same_cycle, count_refused, count_upgrade);
    $display("mshr.%s: %0d clean and %0d dirty evictions, %0d demoted upgrades, %0d fills",
             test_name, count_clean_evict, count_dirty_evict, count_demoted, count_fill);
    $display("mshr.%s: %0d three-pipe merges, three new lines with 0 to 3 free: %0d %0d %0d %0d, %0d third lines refused with MSHRs free",
             test_name, count_same_three, count_three_new[0], count_three_new[1],
             count_three_new[2], count_three_new[3], count_third_refused);
    if (test_name == "victim_hold") begin
      $display(
          "mshr.%s: %0d rounds, %0d misses behind a held PutM, %0d cycles with the Get held, %0d refills checked",
          test_name, hold_round, count_miss_while_put_held, count_get_held, count_hold_refill);
    end
    if (failed) begin
      $display("TEST mshr.%s FAIL %s", test_name, fail_reason);
    end else begin
      $display("TEST mshr.%s PASS", test_name);
    end
    $finish;
  end

endmodule
