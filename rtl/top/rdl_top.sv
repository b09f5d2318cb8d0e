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

  // Registered core inputs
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
  csr_req_t csr_q;
  logic walk_resp_valid_q;
  walk_resp_t walk_resp_q;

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
  logic [PIPE_COUNT-1:0] agu_lq_held_valid_wb;
  lq_ptr_t [PIPE_COUNT-1:0] agu_lq_part_index_data;
  logic [PIPE_COUNT-1:0] lq_agu_part_data;
  data_t [PIPE_COUNT-1:0] lq_agu_part_lanes_data;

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
  logic [SIDE_INDEX_WIDTH:0] lq_agu_cross_free;
  logic lq_agu_oldest_load_valid;
  lq_ptr_t lq_agu_oldest_load;
  logic [SQ_DEPTH-1:0] sq_lq_data_valid;
  sq_ptr_t sq_lq_head;

  logic [PIPE_COUNT-1:0] agu_fwd_valid_tag;
  fwd_req_t [PIPE_COUNT-1:0] agu_fwd_tag;
  fwd_resp_t [PIPE_COUNT-1:0] sq_agu_fwd_data;
  fwd_resp_t [PIPE_COUNT-1:0] sb_agu_fwd_data;

  logic sq_sb_commit_valid;
  sb_commit_t sq_sb_commit;
  store_way_t [PIPE_COUNT-1:0] agu_sq_way_wb;
  store_way_t agu_sb_drain_way_wb;
  dc_way_drop_t dc_way_drop;
  dc_way_drop_t sb_dc_head_way;
  logic sb_dc_drain_start_valid;
  dc_drain_start_t sb_dc_drain_start;
  logic dc_sb_drain_start_ready;
  line_data_t sb_dc_drain_next_data;
  logic dc_sb_drain_done;
  logic sb_sq_commit_ready;
  logic sb_agu_drain_valid_ag;
  logic sb_agu_drain_urgent_ag;
  sb_drain_req_t sb_agu_drain_ag;
  logic agu_sb_drain_grant_ag;
  logic agu_sb_drain_result_valid_wb;
  sb_drain_result_t agu_sb_drain_result_wb;
  sb_index_t sb_agu_drain_head;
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
  logic lq_agu_load_barrier_valid;
  lq_ptr_t lq_agu_load_barrier;
  logic lq_agu_sfence_valid;
  lq_ptr_t lq_agu_sfence_lq;
  sq_ptr_t lq_agu_sfence_sq;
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
  logic [PIPE_COUNT-1:0] agu_tlb_lookup_physical_ag;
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
  logic [PIPE_COUNT-1:0][BANK_COUNT-1:0] agu_dc_bank_hint_tag;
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
  logic coh_top_snoop_inv;
  logic coh_top_sresp_valid;
  cluster_sresp_t coh_top_sresp;
  logic top_coh_sresp_ready;

  logic coh_dc_snoop_valid;
  cluster_snoop_t coh_dc_snoop;
  logic dc_coh_snoop_accept;
  logic dc_coh_snoop_pinned;
  logic dc_coh_snoop_result_valid;
  mesi_e dc_coh_snoop_state;
  line_data_t dc_coh_snoop_data;
  logic [BEAT_COUNT-1:0] coh_dc_snoop_data_wait;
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
  logic top_load_pipe_enable;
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
  logic top_lq_collision_take;
  mdp_index_t lq_top_collision_load_index;
  sq_ptr_t sq_lq_check_ptr;

  logic [STAGE_COUNT-1:0] sq_rchk_stage_valid;
  rchk_store_t [STAGE_COUNT-1:0] sq_rchk_stage;
  data_t [STAGE_COUNT-1:0] sq_rchk_stage_lanes;
  logic [STAGE_COUNT-1:0] sq_rchk_check_valid;
  rchk_load_t [LQ_DEPTH-1:0] lq_rchk_load;
  data_t [LQ_DEPTH-1:0] lq_rchk_load_lanes;
  ppn_t [SIDE_TABLE_DEPTH-1:0] lq_rchk_side_ppn;
  byte_mask_t [LQ_DEPTH-1:0] rchk_lq_set;
  byte_mask_t [LQ_DEPTH-1:0] rchk_lq_clear;
  rchk_setter_t [LQ_DEPTH-1:0] rchk_lq_setter;
  color_t [LQ_DEPTH-1:0] top_lq_setter_color;
  logic [STAGE_COUNT-1:0] rchk_mdp_store_set;
  mdp_index_t [STAGE_COUNT-1:0] rchk_mdp_store_index;
  rchk_line_event_t dc_rchk_line_event;
  logic [LQ_DEPTH-1:0] rchk_lq_mark;
  logic [PIPE_COUNT-1:0][MARK_STAGE_COUNT-1:0] agu_rchk_line_valid;
  line_addr_t [PIPE_COUNT-1:0][MARK_STAGE_COUNT-1:0] agu_rchk_line;
  logic [PIPE_COUNT-1:0][MARK_STAGE_COUNT-1:0] rchk_agu_line_mark;
  byte_mask_t [LQ_DEPTH-1:0] lq_rchk_exception;
  logic [LQ_DEPTH-1:0] lq_rchk_marked;
  logic [LQ_DEPTH-1:0] lq_rchk_oldest;
  logic [LQ_DEPTH-1:0] rchk_lq_replay;

  // Core port registers and dispatch
  rdl_top_core u_core (
      .clk_i,
      .rst_ni,
      .core_lsu_dispatch_valid_i,
      .core_lsu_dispatch_op_i,
      .lsu_core_dispatch_ready_o,
      .lsu_core_lq_tail_o,
      .lsu_core_sq_tail_o,
      .core_lsu_addr_valid_i,
      .core_lsu_addr_i,
      .core_lsu_data_valid_i,
      .core_lsu_data_i,
      .lsu_core_wb_valid_o,
      .lsu_core_wb_o,
      .core_lsu_retire_valid_i,
      .core_lsu_retire_i,
      .core_lsu_flush_valid_i,
      .core_lsu_flush_i,
      .core_lsu_xlate_ctx_i,
      .core_lsu_csr_valid_i,
      .core_lsu_csr_i,
      .ptw_lsu_resp_valid_i,
      .ptw_lsu_resp_i,
      .top_addr_valid_o(addr_valid_q),
      .top_addr_o(addr_q),
      .top_data_valid_o(data_valid_q),
      .top_data_o(data_q),
      .top_retire_valid_o(retire_valid_q),
      .top_retire_o(retire_q),
      .top_flush_valid_o(flush_valid_q),
      .top_flush_o(flush_q),
      .top_xlate_ctx_o(xlate_ctx_q),
      .top_csr_valid_o(csr_valid_q),
      .top_csr_o(csr_q),
      .top_walk_resp_valid_o(walk_resp_valid_q),
      .top_walk_resp_o(walk_resp_q),
      .lq_top_tail_i(lq_top_tail),
      .lq_top_free_count_i(lq_top_free_count),
      .sq_top_tail_i(sq_top_tail),
      .sq_top_free_count_i(sq_top_free_count),
      .top_core_commit_valid_i(top_sb_barrier_valid),
      .top_core_commit_holds_sq_i(top_sb_barrier.opcode.op != MEM_FENCE),
      .sb_core_wb_done_i(sb_agu_wb_valid && agu_sb_wb_ready),
      .top_lq_alloc_valid_o(top_lq_alloc_valid),
      .top_lq_alloc_info_o(top_lq_alloc_info),
      .top_sq_alloc_valid_o(top_sq_alloc_valid),
      .top_sq_alloc_info_o(top_sq_alloc_info),
      .top_mdp_read_valid_o(top_mdp_read_valid),
      .top_mdp_read_o(top_mdp_read),
      .mdp_top_dispatch_ready_i(mdp_top_dispatch_ready),
      .mdp_top_busy_i(mdp_top_busy),
      .agu_top_wb_valid_i(agu_top_wb_valid),
      .agu_top_wb_i(agu_top_wb)
  );

  // Retire fan-out and load retire status
  rdl_top_retire u_retire (
      .clk_i,
      .rst_ni,
      .top_retire_valid_i(retire_valid_q),
      .top_retire_i(retire_q),
      .core_lsu_flush_valid_i,
      .top_flush_valid_i(flush_valid_q),
      .top_lq_retire_valid_o(top_lq_retire_valid),
      .top_lq_retire_index_o(top_lq_retire_index),
      .top_sq_retire_valid_o(top_sq_retire_valid),
      .top_sq_retire_index_o(top_sq_retire_index),
      .mdp_top_result_valid_i(mdp_top_result_valid),
      .mdp_top_result_i(mdp_top_result),
      .top_lq_color_valid_o(top_lq_color_valid),
      .top_lq_color_index_o(top_lq_color_index),
      .top_lq_color_o(top_lq_color),
      .top_sq_color_valid_o(top_sq_color_valid),
      .top_sq_color_index_o(top_sq_color_index),
      .top_sq_color_o(top_sq_color),
      .top_lq_commit_index_o(top_lq_commit_index),
      .lq_top_commit_info_i(lq_top_commit_info),
      .lq_top_commit_addr_i(lq_top_commit_addr),
      .top_sq_commit_index_o(top_sq_commit_index),
      .sq_top_commit_data_i(sq_top_commit_data),
      .top_sb_barrier_valid_o(top_sb_barrier_valid),
      .top_sb_barrier_o(top_sb_barrier),
      .sq_top_check_color_i(sq_top_check_color),
      .rchk_lq_setter_i(rchk_lq_setter),
      .rchk_mdp_store_set_i(rchk_mdp_store_set),
      .rchk_mdp_store_index_i(rchk_mdp_store_index),
      .top_lq_setter_color_o(top_lq_setter_color),
      .dc_top_line_gone_valid_i(dc_top_line_gone_valid),
      .dc_top_line_gone_i(dc_top_line_gone),
      .dc_rchk_line_event_o(dc_rchk_line_event),
      .lq_top_status_i(lq_top_status),
      .lsu_core_retire_status_o
  );

  // Cluster and walker port buffers
  rdl_top_cluster u_cluster (
      .clk_i,
      .rst_ni,
      .tlb_top_walk_req_valid_i(tlb_top_walk_req_valid),
      .tlb_top_walk_req_i(tlb_top_walk_req),
      .top_tlb_walk_req_ready_o(top_tlb_walk_req_ready),
      .lsu_ptw_req_valid_o,
      .lsu_ptw_req_o,
      .ptw_lsu_req_ready_i,
      .coh_top_req_valid_i(coh_top_req_valid),
      .coh_top_req_i(coh_top_req),
      .top_coh_req_ready_o(top_coh_req_ready),
      .mshr_top_victim_data_i(mshr_top_victim_data),
      .lsu_l2_req_valid_o,
      .lsu_l2_req_o,
      .l2_lsu_req_ready_i,
      .l2_lsu_resp_valid_i,
      .l2_lsu_resp_i,
      .lsu_l2_resp_ready_o,
      .top_coh_resp_valid_o(top_coh_resp_valid),
      .top_coh_resp_o(top_coh_resp),
      .coh_top_resp_ready_i(coh_top_resp_ready),
      .l2_lsu_snoop_valid_i,
      .l2_lsu_snoop_i,
      .lsu_l2_snoop_ready_o,
      .top_coh_snoop_valid_o(top_coh_snoop_valid),
      .top_coh_snoop_o(top_coh_snoop),
      .coh_top_snoop_ready_i(coh_top_snoop_ready),
      .coh_top_snoop_inv_i(coh_top_snoop_inv),
      .coh_top_sresp_valid_i(coh_top_sresp_valid),
      .coh_top_sresp_i(coh_top_sresp),
      .top_coh_sresp_ready_o(top_coh_sresp_ready),
      .lsu_l2_sresp_valid_o,
      .lsu_l2_sresp_o,
      .l2_lsu_sresp_ready_i
  );

  // Control and status registers
  rdl_top_csr u_csr (
      .clk_i,
      .rst_ni,
      .core_csr_valid_i(csr_valid_q),
      .core_csr_i(csr_q),
      .csr_core_valid_o(lsu_core_csr_valid_o),
      .csr_core_o(lsu_core_csr_o),
      .csr_mdp_mode_o(csr_mdp_mode),
      .csr_mdp_window_o(csr_mdp_window),
      .csr_mdp_threshold_o(csr_mdp_threshold),
      .csr_mdp_clear_o(csr_mdp_clear),
      .mdp_csr_busy_i(mdp_top_busy),
      .csr_top_load_pipe_enable_o(top_load_pipe_enable),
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
      .lq_rchk_side_ppn_i(lq_rchk_side_ppn),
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
      .top_lq_collision_take_o(top_lq_collision_take),
      .lq_top_collision_load_index_i(lq_top_collision_load_index),
      .top_flush_valid_i(flush_valid_q),
      .csr_mdp_mode_i(csr_mdp_mode),
      .mdp_top_global_color_i(mdp_top_global_color),
      .top_mdp_success_valid_o(top_mdp_success_valid),
      .top_mdp_success_o(top_mdp_success),
      .top_mdp_collision_valid_o(top_mdp_collision_valid),
      .top_mdp_collision_o(top_mdp_collision),
      .mdp_top_collision_ready_i(mdp_top_collision_ready)
  );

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
      .agu_lq_held_valid_wb_i(agu_lq_held_valid_wb),
      .agu_lq_part_index_data_i(agu_lq_part_index_data),
      .lq_agu_part_data_o(lq_agu_part_data),
      .lq_agu_part_lanes_data_o(lq_agu_part_lanes_data),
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
      .sb_lq_fence_active_i(sb_lq_fence_active),
      .sb_lq_wb_done_i(sb_agu_wb_valid && agu_sb_wb_ready),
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
      .top_lq_flush_valid_i(flush_valid_q),
      .top_lq_flush_index_i(flush_q.lq_index),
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
      .agu_sq_way_wb_i(agu_sq_way_wb),
      .dc_way_drop_i(dc_way_drop),
      .tlb_sq_walk_busy_i(tlb_lq_walk_busy),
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
      .agu_sb_drain_way_wb_i(agu_sb_drain_way_wb),
      .sb_agu_drain_head_o(sb_agu_drain_head),
      .sb_dc_drain_data_o(sb_dc_drain_data),
      .sb_dc_drain_mask_o(sb_dc_drain_mask),
      .sb_dc_drain_start_valid_o(sb_dc_drain_start_valid),
      .sb_dc_drain_start_o(sb_dc_drain_start),
      .dc_sb_drain_start_ready_i(dc_sb_drain_start_ready),
      .sb_dc_drain_next_data_o(sb_dc_drain_next_data),
      .dc_sb_drain_done_i(dc_sb_drain_done),
      .agu_sb_fwd_valid_tag_i(agu_fwd_valid_tag),
      .agu_sb_fwd_tag_i(agu_fwd_tag),
      .sb_agu_fwd_data_o(sb_agu_fwd_data),
      .mshr_sb_busy_i(mshr_busy),
      .dc_way_drop_i(dc_way_drop),
      .sb_dc_head_way_o(sb_dc_head_way),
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
      .top_agu_load_pipe_enable_i(top_load_pipe_enable),
      .agu_lq_info_index_ag_o(agu_lq_info_index_ag),
      .lq_agu_info_ag_i(lq_agu_info_ag),
      .lq_agu_issue_valid_ag_i(lq_agu_issue_valid_ag),
      .lq_agu_issue_ag_i(lq_agu_issue_ag),
      .agu_lq_issue_grant_ag_o(agu_lq_issue_grant_ag),
      .agu_lq_park_valid_ag_o(agu_lq_park_valid_ag),
      .agu_lq_park_ag_o(agu_lq_park_ag),
      .agu_lq_result_valid_wb_o(agu_lq_result_valid_wb),
      .agu_lq_result_wb_o(agu_lq_result_wb),
      .agu_lq_held_valid_wb_o(agu_lq_held_valid_wb),
      .agu_lq_part_index_data_o(agu_lq_part_index_data),
      .lq_agu_part_data_i(lq_agu_part_data),
      .lq_agu_part_lanes_data_i(lq_agu_part_lanes_data),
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
      .agu_sq_way_wb_o(agu_sq_way_wb),
      .sq_agu_oldest_unknown_valid_i(sq_lq_oldest_unknown_valid),
      .sq_agu_oldest_unknown_i(sq_lq_oldest_unknown),
      .lq_agu_load_barrier_valid_i(lq_agu_load_barrier_valid),
      .lq_agu_load_barrier_i(lq_agu_load_barrier),
      .lq_agu_sfence_valid_i(lq_agu_sfence_valid),
      .lq_agu_sfence_lq_i(lq_agu_sfence_lq),
      .lq_agu_sfence_sq_i(lq_agu_sfence_sq),
      .sb_agu_fence_active_i(sb_lq_fence_active),
      .sq_agu_cross_free_i(sq_agu_cross_free),
      .sq_agu_retire_ptr_i(sq_agu_retire_ptr),
      .lq_agu_cross_free_i(lq_agu_cross_free),
      .lq_agu_oldest_load_valid_i(lq_agu_oldest_load_valid),
      .lq_agu_oldest_load_i(lq_agu_oldest_load),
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
      .sb_agu_drain_head_i(sb_agu_drain_head),
      .agu_sb_drain_way_wb_o(agu_sb_drain_way_wb),
      .agu_tlb_lookup_valid_ag_o(agu_tlb_lookup_valid_ag),
      .agu_tlb_lookup_addr_ag_o(agu_tlb_lookup_addr_ag),
      .agu_tlb_lookup_store_ag_o(agu_tlb_lookup_store_ag),
      .agu_tlb_lookup_physical_ag_o(agu_tlb_lookup_physical_ag),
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
      .agu_dc_bank_hint_tag_o(agu_dc_bank_hint_tag),
      .dc_agu_bank_grant_tag_i(dc_agu_bank_grant_tag),
      .dc_agu_read_data_i(dc_agu_read_data),
      .agu_dc_drain_write_valid_wb_o(agu_dc_drain_write_valid_wb),
      .agu_dc_drain_write_wb_o(agu_dc_drain_write_wb),
      .dc_way_drop_i(dc_way_drop),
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
      .agu_tlb_lookup_physical_ag_i(agu_tlb_lookup_physical_ag),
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
      .top_dc_load_pipe_enable_i(top_load_pipe_enable),
      .clk_i,
      .rst_ni,
      .dc_agu_tag_block_ag_o(dc_agu_tag_block_ag),
      .agu_dc_tag_read_valid_ag_i(agu_dc_tag_read_valid_ag),
      .agu_dc_tag_read_set_ag_i(agu_dc_tag_read_set_ag),
      .agu_dc_lookup_tag_tag_i(agu_dc_lookup_tag_tag),
      .dc_agu_lookup_tag_o(dc_agu_lookup_tag),
      .agu_dc_bank_req_valid_tag_i(agu_dc_bank_req_valid_tag),
      .agu_dc_bank_req_tag_i(agu_dc_bank_req_tag),
      .agu_dc_bank_hint_tag_i(agu_dc_bank_hint_tag),
      .dc_agu_bank_grant_tag_o(dc_agu_bank_grant_tag),
      .dc_agu_read_data_o(dc_agu_read_data),
      .agu_dc_drain_write_valid_wb_i(agu_dc_drain_write_valid_wb),
      .agu_dc_drain_write_wb_i(agu_dc_drain_write_wb),
      .sb_dc_drain_data_i(sb_dc_drain_data),
      .sb_dc_drain_mask_i(sb_dc_drain_mask),
      .dc_sb_drain_line_wb_o(dc_sb_drain_line_wb),
      .sb_dc_drain_start_valid_i(sb_dc_drain_start_valid),
      .sb_dc_drain_start_i(sb_dc_drain_start),
      .dc_sb_drain_start_ready_o(dc_sb_drain_start_ready),
      .sb_dc_drain_next_data_i(sb_dc_drain_next_data),
      .dc_sb_drain_done_o(dc_sb_drain_done),
      .sb_dc_head_way_i(sb_dc_head_way),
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
      .coh_dc_snoop_data_wait_i(coh_dc_snoop_data_wait),
      .dc_top_line_gone_valid_o(dc_top_line_gone_valid),
      .dc_top_line_gone_o(dc_top_line_gone),
      .dc_mshr_snoop_inv_valid_o(dc_mshr_snoop_inv_valid),
      .dc_mshr_snoop_inv_line_o(dc_mshr_snoop_inv_line),
      .dc_way_drop_o(dc_way_drop)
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
      .coh_dc_snoop_data_wait_o(coh_dc_snoop_data_wait),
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
      .coh_top_snoop_inv_o(coh_top_snoop_inv),
      .coh_top_sresp_valid_o(coh_top_sresp_valid),
      .coh_top_sresp_o(coh_top_sresp),
      .top_coh_sresp_ready_i(top_coh_sresp_ready)
  );

endmodule
