// Predictor unit testbench

module tb_rdl_mdp;
  import rdl_pkg::*;
  import rdl_mdp_pkg::*;

  localparam int TABLE_SIZE = 4096;
  localparam int SWEEP_CYCLES = 64;
  localparam int DEFER_CAPACITY = 4;
  localparam int UPDATE_CAPACITY = 4;
  localparam int HOT_WORDS = 8;
  localparam int HISTORY_LIMIT = 8;
  localparam int ERROR_LIMIT = 8;
  localparam int COUNT_MASK = 32'h0000_FFFF;

  typedef struct {
    int read_pct;
    int pair_pct;
    int success_pct;
    int collision_pct;
    int flush_permille;
    int clear_permille;
    int reset_permille;
    int mode_permille;
    int hot_pct;
  } knobs_t;

  typedef struct {
    mdp_read_t read;
    bit from_queue;
  } pending_t;

  typedef struct {
    lq_ptr_t lq_before;
    sq_ptr_t sq_before;
  } op_mark_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Inputs
  logic [DISPATCH_WIDTH-1:0] read_valid;
  mdp_read_t [DISPATCH_WIDTH-1:0] read_req;
  logic flush_valid;
  flush_t flush;
  mdp_mode_e mode;
  logic [MDP_MONITOR_WIDTH-1:0] window;
  logic [MDP_MONITOR_WIDTH-1:0] threshold;
  logic clear;
  logic [MDP_IDLE_WIDTH-1:0] idle_slots;
  logic success_valid;
  mdp_success_t success;
  logic collision_valid;
  mdp_collision_t collision;

  // Outputs
  logic dispatch_ready;
  logic [DISPATCH_WIDTH-1:0] result_valid;
  mdp_result_t [DISPATCH_WIDTH-1:0] result;
  logic busy;
  color_t global_color;
  logic color_enable;
  logic collision_ready;
  mdp_count_t deferred_count;
  mdp_count_t update_count;
  mdp_count_t drop_count;

  rdl_mdp u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .top_mdp_read_valid_i(read_valid),
      .top_mdp_read_i(read_req),
      .mdp_top_dispatch_ready_o(dispatch_ready),
      .mdp_top_result_valid_o(result_valid),
      .mdp_top_result_o(result),
      .top_mdp_flush_valid_i(flush_valid),
      .top_mdp_flush_i(flush),
      .csr_mdp_mode_i(mode),
      .csr_mdp_window_i(window),
      .csr_mdp_threshold_i(threshold),
      .csr_mdp_clear_i(clear),
      .mdp_top_busy_o(busy),
      .mdp_top_global_color_o(global_color),
      .mdp_top_color_enable_o(color_enable),
      .top_mdp_idle_slots_i(idle_slots),
      .top_mdp_success_valid_i(success_valid),
      .top_mdp_success_i(success),
      .top_mdp_collision_valid_i(collision_valid),
      .top_mdp_collision_i(collision),
      .mdp_top_collision_ready_o(collision_ready),
      .mdp_top_deferred_count_o(deferred_count),
      .mdp_top_update_count_o(update_count),
      .mdp_top_drop_count_o(drop_count)
  );

  // Reference model state
  int model_table[TABLE_SIZE];
  int model_global;
  pending_t model_defer[$];
  bit model_stage_valid[DISPATCH_WIDTH];
  mdp_read_t model_stage_read[DISPATCH_WIDTH];
  int model_stage_color[DISPATCH_WIDTH];
  mdp_update_t model_updates[$];
  int model_busy_left;
  int model_idle_prev;
  int model_cycle_count;
  int model_slot_count;
  int model_deferred;
  int model_made;
  int model_dropped;
  // Deferred reads and drops reach their counters a cycle late
  int model_deferred_shown;
  int model_dropped_shown;

  // Run bookkeeping
  string case_name;
  int errors;
  string first_error;
  int cycle_number;
  int results_checked;
  int flushed_reads;
  int zeroed_reads;
  int low_events;
  int clears_seen;
  int resets_seen;
  int global_changes;
  int collisions_taken;
  int successes_skipped;
  int pairs_same_word;
  int pairs_same_bank;
  int pairs_cross_bank;
  bit [2:0] admit_pipe;
  bit collision_pending;
  lq_ptr_t lq_tail;
  sq_ptr_t sq_tail;
  op_mark_t op_history[$];
  mdp_index_t hot_word[HOT_WORDS];

  // Record a mismatch
  function automatic void fail(string what);
    errors++;
    if (errors == 1) begin
      first_error = $sformatf("cycle %0d: %s", cycle_number, what);
    end
    if (errors <= ERROR_LIMIT) begin
      $display("mismatch at cycle %0d: %s", cycle_number, what);
    end
  endfunction

  // Split an index into its fields
  function automatic int word_of(mdp_index_t index);
    return int'(index) >> 5;
  endfunction

  function automatic int bank_of(mdp_index_t index);
    return (int'(index) >> 5) & 1;
  endfunction

  function automatic int row_of(mdp_index_t index);
    return int'(index) >> 6;
  endfunction

  function automatic bit flushed_by(mdp_read_t entry, flush_t point);
    bit lq_young;
    bit sq_young;
    lq_young = entry.lq_valid && !lq_ptr_older(entry.lq_index, point.lq_index);
    sq_young = entry.sq_valid && !sq_ptr_older(entry.sq_index, point.sq_index);
    return lq_young || sq_young;
  endfunction

  function automatic int saturate_up(int color);
    return (color >= 3) ? 3 : color + 1;
  endfunction

  // Reset the model
  function automatic void model_reset();
    for (int i = 0; i < TABLE_SIZE; i++) begin
      model_table[i] = 0;
    end
    model_global = 0;
    model_defer.delete();
    model_updates.delete();
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      model_stage_valid[k] = 0;
    end
    model_busy_left = SWEEP_CYCLES;
    model_idle_prev = 0;
    model_cycle_count = 0;
    model_slot_count = 0;
    model_deferred = 0;
    model_made = 0;
    model_dropped = 0;
    model_deferred_shown = 0;
    model_dropped_shown = 0;
    admit_pipe = '0;
    collision_pending = 0;
  endfunction

  // Compare one cycle and advance the model
  function automatic void model_step();
    bit busy_now;
    bit aggressive;
    bit expected_valid[DISPATCH_WIDTH];
    bit low;
    int global_next;
    pending_t pending[$];
    int served;
    bit read_bank_used[2];
    int read_bank_row[2];
    int start_size;
    int room;
    int pushed;
    int load_new;
    int store_new;

    busy_now   = (model_busy_left > 0);
    aggressive = (mode == MDP_AGGRESSIVE);

    // Check the registered outputs
    if (busy !== busy_now) fail($sformatf("busy %0b, model %0b", busy, busy_now));
    if (int'(global_color) != model_global) begin
      fail($sformatf("global color %0d, model %0d", global_color, model_global));
    end
    if (collision_ready !== (model_updates.size() <= UPDATE_CAPACITY - 2)) begin
      fail($sformatf("collision ready %0b, model queue %0d", collision_ready, model_updates.size()
           ));
    end
    if (color_enable !== (mode == MDP_BASIC || mode == MDP_AGGRESSIVE)) begin
      fail("color enable");
    end
    if (int'(deferred_count) != (model_deferred_shown & COUNT_MASK)) begin
      fail($sformatf("deferred count %0d, model %0d", deferred_count, model_deferred_shown));
    end
    if (int'(update_count) != (model_made & COUNT_MASK)) begin
      fail($sformatf("update count %0d, model %0d", update_count, model_made));
    end
    if (int'(drop_count) != (model_dropped_shown & COUNT_MASK)) begin
      fail($sformatf("drop count %0d, model %0d", drop_count, model_dropped_shown));
    end
    model_deferred_shown = model_deferred;
    model_dropped_shown = model_dropped;

    // Check the color results
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      expected_valid[k] = model_stage_valid[k] &&
          !(flush_valid && flushed_by(model_stage_read[k], flush));
      if (model_stage_valid[k] && !expected_valid[k]) flushed_reads++;
      if (result_valid[k] !== expected_valid[k]) begin
        fail($sformatf("result %0d valid %0b, model %0b", k, result_valid[k], expected_valid[k]));
      end else if (expected_valid[k]) begin
        results_checked++;
        if (int'(result[k].color) != model_stage_color[k]) begin
          fail($sformatf(
               "result %0d index %03h color %0d, model %0d",
               k,
               model_stage_read[k].mdp_index,
               result[k].color,
               model_stage_color[k]
               ));
        end
        if (result[k].lq_valid !== model_stage_read[k].lq_valid ||
            result[k].lq_index !== model_stage_read[k].lq_index ||
            result[k].sq_valid !== model_stage_read[k].sq_valid ||
            result[k].sq_index !== model_stage_read[k].sq_index) begin
          fail($sformatf("result %0d queue pointers", k));
        end
      end
    end

    // Port monitor, then entering stores in age order
    low = (threshold != 0) && (model_slot_count + model_idle_prev >= int'(threshold));
    if (low || (model_cycle_count + 1 >= int'(window))) begin
      model_cycle_count = 0;
      model_slot_count  = 0;
    end else begin
      model_cycle_count++;
      model_slot_count += model_idle_prev;
    end
    model_idle_prev = int'(idle_slots);
    if (low) low_events++;

    global_next = model_global;
    if (low) global_next = aggressive ? 3 : saturate_up(global_next);
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      if (expected_valid[k] && model_stage_read[k].sq_valid) begin
        if (aggressive) begin
          if (model_stage_color[k] == 3 && global_next > 0) global_next--;
        end else if (model_stage_color[k] < global_next) begin
          global_next = model_stage_color[k];
        end
      end
    end
    if (clear) global_next = 0;
    if (global_next != model_global) global_changes++;
    model_global = global_next;

    // Serve reads oldest first
    foreach (model_defer[i]) pending.push_back(model_defer[i]);
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      if (read_valid[k]) pending.push_back('{read: read_req[k], from_queue: 0});
    end
    served = 0;
    if (pending.size() >= 1) served = 1;
    if (pending.size() >= 2 && (word_of(
            pending[0].read.mdp_index
        ) == word_of(
            pending[1].read.mdp_index
        ) || bank_of(
            pending[0].read.mdp_index
        ) != bank_of(
            pending[1].read.mdp_index
        ))) begin
      served = 2;
    end
    read_bank_used = '{0, 0};
    read_bank_row  = '{0, 0};
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      model_stage_valid[k] = 0;
      if (k < served) begin
        model_stage_valid[k] =
            !(flush_valid && pending[k].from_queue && flushed_by(pending[k].read, flush));
        model_stage_read[k] = pending[k].read;
        model_stage_color[k] = busy_now ? 0 : model_table[pending[k].read.mdp_index];
        if (busy_now) zeroed_reads++;
        if (!pending[k].from_queue && k == 1) begin
          if (word_of(pending[0].read.mdp_index) == word_of(pending[1].read.mdp_index)) begin
            pairs_same_word++;
          end else begin
            pairs_cross_bank++;
          end
        end
        if (!busy_now) begin
          read_bank_used[bank_of(pending[k].read.mdp_index)] = 1;
          read_bank_row[bank_of(pending[k].read.mdp_index)]  = row_of(pending[k].read.mdp_index);
        end
      end
    end
    if (pending.size() >= 2 && served == 1 && !pending[1].from_queue) pairs_same_bank++;
    model_defer.delete();
    for (int i = served; i < pending.size(); i++) begin
      if (pending[i].from_queue && flush_valid && flushed_by(pending[i].read, flush)) begin
        flushed_reads++;
      end else begin
        model_defer.push_back('{read: pending[i].read, from_queue: 1});
        if (!pending[i].from_queue) model_deferred++;
      end
    end
    if (model_defer.size() > DEFER_CAPACITY) begin
      fail($sformatf("deferred queue would hold %0d reads", model_defer.size()));
    end

    // Write the oldest update unless its word is read now
    start_size = model_updates.size();
    if (start_size > 0 && !busy_now) begin
      mdp_update_t head;
      head = model_updates[0];
      if (!(read_bank_used[bank_of(
              head.mdp_index
          )] && read_bank_row[bank_of(
              head.mdp_index
          )] == row_of(
              head.mdp_index
          ))) begin
        void'(model_updates.pop_front());
        model_table[head.mdp_index] = int'(head.color);
        model_made++;
      end
    end

    // Queue new updates, store before load before success
    room   = UPDATE_CAPACITY - start_size;
    pushed = 0;
    if (collision_valid && room >= 2) begin
      collisions_taken++;
      load_new  = saturate_up(int'(collision.load_issue_color));
      store_new = aggressive ? 3 : load_new - 1;
      if (store_new != int'(collision.store_dispatch_color)) begin
        model_updates.push_back('{mdp_index: collision.store_index, color: color_t'(store_new)});
        pushed++;
      end
      model_updates.push_back('{mdp_index: collision.load_index, color: color_t'(load_new)});
      pushed++;
    end
    if (success_valid) begin
      if ((success.store && aggressive) || success.new_color == success.dispatch_color) begin
        successes_skipped++;
      end else if (start_size + pushed < UPDATE_CAPACITY) begin
        model_updates.push_back('{mdp_index: success.mdp_index, color: success.new_color});
      end else begin
        model_dropped++;
      end
    end

    // Clear sweep
    if (clear) begin
      clears_seen++;
      model_busy_left = SWEEP_CYCLES;
      for (int i = 0; i < TABLE_SIZE; i++) model_table[i] = 0;
    end else if (model_busy_left > 0) begin
      model_busy_left--;
    end
  endfunction

  // Quiet inputs
  task automatic drive_idle();
    read_valid = '0;
    read_req = '0;
    flush_valid = 1'b0;
    flush = '0;
    clear = 1'b0;
    idle_slots = '0;
    success_valid = 1'b0;
    success = '0;
    collision_valid = collision_pending;
  endtask

  // Finish a cycle whose inputs are set
  task automatic finish_cycle();
    #1;
    model_step();
    if (collision_valid && collision_ready) collision_pending = 0;
    @(negedge clk);
    cycle_number++;
    admit_pipe = {admit_pipe[1:0], dispatch_ready && !busy};
  endtask

  task automatic idle_cycles(int count);
    repeat (count) begin
      drive_idle();
      finish_cycle();
    end
  endtask

  task automatic wait_sweep();
    int guard;
    guard = 0;
    while ((busy || admit_pipe != 3'b111) && guard < 4 * SWEEP_CYCLES) begin
      drive_idle();
      finish_cycle();
      guard++;
    end
    if (busy) fail("sweep never ended");
  endtask

  // Reset in the middle of a cycle
  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    drive_idle();
    collision_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    resets_seen++;
  endtask

  // Build a dispatch read with queue pointers
  function automatic mdp_read_t make_read(mdp_index_t index);
    mdp_read_t entry;
    int kind;
    kind = $urandom_range(0, 9);
    entry = '0;
    entry.mdp_index = index;
    entry.lq_index = lq_ptr_t'($urandom);
    entry.sq_index = sq_ptr_t'($urandom);
    op_history.push_back('{lq_before: lq_tail, sq_before: sq_tail});
    if (op_history.size() > HISTORY_LIMIT) void'(op_history.pop_front());
    if (kind < 5 || kind == 9) begin
      entry.lq_valid = 1'b1;
      entry.lq_index = lq_tail;
      lq_tail = lq_ptr_add(lq_tail, 1);
    end
    if (kind >= 5) begin
      entry.sq_valid = 1'b1;
      entry.sq_index = sq_tail;
      sq_tail = sq_ptr_add(sq_tail, 1);
    end
    return entry;
  endfunction

  function automatic mdp_index_t pick_index(int hot_pct);
    if ($urandom_range(0, 99) < hot_pct) begin
      return hot_word[$urandom_range(0, HOT_WORDS-1)] | mdp_index_t'($urandom_range(0, 31));
    end
    return mdp_index_t'($urandom);
  endfunction

  // Second index of a pair by kind
  function automatic mdp_index_t pair_index(mdp_index_t first);
    int kind;
    int row;
    kind = $urandom_range(0, 3);
    if (kind == 0) return {first[11:5], 5'($urandom)};
    if (kind == 1) begin
      row = (row_of(first) + $urandom_range(1, 63)) % 64;
      return {6'(row), first[5], 5'($urandom)};
    end
    if (kind == 2) return {6'($urandom), ~first[5], 5'($urandom)};
    return mdp_index_t'($urandom);
  endfunction

  // Random inputs for one cycle
  task automatic drive_random(knobs_t knobs);
    drive_idle();
    if ($urandom_range(0, 999) < knobs.mode_permille) begin
      mode = mdp_mode_e'($urandom_range(0, 2));
    end
    if ($urandom_range(0, 999) < knobs.clear_permille) clear = 1'b1;

    // Flush at an op boundary of recent history
    if ($urandom_range(0, 999) < knobs.flush_permille) begin
      int point;
      point = $urandom_range(0, op_history.size());
      flush_valid = 1'b1;
      if (point == op_history.size()) begin
        flush.lq_index = lq_tail;
        flush.sq_index = sq_tail;
      end else begin
        flush.lq_index = op_history[point].lq_before;
        flush.sq_index = op_history[point].sq_before;
        while (op_history.size() > point) void'(op_history.pop_back());
      end
      lq_tail = flush.lq_index;
      sq_tail = flush.sq_index;
    end

    // Reads only behind an admitting ready
    if (admit_pipe[2] && $urandom_range(0, 99) < knobs.read_pct) begin
      mdp_index_t first;
      first = pick_index(knobs.hot_pct);
      if ($urandom_range(0, 99) < knobs.pair_pct) begin
        read_valid  = 2'b11;
        read_req[0] = make_read(first);
        read_req[1] = make_read(pair_index(first));
      end else if ($urandom_range(0, 1) == 0) begin
        read_valid  = 2'b01;
        read_req[0] = make_read(first);
        read_req[1] = '0;
      end else begin
        read_valid  = 2'b10;
        read_req[0] = '0;
        read_req[1] = make_read(first);
      end
    end

    // Retire updates
    if ($urandom_range(0, 99) < knobs.success_pct) begin
      success_valid = 1'b1;
      success.mdp_index = pick_index(knobs.hot_pct);
      success.store = 1'($urandom);
      success.new_color = color_t'($urandom);
      success.dispatch_color = ($urandom_range(0, 3) == 0) ? success.new_color : color_t'($urandom);
    end
    if (!collision_pending && $urandom_range(0, 99) < knobs.collision_pct) begin
      collision_pending = 1;
      collision.load_index = pick_index(knobs.hot_pct);
      collision.store_index = ($urandom_range(0, 7) == 0) ? collision.load_index :
          pick_index(knobs.hot_pct);
      collision.load_issue_color = color_t'($urandom);
      collision.store_dispatch_color = color_t'($urandom);
    end
    collision_valid = collision_pending;
    idle_slots = MDP_IDLE_WIDTH'($urandom_range(0, 2));
  endtask

  task automatic run_random(knobs_t knobs, int cycles);
    wait_sweep();
    for (int i = 0; i < cycles; i++) begin
      if ($urandom_range(0, 999) < knobs.reset_permille) begin
        apply_reset($urandom_range(1, 3));
      end
      drive_random(knobs);
      finish_cycle();
      if (!busy && model_busy_left == 0 && $urandom_range(0, 4095) == 0) begin
        window = MDP_MONITOR_WIDTH'($urandom_range(0, 40));
        threshold = MDP_MONITOR_WIDTH'($urandom_range(0, 24));
      end
    end
    idle_cycles(8);
  endtask

  // Read one color with nothing else in flight
  task automatic read_one(mdp_index_t index, output int color);
    int guard;
    guard = 0;
    while (!admit_pipe[2] && guard < 16) begin
      drive_idle();
      finish_cycle();
      guard++;
    end
    drive_idle();
    read_valid  = 2'b01;
    read_req[0] = make_read(index);
    finish_cycle();
    drive_idle();
    #1;
    color = result_valid[0] ? int'(result[0].color) : -1;
    finish_cycle();
  endtask

  // Write one color through a success update and let it drain
  task automatic write_color(mdp_index_t index, int color, int dispatch_color);
    drive_idle();
    success_valid = 1'b1;
    success.mdp_index = index;
    success.store = 1'b0;
    success.new_color = color_t'(color);
    success.dispatch_color = color_t'(dispatch_color);
    finish_cycle();
    idle_cycles(3);
  endtask

  // Two reads and one update every cycle
  task automatic case_three_ports();
    int start_made;
    int reads_sent;
    int results_seen;
    wait_sweep();
    start_made   = model_made;
    reads_sent   = 0;
    results_seen = 0;
    for (int i = 0; i < 200; i++) begin
      drive_idle();
      if (!admit_pipe[2]) fail("dispatch ready dropped with every read served");
      read_valid  = 2'b11;
      read_req[0] = make_read({6'(i % 64), 1'b0, 5'($urandom)});
      read_req[1] = make_read({6'($urandom), 1'b1, 5'($urandom)});
      reads_sent += 2;
      success_valid = 1'b1;
      success.mdp_index = {6'((i + 7) % 64), 1'b0, 5'($urandom)};
      success.store = 1'b0;
      success.new_color = color_t'(i % 4);
      success.dispatch_color = color_t'((i + 1) % 4);
      #1;
      if (i > 0 && result_valid != 2'b11) fail("a read of the pair was not answered next cycle");
      if (i > 1 && int'(update_count) != start_made + i - 1) begin
        fail($sformatf("update count %0d after %0d cycles of updates", update_count, i));
      end
      if (deferred_count != '0) fail("a read was deferred");
      results_seen += $countones(result_valid);
      finish_cycle();
    end
    drive_idle();
    #1;
    results_seen += $countones(result_valid);
    finish_cycle();
    idle_cycles(4);
    if (results_seen != reads_sent) begin
      fail($sformatf("%0d reads, %0d results", reads_sent, results_seen));
    end
    if (model_made - start_made != 200) fail("not every update was written");
    if (drop_count != '0) fail("an update was dropped");
  endtask

  // Aliasing collision keeps the load's color
  task automatic case_alias_collision();
    int color;
    mdp_index_t target;
    wait_sweep();
    target = 12'h5A3;

    // Basic, issue 1: store 1 queued first, then load 2
    mode   = MDP_BASIC;
    drive_idle();
    collision_pending = 1;
    collision.load_index = target;
    collision.store_index = target;
    collision.load_issue_color = 2'd1;
    collision.store_dispatch_color = 2'd0;
    collision_valid = 1'b1;
    finish_cycle();
    if (collision_pending) fail("collision not taken with an empty queue");
    idle_cycles(4);
    if (int'(update_count) != 2)
      fail($sformatf("%0d writes for an aliasing collision", update_count));
    read_one(target, color);
    if (color != 2) fail($sformatf("aliased entry holds %0d, the load's 2 expected", color));

    // Aggressive, issue 0: store 3 then load 1
    mode = MDP_AGGRESSIVE;
    drive_idle();
    collision_pending = 1;
    collision.load_issue_color = 2'd0;
    collision.store_dispatch_color = 2'd0;
    collision_valid = 1'b1;
    finish_cycle();
    idle_cycles(4);
    read_one(target, color);
    if (color != 1) fail($sformatf("aliased entry holds %0d, the load's 1 expected", color));

    // Neighbours in one word keep both colors
    mode = MDP_BASIC;
    drive_idle();
    collision_pending = 1;
    collision.load_index = target + 1;
    collision.store_index = target;
    collision.load_issue_color = 2'd2;
    collision.store_dispatch_color = 2'd0;
    collision_valid = 1'b1;
    finish_cycle();
    idle_cycles(4);
    read_one(target, color);
    if (color != 2) fail($sformatf("store neighbour holds %0d, 2 expected", color));
    read_one(target + 1, color);
    if (color != 3) fail($sformatf("load neighbour holds %0d, 3 expected", color));
  endtask

  // Success update equal to the dispatch color is not made
  task automatic case_success_equal();
    int color;
    int made_before;
    mdp_index_t target;
    wait_sweep();
    target = 12'h3C7;
    made_before = int'(update_count);
    write_color(target, 2, 2);
    if (int'(update_count) != made_before) fail("equal success update was written");
    read_one(target, color);
    if (color != 0) fail($sformatf("entry holds %0d after an equal update", color));
    write_color(target, 2, 1);
    if (int'(update_count) != made_before + 1) fail("changing success update was not written");
    read_one(target, color);
    if (color != 2) fail($sformatf("entry holds %0d, 2 expected", color));

    // Stores keep their color under the aggressive policy
    mode = MDP_AGGRESSIVE;
    drive_idle();
    success_valid = 1'b1;
    success.mdp_index = target;
    success.store = 1'b1;
    success.new_color = 2'd3;
    success.dispatch_color = 2'd2;
    finish_cycle();
    idle_cycles(3);
    read_one(target, color);
    if (color != 2) fail($sformatf("aggressive store success changed the entry to %0d", color));
    if (drop_count != '0) fail("an update was dropped");
  endtask

  // Global color under both policies
  // Idle slots that the AGU reports in a cycle with a color-held load, against the two-wide rate
  function automatic int two_wide_idle(int ops_entered);
    return (ops_entered < 2) ? 2 - ops_entered : 0;
  endfunction

  // Port monitor with up to three ops entering the pipes a cycle
  task automatic case_monitor_rate();
    int seen_ops[4];
    knobs_t quiet;
    wait_sweep();
    mode = MDP_BASIC;
    window = 16'd1000;
    threshold = 16'd10;

    // Two or three ops entering leave no slot idle, so the global color stays
    for (int i = 0; i < 400; i++) begin
      drive_idle();
      idle_slots = MDP_IDLE_WIDTH'(two_wide_idle($urandom_range(2, 3)));
      finish_cycle();
    end
    idle_cycles(2);
    if (global_color != 2'd0) begin
      fail($sformatf("global color %0d rose with two or more ops entering each cycle", global_color));
    end

    // One op entering leaves one slot idle, so ten cycles reach the threshold
    for (int i = 0; i < 10; i++) begin
      drive_idle();
      idle_slots = MDP_IDLE_WIDTH'(two_wide_idle(1));
      finish_cycle();
    end
    idle_cycles(2);
    if (global_color != 2'd1) begin
      fail($sformatf("global color %0d after ten cycles with one op entering", global_color));
    end

    // Random mixes with dispatch reads, checked against the model cycle by cycle. Updates,
    // flushes and mode changes are left out so only the monitor moves the global color up.
    window = 16'd40;
    quiet = '{
        read_pct: 80,
        pair_pct: 70,
        success_pct: 0,
        collision_pct: 0,
        flush_permille: 0,
        clear_permille: 0,
        reset_permille: 0,
        mode_permille: 0,
        hot_pct: 50
    };
    for (int i = 0; i < 20000; i++) begin
      int ops;
      bit held;
      drive_random(quiet);
      ops = $urandom_range(0, 3);
      held = $urandom_range(0, 99) < 60;
      idle_slots = held ? MDP_IDLE_WIDTH'(two_wide_idle(ops)) : '0;
      if (held) seen_ops[ops]++;
      finish_cycle();
    end
    for (int ops = 0; ops < 4; ops++) begin
      require(seen_ops[ops] > 100, $sformatf("held cycles with %0d ops entering", ops));
    end
    require(low_events > 50, "low utilization");
  endtask

  task automatic case_policies();
    int color;
    mdp_index_t store_at;
    wait_sweep();
    store_at = 12'h081;
    write_color(store_at, 1, 0);
    write_color(store_at + 2, 3, 0);

    // Basic: low utilization raises one step, saturating
    mode = MDP_BASIC;
    window = 16'd100;
    threshold = 16'd4;
    for (int step = 1; step <= 4; step++) begin
      for (int i = 0; i < 2; i++) begin
        drive_idle();
        idle_slots = 2'd2;
        finish_cycle();
      end
      idle_cycles(2);
      if (int'(global_color) != ((step > 3) ? 3 : step)) begin
        fail($sformatf("basic global color %0d after %0d low windows", global_color, step));
      end
    end

    // A store of color 1 entering pulls the global color down
    drive_idle();
    read_valid = 2'b01;
    read_req[0] = make_read(store_at);
    read_req[0].lq_valid = 1'b0;
    read_req[0].sq_valid = 1'b1;
    finish_cycle();
    idle_cycles(2);
    if (global_color != 2'd1)
      fail($sformatf("basic global color %0d after a store of 1", global_color));

    // Aggressive: low utilization jumps to 3, a colliding store steps down
    mode = MDP_AGGRESSIVE;
    for (int i = 0; i < 2; i++) begin
      drive_idle();
      idle_slots = 2'd2;
      finish_cycle();
    end
    idle_cycles(2);
    if (global_color != 2'd3)
      fail($sformatf("aggressive global color %0d after low", global_color));
    threshold = 16'd0;
    for (int i = 0; i < 2; i++) begin
      drive_idle();
      read_valid = 2'b01;
      read_req[0] = make_read(store_at + 2);
      read_req[0].lq_valid = 1'b0;
      read_req[0].sq_valid = 1'b1;
      finish_cycle();
      idle_cycles(2);
    end
    if (global_color != 2'd1) begin
      fail($sformatf("aggressive global color %0d after two colliding stores", global_color));
    end
    drive_idle();
    read_valid = 2'b01;
    read_req[0] = make_read(store_at);
    read_req[0].lq_valid = 1'b0;
    read_req[0].sq_valid = 1'b1;
    finish_cycle();
    idle_cycles(2);
    if (global_color != 2'd1) fail("aggressive global color moved for a quiet store");
    read_one(store_at, color);
    if (color != 1) fail($sformatf("store entry holds %0d, 1 expected", color));
  endtask

  // Coverage floor for random runs
  task automatic require(bit condition, string what);
    if (!condition) fail($sformatf("run never reached: %s", what));
  endtask

  knobs_t knobs;

  initial begin
    if (!$value$plusargs("case=%s", case_name)) case_name = "missing";
    errors = 0;
    first_error = "";
    cycle_number = 0;
    results_checked = 0;
    flushed_reads = 0;
    zeroed_reads = 0;
    low_events = 0;
    clears_seen = 0;
    resets_seen = 0;
    global_changes = 0;
    collisions_taken = 0;
    successes_skipped = 0;
    pairs_same_word = 0;
    pairs_same_bank = 0;
    pairs_cross_bank = 0;
    lq_tail = '0;
    sq_tail = '0;
    for (int i = 0; i < HOT_WORDS; i++) hot_word[i] = mdp_index_t'($urandom) & 12'hFE0;
    mode = MDP_CONSERVATIVE;
    window = 16'd64;
    threshold = 16'd16;
    collision = '0;
    collision_pending = 0;
    drive_idle();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    $display("case %s", case_name);

    knobs = '{
        read_pct: 80,
        pair_pct: 70,
        success_pct: 30,
        collision_pct: 10,
        flush_permille: 20,
        clear_permille: 0,
        reset_permille: 0,
        mode_permille: 2,
        hot_pct: 50
    };
    case (case_name)
      "three_ports": case_three_ports();
      "alias_collision": case_alias_collision();
      "success_equal": case_success_equal();
      "policies": case_policies();
      "monitor_rate": case_monitor_rate();
      "random_pairs": begin
        knobs.success_pct = 0;
        knobs.collision_pct = 0;
        knobs.read_pct = 95;
        knobs.pair_pct = 90;
        run_random(knobs, 100000);
        require(pairs_same_word > 100, "pairs in one word");
        require(pairs_same_bank > 100, "pairs in one bank");
        require(pairs_cross_bank > 100, "pairs across banks");
        require(model_deferred > 100, "deferred reads");
        require(flushed_reads > 20, "flushed reads");
      end
      "random_updates": begin
        knobs.success_pct = 90;
        knobs.collision_pct = 60;
        knobs.hot_pct = 90;
        mode = MDP_BASIC;
        run_random(knobs, 100000);
        require(model_dropped > 100, "dropped success updates");
        require(model_made > 1000, "table writes");
        require(collisions_taken > 500, "collisions");
        require(successes_skipped > 100, "skipped success updates");
      end
      "random_flush": begin
        knobs.flush_permille = 200;
        run_random(knobs, 100000);
        require(flushed_reads > 500, "flushed reads");
      end
      "random_mode": begin
        knobs.mode_permille = 20;
        window = 16'd12;
        threshold = 16'd6;
        run_random(knobs, 100000);
        require(low_events > 100, "low utilization");
        require(global_changes > 200, "global color changes");
      end
      "random_clear": begin
        knobs.clear_permille = 3;
        mode = MDP_BASIC;
        window = 16'd12;
        threshold = 16'd6;
        run_random(knobs, 100000);
        require(clears_seen > 10, "clear requests");
        require(zeroed_reads > 10, "reads during a sweep");
      end
      "random_reset": begin
        knobs.reset_permille = 2;
        knobs.clear_permille = 1;
        mode = MDP_AGGRESSIVE;
        run_random(knobs, 100000);
        require(resets_seen > 5, "resets in traffic");
      end
      default: fail($sformatf("unknown case %s", case_name));
    endcase

    require(results_checked > 0, "a checked color result");
    $display("cycles %0d results %0d deferred %0d made %0d dropped %0d flushed %0d low %0d",
             cycle_number, results_checked, model_deferred, model_made, model_dropped,
             flushed_reads, low_events);
    if (errors == 0) begin
      $display("TEST mdp.%s PASS", case_name);
    end else begin
      $display("TEST mdp.%s FAIL %0d mismatches, first %s", case_name, errors, first_error);
    end
    $finish;
  end

endmodule
