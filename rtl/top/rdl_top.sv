// Ronda-LSU top level

module rdl_top
  import rdl_pkg::*;
  import rdl_lq_pkg::*;
  import rdl_mdp_pkg::*;
  import rdl_rchk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input logic [DISPATCH_WIDTH-1:0] core_lsu_dispatch_valid_i,
    input dispatch_op_t [DISPATCH_WIDTH-1:0] core_lsu_dispatch_op_i,
    output logic lsu_core_dispatch_ready_o,
    output lq_ptr_t lsu_core_lq_tail_o,
    output sq_ptr_t lsu_core_sq_tail_o,

    // Operand issue
    input logic [PIPE_COUNT-1:0] core_lsu_addr_valid_i,
    input addr_issue_t [PIPE_COUNT-1:0] core_lsu_addr_i,
    input logic core_lsu_data_valid_i,
    input data_issue_t core_lsu_data_i,

    // Writeback
    output logic [PIPE_COUNT-1:0] lsu_core_wb_valid_o,
    output writeback_t [PIPE_COUNT-1:0] lsu_core_wb_o,

    // Retire and load retire status
    input logic [RETIRE_WIDTH-1:0] core_lsu_retire_valid_i,
    input retire_op_t [RETIRE_WIDTH-1:0] core_lsu_retire_i,
    output retire_status_t lsu_core_retire_status_o,

    // Flush
    input logic   core_lsu_flush_valid_i,
    input flush_t core_lsu_flush_i,

    // Translation context
    input xlate_ctx_t core_lsu_xlate_ctx_i,

    // CSR access
    input logic core_lsu_csr_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The registers take the low word of write data only.
    input csr_req_t core_lsu_csr_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic lsu_core_csr_valid_o,
    output csr_resp_t lsu_core_csr_o,

    // Page-table walker
    output logic lsu_ptw_req_valid_o,
    output walk_req_t lsu_ptw_req_o,
    input logic ptw_lsu_req_ready_i,
    input logic ptw_lsu_resp_valid_i,
    input walk_resp_t ptw_lsu_resp_i,

    // Cluster request channel
    output logic lsu_l2_req_valid_o,
    output cluster_req_t lsu_l2_req_o,
    input logic l2_lsu_req_ready_i,

    // Cluster response channel
    input logic l2_lsu_resp_valid_i,
    input cluster_resp_t l2_lsu_resp_i,
    output logic lsu_l2_resp_ready_o,

    // Cluster snoop channel
    input logic l2_lsu_snoop_valid_i,
    input cluster_snoop_t l2_lsu_snoop_i,
    output logic lsu_l2_snoop_ready_o,

    // Cluster snoop response channel
    output logic lsu_l2_sresp_valid_o,
    output cluster_sresp_t lsu_l2_sresp_o,
    input logic l2_lsu_sresp_ready_i
);

  localparam int unsigned FREE_WIDTH = LQ_INDEX_WIDTH + 2;
  localparam int unsigned CSR_WORD_WIDTH = XLEN;

  // CSR access as registered at the port
  typedef struct packed {
    logic write;
    logic [CSR_ADDR_WIDTH-1:0] addr;
    logic [CSR_WORD_WIDTH-1:0] wdata;
  } csr_word_t;

  // Request fields a skid entry keeps, the data being read again from the victim entry
  typedef struct packed {
    cluster_req_op_e op;
    logic holds_shared;
    txn_id_t txn_id;
    line_addr_t line_addr;
    logic beat;
  } req_header_t;

  // Snoop response fields a port buffer entry keeps, the data being read from the snoop line buffer
  typedef struct packed {
    cluster_sresp_op_e op;
    txn_id_t txn_id;
    line_addr_t line_addr;
    logic beat;
  } sresp_header_t;

  // Input registers
  logic [DISPATCH_WIDTH-1:0] dispatch_valid_q;
  dispatch_op_t [DISPATCH_WIDTH-1:0] dispatch_op_q;
  logic [PIPE_COUNT-1:0] addr_valid_q;
  addr_issue_t [PIPE_COUNT-1:0] addr_q;
  logic data_valid_q;
  data_issue_t data_q;
  logic [RETIRE_WIDTH-1:0] retire_valid_q;
  retire_op_t [RETIRE_WIDTH-1:0] retire_q;
  logic flush_valid_q;
  flush_t flush_q;
  xlate_ctx_t xlate_ctx_q;
  logic csr_valid_q;
  csr_word_t csr_q;
  logic walk_resp_valid_q;
  walk_resp_t walk_resp_q;

  // Output registers
  logic dispatch_ready_q;
  lq_ptr_t lq_tail_q;
  sq_ptr_t sq_tail_q;
  retire_status_t retire_status_q;

  // Unit nets
  lq_ptr_t lq_top_tail;
  logic [LQ_INDEX_WIDTH:0] lq_top_free_count;
  sq_ptr_t sq_top_tail;
  logic [SQ_INDEX_WIDTH:0] sq_top_free_count;
  retire_status_t lq_top_status;

  logic [DISPATCH_WIDTH-1:0] top_lq_alloc_valid;
  lq_info_t [DISPATCH_WIDTH-1:0] top_lq_alloc_info;
  logic [DISPATCH_WIDTH-1:0] top_sq_alloc_valid;
  sq_info_t [DISPATCH_WIDTH-1:0] top_sq_alloc_info;

  logic [RETIRE_WIDTH-1:0] top_lq_retire_valid;
  lq_ptr_t [RETIRE_WIDTH-1:0] top_lq_retire_index;
  logic [RETIRE_WIDTH-1:0] top_sq_retire_valid;
  sq_ptr_t [RETIRE_WIDTH-1:0] top_sq_retire_index;

  lq_ptr_t [PIPE_COUNT-1:0] agu_lq_info_index_ag;
  lq_info_t [PIPE_COUNT-1:0] lq_agu_info_ag;
  logic [PIPE_COUNT-1:0] lq_agu_issue_valid_ag;
  lq_issue_t [PIPE_COUNT-1:0] lq_agu_issue_ag;
  logic [PIPE_COUNT-1:0] agu_lq_issue_grant_ag;
  logic [PIPE_COUNT-1:0] agu_lq_park_valid_ag;
  park_t [PIPE_COUNT-1:0] agu_lq_park_ag;
  logic [PIPE_COUNT-1:0] agu_lq_result_valid_wb;
  lq_result_t [PIPE_COUNT-1:0] agu_lq_result_wb;

  sq_ptr_t [PIPE_COUNT-1:0] agu_sq_info_index_ag;
  sq_info_t [PIPE_COUNT-1:0] sq_agu_info_ag;
  logic sq_agu_issue_valid_ag;
  sq_issue_t sq_agu_issue_ag;
  logic agu_sq_issue_grant_ag;
  logic [PIPE_COUNT-1:0] agu_sq_park_valid_ag;
  park_t [PIPE_COUNT-1:0] agu_sq_park_ag;
  logic [PIPE_COUNT-1:0] agu_sq_result_valid_wb;
  sq_result_t [PIPE_COUNT-1:0] agu_sq_result_wb;

  logic sq_lq_oldest_unknown_valid;
  sq_ptr_t sq_lq_oldest_unknown;
  logic [1:0] sq_agu_cross_free;
  sq_ptr_t sq_agu_retire_ptr;
  logic [SQ_DEPTH-1:0] sq_lq_data_valid;
  sq_ptr_t sq_lq_head;

  logic [PIPE_COUNT-1:0] agu_fwd_valid_tag;
  fwd_req_t [PIPE_COUNT-1:0] agu_fwd_tag;
  fwd_resp_t [PIPE_COUNT-1:0] sq_agu_fwd_data;
  fwd_resp_t [PIPE_COUNT-1:0] sb_agu_fwd_data;

  logic sq_sb_commit_valid;
  sb_commit_t sq_sb_commit;
  logic sb_sq_commit_ready;
  logic sb_agu_drain_valid_ag;
  logic sb_agu_drain_urgent_ag;
  sb_drain_req_t sb_agu_drain_ag;
  logic agu_sb_drain_grant_ag;
  logic agu_sb_drain_result_valid_wb;
  sb_drain_result_t agu_sb_drain_result_wb;
  line_data_t sb_dc_drain_data;
  line_mask_t sb_dc_drain_mask;
  logic [SB_DEPTH-1:0] sb_lq_valid;
  logic sb_top_empty;
  logic top_sb_barrier_valid;
  sb_barrier_t top_sb_barrier;
  logic [LQ_INDEX_WIDTH-1:0] top_lq_commit_index;
  lq_info_t lq_top_commit_info;
  addr_t lq_top_commit_addr;
  logic [SQ_INDEX_WIDTH-1:0] top_sq_commit_index;
  data_t sq_top_commit_data;
  logic sb_lq_fence_active;
  line_data_t dc_sb_drain_line_wb;
  logic sb_coh_lr_valid;
  line_addr_t sb_coh_lr_line;
  logic sb_coh_sc_valid;
  logic coh_sb_resv_valid;
  line_addr_t coh_sb_resv_line;
  logic sb_sq_atomic_check_valid;
  atomic_check_t sb_sq_atomic_check;
  logic sq_sb_atomic_check_ready;
  logic sb_tlb_sfence_valid;
  sfence_req_t sb_tlb_sfence;
  logic tlb_sb_sfence_done;
  logic sb_agu_wb_valid;
  writeback_t sb_agu_wb;
  logic agu_sb_wb_ready;

  logic [PIPE_COUNT-1:0] agu_tlb_lookup_valid_ag;
  addr_t [PIPE_COUNT-1:0] agu_tlb_lookup_addr_ag;
  logic [PIPE_COUNT-1:0] agu_tlb_lookup_store_ag;
  paddr_t [PIPE_COUNT-1:0] tlb_agu_paddr_tag;
  logic [PIPE_COUNT-1:0] tlb_agu_fault_tag;
  logic [PIPE_COUNT-1:0] tlb_agu_miss_tag;
  logic [PIPE_COUNT-1:0] tlb_agu_pmp_fault_data;
  logic tlb_top_walk_req_valid;
  walk_req_t tlb_top_walk_req;
  logic top_tlb_walk_req_ready;
  logic tlb_lq_walk_busy;
  rdl_tlb_pkg::pmp_cfg_t [PMP_ENTRIES-1:0] csr_tlb_pmp_cfg;
  rdl_tlb_pkg::pmp_addr_t [PMP_ENTRIES-1:0] csr_tlb_pmp_addr;

  logic [PIPE_COUNT-1:0] dc_agu_tag_block_ag;
  logic [PIPE_COUNT-1:0] agu_dc_tag_read_valid_ag;
  set_index_t [PIPE_COUNT-1:0] agu_dc_tag_read_set_ag;
  cache_tag_t [PIPE_COUNT-1:0] agu_dc_lookup_tag_tag;
  dc_lookup_t [PIPE_COUNT-1:0] dc_agu_lookup_tag;
  logic [PIPE_COUNT-1:0] agu_dc_bank_req_valid_tag;
  dc_bank_req_t [PIPE_COUNT-1:0] agu_dc_bank_req_tag;
  logic [PIPE_COUNT-1:0] dc_agu_bank_grant_tag;
  data_t [PIPE_COUNT-1:0] dc_agu_read_data;
  logic agu_dc_drain_write_valid_wb;
  dc_drain_write_t agu_dc_drain_write_wb;

  logic [PIPE_COUNT-1:0] agu_mshr_req_valid_data;
  mshr_req_t [PIPE_COUNT-1:0] agu_mshr_req_data;
  mshr_resp_t [PIPE_COUNT-1:0] mshr_agu_resp_data;
  logic [MSHR_COUNT-1:0] mshr_busy;
  set_index_t mshr_dc_victim_set;
  logic [WAY_COUNT-1:0] mshr_dc_victim_exclude;
  logic dc_mshr_victim_valid;
  way_index_t dc_mshr_victim_way;
  mesi_e dc_mshr_victim_state;
  logic mshr_dc_line_valid;
  dc_line_req_t mshr_dc_line;
  logic dc_mshr_line_ready;
  logic dc_mshr_line_resp_valid;
  dc_line_resp_t dc_mshr_line_resp;
  logic dc_mshr_line_done;

  logic mshr_coh_req_valid;
  cluster_req_t mshr_coh_req;
  logic coh_mshr_req_ready;
  logic coh_mshr_resp_valid;
  cluster_resp_t coh_mshr_resp;
  logic mshr_coh_resp_ready;
  logic mshr_coh_grant_ack_valid;
  cluster_sresp_t mshr_coh_grant_ack;
  logic coh_mshr_grant_ack_ready;
  line_data_t [VICTIM_COUNT-1:0] mshr_top_victim_data;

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
  // verilator lint_off UNUSEDSIGNAL
  // The port buffer reads snoop data from the agent's line buffer, so the data field is unused.
  cluster_sresp_t coh_top_sresp;
  // verilator lint_on UNUSEDSIGNAL
  logic top_coh_sresp_ready;
  line_data_t coh_top_sresp_data;
  logic top_coh_sresp_data_done;

  logic coh_dc_snoop_valid;
  cluster_snoop_t coh_dc_snoop;
  logic dc_coh_snoop_accept;
  logic dc_coh_snoop_pinned;
  logic dc_coh_snoop_result_valid;
  mesi_e dc_coh_snoop_state;
  line_data_t dc_coh_snoop_data;
  logic dc_top_line_gone_valid;
  line_addr_t dc_top_line_gone;
  logic dc_mshr_snoop_inv_valid;
  line_addr_t dc_mshr_snoop_inv_line;
  line_addr_t coh_mshr_snoop_line;
  logic [VICTIM_COUNT-1:0] mshr_coh_victim_hit;

  logic [PIPE_COUNT-1:0] agu_top_wb_valid;
  writeback_t [PIPE_COUNT-1:0] agu_top_wb;

  logic [DISPATCH_WIDTH-1:0] top_mdp_read_valid;
  mdp_read_t [DISPATCH_WIDTH-1:0] top_mdp_read;
  logic mdp_top_dispatch_ready;
  logic [DISPATCH_WIDTH-1:0] mdp_top_result_valid;
  mdp_result_t [DISPATCH_WIDTH-1:0] mdp_top_result;
  mdp_mode_e csr_mdp_mode;
  logic [MDP_MONITOR_WIDTH-1:0] csr_mdp_window;
  logic [MDP_MONITOR_WIDTH-1:0] csr_mdp_threshold;
  logic csr_mdp_clear;
  logic mdp_top_busy;
  color_t mdp_top_global_color;
  logic mdp_top_color_enable;
  logic [MDP_IDLE_WIDTH-1:0] agu_mdp_idle_slots_ag;
  logic top_mdp_success_valid;
  mdp_success_t top_mdp_success;
  logic top_mdp_collision_valid;
  mdp_collision_t top_mdp_collision;
  logic mdp_top_collision_ready;

  logic [DISPATCH_WIDTH-1:0] top_lq_color_valid;
  lq_ptr_t [DISPATCH_WIDTH-1:0] top_lq_color_index;
  color_t [DISPATCH_WIDTH-1:0] top_lq_color;
  logic [DISPATCH_WIDTH-1:0] top_sq_color_valid;
  sq_ptr_t [DISPATCH_WIDTH-1:0] top_sq_color_index;
  color_t [DISPATCH_WIDTH-1:0] top_sq_color;
  entry_color_t [PIPE_COUNT-1:0] lq_agu_color_ag;
  logic lq_agu_color_held_ag;
  entry_color_t [RETIRE_WIDTH-1:0] sq_top_check_color;
  logic sq_top_leave_valid;
  sq_leave_train_t sq_top_leave_train;
  lq_retire_train_t [RETIRE_WIDTH-1:0] lq_top_retire_train;
  lq_collision_t lq_top_collision;
  sq_ptr_t sq_lq_check_ptr;

  logic [STAGE_COUNT-1:0] sq_rchk_stage_valid;
  rchk_store_t [STAGE_COUNT-1:0] sq_rchk_stage;
  data_t [STAGE_COUNT-1:0] sq_rchk_stage_lanes;
  logic [STAGE_COUNT-1:0] sq_rchk_check_valid;
  rchk_load_t [LQ_DEPTH-1:0] lq_rchk_load;
  data_t [LQ_DEPTH-1:0] lq_rchk_load_lanes;
  byte_mask_t [LQ_DEPTH-1:0] rchk_lq_set;
  byte_mask_t [LQ_DEPTH-1:0] rchk_lq_clear;
  rchk_setter_t [LQ_DEPTH-1:0] rchk_lq_setter;
  color_t [LQ_DEPTH-1:0] top_lq_setter_color;
  logic [STAGE_COUNT-1:0] rchk_mdp_store_set;
  // verilator lint_off UNUSEDSIGNAL
  // Only the younger store's index is compared, to choose the setter color.
  mdp_index_t [STAGE_COUNT-1:0] rchk_mdp_store_index;
  // verilator lint_on UNUSEDSIGNAL
  rchk_line_event_t dc_rchk_line_event;
  logic [LQ_DEPTH-1:0] rchk_lq_mark;
  logic [PIPE_COUNT-1:0][MARK_STAGE_COUNT-1:0] agu_rchk_line_valid;
  line_addr_t [PIPE_COUNT-1:0][MARK_STAGE_COUNT-1:0] agu_rchk_line;
  logic [PIPE_COUNT-1:0][MARK_STAGE_COUNT-1:0] rchk_agu_line_mark;
  byte_mask_t [LQ_DEPTH-1:0] lq_rchk_exception;
  logic [LQ_DEPTH-1:0] lq_rchk_marked;
  logic [LQ_DEPTH-1:0] lq_rchk_oldest;
  logic [LQ_DEPTH-1:0] rchk_lq_replay;

  // Register core inputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatch_valid_q <= '0;
      addr_valid_q <= '0;
      data_valid_q <= 1'b0;
      retire_valid_q <= '0;
      flush_valid_q <= 1'b0;
      csr_valid_q <= 1'b0;
      walk_resp_valid_q <= 1'b0;
      xlate_ctx_q <= '0;
    end else begin
      dispatch_valid_q <= core_lsu_dispatch_valid_i & {DISPATCH_WIDTH{dispatch_ready_q}};
      addr_valid_q <= core_lsu_addr_valid_i;
      data_valid_q <= core_lsu_data_valid_i;
      retire_valid_q <= core_lsu_retire_valid_i;
      flush_valid_q <= core_lsu_flush_valid_i;
      csr_valid_q <= core_lsu_csr_valid_i;
      walk_resp_valid_q <= ptw_lsu_resp_valid_i;
      xlate_ctx_q <= core_lsu_xlate_ctx_i;
    end
  end

  // Capture input payloads
  always_ff @(posedge clk_i) begin
    if (|core_lsu_dispatch_valid_i) begin
      dispatch_op_q <= core_lsu_dispatch_op_i;
    end
    if (|core_lsu_addr_valid_i) begin
      addr_q <= core_lsu_addr_i;
    end
    if (core_lsu_data_valid_i) begin
      data_q <= core_lsu_data_i;
    end
    if (|core_lsu_retire_valid_i) begin
      retire_q <= core_lsu_retire_i;
    end
    if (core_lsu_flush_valid_i) begin
      flush_q <= core_lsu_flush_i;
    end
    if (core_lsu_csr_valid_i) begin
      csr_q <= '{
          write: core_lsu_csr_i.write,
          addr: core_lsu_csr_i.addr,
          wdata: core_lsu_csr_i.wdata[CSR_WORD_WIDTH-1:0]
      };
    end
    if (ptw_lsu_resp_valid_i) begin
      walk_resp_q <= ptw_lsu_resp_i;
    end
  end

  // Route dispatched ops to the queues
  function automatic logic op_takes_lq(mem_op_e op);
    return op != MEM_STORE;
  endfunction

  function automatic logic op_takes_sq(mem_op_e op);
    return (op != MEM_LOAD) && (op != MEM_FENCE);
  endfunction

  lq_ptr_t lq_alloc_base;
  sq_ptr_t sq_alloc_base;
  logic [1:0] lq_alloc_count;
  logic [1:0] sq_alloc_count;
  logic [1:0] lq_accept_count;
  logic [1:0] sq_accept_count;
  logic [DISPATCH_WIDTH-1:0] dispatch_accept;

  assign lq_alloc_base = flush_valid_q ? flush_q.lq_index : lq_top_tail;
  assign sq_alloc_base = flush_valid_q ? flush_q.sq_index : sq_top_tail;

  always_comb begin
    lq_alloc_count = '0;
    sq_alloc_count = '0;
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      top_lq_alloc_valid[slot] = dispatch_valid_q[slot] &
          op_takes_lq(dispatch_op_q[slot].opcode.op);
      top_sq_alloc_valid[slot] = dispatch_valid_q[slot] &
          op_takes_sq(dispatch_op_q[slot].opcode.op);
      top_lq_alloc_info[slot].rob_tag = dispatch_op_q[slot].rob_tag;
      top_lq_alloc_info[slot].opcode = dispatch_op_q[slot].opcode;
      top_lq_alloc_info[slot].sq_boundary = sq_ptr_add(sq_alloc_base, {4'b0000, sq_alloc_count});
      top_lq_alloc_info[slot].mdp_index = pc_mdp_index(dispatch_op_q[slot].pc);
      top_sq_alloc_info[slot].rob_tag = dispatch_op_q[slot].rob_tag;
      top_sq_alloc_info[slot].opcode = dispatch_op_q[slot].opcode;
      top_sq_alloc_info[slot].mdp_index = pc_mdp_index(dispatch_op_q[slot].pc);
      top_mdp_read_valid[slot] = dispatch_valid_q[slot];
      top_mdp_read[slot] = '{
          mdp_index: pc_mdp_index(dispatch_op_q[slot].pc),
          lq_valid: top_lq_alloc_valid[slot],
          lq_index: lq_ptr_add(lq_alloc_base, {4'b0000, lq_alloc_count}),
          sq_valid: top_sq_alloc_valid[slot],
          sq_index: sq_ptr_add(sq_alloc_base, {4'b0000, sq_alloc_count})
      };
      lq_alloc_count = lq_alloc_count + {1'b0, top_lq_alloc_valid[slot]};
      sq_alloc_count = sq_alloc_count + {1'b0, top_sq_alloc_valid[slot]};
    end
  end

  // Count ops accepted this cycle
  assign dispatch_accept = core_lsu_dispatch_valid_i & {DISPATCH_WIDTH{dispatch_ready_q}};

  always_comb begin
    lq_accept_count = '0;
    sq_accept_count = '0;
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      lq_accept_count = lq_accept_count +
          {1'b0, dispatch_accept[slot] & op_takes_lq(core_lsu_dispatch_op_i[slot].opcode.op)};
      sq_accept_count = sq_accept_count +
          {1'b0, dispatch_accept[slot] & op_takes_sq(core_lsu_dispatch_op_i[slot].opcode.op)};
    end
  end

  // Ready only when two more ops of any kind fit
  logic [FREE_WIDTH-1:0] lq_space;
  logic [FREE_WIDTH-1:0] sq_space;
  logic dispatch_ready_d;

  assign lq_space = {1'b0, lq_top_free_count} - FREE_WIDTH'(lq_alloc_count)
      - FREE_WIDTH'(lq_accept_count);
  assign sq_space = {1'b0, sq_top_free_count} - FREE_WIDTH'(sq_alloc_count)
      - FREE_WIDTH'(sq_accept_count);
  assign dispatch_ready_d = !lq_space[FREE_WIDTH-1] && (lq_space >= FREE_WIDTH'(2))
      && !sq_space[FREE_WIDTH-1] && (sq_space >= FREE_WIDTH'(2))
      && mdp_top_dispatch_ready && !mdp_top_busy;

  // Fan out retire
  always_comb begin
    for (int slot = 0; slot < RETIRE_WIDTH; slot++) begin
      top_lq_retire_valid[slot] = retire_valid_q[slot] & retire_q[slot].lq_valid;
      top_lq_retire_index[slot] = retire_q[slot].lq_index;
      top_sq_retire_valid[slot] = retire_valid_q[slot] & retire_q[slot].sq_valid;
      top_sq_retire_index[slot] = retire_q[slot].sq_index;
    end
  end

  // Send the colors to the queues
  always_comb begin
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      top_lq_color_valid[slot] = mdp_top_result_valid[slot] && mdp_top_result[slot].lq_valid;
      top_lq_color_index[slot] = mdp_top_result[slot].lq_index;
      top_lq_color[slot] = mdp_top_result[slot].color;
      top_sq_color_valid[slot] = mdp_top_result_valid[slot] && mdp_top_result[slot].sq_valid;
      top_sq_color_index[slot] = mdp_top_result[slot].sq_index;
      top_sq_color[slot] = mdp_top_result[slot].color;
    end
  end

  // Hand a committed atomic, FENCE or SFENCE.VMA to the store buffer
  // Nothing younger retires beside such an operation, so it sits in the last valid retire slot.
  logic commit_slot;

  function automatic logic op_commits_late(mem_op_e op);
    return (op == MEM_LR) || (op == MEM_SC) || (op == MEM_AMO) || (op == MEM_FENCE)
        || (op == MEM_SFENCE);
  endfunction

  assign commit_slot = retire_valid_q[1];
  assign top_lq_commit_index = retire_q[commit_slot].lq_index.index;
  assign top_sq_commit_index = retire_q[commit_slot].sq_index.index;
  assign top_sb_barrier_valid = retire_valid_q[commit_slot] && retire_q[commit_slot].lq_valid
      && op_commits_late(
      lq_top_commit_info.opcode.op
  );
  assign top_sb_barrier = '{
          rob_tag: lq_top_commit_info.rob_tag,
          opcode: lq_top_commit_info.opcode,
          sq_index: lq_top_commit_info.sq_boundary,
          mdp_index: lq_top_commit_info.mdp_index,
          addr: lq_top_commit_addr,
          data: sq_top_commit_data
      };


  // Blame the younger checked store when its index matches the setter. Two stores with one
  // index share a table entry, so either dispatch color serves.
  always_comb begin
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      top_lq_setter_color[entry] = sq_top_check_color[0].color;
      if (rchk_mdp_store_set[1] && (rchk_lq_setter[entry].mdp_index == rchk_mdp_store_index[1])) begin
        top_lq_setter_color[entry] = sq_top_check_color[1].color;
      end
    end
  end

  // Mark loads to lines that are evicted or invalidated by a snoop
  assign dc_rchk_line_event = '{valid: dc_top_line_gone_valid, line_addr: dc_top_line_gone};

  // Register core outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatch_ready_q <= 1'b0;
      lq_tail_q <= '0;
      sq_tail_q <= '0;
      retire_status_q <= '0;
    end else begin
      dispatch_ready_q <= dispatch_ready_d;
      lq_tail_q <= lq_top_tail;
      sq_tail_q <= sq_top_tail;
      retire_status_q <= lq_top_status;
      // Hide a replay named while a flush arrives or is applied, because the queue state behind
      // the status still holds the discarded loads in both cycles
      if (core_lsu_flush_valid_i || flush_valid_q) begin
        retire_status_q.replay_valid <= 1'b0;
      end
    end
  end

  assign lsu_core_dispatch_ready_o = dispatch_ready_q;
  assign lsu_core_lq_tail_o = lq_tail_q;
  assign lsu_core_sq_tail_o = sq_tail_q;
  assign lsu_core_retire_status_o = retire_status_q;
  assign lsu_core_wb_valid_o = agu_top_wb_valid;
  assign lsu_core_wb_o = agu_top_wb;

  // Control and status registers
  rdl_top_csr u_csr (
      .clk_i,
      .rst_ni,
      .core_csr_valid_i(csr_valid_q),
      .core_csr_i('{write: csr_q.write, addr: csr_q.addr, wdata: XLEN'(csr_q.wdata)}),
      .csr_core_valid_o(lsu_core_csr_valid_o),
      .csr_core_o(lsu_core_csr_o),
      .csr_mdp_mode_o(csr_mdp_mode),
      .csr_mdp_window_o(csr_mdp_window),
      .csr_mdp_threshold_o(csr_mdp_threshold),
      .csr_mdp_clear_o(csr_mdp_clear),
      .mdp_csr_busy_i(mdp_top_busy),
      .csr_tlb_pmp_cfg_o(csr_tlb_pmp_cfg),
      .csr_tlb_pmp_addr_o(csr_tlb_pmp_addr)
  );

  // Memory dependence predictor
  rdl_mdp u_mdp (
      .clk_i,
      .rst_ni,
      .top_mdp_read_valid_i(top_mdp_read_valid),
      .top_mdp_read_i(top_mdp_read),
      .mdp_top_dispatch_ready_o(mdp_top_dispatch_ready),
      .mdp_top_result_valid_o(mdp_top_result_valid),
      .mdp_top_result_o(mdp_top_result),
      .top_mdp_flush_valid_i(flush_valid_q),
      .top_mdp_flush_i(flush_q),
      .csr_mdp_mode_i(csr_mdp_mode),
      .csr_mdp_window_i(csr_mdp_window),
      .csr_mdp_threshold_i(csr_mdp_threshold),
      .csr_mdp_clear_i(csr_mdp_clear),
      .mdp_top_busy_o(mdp_top_busy),
      .mdp_top_global_color_o(mdp_top_global_color),
      .mdp_top_color_enable_o(mdp_top_color_enable),
      .top_mdp_idle_slots_i(agu_mdp_idle_slots_ag),
      .top_mdp_success_valid_i(top_mdp_success_valid),
      .top_mdp_success_i(top_mdp_success),
      .top_mdp_collision_valid_i(top_mdp_collision_valid),
      .top_mdp_collision_i(top_mdp_collision),
      .mdp_top_collision_ready_o(mdp_top_collision_ready),
      .mdp_top_deferred_count_o(),
      .mdp_top_update_count_o(),
      .mdp_top_drop_count_o()
  );

  // Retire-time violation check
  rdl_rchk u_rchk (
      .clk_i,
      .rst_ni,
      .sq_rchk_stage_valid_i(sq_rchk_stage_valid),
      .sq_rchk_stage_i(sq_rchk_stage),
      .sq_rchk_stage_lanes_i(sq_rchk_stage_lanes),
      .sq_rchk_check_valid_i(sq_rchk_check_valid),
      .lq_rchk_load_i(lq_rchk_load),
      .lq_rchk_load_lanes_i(lq_rchk_load_lanes),
      .rchk_lq_set_o(rchk_lq_set),
      .rchk_lq_clear_o(rchk_lq_clear),
      .rchk_lq_setter_o(rchk_lq_setter),
      .rchk_mdp_store_set_o(rchk_mdp_store_set),
      .rchk_mdp_store_index_o(rchk_mdp_store_index),
      .dc_rchk_line_event_i(dc_rchk_line_event),
      .rchk_lq_mark_o(rchk_lq_mark),
      .agu_rchk_line_valid_i(agu_rchk_line_valid),
      .agu_rchk_line_i(agu_rchk_line),
      .rchk_agu_line_mark_o(rchk_agu_line_mark),
      .lq_rchk_exception_i(lq_rchk_exception),
      .lq_rchk_marked_i(lq_rchk_marked),
      .lq_rchk_oldest_i(lq_rchk_oldest),
      .rchk_lq_replay_o(rchk_lq_replay)
  );

  // Predictor updates at retire
  rdl_top_train u_train (
      .clk_i,
      .rst_ni,
      .top_lq_retire_valid_i(top_lq_retire_valid),
      .lq_top_retire_train_i(lq_top_retire_train),
      .sq_top_leave_valid_i(sq_top_leave_valid),
      .sq_top_leave_train_i(sq_top_leave_train),
      .lq_top_collision_i(lq_top_collision),
      .top_flush_valid_i(flush_valid_q),
      .csr_mdp_mode_i(csr_mdp_mode),
      .mdp_top_global_color_i(mdp_top_global_color),
      .top_mdp_success_valid_o(top_mdp_success_valid),
      .top_mdp_success_o(top_mdp_success),
      .top_mdp_collision_valid_o(top_mdp_collision_valid),
      .top_mdp_collision_o(top_mdp_collision),
      .mdp_top_collision_ready_i(mdp_top_collision_ready)
  );

  // Walker port buffers
  rdl_fifo #(
      .T(walk_req_t),
      .DEPTH(2)
  ) u_walk_req_buffer (
      .clk_i,
      .rst_ni,
      .push_valid_i(tlb_top_walk_req_valid),
      .push_data_i (tlb_top_walk_req),
      .push_ready_o(top_tlb_walk_req_ready),
      .pop_valid_o (lsu_ptw_req_valid_o),
      .pop_data_o  (lsu_ptw_req_o),
      .pop_ready_i (ptw_lsu_req_ready_i)
  );

  // Request port register and skid
  // A skid entry keeps no data. A PutM beat is read again from its victim entry when it moves
  // to the port register, and the entry holds its line until the PutAck, which the L2 sends
  // only after it has taken both beats. A Get carries no data.
  logic port_active_q;
  logic req_head_valid_q;
  cluster_req_t req_head_q;
  logic req_skid_valid_q;
  req_header_t req_skid_q;
  logic req_push;
  logic req_pop;
  logic req_push_to_head;
  logic req_push_to_skid;
  logic req_skid_to_head;
  logic [VICTIM_ID_WIDTH-1:0] req_skid_victim;
  logic [BEAT_WIDTH-1:0] req_skid_data;

  assign top_coh_req_ready = port_active_q && !req_skid_valid_q;
  assign req_push = coh_top_req_valid && top_coh_req_ready;
  assign req_pop = req_head_valid_q && l2_lsu_req_ready_i;
  assign req_skid_to_head = req_pop && req_skid_valid_q;
  assign req_push_to_head = req_push && (!req_head_valid_q || req_pop);
  assign req_push_to_skid = req_push && req_head_valid_q && !req_pop;

  assign req_skid_victim = VICTIM_ID_WIDTH'(req_skid_q.txn_id - txn_id_t'(TXN_VICTIM_BASE));
  assign req_skid_data = (req_skid_q.op != REQ_PUT_M) ? '0 :
      mshr_top_victim_data[req_skid_victim][req_skid_q.beat*BEAT_WIDTH+:BEAT_WIDTH];

  // Hold ready low in reset and in the first cycle after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_active_q <= 1'b0;
    end else begin
      port_active_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_head_valid_q <= 1'b0;
      req_skid_valid_q <= 1'b0;
    end else begin
      req_head_valid_q <= req_skid_valid_q || req_push || (req_head_valid_q && !req_pop);
      req_skid_valid_q <= req_head_valid_q && !req_pop && (req_skid_valid_q || req_push);
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_skid_to_head) begin
      req_head_q <= '{
          op: req_skid_q.op,
          holds_shared: req_skid_q.holds_shared,
          txn_id: req_skid_q.txn_id,
          line_addr: req_skid_q.line_addr,
          beat: req_skid_q.beat,
          data: req_skid_data
      };
    end else if (req_push_to_head) begin
      req_head_q <= coh_top_req;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_push_to_skid) begin
      req_skid_q <= '{
          op: coh_top_req.op,
          holds_shared: coh_top_req.holds_shared,
          txn_id: coh_top_req.txn_id,
          line_addr: coh_top_req.line_addr,
          beat: coh_top_req.beat
      };
    end
  end

  assign lsu_l2_req_valid_o = req_head_valid_q;
  assign lsu_l2_req_o = req_head_q;

  // Response port buffer

  rdl_fifo #(
      .T(cluster_resp_t),
      .DEPTH(2)
  ) u_resp_buffer (
      .clk_i,
      .rst_ni,
      .push_valid_i(l2_lsu_resp_valid_i),
      .push_data_i (l2_lsu_resp_i),
      .push_ready_o(lsu_l2_resp_ready_o),
      .pop_valid_o (top_coh_resp_valid),
      .pop_data_o  (top_coh_resp),
      .pop_ready_i (coh_top_resp_ready)
  );

  // Snoop port buffer
  rdl_fifo #(
      .T(cluster_snoop_t),
      .DEPTH(2)
  ) u_snoop_buffer (
      .clk_i,
      .rst_ni,
      .push_valid_i(l2_lsu_snoop_valid_i),
      .push_data_i (l2_lsu_snoop_i),
      .push_ready_o(lsu_l2_snoop_ready_o),
      .pop_valid_o (top_coh_snoop_valid),
      .pop_data_o  (top_coh_snoop),
      .pop_ready_i (coh_top_snoop_ready)
  );

  // Snoop response port buffer
  sresp_header_t sresp_push;
  sresp_header_t sresp_head;
  logic sresp_pop;
  logic sresp_with_data;

  assign sresp_push = '{
          op: coh_top_sresp.op,
          txn_id: coh_top_sresp.txn_id,
          line_addr: coh_top_sresp.line_addr,
          beat: coh_top_sresp.beat
      };

  rdl_fifo #(
      .T(sresp_header_t),
      .DEPTH(2)
  ) u_sresp_buffer (
      .clk_i,
      .rst_ni,
      .push_valid_i(coh_top_sresp_valid),
      .push_data_i (sresp_push),
      .push_ready_o(top_coh_sresp_ready),
      .pop_valid_o (lsu_l2_sresp_valid_o),
      .pop_data_o  (sresp_head),
      .pop_ready_i (l2_lsu_sresp_ready_i)
  );

  assign sresp_pop = lsu_l2_sresp_valid_o && l2_lsu_sresp_ready_i;
  assign sresp_with_data = (sresp_head.op == SRESP_SNOOP_ACK_DATA);
  assign top_coh_sresp_data_done = sresp_pop && sresp_with_data && sresp_head.beat;

  assign lsu_l2_sresp_o = '{
          op: sresp_head.op,
          txn_id: sresp_head.txn_id,
          line_addr: sresp_head.line_addr,
          beat: sresp_head.beat,
          data: sresp_with_data ? coh_top_sresp_data[sresp_head.beat*BEAT_WIDTH+:BEAT_WIDTH] : '0
      };

  // Load queue
  rdl_lq u_lq (
      .clk_i,
      .rst_ni,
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
      .top_lq_color_valid_i(top_lq_color_valid),
      .top_lq_color_index_i(top_lq_color_index),
      .top_lq_color_i(top_lq_color),
      .mdp_lq_color_enable_i(mdp_top_color_enable),
      .mdp_lq_global_color_i(mdp_top_global_color),
      .lq_agu_color_ag_o(lq_agu_color_ag),
      .lq_agu_color_held_ag_o(lq_agu_color_held_ag),
      .sq_lq_oldest_unknown_valid_i(sq_lq_oldest_unknown_valid),
      .sq_lq_oldest_unknown_i(sq_lq_oldest_unknown),
      .sq_lq_check_ptr_i(sq_lq_check_ptr),
      .sq_lq_data_valid_i(sq_lq_data_valid),
      .sq_lq_head_i(sq_lq_head),
      .sb_lq_valid_i(sb_lq_valid),
      .mshr_lq_busy_i(mshr_busy),
      .tlb_lq_walk_busy_i(tlb_lq_walk_busy),
      .top_lq_retire_valid_i(top_lq_retire_valid),
      .top_lq_retire_index_i(top_lq_retire_index),
      .top_lq_flush_valid_i(flush_valid_q),
      .top_lq_flush_index_i(flush_q.lq_index),
      .lq_rchk_load_o(lq_rchk_load),
      .lq_rchk_load_lanes_o(lq_rchk_load_lanes),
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
      .top_lq_commit_index_i(top_lq_commit_index),
      .lq_top_commit_info_o(lq_top_commit_info),
      .lq_top_commit_addr_o(lq_top_commit_addr)
  );

  // Store queue
  rdl_sq u_sq (
      .clk_i,
      .rst_ni,
      .top_sq_alloc_valid_i(top_sq_alloc_valid),
      .top_sq_alloc_info_i(top_sq_alloc_info),
      .sq_top_tail_o(sq_top_tail),
      .sq_top_free_count_o(sq_top_free_count),
      .agu_sq_info_index_ag_i(agu_sq_info_index_ag),
      .sq_agu_info_ag_o(sq_agu_info_ag),
      .sq_agu_issue_valid_ag_o(sq_agu_issue_valid_ag),
      .sq_agu_issue_ag_o(sq_agu_issue_ag),
      .agu_sq_issue_grant_ag_i(agu_sq_issue_grant_ag),
      .agu_sq_park_valid_ag_i(agu_sq_park_valid_ag),
      .agu_sq_park_ag_i(agu_sq_park_ag),
      .top_sq_color_valid_i(top_sq_color_valid),
      .top_sq_color_index_i(top_sq_color_index),
      .top_sq_color_i(top_sq_color),
      .sq_top_check_color_o(sq_top_check_color),
      .top_sq_data_valid_i(data_valid_q),
      .top_sq_data_i(data_q),
      .agu_sq_result_valid_wb_i(agu_sq_result_valid_wb),
      .agu_sq_result_wb_i(agu_sq_result_wb),
      .agu_sq_fwd_valid_tag_i(agu_fwd_valid_tag),
      .agu_sq_fwd_tag_i(agu_fwd_tag),
      .sq_agu_fwd_data_o(sq_agu_fwd_data),
      .sq_lq_oldest_unknown_valid_o(sq_lq_oldest_unknown_valid),
      .sq_lq_oldest_unknown_o(sq_lq_oldest_unknown),
      .sq_lq_data_valid_o(sq_lq_data_valid),
      .sq_lq_head_o(sq_lq_head),
      .sq_lq_check_ptr_o(sq_lq_check_ptr),
      .sq_rchk_stage_valid_o(sq_rchk_stage_valid),
      .sq_rchk_stage_o(sq_rchk_stage),
      .sq_rchk_stage_lanes_o(sq_rchk_stage_lanes),
      .sq_rchk_check_valid_o(sq_rchk_check_valid),
      .rchk_sq_store_set_i(rchk_mdp_store_set),
      .sb_sq_atomic_check_valid_i(sb_sq_atomic_check_valid),
      .sb_sq_atomic_check_i(sb_sq_atomic_check),
      .sq_sb_atomic_check_ready_o(sq_sb_atomic_check_ready),
      .top_sq_retire_valid_i(top_sq_retire_valid),
      .top_sq_retire_index_i(top_sq_retire_index),
      .top_sq_flush_valid_i(flush_valid_q),
      .top_sq_flush_index_i(flush_q.sq_index),
      .sq_sb_commit_valid_o(sq_sb_commit_valid),
      .sq_sb_commit_o(sq_sb_commit),
      .sb_sq_commit_ready_i(sb_sq_commit_ready),
      .sq_top_leave_valid_o(sq_top_leave_valid),
      .sq_top_leave_train_o(sq_top_leave_train),
      .top_sq_commit_index_i(top_sq_commit_index),
      .sq_top_commit_data_o(sq_top_commit_data),
      .sq_agu_cross_free_o(sq_agu_cross_free),
      .sq_agu_retire_ptr_o(sq_agu_retire_ptr)
  );

  // Committed store buffer
  rdl_sb u_sb (
      .clk_i,
      .rst_ni,
      .sq_sb_commit_valid_i(sq_sb_commit_valid),
      .sq_sb_commit_i(sq_sb_commit),
      .sb_sq_commit_ready_o(sb_sq_commit_ready),
      .sb_agu_drain_valid_ag_o(sb_agu_drain_valid_ag),
      .sb_agu_drain_urgent_ag_o(sb_agu_drain_urgent_ag),
      .sb_agu_drain_ag_o(sb_agu_drain_ag),
      .agu_sb_drain_grant_ag_i(agu_sb_drain_grant_ag),
      .agu_sb_drain_result_valid_wb_i(agu_sb_drain_result_valid_wb),
      .agu_sb_drain_result_wb_i(agu_sb_drain_result_wb),
      .sb_dc_drain_data_o(sb_dc_drain_data),
      .sb_dc_drain_mask_o(sb_dc_drain_mask),
      .agu_sb_fwd_valid_tag_i(agu_fwd_valid_tag),
      .agu_sb_fwd_tag_i(agu_fwd_tag),
      .sb_agu_fwd_data_o(sb_agu_fwd_data),
      .mshr_sb_busy_i(mshr_busy),
      .sb_lq_valid_o(sb_lq_valid),
      .sb_top_empty_o(sb_top_empty),
      .top_sb_barrier_valid_i(top_sb_barrier_valid),
      .top_sb_barrier_i(top_sb_barrier),
      .sq_sb_head_i(sq_lq_head),
      .sb_lq_fence_active_o(sb_lq_fence_active),
      .dc_sb_drain_line_wb_i(dc_sb_drain_line_wb),
      .sb_coh_lr_valid_o(sb_coh_lr_valid),
      .sb_coh_lr_line_o(sb_coh_lr_line),
      .sb_coh_sc_valid_o(sb_coh_sc_valid),
      .coh_sb_resv_valid_i(coh_sb_resv_valid),
      .coh_sb_resv_line_i(coh_sb_resv_line),
      .sb_sq_atomic_check_valid_o(sb_sq_atomic_check_valid),
      .sb_sq_atomic_check_o(sb_sq_atomic_check),
      .sq_sb_atomic_check_ready_i(sq_sb_atomic_check_ready),
      .sb_tlb_sfence_valid_o(sb_tlb_sfence_valid),
      .sb_tlb_sfence_o(sb_tlb_sfence),
      .tlb_sb_sfence_done_i(tlb_sb_sfence_done),
      .sb_agu_wb_valid_o(sb_agu_wb_valid),
      .sb_agu_wb_o(sb_agu_wb),
      .agu_sb_wb_ready_i(agu_sb_wb_ready)
  );

  // Address pipes
  rdl_agu u_agu (
      .clk_i,
      .rst_ni,
      .top_agu_issue_valid_ag_i(addr_valid_q),
      .top_agu_issue_ag_i(addr_q),
      .top_agu_xlate_ctx_i(xlate_ctx_q),
      .top_agu_flush_valid_i(flush_valid_q),
      .top_agu_flush_i(flush_q),
      .agu_lq_info_index_ag_o(agu_lq_info_index_ag),
      .lq_agu_info_ag_i(lq_agu_info_ag),
      .lq_agu_issue_valid_ag_i(lq_agu_issue_valid_ag),
      .lq_agu_issue_ag_i(lq_agu_issue_ag),
      .agu_lq_issue_grant_ag_o(agu_lq_issue_grant_ag),
      .agu_lq_park_valid_ag_o(agu_lq_park_valid_ag),
      .agu_lq_park_ag_o(agu_lq_park_ag),
      .agu_lq_result_valid_wb_o(agu_lq_result_valid_wb),
      .agu_lq_result_wb_o(agu_lq_result_wb),
      .lq_agu_color_ag_i(lq_agu_color_ag),
      .lq_agu_color_held_ag_i(lq_agu_color_held_ag),
      .mdp_agu_color_enable_i(mdp_top_color_enable),
      .mdp_agu_global_color_i(mdp_top_global_color),
      .agu_mdp_idle_slots_ag_o(agu_mdp_idle_slots_ag),
      .agu_rchk_line_valid_o(agu_rchk_line_valid),
      .agu_rchk_line_o(agu_rchk_line),
      .rchk_agu_line_mark_i(rchk_agu_line_mark),
      .agu_sq_info_index_ag_o(agu_sq_info_index_ag),
      .sq_agu_info_ag_i(sq_agu_info_ag),
      .sq_agu_issue_valid_ag_i(sq_agu_issue_valid_ag),
      .sq_agu_issue_ag_i(sq_agu_issue_ag),
      .agu_sq_issue_grant_ag_o(agu_sq_issue_grant_ag),
      .agu_sq_park_valid_ag_o(agu_sq_park_valid_ag),
      .agu_sq_park_ag_o(agu_sq_park_ag),
      .agu_sq_result_valid_wb_o(agu_sq_result_valid_wb),
      .agu_sq_result_wb_o(agu_sq_result_wb),
      .sq_agu_oldest_unknown_valid_i(sq_lq_oldest_unknown_valid),
      .sq_agu_oldest_unknown_i(sq_lq_oldest_unknown),
      .sq_agu_cross_free_i(sq_agu_cross_free),
      .sq_agu_retire_ptr_i(sq_agu_retire_ptr),
      .agu_fwd_valid_tag_o(agu_fwd_valid_tag),
      .agu_fwd_tag_o(agu_fwd_tag),
      .sq_agu_fwd_data_i(sq_agu_fwd_data),
      .sb_agu_fwd_data_i(sb_agu_fwd_data),
      .sb_agu_drain_valid_ag_i(sb_agu_drain_valid_ag),
      .sb_agu_drain_urgent_ag_i(sb_agu_drain_urgent_ag),
      .sb_agu_drain_ag_i(sb_agu_drain_ag),
      .agu_sb_drain_grant_ag_o(agu_sb_drain_grant_ag),
      .agu_sb_drain_result_valid_wb_o(agu_sb_drain_result_valid_wb),
      .agu_sb_drain_result_wb_o(agu_sb_drain_result_wb),
      .agu_tlb_lookup_valid_ag_o(agu_tlb_lookup_valid_ag),
      .agu_tlb_lookup_addr_ag_o(agu_tlb_lookup_addr_ag),
      .agu_tlb_lookup_store_ag_o(agu_tlb_lookup_store_ag),
      .tlb_agu_paddr_tag_i(tlb_agu_paddr_tag),
      .tlb_agu_fault_tag_i(tlb_agu_fault_tag),
      .tlb_agu_miss_tag_i(tlb_agu_miss_tag),
      .tlb_agu_pmp_fault_data_i(tlb_agu_pmp_fault_data),
      .dc_agu_tag_block_ag_i(dc_agu_tag_block_ag),
      .agu_dc_tag_read_valid_ag_o(agu_dc_tag_read_valid_ag),
      .agu_dc_tag_read_set_ag_o(agu_dc_tag_read_set_ag),
      .agu_dc_lookup_tag_tag_o(agu_dc_lookup_tag_tag),
      .dc_agu_lookup_tag_i(dc_agu_lookup_tag),
      .agu_dc_bank_req_valid_tag_o(agu_dc_bank_req_valid_tag),
      .agu_dc_bank_req_tag_o(agu_dc_bank_req_tag),
      .dc_agu_bank_grant_tag_i(dc_agu_bank_grant_tag),
      .dc_agu_read_data_i(dc_agu_read_data),
      .agu_dc_drain_write_valid_wb_o(agu_dc_drain_write_valid_wb),
      .agu_dc_drain_write_wb_o(agu_dc_drain_write_wb),
      .agu_mshr_req_valid_data_o(agu_mshr_req_valid_data),
      .agu_mshr_req_data_o(agu_mshr_req_data),
      .mshr_agu_resp_data_i(mshr_agu_resp_data),
      .sb_agu_wb_valid_i(sb_agu_wb_valid),
      .sb_agu_wb_i(sb_agu_wb),
      .agu_sb_wb_ready_o(agu_sb_wb_ready),
      .agu_top_wb_valid_o(agu_top_wb_valid),
      .agu_top_wb_o(agu_top_wb)
  );

  // Translation
  rdl_tlb u_tlb (
      .clk_i,
      .rst_ni,
      .top_tlb_xlate_ctx_i(xlate_ctx_q),
      .agu_tlb_lookup_valid_ag_i(agu_tlb_lookup_valid_ag),
      .agu_tlb_lookup_addr_ag_i(agu_tlb_lookup_addr_ag),
      .agu_tlb_lookup_store_ag_i(agu_tlb_lookup_store_ag),
      .tlb_agu_paddr_tag_o(tlb_agu_paddr_tag),
      .tlb_agu_fault_tag_o(tlb_agu_fault_tag),
      .tlb_agu_miss_tag_o(tlb_agu_miss_tag),
      .tlb_agu_pmp_fault_data_o(tlb_agu_pmp_fault_data),
      .csr_tlb_pmp_cfg_i(csr_tlb_pmp_cfg),
      .csr_tlb_pmp_addr_i(csr_tlb_pmp_addr),
      .tlb_top_walk_req_valid_o(tlb_top_walk_req_valid),
      .tlb_top_walk_req_o(tlb_top_walk_req),
      .top_tlb_walk_req_ready_i(top_tlb_walk_req_ready),
      .top_tlb_walk_resp_valid_i(walk_resp_valid_q),
      .top_tlb_walk_resp_i(walk_resp_q),
      .tlb_lq_walk_busy_o(tlb_lq_walk_busy),
      .sb_tlb_sfence_valid_i(sb_tlb_sfence_valid),
      .sb_tlb_sfence_i(sb_tlb_sfence),
      .tlb_sb_sfence_done_o(tlb_sb_sfence_done)
  );

  // Cache arrays
  rdl_dc u_dc (
      .clk_i,
      .rst_ni,
      .dc_agu_tag_block_ag_o(dc_agu_tag_block_ag),
      .agu_dc_tag_read_valid_ag_i(agu_dc_tag_read_valid_ag),
      .agu_dc_tag_read_set_ag_i(agu_dc_tag_read_set_ag),
      .agu_dc_lookup_tag_tag_i(agu_dc_lookup_tag_tag),
      .dc_agu_lookup_tag_o(dc_agu_lookup_tag),
      .agu_dc_bank_req_valid_tag_i(agu_dc_bank_req_valid_tag),
      .agu_dc_bank_req_tag_i(agu_dc_bank_req_tag),
      .dc_agu_bank_grant_tag_o(dc_agu_bank_grant_tag),
      .dc_agu_read_data_o(dc_agu_read_data),
      .agu_dc_drain_write_valid_wb_i(agu_dc_drain_write_valid_wb),
      .agu_dc_drain_write_wb_i(agu_dc_drain_write_wb),
      .sb_dc_drain_data_i(sb_dc_drain_data),
      .sb_dc_drain_mask_i(sb_dc_drain_mask),
      .dc_sb_drain_line_wb_o(dc_sb_drain_line_wb),
      .mshr_dc_victim_set_i(mshr_dc_victim_set),
      .mshr_dc_victim_exclude_i(mshr_dc_victim_exclude),
      .dc_mshr_victim_valid_o(dc_mshr_victim_valid),
      .dc_mshr_victim_way_o(dc_mshr_victim_way),
      .dc_mshr_victim_state_o(dc_mshr_victim_state),
      .mshr_dc_line_valid_i(mshr_dc_line_valid),
      .mshr_dc_line_i(mshr_dc_line),
      .dc_mshr_line_ready_o(dc_mshr_line_ready),
      .dc_mshr_line_resp_valid_o(dc_mshr_line_resp_valid),
      .dc_mshr_line_resp_o(dc_mshr_line_resp),
      .dc_mshr_line_done_o(dc_mshr_line_done),
      .coh_dc_snoop_valid_i(coh_dc_snoop_valid),
      .coh_dc_snoop_i(coh_dc_snoop),
      .dc_coh_snoop_accept_o(dc_coh_snoop_accept),
      .dc_coh_snoop_pinned_o(dc_coh_snoop_pinned),
      .dc_coh_snoop_result_valid_o(dc_coh_snoop_result_valid),
      .dc_coh_snoop_state_o(dc_coh_snoop_state),
      .dc_coh_snoop_data_o(dc_coh_snoop_data),
      .dc_top_line_gone_valid_o(dc_top_line_gone_valid),
      .dc_top_line_gone_o(dc_top_line_gone),
      .dc_mshr_snoop_inv_valid_o(dc_mshr_snoop_inv_valid),
      .dc_mshr_snoop_inv_line_o(dc_mshr_snoop_inv_line)
  );

  // Misses
  rdl_mshr u_mshr (
      .clk_i,
      .rst_ni,
      .agu_mshr_req_valid_data_i(agu_mshr_req_valid_data),
      .agu_mshr_req_data_i(agu_mshr_req_data),
      .mshr_agu_resp_data_o(mshr_agu_resp_data),
      .mshr_busy_o(mshr_busy),
      .mshr_dc_victim_set_o(mshr_dc_victim_set),
      .mshr_dc_victim_exclude_o(mshr_dc_victim_exclude),
      .dc_mshr_victim_valid_i(dc_mshr_victim_valid),
      .dc_mshr_victim_way_i(dc_mshr_victim_way),
      .dc_mshr_victim_state_i(dc_mshr_victim_state),
      .mshr_dc_line_valid_o(mshr_dc_line_valid),
      .mshr_dc_line_o(mshr_dc_line),
      .dc_mshr_line_ready_i(dc_mshr_line_ready),
      .dc_mshr_line_resp_valid_i(dc_mshr_line_resp_valid),
      .dc_mshr_line_resp_i(dc_mshr_line_resp),
      .dc_mshr_line_done_i(dc_mshr_line_done),
      .mshr_coh_req_valid_o(mshr_coh_req_valid),
      .mshr_coh_req_o(mshr_coh_req),
      .coh_mshr_req_ready_i(coh_mshr_req_ready),
      .coh_mshr_resp_valid_i(coh_mshr_resp_valid),
      .coh_mshr_resp_i(coh_mshr_resp),
      .mshr_coh_resp_ready_o(mshr_coh_resp_ready),
      .mshr_coh_grant_ack_valid_o(mshr_coh_grant_ack_valid),
      .mshr_coh_grant_ack_o(mshr_coh_grant_ack),
      .coh_mshr_grant_ack_ready_i(coh_mshr_grant_ack_ready),
      .dc_mshr_snoop_inv_valid_i(dc_mshr_snoop_inv_valid),
      .dc_mshr_snoop_inv_line_i(dc_mshr_snoop_inv_line),
      .coh_mshr_snoop_line_i(coh_mshr_snoop_line),
      .mshr_coh_victim_hit_o(mshr_coh_victim_hit),
      .mshr_top_victim_data_o(mshr_top_victim_data)
  );

  // Coherence agent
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
      .top_coh_req_ready_i(top_coh_req_ready),
      .top_coh_resp_valid_i(top_coh_resp_valid),
      .top_coh_resp_i(top_coh_resp),
      .coh_top_resp_ready_o(coh_top_resp_ready),
      .top_coh_snoop_valid_i(top_coh_snoop_valid),
      .top_coh_snoop_i(top_coh_snoop),
      .coh_top_snoop_ready_o(coh_top_snoop_ready),
      .coh_top_sresp_valid_o(coh_top_sresp_valid),
      .coh_top_sresp_o(coh_top_sresp),
      .top_coh_sresp_ready_i(top_coh_sresp_ready),
      .coh_top_sresp_data_o(coh_top_sresp_data),
      .top_coh_sresp_data_done_i(top_coh_sresp_data_done)
  );

endmodule
