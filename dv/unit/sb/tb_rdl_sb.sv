// Store buffer testbench

module tb_rdl_sb;
  import rdl_pkg::*;
  import rdl_ring_model_pkg::*;

  localparam int unsigned PIPE_LATENCY = 3;
  localparam int unsigned LINE_POOL_SIZE = 3;
  localparam int unsigned MAX_ERRORS = 8;
  localparam int unsigned LINE_DW_COUNT = LINE_BYTES / DW_BYTES;

  typedef enum int {
    M_REQUEST,
    M_WAIT_FILL,
    M_WAIT_FREE
  } drain_state_e;

  typedef struct {
    int index;
    line_addr_t line;
    logic [7:0] bytes[LINE_BYTES];
    line_mask_t mask;
    bit closed;
    int commits[$];
  } model_entry_t;

  // Drain between its grant and its result
  typedef struct {
    int index;
    int result_cycle;
    logic [BANK_COUNT-1:0] banks;
    bit behind;
  } flight_t;

  typedef struct {
    int id;
    line_addr_t line;
    line_mask_t mask;
    logic [7:0] bytes[LINE_BYTES];
  } commit_record_t;

  typedef struct {
    logic overlap;
    logic hit;
    wait_t wait_on;
    byte_mask_t load_mask;
    data_t lanes;
    data_t lanes_merged;
    int index;
    int dw;
  } fwd_expect_t;

  // Knobs of one test case
  string test_name;
  int unsigned cycles;
  int unsigned commit_percent;
  int unsigned grant_percent;
  int unsigned fwd_percent;
  int unsigned reset_period;
  int unsigned done_percent;
  int unsigned miss_percent;

  // Design ports
  logic clk_i;
  logic rst_ni;
  logic sq_sb_commit_valid_i;
  sb_commit_t sq_sb_commit_i;
  logic sb_sq_commit_ready_o;
  logic sb_agu_drain_valid_ag_o;
  logic sb_agu_drain_urgent_ag_o;
  sb_drain_req_t sb_agu_drain_ag_o;
  logic agu_sb_drain_grant_ag_i;
  logic agu_sb_drain_result_valid_wb_i;
  sb_drain_result_t agu_sb_drain_result_wb_i;
  sb_index_t sb_agu_drain_head_o;
  line_data_t sb_dc_drain_data_o;
  line_mask_t sb_dc_drain_mask_o;
  logic [PIPE_COUNT-1:0] agu_sb_fwd_valid_tag_i;
  fwd_req_t [PIPE_COUNT-1:0] agu_sb_fwd_tag_i;
  fwd_resp_t [PIPE_COUNT-1:0] sb_agu_fwd_data_o;
  logic [MSHR_COUNT-1:0] mshr_sb_busy_i;
  logic [SB_DEPTH-1:0] sb_lq_valid_o;
  logic sb_top_empty_o;

  rdl_sb u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .sq_sb_commit_valid_i(sq_sb_commit_valid_i),
      .sq_sb_commit_i(sq_sb_commit_i),
      .sb_sq_commit_ready_o(sb_sq_commit_ready_o),
      .sb_agu_drain_valid_ag_o(sb_agu_drain_valid_ag_o),
      .sb_agu_drain_urgent_ag_o(sb_agu_drain_urgent_ag_o),
      .sb_agu_drain_ag_o(sb_agu_drain_ag_o),
      .agu_sb_drain_grant_ag_i(agu_sb_drain_grant_ag_i),
      .agu_sb_drain_result_valid_wb_i(agu_sb_drain_result_valid_wb_i),
      .agu_sb_drain_result_wb_i(agu_sb_drain_result_wb_i),
      .agu_sb_drain_way_wb_i('0),
      .sb_agu_drain_head_o(sb_agu_drain_head_o),
      .sb_dc_drain_data_o(sb_dc_drain_data_o),
      .sb_dc_drain_mask_o(sb_dc_drain_mask_o),
      .agu_sb_fwd_valid_tag_i(agu_sb_fwd_valid_tag_i),
      .agu_sb_fwd_tag_i(agu_sb_fwd_tag_i),
      .sb_agu_fwd_data_o(sb_agu_fwd_data_o),
      .mshr_sb_busy_i(mshr_sb_busy_i),
      .dc_way_drop_i('0),
      // verilator lint_off PINCONNECTEMPTY
      .sb_dc_head_way_o(),
      // verilator lint_on PINCONNECTEMPTY
      .sb_lq_valid_o(sb_lq_valid_o),
      .sb_top_empty_o(sb_top_empty_o),
      .top_sb_barrier_valid_i(1'b0),
      .top_sb_barrier_i('0),
      .sq_sb_head_i('0),
      .sb_lq_fence_active_o(),
      .dc_sb_drain_line_wb_i('0),
      .sb_coh_lr_valid_o(),
      .sb_coh_lr_line_o(),
      .sb_coh_sc_valid_o(),
      .coh_sb_resv_valid_i(1'b0),
      .coh_sb_resv_line_i('0),
      .sb_sq_atomic_check_valid_o(),
      .sb_sq_atomic_check_o(),
      .sq_sb_atomic_check_ready_i(1'b0),
      .sb_tlb_sfence_valid_o(),
      .sb_tlb_sfence_o(),
      .tlb_sb_sfence_done_i(1'b0),
      .sb_agu_wb_valid_o(),
      .sb_agu_wb_o(),
      .agu_sb_wb_ready_i(1'b0)
  );

  // Reference model, oldest entry first
  model_entry_t entries[$];
  ring_model #(SB_DEPTH) ring;
  drain_state_e drain_state;
  int request_position;
  flight_t flights[$];
  int fill_id;
  line_addr_t line_pool[LINE_POOL_SIZE];

  // Committed bytes waiting for their drain, per byte address, in commit order
  int pending_commits[string][$];
  commit_record_t commit_log[int];
  int next_commit_id;

  // Independent memory images: every commit applied in order, and every drain applied
  logic [7:0] memory_committed[string];
  logic [7:0] memory_drained[string];

  // Store stream from the SQ side, held until accepted
  bit holding;
  sb_commit_t held_commit;

  logic [PIPE_COUNT-1:0] fwd_pending;
  fwd_expect_t fwd_expect[PIPE_COUNT];

  int cycle;
  int errors;
  bit in_reset;
  int reset_left;
  int forced_grant_cycle;
  bit stream_one_line;

  // Coverage counters
  int n_commits;
  int n_merges;
  int n_drains;
  int n_full;
  int n_fwd_hit;
  int n_fwd_wait;
  int n_wait_fill;
  int n_wait_free;
  int n_resets;
  int n_grant_merge;
  int n_request_split;
  int n_back_to_back;
  int n_stale;
  int n_miss_behind;

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic string byte_key(line_addr_t line, int offset);
    return $sformatf("%h.%0d", line, offset);
  endfunction

  task automatic fail(string reason);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $display("[%0d] mismatch: %s", cycle, reason);
    end
  endtask

  task automatic model_reset();
    entries.delete();
    ring.reset();
    drain_state = M_REQUEST;
    request_position = 0;
    flights.delete();
    holding = 1'b0;
    fwd_pending = '0;
    pending_commits.delete();
    memory_committed.delete();
    memory_drained.delete();
  endtask

  task automatic drive_idle();
    sq_sb_commit_valid_i = 1'b0;
    sq_sb_commit_i = '0;
    agu_sb_drain_grant_ag_i = 1'b0;
    agu_sb_drain_result_valid_wb_i = 1'b0;
    agu_sb_drain_result_wb_i = '0;
    agu_sb_fwd_valid_tag_i = '0;
    agu_sb_fwd_tag_i = '0;
  endtask

  function automatic sb_commit_t random_commit();
    sb_commit_t commit;
    mem_size_e size;
    logic [DW_OFFSET_WIDTH-1:0] offset;
    line_addr_t line;
    size = mem_size_e'($urandom_range(0, 3));
    offset = DW_OFFSET_WIDTH'($urandom) & ~DW_OFFSET_WIDTH'((1 << size) - 1);
    line = stream_one_line ? line_pool[0] : line_pool[$urandom_range(0, LINE_POOL_SIZE-1)];
    commit.dw_addr = {line, BANK_INDEX_WIDTH'($urandom)};
    commit.byte_mask = size_byte_mask(size, offset);
    commit.lanes = {$urandom, $urandom};
    commit.way = '0;
    return commit;
  endfunction

  function automatic logic [BANK_COUNT-1:0] entry_banks(model_entry_t entry);
    logic [BANK_COUNT-1:0] banks;
    for (int dw = 0; dw < LINE_DW_COUNT; dw++) begin
      banks[dw] = entry.mask[dw*DW_BYTES+:DW_BYTES] != '0;
    end
    return banks;
  endfunction

  // The youngest entry takes a store of its line unless its drain has won a slot. An entry
  // whose drain is being requested takes it only into a doubleword it already holds.
  function automatic bit merge_allowed(sb_commit_t commit);
    int dw;
    if (entries.size() == 0) return 1'b0;
    if (entries[$].line != commit.dw_addr[DW_ADDR_WIDTH-1:BANK_INDEX_WIDTH]) return 1'b0;
    if (entries[$].closed) return 1'b0;
    if (request_position != entries.size() - 1) return 1'b1;
    dw = int'(commit.dw_addr[BANK_INDEX_WIDTH-1:0]);
    return entry_banks(entries[$]) [dw];
  endfunction

  function automatic bit drain_requested();
    return request_position < entries.size() && drain_state == M_REQUEST;
  endfunction

  function automatic fwd_expect_t expect_fwd(fwd_req_t req);
    fwd_expect_t answer;
    int found;
    int dw;
    byte_mask_t entry_bytes;
    answer.overlap = 1'b0;
    answer.hit = 1'b0;
    answer.wait_on = '{kind: WAIT_NONE, id: '0};
    answer.load_mask = req.byte_mask;
    answer.lanes = '0;
    found = -1;
    dw = int'(req.paddr[LINE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH]);
    answer.dw = dw;
    answer.index = -1;
    foreach (entries[k]) begin
      entry_bytes = entries[k].mask[dw*DW_BYTES+:DW_BYTES];
      if (entries[k].line == req.paddr[PADDR_WIDTH-1:LINE_OFFSET_WIDTH]
          && (entry_bytes & req.byte_mask) != '0) begin
        found = k;
      end
    end
    if (found >= 0) begin
      entry_bytes = entries[found].mask[dw*DW_BYTES+:DW_BYTES];
      answer.overlap = 1'b1;
      answer.index = entries[found].index;
      if ((req.byte_mask & ~entry_bytes) != '0) begin
        answer.wait_on = '{kind: WAIT_SB_DRAIN, id: WAIT_ID_WIDTH'(entries[found].index)};
      end else begin
        answer.hit = 1'b1;
        for (int b = 0; b < DW_BYTES; b++) begin
          answer.lanes[8*b+:8] = entries[found].bytes[dw*DW_BYTES+b];
        end
        answer.lanes_merged = answer.lanes;
      end
    end
    return answer;
  endfunction

  task automatic check_outputs(bit expect_ready);
    logic [SB_DEPTH-1:0] valid_expected;
    logic [BANK_COUNT-1:0] banks;
    model_entry_t head;
    valid_expected = ring.live_mask();
    if (sb_lq_valid_o !== valid_expected) begin
      fail($sformatf("valid %b expected %b", sb_lq_valid_o, valid_expected));
    end
    if (sb_top_empty_o !== ring.empty()) fail("empty flag");
    if (sb_agu_drain_urgent_ag_o !== ring.full()) fail("urgent flag");
    if (sq_sb_commit_valid_i && sb_sq_commit_ready_o !== expect_ready) begin
      fail($sformatf("ready %b expected %b", sb_sq_commit_ready_o, expect_ready));
    end
    if (sb_agu_drain_valid_ag_o !== drain_requested()) begin
      fail($sformatf("drain valid %b", sb_agu_drain_valid_ag_o));
    end
    if (drain_requested()) begin
      model_entry_t requested;
      requested = entries[request_position];
      banks = entry_banks(requested);
      if (sb_agu_drain_ag_o.index !== SB_INDEX_WIDTH'(requested.index)
          || sb_agu_drain_ag_o.line_addr !== requested.line || sb_agu_drain_ag_o.banks !== banks)
      begin
        fail($sformatf("drain request %h", sb_agu_drain_ag_o));
      end
    end
    if (entries.size() > 0) begin
      head = entries[0];
      if (sb_agu_drain_head_o !== SB_INDEX_WIDTH'(head.index)) fail("drain head");
      if (sb_dc_drain_mask_o !== head.mask) fail("drain mask");
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (head.mask[b] && sb_dc_drain_data_o[8*b+:8] !== head.bytes[b]) begin
          fail($sformatf("drain data byte %0d", b));
          break;
        end
      end
    end
    for (int p = 0; p < PIPE_COUNT; p++) begin
      if (fwd_pending[p]) begin
        check_fwd(p);
      end else if (sb_agu_fwd_data_o[p].overlap !== 1'b0) begin
        fail($sformatf("forward overlap without request on pipe %0d", p));
      end
    end
  endtask

  task automatic check_fwd(int p);
    fwd_resp_t   got;
    fwd_expect_t want;
    got  = sb_agu_fwd_data_o[p];
    want = fwd_expect[p];
    if (got.overlap !== want.overlap || got.hit !== want.hit || got.wait_on !== want.wait_on) begin
      fail($sformatf(
           "forward pipe %0d got o%b h%b w%0d/%0d expected o%b h%b w%0d/%0d",
           p,
           got.overlap,
           got.hit,
           got.wait_on.kind,
           got.wait_on.id,
           want.overlap,
           want.hit,
           want.wait_on.kind,
           want.wait_on.id
           ));
    end else if (want.hit) begin
      for (int b = 0; b < DW_BYTES; b++) begin
        if (want.load_mask[b] && got.lanes[8*b+:8] !== want.lanes[8*b+:8]
            && got.lanes[8*b+:8] !== want.lanes_merged[8*b+:8]) begin
          fail($sformatf("forward lanes pipe %0d %h expected %h", p, got.lanes, want.lanes));
        end
      end
    end
    if (want.hit) n_fwd_hit++;
    if (want.wait_on.kind == WAIT_SB_DRAIN) n_fwd_wait++;
  endtask

  // Check a finished drain against the commits merged into it, byte by byte in order
  task automatic check_drain(model_entry_t head, logic [BANK_COUNT-1:0] granted_banks);
    logic [7:0] expected[LINE_BYTES];
    line_mask_t union_mask;
    string key;
    union_mask = '0;
    foreach (head.commits[k]) begin
      commit_record_t record;
      record = commit_log[head.commits[k]];
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (record.mask[b]) begin
          key = byte_key(record.line, b);
          if (!pending_commits.exists(
                  key
              ) || pending_commits[key].size() == 0 || pending_commits[key][0] != record.id) begin
            fail($sformatf("commit %0d byte %0d drained out of order or twice", record.id, b));
          end else begin
            void'(pending_commits[key].pop_front());
          end
          expected[b]   = record.bytes[b];
          union_mask[b] = 1'b1;
        end
      end
      commit_log.delete(head.commits[k]);
    end
    if (sb_dc_drain_mask_o !== union_mask) begin
      fail($sformatf("drained mask %h expected %h", sb_dc_drain_mask_o, union_mask));
    end
    // The cache writes only the banks fixed at the grant, so a byte outside them is lost
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (union_mask[b] && !granted_banks[b/DW_BYTES]) begin
        fail($sformatf("drained byte %0d outside the granted banks %b", b, granted_banks));
        union_mask[b] = 1'b0;
      end
    end
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (union_mask[b]) begin
        if (sb_dc_drain_data_o[8*b+:8] !== expected[b]) begin
          fail($sformatf(
               "drained byte %0d %h expected %h", b, sb_dc_drain_data_o[8*b+:8], expected[b]));
        end
        memory_drained[byte_key(head.line, b)] = sb_dc_drain_data_o[8*b+:8];
      end
    end
  endtask

  // Every committed byte has drained and memory matches
  task automatic check_quiet();
    foreach (pending_commits[key]) begin
      if (pending_commits[key].size() != 0) begin
        fail($sformatf("byte %s never drained", key));
      end
    end
    foreach (memory_committed[key]) begin
      if (!memory_drained.exists(key) || memory_drained[key] !== memory_committed[key]) begin
        fail($sformatf("memory byte %s differs", key));
      end
    end
  endtask

  task automatic step();
    bit grant;
    bit expect_ready;
    bit expect_merge;
    bit fire;
    bit result_now;
    bit result_head;
    bit rewound;
    int grant_position;
    flight_t flight;
    int outcome;
    bit done;
    bit [PIPE_COUNT-1:0] fwd_now;
    bit released;
    commit_record_t record;

    drive_idle();

    // Ownership state of the MSHRs
    for (int m = 0; m < MSHR_COUNT; m++) begin
      if (chance(20)) mshr_sb_busy_i[m] = ~mshr_sb_busy_i[m];
    end

    // Drain result at WB, written only while its entry is the head as the pipe does
    result_now = flights.size() > 0 && flights[0].result_cycle == cycle;
    result_head = 1'b0;
    done = 1'b0;
    if (result_now) begin
      flight = flights.pop_front();
      result_head = flight.index == entries[0].index;
      agu_sb_drain_result_valid_wb_i = 1'b1;
      agu_sb_drain_result_wb_i.index = SB_INDEX_WIDTH'(flight.index);
      outcome = $urandom_range(0, 99);
      if (!result_head) begin
        agu_sb_drain_result_wb_i.wait_on.kind = WAIT_RETRY;
        n_stale++;
      end else if (outcome < int'(done_percent)) begin
        agu_sb_drain_result_wb_i.done = 1'b1;
        done = 1'b1;
      end else if (outcome < int'(done_percent) + int'(miss_percent)) begin
        agu_sb_drain_result_wb_i.wait_on = '{
            kind: WAIT_FILL,
            id: WAIT_ID_WIDTH'($urandom_range(0, MSHR_COUNT - 1))
        };
        n_wait_fill++;
        if (flight.behind) n_miss_behind++;
      end else if (outcome < int'(done_percent) + int'(miss_percent)
                   + (100 - int'(done_percent) - int'(miss_percent)) / 2) begin
        agu_sb_drain_result_wb_i.wait_on.kind = WAIT_RETRY;
      end else begin
        agu_sb_drain_result_wb_i.wait_on.kind = WAIT_MSHR_FREE;
        n_wait_free++;
      end
    end

    // Drain grant, forced at one chosen cycle in the directed case
    if (forced_grant_cycle >= 0) begin
      grant = (cycle == forced_grant_cycle) || (cycle > forced_grant_cycle && chance(50));
    end else begin
      grant = chance(grant_percent);
    end
    grant = grant && drain_requested();
    grant_position = request_position;
    agu_sb_drain_grant_ag_i = grant;

    // Committed store from the SQ
    if (!holding && chance(commit_percent)) begin
      holding = 1'b1;
      held_commit = random_commit();
    end
    sq_sb_commit_valid_i = holding;
    sq_sb_commit_i = holding ? held_commit : sb_commit_t'('0);
    expect_merge = holding && merge_allowed(held_commit);
    expect_ready = expect_merge || !ring.full();
    if (holding && entries.size() > 0 && !entries[$].closed
        && request_position == entries.size() - 1
        && entries[$].line == held_commit.dw_addr[DW_ADDR_WIDTH-1:BANK_INDEX_WIDTH]) begin
      if (expect_merge && grant) n_grant_merge++;
      if (!expect_merge) n_request_split++;
    end

    // Forwarding lookups
    for (int p = 0; p < PIPE_COUNT; p++) begin
      fwd_now[p] = chance(fwd_percent);
      if (fwd_now[p]) begin
        mem_size_e size;
        logic [DW_OFFSET_WIDTH-1:0] offset;
        size = mem_size_e'($urandom_range(0, 3));
        offset = DW_OFFSET_WIDTH'($urandom) & ~DW_OFFSET_WIDTH'((1 << size) - 1);
        agu_sb_fwd_valid_tag_i[p] = 1'b1;
        agu_sb_fwd_tag_i[p].sq_boundary = sq_ptr_t'($urandom);
        agu_sb_fwd_tag_i[p].paddr = {
          line_pool[$urandom_range(0, LINE_POOL_SIZE-1)], BANK_INDEX_WIDTH'($urandom), offset
        };
        agu_sb_fwd_tag_i[p].byte_mask = size_byte_mask(size, offset);
      end
    end

    #1;
    check_outputs(expect_ready);

    for (int p = 0; p < PIPE_COUNT; p++) begin
      fwd_pending[p] = fwd_now[p];
      if (fwd_now[p]) fwd_expect[p] = expect_fwd(agu_sb_fwd_tag_i[p]);
    end
    if (ring.full()) n_full++;

    // Drain result and release of waits
    // A failed head takes the request back to itself, and later results of drains that were
    // behind it change nothing.
    rewound = 1'b0;
    if (result_now && result_head) begin
      if (done) begin
        check_drain(entries[0], flight.banks);
        n_drains++;
      end else begin
        request_position = 0;
        rewound = 1'b1;
        case (agu_sb_drain_result_wb_i.wait_on.kind)
          WAIT_FILL: begin
            fill_id = int'(agu_sb_drain_result_wb_i.wait_on.id);
            released = !mshr_sb_busy_i[fill_id];
            drain_state = released ? M_REQUEST : M_WAIT_FILL;
          end
          WAIT_MSHR_FREE: begin
            released = mshr_sb_busy_i != '1;
            drain_state = released ? M_REQUEST : M_WAIT_FREE;
          end
          default: drain_state = M_REQUEST;
        endcase
      end
    end else if (drain_state == M_WAIT_FILL && !mshr_sb_busy_i[fill_id]) begin
      drain_state = M_REQUEST;
    end else if (drain_state == M_WAIT_FREE && mshr_sb_busy_i != '1) begin
      drain_state = M_REQUEST;
    end

    // A grant in the cycle of a rewind still closes its entry, and its drain will come back as a
    // retry
    if (grant) begin
      flight.index = entries[grant_position].index;
      flight.banks = entry_banks(entries[grant_position]);
      flight.result_cycle = cycle + PIPE_LATENCY;
      flight.behind = flights.size() > 0;
      if (flight.behind) n_back_to_back++;
      flights.push_back(flight);
      entries[grant_position].closed = 1'b1;
      if (!rewound) request_position++;
    end

    // Accepted commit merges or allocates
    fire = holding && expect_ready;
    if (fire) begin
      record.id = next_commit_id++;
      record.line = held_commit.dw_addr[DW_ADDR_WIDTH-1:BANK_INDEX_WIDTH];
      record.mask = line_mask_t'(held_commit.byte_mask)
          << (DW_BYTES * int'(held_commit.dw_addr[BANK_INDEX_WIDTH-1:0]));
      for (int b = 0; b < LINE_BYTES; b++) begin
        record.bytes[b] = held_commit.lanes[8*(b%DW_BYTES)+:8];
        if (record.mask[b]) begin
          pending_commits[byte_key(record.line, b)].push_back(record.id);
          memory_committed[byte_key(record.line, b)] = record.bytes[b];
        end
      end
      commit_log[record.id] = record;
      if (!expect_merge) begin
        model_entry_t fresh;
        fresh.index = ring.index_of(ring.push());
        fresh.line  = record.line;
        fresh.mask  = '0;
        fresh.closed = 1'b0;
        entries.push_back(fresh);
      end else begin
        n_merges++;
      end
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (record.mask[b]) entries[$].bytes[b] = record.bytes[b];
      end
      entries[$].mask |= record.mask;
      entries[$].commits.push_back(record.id);
      holding = 1'b0;
      n_commits++;
    end

    // A store merged in the lookup cycle is older than the load, so its bytes may be answered
    if (fire && expect_merge) begin
      for (int p = 0; p < PIPE_COUNT; p++) begin
        if (fwd_now[p] && fwd_expect[p].hit && fwd_expect[p].index == entries[$].index) begin
          for (int b = 0; b < DW_BYTES; b++) begin
            fwd_expect[p].lanes_merged[8*b+:8] = entries[$].bytes[fwd_expect[p].dw*DW_BYTES+b];
          end
        end
      end
    end

    if (done) begin
      void'(entries.pop_front());
      ring.pop();
      request_position--;
    end
  endtask

  task automatic configure();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random_traffic";
    cycles = 20000;
    commit_percent = 60;
    grant_percent = 40;
    fwd_percent = 70;
    reset_period = 0;
    done_percent = 55;
    miss_percent = 15;
    forced_grant_cycle = -1;
    stream_one_line = 1'b0;
    case (test_name)
      "random_traffic": begin
        reset_period = 2000;
      end
      "full_urgent": begin
        commit_percent = 95;
        grant_percent  = 10;
      end
      "coalesce_grant": begin
        stream_one_line = 1'b1;
        commit_percent = 100;
        done_percent = 100;
      end
      "reset_traffic": begin
        reset_period = 120;
      end
      "back_to_back": begin
        commit_percent = 90;
        grant_percent = 90;
        done_percent = 75;
        miss_percent = 10;
      end
      default: begin
        $display("TEST sb.%s FAIL unknown test", test_name);
        $finish;
      end
    endcase
  endtask

  function automatic string coverage_gap();
    if (n_commits == 0) return "no commit";
    if (n_drains == 0) return "no drain";
    if (n_merges == 0) return "no merge";
    if (n_fwd_hit == 0) return "no forward hit";
    if (n_fwd_wait == 0) return "no forward wait";
    if (test_name == "full_urgent" && n_full == 0) return "buffer never full";
    if (test_name == "random_traffic" && (n_wait_fill == 0 || n_wait_free == 0)) begin
      return "no ownership wait";
    end
    if (test_name == "coalesce_grant" && n_grant_merge == 0) return "no merge in a grant cycle";
    if (test_name == "coalesce_grant" && n_request_split == 0) begin
      return "no store split from a requesting head";
    end
    if (test_name == "reset_traffic" && n_resets < 5) return "too few resets";
    if (n_back_to_back == 0) return "no drain granted behind one in flight";
    if (test_name == "back_to_back" && (n_stale < 20 || n_miss_behind < 20)) begin
      return "too few drains behind a failed one, or misses behind one in flight";
    end
    return "";
  endfunction

  // Stepping process, the only caller of step so that it is compiled once
  bit running;
  bit resets_enabled;

  always @(negedge clk_i) begin
    if (running) begin
      cycle++;
      if (resets_enabled && reset_period != 0 && !in_reset && $urandom_range(
              0, reset_period - 1
          ) == 0) begin
        in_reset   = 1'b1;
        reset_left = $urandom_range(1, 4);
        n_resets++;
        drive_idle();
        rst_ni = 1'b0;
        model_reset();
      end else if (in_reset) begin
        reset_left--;
        if (reset_left == 0) begin
          in_reset = 1'b0;
          rst_ni   = 1'b1;
        end
      end
      if (!in_reset) step();
    end
  end

  // Drain everything left, then compare memory images
  task automatic drain_out(int limit);
    commit_percent = 0;
    grant_percent = 100;
    forced_grant_cycle = -1;
    resets_enabled = 1'b0;
    for (int k = 0; k < limit && (entries.size() > 0 || holding || in_reset); k++) begin
      @(posedge clk_i);
    end
    if (entries.size() != 0) fail("buffer did not drain");
    check_quiet();
  endtask

  initial begin
    string gap;
    ring = new();
    configure();
    for (int i = 0; i < LINE_POOL_SIZE; i++) begin
      line_pool[i] = line_addr_t'({$urandom, $urandom});
    end
    errors = 0;
    next_commit_id = 0;
    mshr_sb_busy_i = '0;
    drive_idle();
    rst_ni = 1'b0;
    model_reset();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    cycle  = 0;
    $display("sb.%s: start", test_name);
    @(posedge clk_i);

    if (test_name == "coalesce_grant") begin
      // Stream stores into one line and force the first grant at each offset
      for (int offset = 0; offset < 2 * SB_DEPTH + 2; offset++) begin
        forced_grant_cycle = cycle + 1 + offset;
        commit_percent = 100;
        running = 1'b1;
        repeat (24) @(posedge clk_i);
        drain_out(400);
        $display("sb.%s: grant at offset %0d, commits %0d merges %0d grant merges %0d errors %0d",
                 test_name, offset, n_commits, n_merges, n_grant_merge, errors);
      end
      forced_grant_cycle = -1;
      commit_percent = 60;
      grant_percent = 40;
      cycles = 1000;
    end

    resets_enabled = 1'b1;
    running = 1'b1;
    for (int k = 1; k <= int'(cycles) && errors <= int'(MAX_ERRORS); k++) begin
      @(posedge clk_i);
      if (k % 2000 == 0) begin
        $display("sb.%s: cycle %0d commits %0d merges %0d drains %0d errors %0d", test_name, k,
                 n_commits, n_merges, n_drains, errors);
      end
    end
    drain_out(400);
    running = 1'b0;

    gap = coverage_gap();
    if (errors != 0) begin
      $display("TEST sb.%s FAIL %0d mismatches", test_name, errors);
    end else if (gap != "") begin
      $display("TEST sb.%s FAIL %s", test_name, gap);
    end else begin
      $display("TEST sb.%s PASS", test_name);
    end
    $finish;
  end

endmodule
