// Data cache unit testbench

module tb_rdl_dc;
  import rdl_pkg::*;

  localparam int unsigned TAG_POOL_SIZE = 12;
  localparam int unsigned MAX_TRANSACTIONS = 3;
  localparam int unsigned MAX_ERRORS = 5;
  localparam int unsigned PROGRESS_INTERVAL = 5000;
  localparam int PIN_CYCLES = 16;

  typedef logic [BANK_COUNT-1:0] bank_mask_t;
  typedef logic [WAY_COUNT-1:0] way_mask_t;
  typedef logic [PLRU_WIDTH-1:0] plru_t;

  // One operation in a pipe, with the values the model expects for it
  typedef struct packed {
    logic valid;
    logic drain;
    logic [7:0] age;
    set_index_t set;
    cache_tag_t tag;
    cache_tag_t [WAY_COUNT-1:0] tags_read;
    logic hit;
    way_index_t way;
    mesi_e state;
    logic request;
    bank_mask_t banks;
    logic grant;
    data_t read_data;
    line_data_t drain_line;
    line_data_t sb_data;
    line_mask_t sb_mask;
  } pipe_op_t;

  typedef struct packed {
    logic valid;
    set_index_t set;
    way_index_t way;
    bank_mask_t banks;
  } drain_track_t;

  typedef struct packed {
    logic valid;
    set_index_t set;
    way_index_t way;
    cache_tag_t tag;
    mesi_e state;
  } fill_tag_t;

  typedef struct packed {
    logic valid;
    cache_tag_t tag;
    mesi_e state;
    line_data_t data;
  } evict_resp_t;

  // Traffic knobs of one test case
  typedef struct {
    string name;
    int cycles;
    int set_pool;
    int bank_pool;
    int op_percent;
    int drain_percent;
    int request_percent;
    int miss_percent;
    int upgrade_percent;
    int exclude_percent;
    int present_percent;
    int reset_percent_x100;
    int probe_stage;
    int sb_percent;
  } profile_t;

  // Events the case must reach
  typedef struct {
    int hits;
    int loads_checked;
    int pipe_conflicts;
    int busy_denials;
    int drain_writes;
    int evicts_dirty;
    int evicts_clean;
    int fills;
    int upgrades;
    int victim_none;
    int backpressure;
    int resets;
    int drain_probes;
    int drain_way_first;
    int drain_lines_checked;
    int way_drops;
    int sb_starts;
    int sb_fresh_starts;
    int sb_partial_writes;
    int sb_back_to_back;
    int sb_read_waits;
    int sb_reserved_reads;
    int sb_head_excluded;
    int sb_entries_dropped;
    int evicts_copy0;
    int evicts_copy2;
    int age_orders;
    int three_way_conflicts;
    int plru_triples;
    int drain_lookups;
  } counters_t;

  logic clk;
  logic rst_n;

  `include "tb_rdl_dc_ports.svh"

  // Snoops have a testbench of their own
  assign coh_dc_snoop_valid = 1'b0;
  assign coh_dc_snoop = '0;
  assign coh_dc_snoop_data_wait = '0;

  // Store buffer entries offered to the drain pipeline, oldest first
  typedef struct {
    set_index_t set;
    way_index_t way;
    line_data_t data;
    line_mask_t mask;
    bit started;
  } sb_entry_t;
  sb_entry_t sb_entries[$];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Cache model
  mesi_e model_state[SET_COUNT][WAY_COUNT];
  cache_tag_t model_tag[SET_COUNT][WAY_COUNT];
  line_data_t model_data[SET_COUNT][WAY_COUNT];
  plru_t model_plru[SET_COUNT];
  int pin_until[SET_COUNT][WAY_COUNT];

  // Model of the line operation slot and the drain in flight
  logic model_slot;
  logic [PIPE_COUNT-1:0] model_block;
  fill_tag_t model_fill;
  evict_resp_t model_evict;
  dc_way_drop_t model_evict_drop;
  logic model_done;
  drain_track_t model_drain_data;
  drain_track_t model_drain_wb;

  // PLRU touches of the loads granted in TAG, applied at the end of DATA
  logic [PIPE_COUNT-1:0] touch_valid;
  set_index_t touch_set[PIPE_COUNT];
  way_index_t touch_way[PIPE_COUNT];

  // Yield bits the AGU derives from LQ ages
  logic [PIPE_COUNT-1:0] tag_yields[PIPE_COUNT];

  // Pipes
  pipe_op_t ag_op[PIPE_COUNT];
  pipe_op_t tag_op[PIPE_COUNT];
  pipe_op_t data_op[PIPE_COUNT];
  pipe_op_t wb_op[PIPE_COUNT];

  // MSHR side
  dc_line_req_t line_queue[$];
  logic line_present;
  dc_line_req_t line_current;
  way_mask_t reserved[SET_COUNT];
  int transactions;

  cache_tag_t tag_pool[TAG_POOL_SIZE];
  set_index_t set_pool[SET_COUNT];
  profile_t profile;
  counters_t counters;
  logic victim_expected_valid;
  way_index_t victim_expected_way;
  mesi_e victim_expected_state;
  int errors;
  string first_error;
  int cycle;
  int pipe_toggle_percent;

  // Random helpers
  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic line_data_t random_line();
    line_data_t line;
    for (int word = 0; word < LINE_WIDTH / 32; word++) begin
      line[word*32+:32] = $urandom;
    end
    return line;
  endfunction

  function automatic line_mask_t random_line_mask();
    return {$urandom, $urandom};
  endfunction

  function automatic set_index_t pick_set();
    return set_pool[$urandom_range(profile.set_pool-1, 0)];
  endfunction

  function automatic void fail(string reason);
    errors++;
    if (errors == 1) begin
      first_error = reason;
    end
    if (errors <= MAX_ERRORS) begin
      $display("[%0d] ERROR %s", cycle, reason);
    end
  endfunction

  // Ways written by a fill in the last 16 cycles
  function automatic way_mask_t pinned_ways(set_index_t set);
    way_mask_t ways;
    for (int way = 0; way < WAY_COUNT; way++) begin
      ways[way] = (pin_until[set][way] >= cycle);
    end
    return ways;
  endfunction

  // Victim rule: lowest allowed invalid way, else the PLRU walk that turns
  // away from a subtree with no allowed way
  function automatic void model_victim(input set_index_t set, input way_mask_t exclude,
                                       output logic valid, output way_index_t way,
                                       output mesi_e state);
    way_mask_t allowed;
    int low;
    int size;
    int node;
    bit found;
    allowed = ~(exclude | pinned_ways(set));
    valid = (allowed != '0);
    found = 0;
    way = '0;
    for (int candidate = 0; candidate < WAY_COUNT; candidate++) begin
      if (!found && allowed[candidate] && (model_state[set][candidate] == MESI_I)) begin
        way   = way_index_t'(candidate);
        found = 1;
      end
    end
    if (!found) begin
      low  = 0;
      size = WAY_COUNT;
      node = 0;
      while (size > 1) begin
        int half;
        bit lower_any;
        bit upper_any;
        bit go_upper;
        half = size / 2;
        lower_any = 0;
        upper_any = 0;
        for (int index = 0; index < half; index++) begin
          lower_any |= allowed[low+index];
          upper_any |= allowed[low+half+index];
        end
        go_upper = model_plru[set][node] ? upper_any : !lower_any;
        if (go_upper) begin
          low += half;
        end
        node = 2 * node + 1 + int'(go_upper);
        size = half;
      end
      way = way_index_t'(low);
    end
    state = model_state[set][way];
  endfunction

  // Make a way most recently used: each node on its path points away from it
  function automatic void model_touch(set_index_t set, way_index_t way);
    int node;
    node = 0;
    for (int level = WAY_INDEX_WIDTH - 1; level >= 0; level--) begin
      model_plru[set][node] = !way[level];
      node = 2 * node + 1 + int'(way[level]);
    end
  endfunction

  // A fill tag must not match a valid way or another pending fill of the set
  function automatic bit tag_in_use(set_index_t set, cache_tag_t tag);
    for (int way = 0; way < WAY_COUNT; way++) begin
      if ((model_state[set][way] != MESI_I) && (model_tag[set][way] == tag)) begin
        return 1;
      end
    end
    foreach (line_queue[index]) begin
      if ((line_queue[index].op == LINE_FILL) && (line_queue[index].set == set) &&
          (line_queue[index].tag == tag)) begin
        return 1;
      end
    end
    if (line_present && (line_current.op == LINE_FILL) && (line_current.set == set) &&
        (line_current.tag == tag)) begin
      return 1;
    end
    if (model_fill.valid && (model_fill.set == set) && (model_fill.tag == tag)) begin
      return 1;
    end
    return 0;
  endfunction

  function automatic cache_tag_t pick_fill_tag(set_index_t set);
    cache_tag_t tag;
    for (int attempt = 0; attempt < 2 * TAG_POOL_SIZE; attempt++) begin
      tag = tag_pool[$urandom_range(TAG_POOL_SIZE-1, 0)];
      if (!tag_in_use(set, tag)) begin
        return tag;
      end
    end
    do begin
      tag = cache_tag_t'({$urandom, 1'b1});
    end while (tag_in_use(
        set, tag
    ));
    return tag;
  endfunction

  // Lookup tag: mostly one held by the set, else one from the pool
  function automatic cache_tag_t pick_lookup_tag(set_index_t set, bit want_owned);
    way_index_t candidates[$];
    for (int way = 0; way < WAY_COUNT; way++) begin
      if (want_owned ? (model_state[set][way] inside {MESI_E, MESI_M}) :
          (model_state[set][way] != MESI_I)) begin
        candidates.push_back(way_index_t'(way));
      end
    end
    if ((candidates.size() != 0) && chance(75)) begin
      return model_tag[set][candidates[$urandom_range(candidates.size()-1, 0)]];
    end
    return tag_pool[$urandom_range(TAG_POOL_SIZE-1, 0)];
  endfunction

  function automatic bit drain_in_pipes();
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if ((tag_op[pipe].valid && tag_op[pipe].drain) ||
          (data_op[pipe].valid && data_op[pipe].drain) ||
          (wb_op[pipe].valid && wb_op[pipe].drain)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Clear the model and the stimulus state, as reset does
  function automatic void reset_model();
    for (int set = 0; set < SET_COUNT; set++) begin
      model_plru[set] = '0;
      reserved[set]   = '0;
      for (int way = 0; way < WAY_COUNT; way++) begin
        model_state[set][way] = MESI_I;
        pin_until[set][way]   = -1;
      end
    end
    model_slot = 0;
    model_block = '0;
    model_fill = '0;
    model_evict = '0;
    model_done = 0;
    model_drain_data = '0;
    model_drain_wb = '0;
    model_evict_drop = '0;
    touch_valid = '0;
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      ag_op[pipe]   = '0;
      tag_op[pipe]  = '0;
      data_op[pipe] = '0;
      wb_op[pipe]   = '0;
    end
    line_queue.delete();
    line_present = 0;
    line_current = '0;
    transactions = 0;
    sb_entries.delete();
  endfunction

  function automatic void drive_idle();
    load_pipe_enable = 1'b1;
    agu_dc_tag_read_valid_ag = '0;
    agu_dc_tag_read_set_ag = '0;
    agu_dc_lookup_tag_tag = '0;
    agu_dc_bank_req_valid_tag = '0;
    agu_dc_bank_req_tag = '0;
    agu_dc_drain_write_valid_wb = 1'b0;
    agu_dc_drain_write_wb = '0;
    sb_dc_drain_data = '0;
    sb_dc_drain_mask = '0;
    sb_dc_drain_start_valid = 1'b0;
    sb_dc_drain_start = '0;
    sb_dc_drain_next_data = '0;
    sb_dc_head_way = '0;
    mshr_dc_victim_set = '0;
    mshr_dc_victim_exclude = '0;
    mshr_dc_line_valid = 1'b0;
    mshr_dc_line = '0;
  endfunction

  // Present the head line operation and hold it until it is taken
  function automatic void drive_line();
    if (!line_present && (line_queue.size() != 0) && chance(profile.present_percent)) begin
      line_current = line_queue.pop_front();
      line_present = 1;
    end
    mshr_dc_line_valid = line_present;
    if (line_present) begin
      mshr_dc_line = line_current;
    end else begin
      mshr_dc_line = '0;
      mshr_dc_line.op = line_op_e'($urandom_range(2, 0));
      mshr_dc_line.set = set_index_t'($urandom);
      mshr_dc_line.way = way_index_t'($urandom);
      mshr_dc_line.tag = cache_tag_t'($urandom);
      mshr_dc_line.data = random_line();
    end
  endfunction

  // WB: drain writes
  function automatic void drive_wb();
    agu_dc_drain_write_valid_wb = 1'b0;
    agu_dc_drain_write_wb = '0;
    sb_dc_drain_data = random_line();
    sb_dc_drain_mask = random_line_mask();
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (wb_op[pipe].valid && wb_op[pipe].drain && wb_op[pipe].grant) begin
        agu_dc_drain_write_valid_wb = 1'b1;
        agu_dc_drain_write_wb.set = wb_op[pipe].set;
        agu_dc_drain_write_wb.way = wb_op[pipe].way;
        agu_dc_drain_write_wb.banks = wb_op[pipe].banks;
        wb_op[pipe].sb_data = sb_dc_drain_data;
        wb_op[pipe].sb_mask = sb_dc_drain_mask;
      end
    end
  endfunction

  // Pair rule: a pipe loses a shared bank to a pipe it yields to, a pair with no yield bit goes
  // to the lower pipe, and a pair that yields both ways goes to neither
  function automatic bit pipe_wins(int pipe, int other);
    return !tag_yields[pipe][other] && ((pipe < other) || tag_yields[other][pipe]);
  endfunction

  // Expected grants, given the banks held outside the pipes in this cycle
  function automatic void model_grants(bank_mask_t busy, bank_mask_t outside, bit count);
    bit contend[PIPE_COUNT];
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      contend[pipe] = tag_op[pipe].valid && ((tag_op[pipe].banks & outside) == '0) &&
          !(tag_op[pipe].drain && line_present);
    end
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      int beaten_by;
      beaten_by = 0;
      for (int other = 0; other < PIPE_COUNT; other++) begin
        if ((other != pipe) && contend[other] &&
            ((tag_op[pipe].banks & tag_op[other].banks) != '0) && !pipe_wins(pipe, other)) begin
          beaten_by++;
        end
      end
      tag_op[pipe].grant = tag_op[pipe].valid && tag_op[pipe].request && contend[pipe] &&
          (beaten_by == 0);
      if (count && tag_op[pipe].valid && tag_op[pipe].request) begin
        if ((tag_op[pipe].banks & busy) != '0) begin
          counters.busy_denials++;
        end else if (beaten_by != 0) begin
          counters.pipe_conflicts++;
          if (beaten_by > 1) counters.three_way_conflicts++;
        end
      end
    end
  endfunction

  // Yield bits from the ages of the loads in TAG, lower age older; drains never yield
  function automatic void model_yields();
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      tag_yields[pipe] = '0;
      for (int other = 0; other < PIPE_COUNT; other++) begin
        if ((other != pipe) && tag_op[pipe].valid && !tag_op[pipe].drain && tag_op[other].valid &&
            !tag_op[other].drain && (tag_op[other].age < tag_op[pipe].age)) begin
          tag_yields[pipe][other] = 1'b1;
        end
      end
    end
  endfunction

  // TAG: expected lookup, bank requests and the expected grants
  function automatic void drive_tag();
    bank_mask_t busy;
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      pipe_op_t op;
      op = tag_op[pipe];
      agu_dc_lookup_tag_tag[pipe] = op.valid ? op.tag : cache_tag_t'($urandom);
      agu_dc_bank_req_valid_tag[pipe] = 1'b0;
      agu_dc_bank_hint_tag[pipe] = '0;
      agu_dc_bank_req_tag[pipe].banks = bank_mask_t'($urandom);
      agu_dc_bank_req_tag[pipe].set = set_index_t'($urandom);
      agu_dc_bank_req_tag[pipe].way = way_index_t'($urandom);
      agu_dc_bank_req_tag[pipe].drain = 1'($urandom);
      if (op.valid) begin
        op.hit   = 0;
        op.way   = '0;
        op.state = MESI_I;
        for (int way = 0; way < WAY_COUNT; way++) begin
          if ((model_state[op.set][way] != MESI_I) && (op.tags_read[way] == op.tag)) begin
            op.hit   = 1;
            op.way   = way_index_t'(way);
            op.state = model_state[op.set][way];
          end
        end
        if (op.drain) begin
          op.request = op.hit && (op.state inside {MESI_E, MESI_M});
        end else begin
          op.request = op.hit && chance(profile.request_percent);
          if (op.banks == '0) begin
            op.banks = bank_mask_t'(1) << $urandom_range(profile.bank_pool - 1, 0);
          end
        end

        // The hint names the banks of every operation in TAG, requesting or not, and the
        // request fields are valid with it, as the AGU drives them
        agu_dc_bank_hint_tag[pipe] = op.banks;
        agu_dc_bank_req_valid_tag[pipe] = op.request;
        agu_dc_bank_req_tag[pipe].banks = op.banks;
        agu_dc_bank_req_tag[pipe].set = op.set;
        agu_dc_bank_req_tag[pipe].way = op.way;
        agu_dc_bank_req_tag[pipe].drain = op.drain;
      end
      tag_op[pipe] = op;
    end

    model_yields();
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      agu_dc_bank_req_tag[pipe].yields = tag_yields[pipe];
    end

    // Line operation and the banks of the drain in DATA or WB come first
    busy = (model_slot ? '1 : '0) | (model_drain_data.valid ? model_drain_data.banks : '0) |
        (model_drain_wb.valid ? model_drain_wb.banks : '0);
    model_grants(busy, busy, 1'b1);
  endfunction

  // An LQ age distinct from the other operations entering the pipes in this cycle
  function automatic logic [7:0] fresh_age(int pipe);
    logic [7:0] age;
    bit clash;
    do begin
      age = 8'($urandom);
      clash = 0;
      for (int other = 0; other < pipe; other++) begin
        clash |= ag_op[other].valid && (ag_op[other].age == age);
      end
    end while (clash);
    return age;
  endfunction

  // AG: new operations and their tag reads
  function automatic void drive_ag();
    bit drain_started;
    drain_started = drain_in_pipes();
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      pipe_op_t op;
      op = '0;
      if (!dc_agu_tag_block_ag[pipe] && chance(profile.op_percent)) begin
        op.valid = 1;
        op.age   = fresh_age(pipe);
        op.set   = pick_set();
        op.drain = !drain_started && chance(profile.drain_percent);
        drain_started |= op.drain;
        op.tag = pick_lookup_tag(op.set, op.drain);
        for (int way = 0; way < WAY_COUNT; way++) begin
          op.tags_read[way] = model_tag[op.set][way];
        end
        // Name no bank in one drain of four, as the store buffer head's way lookup does
        if (op.drain && !chance(25)) begin
          do begin
            op.banks = bank_mask_t'($urandom);
          end while (op.banks == '0);
        end
      end
      agu_dc_tag_read_valid_ag[pipe] = op.valid;
      agu_dc_tag_read_set_ag[pipe] = op.valid ? op.set : set_index_t'($urandom);
      ag_op[pipe] = op;
    end
  endfunction

  // Ways of the drain between its TAG lookup and its WB write
  function automatic way_mask_t drain_ways_in(set_index_t set);
    way_mask_t ways;
    ways = '0;
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (tag_op[pipe].valid && tag_op[pipe].drain && tag_op[pipe].request &&
          (tag_op[pipe].set == set)) begin
        ways[tag_op[pipe].way] = 1'b1;
      end
    end
    if (model_drain_data.valid && (model_drain_data.set == set)) begin
      ways[model_drain_data.way] = 1'b1;
    end
    if (model_drain_wb.valid && (model_drain_wb.set == set)) begin
      ways[model_drain_wb.way] = 1'b1;
    end
    return ways;
  endfunction

  function automatic way_mask_t sb_ways_in(set_index_t set);
    way_mask_t ways;
    ways = '0;
    foreach (sb_entries[k]) begin
      if ((k == 0 || sb_entries[k].started) && sb_entries[k].set == set) begin
        ways[sb_entries[k].way] = 1'b1;
      end
    end
    return ways;
  endfunction

  // Store buffer side: open entries on lines held in E or M, offer the oldest unstarted one
  function automatic void drive_sb();
    int started;
    if (profile.sb_percent == 0) return;
    if (sb_entries.size() < SB_DEPTH && chance(profile.sb_percent)) begin
      set_index_t set;
      way_mask_t owned;
      set = pick_set();
      owned = '0;
      for (int way = 0; way < WAY_COUNT; way++) begin
        owned[way] = (model_state[set][way] inside {MESI_E, MESI_M}) && !reserved[set][way];
      end
      if (owned != '0) begin
        sb_entry_t entry;
        int way;
        do begin
          way = $urandom_range(WAY_COUNT - 1, 0);
        end while (!owned[way]);
        entry.set = set;
        entry.way = way_index_t'(way);
        entry.data = random_line();
        entry.mask = '0;
        for (int dw = 0; dw < BANK_COUNT; dw++) begin
          if (chance(25)) begin
            entry.mask[dw*DW_BYTES+:DW_BYTES] = chance(50) ? '1 : byte_mask_t'($urandom);
          end
        end
        if (entry.mask == '0) entry.mask[DW_BYTES-1:0] = '1;
        entry.started = 1'b0;
        sb_entries.push_back(entry);
      end
    end
    started = 0;
    foreach (sb_entries[k]) begin
      if (sb_entries[k].started) started++;
    end
    sb_dc_drain_start_valid = started < sb_entries.size();
    sb_dc_drain_start = '0;
    if (sb_dc_drain_start_valid) begin
      sb_entry_t next;
      next = sb_entries[started];
      sb_dc_drain_start.set = next.set;
      sb_dc_drain_start.way = next.way;
      for (int dw = 0; dw < BANK_COUNT; dw++) begin
        sb_dc_drain_start.full_banks[dw] = next.mask[dw*DW_BYTES+:DW_BYTES] == '1;
        sb_dc_drain_start.partial_banks[dw] = (next.mask[dw*DW_BYTES+:DW_BYTES] != '0)
            && (next.mask[dw*DW_BYTES+:DW_BYTES] != '1);
      end
      sb_dc_drain_start.reserve = chance(15);
      sb_dc_drain_start.fresh = (started == 0) && chance(20);
    end
    sb_dc_head_way = '0;
    if (sb_entries.size() != 0) begin
      sb_dc_head_way = '{valid: 1'b1, set: sb_entries[0].set, way: sb_entries[0].way};
      sb_dc_drain_data = sb_entries[0].data;
      sb_dc_drain_mask = sb_entries[0].mask;
    end
    sb_dc_drain_next_data = sb_entries.size() > 1 ? sb_entries[1].data : random_line();
  endfunction

  // Expected pipe grants once the drain pipeline has claimed its banks in this cycle
  function automatic void regrant();
    bank_mask_t busy;
    busy = (model_slot ? '1 : '0) | (model_drain_data.valid ? model_drain_data.banks : '0) |
        (model_drain_wb.valid ? model_drain_wb.banks : '0) |
        (u_dc.write_valid ? u_dc.write_banks : '0);
    model_grants(busy, busy | (u_dc.read_grant ? u_dc.read_banks : '0), 1'b0);
  endfunction

  // Apply the drain pipeline's writes of this edge: full doublewords in the read stage, the
  // merged partial ones in the write stage
  function automatic void step_sb();
    int started;
    if (profile.sb_percent == 0) return;
    started = 0;
    foreach (sb_entries[k]) begin
      if (sb_entries[k].started) started++;
    end
    if (u_dc.read_valid && !u_dc.read_grant) counters.sb_read_waits++;
    if (u_dc.read_grant) begin
      sb_entry_t reader;
      int position;
      position = dc_sb_drain_done ? 1 : 0;
      reader = sb_entries[position];
      if (u_dc.read_reserve) counters.sb_reserved_reads++;
      for (int dw = 0; dw < BANK_COUNT; dw++) begin
        if (reader.mask[dw*DW_BYTES+:DW_BYTES] == '1) begin
          model_data[reader.set][reader.way][dw*XLEN+:XLEN] = reader.data[dw*XLEN+:XLEN];
        end
      end
    end
    if (dc_sb_drain_done) begin
      sb_entry_t head;
      head = sb_entries.pop_front();
      started--;
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (head.mask[b]) begin
          model_data[head.set][head.way][b*8+:8] = head.data[b*8+:8];
          if (head.mask[(b/DW_BYTES)*DW_BYTES+:DW_BYTES] != '1) counters.sb_partial_writes++;
        end
      end
    end
    if (sb_dc_drain_start_valid && dc_sb_drain_start_ready) begin
      if (model_state[sb_dc_drain_start.set][sb_dc_drain_start.way] inside {MESI_E, MESI_M}) begin
        model_state[sb_dc_drain_start.set][sb_dc_drain_start.way] = MESI_M;
      end else begin
        fail("a drain started on a line that is not held in E or M");
      end
      sb_entries[started].started = 1'b1;
      counters.sb_starts++;
      if (started > 0) counters.sb_back_to_back++;
      if (sb_dc_drain_start.fresh) counters.sb_fresh_starts++;
    end

    // A drop forgets the way of an entry that has not started, and never meets a started one
    if (dc_way_drop.valid) begin
      for (int k = sb_entries.size() - 1; k >= 0; k--) begin
        if (sb_entries[k].set == dc_way_drop.set && sb_entries[k].way == dc_way_drop.way) begin
          if (sb_entries[k].started) begin
            fail("a line in the drain pipeline was dropped");
          end else begin
            sb_entries.delete(k);
            counters.sb_entries_dropped++;
          end
        end
      end
    end
  endfunction

  // Victim port: start a miss, an upgrade, or only probe the choice
  function automatic void drive_victim();
    set_index_t set;
    way_mask_t exclude;
    way_mask_t drain_ways;
    logic valid;
    way_index_t way;
    mesi_e state;
    bit start;

    set = pick_set();
    start = (transactions < MAX_TRANSACTIONS) && chance(profile.miss_percent);
    exclude = reserved[set];
    if (chance(profile.exclude_percent)) begin
      exclude |= way_mask_t'($urandom);
    end
    if (chance(profile.exclude_percent / 4)) begin
      exclude = '1;
    end
    mshr_dc_victim_set = set;
    mshr_dc_victim_exclude = exclude;

    // The unit adds the ways of the drain in flight, the store buffer head's way and the ways in
    // the drain pipeline, which are the started entries
    drain_ways = drain_ways_in(set) | sb_ways_in(set);
    model_victim(set, exclude | drain_ways, valid, way, state);
    if (sb_entries.size() != 0 && sb_entries[0].set == set && valid) begin
      logic plain_valid;
      way_index_t plain_way;
      mesi_e plain_state;
      model_victim(set, exclude | drain_ways_in(set), plain_valid, plain_way, plain_state);
      if (plain_valid && plain_way == sb_entries[0].way) counters.sb_head_excluded++;
    end
    if (!valid) begin
      counters.victim_none++;
    end

    if (start && valid) begin
      dc_line_req_t request;
      reserved[set][way] = 1'b1;
      transactions++;
      if (state != MESI_I) begin
        request = '0;
        request.op = LINE_EVICT;
        request.set = set;
        request.way = way;
        line_queue.push_back(request);
      end
      request = '0;
      request.op = LINE_FILL;
      request.set = set;
      request.way = way;
      request.tag = pick_fill_tag(set);
      request.state = mesi_e'($urandom_range(3, 1));
      request.data = random_line();
      line_queue.push_back(request);
    end else if ((transactions < MAX_TRANSACTIONS) && chance(profile.upgrade_percent)) begin
      way_index_t shared_ways[$];
      set = pick_set();
      for (int candidate = 0; candidate < WAY_COUNT; candidate++) begin
        if ((model_state[set][candidate] == MESI_S) && !reserved[set][candidate]) begin
          shared_ways.push_back(way_index_t'(candidate));
        end
      end
      if (shared_ways.size() != 0) begin
        dc_line_req_t request;
        request = '0;
        request.op = LINE_UPGRADE;
        request.set = set;
        request.way = shared_ways[$urandom_range(shared_ways.size()-1, 0)];
        reserved[set][request.way] = 1'b1;
        transactions++;
        line_queue.push_back(request);
      end
    end
    victim_expected_valid = valid;
    victim_expected_way   = way;
    victim_expected_state = state;
  endfunction

  // Compare every output with the model
  function automatic void check_outputs();
    if (dc_agu_tag_block_ag !== model_block) begin
      fail($sformatf("tag block %b, expected %b", dc_agu_tag_block_ag, model_block));
    end
    if (dc_mshr_line_ready !== model_slot) begin
      fail($sformatf("line ready %b, expected %b", dc_mshr_line_ready, model_slot));
    end
    if (dc_mshr_line_done !== model_done) begin
      fail($sformatf("line done %b, expected %b", dc_mshr_line_done, model_done));
    end
    if (dc_mshr_line_resp_valid !== model_evict.valid) begin
      fail($sformatf(
           "evict response valid %b, expected %b", dc_mshr_line_resp_valid, model_evict.valid));
    end else if (model_evict.valid) begin
      if ((dc_mshr_line_resp.state !== model_evict.state) ||
          (dc_mshr_line_resp.tag !== model_evict.tag)) begin
        fail($sformatf(
             "evict response tag %h state %0d, expected tag %h state %0d",
             dc_mshr_line_resp.tag,
             dc_mshr_line_resp.state,
             model_evict.tag,
             model_evict.state
             ));
      end
      if ((model_evict.state == MESI_M) && (dc_mshr_line_resp.data !== model_evict.data)) begin
        fail("evict response data differs from the model line");
      end
    end

    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (tag_op[pipe].valid) begin
        if (dc_agu_lookup_tag[pipe].hit !== tag_op[pipe].hit) begin
          fail($sformatf(
               "pipe %0d set %0d tag %h hit %b, expected %b",
               pipe,
               tag_op[pipe].set,
               tag_op[pipe].tag,
               dc_agu_lookup_tag[pipe].hit,
               tag_op[pipe].hit
               ));
        end else if (tag_op[pipe].hit && ((dc_agu_lookup_tag[pipe].way !== tag_op[pipe].way) ||
                     (dc_agu_lookup_tag[pipe].state !== tag_op[pipe].state))) begin
          fail($sformatf(
               "pipe %0d hit way %0d state %0d, expected way %0d state %0d",
               pipe,
               dc_agu_lookup_tag[pipe].way,
               dc_agu_lookup_tag[pipe].state,
               tag_op[pipe].way,
               tag_op[pipe].state
               ));
        end
      end
      if (agu_dc_bank_req_valid_tag[pipe] && (dc_agu_bank_grant_tag[pipe] !== tag_op[pipe].grant))
      begin
        fail($sformatf(
             "pipe %0d grant %b, expected %b (banks %b)",
             pipe,
             dc_agu_bank_grant_tag[pipe],
             tag_op[pipe].grant,
             tag_op[pipe].banks
             ));
      end
      if (data_op[pipe].valid && !data_op[pipe].drain && data_op[pipe].grant) begin
        counters.loads_checked++;
        if (dc_agu_read_data[pipe] !== data_op[pipe].read_data) begin
          fail($sformatf(
               "pipe %0d read data %h, expected %h",
               pipe,
               dc_agu_read_data[pipe],
               data_op[pipe].read_data
               ));
        end
      end
    end

    if (dc_mshr_victim_valid !== victim_expected_valid) begin
      fail($sformatf("victim valid %b, expected %b", dc_mshr_victim_valid, victim_expected_valid));
    end else if (victim_expected_valid && ((dc_mshr_victim_way !== victim_expected_way) ||
                 (dc_mshr_victim_state !== victim_expected_state))) begin
      fail($sformatf(
           "victim way %0d state %0d, expected way %0d state %0d",
           dc_mshr_victim_way,
           dc_mshr_victim_state,
           victim_expected_way,
           victim_expected_state
           ));
    end
  endfunction

  // Apply the effects of the coming clock edge to the model
  function automatic void step_model();
    drain_track_t next_drain_data;
    fill_tag_t next_fill;
    evict_resp_t next_evict;
    logic next_done;
    logic next_slot;
    logic accept;
    dc_way_drop_t drop_expect;
    dc_way_drop_t next_evict_drop;
    logic [PIPE_COUNT-1:0] next_block;

    next_drain_data = '0;
    next_fill = '0;
    next_evict = '0;
    next_done = 0;

    // Touches of the loads now in DATA, in pipe order
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (touch_valid[pipe]) begin
        model_touch(touch_set[pipe], touch_way[pipe]);
      end
    end
    touch_valid = '0;

    // Bank reads of this edge see the data before any write of this edge
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (tag_op[pipe].valid && tag_op[pipe].hit) begin
        counters.hits++;
      end
      if (tag_op[pipe].valid && tag_op[pipe].grant) begin
        if (tag_op[pipe].drain && (tag_op[pipe].banks == '0)) begin
          counters.drain_lookups++;
        end
        if (tag_op[pipe].drain) begin
          tag_op[pipe].drain_line = model_data[tag_op[pipe].set][tag_op[pipe].way];
          next_drain_data.valid = 1;
          next_drain_data.set = tag_op[pipe].set;
          next_drain_data.way = tag_op[pipe].way;
          next_drain_data.banks = tag_op[pipe].banks;
        end else begin
          for (int bank = 0; bank < BANK_COUNT; bank++) begin
            if (tag_op[pipe].banks[bank]) begin
              tag_op[pipe].read_data =
                  model_data[tag_op[pipe].set][tag_op[pipe].way][bank*XLEN+:XLEN];
            end
          end
          touch_valid[pipe] = 1'b1;
          touch_set[pipe] = tag_op[pipe].set;
          touch_way[pipe] = tag_op[pipe].way;
        end
      end
    end

    // Drain write: merge the store bytes into the doublewords read in TAG
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (wb_op[pipe].valid && wb_op[pipe].drain && wb_op[pipe].grant) begin
        line_data_t line;
        line = model_data[wb_op[pipe].set][wb_op[pipe].way];
        for (int bank = 0; bank < BANK_COUNT; bank++) begin
          if (wb_op[pipe].banks[bank]) begin
            for (int byte_index = 0; byte_index < DW_BYTES; byte_index++) begin
              int line_byte;
              line_byte = bank * DW_BYTES + byte_index;
              line[line_byte*8+:8] = wb_op[pipe].sb_mask[line_byte] ?
                  wb_op[pipe].sb_data[line_byte*8+:8] : wb_op[pipe].drain_line[line_byte*8+:8];
            end
          end
        end
        model_data[wb_op[pipe].set][wb_op[pipe].way]  = line;
        model_state[wb_op[pipe].set][wb_op[pipe].way] = MESI_M;
        counters.drain_writes++;
      end
    end

    // Line operation taken in the slot
    accept = model_slot && line_present;
    drop_expect = model_evict_drop;
    next_evict_drop = '0;
    if (line_present && !model_slot) begin
      counters.backpressure++;
    end
    if (accept) begin
      set_index_t set;
      way_index_t way;
      set = line_current.set;
      way = line_current.way;
      case (line_current.op)
        LINE_EVICT: begin
          next_evict.valid = 1;
          next_evict.tag   = model_tag[set][way];
          next_evict.state = model_state[set][way];
          next_evict.data  = model_data[set][way];
          if (model_state[set][way] == MESI_M) begin
            counters.evicts_dirty++;
          end else begin
            counters.evicts_clean++;
          end
          model_state[set][way] = MESI_I;
          next_evict_drop = '{valid: 1'b1, set: set, way: way};
        end
        LINE_FILL: begin
          model_data[set][way] = line_current.data;
          next_fill.valid = 1;
          next_fill.set = set;
          next_fill.way = way;
          next_fill.tag = line_current.tag;
          next_fill.state = line_current.state;
        end
        default: begin
          model_state[set][way] = MESI_M;
          next_done = 1;
          reserved[set][way] = 1'b0;
          transactions--;
          counters.upgrades++;
        end
      endcase
    end

    // Fill tag and state write
    if (model_fill.valid) begin
      drop_expect = '{valid: 1'b1, set: model_fill.set, way: model_fill.way};
      model_tag[model_fill.set][model_fill.way] = model_fill.tag;
      model_state[model_fill.set][model_fill.way] = model_fill.state;
      reserved[model_fill.set][model_fill.way] = 1'b0;
      pin_until[model_fill.set][model_fill.way] = cycle + PIN_CYCLES;
      transactions--;
      next_done = 1;
      counters.fills++;
    end

    // Every eviction and fill state write is reported as a way drop in its cycle
    if ((dc_way_drop.valid !== drop_expect.valid) || (drop_expect.valid
        && ((dc_way_drop.set !== drop_expect.set) || (dc_way_drop.way !== drop_expect.way)))) begin
      fail($sformatf("way drop %b %0d %0d, expected %b %0d %0d", dc_way_drop.valid, dc_way_drop.set,
                     dc_way_drop.way, drop_expect.valid, drop_expect.set, drop_expect.way));
    end
    if (drop_expect.valid) counters.way_drops++;

    next_slot  = line_present && !model_slot && !model_drain_data.valid && !model_drain_wb.valid
        && !u_dc.read_valid && !u_dc.write_valid
        && !(sb_dc_drain_start_valid && (dc_sb_drain_start_ready || sb_dc_drain_start.fresh));
    next_block = '0;
    if (accept && (line_current.op == LINE_FILL)) begin
      next_block = '1;
    end
    if (next_slot && (line_current.op == LINE_EVICT)) begin
      next_block[load_pipe_enable ? LOAD_PIPE : 0] = 1'b1;
      if (load_pipe_enable) begin
        counters.evicts_copy2++;
      end else begin
        counters.evicts_copy0++;
      end
    end
    if (accept) begin
      line_present = 0;
    end

    model_slot = next_slot;
    model_block = next_block;
    model_fill = next_fill;
    model_evict = next_evict;
    model_evict_drop = next_evict_drop;
    model_done = next_done;
    model_drain_wb = model_drain_data;
    model_drain_data = next_drain_data;

    // Advance the pipes; an ungranted drain leaves and tries again later
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      wb_op[pipe]   = data_op[pipe];
      data_op[pipe] = tag_op[pipe];
      if (data_op[pipe].drain && !data_op[pipe].grant) begin
        data_op[pipe] = '0;
      end
      tag_op[pipe] = ag_op[pipe];
    end
  endfunction

  // Victim queries while a drain is between TAG and WB
  localparam int unsigned DRAIN_ITERATIONS = 48;
  localparam int unsigned SETTLE_LIMIT = 200;

  pipe_op_t script_ag[PIPE_COUNT];

  function automatic string stage_name(int stage);
    case (stage)
      0: return "TAG";
      1: return "DATA";
      default: return "WB";
    endcase
  endfunction

  // Ask for a victim and expect the model's answer
  function automatic void drive_probe(set_index_t set, way_mask_t exclude);
    logic valid;
    way_index_t way;
    mesi_e state;
    mshr_dc_victim_set = set;
    mshr_dc_victim_exclude = exclude;
    model_victim(set, exclude | drain_ways_in(set), valid, way, state);
    if (!valid) begin
      counters.victim_none++;
    end
    victim_expected_valid = valid;
    victim_expected_way   = way;
    victim_expected_state = state;
  endfunction

  // Drive one scripted cycle and compare the outputs, leaving the model step to the caller
  task automatic directed_drive(set_index_t probe_set, way_mask_t probe_exclude);
    @(negedge clk);
    cycle++;
    drive_line();
    drive_wb();
    drive_tag();
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (script_ag[pipe].valid && dc_agu_tag_block_ag[pipe]) begin
        fail($sformatf("scripted tag read on pipe %0d meets a blocked port", pipe));
      end
      agu_dc_tag_read_valid_ag[pipe] = script_ag[pipe].valid;
      agu_dc_tag_read_set_ag[pipe] = script_ag[pipe].valid ? script_ag[pipe].set :
          set_index_t'($urandom);
      ag_op[pipe] = script_ag[pipe];
      script_ag[pipe] = '0;
    end
    drive_probe(probe_set, probe_exclude);
    #1;
    check_outputs();
  endtask

  // Run a cycle without pipe traffic, querying a set other than the one under test
  task automatic idle_cycle(set_index_t busy_set);
    set_index_t set;
    set = pick_set();
    if (set == busy_set) begin
      set = set ^ 6'd1;
    end
    directed_drive(set, way_mask_t'($urandom));
    step_model();
  endtask

  function automatic bit line_side_busy();
    return (line_queue.size() != 0) || line_present || model_fill.valid || model_done ||
        model_evict.valid || model_slot;
  endfunction

  task automatic settle(set_index_t set);
    int count;
    count = 0;
    while ((line_side_busy() || drain_in_pipes() || (model_block != '0)) &&
           (count < SETTLE_LIMIT)) begin
      idle_cycle(set);
      count++;
    end
    if (count == SETTLE_LIMIT) begin
      fail("line operations did not finish");
    end
  endtask

  // Fill every invalid way of the set, with the drained way in E
  task automatic fill_set(set_index_t set, way_index_t drained_way);
    for (int way = 0; way < WAY_COUNT; way++) begin
      if (model_state[set][way] == MESI_I) begin
        dc_line_req_t request;
        request = '0;
        request.op = LINE_FILL;
        request.set = set;
        request.way = way_index_t'(way);
        request.tag = pick_fill_tag(set);
        request.state = (way == int'(drained_way)) ? MESI_E : mesi_e'($urandom_range(3, 1));
        request.data = random_line();
        reserved[set][way] = 1'b1;
        transactions++;
        line_queue.push_back(request);
      end
    end
    settle(set);

    // Let the fill pins lapse so only the drain keeps the way from being a victim
    repeat (PIN_CYCLES) idle_cycle(set);
    if (model_state[set][drained_way] != MESI_E) begin
      fail($sformatf("set %0d way %0d is not in E before its drain", set, drained_way));
    end
  endtask

  // Touch the sibling, the other pair and the other half, so the PLRU walk ends at the way
  task automatic point_plru_at(set_index_t set, way_index_t target);
    way_index_t order[3];
    logic valid;
    way_index_t way;
    mesi_e state;
    order[0] = target ^ 3'd1;
    order[1] = target ^ 3'd2;
    order[2] = target ^ 3'd4;
    foreach (order[index]) begin
      settle(set);
      script_ag[0] = '0;
      script_ag[0].valid = 1;
      script_ag[0].set = set;
      script_ag[0].tag = model_tag[set][order[index]];
      for (int read_way = 0; read_way < WAY_COUNT; read_way++) begin
        script_ag[0].tags_read[read_way] = model_tag[set][read_way];
      end
      idle_cycle(set);
    end
    repeat (3) idle_cycle(set);
    model_victim(set, '0, valid, way, state);
    if (!valid || (way != target)) begin
      fail($sformatf("PLRU of set %0d points at way %0d, not %0d", set, way, target));
    end
  endtask

  // Drain into the way and query the victim of its set in one stage of the drain
  task automatic drain_and_probe(set_index_t set, way_index_t way, int pipe, way_mask_t exclude,
                                 int probe_stage);
    line_data_t line_before;
    line_data_t sb_data;
    line_mask_t sb_mask;
    bank_mask_t banks;
    line_data_t expected;
    logic first_valid;
    way_index_t first_way;
    mesi_e first_state;
    bit response_seen;
    int count;
    dc_line_req_t evict;

    settle(set);
    line_before = model_data[set][way];
    do begin
      banks = bank_mask_t'($urandom);
    end while (banks == '0);

    // AG
    script_ag[pipe] = '0;
    script_ag[pipe].valid = 1;
    script_ag[pipe].drain = 1;
    script_ag[pipe].set = set;
    script_ag[pipe].tag = model_tag[set][way];
    script_ag[pipe].banks = banks;
    for (int read_way = 0; read_way < WAY_COUNT; read_way++) begin
      script_ag[pipe].tags_read[read_way] = model_tag[set][read_way];
    end
    idle_cycle(set);

    // TAG, DATA and WB, with the query in one of them
    for (int stage = 0; stage < 3; stage++) begin
      if (stage == probe_stage) begin
        directed_drive(set, exclude);
      end else begin
        directed_drive(set ^ 6'd1, way_mask_t'($urandom));
      end
      if ((stage == 0) && !(tag_op[pipe].grant && tag_op[pipe].drain)) begin
        fail($sformatf("drain to set %0d way %0d was not granted", set, way));
      end
      if (stage == 2) begin
        if (!agu_dc_drain_write_valid_wb) begin
          fail($sformatf("drain to set %0d way %0d did not reach WB", set, way));
        end
        sb_data = sb_dc_drain_data;
        sb_mask = sb_dc_drain_mask;
      end
      if (stage == probe_stage) begin
        counters.drain_probes++;
        model_victim(set, exclude, first_valid, first_way, first_state);
        if (first_valid && (first_way == way)) begin
          counters.drain_way_first++;
        end
        if (dc_mshr_victim_valid && (dc_mshr_victim_way == way)) begin
          fail($sformatf(
               "set %0d way %0d offered as victim while its drain is in %s",
               set,
               way,
               stage_name(
                   stage
               )
               ));
        end
      end
      step_model();
    end

    // Evict the line and compare its bytes with the drain's merge
    expected = line_before;
    for (int line_byte = 0; line_byte < LINE_BYTES; line_byte++) begin
      if (banks[line_byte/DW_BYTES] && sb_mask[line_byte]) begin
        expected[line_byte*8+:8] = sb_data[line_byte*8+:8];
      end
    end
    evict = '0;
    evict.op = LINE_EVICT;
    evict.set = set;
    evict.way = way;
    line_queue.push_back(evict);
    response_seen = 0;
    count = 0;
    while (!response_seen && (count < SETTLE_LIMIT)) begin
      directed_drive(set ^ 6'd1, way_mask_t'($urandom));
      if (dc_mshr_line_resp_valid) begin
        response_seen = 1;
        if (dc_mshr_line_resp.state !== MESI_M) begin
          fail($sformatf(
               "drained line in set %0d way %0d evicted in state %0d",
               set,
               way,
               dc_mshr_line_resp.state
               ));
        end else if (dc_mshr_line_resp.data !== expected) begin
          fail($sformatf("drained line in set %0d way %0d lost the drain bytes", set, way));
        end else begin
          counters.drain_lines_checked++;
        end
      end
      step_model();
      count++;
    end
    if (!response_seen) begin
      fail($sformatf("no eviction response for set %0d way %0d", set, way));
    end
  endtask

  // Use each set once, alternating the pipe, and in pairs a lone allowed way or a full set under PLRU
  task automatic run_drain_victim_case();
    for (int iteration = 0; iteration < DRAIN_ITERATIONS; iteration++) begin
      set_index_t set;
      way_index_t way;
      int pipe;
      bit lone_way;
      way_mask_t exclude;
      set = set_pool[iteration];
      way = way_index_t'($urandom_range(WAY_COUNT - 1, 0));
      pipe = iteration % PIPE_COUNT;
      lone_way = ((iteration / PIPE_COUNT) % 2) == 0;
      fill_set(set, way);
      if (lone_way) begin
        exclude = ~(way_mask_t'(1) << way);
      end else begin
        point_plru_at(set, way);
        exclude = '0;
      end
      drain_and_probe(set, way, pipe, exclude, profile.probe_stage);
      if ((iteration % 16) == 15) begin
        print_counters("progress");
      end
      if (errors >= MAX_ERRORS) begin
        break;
      end
    end
  endtask

  localparam int unsigned BANK_ORDER_ITERATIONS = 6;
  localparam int unsigned ORDERS_PER_ITERATION = 12;
  localparam int unsigned PLRU_ITERATIONS = 40;

  // A load in AG that hits the given way of a filled set on one bank
  function automatic pipe_op_t scripted_load(set_index_t set, way_index_t way, bank_mask_t banks,
                                             logic [7:0] age);
    pipe_op_t op;
    op = '0;
    op.valid = 1;
    op.age = age;
    op.set = set;
    op.tag = model_tag[set][way];
    op.banks = banks;
    for (int read_way = 0; read_way < WAY_COUNT; read_way++) begin
      op.tags_read[read_way] = model_tag[set][read_way];
    end
    return op;
  endfunction

  typedef enum {
    STEP_SETTLE,
    STEP_ISSUE,
    STEP_TAG,
    STEP_DATA,
    STEP_AFTER
  } step_e;

  // Pipes and age order of one bank order item: pairs in both orders, then the triple in six
  function automatic void bank_order_item(int item, output logic [PIPE_COUNT-1:0] members,
                                          output int ranks[PIPE_COUNT]);
    int orders3[6][3] = '{'{0, 1, 2}, '{0, 2, 1}, '{1, 0, 2}, '{1, 2, 0}, '{2, 0, 1}, '{2, 1, 0}};
    int position;
    int slot;
    position = item % ORDERS_PER_ITERATION;
    members = (position < 2) ? 3'b011 : ((position < 4) ? 3'b101 : ((position < 6) ? 3'b110 : 3'b111));
    slot = 0;
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      ranks[pipe] = 0;
      if (members[pipe]) begin
        ranks[pipe] = (position < 6) ? ((position % 2) == 0 ? slot : 1 - slot) : orders3[position-6][slot];
        slot++;
      end
    end
  endfunction

  // Queue fills for the invalid ways of a set, the given way in E
  function automatic void queue_set_fills(set_index_t set, way_index_t owned_way);
    for (int way = 0; way < WAY_COUNT; way++) begin
      if ((model_state[set][way] == MESI_I) && !reserved[set][way]) begin
        dc_line_req_t request;
        request = '0;
        request.op = LINE_FILL;
        request.set = set;
        request.way = way_index_t'(way);
        request.tag = pick_fill_tag(set);
        request.state = (way == int'(owned_way)) ? MESI_E : mesi_e'($urandom_range(3, 1));
        request.data = random_line();
        reserved[set][way] = 1'b1;
        transactions++;
        line_queue.push_back(request);
      end
    end
  endfunction

  // Loads on one bank in every age order (bank_order), or three loads to one set whose PLRU
  // touches land in DATA (plru_three). Each item fills its set, waits for the line side, issues
  // the loads in AG and checks them in TAG, DATA and the cycle after.
  task automatic run_scripted_case(bit plru);
    step_e step;
    int item;
    int items;
    int ranks[PIPE_COUNT];
    logic [PIPE_COUNT-1:0] members;
    set_index_t set;
    set_index_t probe_set;
    way_mask_t probe_exclude;
    items = plru ? PLRU_ITERATIONS : BANK_ORDER_ITERATIONS * ORDERS_PER_ITERATION;
    item = 0;
    step = STEP_SETTLE;
    set = set_pool[0];
    members = '0;
    queue_set_fills(set, way_index_t'($urandom_range(WAY_COUNT - 1, 0)));
    while ((item < items) && (errors < MAX_ERRORS)) begin
      // Plan the cycle: issue the loads in AG, probe the set while its PLRU changes
      probe_set = pick_set();
      if (probe_set == set) probe_set = set ^ 6'd1;
      probe_exclude = way_mask_t'($urandom);
      if (plru && (step != STEP_SETTLE)) begin
        probe_set = set;
        probe_exclude = '0;
      end
      if ((step == STEP_SETTLE) && !line_side_busy() && !drain_in_pipes() &&
          (model_block == '0)) begin
        step = STEP_ISSUE;
      end
      if (step == STEP_ISSUE) begin
        int banks[$];
        for (int bank = 0; bank < BANK_COUNT; bank++) banks.push_back(bank);
        banks.shuffle();
        if (plru) begin
          members = '1;
          for (int pipe = 0; pipe < PIPE_COUNT; pipe++) ranks[pipe] = pipe;
        end else begin
          bank_order_item(item, members, ranks);
        end
        for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
          if (members[pipe]) begin
            script_ag[pipe] = scripted_load(set, way_index_t'($urandom_range(WAY_COUNT - 1, 0)),
                                            bank_mask_t'(1) << banks[plru ? pipe : 0],
                                            8'(10 + 3 * ranks[pipe]));
          end
        end
      end

      directed_drive(probe_set, probe_exclude);

      // TAG: the oldest load alone reads a shared bank, three loads on distinct banks all read
      if (step == STEP_TAG) begin
        for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
          logic expected;
          expected = members[pipe] && (plru || (ranks[pipe] == 0));
          if (dc_agu_bank_grant_tag[pipe] !== expected) begin
            fail($sformatf("loads on pipes %b, ranks %0d %0d %0d: pipe %0d grant %b, expected %b",
                           members, ranks[0], ranks[1], ranks[2], pipe,
                           dc_agu_bank_grant_tag[pipe], expected));
          end
        end
      end

      // The PLRU bits change at the end of DATA
      if (plru && (step inside {STEP_TAG, STEP_DATA, STEP_AFTER}) &&
          (u_dc.plru_q[set] !== model_plru[set])) begin
        fail($sformatf("set %0d PLRU %b in %s, expected %b", set, u_dc.plru_q[set],
                       stage_name(int'(step) - int'(STEP_TAG)), model_plru[set]));
      end
      step_model();

      // Advance to the next stage or item
      case (step)
        STEP_ISSUE: step = STEP_TAG;
        STEP_TAG: step = STEP_DATA;
        STEP_DATA: step = STEP_AFTER;
        STEP_AFTER: begin
          step = STEP_SETTLE;
          if (plru) begin
            counters.plru_triples++;
          end else begin
            counters.age_orders++;
          end
          item++;
          if (plru || ((item % ORDERS_PER_ITERATION) == 0)) begin
            set = set_pool[plru ? (item % 8) : (item / ORDERS_PER_ITERATION)];
            queue_set_fills(set, way_index_t'($urandom_range(WAY_COUNT - 1, 0)));
            print_counters("progress");
          end
        end
        default: begin
        end
      endcase
    end
  endtask

  task automatic apply_reset(int reset_cycles);
    rst_n = 1'b0;
    drive_idle();
    reset_model();
    repeat (reset_cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic void print_counters(string label);
    $display(
        "[%0d] %s hits %0d loads %0d conflicts %0d busy %0d drains %0d evicts %0d/%0d fills %0d upgrades %0d victim-none %0d backpressure %0d resets %0d",
        cycle, label, counters.hits, counters.loads_checked, counters.pipe_conflicts,
        counters.busy_denials, counters.drain_writes, counters.evicts_dirty, counters.evicts_clean,
        counters.fills, counters.upgrades, counters.victim_none, counters.backpressure,
        counters.resets);
    $display(
        "[%0d] %s evictions on pipe 0's tags %0d, on the load pipe's %0d, age orders %0d, loads beaten by two %0d, PLRU triples %0d, drains naming no bank %0d",
        cycle, label, counters.evicts_copy0, counters.evicts_copy2, counters.age_orders,
        counters.three_way_conflicts, counters.plru_triples, counters.drain_lookups);
    if (profile.sb_percent != 0) begin
      $display(
          "[%0d] %s drain starts %0d (back to back %0d, fresh %0d), read waits %0d, reserved reads %0d, partial bytes merged %0d, head way kept from the victim %0d, entries dropped %0d",
          cycle, label, counters.sb_starts, counters.sb_back_to_back, counters.sb_fresh_starts,
          counters.sb_read_waits, counters.sb_reserved_reads, counters.sb_partial_writes,
          counters.sb_head_excluded, counters.sb_entries_dropped);
    end
    if (profile.probe_stage >= 0) begin
      $display(
          "[%0d] %s drain queries %0d, drained way first choice %0d, drained lines checked %0d",
          cycle, label, counters.drain_probes, counters.drain_way_first,
          counters.drain_lines_checked);
    end
  endfunction

  // Each case must have reached what it is meant to exercise
  function automatic string missing_events();
    if (counters.loads_checked == 0) return "no load data was checked";
    if (counters.fills == 0) return "no fill";
    if (counters.way_drops == 0) return "no way drop";
    case (profile.name)
      "conflict": begin
        if (counters.pipe_conflicts == 0) return "no pipe conflict";
        if (counters.busy_denials == 0) return "no busy bank denial";
        if (counters.drain_writes == 0) return "no drain write";
      end
      "line_ops": begin
        if (counters.evicts_dirty == 0) return "no dirty eviction";
        if (counters.evicts_clean == 0) return "no clean eviction";
        if (counters.upgrades == 0) return "no upgrade";
        if (counters.victim_none == 0) return "no fully excluded set";
        if (counters.backpressure == 0) return "no line backpressure";
        if (counters.evicts_copy0 == 0) return "no eviction read pipe 0's tags";
        if (counters.evicts_copy2 == 0) return "no eviction read the load pipe's tags";
      end
      "random": begin
        if (counters.drain_writes == 0) return "no drain write";
        if (counters.drain_lookups == 0) return "no drain that names no bank was granted";
        if (counters.evicts_dirty == 0) return "no dirty eviction";
        if (counters.pipe_conflicts == 0) return "no pipe conflict";
      end
      "reset": begin
        if (counters.resets < 2) return "fewer than two resets in traffic";
      end
      "drain_pipeline": begin
        if (counters.sb_starts < 100) return "too few drain starts";
        if (counters.sb_back_to_back == 0) return "no start behind a drain in the pipeline";
        if (counters.sb_partial_writes == 0) return "no partial doubleword merged";
        if (counters.sb_read_waits == 0) return "no read stage waited for its banks";
        if (counters.sb_reserved_reads == 0) return "no read stage reserved its banks";
        if (counters.sb_fresh_starts == 0) return "no fresh start";
        if (counters.sb_head_excluded == 0) return "the head's way was never kept from being the victim";
        if (counters.sb_entries_dropped == 0) return "no waiting entry lost its way";
      end
      "bank_order": begin
        if (counters.age_orders != BANK_ORDER_ITERATIONS * ORDERS_PER_ITERATION)
          return "too few age orders";
        if (counters.three_way_conflicts == 0) return "no load lost to two others";
      end
      "plru_three": begin
        if (counters.plru_triples != PLRU_ITERATIONS) return "too few PLRU triples";
      end
      "drain_victim_tag", "drain_victim_data", "drain_victim_wb": begin
        if (counters.drain_probes != DRAIN_ITERATIONS)
          return "too few victim queries during drains";
        if (counters.drain_way_first != DRAIN_ITERATIONS) begin
          return "the drained way was not always the first choice without the drain";
        end
        if (counters.drain_lines_checked != DRAIN_ITERATIONS)
          return "too few drained lines checked";
      end
      default: begin
      end
    endcase
    return "";
  endfunction

  function automatic void select_profile(string name);
    profile.name = name;
    profile.cycles = 20000;
    profile.set_pool = 4;
    profile.bank_pool = BANK_COUNT;
    profile.op_percent = 70;
    profile.drain_percent = 10;
    profile.request_percent = 90;
    profile.miss_percent = 8;
    profile.upgrade_percent = 5;
    profile.exclude_percent = 10;
    profile.present_percent = 80;
    profile.reset_percent_x100 = 0;
    profile.probe_stage = -1;
    profile.sb_percent = 0;
    pipe_toggle_percent = 2;
    case (name)
      "basic": begin
        profile.cycles = 5000;
        profile.op_percent = 40;
        profile.drain_percent = 5;
        profile.miss_percent = 5;
        profile.exclude_percent = 0;
      end
      "conflict": begin
        profile.set_pool = 2;
        profile.bank_pool = 2;
        profile.op_percent = 95;
        profile.drain_percent = 40;
        profile.miss_percent = 3;
      end
      "line_ops": begin
        profile.set_pool = 3;
        profile.miss_percent = 40;
        profile.upgrade_percent = 30;
        profile.exclude_percent = 30;
        profile.present_percent = 50;
      end
      "random": begin
        profile.set_pool = 16;
        profile.cycles   = 30000;
      end
      "reset": begin
        profile.reset_percent_x100 = 5;
      end
      "drain_pipeline": begin
        profile.drain_percent = 0;
        profile.sb_percent = 40;
        profile.op_percent = 90;
        profile.set_pool = 3;
        profile.miss_percent = 10;
      end
      "bank_order", "plru_three": begin
        profile.set_pool = SET_COUNT;
        profile.request_percent = 100;
        profile.present_percent = 100;
      end
      "drain_victim_tag", "drain_victim_data", "drain_victim_wb": begin
        profile.set_pool = SET_COUNT;
        profile.request_percent = 100;
        profile.present_percent = 100;
        profile.probe_stage = (name == "drain_victim_tag") ? 0 : ((name == "drain_victim_data") ? 1 : 2);
      end
      default: begin
        $display("TEST dc.%s FAIL unknown case", name);
        $finish;
      end
    endcase
  endfunction

  initial begin
    string case_name;
    string missing;
    bit directed;

    if (!$value$plusargs("case=%s", case_name)) begin
      case_name = "basic";
    end
    select_profile(case_name);
    counters = '{default: 0};
    errors = 0;
    cycle = 0;
    for (int index = 0; index < TAG_POOL_SIZE; index++) begin
      tag_pool[index] = cache_tag_t'($urandom);
    end
    for (int index = 0; index < SET_COUNT; index++) begin
      set_pool[index] = set_index_t'(index);
    end
    set_pool.shuffle();
    $display("[0] case %s: %0d cycles, %0d sets, %0d banks", profile.name, profile.cycles,
             profile.set_pool, profile.bank_pool);

    apply_reset(3);
    directed = 1'b1;
    if (profile.probe_stage >= 0) begin
      run_drain_victim_case();
    end else if (profile.name == "bank_order") begin
      run_scripted_case(1'b0);
    end else if (profile.name == "plru_three") begin
      run_scripted_case(1'b1);
    end else begin
      directed = 1'b0;
    end
    while (!directed && (cycle < profile.cycles)) begin
      @(negedge clk);
      cycle++;
      if (chance(pipe_toggle_percent)) begin
        load_pipe_enable = !load_pipe_enable;
      end
      if ((profile.reset_percent_x100 != 0) && ($urandom_range(
              9999, 0
          ) < profile.reset_percent_x100)) begin
        $display("[%0d] reset in traffic", cycle);
        counters.resets++;
        apply_reset(1 + $urandom_range(2, 0));
        continue;
      end
      drive_line();
      drive_wb();
      drive_tag();
      drive_ag();
      drive_sb();
      drive_victim();
      #1;
      if (profile.sb_percent != 0) regrant();
      check_outputs();
      step_sb();
      step_model();
      if ((cycle % PROGRESS_INTERVAL) == 0) begin
        print_counters("progress");
      end
      if (errors >= MAX_ERRORS) begin
        break;
      end
    end
    print_counters("end");

    missing = missing_events();
    if (errors != 0) begin
      $display("TEST dc.%s FAIL %0d mismatches, first: %s", profile.name, errors, first_error);
    end else if (missing != "") begin
      $display("TEST dc.%s FAIL %s", profile.name, missing);
    end else begin
      $display("TEST dc.%s PASS", profile.name);
    end
    $finish;
  end

endmodule
