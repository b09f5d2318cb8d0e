// Load queue unit testbench

module rdl_lq_tb;
  import rdl_pkg::*;
  import rdl_lq_model_pkg::*;

  localparam int unsigned RANDOM_CYCLES_DEFAULT = 20000;
  localparam int unsigned LATENCY_MAX = 5;
  localparam int unsigned RESET_SPACING = 2500;

  // DUT ports
  logic clk_i;
  logic rst_ni;
  logic [DISPATCH_WIDTH-1:0] top_lq_alloc_valid;
  lq_info_t [DISPATCH_WIDTH-1:0] top_lq_alloc_info;
  lq_ptr_t lq_top_tail;
  logic [LQ_INDEX_WIDTH:0] lq_top_free_count;
  lq_ptr_t [PIPE_COUNT-1:0] agu_lq_info_index_ag;
  lq_info_t [PIPE_COUNT-1:0] lq_agu_info_ag;
  logic [PIPE_COUNT-1:0] lq_agu_issue_valid_ag;
  lq_issue_t [PIPE_COUNT-1:0] lq_agu_issue_ag;
  logic [PIPE_COUNT-1:0] agu_lq_issue_grant_ag;
  logic [PIPE_COUNT-1:0] agu_lq_park_valid_ag;
  park_t [PIPE_COUNT-1:0] agu_lq_park_ag;
  logic [PIPE_COUNT-1:0] agu_lq_result_valid_wb;
  lq_result_t [PIPE_COUNT-1:0] agu_lq_result_wb;
  logic [PIPE_COUNT-1:0] agu_lq_held_valid_wb;
  lq_ptr_t [PIPE_COUNT-1:0] agu_lq_part_index_data;
  logic [PIPE_COUNT-1:0] lq_agu_part_data;
  data_t [PIPE_COUNT-1:0] lq_agu_part_lanes_data;
  logic sq_lq_oldest_unknown_valid;
  sq_ptr_t sq_lq_oldest_unknown;
  logic [SQ_DEPTH-1:0] sq_lq_data_valid;
  sq_ptr_t sq_lq_head;
  logic [SB_DEPTH-1:0] sb_lq_valid;
  logic [MSHR_COUNT-1:0] mshr_lq_busy;
  logic [RETIRE_WIDTH-1:0] top_lq_retire_valid;
  lq_ptr_t [RETIRE_WIDTH-1:0] top_lq_retire_index;
  logic top_lq_flush_valid;
  lq_ptr_t top_lq_flush_index;
  retire_status_t lq_top_status;
  logic [DISPATCH_WIDTH-1:0] top_lq_color_valid;
  lq_ptr_t [DISPATCH_WIDTH-1:0] top_lq_color_index;
  color_t [DISPATCH_WIDTH-1:0] top_lq_color;
  logic mdp_lq_color_enable;
  color_t mdp_lq_global_color;
  entry_color_t [PIPE_COUNT-1:0] lq_agu_color_ag;
  logic lq_agu_color_held_ag;
  sq_ptr_t sq_lq_check_ptr;
  rdl_rchk_pkg::rchk_load_t [LQ_DEPTH-1:0] lq_rchk_load;
  data_t [LQ_DEPTH-1:0] lq_rchk_load_lanes;
  byte_mask_t [LQ_DEPTH-1:0] lq_rchk_exception;
  logic [LQ_DEPTH-1:0] lq_rchk_marked;
  logic [LQ_DEPTH-1:0] lq_rchk_oldest;
  logic [LQ_DEPTH-1:0] rchk_lq_replay;
  byte_mask_t [LQ_DEPTH-1:0] rchk_lq_set;
  byte_mask_t [LQ_DEPTH-1:0] rchk_lq_clear;
  logic [LQ_DEPTH-1:0] rchk_lq_mark;
  rdl_rchk_pkg::rchk_setter_t [LQ_DEPTH-1:0] rchk_lq_setter;
  color_t [LQ_DEPTH-1:0] top_lq_setter_color;
  rdl_lq_pkg::lq_retire_train_t [RETIRE_WIDTH-1:0] lq_top_retire_train;
  rdl_lq_pkg::lq_collision_t lq_top_collision;
  logic collision_take_enable;
  logic top_lq_collision_take;
  mdp_index_t lq_top_collision_load_index;

  // Take a collision as the predictor would, never beside a flush
  assign top_lq_collision_take = lq_top_collision.valid && collision_take_enable &&
      !top_lq_flush_valid;
  logic sb_lq_fence_active;
  logic sb_lq_wb_done;
  logic lq_agu_load_barrier_valid;
  lq_ptr_t lq_agu_load_barrier;
  logic lq_agu_sfence_valid;
  lq_ptr_t lq_agu_sfence_lq;
  sq_ptr_t lq_agu_sfence_sq;
  logic [rdl_rchk_pkg::SIDE_INDEX_WIDTH:0] lq_agu_cross_free;
  logic lq_agu_oldest_load_valid;
  lq_ptr_t lq_agu_oldest_load;
  rdl_rchk_pkg::ppn_t [SIDE_TABLE_DEPTH-1:0] lq_rchk_side_ppn;

  rdl_lq u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .top_lq_alloc_valid_i(top_lq_alloc_valid),
      .top_lq_alloc_info_i(top_lq_alloc_info),
      .lq_top_tail_o(lq_top_tail),
      .lq_top_free_count_o(lq_top_free_count),
      .agu_lq_info_index_ag_i(agu_lq_info_index_ag),
      .lq_agu_info_ag_o(lq_agu_info_ag),
      .lq_agu_issue_valid_ag_o(lq_agu_issue_valid_ag),
      .lq_agu_issue_ag_o(lq_agu_issue_ag),
      .agu_lq_issue_grant_ag_i(agu_lq_issue_grant_ag),
      .agu_lq_park_valid_ag_i(agu_lq_park_valid_ag),
      .agu_lq_park_ag_i(agu_lq_park_ag),
      .agu_lq_result_valid_wb_i(agu_lq_result_valid_wb),
      .agu_lq_result_wb_i(agu_lq_result_wb),
      .agu_lq_held_valid_wb_i(agu_lq_held_valid_wb),
      .agu_lq_part_index_data_i(agu_lq_part_index_data),
      .lq_agu_part_data_o(lq_agu_part_data),
      .lq_agu_part_lanes_data_o(lq_agu_part_lanes_data),
      .top_lq_color_valid_i(top_lq_color_valid),
      .top_lq_color_index_i(top_lq_color_index),
      .top_lq_color_i(top_lq_color),
      .mdp_lq_color_enable_i(mdp_lq_color_enable),
      .mdp_lq_global_color_i(mdp_lq_global_color),
      .lq_agu_color_ag_o(lq_agu_color_ag),
      .lq_agu_color_held_ag_o(lq_agu_color_held_ag),
      .sq_lq_oldest_unknown_valid_i(sq_lq_oldest_unknown_valid),
      .sq_lq_oldest_unknown_i(sq_lq_oldest_unknown),
      .sq_lq_check_ptr_i(sq_lq_check_ptr),
      .sq_lq_data_valid_i(sq_lq_data_valid),
      .sq_lq_head_i(sq_lq_head),
      .sb_lq_valid_i(sb_lq_valid),
      .mshr_lq_busy_i(mshr_lq_busy),
      .tlb_lq_walk_busy_i(1'b0),
      .sb_lq_fence_active_i(sb_lq_fence_active),
      .sb_lq_wb_done_i(sb_lq_wb_done),
      .lq_agu_load_barrier_valid_o(lq_agu_load_barrier_valid),
      .lq_agu_load_barrier_o(lq_agu_load_barrier),
      .lq_agu_sfence_valid_o(lq_agu_sfence_valid),
      .lq_agu_sfence_lq_o(lq_agu_sfence_lq),
      .lq_agu_sfence_sq_o(lq_agu_sfence_sq),
      .lq_agu_cross_free_o(lq_agu_cross_free),
      .lq_agu_oldest_load_valid_o(lq_agu_oldest_load_valid),
      .lq_agu_oldest_load_o(lq_agu_oldest_load),
      .top_lq_retire_valid_i(top_lq_retire_valid),
      .top_lq_retire_index_i(top_lq_retire_index),
      .top_lq_flush_valid_i(top_lq_flush_valid),
      .top_lq_flush_index_i(top_lq_flush_index),
      .lq_rchk_load_o(lq_rchk_load),
      .lq_rchk_load_lanes_o(lq_rchk_load_lanes),
      .lq_rchk_side_ppn_o(lq_rchk_side_ppn),
      .rchk_lq_set_i(rchk_lq_set),
      .rchk_lq_clear_i(rchk_lq_clear),
      .rchk_lq_setter_i(rchk_lq_setter),
      .top_lq_setter_color_i(top_lq_setter_color),
      .rchk_lq_mark_i(rchk_lq_mark),
      .lq_rchk_exception_o(lq_rchk_exception),
      .lq_rchk_marked_o(lq_rchk_marked),
      .lq_rchk_oldest_o(lq_rchk_oldest),
      .rchk_lq_replay_i(rchk_lq_replay),
      .lq_top_status_o(lq_top_status),
      .lq_top_retire_train_o(lq_top_retire_train),
      .lq_top_collision_o(lq_top_collision),
      .top_lq_collision_take_i(top_lq_collision_take),
      .lq_top_collision_load_index_o(lq_top_collision_load_index),
      .top_lq_commit_index_i('0),
      .lq_top_commit_info_o(),
      .lq_top_commit_addr_o()
  );

  // Clock
  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  // Testbench state
  lq_model model;
  levels_t levels;
  longint sq_tail_seq;
  longint cycle;
  int errors;
  int trace;

  typedef struct {
    longint seq;
    longint due;
  } pipe_op_t;

  pipe_op_t pipe_ops[$];
  bit in_pipe[longint];
  bit [LQ_DEPTH-1:0] allowed_before;
  bit [LQ_DEPTH-1:0] allowed_now;

  // Traffic knobs, in percent per cycle
  int alloc_percent;
  int retire_percent;
  int flush_percent;
  int park_percent;
  int fresh_percent;
  int grant_percent;
  int performed_percent;
  int toggle_percent;
  int replay_flush_percent;
  bit hold_retire;
  bit hold_busy;
  bit force_flush_alloc_retire;
  bit force_same_cycle_wake;

  // Reached cases
  int count_full;
  int count_empty;
  int count_flush_alloc_retire;
  int count_same_cycle_wake;
  int count_reset_mid_traffic;
  int count_first_cycle_alloc;
  int count_dropped_result;
  int count_dropped_in_flight;
  int count_alloc_slot1_only;
  int count_retire_slot1_only;
  int count_grant_slot1_only;
  int count_grant_both;
  int count_grant_three;
  int count_grant_load_pipe_gap;
  int count_third_withheld;
  int count_load_pipe_park;
  int count_load_pipe_result;
  int count_full_sq_boundary;
  int count_color_written;
  int count_replay;
  int count_not_final;
  int count_ordered_early;
  int count_ordered_bits_ignored;
  int count_ordered_mark_replay;
  int count_train_ordered;
  int count_collision;
  int count_collision_index;
  bit collision_expect_valid;
  mdp_index_t collision_expect;
  int count_replay_flush;
  int count_replay_held;
  int count_barrier_hold;
  int count_atomic_hold;
  int count_fence_active_hold;
  int count_commit_retire;
  int count_atomic_commit_wait;
  int count_oldest_after_atomic;
  int count_cross_performed;
  int count_cross_refused;
  int count_cross_last_oldest;
  int count_side_full;
  int side_takes;
  int count_wait_written[wait_event_e];
  int count_wait_held_release[wait_event_e];

  // The pipes are given no predictor index, which the queue keeps in register files
  function automatic lq_info_t pipe_info(lq_info_t info);
    lq_info_t view;
    view = info;
    view.mdp_index = '0;
    return view;
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  function automatic longint min_seq(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  function automatic longint max_seq(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint random_seq(longint low, longint high);
    return low + longint'($urandom_range(int'(high - low)));
  endfunction

  task automatic fail(string message);
    errors++;
    $display("[lq] ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic check(string name, logic [255:0] got, logic [255:0] expected);
    if (got !== expected) begin
      errors++;
      $display("[lq] ERROR cycle %0d: %s is %0h, expected %0h", cycle, name, got, expected);
      if (errors > 20) $fatal(1, "too many mismatches");
    end
  endtask

  // Clear every input
  task automatic drive_idle();
    top_lq_alloc_valid = '0;
    top_lq_alloc_info = '0;
    agu_lq_info_index_ag = '0;
    agu_lq_issue_grant_ag = '0;
    agu_lq_park_valid_ag = '0;
    agu_lq_park_ag = '0;
    agu_lq_result_valid_wb = '0;
    agu_lq_result_wb = '0;
    agu_lq_held_valid_wb = '0;
    agu_lq_part_index_data = '0;
    top_lq_retire_valid = '0;
    top_lq_retire_index = '0;
    top_lq_flush_valid = 1'b0;
    top_lq_flush_index = '0;
    top_lq_color_valid = '0;
    top_lq_color_index = '0;
    top_lq_color = '0;
    rchk_lq_set = '0;
    rchk_lq_clear = '0;
    rchk_lq_mark = '0;
    rchk_lq_setter = '0;
    top_lq_setter_color = '0;
    sb_lq_wb_done = 1'b0;
  endtask

  task automatic drive_levels();
    sq_lq_oldest_unknown_valid = levels.unknown_valid;
    sq_lq_oldest_unknown = seq_to_sq_ptr(levels.unknown_seq);
    sq_lq_data_valid = levels.data_valid;
    sq_lq_head = seq_to_sq_ptr(levels.sq_head_seq);
    sb_lq_valid = levels.sb_valid;
    mshr_lq_busy = levels.mshr_busy;
    sq_lq_check_ptr = seq_to_sq_ptr(levels.retire_seq);
    mdp_lq_color_enable = levels.color_enable;
    mdp_lq_global_color = color_t'(levels.global_color);
    rchk_lq_replay = levels.replay;
    sb_lq_fence_active = levels.fence_active;
  endtask

  // Move the SQ and toggle the wake-up levels
  task automatic update_levels();
    longint head_limit;
    head_limit = sq_tail_seq;
    if (model.occupancy() > 0) begin
      head_limit = min_seq(head_limit, model.entries[model.head_seq].boundary_seq);
    end
    // Check stores between the SQ head and tail, ahead of the loads; only checked stores leave
    // the head, and no store younger than the oldest live load leaves before it retires
    if (chance(50)) begin
      levels.retire_seq = min_seq(sq_tail_seq, levels.retire_seq + longint'($urandom_range(2)));
    end
    levels.retire_seq = max_seq(levels.retire_seq, levels.sq_head_seq);
    head_limit = min_seq(head_limit, levels.retire_seq);
    if (chance(2)) levels.color_enable = !levels.color_enable;
    if (chance(5)) levels.global_color = int'($urandom_range(3));
    for (int bit_index = 0; bit_index < LQ_DEPTH; bit_index++) begin
      if (chance(levels.replay[bit_index] ? 20 : 1)) begin
        levels.replay[bit_index] = ~levels.replay[bit_index];
      end
    end
    if (chance(40)) begin
      levels.sq_head_seq = min_seq(head_limit, levels.sq_head_seq + longint'($urandom_range(1)));
    end
    if (chance(60)) begin
      sq_tail_seq =
          min_seq(levels.sq_head_seq + SQ_DEPTH, sq_tail_seq + longint'($urandom_range(2)));
    end
    if (chance(20) || (levels.unknown_valid && levels.unknown_seq < levels.sq_head_seq)) begin
      levels.unknown_valid = chance(70) && (sq_tail_seq > levels.sq_head_seq);
      levels.unknown_seq   = levels.sq_head_seq;
      if (levels.unknown_valid) begin
        // Keep the head store unknown often, so a full SQ meets a load boundary.
        if (chance(50)) begin
          levels.unknown_seq = random_seq(levels.sq_head_seq, sq_tail_seq - 1);
        end
      end
    end
    for (int bit_index = 0; bit_index < SQ_DEPTH; bit_index++) begin
      if (chance(toggle_percent)) levels.data_valid[bit_index] = ~levels.data_valid[bit_index];
    end
    for (int bit_index = 0; bit_index < SB_DEPTH; bit_index++) begin
      if (chance(toggle_percent)) levels.sb_valid[bit_index] = ~levels.sb_valid[bit_index];
    end
    for (int bit_index = 0; bit_index < MSHR_COUNT; bit_index++) begin
      if (chance(toggle_percent)) levels.mshr_busy[bit_index] = ~levels.mshr_busy[bit_index];
    end
    if (hold_busy) levels.mshr_busy = '1;
    if (chance(levels.fence_active ? 30 : 3)) levels.fence_active = !levels.fence_active;
  endtask

  // Pick an operation kind, mostly loads
  function automatic mem_opcode_t random_opcode();
    mem_opcode_t opcode;
    int pick;
    opcode = mem_opcode_t'($urandom);
    pick   = int'($urandom_range(99));
    if (pick < 70) begin
      opcode.op = MEM_LOAD;
    end else if (pick < 85) begin
      opcode.op = mem_op_e'(MEM_LR + $urandom_range(2));
    end else if (pick < 93) begin
      opcode.op  = MEM_FENCE;
      // FENCE.TSO is mode 1 with both sets full
      opcode.amo = amo_op_e'(chance(20) ? 1 : 0);
    end else begin
      opcode.op = MEM_SFENCE;
    end
    return opcode;
  endfunction

  // Pick an outcome for a load leaving the pipe
  task automatic make_result(longint seq, output result_in_t result);
    int pick;
    result.valid = 1'b1;
    result.seq   = seq;
    result.addr  = addr_t'({$urandom, $urandom});
    // Put the load at the end of a page now and then, so that its second part crosses it
    if (chance(15)) result.addr[11:3] = '1;
    result.second_ppn = (PPN_WIDTH)'({$urandom, $urandom});
    // The pipe reads the bytes that the size and address name
    result.byte_mask =
        size_byte_mask(model.entries[seq].info.opcode.size, result.addr[DW_OFFSET_WIDTH-1:0]);
    result.lanes = data_t'({$urandom, $urandom});
    result.issue_color = color_t'($urandom);
    result.performed = 1'b0;
    result.exception = 1'b0;
    result.wait_kind = WAIT_NONE;
    result.wait_id = 0;
    result.wait_store_seq = 0;
    result.ordered = chance(50);
    result.marked = chance(3);
    pick = int'($urandom_range(99));
    // An SFENCE.VMA address that passes a pipe only completes
    if (model.is_sfence(seq)) begin
      result.performed = 1'b1;
      return;
    end
    if (force_same_cycle_wake) begin
      pick = 100;
    end else if (pick < performed_percent) begin
      result.performed = 1'b1;
      return;
    end else if (pick < performed_percent + 8) begin
      result.exception = 1'b1;
      return;
    end
    case ($urandom_range(
        9
    ))
      0: result.wait_kind = WAIT_RETRY;
      1, 2: result.wait_kind = WAIT_FILL;
      3: result.wait_kind = WAIT_MSHR_FREE;
      4: result.wait_kind = WAIT_STORE_DATA;
      5: result.wait_kind = WAIT_SQ_LEAVE;
      6: result.wait_kind = WAIT_SB_DRAIN;
      7: result.wait_kind = WAIT_ELIGIBLE;
      8: result.wait_kind = WAIT_WALK;
      default: result.wait_kind = WAIT_SIDE_TABLE;
    endcase
    if (force_same_cycle_wake) result.wait_kind = WAIT_FILL;
    case (result.wait_kind)
      WAIT_FILL: result.wait_id = int'($urandom_range(MSHR_COUNT - 1));
      WAIT_SB_DRAIN: result.wait_id = int'($urandom_range(SB_DEPTH - 1));
      WAIT_STORE_DATA, WAIT_SQ_LEAVE: begin
        // An older store, at most a full SQ before the load
        longint boundary;
        boundary = model.entries[seq].boundary_seq;
        if (boundary == 0) begin
          result.wait_kind = WAIT_RETRY;
        end else begin
          result.wait_store_seq = random_seq(
              max_seq(0, max_seq(boundary - SQ_DEPTH, levels.sq_head_seq - 2)), boundary - 1);
          if (chance(30)) result.wait_store_seq = max_seq(0, boundary - SQ_DEPTH);
        end
      end
      default: ;
    endcase
  endtask

  function automatic lq_result_t pack_result(result_in_t result);
    lq_result_t packed_result;
    packed_result.index = seq_to_lq_ptr(result.seq);
    packed_result.performed = result.performed;
    packed_result.exception = result.exception;
    packed_result.wait_on.kind = result.wait_kind;
    packed_result.wait_on.id = WAIT_ID_WIDTH'(result.wait_id);
    if (result.wait_kind inside {WAIT_STORE_DATA, WAIT_SQ_LEAVE}) begin
      packed_result.wait_on.id = WAIT_ID_WIDTH'(seq_to_sq_ptr(result.wait_store_seq));
    end
    packed_result.addr = result.addr;
    packed_result.byte_mask = result.byte_mask;
    packed_result.lanes = result.lanes;
    packed_result.second_ppn = result.second_ppn;
    packed_result.marked = result.marked;
    packed_result.issue_color = result.issue_color;
    packed_result.ordered = result.ordered;
    packed_result.part = '0;
    return packed_result;
  endfunction

  // Entry index holds a live model entry
  function automatic bit model_live(int entry);
    for (longint seq = model.head_seq; seq < model.tail_seq; seq++) begin
      if (seq % LQ_DEPTH == entry) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Compare every output with the model
  task automatic compare_outputs(longint info_seq[PIPE_COUNT], int retire_now, bit flush_valid,
                                 longint flush_seq);
    longint replay;
    bit held;
    bit candidate_valid[PIPE_COUNT];
    longint candidate_seq[PIPE_COUNT];
    longint ready;
    model.candidates(levels, candidate_valid, candidate_seq);
    check("tail", 256'(lq_top_tail), 256'(seq_to_lq_ptr(model.tail_seq)));
    check("free count", 256'(lq_top_free_count), 256'(LQ_DEPTH - model.occupancy()));
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      check($sformatf("candidate %0d valid", pipe), 256'(lq_agu_issue_valid_ag[pipe]),
            256'(candidate_valid[pipe]));
      if (candidate_valid[pipe] && lq_agu_issue_valid_ag[pipe]) begin
        entry_t entry;
        entry = model.entries[candidate_seq[pipe]];
        check($sformatf("candidate %0d index", pipe), 256'(lq_agu_issue_ag[pipe].index),
              256'(seq_to_lq_ptr(candidate_seq[pipe])));
        check($sformatf("candidate %0d info", pipe), 256'(lq_agu_issue_ag[pipe].info),
              256'(pipe_info(entry.info)));
        check($sformatf("candidate %0d addr", pipe), 256'(lq_agu_issue_ag[pipe].addr),
              256'(entry.addr));
        check($sformatf("candidate %0d addr fault", pipe), 256'(lq_agu_issue_ag[pipe].addr_fault),
              256'(entry.addr_fault));
      end
      if (info_seq[pipe] >= 0) begin
        check($sformatf("info read %0d", pipe), 256'(lq_agu_info_ag[pipe]),
              256'(pipe_info(model.entries[info_seq[pipe]].info)));
      end
    end
    // Clamp to a flush applied in this cycle
    ready = model.ready_seq(levels, retire_now);
    if (flush_valid && (flush_seq < ready)) ready = flush_seq;
    check("ready index", 256'(lq_top_status.ready_index), 256'(seq_to_lq_ptr(ready)));
    replay = model.replay_seq(levels, retire_now, allowed_before);
    allowed_now = model.retire_allowed(levels, retire_now);
    if (replay < 0 && model.replay_seq(levels, retire_now, '0) >= 0) count_replay_held++;
    check("replay valid", 256'(lq_top_status.replay_valid), 256'(replay >= 0));
    if (replay >= 0) begin
      check("replay index", 256'(lq_top_status.replay_index), 256'(seq_to_lq_ptr(replay)));
      check("replay rob tag", 256'(lq_top_status.replay_rob_tag),
            256'(model.entries[replay].info.rob_tag));
      count_replay++;
      if (model.ordered(replay)) count_ordered_mark_replay++;
    end
    // The load index of a taken collision follows a cycle later and is held until the next take
    if (collision_expect_valid) begin
      check("collision load index", 256'(lq_top_collision_load_index), 256'(collision_expect));
      count_collision_index++;
    end
    collision_expect_valid = 1'b0;
    check("collision valid", 256'(lq_top_collision.valid), 256'(replay >= 0 && !model.ordered(replay
          ) && model.entries[replay].exception != '0));
    if (replay >= 0) begin
      check("collision index", 256'(lq_top_collision.index), 256'(seq_to_lq_ptr(replay)));
      if (top_lq_collision_take) begin
        collision_expect_valid = 1'b1;
        collision_expect = model.entries[replay].info.mdp_index;
      end
      check("collision load color", 256'(lq_top_collision.load_issue_color),
            256'(model.entries[replay].issue_color));
      if (lq_top_collision.valid) begin
        check("collision store index", 256'(lq_top_collision.store_index),
              256'(model.entries[replay].setter));
        check("collision store color", 256'(lq_top_collision.store_dispatch_color),
              256'(model.entries[replay].setter_color));
        count_collision++;
      end
    end
    // Check the predictor fields of each retiring load
    begin
      int retiring;
      retiring = 0;
      for (int slot = 0; slot < RETIRE_WIDTH; slot++) begin
        if (top_lq_retire_valid[slot]) begin
          longint seq;
          seq = model.head_seq + retiring;
          check($sformatf("train index of slot %0d", slot),
                256'(lq_top_retire_train[slot].mdp_index), 256'(model.entries[seq].info.mdp_index));
          check($sformatf("train ordered of slot %0d", slot),
                256'(lq_top_retire_train[slot].ordered), 256'(model.ordered(seq)));
          check($sformatf("train dispatch color of slot %0d", slot),
                256'(lq_top_retire_train[slot].dispatch_color), 256'({
                model.entries[seq].color_valid, color_t'(model.entries[seq].color)}));
          if (model.entries[seq].state == M_PERFORMED) begin
            check($sformatf("train issue color of slot %0d", slot),
                  256'(lq_top_retire_train[slot].issue_color),
                  256'(model.entries[seq].issue_color));
          end
          if (model.ordered(seq)) count_train_ordered++;
          retiring++;
        end
      end
    end
    held = 1'b0;
    foreach (model.entries[seq]) begin
      if (model.color_held(seq, levels)) held = 1'b1;
    end
    check("color held", 256'(lq_agu_color_held_ag), 256'(held));
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (info_seq[pipe] >= 0) begin
        check(
            $sformatf("color read %0d", pipe), 256'(lq_agu_color_ag[pipe]), 256'({
            model.entries[info_seq[pipe]].color_valid, color_t'(model.entries[info_seq[pipe]].color)
            }));
      end
    end
    // Oldest barrier of each kind
    begin
      longint load_barrier;
      longint sfence;
      load_barrier = -1;
      sfence = -1;
      for (longint seq = model.tail_seq - 1; seq >= model.head_seq; seq--) begin
        if (model.is_sfence(seq)) sfence = seq;
        if (model.is_sfence(seq) || model.is_store_load_fence(seq)) load_barrier = seq;
      end
      check("load barrier valid", 256'(lq_agu_load_barrier_valid), 256'(load_barrier >= 0));
      if (load_barrier >= 0) begin
        check("load barrier", 256'(lq_agu_load_barrier), 256'(seq_to_lq_ptr(load_barrier)));
      end
      check("sfence barrier valid", 256'(lq_agu_sfence_valid), 256'(sfence >= 0));
      if (sfence >= 0) begin
        check("sfence barrier", 256'(lq_agu_sfence_lq), 256'(seq_to_lq_ptr(sfence)));
        check("sfence barrier store", 256'(lq_agu_sfence_sq),
              256'(model.entries[sfence].info.sq_boundary));
      end
    end
    // Side table room and the oldest load-class entry
    begin
      longint oldest;
      oldest = model.oldest_load();
      check("side table room after takes", 256'(lq_agu_cross_free),
            256'(SIDE_TABLE_DEPTH - model.side_ppn.size() - side_takes));
      check("oldest load valid", 256'(lq_agu_oldest_load_valid), 256'(oldest >= 0));
      if (oldest >= 0) begin
        check("oldest load", 256'(lq_agu_oldest_load), 256'(seq_to_lq_ptr(oldest)));
      end
    end

    // Free entries must never look performed to the retire check
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      if (!model_live(entry)) begin
        check($sformatf("performed flag of free entry %0d", entry),
              256'(lq_rchk_load[entry].performed), 256'(0));
      end
    end
    foreach (model.entries[seq]) begin
      check($sformatf("performed flag of %0d", seq), 256'(lq_rchk_load[seq%LQ_DEPTH].performed),
            256'(model.entries[seq].state == M_PERFORMED));
      check($sformatf("boundary of %0d", seq), 256'(lq_rchk_load[seq%LQ_DEPTH].sq_boundary),
            256'(model.entries[seq].info.sq_boundary));
      if (model.entries[seq].state == M_PERFORMED) begin
        check($sformatf("doubleword address of %0d", seq), 256'(lq_rchk_load[seq%LQ_DEPTH].dw_addr),
              256'(model.entries[seq].addr[PADDR_WIDTH-1:DW_OFFSET_WIDTH]));
        check($sformatf("byte mask of %0d", seq), 256'(lq_rchk_load[seq%LQ_DEPTH].byte_mask),
              256'(model.entries[seq].byte_mask));
        check($sformatf("lanes of %0d", seq), 256'(lq_rchk_load_lanes[seq%LQ_DEPTH]),
              256'(model.entries[seq].lanes));
        check($sformatf("second mask of %0d", seq), 256'(lq_rchk_load[seq%LQ_DEPTH].second_mask),
              256'(byte_mask_t'((16'(size_byte_mask(model.entries[seq].info.opcode.size, '0
              )) << model.entries[seq].addr[2:0]) >> 8)));
        check($sformatf("page crossing of %0d", seq), 256'(lq_rchk_load[seq%LQ_DEPTH].page_cross),
              256'(model.crosses_page(seq, model.entries[seq].addr)));
        if (model.side_ppn.exists(seq)) begin
          check($sformatf("side table page of %0d", seq),
                256'(lq_rchk_side_ppn[lq_rchk_load[seq%LQ_DEPTH].side]), 256'(model.side_ppn[seq]));
        end
      end
      check($sformatf("mark of %0d", seq), 256'(lq_rchk_marked[seq%LQ_DEPTH]),
            256'(model.entries[seq].marked));
      check($sformatf("exception bits of %0d", seq), 256'(lq_rchk_exception[seq%LQ_DEPTH]),
            256'(model.entries[seq].exception));
      if (model.entries[seq].state == M_PERFORMED) begin
        check($sformatf("oldest bit of %0d", seq), 256'(lq_rchk_oldest[seq%LQ_DEPTH]),
              256'(model.entries[seq].oldest));
      end
      if (model.entries[seq].state == M_PERFORMED && !model.final_status(seq, levels)) begin
        count_not_final++;
        if (model.may_retire(seq, levels)) count_ordered_early++;
      end
      if (model.ordered(
              seq
          ) && levels.replay[seq%LQ_DEPTH] && !model.replay_cause(
              seq, levels
          ) && model.final_status(
              seq, levels
          )) begin
        count_ordered_bits_ignored++;
      end
    end
  endtask

  // One clock of random traffic
  task automatic run_cycle();
    cycle_in_t in;
    bit candidate_valid[PIPE_COUNT];
    longint candidate_seq[PIPE_COUNT];
    longint info_seq[PIPE_COUNT];
    longint fresh_seq[$];
    longint addr_waiting[$];
    longint alloc_base;
    int complete_at_head;
    int capacity;
    int result_count;
    bit forced;
    bit restore_busy;
    int restore_id;
    longint replay_now;

    @(negedge clk_i);
    cycle++;
    drive_idle();
    // Refuse every third collision without drawing from the random stream of the case
    collision_take_enable = (cycle % 3) != 0;
    update_levels();
    restore_busy = 1'b0;
    restore_id = 0;

    in.retire_count = 0;
    in.flush_valid = 1'b0;
    in.flush_seq = 0;
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) in.alloc[slot].valid = 1'b0;
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      in.park[pipe].valid = 1'b0;
      in.grant[pipe] = 1'b0;
      in.grant_seq[pipe] = -1;
      in.result[pipe].valid = 1'b0;
    end

    // Retire complete entries at the head
    complete_at_head = 0;
    while (complete_at_head < RETIRE_WIDTH && complete_at_head < model.occupancy() &&
           model.may_retire(
        model.head_seq + complete_at_head, levels
    )) begin
      complete_at_head++;
    end
    forced = force_flush_alloc_retire && complete_at_head > 0 &&
        (model.occupancy() > complete_at_head);
    if (!hold_retire && (forced || chance(retire_percent))) begin
      in.retire_count = forced ? 1 + int'($urandom_range(complete_at_head - 1)) :
          int'($urandom_range(complete_at_head));
    end
    if (in.retire_count == 1 && chance(50)) begin
      top_lq_retire_valid = 2'b10;
      top_lq_retire_index[1] = seq_to_lq_ptr(model.head_seq);
      count_retire_slot1_only++;
    end else begin
      for (int slot = 0; slot < in.retire_count; slot++) begin
        top_lq_retire_valid[slot] = 1'b1;
        top_lq_retire_index[slot] = seq_to_lq_ptr(model.head_seq + slot);
      end
    end

    // Flush from a named replay now and then, as the core does, else to a random live pointer.
    // A marked ordered load replays until it is flushed, so the queue would stall without this.
    replay_now = model.replay_seq(levels, in.retire_count, allowed_before);
    if (!forced && replay_now >= 0 && chance(replay_flush_percent)) begin
      in.flush_valid = 1'b1;
      in.flush_seq = replay_now;
      top_lq_flush_valid = 1'b1;
      top_lq_flush_index = seq_to_lq_ptr(in.flush_seq);
      count_replay_flush++;
      for (longint seq = in.flush_seq; seq < model.tail_seq; seq++) begin
        if (model.entries[seq].state == M_IN_FLIGHT) count_dropped_in_flight++;
      end
    end else if (forced || chance(flush_percent)) begin
      longint low;
      low = model.head_seq + in.retire_count;
      in.flush_valid = 1'b1;
      in.flush_seq = forced ? random_seq(low + 1, model.tail_seq) : random_seq(low, model.tail_seq);
      top_lq_flush_valid = 1'b1;
      top_lq_flush_index = seq_to_lq_ptr(in.flush_seq);
      for (longint seq = in.flush_seq; seq < model.tail_seq; seq++) begin
        if (model.entries[seq].state == M_IN_FLIGHT) count_dropped_in_flight++;
      end
    end

    // Entries with no address and no op in a pipe, taken before results leave the pipes
    foreach (model.entries[seq]) begin
      if (model.entries[seq].state == M_ADDR_WAIT && !in_pipe.exists(seq))
        addr_waiting.push_back(seq);
    end

    // Results leaving the pipes
    result_count = 0;
    for (int op = 0; op < pipe_ops.size() && result_count < PIPE_COUNT; op++) begin
      if (pipe_ops[op].due <= cycle) begin
        int pipe;
        result_in_t result;
        // Put the result on a random free pipe, the load pipe only for a plain load
        pipe = int'($urandom_range(PIPE_COUNT - 1));
        for (int tries = 0; tries < PIPE_COUNT; tries++) begin
          if (!in.result[pipe].valid && (pipe < ADDR_PIPE_COUNT || !model.entries.exists(
                  pipe_ops[op].seq
              ) || model.is_load(
                  pipe_ops[op].seq
              ))) begin
            break;
          end
          pipe = (pipe + 1) % PIPE_COUNT;
        end
        if (in.result[pipe].valid || (pipe >= ADDR_PIPE_COUNT && model.entries.exists(
                pipe_ops[op].seq
            ) && !model.is_load(
                pipe_ops[op].seq
            ))) begin
          continue;
        end
        if (pipe >= ADDR_PIPE_COUNT) count_load_pipe_result++;
        make_result(pipe_ops[op].seq, result);
        if (force_same_cycle_wake && result.wait_kind == WAIT_FILL && !restore_busy) begin
          // Drop the busy bit for this one cycle only
          levels.mshr_busy[result.wait_id] = 1'b0;
          restore_busy = 1'b1;
          restore_id = result.wait_id;
          count_same_cycle_wake++;
        end
        if (in.flush_valid && pipe_ops[op].seq >= in.flush_seq) count_dropped_result++;
        in.result[pipe] = result;
        agu_lq_result_valid_wb[pipe] = 1'b1;
        agu_lq_result_wb[pipe] = pack_result(result);
        count_wait_written[result.wait_kind]++;
        in_pipe.delete(pipe_ops[op].seq);
        pipe_ops.delete(op);
        op--;
        result_count++;
      end
    end

    // Refuse a page-crossing load that the side table cannot take, as the pipe does in DATA
    begin
      int free;
      longint oldest;
      free = SIDE_TABLE_DEPTH - model.side_ppn.size();
      oldest = model.oldest_load();
      side_takes = 0;
      if (free == 0) count_side_full++;
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        if (in.result[pipe].valid && in.result[pipe].performed && !in.result[pipe].exception &&
            model.is_load(
                in.result[pipe].seq
            ) && model.crosses_page(
                in.result[pipe].seq, in.result[pipe].addr
            )) begin
          if (model.side_room(in.result[pipe].seq, free, oldest)) begin
            count_cross_performed++;
            if (free == 1) count_cross_last_oldest++;
            free--;
            if (!(in.flush_valid && in.result[pipe].seq >= in.flush_seq)) side_takes++;
          end else begin
            count_cross_refused++;
            in.result[pipe].performed = 1'b0;
            in.result[pipe].wait_kind = WAIT_SIDE_TABLE;
            count_wait_written[WAIT_SIDE_TABLE]++;
            agu_lq_result_wb[pipe] = pack_result(in.result[pipe]);
          end
        end
      end
    end
    drive_levels();

    // Marks on performed loads and exception bits, as the retire check gives them
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      in.mark[entry]  = 1'b0;
      in.set[entry]   = '0;
      in.clear[entry] = '0;
      if (chance(3)) in.set[entry] = byte_mask_t'($urandom);
      if (chance(6)) in.clear[entry] = byte_mask_t'($urandom);
      rchk_lq_set[entry] = in.set[entry];
      rchk_lq_clear[entry] = in.clear[entry];
      // A store that sets a bit is named with its predictor index and color
      in.setter_valid[entry] = (in.set[entry] != '0);
      in.setter[entry] = mdp_index_t'($urandom);
      in.setter_color[entry] = color_t'($urandom);
      rchk_lq_setter[entry] = '{valid: in.setter_valid[entry], mdp_index: in.setter[entry]};
      top_lq_setter_color[entry] = in.setter_color[entry];
    end
    foreach (model.entries[seq]) begin
      if (model.entries[seq].state == M_PERFORMED && chance(1)) begin
        in.mark[seq%LQ_DEPTH] = 1'b1;
        rchk_lq_mark[seq%LQ_DEPTH] = 1'b1;
      end
    end

    // Store buffer writeback of a committed operation
    in.wb_done = chance(model.atomic_pending ? 20 : 2);
    sb_lq_wb_done = in.wb_done;

    // Parks and fresh issues of entries still waiting for an address
    addr_waiting.shuffle();
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      // Slot 2 carries plain loads only, so bring one to the front for the load pipe
      if (pipe >= ADDR_PIPE_COUNT) begin
        foreach (addr_waiting[index]) begin
          if (model.is_load(addr_waiting[index])) begin
            longint load_seq;
            load_seq = addr_waiting[index];
            addr_waiting.delete(index);
            addr_waiting.push_front(load_seq);
            break;
          end
        end
      end
      if (addr_waiting.size() > 0 && chance(park_percent) &&
          (pipe < ADDR_PIPE_COUNT || model.is_load(addr_waiting[0]))) begin
        if (pipe >= ADDR_PIPE_COUNT) count_load_pipe_park++;
        in.park[pipe].valid = 1'b1;
        in.park[pipe].seq = addr_waiting.pop_front();
        in.park[pipe].addr = addr_t'({$urandom, $urandom});
        in.park[pipe].addr_fault = chance(10);
        agu_lq_park_valid_ag[pipe] = 1'b1;
        agu_lq_park_ag[pipe].index = QUEUE_PTR_WIDTH'(seq_to_lq_ptr(in.park[pipe].seq));
        agu_lq_park_ag[pipe].addr = in.park[pipe].addr;
        agu_lq_park_ag[pipe].addr_fault = in.park[pipe].addr_fault;
      end
      // The pipes drop a fresh operand that this cycle's flush removes, so its entry, which may be
      // allocated again at once as a FENCE, gets no result
      if (addr_waiting.size() > 0 && chance(
              fresh_percent
          ) && !(in.flush_valid && addr_waiting[0] >= in.flush_seq)) begin
        fresh_seq.push_back(addr_waiting.pop_front());
      end
    end

    // Colors for entries that have none yet
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      in.color_valid[slot] = 1'b0;
      in.color_seq[slot] = -1;
      in.color[slot] = 0;
      if (model.occupancy() > 0 && chance(30)) begin
        longint pick;
        pick = random_seq(model.head_seq, model.tail_seq - 1);
        if (!model.entries[pick].color_valid && (slot == 0 || pick != in.color_seq[0])) begin
          in.color_valid[slot] = 1'b1;
          in.color_seq[slot] = pick;
          in.color[slot] = int'($urandom_range(3));
          top_lq_color_valid[slot] = 1'b1;
          top_lq_color_index[slot] = seq_to_lq_ptr(pick);
          top_lq_color[slot] = color_t'(in.color[slot]);
          count_color_written++;
        end
      end
    end

    // Grants of presented candidates
    model.candidates(levels, candidate_valid, candidate_seq);
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (candidate_valid[pipe] && chance(grant_percent)) begin
        in.grant[pipe] = 1'b1;
        in.grant_seq[pipe] = candidate_seq[pipe];
        agu_lq_issue_grant_ag[pipe] = 1'b1;
      end
    end
    if (in.grant[0] && in.grant[1]) count_grant_both++;
    if (!in.grant[0] && in.grant[1]) count_grant_slot1_only++;
    if (in.grant[0] && in.grant[1] && in.grant[2]) count_grant_three++;
    if (in.grant[2] && !(in.grant[0] && in.grant[1])) count_grant_load_pipe_gap++;
    begin
      int eligible_count;
      eligible_count = 0;
      foreach (model.entries[seq]) begin
        if (model.entries[seq].state == M_READY && model.eligible(seq, levels)) begin
          if (eligible_count == ADDR_PIPE_COUNT && !model.is_load(seq)) count_third_withheld++;
          eligible_count++;
        end
      end
    end

    // Allocation after the flush
    alloc_base = in.flush_valid ? in.flush_seq : model.tail_seq;
    capacity   = LQ_DEPTH - int'(alloc_base - model.head_seq);
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      if ((forced || chance(alloc_percent)) && capacity > 0) begin
        capacity--;
        in.alloc[slot].valid = 1'b1;
        in.alloc[slot].boundary_seq = sq_tail_seq;
        in.alloc[slot].info.rob_tag = rob_tag_t'($urandom);
        in.alloc[slot].info.opcode = random_opcode();
        in.alloc[slot].info.mdp_index = mdp_index_t'($urandom);
        in.alloc[slot].info.sq_boundary = seq_to_sq_ptr(sq_tail_seq);
        top_lq_alloc_valid[slot] = 1'b1;
        top_lq_alloc_info[slot] = in.alloc[slot].info;
      end
    end
    // Move a lone allocation to slot 1 now and then
    if (in.alloc[0].valid && !in.alloc[1].valid && chance(30)) begin
      in.alloc[1] = in.alloc[0];
      in.alloc[0].valid = 1'b0;
      top_lq_alloc_valid = 2'b10;
      top_lq_alloc_info[1] = top_lq_alloc_info[0];
      top_lq_alloc_info[0] = lq_info_t'({$urandom, $urandom});
      count_alloc_slot1_only++;
    end
    if (in.flush_valid && in.retire_count > 0 && (in.alloc[0].valid || in.alloc[1].valid)) begin
      count_flush_alloc_retire++;
    end

    // Entry reads for fresh operands
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      info_seq[pipe] = -1;
      agu_lq_info_index_ag[pipe] = lq_ptr_t'($urandom);
      if (model.occupancy() > 0) begin
        info_seq[pipe] = random_seq(model.head_seq, model.tail_seq - 1);
        agu_lq_info_index_ag[pipe] = seq_to_lq_ptr(info_seq[pipe]);
      end
    end

    // Note cases reached
    foreach (model.entries[seq]) begin
      if (model.entries[seq].state == M_READY && model.held(seq, levels)) begin
        if (levels.fence_active) count_fence_active_hold++;
        else if (model.is_atomic(seq)) count_atomic_hold++;
        else count_barrier_hold++;
      end
      if (model.entries[seq].state == M_COMMIT_WAIT && model.is_atomic(seq)) begin
        count_atomic_commit_wait++;
      end
    end
    for (int slot = 0; slot < in.retire_count; slot++) begin
      if (model.commits(model.head_seq + slot)) count_commit_retire++;
    end
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (in.result[pipe].valid && model.entries.exists(
              in.result[pipe].seq
          ) && in.result[pipe].performed && !in.result[pipe].exception && model.atomic_pending &&
              (in.result[pipe].seq == model.head_seq) && model.is_load(
              in.result[pipe].seq
          )) begin
        count_oldest_after_atomic++;
      end
    end
    if (model.occupancy() == LQ_DEPTH) count_full++;
    if (model.occupancy() == 0) count_empty++;
    foreach (model.entries[seq]) begin
      if (model.entries[seq].state == M_READY && levels.unknown_valid &&
          model.entries[seq].boundary_seq - levels.unknown_seq == SQ_DEPTH) begin
        count_full_sq_boundary++;
      end
      if (model.entries[seq].state == M_WAITING && !model.complete(seq)) begin
        entry_t entry;
        entry = model.entries[seq];
        if (model.released(
                entry.wait_kind,
                entry.wait_id,
                entry.wait_store_seq,
                model.eligible(
                    seq, levels
                ),
                levels,
                model.side_room(
                    seq, SIDE_TABLE_DEPTH - model.side_ppn.size() - side_takes, model.oldest_load())
            )) begin
          count_wait_held_release[entry.wait_kind]++;
        end
      end
    end

    #1;
    if (trace != 0) begin
      $display("[lq] trace cycle %0d head %0d tail %0d retire %0d flush %0b@%0d", cycle,
               model.head_seq, model.tail_seq, in.retire_count, in.flush_valid, in.flush_seq);
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        $display("[lq] trace   pipe %0d park %0b@%0d result %0b@%0d p%0b e%0b %s grant %0b@%0d",
                 pipe, in.park[pipe].valid, in.park[pipe].seq, in.result[pipe].valid,
                 in.result[pipe].seq, in.result[pipe].performed, in.result[pipe].exception,
                 in.result[pipe].wait_kind.name(), in.grant[pipe], in.grant_seq[pipe]);
      end
    end
    compare_outputs(info_seq, in.retire_count, in.flush_valid, in.flush_seq);

    @(posedge clk_i);
    model.step(in, levels);
    allowed_before = allowed_now;

    // Track ops in the pipes
    if (in.flush_valid) begin
      for (int op = 0; op < pipe_ops.size(); op++) begin
        if (pipe_ops[op].seq >= in.flush_seq) begin
          in_pipe.delete(pipe_ops[op].seq);
          pipe_ops.delete(op);
          op--;
        end
      end
    end
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (in.grant[pipe] && model.entries.exists(
              in.grant_seq[pipe]
          ) && model.entries[in.grant_seq[pipe]].state == M_IN_FLIGHT) begin
        fresh_seq.push_back(in.grant_seq[pipe]);
      end
    end
    foreach (fresh_seq[op]) begin
      if (model.entries.exists(fresh_seq[op]) && !in_pipe.exists(fresh_seq[op])) begin
        pipe_op_t pipe_op;
        pipe_op.seq = fresh_seq[op];
        pipe_op.due = cycle + 1 + longint'($urandom_range(LATENCY_MAX - 1));
        pipe_ops.push_back(pipe_op);
        in_pipe[fresh_seq[op]] = 1'b1;
      end
    end
    if (restore_busy) levels.mshr_busy[restore_id] = 1'b1;
  endtask

  // Reset in the middle of traffic
  task automatic reset_cycles(int length, bit mid_cycle);
    if (mid_cycle) begin
      @(negedge clk_i);
      #2;
    end
    rst_ni = 1'b0;
    drive_idle();
    model.reset();
    allowed_before = '0;
    pipe_ops.delete();
    in_pipe.delete();
    repeat (length) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  task automatic set_default_knobs();
    alloc_percent = 50;
    retire_percent = 60;
    flush_percent = 3;
    park_percent = 40;
    fresh_percent = 40;
    grant_percent = 70;
    performed_percent = 40;
    toggle_percent = 10;
    replay_flush_percent = 30;
    hold_retire = 1'b0;
    hold_busy = 1'b0;
    force_flush_alloc_retire = 1'b0;
    force_same_cycle_wake = 1'b0;
  endtask

  task automatic randomize_knobs();
    alloc_percent = 20 + int'($urandom_range(80));
    retire_percent = 10 + int'($urandom_range(90));
    flush_percent = int'($urandom_range(6));
    park_percent = int'($urandom_range(80));
    fresh_percent = int'($urandom_range(80));
    grant_percent = 20 + int'($urandom_range(80));
    performed_percent = 30 + int'($urandom_range(60));
    toggle_percent = 2 + int'($urandom_range(30));
    hold_busy = chance(10);
  endtask

  // Directed: fill every entry, hold, then drain
  task automatic test_full_queue();
    int start_full;
    $display("[lq] directed: full queue");
    set_default_knobs();
    alloc_percent = 100;
    hold_retire = 1'b1;
    flush_percent = 0;
    // Stores are checked ahead of the loads, so a replay can be named while the queue is held full
    replay_flush_percent = 0;
    start_full = count_full;
    for (int step = 0; step < 60 && model.occupancy() < LQ_DEPTH; step++) run_cycle();
    if (model.occupancy() != LQ_DEPTH) begin
      fail("queue never filled");
    end
    repeat (10) run_cycle();
    if (count_full - start_full < 10) begin
      fail("queue did not stay full");
    end
    hold_retire = 1'b0;
    replay_flush_percent = 30;
    alloc_percent = 0;
    performed_percent = 90;
    retire_percent = 100;
    for (int step = 0; step < 400 && model.occupancy() > 0; step++) run_cycle();
    if (model.occupancy() != 0) begin
      fail("queue did not drain");
      foreach (model.entries[seq]) begin
        $display("[lq]   entry %0d state %s wait %s id %0d store %0d boundary %0d in pipe %0b",
                 seq, model.entries[seq].state.name(), model.entries[seq].wait_kind.name(),
                 model.entries[seq].wait_id, model.entries[seq].wait_store_seq,
                 model.entries[seq].boundary_seq, in_pipe.exists(seq));
      end
      $display("[lq]   sq head %0d tail %0d unknown %0b@%0d", levels.sq_head_seq, sq_tail_seq,
               levels.unknown_valid, levels.unknown_seq);
    end
    repeat (5) run_cycle();
  endtask

  // Directed: flush, allocation and retire in one cycle
  task automatic test_flush_alloc_retire();
    int start_count;
    $display("[lq] directed: flush with allocation and retire");
    set_default_knobs();
    alloc_percent = 80;
    performed_percent = 80;
    force_flush_alloc_retire = 1'b1;
    start_count = count_flush_alloc_retire;
    for (int step = 0; step < 4000 && count_flush_alloc_retire - start_count < 25; step++) begin
      run_cycle();
    end
    if (count_flush_alloc_retire - start_count < 25) begin
      fail($sformatf(
           "flush with allocation and retire reached only %0d times",
           count_flush_alloc_retire - start_count
           ));
    end
  endtask

  // Directed: wake-up in the cycle the wait is written
  task automatic test_same_cycle_wake();
    int start_count;
    $display("[lq] directed: wake-up in the cycle the wait is written");
    set_default_knobs();
    hold_busy = 1'b1;
    force_same_cycle_wake = 1'b1;
    flush_percent = 0;
    start_count = count_same_cycle_wake;
    for (int step = 0; step < 2000 && count_same_cycle_wake - start_count < 25; step++) begin
      run_cycle();
    end
    if (count_same_cycle_wake - start_count < 25) begin
      fail($sformatf(
           "same-cycle wake-up reached only %0d times", count_same_cycle_wake - start_count));
    end
    force_same_cycle_wake = 1'b0;
    hold_busy = 1'b0;
  endtask

  // Directed: split loads with one part performed alone, driven without the model
  // The expected fields follow the specification: the performed part is checked on its own lanes
  // and its page number goes to the side table, the other part replays alone with the address
  // the result gave, and its lone result completes the load with the lanes of both parts.
  localparam logic [27:0] PART_PPN_A = 28'h0123456;
  localparam logic [27:0] PART_PPN_B = 28'h0abcdef;
  localparam addr_t PART_VA_FIRST = 48'h0000_7fff_fffc;
  localparam addr_t PART_VA_SECOND = 48'h0000_8000_0004;

  task automatic part_step();
    @(posedge clk_i);
    @(negedge clk_i);
    drive_idle();
    #1;
  endtask

  task automatic part_alloc(int slot);
    top_lq_alloc_valid[slot] = 1'b1;
    top_lq_alloc_info[slot] = '0;
    top_lq_alloc_info[slot].opcode.op = MEM_LOAD;
    top_lq_alloc_info[slot].opcode.size = SIZE_DOUBLE;
    top_lq_alloc_info[slot].rob_tag = rob_tag_t'(slot + 5);
  endtask

  function automatic lq_result_t part_result(int entry, logic performed, wait_t wait_on,
                                             addr_t addr, logic translated, data_t lanes,
                                             lq_part_t part, logic [27:0] ppn);
    lq_result_t result;
    result = '0;
    result.index = '{wrap: 1'b0, index: LQ_INDEX_WIDTH'(entry)};
    result.performed = performed;
    result.wait_on = wait_on;
    result.addr = addr;
    result.translated = translated;
    result.lanes = lanes;
    result.part = part;
    result.second_ppn = ppn;
    result.byte_mask = size_byte_mask(SIZE_DOUBLE, addr[DW_OFFSET_WIDTH-1:0]);
    result.ordered = 1'b1;
    return result;
  endfunction

  task automatic part_check_view(int entry, logic performed, byte_mask_t first_mask,
                                 byte_mask_t second_mask, lq_part_t part, string what);
    check({what, ": performed"}, 256'(lq_rchk_load[entry].performed), 256'(performed));
    check({what, ": first mask"}, 256'(lq_rchk_load[entry].byte_mask), 256'(first_mask));
    check({what, ": second mask"}, 256'(lq_rchk_load[entry].second_mask), 256'(second_mask));
    check({what, ": part"}, 256'(lq_rchk_load[entry].part), 256'(part));
  endtask

  task automatic test_split_part();
    wait_t fill_wait;
    wait_t store_wait;
    $display("[lq] directed: split loads with one part performed alone");
    levels.mshr_busy = '0;
    levels.mshr_busy[5] = 1'b1;
    levels.data_valid = '0;
    levels.unknown_valid = 1'b0;
    drive_levels();
    sq_lq_head = '{wrap: 1'b1, index: '0};
    sq_lq_check_ptr = '{wrap: 1'b1, index: '0};
    fill_wait = '{kind: WAIT_FILL, id: WAIT_ID_WIDTH'(5)};
    store_wait = '{kind: WAIT_STORE_DATA, id: WAIT_ID_WIDTH'({1'b1, SQ_INDEX_WIDTH'(12)})};
    @(negedge clk_i);
    drive_idle();

    // Entry 0 holds the head, entry 1 is an eight-byte load at offset 4 of a page's last doubleword
    part_alloc(0);
    part_alloc(1);
    part_step();

    // The held first part gives its lanes, then the second part waits on a fill
    agu_lq_held_valid_wb[0] = 1'b1;
    agu_lq_result_wb[0] = part_result(1, 1'b1, '0, {8'h0, PART_PPN_A, 12'hffc}, 1'b1,
                                      64'h4433_2211_0000_0000, '0, '0);
    part_step();
    check("side table free before the part", 256'(lq_agu_cross_free), 256'(2));
    agu_lq_result_valid_wb[0] = 1'b1;
    agu_lq_result_wb[0] = part_result(1, 1'b0, fill_wait, PART_VA_SECOND, 1'b0, '0,
                                      '{valid: 1'b1, second: 1'b0}, PART_PPN_A);
    part_step();
    part_check_view(1, 1'b1, 8'hf0, 8'h00, '{valid: 1'b1, second: 1'b0}, "first part alone");
    check("first part lanes", 256'(lq_rchk_load_lanes[1][63:32]), 256'(32'h4433_2211));
    check("first part page in the side table", 256'(lq_rchk_side_ppn[lq_rchk_load[1].side]),
          256'(PART_PPN_A));
    check("side table free after the part", 256'(lq_agu_cross_free), 256'(1));
    check("page offset of the waiting part", 256'(lq_rchk_load[1].dw_addr[8:0]), 256'(0));
    check("not oldest behind entry 0", 256'(lq_rchk_oldest[1]), 256'(0));
    agu_lq_part_index_data[1] = '{wrap: 1'b0, index: LQ_INDEX_WIDTH'(1)};
    #1;
    check("part read in DATA", 256'(lq_agu_part_data[1]), 256'(1));
    check("part lanes in DATA", 256'(lq_agu_part_lanes_data[1][63:32]), 256'(32'h4433_2211));
    part_step();
    check("no candidate while the fill is busy", 256'(lq_agu_issue_valid_ag), 256'(0));

    // The fill ends and the second part replays alone from its VA
    mshr_lq_busy[5] = 1'b0;
    part_step();
    part_step();
    check("second part candidate", 256'(lq_agu_issue_valid_ag[0]), 256'(1));
    check("second part candidate entry", 256'(lq_agu_issue_ag[0].index.index), 256'(1));
    check("second part replays alone", 256'(lq_agu_issue_ag[0].part),
          256'(2'b11));
    check("second part VA", 256'(lq_agu_issue_ag[0].addr), 256'(PART_VA_SECOND));
    check("second part is translated again", 256'(lq_agu_issue_ag[0].translated), 256'(0));
    agu_lq_issue_grant_ag[0] = 1'b1;
    part_step();
    agu_lq_result_valid_wb[1] = 1'b1;
    agu_lq_result_wb[1] = part_result(1, 1'b1, '0, {8'h0, PART_PPN_B, 12'h004}, 1'b1,
                                      64'h0000_0000_8877_6655, '0, '0);
    part_step();
    part_check_view(1, 1'b1, 8'hf0, 8'h0f, '{valid: 1'b1, second: 1'b0}, "whole after the second part");
    check("lanes of both parts", 256'(lq_rchk_load_lanes[1]), 256'(64'h4433_2211_8877_6655));
    check("second part PA", 256'(lq_rchk_load[1].dw_addr), 256'({PART_PPN_B, 9'h0}));
    check("first part page kept", 256'(lq_rchk_side_ppn[lq_rchk_load[1].side]), 256'(PART_PPN_A));
    check("oldest only if it held at the first part", 256'(lq_rchk_oldest[1]), 256'(0));
    agu_lq_result_valid_wb[0] = 1'b1;
    agu_lq_result_wb[0] = part_result(0, 1'b1, '0, {8'h0, PART_PPN_B, 12'h100}, 1'b1, '0, '0, '0);
    part_step();

    // Retire both, which frees the side table entry
    top_lq_retire_valid = 2'b11;
    top_lq_retire_index[0] = '{wrap: 1'b0, index: LQ_INDEX_WIDTH'(0)};
    top_lq_retire_index[1] = '{wrap: 1'b0, index: LQ_INDEX_WIDTH'(1)};
    part_step();
    check("side table free after retire", 256'(lq_agu_cross_free), 256'(2));

    // Entry 2 is the head: its first part waits on store data and its second part performed
    part_alloc(0);
    part_step();
    part_step();
    agu_lq_held_valid_wb[1] = 1'b1;
    agu_lq_result_wb[1] = part_result(2, 1'b0, '0, PART_VA_FIRST, 1'b0, 64'hdead_beef_dead_beef,
                                      '0, '0);
    part_step();
    agu_lq_result_valid_wb[1] = 1'b1;
    agu_lq_result_wb[1] = part_result(2, 1'b0, store_wait, {8'h0, PART_PPN_A, 12'hffc}, 1'b1,
                                      64'h0000_0000_8877_6655, '{valid: 1'b1, second: 1'b1},
                                      PART_PPN_B);
    part_step();
    part_check_view(2, 1'b1, 8'h00, 8'h0f, '{valid: 1'b1, second: 1'b1}, "second part alone");
    check("second part lanes", 256'(lq_rchk_load_lanes[2][31:0]), 256'(32'h8877_6655));
    check("second part page in the side table", 256'(lq_rchk_side_ppn[lq_rchk_load[2].side]),
          256'(PART_PPN_B));
    check("page offset of the waiting first part", 256'(lq_rchk_load[2].dw_addr[8:0]), 256'(9'h1ff));
    check("oldest at the head", 256'(lq_rchk_oldest[2]), 256'(1));
    part_step();
    check("no candidate before the store data", 256'(lq_agu_issue_valid_ag), 256'(0));
    sq_lq_data_valid[12] = 1'b1;
    part_step();
    part_step();
    check("first part candidate", 256'(lq_agu_issue_valid_ag[0]), 256'(1));
    check("first part replays alone", 256'(lq_agu_issue_ag[0].part),
          256'(2'b10));
    check("first part VA", 256'(lq_agu_issue_ag[0].addr), 256'(PART_VA_FIRST));
    agu_lq_issue_grant_ag[0] = 1'b1;
    part_step();
    agu_lq_result_valid_wb[0] = 1'b1;
    agu_lq_result_wb[0] = part_result(2, 1'b1, '0, {8'h0, PART_PPN_A, 12'hffc}, 1'b1,
                                      64'h4433_2211_0000_0000, '0, '0);
    part_step();
    part_check_view(2, 1'b1, 8'hf0, 8'h0f, '{valid: 1'b1, second: 1'b1}, "whole after the first part");
    check("lanes of both parts, first part last", 256'(lq_rchk_load_lanes[2]),
          256'(64'h4433_2211_8877_6655));
    check("oldest kept", 256'(lq_rchk_oldest[2]), 256'(1));

    // Entry 3: the first part performed, then the second part faults alone
    top_lq_retire_valid = 2'b01;
    top_lq_retire_index[0] = '{wrap: 1'b0, index: LQ_INDEX_WIDTH'(2)};
    part_alloc(0);
    part_step();
    agu_lq_held_valid_wb[0] = 1'b1;
    agu_lq_result_wb[0] = part_result(3, 1'b1, '0, {8'h0, PART_PPN_A, 12'hffc}, 1'b1,
                                      64'h4433_2211_0000_0000, '0, '0);
    part_step();
    agu_lq_result_valid_wb[0] = 1'b1;
    agu_lq_result_wb[0] = part_result(3, 1'b0, '{kind: WAIT_RETRY, id: '0}, PART_VA_SECOND, 1'b0,
                                      '0, '{valid: 1'b1, second: 1'b0}, PART_PPN_A);
    part_step();
    check("side table entry taken", 256'(lq_agu_cross_free), 256'(1));
    check("retried second part candidate", 256'(lq_agu_issue_ag[0].part),
          256'(2'b11));
    agu_lq_issue_grant_ag[0] = 1'b1;
    part_step();
    agu_lq_result_valid_wb[0] = 1'b1;
    agu_lq_result_wb[0] = part_result(3, 1'b0, '0, PART_VA_SECOND, 1'b0, '0, '0, '0);
    agu_lq_result_wb[0].exception = 1'b1;
    part_step();
    part_check_view(3, 1'b0, 8'h00, 8'h00, '0, "fault discards the first part");
    drive_levels();
    part_step();
  endtask

  // Directed cases driven cycle by cycle, with every output compared with the model
  cycle_in_t directed_in;
  int directed_alloc_count;

  task automatic directed_begin();
    @(negedge clk_i);
    cycle++;
    drive_idle();
    collision_take_enable = 1'b1;
    directed_alloc_count = 0;
    side_takes = 0;
    directed_in.retire_count = 0;
    directed_in.flush_valid = 1'b0;
    directed_in.flush_seq = 0;
    directed_in.wb_done = 1'b0;
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      directed_in.alloc[slot].valid = 1'b0;
      directed_in.color_valid[slot] = 1'b0;
      directed_in.color_seq[slot] = -1;
      directed_in.color[slot] = 0;
    end
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      directed_in.park[pipe].valid = 1'b0;
      directed_in.grant[pipe] = 1'b0;
      directed_in.grant_seq[pipe] = -1;
      directed_in.result[pipe].valid = 1'b0;
    end
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      directed_in.mark[entry] = 1'b0;
      directed_in.set[entry] = '0;
      directed_in.clear[entry] = '0;
      directed_in.setter_valid[entry] = 1'b0;
      directed_in.setter[entry] = '0;
      directed_in.setter_color[entry] = '0;
    end
    drive_levels();
  endtask

  task automatic directed_end();
    longint info_seq[PIPE_COUNT];
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) info_seq[pipe] = -1;
    #1;
    compare_outputs(info_seq, directed_in.retire_count, directed_in.flush_valid,
                    directed_in.flush_seq);
    @(posedge clk_i);
    model.step(directed_in, levels);
    allowed_before = allowed_now;
  endtask

  // Allocate an operation of the given kind and return its sequence number
  task automatic directed_alloc(mem_op_e op, output longint seq);
    int slot;
    slot = directed_alloc_count;
    seq = model.tail_seq + slot;
    directed_alloc_count++;
    directed_in.alloc[slot].valid = 1'b1;
    directed_in.alloc[slot].boundary_seq = sq_tail_seq;
    directed_in.alloc[slot].info = '0;
    directed_in.alloc[slot].info.rob_tag = rob_tag_t'($urandom);
    directed_in.alloc[slot].info.opcode.op = op;
    directed_in.alloc[slot].info.opcode.size = SIZE_DOUBLE;
    directed_in.alloc[slot].info.mdp_index = mdp_index_t'($urandom);
    directed_in.alloc[slot].info.sq_boundary = seq_to_sq_ptr(sq_tail_seq);
    top_lq_alloc_valid[slot] = 1'b1;
    top_lq_alloc_info[slot] = directed_in.alloc[slot].info;
  endtask

  task automatic directed_park(int pipe, longint seq, addr_t addr);
    directed_in.park[pipe] = '{valid: 1'b1, seq: seq, addr: addr, addr_fault: 1'b0};
    agu_lq_park_valid_ag[pipe] = 1'b1;
    agu_lq_park_ag[pipe].index = QUEUE_PTR_WIDTH'(seq_to_lq_ptr(seq));
    agu_lq_park_ag[pipe].addr = addr;
    agu_lq_park_ag[pipe].addr_fault = 1'b0;
  endtask

  task automatic directed_grant(int pipe, longint seq);
    directed_in.grant[pipe] = 1'b1;
    directed_in.grant_seq[pipe] = seq;
    agu_lq_issue_grant_ag[pipe] = 1'b1;
  endtask

  // A result of a doubleword access, performed or waiting
  function automatic result_in_t directed_outcome(longint seq, bit performed, addr_t addr,
                                                  wait_event_e wait_kind, int wait_id);
    result_in_t result;
    result.valid = 1'b1;
    result.seq = seq;
    result.performed = performed;
    result.exception = 1'b0;
    result.wait_kind = performed ? WAIT_NONE : wait_kind;
    result.wait_id = wait_id;
    result.wait_store_seq = 0;
    result.addr = addr;
    result.byte_mask = size_byte_mask(SIZE_DOUBLE, addr[DW_OFFSET_WIDTH-1:0]);
    result.lanes = data_t'({$urandom, $urandom});
    result.second_ppn = (PPN_WIDTH)'({$urandom, $urandom});
    result.issue_color = '0;
    result.ordered = 1'b1;
    result.marked = 1'b0;
    return result;
  endfunction

  task automatic directed_result(int pipe, result_in_t result);
    directed_in.result[pipe] = result;
    agu_lq_result_valid_wb[pipe] = 1'b1;
    agu_lq_result_wb[pipe] = pack_result(result);
  endtask

  task automatic directed_retire(int count);
    directed_in.retire_count = count;
    for (int slot = 0; slot < count; slot++) begin
      top_lq_retire_valid[slot] = 1'b1;
      top_lq_retire_index[slot] = seq_to_lq_ptr(model.head_seq + slot);
    end
  endtask

  // Grant every offered candidate, as the AGU does with three free pipes
  task automatic directed_grant_offered(output int granted);
    bit candidate_valid[PIPE_COUNT];
    longint candidate_seq[PIPE_COUNT];
    granted = 0;
    model.candidates(levels, candidate_valid, candidate_seq);
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (candidate_valid[pipe]) begin
        directed_grant(pipe, candidate_seq[pipe]);
        granted++;
      end
    end
  endtask

  // Perform every entry in flight or waiting for its address, three a cycle, then retire all
  task automatic directed_drain();
    for (int step = 0; step < 80 && model.occupancy() > 0; step++) begin
      int pipe;
      int complete_at_head;
      directed_begin();
      pipe = 0;
      foreach (model.entries[seq]) begin
        if (pipe < PIPE_COUNT && model.entries[seq].state inside {M_ADDR_WAIT, M_IN_FLIGHT} &&
            !(model.is_sfence(seq))) begin
          directed_result(pipe, directed_outcome(seq, 1'b1, addr_t'(seq * 8), WAIT_NONE, 0));
          pipe++;
        end
      end
      complete_at_head = 0;
      while (complete_at_head < RETIRE_WIDTH && complete_at_head < model.occupancy() &&
             model.may_retire(model.head_seq + complete_at_head, levels)) begin
        complete_at_head++;
      end
      directed_retire(complete_at_head);
      begin
        longint replay;
        int granted;
        // Flush from a named replay, as the core does, and replay the rest
        replay = model.replay_seq(levels, complete_at_head, allowed_before);
        if (replay >= 0) begin
          directed_in.flush_valid = 1'b1;
          directed_in.flush_seq = replay;
          top_lq_flush_valid = 1'b1;
          top_lq_flush_index = seq_to_lq_ptr(replay);
        end else begin
          directed_grant_offered(granted);
        end
      end
      directed_in.wb_done = model.atomic_pending;
      sb_lq_wb_done = model.atomic_pending;
      directed_end();
    end
    if (model.occupancy() != 0) fail("directed case did not drain the queue");
  endtask

  // Move the head to an index by allocating and retiring loads
  task automatic directed_head_to(int index);
    directed_advance((index - int'(model.head_seq % LQ_DEPTH) + LQ_DEPTH) % LQ_DEPTH);
  endtask

  task automatic directed_advance(int count);
    for (int done = 0; done < count; done += DISPATCH_WIDTH) begin
      longint seq;
      directed_begin();
      for (int slot = 0; slot < DISPATCH_WIDTH && done + slot < count; slot++) begin
        directed_alloc(MEM_LOAD, seq);
      end
      directed_end();
    end
    directed_drain();
  endtask

  function automatic string kind_name(mem_op_e op);
    return (op == MEM_LOAD) ? "ld" : (op == MEM_LR) ? "lr" : "amo";
  endfunction

  // Directed: three picks in one cycle for every age order, across the wrap
  // Three operations get their addresses on the three pipes in every assignment, or one a cycle
  // in every order, and the candidates must still come out oldest first. An LR or AMO in each
  // position shows the load pipe pick withheld.
  task automatic test_three_picks();
    int orders[6][3] = '{'{0, 1, 2}, '{0, 2, 1}, '{1, 0, 2}, '{1, 2, 0}, '{2, 0, 1}, '{2, 1, 0}};
    mem_op_e kinds[4][3] = '{
        '{MEM_LOAD, MEM_LOAD, MEM_LOAD},
        '{MEM_LR, MEM_LOAD, MEM_LOAD},
        '{MEM_LOAD, MEM_AMO, MEM_LOAD},
        '{MEM_LOAD, MEM_LOAD, MEM_LR}
    };
    int three_seen;
    int withheld_seen;
    $display("[lq] directed: three picks in one cycle in every age order");
    three_seen = 0;
    withheld_seen = 0;
    for (int wrap = 0; wrap < 2; wrap++) begin
      for (int kind = 0; kind < 4; kind++) begin
        for (int order = 0; order < 6; order++) begin
          for (int staggered = 0; staggered < 2; staggered++) begin
            longint seq[3];
            int granted;
            // Put the three entries across the end of the queue on the second pass
            directed_head_to(wrap == 1 ? LQ_DEPTH - 1 - (order % 2) : order + kind);
            directed_begin();
            directed_alloc(kinds[kind][0], seq[0]);
            directed_alloc(kinds[kind][1], seq[1]);
            directed_end();
            directed_begin();
            directed_alloc(kinds[kind][2], seq[2]);
            directed_end();
            if (staggered == 0) begin
              // All three in one cycle, the k-th oldest on pipe orders[order][k], except that an
              // LR or AMO trades the load pipe with the next load
              int pipe_of[3];
              for (int k = 0; k < 3; k++) pipe_of[k] = orders[order][k];
              for (int k = 0; k < 3; k++) begin
                if (kinds[kind][k] != MEM_LOAD && pipe_of[k] == LOAD_PIPE) begin
                  pipe_of[k] = pipe_of[(k+1)%3];
                  pipe_of[(k+1)%3] = LOAD_PIPE;
                end
              end
              directed_begin();
              for (int k = 0; k < 3; k++) directed_park(pipe_of[k], seq[k], addr_t'(seq[k] * 64));
              directed_end();
            end else begin
              // One a cycle, youngest first for some orders, plain loads on the load pipe
              for (int step = 0; step < 3; step++) begin
                int k;
                k = orders[order][step];
                directed_begin();
                directed_park(kinds[kind][k] == MEM_LOAD ? LOAD_PIPE : step % ADDR_PIPE_COUNT,
                              seq[k], addr_t'(seq[k] * 64));
                directed_end();
              end
            end
            directed_begin();
            #1;
            if (kinds[kind][2] == MEM_LOAD) begin
              check($sformatf("%s %s %s order %0d: three candidates", kind_name(kinds[kind][0]),
                              kind_name(kinds[kind][1]), kind_name(kinds[kind][2]), order),
                    256'(lq_agu_issue_valid_ag), 256'(3'b111));
              if (lq_agu_issue_valid_ag == 3'b111) three_seen++;
            end else begin
              check($sformatf("order %0d: load pipe pick withheld for an LR", order),
                    256'(lq_agu_issue_valid_ag), 256'(3'b011));
              if (lq_agu_issue_valid_ag == 3'b011) withheld_seen++;
            end
            for (int k = 0; k < 2; k++) begin
              check($sformatf("order %0d: candidate %0d", order, k),
                    256'(lq_agu_issue_ag[k].index), 256'(seq_to_lq_ptr(seq[k])));
            end
            directed_grant_offered(granted);
            directed_end();
            directed_drain();
          end
        end
      end
    end
    $display("[lq] three candidates %0d times, load pipe pick withheld %0d times", three_seen,
             withheld_seen);
    if (three_seen != 2 * 3 * 6 * 2) fail("three candidates not offered in every order");
    if (withheld_seen != 2 * 6 * 2) fail("load pipe pick not withheld in every order");
  endtask

  // Directed: parks and marks on the load pipe
  // A mark on a load in TAG, DATA or WB of a pipe reaches the queue as the mark bit of that
  // load's result, so each stage is one result with the bit set, here on the load pipe beside
  // clean results on pipes 0 and 1. The retire check marks the load once it has performed.
  task automatic test_load_pipe_marks();
    string stages[4] = '{"TAG", "DATA", "WB", "after WB"};
    int marked_seen;
    $display("[lq] directed: marks on the load pipe");
    marked_seen = 0;
    for (int stage = 0; stage < 4; stage++) begin
      for (int position = 0; position < 3; position++) begin
        longint seq[4];
        int granted;
        // An older load at the head keeps the three loads from being oldest at perform
        directed_begin();
        directed_alloc(MEM_LOAD, seq[3]);
        directed_alloc(MEM_LOAD, seq[0]);
        directed_end();
        directed_begin();
        directed_alloc(MEM_LOAD, seq[1]);
        directed_alloc(MEM_LOAD, seq[2]);
        directed_end();
        directed_begin();
        for (int k = 0; k < 3; k++) directed_park(k, seq[k], addr_t'(seq[k] * 64));
        directed_end();
        directed_begin();
        directed_grant_offered(granted);
        if (granted != 3) fail("three loads not offered for the marks");
        directed_end();
        // The load in the given position returns on the load pipe
        directed_begin();
        for (int k = 0; k < 3; k++) begin
          result_in_t result;
          int pipe;
          pipe = (k == position) ? LOAD_PIPE : (k < position ? k : k - 1);
          result = directed_outcome(seq[k], 1'b1, addr_t'(seq[k] * 64), WAIT_NONE, 0);
          result.marked = (k == position) && (stage < 3);
          directed_result(pipe, result);
        end
        directed_end();
        if (stage == 3) begin
          directed_begin();
          directed_in.mark[seq[position]%LQ_DEPTH] = 1'b1;
          rchk_lq_mark[seq[position]%LQ_DEPTH] = 1'b1;
          directed_end();
        end
        directed_begin();
        check($sformatf("%s mark, position %0d: marked bit", stages[stage], position),
              256'(lq_rchk_marked[seq[position]%LQ_DEPTH]), 256'(1));
        for (int k = 0; k < 3; k++) begin
          if (k != position) begin
            check($sformatf("%s mark, position %0d: load %0d clean", stages[stage], position, k),
                  256'(lq_rchk_marked[seq[k]%LQ_DEPTH]), 256'(0));
          end
        end
        if (lq_rchk_marked[seq[position]%LQ_DEPTH]) marked_seen++;
        directed_end();
        directed_drain();
      end
    end
    if (marked_seen != 12) fail("a load pipe mark was not kept");
  endtask

  // Page-crossing results, refused by the rule of DATA when the table has no room for them
  task automatic directed_side_rule(output int takes);
    int free;
    longint oldest;
    free = SIDE_TABLE_DEPTH - model.side_ppn.size();
    oldest = model.oldest_load();
    takes = 0;
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (directed_in.result[pipe].valid && directed_in.result[pipe].performed &&
          model.crosses_page(directed_in.result[pipe].seq, directed_in.result[pipe].addr)) begin
        if (model.side_room(directed_in.result[pipe].seq, free, oldest)) begin
          free--;
          takes++;
        end else begin
          directed_in.result[pipe].performed = 1'b0;
          directed_in.result[pipe].wait_kind = WAIT_SIDE_TABLE;
          agu_lq_result_wb[pipe] = pack_result(directed_in.result[pipe]);
        end
      end
    end
    side_takes = takes;
  endtask

  // Directed: three side table takes in one cycle
  // Three page-crossing loads perform together with both entries free. The oldest load-class
  // entry may sit on any pipe, or be an older load that does not cross, and only the oldest
  // may take the last entry.
  task automatic test_side_three();
    addr_t cross_addr;
    int taken_total;
    $display("[lq] directed: three side table takes in one cycle");
    taken_total = 0;
    for (int oldest_pipe = 0; oldest_pipe <= PIPE_COUNT; oldest_pipe++) begin
      longint seq[3];
      longint older;
      int pipe_of[3];
      int takes;
      int free_before;
      older = -1;
      directed_begin();
      if (oldest_pipe == PIPE_COUNT) directed_alloc(MEM_LOAD, older);
      directed_alloc(MEM_LOAD, seq[0]);
      directed_end();
      directed_begin();
      directed_alloc(MEM_LOAD, seq[1]);
      directed_alloc(MEM_LOAD, seq[2]);
      directed_end();
      // The oldest of the three goes to the given pipe, the others fill the rest in order
      for (int k = 0, next = 0; k < 3; k++) begin
        if (k == 0 && oldest_pipe < PIPE_COUNT) begin
          pipe_of[k] = oldest_pipe;
        end else begin
          if (oldest_pipe < PIPE_COUNT && next == oldest_pipe) next++;
          pipe_of[k] = next;
          next++;
        end
      end
      free_before = SIDE_TABLE_DEPTH - model.side_ppn.size();
      directed_begin();
      for (int k = 0; k < 3; k++) begin
        cross_addr = addr_t'({seq[k][15:0], 12'hffc});
        directed_result(pipe_of[k], directed_outcome(seq[k], 1'b1, cross_addr, WAIT_NONE, 0));
      end
      directed_side_rule(takes);
      directed_end();
      taken_total += takes;
      // DATA counts the takes in pipe order, so the oldest gets the last entry only behind
      // another load
      check($sformatf("oldest on pipe %0d: takes", oldest_pipe), 256'(takes),
            256'((oldest_pipe == 1 || oldest_pipe == 2) ? 2 : 1));
      check($sformatf("oldest on pipe %0d: free before", oldest_pipe), 256'(free_before), 256'(2));
      directed_begin();
      #1;
      check($sformatf("oldest on pipe %0d: free after", oldest_pipe), 256'(lq_agu_cross_free),
            256'(SIDE_TABLE_DEPTH - takes));
      directed_end();
      // The refused loads wait for room, which the retire of the owners gives
      directed_drain();
    end
    if (taken_total != 6) fail("side table takes do not follow the last entry rule");
  endtask

  // Directed: a fill wakes eight merged loads
  // They replay oldest first, three a cycle, and the last must pass TAG within the fill's pin.
  localparam int unsigned FILL_MSHR = 3;
  localparam int unsigned FILL_PIN_CYCLES = 16;
  localparam int unsigned MERGED_LOADS = 8;

  task automatic test_fill_wake();
    longint seq[MERGED_LOADS];
    int replayed;
    int fill_cycle;
    int last_tag_cycle;
    int per_cycle[$];
    $display("[lq] directed: a fill wakes eight merged loads");
    levels.mshr_busy = '0;
    levels.mshr_busy[FILL_MSHR] = 1'b1;
    for (int k = 0; k < MERGED_LOADS; k += DISPATCH_WIDTH) begin
      directed_begin();
      directed_alloc(MEM_LOAD, seq[k]);
      directed_alloc(MEM_LOAD, seq[k+1]);
      directed_end();
    end
    // Fresh operands on the three pipes miss and merge into the MSHR
    for (int k = 0; k < MERGED_LOADS; k += PIPE_COUNT) begin
      directed_begin();
      for (int pipe = 0; pipe < PIPE_COUNT && k + pipe < MERGED_LOADS; pipe++) begin
        directed_result(pipe, directed_outcome(seq[k+pipe], 1'b0, addr_t'(seq[k+pipe] * 8),
                                               WAIT_FILL, FILL_MSHR));
      end
      directed_end();
    end
    repeat (2) begin
      directed_begin();
      #1;
      check("no candidate while the fill is busy", 256'(lq_agu_issue_valid_ag), 256'(0));
      directed_end();
    end
    // The fill ends, and each cycle the AGU takes every candidate
    levels.mshr_busy[FILL_MSHR] = 1'b0;
    fill_cycle = int'(cycle) + 1;
    replayed = 0;
    last_tag_cycle = 0;
    for (int step = 0; step < FILL_PIN_CYCLES && replayed < MERGED_LOADS; step++) begin
      int granted;
      directed_begin();
      directed_grant_offered(granted);
      if (granted > 0) per_cycle.push_back(granted);
      replayed += granted;
      last_tag_cycle = int'(cycle) + 1;
      directed_end();
    end
    $display("[lq] fill at cycle %0d, replays per cycle %p, last in TAG at cycle %0d", fill_cycle,
             per_cycle, last_tag_cycle);
    check("merged loads replayed", 256'(replayed), 256'(MERGED_LOADS));
    check("cycles of replay", 256'(per_cycle.size()), 256'((MERGED_LOADS + PIPE_COUNT - 1) /
                                                           PIPE_COUNT));
    if (last_tag_cycle - fill_cycle >= FILL_PIN_CYCLES) fail("last merged load passed TAG after the pin");
    directed_drain();
  endtask

  task automatic require_reached(string name, int count);
    string label;
    // Pad by hand, because a left-justify flag is not part of the standard formats
    label = name;
    while (label.len() < 34) label = {label, " "};
    $display("[lq]   %s %0d", label, count);
    if (count == 0) begin
      fail($sformatf("case never reached: %s", name));
    end
  endtask

  // Random traffic with resets in mid-traffic
  task automatic test_random(int random_cycles);
    $display("[lq] random traffic, %0d cycles", random_cycles);
    set_default_knobs();
    for (int step = 0; step < random_cycles; step++) begin
      if (step % 500 == 0) randomize_knobs();
      if (step % RESET_SPACING == RESET_SPACING - 1) begin
        if (model.occupancy() > 0) count_reset_mid_traffic++;
        reset_cycles(1 + int'($urandom_range(2)), 1'b1);
        alloc_percent = 100;
        run_cycle();
        if (model.occupancy() > 0) count_first_cycle_alloc++;
        randomize_knobs();
      end else begin
        run_cycle();
      end
      if (step % 5000 == 4999) begin
        $display("[lq] %0d cycles, %0d entries live, %0d mismatches", step + 1, model.occupancy(),
                 errors);
      end
    end
    $display("[lq] cases reached:");
    require_reached("full queue cycles", count_full);
    require_reached("empty queue cycles", count_empty);
    require_reached("flush with allocation and retire", count_flush_alloc_retire);
    require_reached("reset in mid-traffic", count_reset_mid_traffic);
    require_reached("allocation right after reset", count_first_cycle_alloc);
    require_reached("result for a flushed entry", count_dropped_result);
    require_reached("in-flight entry flushed", count_dropped_in_flight);
    require_reached("allocation in slot 1 only", count_alloc_slot1_only);
    require_reached("retire in slot 1 only", count_retire_slot1_only);
    require_reached("grant of candidate 1 only", count_grant_slot1_only);
    require_reached("grant of both candidates", count_grant_both);
    require_reached("grant of all three candidates", count_grant_three);
    require_reached("grant of candidate 2 with a gap", count_grant_load_pipe_gap);
    require_reached("third pick withheld, not a load", count_third_withheld);
    require_reached("park from the load pipe", count_load_pipe_park);
    require_reached("result on the load pipe", count_load_pipe_result);
    require_reached("load held by a FENCE or SFENCE.VMA", count_barrier_hold);
    require_reached("atomic held by an SFENCE.VMA", count_atomic_hold);
    require_reached("entry held by a committed barrier", count_fence_active_hold);
    require_reached("atomic waiting for its commit", count_atomic_commit_wait);
    require_reached("commit of an atomic or barrier", count_commit_retire);
    require_reached("head load performed behind an atomic", count_oldest_after_atomic);
    require_reached("boundary a full SQ past unknown", count_full_sq_boundary);
    require_reached("color written", count_color_written);
    require_reached("replay named", count_replay);
    require_reached("performed load not yet final", count_not_final);
    require_reached("ordered load ready before final", count_ordered_early);
    require_reached("ordered load past a replay level", count_ordered_bits_ignored);
    require_reached("ordered load replayed by a mark", count_ordered_mark_replay);
    require_reached("ordered load retired", count_train_ordered);
    require_reached("collision named", count_collision);
    require_reached("collision load index read", count_collision_index);
    require_reached("flush from a replay", count_replay_flush);
    require_reached("replay held after a ready cycle", count_replay_held);
    require_reached("page-crossing load performed", count_cross_performed);
    require_reached("page-crossing load refused", count_cross_refused);
    require_reached("last side entry to the oldest load", count_cross_last_oldest);
    require_reached("side table full", count_side_full);
    report_waits();
  endtask

  // Every wait kind written, and every held wait released
  task automatic report_waits();
    wait_event_e written[] = '{
        WAIT_RETRY,
        WAIT_FILL,
        WAIT_STORE_DATA,
        WAIT_SQ_LEAVE,
        WAIT_SB_DRAIN,
        WAIT_WALK,
        WAIT_MSHR_FREE,
        WAIT_SIDE_TABLE,
        WAIT_ELIGIBLE
    };
    wait_event_e held[] = '{
        WAIT_SIDE_TABLE,
        WAIT_FILL,
        WAIT_STORE_DATA,
        WAIT_SQ_LEAVE,
        WAIT_SB_DRAIN,
        WAIT_MSHR_FREE,
        WAIT_ELIGIBLE
    };
    foreach (written[index]) begin
      require_reached($sformatf("wait written: %s", written[index].name()),
                      count_wait_written.exists(written[index]
                      ) ? count_wait_written[written[index]] : 0);
    end
    foreach (held[index]) begin
      require_reached($sformatf("held wait released: %s", held[index].name()),
                      count_wait_held_release.exists(held[index]
                      ) ? count_wait_held_release[held[index]] : 0);
    end
  endtask

  initial begin
    int seed;
    int random_cycles;
    string test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = RANDOM_CYCLES_DEFAULT;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    if (!$value$plusargs("trace=%d", trace)) trace = 1'b0;
    $display("[lq] test %s, seed %0d", test_name, seed);

    model = new();
    errors = 0;
    cycle = 0;
    sq_tail_seq = 0;
    levels.unknown_valid = 1'b0;
    levels.unknown_seq = 0;
    levels.sq_head_seq = 0;
    levels.data_valid = '0;
    levels.sb_valid = '0;
    levels.mshr_busy = '0;
    levels.retire_seq = 0;
    levels.color_enable = 1'b0;
    levels.global_color = 0;
    levels.replay = '0;
    set_default_knobs();
    drive_idle();
    drive_levels();

    // Leave the random power-up state through reset
    rst_ni = 1'b0;
    reset_cycles(3, 1'b0);

    case (test_name)
      "full_queue": test_full_queue();
      "flush_alloc_retire": test_flush_alloc_retire();
      "same_cycle_wake": test_same_cycle_wake();
      "split_part": test_split_part();
      "three_picks": test_three_picks();
      "load_pipe_marks": test_load_pipe_marks();
      "side_three": test_side_three();
      "fill_wake": test_fill_wake();
      "random": test_random(random_cycles);
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (errors == 0) begin
      $display("TEST lq.%s PASS", test_name);
    end else begin
      $display("TEST lq.%s FAIL %0d errors with seed %0d", test_name, errors, seed);
    end
    $finish;
  end

endmodule
