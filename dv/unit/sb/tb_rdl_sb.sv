// Store buffer testbench

module tb_rdl_sb;
  import rdl_pkg::*;
  import rdl_unit_result_pkg::*;
  import rdl_ring_model_pkg::*;

  localparam int unsigned PIPE_LATENCY = 3;
  localparam int unsigned LINE_POOL_SIZE = 3;
  localparam int unsigned MAX_ERRORS = 8;
  localparam int unsigned LINE_DW_COUNT = LINE_BYTES / DW_BYTES;

  typedef enum int {
    M_REQUEST,
    M_FLIGHT,
    M_WAIT_FILL,
    M_WAIT_FREE
  } drain_state_e;

  typedef struct {
    int index;
    line_addr_t line;
    logic [7:0] bytes[LINE_BYTES];
    line_mask_t mask;
    store_way_t way;
    logic [BANK_COUNT-1:0] start_banks;
    int commits[$];
  } model_entry_t;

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
  int unsigned known_percent;
  int unsigned drop_percent;
  int unsigned ready_percent;
  int unsigned read_percent;
  bit lookup_merge_steer;

  `include "tb_rdl_sb_ports.svh"

  // Atomics, fences and the coherence side have a testbench of their own
  assign top_sb_barrier_valid_i = 1'b0;
  assign top_sb_barrier_i = '0;
  assign sq_sb_head_i = '0;
  assign dc_sb_drain_line_wb_i = '0;
  assign coh_sb_resv_valid_i = 1'b0;
  assign coh_sb_resv_line_i = '0;
  assign sq_sb_atomic_check_ready_i = 1'b0;
  assign tlb_sb_sfence_done_i = 1'b0;
  assign agu_sb_wb_ready_i = 1'b0;

  // Reference model, oldest entry first
  model_entry_t entries[$];
  ring_model #(SB_DEPTH) ring;
  drain_state_e drain_state;
  int lookup_cycle;
  int start_position;
  bit fresh;
  int fill_id;

  // Cache side of the drain pipeline, by position from the head
  bit read_valid;
  int read_wait;
  bit write_valid;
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
  int forced_start_cycle;
  bit stream_one_line;

  // Coverage counters
  int n_commits;
  int n_merges;
  int n_drains;
  int n_full;
  int n_fwd_hit;
  int n_fwd_wait;
  int n_load_pipe_hit;
  int n_load_pipe_wait;
  int n_wait_fill;
  int n_wait_free;
  int n_resets;
  int n_start_merge;
  int n_offer_split;
  int n_back_to_back;
  int n_lookups;
  int n_lookup_way;
  int n_lookup_dropped;
  int n_fresh_starts;
  int n_drop_entry;
  int n_drop_commit;
  int n_drop_merge;
  int n_merge_way;
  int n_partial_reads;
  int n_lookup_merge;
  int n_lookup_merge_dropped;
  int n_found_way_drains;

  // Head that took its lookup's way in the cycle a store without a way merged into it
  bit watch_valid;
  int watch_index;
  way_index_t watch_way;
  bit watch_started;

  `include "tb_rdl_sb_steps.svh"

  function automatic string byte_key(line_addr_t line, int offset);
    return $sformatf("%h.%0d", line, offset);
  endfunction

  task automatic model_reset();
    entries.delete();
    ring.reset();
    drain_state = M_REQUEST;
    start_position = 0;
    fresh = 1'b0;
    read_valid = 1'b0;
    write_valid = 1'b0;
    read_wait = 0;
    holding = 1'b0;
    fwd_pending = '0;
    watch_valid = 1'b0;
    pending_commits.delete();
    memory_committed.delete();
    memory_drained.delete();
  endtask

  task automatic drive_idle();
    idle_commit_and_drain();
    dc_way_drop_i = '0;
    dc_sb_drain_start_ready_i = 1'b0;
    dc_sb_drain_done_i = 1'b0;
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
    commit.way = '{known: chance(known_percent), way: way_index_t'($urandom_range(0, 1))};
    return commit;
  endfunction

  function automatic logic [BANK_COUNT-1:0] entry_banks(model_entry_t entry);
    logic [BANK_COUNT-1:0] banks;
    for (int dw = 0; dw < LINE_DW_COUNT; dw++) begin
      banks[dw] = entry.mask[dw*DW_BYTES+:DW_BYTES] != '0;
    end
    return banks;
  endfunction

  function automatic logic [BANK_COUNT-1:0] full_banks(model_entry_t entry);
    logic [BANK_COUNT-1:0] banks;
    for (int dw = 0; dw < LINE_DW_COUNT; dw++) begin
      banks[dw] = entry.mask[dw*DW_BYTES+:DW_BYTES] == '1;
    end
    return banks;
  endfunction

  function automatic bit offered(int position);
    return position == start_position && position < entries.size()
        && entries[position].way.known;
  endfunction

  // The youngest entry takes a store of its line until it starts. An entry offered for a start
  // takes it only into a doubleword it already holds.
  function automatic bit merge_allowed(sb_commit_t commit);
    int dw;
    if (entries.size() == 0) return 1'b0;
    if (entries[$].line != commit.dw_addr[DW_ADDR_WIDTH-1:BANK_INDEX_WIDTH]) return 1'b0;
    if (start_position >= entries.size()) return 1'b0;
    if (!offered(entries.size() - 1)) return 1'b1;
    dw = int'(commit.dw_addr[BANK_INDEX_WIDTH-1:0]);
    return entry_banks(entries[$]) [dw];
  endfunction

  // Only the head is looked up, and only while nothing has started and its way is unknown
  function automatic bit lookup_requested();
    return entries.size() > 0 && start_position == 0 && !entries[0].way.known
        && drain_state == M_REQUEST;
  endfunction

  function automatic logic way_dropped(line_addr_t line, store_way_t way);
    return dc_way_drop_i.valid && way.known && dc_way_drop_i.set == line[SET_INDEX_WIDTH-1:0]
        && dc_way_drop_i.way == way.way;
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
    if (sb_dc_head_way_o.valid !== (entries.size() > 0 && entries[0].way.known)) begin
      fail("head way valid");
    end else if (sb_dc_head_way_o.valid && (sb_dc_head_way_o.way !== entries[0].way.way
        || sb_dc_head_way_o.set !== entries[0].line[SET_INDEX_WIDTH-1:0])) begin
      fail($sformatf("head way %0d, expected %0d", sb_dc_head_way_o.way, entries[0].way.way));
    end
    if (sb_dc_drain_start_valid_o !== offered(start_position)) begin
      fail($sformatf("start valid %b", sb_dc_drain_start_valid_o));
    end else if (offered(start_position)) begin
      model_entry_t next;
      next = entries[start_position];
      if (sb_dc_drain_start_o.set !== next.line[SET_INDEX_WIDTH-1:0]
          || sb_dc_drain_start_o.way !== next.way.way
          || sb_dc_drain_start_o.full_banks !== full_banks(next)
          || sb_dc_drain_start_o.partial_banks !== (entry_banks(next) & ~full_banks(next))
          || sb_dc_drain_start_o.reserve !== ring.full()
          || sb_dc_drain_start_o.fresh !== (fresh && start_position == 0)) begin
        fail($sformatf("start %h, expected way %0d full %b partial %b reserve %b fresh %b",
                       sb_dc_drain_start_o, next.way.way, full_banks(next),
                       entry_banks(next) & ~full_banks(next), ring.full(),
                       fresh && start_position == 0));
      end
    end
    if (sq_sb_commit_valid_i && sb_sq_commit_ready_o !== expect_ready) begin
      fail($sformatf("ready %b expected %b", sb_sq_commit_ready_o, expect_ready));
    end
    if (sb_agu_drain_valid_ag_o !== lookup_requested()) begin
      fail($sformatf("lookup valid %b", sb_agu_drain_valid_ag_o));
    end
    if (lookup_requested()) begin
      if (sb_agu_drain_ag_o.index !== SB_INDEX_WIDTH'(entries[0].index)
          || sb_agu_drain_ag_o.line_addr !== entries[0].line || sb_agu_drain_ag_o.banks !== '0)
      begin
        fail($sformatf("lookup request %h", sb_agu_drain_ag_o));
      end
    end
    if (entries.size() > 1) begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (entries[1].mask[b] && sb_dc_drain_next_data_o[8*b+:8] !== entries[1].bytes[b]) begin
          fail($sformatf("next entry byte %0d", b));
          break;
        end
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
    if (p == LOAD_PIPE && want.hit) n_load_pipe_hit++;
    if (p == LOAD_PIPE && want.wait_on.kind == WAIT_SB_DRAIN) n_load_pipe_wait++;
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
    // The cache writes only the banks fixed at the start, so a byte outside them is lost
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (union_mask[b] && !granted_banks[b/DW_BYTES]) begin
        fail($sformatf("drained byte %0d outside the started banks %b", b, granted_banks));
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
    bit expect_ready;
    bit expect_merge;
    bit fire;
    bit result_now;
    bit done_result;
    bit start;
    bit read_grant;
    bit drain_done;
    int outcome;
    bit [PIPE_COUNT-1:0] fwd_now;
    bit released;
    bit grant;
    commit_record_t record;
    store_way_t result_way;
    store_way_t commit_way;
    bit head_known;
    bit lookup_takes;
    bit steered_drop;

    drive_idle();
    steered_drop = 1'b0;

    // Ownership state of the MSHRs
    for (int m = 0; m < MSHR_COUNT; m++) begin
      if (chance(20)) mshr_sb_busy_i[m] = ~mshr_sb_busy_i[m];
    end

    // Lookup result at WB, three cycles after its grant
    result_now = drain_state == M_FLIGHT && cycle == lookup_cycle + PIPE_LATENCY;
    done_result = 1'b0;
    result_way = '0;
    if (result_now) begin
      agu_sb_drain_result_valid_wb_i = 1'b1;
      agu_sb_drain_result_wb_i.index = SB_INDEX_WIDTH'(entries[0].index);
      outcome = $urandom_range(0, 99);
      if (outcome < int'(done_percent)) begin
        agu_sb_drain_result_wb_i.done = 1'b1;
        done_result = 1'b1;
        result_way = '{known: chance(85), way: way_index_t'($urandom_range(0, 1))};
        agu_sb_drain_way_wb_i = result_way;
      end else if (outcome < int'(done_percent) + int'(miss_percent)) begin
        agu_sb_drain_result_wb_i.wait_on = '{
            kind: WAIT_FILL,
            id: WAIT_ID_WIDTH'($urandom_range(0, MSHR_COUNT - 1))
        };
        n_wait_fill++;
      end else if (outcome < int'(done_percent) + int'(miss_percent)
                   + (100 - int'(done_percent) - int'(miss_percent)) / 2) begin
        agu_sb_drain_result_wb_i.wait_on.kind = WAIT_RETRY;
      end else begin
        agu_sb_drain_result_wb_i.wait_on.kind = WAIT_MSHR_FREE;
        n_wait_free++;
      end
    end

    // Lookup grant
    grant = lookup_requested() && chance(grant_percent);
    agu_sb_drain_grant_ag_i = grant;

    // Cache side: the write stage finishes the head, the read stage may wait, and a start is
    // taken only when the read stage moves on. A forced cycle holds starts back until then.
    drain_done = write_valid;
    dc_sb_drain_done_i = drain_done;
    read_grant = read_valid && chance(read_percent);
    dc_sb_drain_start_ready_i = (!read_valid || read_grant) && chance(ready_percent)
        && (forced_start_cycle < 0 || cycle >= forced_start_cycle);
    start = dc_sb_drain_start_ready_i && offered(start_position);

    // Drop a way now and then, aimed at an entry that has not started or at the commit
    if (chance(drop_percent)) begin
      int target;
      dc_way_drop_i = '{valid: 1'b1, set: set_index_t'($urandom), way: way_index_t'($urandom_range(0, 1))};
      target = $urandom_range(start_position, entries.size());
      if (target < entries.size()) begin
        dc_way_drop_i.set = entries[target].line[SET_INDEX_WIDTH-1:0];
        dc_way_drop_i.way = entries[target].way.way;
      end else if (holding) begin
        dc_way_drop_i.set = held_commit.dw_addr[BANK_INDEX_WIDTH+:SET_INDEX_WIDTH];
        dc_way_drop_i.way = held_commit.way.way;
      end
      // A started entry owns its line, so the cache reports no drop for it
      for (int k = 0; k < start_position + (start ? 1 : 0) && k < entries.size(); k++) begin
        if (entries[k].line[SET_INDEX_WIDTH-1:0] == dc_way_drop_i.set
            && entries[k].way.way == dc_way_drop_i.way) begin
          dc_way_drop_i.valid = 1'b0;
        end
      end
    end

    // Send a store without a way into the head in the cycle its lookup returns, and now and then
    // drop the found way in that cycle, which the pipe reports as unknown
    if (lookup_merge_steer && done_result && result_way.known && !holding
        && entries.size() == 1 && start_position == 0 && !entries[0].way.known) begin
      holding = 1'b1;
      held_commit = random_commit();
      held_commit.dw_addr[DW_ADDR_WIDTH-1:BANK_INDEX_WIDTH] = entries[0].line;
      held_commit.way = '{known: 1'b0, way: way_index_t'($urandom_range(0, 1))};
      if (chance(25)) begin
        dc_way_drop_i = '{valid: 1'b1, set: entries[0].line[SET_INDEX_WIDTH-1:0],
                          way: result_way.way};
        result_way.known = 1'b0;
        agu_sb_drain_way_wb_i = result_way;
        steered_drop = 1'b1;
      end
    end

    // Committed store from the SQ
    if (!holding && chance(commit_percent)) begin
      holding = 1'b1;
      held_commit = random_commit();
    end
    sq_sb_commit_valid_i = holding;
    sq_sb_commit_i = holding ? held_commit : sb_commit_t'('0);
    expect_merge = holding && merge_allowed(held_commit);
    expect_ready = expect_merge || !ring.full();
    if (holding && offered(entries.size() - 1)
        && entries[$].line == held_commit.dw_addr[DW_ADDR_WIDTH-1:BANK_INDEX_WIDTH]) begin
      if (expect_merge && start) n_start_merge++;
      if (!expect_merge) n_offer_split++;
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

    // The watched head must not be looked up again and must start with the found way
    if (watch_valid && entries.size() > 0 && entries[0].index == watch_index) begin
      if (sb_agu_drain_valid_ag_o) begin
        fail($sformatf("entry %0d asks a second lookup after its lookup found way %0d",
                       watch_index, watch_way));
        watch_valid = 1'b0;
      end else if (!watch_started && start_position == 0 && dc_sb_drain_start_ready_i) begin
        if (!sb_dc_drain_start_valid_o || sb_dc_drain_start_o.way !== watch_way) begin
          fail($sformatf("entry %0d starts with valid %b way %0d, expected way %0d", watch_index,
                         sb_dc_drain_start_valid_o, sb_dc_drain_start_o.way, watch_way));
          watch_valid = 1'b0;
        end else begin
          watch_started = 1'b1;
        end
      end
    end

    // The read stage writes full doublewords from the head, or from the next entry behind the
    // head in the write stage
    if (read_grant) begin
      model_entry_t reader;
      line_data_t shown;
      int position;
      position = write_valid ? 1 : 0;
      reader = entries[position];
      shown = write_valid ? sb_dc_drain_next_data_o : sb_dc_drain_data_o;
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (full_banks(reader) [b/DW_BYTES] && shown[8*b+:8] !== reader.bytes[b]) begin
          fail($sformatf("full doubleword byte %0d of the read stage", b));
          break;
        end
      end
      if ((entry_banks(reader) & ~full_banks(reader)) != '0) n_partial_reads++;
    end

    for (int p = 0; p < PIPE_COUNT; p++) begin
      fwd_pending[p] = fwd_now[p];
      if (fwd_now[p]) fwd_expect[p] = expect_fwd(agu_sb_fwd_tag_i[p]);
    end
    if (ring.full()) n_full++;

    // The write stage hands over the head's bytes and frees it
    if (drain_done) begin
      check_drain(entries[0], entries[0].start_banks);
      n_drains++;
      if (watch_valid && entries[0].index == watch_index) begin
        if (watch_started) n_found_way_drains++;
        else fail($sformatf("entry %0d drained without its start being seen", watch_index));
        watch_valid = 1'b0;
      end
    end

    // Lookup state
    if (grant) begin
      drain_state = M_FLIGHT;
      lookup_cycle = cycle;
      n_lookups++;
    end else if (result_now) begin
      if (done_result) begin
        drain_state = M_REQUEST;
      end else begin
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

    // Start into the read stage
    if (start) begin
      entries[start_position].start_banks = entry_banks(entries[start_position]);
      if (start_position > 0 || read_valid) n_back_to_back++;
      if (sb_dc_drain_start_o.fresh) n_fresh_starts++;
    end

    // Accepted commit merges or allocates
    fire = holding && expect_ready;
    commit_way = holding ? held_commit.way : store_way_t'('0);
    if (way_dropped(held_commit.dw_addr[DW_ADDR_WIDTH-1:BANK_INDEX_WIDTH], commit_way)) begin
      commit_way.known = 1'b0;
      if (fire) n_drop_commit++;
    end

    head_known = entries.size() > 0 && entries[0].way.known;
    lookup_takes = entries.size() > 0 && done_result && result_way.known && start_position == 0
        && !start;

    // Ways: an entry keeps its way unless dropped, a write gives it the store's, and the head
    // takes the way of its own lookup unless a store of the same cycle brings a known way
    for (int k = 0; k < entries.size(); k++) begin
      bit written;
      bit keep;
      written = fire && expect_merge && k == entries.size() - 1;
      keep = entries[k].way.known && !way_dropped(entries[k].line, entries[k].way);
      if (entries[k].way.known && !keep) n_drop_entry++;
      if (written && !keep && (commit_way.known || !(k == 0 && lookup_takes))) begin
        if (entries[k].way.known) n_drop_merge++;
        if (commit_way.known) n_merge_way++;
        entries[k].way = commit_way;
      end else if (k == 0 && lookup_takes) begin
        if (written && !keep) begin
          n_lookup_merge++;
          watch_valid = 1'b1;
          watch_index = entries[0].index;
          watch_way = result_way.way;
          watch_started = 1'b0;
        end
        entries[k].way = result_way;
      end else if (!keep) begin
        entries[k].way.known = 1'b0;
      end
    end
    if (steered_drop && fire && expect_merge) n_lookup_merge_dropped++;
    if (done_result) begin
      if (result_way.known) n_lookup_way++;
      else n_lookup_dropped++;
    end

    // Fresh marks the head that just took the way of its own lookup
    if (start) begin
      fresh = 1'b0;
    end else if (done_result && result_way.known && start_position == 0) begin
      fresh = 1'b1;
    end else if (!head_known) begin
      fresh = 1'b0;
    end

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
        model_entry_t fresh_entry;
        fresh_entry.index = ring.index_of(ring.push());
        fresh_entry.line  = record.line;
        fresh_entry.mask  = '0;
        fresh_entry.way   = commit_way;
        fresh_entry.start_banks = '0;
        entries.push_back(fresh_entry);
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

    // Advance the drain pipeline
    write_valid = read_grant;
    if (start) begin
      read_valid = 1'b1;
      start_position++;
    end else if (read_grant) begin
      read_valid = 1'b0;
    end
    if (drain_done) begin
      void'(entries.pop_front());
      ring.pop();
      start_position--;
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
    known_percent = 50;
    drop_percent = 10;
    ready_percent = 70;
    read_percent = 70;
    forced_start_cycle = -1;
    stream_one_line = 1'b0;
    lookup_merge_steer = 1'b0;
    case (test_name)
      "random_traffic": begin
        reset_period = 2000;
      end
      "full_urgent": begin
        commit_percent = 95;
        grant_percent  = 10;
        ready_percent  = 15;
      end
      "coalesce_start": begin
        stream_one_line = 1'b1;
        commit_percent = 100;
        done_percent = 100;
        known_percent = 60;
        drop_percent = 0;
      end
      "reset_traffic": begin
        reset_period = 120;
      end
      "back_to_back": begin
        commit_percent = 90;
        grant_percent = 90;
        done_percent = 75;
        miss_percent = 10;
        known_percent = 90;
        drop_percent = 2;
        ready_percent = 95;
        read_percent = 95;
      end
      "way_drop": begin
        drop_percent = 60;
        known_percent = 80;
      end
      "lookup_merge": begin
        lookup_merge_steer = 1'b1;
        stream_one_line = 1'b1;
        commit_percent = 25;
        grant_percent = 80;
        done_percent = 90;
        miss_percent = 5;
        known_percent = 20;
        drop_percent = 0;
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
    if (n_load_pipe_hit == 0 || n_load_pipe_wait == 0) return "no load pipe forward hit or wait";
    if (test_name == "full_urgent" && n_full == 0) return "buffer never full";
    if (test_name == "random_traffic" && (n_wait_fill == 0 || n_wait_free == 0)) begin
      return "no ownership wait";
    end
    if (test_name == "coalesce_start" && n_start_merge == 0) return "no merge in a start cycle";
    if (test_name == "coalesce_start" && n_offer_split == 0) begin
      return "no store split from an offered entry";
    end
    if (test_name == "reset_traffic" && n_resets < 5) return "too few resets";
    if (n_back_to_back == 0) return "no drain started behind one in the pipeline";
    if (n_lookup_way == 0 || n_fresh_starts == 0) return "no head started after its own lookup";
    if (test_name == "back_to_back" && n_back_to_back < 200) return "too few back-to-back starts";
    if (test_name == "way_drop" && (n_drop_entry < 50 || n_drop_commit == 0 || n_drop_merge == 0
                                    || n_merge_way == 0 || n_lookup_dropped == 0)) begin
      return "a way was not dropped on one of the entry, commit and coalescing paths";
    end
    if (n_partial_reads == 0) return "no partial doubleword read";
    if (test_name == "lookup_merge" && (n_found_way_drains < 200 || n_lookup_merge_dropped < 50))
    begin
      return "too few heads that took their lookup's way beside a merge, or no drop in that cycle";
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
        enter_reset();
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
    ready_percent = 100;
    read_percent = 100;
    forced_start_cycle = -1;
    resets_enabled = 1'b0;
    for (int k = 0; k < limit && (entries.size() > 0 || holding || in_reset); k++) begin
      @(posedge clk_i);
    end
    if (entries.size() != 0) fail("buffer did not drain");
    check_quiet();
  endtask

  initial begin
    ring = new();
    configure();
    for (int i = 0; i < LINE_POOL_SIZE; i++) begin
      line_pool[i] = line_addr_t'({$urandom, $urandom});
    end
    errors = 0;
    next_commit_id = 0;
    mshr_sb_busy_i = '0;
    reset_and_start();
    @(posedge clk_i);

    if (test_name == "coalesce_start") begin
      // Stream stores into one line and hold starts back until each offset
      for (int offset = 0; offset < 2 * SB_DEPTH + 2; offset++) begin
        forced_start_cycle = cycle + 1 + offset;
        commit_percent = 100;
        ready_percent = 70;
        read_percent = 70;
        running = 1'b1;
        repeat (24) @(posedge clk_i);
        drain_out(400);
        $display("sb.%s: start at offset %0d, commits %0d merges %0d start merges %0d errors %0d",
                 test_name, offset, n_commits, n_merges, n_start_merge, errors);
      end
      forced_start_cycle = -1;
      commit_percent = 60;
      grant_percent = 40;
      ready_percent = 70;
      read_percent = 70;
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

    if (lookup_merge_steer) begin
      $display("sb.%s: lookups %0d, merges beside a found way %0d, drained %0d, dropped %0d",
               test_name, n_lookups, n_lookup_merge, n_found_way_drains, n_lookup_merge_dropped);
    end
    report_result({"sb.", test_name}, errors, coverage_gap());
    $finish;
  end

endmodule
