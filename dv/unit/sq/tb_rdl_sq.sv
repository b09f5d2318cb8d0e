// Store queue testbench

module tb_rdl_sq;
  import rdl_pkg::*;
  import rdl_unit_result_pkg::*;
  import rdl_ring_model_pkg::*;

  localparam int unsigned PIPE_LATENCY = 3;
  localparam int unsigned DW_POOL_SIZE = 8;
  localparam int unsigned PAGE_END_DW = 6;
  localparam int unsigned NEXT_PAGE_DW = 7;
  localparam int unsigned PTR_SPAN = 2 * SQ_DEPTH;
  localparam int unsigned MAX_ERRORS = 8;

  typedef enum int {
    M_PENDING,
    M_PARKED,
    M_FLIGHT,
    M_KNOWN,
    M_FAULT
  } model_state_e;

  typedef struct {
    int seq;
    int wb_cycle;
    int pipe;
  } pipe_op_t;

  typedef struct {
    logic overlap;
    logic hit;
    wait_t wait_on;
    byte_mask_t load_mask;
    data_t lanes;
    int boundary_seq;
    int head_seq;
    int tail_seq;
    paddr_t paddr;
    bit atomic_before;
  } fwd_expect_t;

  // Knobs of one test case
  string test_name;
  int unsigned cycles;
  int unsigned alloc_percent;
  int unsigned ready_percent;
  int unsigned retire_percent;
  int unsigned flush_percent;
  int unsigned reset_period;
  int unsigned data_percent;
  int unsigned fwd_percent;
  int unsigned park_percent;
  bit full_empty_phases;
  int unsigned atomic_percent;
  int unsigned atomic_check_percent;
  int unsigned split_percent;

  // Design ports
  logic clk_i;
  logic rst_ni;
  logic [DISPATCH_WIDTH-1:0] top_sq_alloc_valid_i;
  sq_info_t [DISPATCH_WIDTH-1:0] top_sq_alloc_info_i;
  sq_ptr_t sq_top_tail_o;
  logic [SQ_INDEX_WIDTH:0] sq_top_free_count_o;
  sq_ptr_t [PIPE_COUNT-1:0] agu_sq_info_index_ag_i;
  sq_info_t [PIPE_COUNT-1:0] sq_agu_info_ag_o;
  logic sq_agu_issue_valid_ag_o;
  sq_issue_t sq_agu_issue_ag_o;
  logic agu_sq_issue_grant_ag_i;
  logic [PIPE_COUNT-1:0] agu_sq_park_valid_ag_i;
  park_t [PIPE_COUNT-1:0] agu_sq_park_ag_i;
  logic top_sq_data_valid_i;
  data_issue_t top_sq_data_i;
  logic [PIPE_COUNT-1:0] agu_sq_result_valid_wb_i;
  sq_result_t [PIPE_COUNT-1:0] agu_sq_result_wb_i;
  store_way_t [PIPE_COUNT-1:0] agu_sq_way_wb_i;
  dc_way_drop_t dc_way_drop_i;
  logic [PIPE_COUNT-1:0] agu_sq_fwd_valid_tag_i;
  fwd_req_t [PIPE_COUNT-1:0] agu_sq_fwd_tag_i;
  fwd_resp_t [PIPE_COUNT-1:0] sq_agu_fwd_data_o;
  logic sq_lq_oldest_unknown_valid_o;
  sq_ptr_t sq_lq_oldest_unknown_o;
  logic [SQ_DEPTH-1:0] sq_lq_data_valid_o;
  sq_ptr_t sq_lq_head_o;
  logic [RETIRE_WIDTH-1:0] top_sq_retire_valid_i;
  sq_ptr_t [RETIRE_WIDTH-1:0] top_sq_retire_index_i;
  logic top_sq_flush_valid_i;
  sq_ptr_t top_sq_flush_index_i;
  logic sq_sb_commit_valid_o;
  sb_commit_t sq_sb_commit_o;
  logic sb_sq_commit_ready_i;
  logic [DISPATCH_WIDTH-1:0] top_sq_color_valid_i;
  sq_ptr_t [DISPATCH_WIDTH-1:0] top_sq_color_index_i;
  color_t [DISPATCH_WIDTH-1:0] top_sq_color_i;
  entry_color_t [RETIRE_WIDTH-1:0] sq_top_check_color_o;
  sq_ptr_t sq_lq_check_ptr_o;
  logic [RETIRE_WIDTH-1:0] sq_rchk_stage_valid_o;
  rdl_rchk_pkg::rchk_store_t [RETIRE_WIDTH-1:0] sq_rchk_stage_o;
  data_t [RETIRE_WIDTH-1:0] sq_rchk_stage_lanes_o;
  logic [RETIRE_WIDTH-1:0] sq_rchk_check_valid_o;
  logic [RETIRE_WIDTH-1:0] rchk_sq_store_set_i;
  logic sb_sq_atomic_check_valid_i;
  atomic_check_t sb_sq_atomic_check_i;
  logic sq_sb_atomic_check_ready_o;
  logic sq_top_leave_valid_o;
  rdl_rchk_pkg::sq_leave_train_t sq_top_leave_train_o;
  logic [1:0] sq_agu_cross_free_o;
  sq_ptr_t sq_agu_retire_ptr_o;

  rdl_sq u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .top_sq_alloc_valid_i(top_sq_alloc_valid_i),
      .top_sq_alloc_info_i(top_sq_alloc_info_i),
      .sq_top_tail_o(sq_top_tail_o),
      .sq_top_free_count_o(sq_top_free_count_o),
      .agu_sq_info_index_ag_i(agu_sq_info_index_ag_i),
      .sq_agu_info_ag_o(sq_agu_info_ag_o),
      .sq_agu_issue_valid_ag_o(sq_agu_issue_valid_ag_o),
      .sq_agu_issue_ag_o(sq_agu_issue_ag_o),
      .agu_sq_issue_grant_ag_i(agu_sq_issue_grant_ag_i),
      .agu_sq_park_valid_ag_i(agu_sq_park_valid_ag_i),
      .agu_sq_park_ag_i(agu_sq_park_ag_i),
      .top_sq_color_valid_i(top_sq_color_valid_i),
      .top_sq_color_index_i(top_sq_color_index_i),
      .top_sq_color_i(top_sq_color_i),
      .sq_top_check_color_o(sq_top_check_color_o),
      .top_sq_data_valid_i(top_sq_data_valid_i),
      .top_sq_data_i(top_sq_data_i),
      .agu_sq_result_valid_wb_i(agu_sq_result_valid_wb_i),
      .agu_sq_result_wb_i(agu_sq_result_wb_i),
      .agu_sq_way_wb_i(agu_sq_way_wb_i),
      .dc_way_drop_i(dc_way_drop_i),
      .tlb_sq_walk_busy_i(1'b0),
      .agu_sq_fwd_valid_tag_i(agu_sq_fwd_valid_tag_i),
      .agu_sq_fwd_tag_i(agu_sq_fwd_tag_i),
      .sq_agu_fwd_data_o(sq_agu_fwd_data_o),
      .sq_lq_oldest_unknown_valid_o(sq_lq_oldest_unknown_valid_o),
      .sq_lq_oldest_unknown_o(sq_lq_oldest_unknown_o),
      .sq_lq_data_valid_o(sq_lq_data_valid_o),
      .sq_lq_head_o(sq_lq_head_o),
      .sq_lq_check_ptr_o(sq_lq_check_ptr_o),
      .sq_rchk_stage_valid_o(sq_rchk_stage_valid_o),
      .sq_rchk_stage_o(sq_rchk_stage_o),
      .sq_rchk_stage_lanes_o(sq_rchk_stage_lanes_o),
      .sq_rchk_check_valid_o(sq_rchk_check_valid_o),
      .rchk_sq_store_set_i(rchk_sq_store_set_i),
      .sb_sq_atomic_check_valid_i(sb_sq_atomic_check_valid_i),
      .sb_sq_atomic_check_i(sb_sq_atomic_check_i),
      .sq_sb_atomic_check_ready_o(sq_sb_atomic_check_ready_o),
      .top_sq_retire_valid_i(top_sq_retire_valid_i),
      .top_sq_retire_index_i(top_sq_retire_index_i),
      .top_sq_flush_valid_i(top_sq_flush_valid_i),
      .top_sq_flush_index_i(top_sq_flush_index_i),
      .sq_sb_commit_valid_o(sq_sb_commit_valid_o),
      .sq_sb_commit_o(sq_sb_commit_o),
      .sb_sq_commit_ready_i(sb_sq_commit_ready_i),
      .sq_top_leave_valid_o(sq_top_leave_valid_o),
      .sq_top_leave_train_o(sq_top_leave_train_o),
      .top_sq_commit_index_i('0),
      .sq_top_commit_data_o(),
      .sq_agu_cross_free_o(sq_agu_cross_free_o),
      .sq_agu_retire_ptr_o(sq_agu_retire_ptr_o)
  );

  // Reference model of the queue, entries named by an unbounded sequence number
  ring_model #(SQ_DEPTH) ring;
  int retire_seq;
  model_state_e m_state[SQ_DEPTH];
  sq_info_t m_info[SQ_DEPTH];
  addr_t m_addr[SQ_DEPTH];
  store_way_t m_way[SQ_DEPTH];
  logic m_fault[SQ_DEPTH];
  logic m_fresh_sent[SQ_DEPTH];
  logic m_has_data[SQ_DEPTH];
  data_t m_data[SQ_DEPTH];
  int m_alloc_cycle[SQ_DEPTH];
  int m_known_cycle[SQ_DEPTH];
  logic m_set_bits[SQ_DEPTH];
  entry_color_t m_color[SQ_DEPTH];
  int stage_seq;
  int check_seq;
  logic [RETIRE_WIDTH-1:0] m_check_valid;
  logic m_check_pair;
  logic m_commit_second;
  logic [PPN_WIDTH-1:0] m_second_ppn[SQ_DEPTH];
  int m_park_cycle[SQ_DEPTH];
  int n_split_commits;
  int n_cross_takes;
  int n_cross_waits;
  int n_cross_blocked;
  // A side table entry freed by the last cycle's commit is offered to the pick one cycle later
  bit m_cross_freed;
  int n_fwd_second;
  int n_split_checks;
  int n_checks;
  int n_check_pairs;
  int n_check_late;
  int n_check_empty;
  int n_atomic_checks;
  int n_atomic_leaves;
  int n_leave_train;
  int n_commit_held;
  int n_stage_checked;
  int n_stage_alloc;
  int n_stage_addr;
  int n_stage_data;
  pipe_op_t pipe_ops[$];
  logic [DW_ADDR_WIDTH-1:0] dw_pool[DW_POOL_SIZE];

  // Expected forwarding answers one cycle after the request
  logic [PIPE_COUNT-1:0] fwd_pending;
  fwd_expect_t fwd_expect[PIPE_COUNT];

  int cycle;
  int errors;
  bit in_reset;
  int reset_left;

  // Coverage counters
  int n_commits;
  int n_flushes;
  int n_flush_alloc_retire;
  int n_full;
  int n_empty;
  int n_fwd_hit;
  int n_fwd_wait_data;
  int n_fwd_wait_leave;
  int n_load_pipe_hit;
  int n_load_pipe_wait_data;
  int n_load_pipe_wait_leave;
  int n_load_pipe_atomic;
  int n_resets;
  int n_results;
  int n_way_commits;
  int n_way_drops;
  int n_way_drop_commit;
  int n_way_drop_result;
  int unsigned drop_percent;

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  // The pipes are given no predictor index, which the queue keeps in register files
  function automatic sq_info_t pipe_info(sq_info_t info);
    sq_info_t view;
    view = info;
    view.mdp_index = '0;
    return view;
  endfunction

  function automatic sq_ptr_t ptr_of(int seq);
    return '{wrap: ring.wrap_of(seq), index: SQ_INDEX_WIDTH'(ring.index_of(seq))};
  endfunction

  function automatic int slot_of(int seq);
    return ring.index_of(seq);
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  task automatic fail(string reason);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $display("[%0d] mismatch: %s", cycle, reason);
    end
  endtask

  function automatic byte_mask_t entry_mask(int seq);
    int s;
    s = slot_of(seq);
    return size_byte_mask(m_info[s].opcode.size, m_addr[s][DW_OFFSET_WIDTH-1:0]);
  endfunction

  function automatic int access_bytes(mem_size_e size);
    return 1 << int'(size);
  endfunction

  // A store whose bytes run past its doubleword, and one that runs past its page
  function automatic bit is_split(int seq);
    int s;
    s = slot_of(seq);
    return m_info[s].opcode.op == MEM_STORE &&
        int'(m_addr[s][DW_OFFSET_WIDTH-1:0]) + access_bytes(m_info[s].opcode.size) > 8;
  endfunction

  function automatic bit is_cross(int seq);
    return is_split(seq) && (&m_addr[slot_of(seq)][PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH]);
  endfunction

  // Bytes of the second doubleword, at the lanes the store data rotates them to
  function automatic byte_mask_t second_mask(int seq);
    int s;
    int offset;
    byte_mask_t mask;
    s = slot_of(seq);
    offset = int'(m_addr[s][DW_OFFSET_WIDTH-1:0]);
    mask = '0;
    if (!is_split(seq)) return mask;
    for (int b = 0; b < offset; b++) begin
      if (b + 8 - offset < access_bytes(m_info[s].opcode.size)) mask[b] = 1'b1;
    end
    return mask;
  endfunction

  function automatic logic [DW_ADDR_WIDTH-1:0] second_dw_of(int seq);
    int s;
    s = slot_of(seq);
    if (is_cross(seq)) return {m_second_ppn[s], {(PAGE_OFFSET_WIDTH - DW_OFFSET_WIDTH) {1'b0}}};
    return m_addr[s][PADDR_WIDTH-1:DW_OFFSET_WIDTH] + 1;
  endfunction

  function automatic data_t lanes_of(data_t data, int offset);
    data_t lanes;
    for (int b = 0; b < 8; b++) lanes[8*((b+offset)%8)+:8] = data[8*b+:8];
    return lanes;
  endfunction

  // Side table entries held by page-crossing stores whose address is known
  function automatic int cross_holders();
    int count;
    count = 0;
    for (int seq = ring.head_seq; seq < ring.tail_seq; seq++) begin
      if (m_state[slot_of(seq)] == M_KNOWN && is_cross(seq)) count++;
    end
    return count;
  endfunction

  // A page-crossing store may take the last free entry only as the oldest unretired store
  function automatic bit cross_room(int seq, int taken);
    int free;
    free = 2 - cross_holders() - taken;
    return free >= 2 || (free == 1 && seq == retire_seq);
  endfunction

  // The pick still counts an entry freed by the last cycle's commit as taken
  function automatic bit cross_offer_room(int seq);
    int free;
    free = 2 - cross_holders() - int'(m_cross_freed);
    return free >= 2 || (free == 1 && seq == retire_seq);
  endfunction

  // Oldest parked store the queue offers: a store parked in the last cycle is offered at once,
  // one that stayed parked only while the side table could take it
  function automatic int oldest_offered();
    int s;
    for (int seq = ring.head_seq; seq < ring.tail_seq; seq++) begin
      s = slot_of(seq);
      if (m_state[s] != M_PARKED) continue;
      if (is_cross(seq) && !cross_offer_room(seq) && m_park_cycle[s] != cycle - 1) begin
        n_cross_blocked++;
        continue;
      end
      return seq;
    end
    return -1;
  endfunction

  // Reset the model with the design
  task automatic model_reset();
    ring.reset();
    retire_seq = 0;
    stage_seq = 0;
    check_seq = 0;
    m_check_valid = '0;
    m_check_pair = 1'b0;
    m_cross_freed = 1'b0;
    m_commit_second = 1'b0;
    pipe_ops.delete();
    fwd_pending = '0;
    for (int i = 0; i < SQ_DEPTH; i++) begin
      m_state[i] = M_PENDING;
      m_fresh_sent[i] = 1'b0;
      m_has_data[i] = 1'b0;
      m_park_cycle[i] = -10;
      m_way[i] = '0;
    end
  endtask

  task automatic drive_idle();
    top_sq_alloc_valid_i = '0;
    top_sq_alloc_info_i = '0;
    agu_sq_info_index_ag_i = '0;
    agu_sq_issue_grant_ag_i = 1'b0;
    agu_sq_park_valid_ag_i = '0;
    agu_sq_park_ag_i = '0;
    top_sq_data_valid_i = 1'b0;
    top_sq_data_i = '0;
    agu_sq_result_valid_wb_i = '0;
    agu_sq_result_wb_i = '0;
    agu_sq_way_wb_i = '0;
    dc_way_drop_i = '0;
    agu_sq_fwd_valid_tag_i = '0;
    agu_sq_fwd_tag_i = '0;
    top_sq_retire_valid_i = '0;
    top_sq_retire_index_i = '0;
    top_sq_flush_valid_i = 1'b0;
    top_sq_flush_index_i = '0;
    sb_sq_commit_ready_i = 1'b0;
    top_sq_color_valid_i = '0;
    top_sq_color_index_i = '0;
    top_sq_color_i = '0;
    rchk_sq_store_set_i = '0;
    sb_sq_atomic_check_valid_i = 1'b0;
    sb_sq_atomic_check_i = '0;
  endtask

  // Random address inside the pool, aligned to its size or, when asked, crossing a doubleword
  function automatic addr_t random_addr(mem_size_e size, bit split);
    addr_t addr;
    logic [DW_OFFSET_WIDTH-1:0] offset;
    int pool_index;
    offset = DW_OFFSET_WIDTH'($urandom) & ~DW_OFFSET_WIDTH'((1 << size) - 1);
    pool_index = $urandom_range(0, DW_POOL_SIZE - 1);
    if (split && size != SIZE_BYTE) begin
      offset = DW_OFFSET_WIDTH'(8 - $urandom_range(1, (1 << size) - 1));
      pool_index = chance(40) ? PAGE_END_DW : 2 * $urandom_range(0, 2);
    end
    addr = addr_t'({$urandom, $urandom});
    addr[PADDR_WIDTH-1:0] = {dw_pool[pool_index], offset};
    return addr;
  endfunction

  // Mostly stores, with LR, SC and AMO entries when the case asks for them
  function automatic sq_info_t random_info();
    sq_info_t info;
    int unsigned pick;
    info = sq_info_t'({$urandom, $urandom});
    info.opcode.op = MEM_STORE;
    pick = $urandom_range(0, 99);
    if (pick < atomic_percent) begin
      info.opcode.op = (pick % 3 == 0) ? MEM_LR : ((pick % 3 == 1) ? MEM_SC : MEM_AMO);
    end
    return info;
  endfunction

  function automatic bit is_atomic(int seq);
    return m_info[slot_of(seq)].opcode.op inside {MEM_SC, MEM_AMO};
  endfunction

  function automatic bit is_empty_op(int seq);
    return m_info[slot_of(seq)].opcode.op == MEM_LR;
  endfunction

  // Oldest entry in a state, or -1
  function automatic int oldest_in(model_state_e state);
    for (int seq = ring.head_seq; seq < ring.tail_seq; seq++) begin
      if (m_state[slot_of(seq)] == state) begin
        return seq;
      end
    end
    return -1;
  endfunction

  // An SC or AMO that left unchecked is older than every entry
  function automatic int oldest_unknown();
    if (stage_seq < ring.head_seq) return stage_seq;
    for (int seq = ring.head_seq; seq < ring.tail_seq; seq++) begin
      if (m_state[slot_of(seq)] inside {M_PENDING, M_PARKED, M_FLIGHT} &&
          m_info[slot_of(seq)].opcode.op inside {MEM_STORE, MEM_SC, MEM_AMO}) begin
        return seq;
      end
    end
    return -1;
  endfunction

  // Forwarding answer from the youngest older overlapping store
  function automatic fwd_expect_t expect_fwd(int boundary_seq, fwd_req_t req);
    fwd_expect_t answer;
    int found;
    byte_mask_t store_mask;
    int s;
    answer.overlap = 1'b0;
    answer.hit = 1'b0;
    answer.wait_on = '{kind: WAIT_NONE, id: '0};
    answer.load_mask = req.byte_mask;
    answer.lanes = '0;
    answer.boundary_seq = boundary_seq;
    answer.head_seq = ring.head_seq;
    answer.tail_seq = ring.tail_seq;
    answer.paddr = req.paddr;
    found = -1;
    store_mask = '0;
    answer.atomic_before = 1'b0;
    for (int seq = ring.head_seq; seq < ring.tail_seq && seq < boundary_seq; seq++) begin
      byte_mask_t part_mask;
      s = slot_of(seq);
      // An older SC or AMO has no address here and never forwards. It holds the load through the
      // oldest unknown address until it has written the L1.
      if (is_atomic(seq)) answer.atomic_before = 1'b1;
      if (m_state[s] != M_KNOWN) continue;
      part_mask = '0;
      if (m_addr[s][PADDR_WIDTH-1:DW_OFFSET_WIDTH] == req.paddr[PADDR_WIDTH-1:DW_OFFSET_WIDTH]) begin
        part_mask = entry_mask(seq);
      end else if (is_split(seq) &&
                   second_dw_of(seq) == req.paddr[PADDR_WIDTH-1:DW_OFFSET_WIDTH]) begin
        part_mask = second_mask(seq);
      end
      if ((part_mask & req.byte_mask) != '0) begin
        found = seq;
        store_mask = part_mask;
      end
    end
    if (found >= 0) begin
      s = slot_of(found);
      answer.overlap = 1'b1;
      if (store_mask != entry_mask(found)) n_fwd_second++;
      if ((req.byte_mask & ~store_mask) != '0) begin
        answer.wait_on = '{kind: WAIT_SQ_LEAVE, id: WAIT_ID_WIDTH'(ptr_of(found))};
      end else if (!m_has_data[s]) begin
        answer.wait_on = '{kind: WAIT_STORE_DATA, id: WAIT_ID_WIDTH'(ptr_of(found))};
      end else begin
        answer.hit   = 1'b1;
        answer.lanes = lanes_of(m_data[s], int'(m_addr[s][DW_OFFSET_WIDTH-1:0]));
      end
    end
    return answer;
  endfunction

  // Compare combinational outputs with the model
  task automatic check_outputs();
    int seq;
    int s;
    logic [SQ_DEPTH-1:0] data_expected;
    byte_mask_t mask;
    data_t lanes;

    if (sq_top_tail_o !== ptr_of(ring.tail_seq)) begin
      fail($sformatf("tail %h expected %h", sq_top_tail_o, ptr_of(ring.tail_seq)));
    end
    if (int'(sq_top_free_count_o) != SQ_DEPTH - ring.used()) begin
      fail($sformatf("free count %0d expected %0d", sq_top_free_count_o, SQ_DEPTH - ring.used()));
    end
    if (sq_lq_head_o !== ptr_of(ring.head_seq)) begin
      fail($sformatf("head %h expected %h", sq_lq_head_o, ptr_of(ring.head_seq)));
    end
    if (sq_lq_check_ptr_o !== ptr_of(check_seq)) begin
      fail($sformatf("check pointer %h expected %h", sq_lq_check_ptr_o, ptr_of(check_seq)));
    end
    if (sq_rchk_check_valid_o !== m_check_valid) begin
      fail($sformatf("check valid %b expected %b", sq_rchk_check_valid_o, m_check_valid));
    end
    for (int k = 0; k < RETIRE_WIDTH; k++) begin
      seq = check_seq + ((k == 1 && m_check_pair) ? 0 : k);
      if (m_check_valid[k] && seq >= ring.head_seq && seq < ring.tail_seq &&
          sq_top_check_color_o[k] !== m_color[slot_of(seq)]) begin
        fail($sformatf("check color %0d is %h expected %h", k, sq_top_check_color_o[k],
                       m_color[slot_of(seq)]));
      end
    end
    if (sq_sb_atomic_check_ready_o !== (stage_seq < ring.head_seq)) begin
      fail($sformatf("atomic check ready %b with stage %0d head %0d", sq_sb_atomic_check_ready_o,
                     stage_seq, ring.head_seq));
    end

    if (sq_agu_retire_ptr_o !== ptr_of(retire_seq)) begin
      fail($sformatf("retire pointer %h expected %h", sq_agu_retire_ptr_o, ptr_of(retire_seq)));
    end

    data_expected = '0;
    for (seq = ring.head_seq; seq < ring.tail_seq; seq++) begin
      data_expected[slot_of(seq)] = m_has_data[slot_of(seq)];
    end
    if (sq_lq_data_valid_o !== data_expected) begin
      fail($sformatf("data valid %h expected %h", sq_lq_data_valid_o, data_expected));
    end

    seq = oldest_unknown();
    if (sq_lq_oldest_unknown_valid_o !== (seq >= 0)) begin
      fail($sformatf("oldest unknown valid %b expected %b", sq_lq_oldest_unknown_valid_o, seq >= 0
           ));
    end else if (seq >= 0 && sq_lq_oldest_unknown_o !== ptr_of(seq)) begin
      fail($sformatf("oldest unknown %h expected %h", sq_lq_oldest_unknown_o, ptr_of(seq)));
    end

    seq = oldest_offered();
    if (sq_agu_issue_valid_ag_o !== (seq >= 0)) begin
      fail($sformatf("issue valid %b expected %b", sq_agu_issue_valid_ag_o, seq >= 0));
    end else if (seq >= 0) begin
      s = slot_of(seq);
      if (sq_agu_issue_ag_o.index !== ptr_of(
              seq
          ) || sq_agu_issue_ag_o.info !== pipe_info(m_info[s]) || sq_agu_issue_ag_o.addr !== m_addr[s] ||
              sq_agu_issue_ag_o.addr_fault !== m_fault[s]) begin
        fail($sformatf("issue candidate %h expected seq %0d", sq_agu_issue_ag_o, seq));
      end
    end

    for (int p = 0; p < ADDR_PIPE_COUNT; p++) begin
      if (ring.tail_seq > ring.head_seq) begin
        s = agu_sq_info_index_ag_i[p].index;
        if (sq_agu_info_ag_o[p] !== pipe_info(m_info[s])) begin
          fail($sformatf("info read %0d pipe %0d", s, p));
        end
      end
    end
    // The load pipe reads no store fields
    for (int p = ADDR_PIPE_COUNT; p < PIPE_COUNT; p++) begin
      if (sq_agu_info_ag_o[p] !== '0) begin
        fail($sformatf("info read on load pipe %0d is %h", p, sq_agu_info_ag_o[p]));
      end
    end

    s = slot_of(ring.head_seq);
    if (sq_sb_commit_valid_o !== (ring.head_seq < retire_seq && (m_has_data[s] || is_empty_op(ring.head_seq)) &&
                                  (ring.head_seq < check_seq || is_atomic(ring.head_seq)))) begin
      fail($sformatf("commit valid %b with head %0d check %0d", sq_sb_commit_valid_o,
                     ring.head_seq, check_seq));
    end else if (sq_sb_commit_valid_o && m_info[s].opcode.op == MEM_STORE) begin
      mask  = m_commit_second ? second_mask(ring.head_seq) : entry_mask(ring.head_seq);
      lanes = lanes_of(m_data[s], int'(m_addr[s][DW_OFFSET_WIDTH-1:0]));
      if (sq_sb_commit_o.dw_addr !== (m_commit_second ? second_dw_of(ring.head_seq) :
                                      m_addr[s][PADDR_WIDTH-1:DW_OFFSET_WIDTH])
          || sq_sb_commit_o.byte_mask !== mask) begin
        fail($sformatf("commit address %h mask %h", sq_sb_commit_o.dw_addr, sq_sb_commit_o.byte_mask
             ));
      end
      for (int b = 0; b < DW_BYTES; b++) begin
        if (mask[b] && sq_sb_commit_o.lanes[8*b+:8] !== lanes[8*b+:8]) begin
          fail($sformatf("commit lane %0d %h expected %h", b, sq_sb_commit_o.lanes, lanes));
        end
      end
      if (sq_sb_commit_o.way.known !== m_way[s].known
          || (m_way[s].known && sq_sb_commit_o.way.way !== m_way[s].way)) begin
        fail($sformatf("commit way %b/%0d expected %b/%0d", sq_sb_commit_o.way.known,
                       sq_sb_commit_o.way.way, m_way[s].known, m_way[s].way));
      end
      if (m_way[s].known) n_way_commits++;
    end

    for (int p = 0; p < PIPE_COUNT; p++) begin
      if (fwd_pending[p]) begin
        check_fwd(p);
      end else if (sq_agu_fwd_data_o[p].overlap !== 1'b0) begin
        fail($sformatf("forward overlap without request on pipe %0d", p));
      end
    end
  endtask

  task automatic check_fwd(int p);
    fwd_resp_t   got;
    fwd_expect_t want;
    got  = sq_agu_fwd_data_o[p];
    want = fwd_expect[p];
    if (got.overlap !== want.overlap || got.hit !== want.hit || got.wait_on !== want.wait_on) begin
      fail($sformatf(
           "forward pipe %0d got o%b h%b w%0d/%h expected o%b h%b w%0d/%h",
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
      $display("  lookup boundary %0d paddr %h with head %0d tail %0d", want.boundary_seq,
               want.paddr, want.head_seq, want.tail_seq);
    end else if (want.hit) begin
      for (int b = 0; b < DW_BYTES; b++) begin
        if (want.load_mask[b] && got.lanes[8*b+:8] !== want.lanes[8*b+:8]) begin
          fail($sformatf("forward lanes pipe %0d %h expected %h", p, got.lanes, want.lanes));
        end
      end
    end
    if (want.hit) n_fwd_hit++;
    if (want.wait_on.kind == WAIT_STORE_DATA) n_fwd_wait_data++;
    if (want.wait_on.kind == WAIT_SQ_LEAVE) n_fwd_wait_leave++;
    if (p == LOAD_PIPE) begin
      if (want.hit) n_load_pipe_hit++;
      if (want.wait_on.kind == WAIT_STORE_DATA) n_load_pipe_wait_data++;
      if (want.wait_on.kind == WAIT_SQ_LEAVE) n_load_pipe_wait_leave++;
      if (want.atomic_before) n_load_pipe_atomic++;
    end
  endtask

  // One cycle of random traffic: drive, check, then advance the model
  task automatic step();
    bit flush;
    int flush_seq;
    int retire_count;
    int retire_limit;
    int alloc_count;
    int space;
    int issue_count;
    int park_count;
    int seq;
    int s;
    int grant_seq;
    int data_seq;
    int wb_ops[$];
    bit ready;
    int cand[$];
    int alloc_pattern;
    int base;
    int boundary_seq[PIPE_COUNT];
    bit [PIPE_COUNT-1:0] fwd_now;
    bit full_phase;
    logic [RETIRE_WIDTH-1:0] want_stage;
    int live_limit;
    bit atomic_fire;
    bit stage_flushed;
    bit want_pair;
    int check_count;
    int cross_taken;
    bit commit_pop;

    drive_idle();
    full_phase   = full_empty_phases && ((cycle / 400) % 2 == 0);

    // Pick the retire and flush of this cycle
    retire_limit = 0;
    for (seq = retire_seq; seq < ring.tail_seq && retire_limit < RETIRE_WIDTH; seq++) begin
      if (m_state[slot_of(seq)] != M_KNOWN && !is_atomic(seq) && !is_empty_op(seq)) break;
      retire_limit++;
    end
    retire_count = chance(retire_percent) ? rand_range(0, retire_limit) : 0;

    flush = chance(flush_percent);
    seq = retire_seq + retire_count;
    if (seq < ring.tail_seq && m_state[slot_of(seq)] == M_FAULT && chance(30)) begin
      flush = 1'b1;
    end
    if (flush) begin
      flush_seq = rand_range(retire_seq + retire_count, ring.tail_seq);
      if (seq < ring.tail_seq && m_state[slot_of(seq)] == M_FAULT) begin
        flush_seq = rand_range(retire_seq + retire_count, seq);
      end
      top_sq_flush_valid_i = 1'b1;
      top_sq_flush_index_i = ptr_of(flush_seq);
    end else begin
      flush_seq = ring.tail_seq;
    end

    if (retire_count == 1) begin
      s = $urandom_range(0, 1);
      top_sq_retire_valid_i[s] = 1'b1;
      top_sq_retire_index_i[s] = ptr_of(retire_seq);
    end else if (retire_count == 2) begin
      top_sq_retire_valid_i = 2'b11;
      top_sq_retire_index_i[0] = ptr_of(retire_seq);
      top_sq_retire_index_i[1] = ptr_of(retire_seq + 1);
    end

    // Allocate after the flush
    base = flush ? flush_seq : ring.tail_seq;
    space = SQ_DEPTH - (base - ring.head_seq);
    alloc_count = 0;
    if (chance(full_empty_phases ? (full_phase ? 90 : 0) : alloc_percent)) begin
      alloc_pattern = $urandom_range(1, 3);
      if (space < 2 && alloc_pattern == 3) alloc_pattern = $urandom_range(1, 2);
      if (space < 1) alloc_pattern = 0;
      top_sq_alloc_valid_i = DISPATCH_WIDTH'(alloc_pattern);
      alloc_count = $countones(alloc_pattern);
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        top_sq_alloc_info_i[slot] = random_info();
      end
    end

    // Results at WB
    for (int i = 0; i < pipe_ops.size(); i++) begin
      if (pipe_ops[i].wb_cycle == cycle) wb_ops.push_back(i);
    end
    cross_taken = 0;
    foreach (wb_ops[k]) begin
      pipe_op_t op;
      int p;
      int outcome;
      op = pipe_ops[wb_ops[k]];
      p = op.pipe;
      s = slot_of(op.seq);
      agu_sq_result_valid_wb_i[p] = 1'b1;
      agu_sq_way_wb_i[p] = '{known: chance(70), way: way_index_t'($urandom)};
      agu_sq_result_wb_i[p].index = ptr_of(op.seq);
      agu_sq_result_wb_i[p].addr = m_addr[s];
      agu_sq_result_wb_i[p].byte_mask = entry_mask(op.seq) | second_mask(op.seq);
      m_second_ppn[s] = chance(80) ? dw_pool[NEXT_PAGE_DW][DW_ADDR_WIDTH-1-:PPN_WIDTH] :
          PPN_WIDTH'($urandom);
      agu_sq_result_wb_i[p].second_ppn = is_cross(op.seq) ? m_second_ppn[s] :
          m_addr[s][PADDR_WIDTH-1:PAGE_OFFSET_WIDTH];
      outcome = $urandom_range(0, 99);
      if (m_fault[s] || outcome < 3) begin
        agu_sq_result_wb_i[p].exception = 1'b1;
      end else if (outcome < 75 && is_cross(op.seq) && !cross_room(op.seq, cross_taken)) begin
        agu_sq_result_wb_i[p].wait_on.kind = WAIT_SIDE_TABLE;
        n_cross_waits++;
      end else if (outcome < 75) begin
        agu_sq_result_wb_i[p].done = 1'b1;
        if (is_cross(op.seq) && op.seq < flush_seq) begin
          cross_taken++;
          n_cross_takes++;
        end
      end else if (outcome < 90) begin
        agu_sq_result_wb_i[p].wait_on.kind = WAIT_RETRY;
      end else begin
        agu_sq_result_wb_i[p].wait_on.kind = WAIT_WALK;
      end
    end

    // Report a line leaving its way, often the way of a live entry or of the head
    if (chance(drop_percent)) begin
      int pick;
      dc_way_drop_i.valid = 1'b1;
      dc_way_drop_i.set = set_index_t'($urandom);
      dc_way_drop_i.way = way_index_t'($urandom);
      if (ring.tail_seq > ring.head_seq && chance(70)) begin
        pick = chance(40) ? ring.head_seq : rand_range(ring.head_seq, ring.tail_seq - 1);
        dc_way_drop_i.set = m_addr[slot_of(pick)][LINE_OFFSET_WIDTH+:SET_INDEX_WIDTH];
        dc_way_drop_i.way = m_way[slot_of(pick)].way;
      end
    end

    // Fresh operands park or enter a pipe, parked ones replay, within two pipe slots
    issue_count = 0;
    park_count = 0;
    grant_seq = -1;
    seq = oldest_offered();
    if (seq >= 0 && chance(60)) begin
      agu_sq_issue_grant_ag_i = 1'b1;
      grant_seq = seq;
      issue_count++;
    end
    for (seq = ring.head_seq; seq < ring.tail_seq; seq++) begin
      s = slot_of(seq);
      if (m_state[s] == M_PENDING && !m_fresh_sent[s] && m_alloc_cycle[s] < cycle) begin
        cand.push_back(seq);
      end
    end
    cand.shuffle();
    foreach (cand[k]) begin
      if (issue_count + park_count >= ADDR_PIPE_COUNT) break;
      if (!chance(50)) continue;
      seq = cand[k];
      s = slot_of(seq);
      m_addr[s] = random_addr(m_info[s].opcode.size, chance(split_percent));
      m_fault[s] = chance(2);
      m_fresh_sent[s] = 1'b1;
      if (chance(park_percent)) begin
        agu_sq_park_valid_ag_i[park_count] = 1'b1;
        agu_sq_park_ag_i[park_count].index = QUEUE_PTR_WIDTH'(ptr_of(seq));
        agu_sq_park_ag_i[park_count].addr = m_addr[s];
        agu_sq_park_ag_i[park_count].addr_fault = m_fault[s];
        m_park_cycle[s] = cycle;
        park_count++;
      end else if (seq < flush_seq) begin
        pipe_ops.push_back('{seq: seq, wb_cycle: cycle + PIPE_LATENCY, pipe: issue_count});
        issue_count++;
      end
    end
    if (grant_seq >= 0 && grant_seq < flush_seq) begin
      pipe_ops.push_back('{seq: grant_seq, wb_cycle: cycle + PIPE_LATENCY, pipe: 0});
    end

    // Store data for one entry that has none
    data_seq = -1;
    if (chance(data_percent)) begin
      cand.delete();
      for (seq = ring.head_seq; seq < ring.tail_seq; seq++) begin
        s = slot_of(seq);
        // LR has no data operand
        if (!m_has_data[s] && m_alloc_cycle[s] < cycle && !is_empty_op(seq)) cand.push_back(seq);
      end
      if (cand.size() > 0) begin
        data_seq = cand[$urandom_range(0, cand.size()-1)];
        top_sq_data_valid_i = 1'b1;
        top_sq_data_i.index = ptr_of(data_seq);
        top_sq_data_i.data = {$urandom, $urandom};
      end
    end

    // Atomic performed at the store buffer head, and check results
    if (stage_seq < ring.head_seq && chance(atomic_check_percent)) begin
      sb_sq_atomic_check_valid_i = 1'b1;
      sb_sq_atomic_check_i.sq_index = ptr_of(stage_seq);
      sb_sq_atomic_check_i.dw_addr = dw_pool[$urandom_range(0, DW_POOL_SIZE-1)];
      sb_sq_atomic_check_i.byte_mask = chance(20) ? '0 : size_byte_mask(
          mem_size_e'($urandom_range(2, 3)), DW_OFFSET_WIDTH'({$urandom_range(0, 1), 2'b00}));
      sb_sq_atomic_check_i.lanes = {$urandom, $urandom};
      sb_sq_atomic_check_i.mdp_index = mdp_index_t'($urandom);
    end
    rchk_sq_store_set_i = RETIRE_WIDTH'($urandom_range(0, 3));

    // Forwarding lookups and info reads
    for (int p = 0; p < PIPE_COUNT; p++) begin
      fwd_now[p] = chance(fwd_percent);
      // Stores younger than a live load cannot leave, so its boundary is at most a lap back
      boundary_seq[p] = rand_range(lowest_boundary(), ring.tail_seq);
      if (fwd_now[p]) begin
        mem_size_e size;
        addr_t addr;
        size = mem_size_e'($urandom_range(0, 3));
        addr = random_addr(size, 1'b0);
        agu_sq_fwd_valid_tag_i[p] = 1'b1;
        agu_sq_fwd_tag_i[p].sq_boundary = ptr_of(boundary_seq[p]);
        agu_sq_fwd_tag_i[p].paddr = addr[PADDR_WIDTH-1:0];
        agu_sq_fwd_tag_i[p].byte_mask = size_byte_mask(size, addr[DW_OFFSET_WIDTH-1:0]);
      end
      if (ring.tail_seq > ring.head_seq && p < ADDR_PIPE_COUNT) begin
        agu_sq_info_index_ag_i[p] = ptr_of(rand_range(ring.head_seq, ring.tail_seq - 1));
      end
    end

    if (full_empty_phases) begin
      ready = !full_phase && chance(80);
    end else begin
      ready = chance(ready_percent);
    end
    sb_sq_commit_ready_i = ready;

    // Colors for live entries
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      if (ring.tail_seq > ring.head_seq && chance(30)) begin
        seq = rand_range(ring.head_seq, ring.tail_seq - 1);
        if (!(flush && seq >= flush_seq) && !(slot == 1 && top_sq_color_valid_i[0] &&
                                               top_sq_color_index_i[0] == ptr_of(
                seq
            ))) begin
          top_sq_color_valid_i[slot] = 1'b1;
          top_sq_color_index_i[slot] = ptr_of(seq);
          top_sq_color_i[slot] = color_t'($urandom_range(3));
        end
      end
    end

    #1;
    check_outputs();
    if (int'(sq_agu_cross_free_o) != 2 - cross_holders() - cross_taken) begin
      fail($sformatf("side table room %0d expected %0d", sq_agu_cross_free_o,
                     2 - cross_holders() - cross_taken));
    end

    // Stage the oldest unchecked stores that hold their address and data
    live_limit = flush ? flush_seq : ring.tail_seq;
    atomic_fire = sb_sq_atomic_check_valid_i && (stage_seq < ring.head_seq);
    for (int k = 0; k < RETIRE_WIDTH; k++) begin
      seq = stage_seq + k;
      s = slot_of(seq);
      want_stage[k] = (seq >= ring.head_seq) && (seq < live_limit) && (is_empty_op(seq) ||
          (m_info[s].opcode.op == MEM_STORE && m_state[s] == M_KNOWN &&
           m_known_cycle[s] <= cycle - 1 && (m_has_data[s] || data_seq == seq)));
    end
    // A split store takes both slots, so it is staged alone
    want_pair = want_stage[0] && !atomic_fire && is_split(stage_seq);
    want_stage[1] = want_pair || (want_stage[0] && want_stage[1] && !is_split(stage_seq + 1));
    want_stage[0] = want_stage[0] || atomic_fire;
    check_stage(want_stage, want_pair, atomic_fire, data_seq);

    // Train on the store that leaves, with the check result it recorded
    s = slot_of(ring.head_seq);
    commit_pop = sq_sb_commit_valid_o && ready && (!is_split(ring.head_seq) || m_commit_second);
    if (sq_top_leave_valid_o !== (commit_pop && m_info[s].opcode.op == MEM_STORE)) begin
      fail($sformatf("leave valid %b", sq_top_leave_valid_o));
    end else if (sq_top_leave_valid_o) begin
      n_leave_train++;
      if (sq_top_leave_train_o.mdp_index !== m_info[s].mdp_index ||
          sq_top_leave_train_o.dispatch_color !== m_color[s] ||
          sq_top_leave_train_o.set_bits !== m_set_bits[s]) begin
        fail($sformatf("leave training %h for seq %0d", sq_top_leave_train_o, ring.head_seq));
      end
    end
    if (ring.head_seq < retire_seq && m_has_data[s] && ring.head_seq >= check_seq &&
        !is_atomic(ring.head_seq)) begin
      n_commit_held++;
    end

    // Expected forwarding answers come from the state before this edge
    for (int p = 0; p < PIPE_COUNT; p++) begin
      fwd_pending[p] = fwd_now[p];
      if (fwd_now[p]) fwd_expect[p] = expect_fwd(boundary_seq[p], agu_sq_fwd_tag_i[p]);
    end

    // Coverage
    if (ring.full()) n_full++;
    if (ring.empty()) n_empty++;
    if (flush) n_flushes++;
    if (flush && alloc_count > 0 && retire_count > 0) n_flush_alloc_retire++;

    // Drop matching ways, then let results of this cycle write theirs
    if (dc_way_drop_i.valid) begin
      for (int q = ring.head_seq; q < ring.tail_seq; q++) begin
        s = slot_of(q);
        if (m_way[s].known && m_way[s].way == dc_way_drop_i.way
            && m_addr[s][LINE_OFFSET_WIDTH+:SET_INDEX_WIDTH] == dc_way_drop_i.set) begin
          m_way[s].known = 1'b0;
          n_way_drops++;
          if (q == ring.head_seq && sq_sb_commit_valid_o) n_way_drop_commit++;
        end
      end
    end

    // Apply WB results to surviving entries
    foreach (wb_ops[k]) begin
      pipe_op_t op;
      op = pipe_ops[wb_ops[k]];
      s  = slot_of(op.seq);
      if (op.seq < flush_seq && op.seq >= ring.head_seq) begin
        n_results++;
        if (agu_sq_result_wb_i[op.pipe].exception) m_state[s] = M_FAULT;
        else if (agu_sq_result_wb_i[op.pipe].done) begin
          m_state[s] = M_KNOWN;
          m_known_cycle[s] = cycle;
          m_way[s] = agu_sq_way_wb_i[op.pipe];
          if (dc_way_drop_i.valid && dc_way_drop_i.way == m_way[s].way
              && dc_way_drop_i.set == m_addr[s][LINE_OFFSET_WIDTH+:SET_INDEX_WIDTH]) begin
            n_way_drop_result++;
          end
        end else m_state[s] = M_PARKED;
      end
    end
    for (int k = wb_ops.size() - 1; k >= 0; k--) pipe_ops.delete(wb_ops[k]);

    // Parks and grant
    for (int p = 0; p < PIPE_COUNT; p++) begin
      if (agu_sq_park_valid_ag_i[p]) begin
        seq = seq_of_ptr(sq_ptr_t'(agu_sq_park_ag_i[p].index));
        if (seq < flush_seq) m_state[slot_of(seq)] = M_PARKED;
      end
    end
    if (grant_seq >= 0 && grant_seq < flush_seq) m_state[slot_of(grant_seq)] = M_FLIGHT;

    // Data
    if (data_seq >= 0 && data_seq < flush_seq) begin
      m_has_data[slot_of(data_seq)] = 1'b1;
      m_data[slot_of(data_seq)] = top_sq_data_i.data;
    end

    // Flush drops younger entries and their pipe operations in AG, TAG and DATA
    if (flush) begin
      ring.rewind(flush_seq);
      for (int i = pipe_ops.size() - 1; i >= 0; i--) begin
        if (pipe_ops[i].seq >= flush_seq) pipe_ops.delete(i);
      end
    end

    // Record check results and advance the check pointers
    if (m_check_pair) begin
      m_set_bits[slot_of(check_seq)] = rchk_sq_store_set_i[0] || rchk_sq_store_set_i[1];
    end else begin
      for (int k = 0; k < RETIRE_WIDTH; k++) begin
        if (m_check_valid[k]) m_set_bits[slot_of(check_seq + k)] = rchk_sq_store_set_i[k];
      end
    end
    check_count = int'(want_stage[0]) + int'(want_stage[1] && !want_pair);
    if (want_pair) n_split_checks++;
    stage_flushed = flush && (flush_seq < stage_seq);
    if (want_stage[0]) n_checks++;
    if (want_stage[1] && !want_pair) n_check_pairs++;
    if (want_stage[0] && !atomic_fire && stage_seq < retire_seq) n_check_late++;
    if (atomic_fire) n_atomic_checks++;
    check_seq = stage_flushed ? flush_seq : stage_seq;
    stage_seq = stage_flushed ? flush_seq : stage_seq + check_count;
    m_check_valid = want_stage;
    m_check_pair = want_pair;

    // Retire, commit and allocate
    retire_seq += retire_count;
    m_cross_freed = commit_pop && m_state[slot_of(ring.head_seq)] == M_KNOWN &&
        is_cross(ring.head_seq);
    if (commit_pop) begin
      if (is_atomic(ring.head_seq)) n_atomic_leaves++;
      if (m_commit_second) n_split_commits++;
      ring.pop();
      n_commits++;
      m_commit_second = 1'b0;
    end else if (sq_sb_commit_valid_o && ready) begin
      m_commit_second = 1'b1;
    end
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      if (top_sq_color_valid_i[slot]) begin
        m_color[top_sq_color_index_i[slot].index] = '{valid: 1'b1, color: top_sq_color_i[slot]};
      end
    end
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      if (top_sq_alloc_valid_i[slot]) begin
        s = slot_of(ring.push());
        m_color[s] = '0;
        m_state[s] = M_PENDING;
        m_way[s] = '0;
        m_info[s] = top_sq_alloc_info_i[slot];
        // Fence sets are not kept and read as zero
        m_info[s].opcode.fence_pred = '0;
        m_info[s].opcode.fence_succ = '0;
        m_fresh_sent[s] = 1'b0;
        m_has_data[s] = 1'b0;
        m_alloc_cycle[s] = cycle;
        // Atomics and LR take their address in the LQ entry
        if (m_info[s].opcode.op != MEM_STORE) m_fresh_sent[s] = 1'b1;
      end
    end

  endtask

  // Check the staged stores against the model, with this cycle's data applied
  task automatic check_stage(logic [RETIRE_WIDTH-1:0] want, bit pair, bit atomic_fire,
                             int data_seq);
    int seq;
    int s;
    byte_mask_t want_mask;
    data_t want_lanes;
    rdl_rchk_pkg::rchk_store_t got;

    if (sq_rchk_stage_valid_o !== want) begin
      fail($sformatf("stage valid %b expected %b at stage seq %0d", sq_rchk_stage_valid_o, want,
                     stage_seq));
      return;
    end
    for (int k = 0; k < RETIRE_WIDTH; k++) begin
      if (!want[k]) continue;
      got = sq_rchk_stage_o[k];
      seq = stage_seq + ((pair && k == 1) ? 0 : k);
      s = slot_of(seq);
      n_stage_checked++;
      if (k == 0 && atomic_fire) begin
        if (got.sq_ptr !== sb_sq_atomic_check_i.sq_index ||
            got.dw_addr !== sb_sq_atomic_check_i.dw_addr ||
            got.byte_mask !== sb_sq_atomic_check_i.byte_mask ||
            got.mdp_index !== sb_sq_atomic_check_i.mdp_index ||
            sq_rchk_stage_lanes_o[k] !== sb_sq_atomic_check_i.lanes) begin
          fail($sformatf("stage %0d is %h, not the performed atomic", k, got));
        end
        continue;
      end
      if (got.sq_ptr !== ptr_of(seq) || got.mdp_index !== m_info[s].mdp_index) begin
        fail($sformatf("stage %0d pointer %h index %h for seq %0d", k, got.sq_ptr, got.mdp_index,
                       seq));
      end
      if (is_empty_op(seq)) begin
        n_check_empty++;
        if (got.byte_mask !== '0) fail($sformatf("stage %0d LR with mask %h", k, got.byte_mask));
        continue;
      end
      n_stage_addr++;
      want_mask = (pair && k == 1) ? second_mask(seq) : entry_mask(seq);
      if (got.dw_addr !== ((pair && k == 1) ? second_dw_of(seq) :
                           m_addr[s][PADDR_WIDTH-1:DW_OFFSET_WIDTH]) || got.byte_mask !== want_mask)
          begin
        fail($sformatf("stage %0d doubleword %h mask %h for seq %0d", k, got.dw_addr,
                       got.byte_mask, seq));
      end
      if (data_seq == seq) begin
        n_stage_alloc++;
        want_lanes = lanes_of(top_sq_data_i.data, int'(m_addr[s][DW_OFFSET_WIDTH-1:0]));
      end else begin
        want_lanes = lanes_of(m_data[s], int'(m_addr[s][DW_OFFSET_WIDTH-1:0]));
      end
      n_stage_data++;
      for (int b = 0; b < DW_BYTES; b++) begin
        if (want_mask[b] && sq_rchk_stage_lanes_o[k][8*b+:8] !== want_lanes[8*b+:8]) begin
          fail($sformatf("stage %0d lanes %h expected %h for seq %0d", k, sq_rchk_stage_lanes_o[k],
                         want_lanes, seq));
          break;
        end
      end
    end
  endtask

  function automatic int lowest_boundary();
    int lowest;
    lowest = ring.head_seq - 3;
    if (lowest < ring.tail_seq - int'(SQ_DEPTH)) lowest = ring.tail_seq - int'(SQ_DEPTH);
    if (lowest < 0) lowest = 0;
    return lowest;
  endfunction

  // Sequence number of a live pointer
  function automatic int seq_of_ptr(sq_ptr_t ptr);
    for (int seq = ring.head_seq; seq < ring.tail_seq; seq++) begin
      if (ptr_of(seq) == ptr) return seq;
    end
    return ring.tail_seq + PTR_SPAN;
  endfunction

  task automatic configure();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random_traffic";
    cycles = 20000;
    alloc_percent = 45;
    ready_percent = 70;
    retire_percent = 60;
    flush_percent = 2;
    reset_period = 0;
    data_percent = 50;
    fwd_percent = 60;
    park_percent = 40;
    full_empty_phases = 1'b0;
    atomic_percent = 0;
    atomic_check_percent = 30;
    split_percent = 10;
    drop_percent = 5;
    case (test_name)
      "random_traffic": begin
        reset_period = 2500;
      end
      "atomics": begin
        atomic_percent = 12;
      end
      "split_stores": begin
        split_percent = 60;
        fwd_percent = 80;
      end
      "full_empty": begin
        full_empty_phases = 1'b1;
        flush_percent = 0;
        retire_percent = 80;
        data_percent = 70;
      end
      "flush_alloc_retire": begin
        flush_percent  = 25;
        alloc_percent  = 80;
        retire_percent = 90;
      end
      "reset_traffic": begin
        reset_period  = 150;
        ready_percent = 40;
      end
      "way_drop": begin
        drop_percent  = 40;
        ready_percent = 50;
      end
      default: begin
        $display("TEST sq.%s FAIL unknown test", test_name);
        $finish;
      end
    endcase
  endtask

  // Check that the case exercised what it is about
  function automatic string coverage_gap();
    if (n_commits == 0) return "no commit";
    if (n_fwd_hit == 0) return "no forward hit";
    if (n_fwd_wait_data == 0) return "no forward wait on data";
    if (n_fwd_wait_leave == 0) return "no forward wait on partial cover";
    if (n_load_pipe_hit == 0 || n_load_pipe_wait_data == 0 || n_load_pipe_wait_leave == 0) begin
      return "the load pipe missed a forward hit, a wait on data or a wait on partial cover";
    end
    if (atomic_percent != 0 && n_load_pipe_atomic == 0) begin
      return "no load pipe lookup behind an SC or AMO";
    end
    if (n_results == 0) return "no pipe result";
    if (n_stage_checked == 0) return "no staged store checked";
    if (n_stage_alloc == 0) return "no store checked right after its data arrived";
    if (n_stage_addr == 0) return "no staged store with an address";
    if (n_stage_data == 0) return "no staged store with address and data";
    if (n_check_pairs == 0) return "no pair of stores checked together";
    if (n_check_late == 0) return "no store checked after its retire";
    if (n_commit_held == 0) return "no committed store held for its check";
    if (n_leave_train == 0) return "no store trained as it left";
    if (n_split_commits == 0 || n_split_checks == 0) return "no split store checked and committed";
    if (n_cross_takes == 0) return "no page-crossing store took a side table entry";
    if (test_name == "split_stores" && (n_cross_waits == 0 || n_cross_blocked == 0 ||
                                        n_fwd_second == 0)) begin
      return "no page-crossing store waited, or none forwarded from a second doubleword";
    end
    if (atomic_percent != 0 && (n_atomic_checks == 0 || n_atomic_leaves == 0 || n_check_empty == 0))
        begin
      return "no atomic left unchecked and checked later, or no LR passed";
    end
    if (test_name == "full_empty" && (n_full == 0 || n_empty == 0)) return "queue never full";
    if (test_name == "flush_alloc_retire" && n_flush_alloc_retire == 0) begin
      return "no flush with allocation and retire";
    end
    if (test_name == "reset_traffic" && n_resets < 5) return "too few resets";
    if (n_way_commits == 0) return "no store committed with a known way";
    if (test_name == "way_drop" && (n_way_drops < 50 || n_way_drop_commit == 0
                                    || n_way_drop_result == 0)) begin
      return "no way dropped at the commit port or in the cycle of its result";
    end
    if (test_name == "random_traffic" && n_flushes == 0) return "no flush";
    return "";
  endfunction

  initial begin
    ring = new();
    configure();
    // Pairs of adjacent doublewords, then the last doubleword of a page and the first of another
    for (int i = 0; i < DW_POOL_SIZE; i++) begin
      dw_pool[i] = DW_ADDR_WIDTH'({$urandom, $urandom});
      if (i % 2 == 0) dw_pool[i][0] = 1'b0;
      if (i % 2 == 1) dw_pool[i] = dw_pool[i-1] ^ DW_ADDR_WIDTH'(1);
    end
    dw_pool[PAGE_END_DW][PAGE_OFFSET_WIDTH-DW_OFFSET_WIDTH-1:0] = '1;
    dw_pool[NEXT_PAGE_DW] = DW_ADDR_WIDTH'({$urandom, $urandom});
    dw_pool[NEXT_PAGE_DW][PAGE_OFFSET_WIDTH-DW_OFFSET_WIDTH-1:0] = '0;
    errors = 0;
    drive_idle();
    rst_ni = 1'b0;
    model_reset();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    $display("sq.%s: %0d cycles", test_name, cycles);

    for (cycle = 1; cycle <= int'(cycles); cycle++) begin
      @(negedge clk_i);
      if (reset_period != 0 && !in_reset && cycle > 50 && $urandom_range(
              0, reset_period - 1
          ) == 0) begin
        in_reset   = 1'b1;
        reset_left = rand_range(1, 4);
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
      if (in_reset) continue;
      step();
      if (cycle % 2000 == 0) begin
        $display("sq.%s: cycle %0d commits %0d flushes %0d hits %0d errors %0d", test_name, cycle,
                 n_commits, n_flushes, n_fwd_hit, errors);
      end
      if (errors > int'(MAX_ERRORS)) break;
    end

    report_result({"sq.", test_name}, errors, coverage_gap());
    $finish;
  end

endmodule
