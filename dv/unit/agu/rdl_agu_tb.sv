// Address pipe testbench

module rdl_agu_tb;
  import rdl_pkg::*;

  localparam int unsigned POOL_LINES = 8;
  localparam int unsigned SQ_STORES = 6;
  localparam int unsigned CANDIDATES = PIPE_COUNT;
  localparam int unsigned DRAIN_LIMIT = 8;
  localparam int unsigned MAX_REPORTS = 8;

  typedef enum int {
    KIND_NONE,
    KIND_LOAD,
    KIND_STORE,
    KIND_DRAIN
  } kind_e;

  // One operation as the model sees it
  typedef struct {
    kind_e kind;
    logic [QUEUE_PTR_WIDTH-1:0] index;
    rob_tag_t rob_tag;
    mem_size_e size;
    logic is_unsigned;
    sq_ptr_t boundary;
    logic exception;
    exc_cause_e cause;
    logic [63:0] vaddr;
    byte_mask_t mask;
    logic walk_wait;
    paddr_t paddr;
    dc_lookup_t lookup;
    logic grant;
    logic done;
    wait_t wait_on;
    data_t data;
    logic port_valid;
    logic store_race;
    logic ordered;
    logic split;
    logic part;
    logic [2:0] offset;
    logic follow;
    logic hold;
    data_t lanes;
    byte_mask_t byte_mask;
    logic [PPN_WIDTH-1:0] second_ppn;
    line_addr_t second_line;
    logic tag_read;
    logic way_known;
    logic kept;
  } model_op_t;

  typedef struct {
    logic valid;
    sq_ptr_t ptr;
    logic [DW_ADDR_WIDTH-1:0] dw;
    byte_mask_t mask;
    data_t data;
    logic data_valid;
  } sq_store_t;

  typedef struct {
    logic valid;
    logic [DW_ADDR_WIDTH-1:0] dw;
    byte_mask_t mask;
    data_t data;
  } sb_store_t;

  // Clock and reset
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #5 clk_i = ~clk_i;

  // Stimulus
  logic [PIPE_COUNT-1:0] s_fresh_valid;
  addr_issue_t [PIPE_COUNT-1:0] s_fresh;
  xlate_ctx_t s_ctx;
  logic s_flush_valid;
  flush_t s_flush;
  logic [CANDIDATES-1:0] s_lq_valid;
  lq_issue_t [CANDIDATES-1:0] s_lq;
  logic s_sq_valid;
  sq_issue_t s_sq;
  logic s_unknown_valid;
  sq_ptr_t s_unknown;
  logic [1:0] s_cross_free;
  sq_ptr_t s_retire_ptr;
  logic [1:0] s_load_cross_free;
  logic s_oldest_load_valid;
  lq_ptr_t s_oldest_load;
  logic s_drain_valid;
  logic s_drain_urgent;
  sb_drain_req_t s_drain;
  sb_index_t s_drain_head;
  logic s_head_follows;
  sb_index_t s_head_other;
  logic [PIPE_COUNT-1:0] s_block;
  logic [PIPE_COUNT-1:0] s_tlb_fault;
  logic [PIPE_COUNT-1:0] s_tlb_miss;
  logic [PIPE_COUNT-1:0] s_grant;
  logic [PIPE_COUNT-1:0] s_pmp;
  logic [PIPE_COUNT-1:0] s_accept;
  mshr_id_t [PIPE_COUNT-1:0] s_mshr_id;
  logic s_sb_wb_valid;
  writeback_t s_sb_wb;
  logic s_load_pipe_enable;
  logic s_color_held;
  logic s_fence_active;

  // Stand-in state
  lq_info_t lq_info_mem[LQ_DEPTH];
  sq_info_t sq_info_mem[SQ_DEPTH];
  cache_tag_t cache_tag[SET_COUNT][WAY_COUNT];
  mesi_e cache_state[SET_COUNT][WAY_COUNT];
  sq_store_t sq_stores[SQ_STORES];
  sb_store_t sb_stores[SB_DEPTH];
  line_addr_t pool[POOL_LINES];
  logic [63:0] data_salt;
  lq_ptr_t lq_window_head;
  sq_ptr_t sq_window_head;

  // DUT nets
  lq_ptr_t [PIPE_COUNT-1:0] agu_lq_info_index_ag;
  lq_info_t [PIPE_COUNT-1:0] lq_agu_info_ag;
  logic [CANDIDATES-1:0] agu_lq_issue_grant_ag;
  logic [PIPE_COUNT-1:0] agu_lq_park_valid_ag;
  park_t [PIPE_COUNT-1:0] agu_lq_park_ag;
  logic [PIPE_COUNT-1:0] agu_lq_result_valid_wb;
  lq_result_t [PIPE_COUNT-1:0] agu_lq_result_wb;
  logic [1:0] agu_mdp_idle_slots_ag;
  logic [PIPE_COUNT-1:0][rdl_rchk_pkg::MARK_STAGE_COUNT-1:0] agu_rchk_line_valid;
  line_addr_t [PIPE_COUNT-1:0][rdl_rchk_pkg::MARK_STAGE_COUNT-1:0] agu_rchk_line;
  sq_ptr_t [PIPE_COUNT-1:0] agu_sq_info_index_ag;
  sq_info_t [PIPE_COUNT-1:0] sq_agu_info_ag;
  logic agu_sq_issue_grant_ag;
  logic [PIPE_COUNT-1:0] agu_sq_park_valid_ag;
  park_t [PIPE_COUNT-1:0] agu_sq_park_ag;
  logic [PIPE_COUNT-1:0] agu_sq_result_valid_wb;
  sq_result_t [PIPE_COUNT-1:0] agu_sq_result_wb;
  logic [PIPE_COUNT-1:0] agu_fwd_valid_tag;
  fwd_req_t [PIPE_COUNT-1:0] agu_fwd_tag;
  fwd_resp_t [PIPE_COUNT-1:0] sq_agu_fwd_data;
  fwd_resp_t [PIPE_COUNT-1:0] sb_agu_fwd_data;
  logic agu_sb_drain_grant_ag;
  logic agu_sb_drain_result_valid_wb;
  sb_drain_result_t agu_sb_drain_result_wb;
  logic [PIPE_COUNT-1:0] agu_tlb_lookup_valid_ag;
  addr_t [PIPE_COUNT-1:0] agu_tlb_lookup_addr_ag;
  logic [PIPE_COUNT-1:0] agu_tlb_lookup_store_ag;
  logic [PIPE_COUNT-1:0] agu_tlb_lookup_physical_ag;
  paddr_t [PIPE_COUNT-1:0] tlb_agu_paddr_tag;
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
  logic [PIPE_COUNT-1:0] agu_top_wb_valid;
  writeback_t [PIPE_COUNT-1:0] agu_top_wb;
  logic agu_sb_wb_ready;

  logic [PIPE_COUNT-1:0][BANK_COUNT-1:0] agu_dc_bank_hint_tag;
  store_way_t [PIPE_COUNT-1:0] agu_sq_way_wb;
  store_way_t agu_sb_drain_way_wb;
  dc_way_drop_t dc_way_drop;

  rdl_agu u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .top_agu_issue_valid_ag_i(s_fresh_valid),
      .top_agu_issue_ag_i(s_fresh),
      .top_agu_xlate_ctx_i(s_ctx),
      .top_agu_flush_valid_i(s_flush_valid),
      .top_agu_flush_i(s_flush),
      .top_agu_load_pipe_enable_i(s_load_pipe_enable),
      .agu_lq_info_index_ag_o(agu_lq_info_index_ag),
      .lq_agu_info_ag_i(lq_agu_info_ag),
      .lq_agu_issue_valid_ag_i(s_lq_valid),
      .lq_agu_issue_ag_i(s_lq),
      .agu_lq_issue_grant_ag_o(agu_lq_issue_grant_ag),
      .agu_lq_park_valid_ag_o(agu_lq_park_valid_ag),
      .agu_lq_park_ag_o(agu_lq_park_ag),
      .agu_lq_result_valid_wb_o(agu_lq_result_valid_wb),
      .agu_lq_result_wb_o(agu_lq_result_wb),
      .agu_lq_held_valid_wb_o(),
      .agu_lq_part_index_data_o(),
      .lq_agu_part_data_i('0),
      .lq_agu_part_lanes_data_i('0),
      .lq_agu_color_ag_i('0),
      .lq_agu_color_held_ag_i(s_color_held),
      .mdp_agu_color_enable_i(1'b0),
      .mdp_agu_global_color_i(2'd0),
      .agu_mdp_idle_slots_ag_o(agu_mdp_idle_slots_ag),
      .agu_rchk_line_valid_o(agu_rchk_line_valid),
      .agu_rchk_line_o(agu_rchk_line),
      .rchk_agu_line_mark_i('0),
      .agu_sq_info_index_ag_o(agu_sq_info_index_ag),
      .sq_agu_info_ag_i(sq_agu_info_ag),
      .sq_agu_issue_valid_ag_i(s_sq_valid),
      .sq_agu_issue_ag_i(s_sq),
      .agu_sq_issue_grant_ag_o(agu_sq_issue_grant_ag),
      .agu_sq_park_valid_ag_o(agu_sq_park_valid_ag),
      .agu_sq_park_ag_o(agu_sq_park_ag),
      .agu_sq_result_valid_wb_o(agu_sq_result_valid_wb),
      .agu_sq_result_wb_o(agu_sq_result_wb),
      .agu_sq_way_wb_o(agu_sq_way_wb),
      .sq_agu_oldest_unknown_valid_i(s_unknown_valid),
      .sq_agu_oldest_unknown_i(s_unknown),
      .lq_agu_load_barrier_valid_i(1'b0),
      .lq_agu_load_barrier_i('0),
      .lq_agu_sfence_valid_i(1'b0),
      .lq_agu_sfence_lq_i('0),
      .lq_agu_sfence_sq_i('0),
      .sb_agu_fence_active_i(s_fence_active),
      .sq_agu_cross_free_i(s_cross_free),
      .sq_agu_retire_ptr_i(s_retire_ptr),
      .lq_agu_cross_free_i(s_load_cross_free),
      .lq_agu_oldest_load_valid_i(s_oldest_load_valid),
      .lq_agu_oldest_load_i(s_oldest_load),
      .agu_fwd_valid_tag_o(agu_fwd_valid_tag),
      .agu_fwd_tag_o(agu_fwd_tag),
      .sq_agu_fwd_data_i(sq_agu_fwd_data),
      .sb_agu_fwd_data_i(sb_agu_fwd_data),
      .sb_agu_drain_valid_ag_i(s_drain_valid),
      .sb_agu_drain_urgent_ag_i(s_drain_urgent),
      .sb_agu_drain_ag_i(s_drain),
      .sb_agu_drain_head_i(s_drain_head),
      .agu_sb_drain_way_wb_o(agu_sb_drain_way_wb),
      .agu_sb_drain_grant_ag_o(agu_sb_drain_grant_ag),
      .agu_sb_drain_result_valid_wb_o(agu_sb_drain_result_valid_wb),
      .agu_sb_drain_result_wb_o(agu_sb_drain_result_wb),
      .agu_tlb_lookup_valid_ag_o(agu_tlb_lookup_valid_ag),
      .agu_tlb_lookup_addr_ag_o(agu_tlb_lookup_addr_ag),
      .agu_tlb_lookup_store_ag_o(agu_tlb_lookup_store_ag),
      .agu_tlb_lookup_physical_ag_o(agu_tlb_lookup_physical_ag),
      .tlb_agu_paddr_tag_i(tlb_agu_paddr_tag),
      .tlb_agu_fault_tag_i(s_tlb_fault),
      .tlb_agu_miss_tag_i(s_tlb_miss),
      .tlb_agu_pmp_fault_data_i(s_pmp),
      .dc_agu_tag_block_ag_i(s_block),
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
      .sb_agu_wb_valid_i(s_sb_wb_valid),
      .sb_agu_wb_i(s_sb_wb),
      .agu_sb_wb_ready_o(agu_sb_wb_ready),
      .agu_top_wb_valid_o(agu_top_wb_valid),
      .agu_top_wb_o(agu_top_wb)
  );

  // Translation unit, checked on its own
  logic [PIPE_COUNT-1:0] t_lookup_valid;
  addr_t [PIPE_COUNT-1:0] t_lookup_addr;
  logic [PIPE_COUNT-1:0] t_lookup_store;
  paddr_t [PIPE_COUNT-1:0] t_paddr;
  logic [PIPE_COUNT-1:0] t_fault;
  logic [PIPE_COUNT-1:0] t_miss;
  logic [PIPE_COUNT-1:0] t_pmp;
  logic t_walk_valid;
  walk_req_t t_walk;
  logic t_walk_busy;
  logic t_sfence_done;

  rdl_tlb u_tlb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .top_tlb_xlate_ctx_i(s_ctx),
      .agu_tlb_lookup_valid_ag_i(t_lookup_valid),
      .agu_tlb_lookup_addr_ag_i(t_lookup_addr),
      .agu_tlb_lookup_store_ag_i(t_lookup_store),
      .agu_tlb_lookup_physical_ag_i('0),
      .tlb_agu_paddr_tag_o(t_paddr),
      .tlb_agu_fault_tag_o(t_fault),
      .tlb_agu_miss_tag_o(t_miss),
      .tlb_agu_pmp_fault_data_o(t_pmp),
      .csr_tlb_pmp_cfg_i('0),
      .csr_tlb_pmp_addr_i('0),
      .tlb_top_walk_req_valid_o(t_walk_valid),
      .tlb_top_walk_req_o(t_walk),
      .top_tlb_walk_req_ready_i(1'b1),
      .top_tlb_walk_resp_valid_i(1'b0),
      .top_tlb_walk_resp_i('0),
      .tlb_lq_walk_busy_o(t_walk_busy),
      .sb_tlb_sfence_valid_i(1'b0),
      .sb_tlb_sfence_i('0),
      .tlb_sb_sfence_done_o(t_sfence_done)
  );

  // ---------------------------------------------------------------------------------------------
  // Stand-ins
  // ---------------------------------------------------------------------------------------------

  function automatic data_t memory_word(logic [DW_ADDR_WIDTH-1:0] dw);
    logic [63:0] mixed;
    mixed = ({27'd0, dw} ^ data_salt) * 64'h9E37_79B9_7F4A_7C15;
    return mixed ^ (mixed >> 29);
  endfunction

  function automatic dc_lookup_t cache_lookup(paddr_t paddr);
    dc_lookup_t answer;
    set_index_t set;
    answer = '{hit: 1'b0, way: '0, state: MESI_I};
    set = paddr[LINE_OFFSET_WIDTH+:SET_INDEX_WIDTH];
    for (int way = 0; way < WAY_COUNT; way++) begin
      if (cache_state[set][way] != MESI_I
          && cache_tag[set][way] == paddr[PADDR_WIDTH-1:PAGE_OFFSET_WIDTH]) begin
        answer = '{hit: 1'b1, way: way_index_t'(way), state: cache_state[set][way]};
      end
    end
    return answer;
  endfunction

  function automatic fwd_resp_t sq_answer(sq_ptr_t boundary, paddr_t paddr, byte_mask_t mask);
    fwd_resp_t answer;
    int best;
    logic covers;
    answer = '0;
    best   = -1;
    for (int entry = 0; entry < SQ_STORES; entry++) begin
      if (sq_stores[entry].valid && sq_ptr_older(
              sq_stores[entry].ptr, boundary
          ) && sq_stores[entry].dw == paddr[PADDR_WIDTH-1:DW_OFFSET_WIDTH] &&
              (sq_stores[entry].mask & mask) != '0) begin
        if (best < 0 || sq_ptr_older(sq_stores[best].ptr, sq_stores[entry].ptr)) begin
          best = entry;
        end
      end
    end
    if (best >= 0) begin
      covers = (sq_stores[best].mask & mask) == mask;
      answer.overlap = 1'b1;
      answer.hit = covers && sq_stores[best].data_valid;
      answer.lanes = sq_stores[best].data;
      if (!answer.hit) begin
        answer.wait_on = '{
            kind: covers ? WAIT_STORE_DATA : WAIT_SQ_LEAVE,
            id: WAIT_ID_WIDTH'(sq_stores[best].ptr)
        };
      end
    end
    return answer;
  endfunction

  function automatic fwd_resp_t sb_answer(paddr_t paddr, byte_mask_t mask);
    fwd_resp_t answer;
    answer = '0;
    for (int entry = 0; entry < SB_DEPTH; entry++) begin
      if (sb_stores[entry].valid && sb_stores[entry].dw == paddr[PADDR_WIDTH-1:DW_OFFSET_WIDTH]
          && (sb_stores[entry].mask & mask) != '0) begin
        answer.overlap = 1'b1;
        answer.hit = (sb_stores[entry].mask & mask) == mask;
        answer.lanes = sb_stores[entry].data;
        answer.wait_on = answer.hit ?
        '{kind: WAIT_NONE, id: '0}
        :
        '{kind: WAIT_SB_DRAIN, id: WAIT_ID_WIDTH'(entry)};
      end
    end
    return answer;
  endfunction

  function automatic logic [PIPE_COUNT-1:0] bank_grants(logic [PIPE_COUNT-1:0] valid,
                                                        dc_bank_req_t [PIPE_COUNT-1:0] req,
                                                        logic [PIPE_COUNT-1:0] available);
    logic [PIPE_COUNT-1:0] grant;
    // A request loses a shared bank to every pipe it yields to
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      grant[pipe] = valid[pipe] && available[pipe];
      for (int other = 0; other < PIPE_COUNT; other++) begin
        if (other != pipe && valid[other] && req[pipe].yields[other]
            && (req[pipe].banks & req[other].banks) != '0) begin
          grant[pipe] = 1'b0;
        end
      end
    end
    return grant;
  endfunction

  // Entry fields
  always_comb begin
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      lq_agu_info_ag[pipe] = lq_info_mem[agu_lq_info_index_ag[pipe].index];
      sq_agu_info_ag[pipe] = (int'(agu_sq_info_index_ag[pipe].index) < SQ_DEPTH)
          ? sq_info_mem[agu_sq_info_index_ag[pipe].index] : '0;
    end
  end

  // Translation, tags, banks and forwarding
  set_index_t [PIPE_COUNT-1:0] tag_set_q;
  logic [PIPE_COUNT-1:0] fwd_valid_q;
  fwd_req_t [PIPE_COUNT-1:0] fwd_q;

  always @(posedge clk_i) begin
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (agu_tlb_lookup_valid_ag[pipe]) begin
        tlb_agu_paddr_tag[pipe] <= agu_tlb_lookup_addr_ag[pipe][PADDR_WIDTH-1:0];
      end
      if (agu_dc_tag_read_valid_ag[pipe]) begin
        tag_set_q[pipe] <= agu_dc_tag_read_set_ag[pipe];
      end
      fwd_valid_q[pipe] <= agu_fwd_valid_tag[pipe];
      fwd_q[pipe] <= agu_fwd_tag[pipe];
      dc_agu_read_data[pipe] <= {$urandom, $urandom};
      if (dc_agu_bank_grant_tag[pipe] && !agu_dc_bank_req_tag[pipe].drain) begin
        for (int bank = 0; bank < BANK_COUNT; bank++) begin
          if (agu_dc_bank_req_tag[pipe].banks[bank]) begin
            dc_agu_read_data[pipe] <= memory_word(
                {
                  cache_tag[agu_dc_bank_req_tag[pipe].set][agu_dc_bank_req_tag[pipe].way],
                  agu_dc_bank_req_tag[pipe].set,
                  BANK_INDEX_WIDTH'(bank)
                }
            );
          end
        end
      end
    end
  end

  always_comb begin
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      dc_agu_lookup_tag[pipe] = cache_lookup({agu_dc_lookup_tag_tag[pipe], tag_set_q[pipe], 6'd0});
      sq_agu_fwd_data[pipe] = fwd_valid_q[pipe] ?
          sq_answer(fwd_q[pipe].sq_boundary, fwd_q[pipe].paddr, fwd_q[pipe].byte_mask) : '0;
      sb_agu_fwd_data[pipe] = fwd_valid_q[pipe] ?
          sb_answer(fwd_q[pipe].paddr, fwd_q[pipe].byte_mask) : '0;
      mshr_agu_resp_data[pipe] = '{accepted: s_accept[pipe], id: s_mshr_id[pipe]};
    end
  end

  // Grant banks apart from the lookup answer, which the requests depend on
  always_comb begin
    dc_agu_bank_grant_tag = bank_grants(agu_dc_bank_req_valid_tag, agu_dc_bank_req_tag, s_grant);
  end

  // ---------------------------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------------------------

  model_op_t m_tag[PIPE_COUNT];
  model_op_t m_data[PIPE_COUNT];
  model_op_t m_wb[PIPE_COUNT];
  model_op_t m_second[PIPE_COUNT];
  int m_drain_wait;

  int errors;
  string first_error;
  longint unsigned cycle;

  // Coverage of outcomes
  int unsigned cov_bank_hit;
  int unsigned cov_sq_forward;
  int unsigned cov_sb_forward;
  int unsigned cov_sq_wait;
  int unsigned cov_sb_wait;
  int unsigned cov_retry;
  int unsigned cov_fill;
  int unsigned cov_mshr_free;
  int unsigned cov_ag_fault;
  int unsigned cov_tlb_fault;
  int unsigned cov_pmp_fault;
  int unsigned cov_walk;
  int unsigned cov_store_done;
  int unsigned cov_store_race;
  int unsigned cov_drain_done;
  int unsigned cov_drain_retry;
  int unsigned cov_drain_miss;
  int unsigned cov_drain_behind;
  int unsigned cov_park_load;
  int unsigned cov_park_store;
  int unsigned cov_flush_drop;
  int unsigned cov_both_pipes;
  int unsigned cov_overdue;
  int unsigned cov_ordered;
  int unsigned cov_unordered;
  int unsigned cov_full_lap;
  int unsigned cov_split_done;
  int unsigned cov_split_wait;
  int unsigned cov_split_fault;
  int unsigned cov_split_dropped;
  int unsigned cov_split_store;
  int unsigned cov_cross_done;
  int unsigned cov_cross_wait;
  int unsigned cov_race_second;
  int unsigned cov_load_cross_done;
  int unsigned cov_load_cross_wait;
  int unsigned cov_load_cross_oldest;
  int unsigned cov_late_race;
  int unsigned cov_second_line;
  int unsigned cov_way_known;
  int unsigned cov_way_drop_tag;
  int unsigned cov_way_drop_data;
  int unsigned cov_way_drop_wb;
  int unsigned cov_drain_way;
  int unsigned cov_way_cross;
  int unsigned cov_sb_wb_beside[PIPE_COUNT];
  int unsigned cov_load_pipe_fresh;
  int unsigned cov_load_pipe_replay;
  int unsigned cov_load_pipe_closed_park;
  int unsigned cov_load_slot_ignored;
  int unsigned cov_monitor_entered[PIPE_COUNT+1];
  int unsigned cov_bank_age_lost;
  int unsigned drop_percent;

  int drop_seed;

  function automatic int drop_draw(int range);
    return int'($unsigned($random(drop_seed)) % range);
  endfunction

  function automatic logic drop_hits(set_index_t set, way_index_t way);
    return dc_way_drop.valid && dc_way_drop.set == set && dc_way_drop.way == way;
  endfunction

  function automatic void note_error(string text);
    errors++;
    if (errors == 1) begin
      first_error = $sformatf("cycle %0d: %s", cycle, text);
    end
    if (errors <= MAX_REPORTS) begin
      $display("  mismatch at cycle %0d: %s", cycle, text);
    end
  endfunction

  function automatic model_op_t empty_op();
    model_op_t op;
    op = '{
        kind: KIND_NONE,
        index: '0,
        rob_tag: '0,
        size: SIZE_BYTE,
        is_unsigned: 1'b0,
        boundary: '0,
        exception: 1'b0,
        cause: CAUSE_LOAD_ACCESS,
        vaddr: '0,
        mask: '0,
        walk_wait: 1'b0,
        paddr: '0,
        lookup: '0,
        grant: 1'b0,
        done: 1'b0,
        wait_on: '{kind: WAIT_NONE, id: '0},
        data: '0,
        port_valid: 1'b0,
        store_race: 1'b0,
        ordered: 1'b0,
        split: 1'b0,
        part: 1'b0,
        offset: '0,
        follow: 1'b0,
        hold: 1'b0,
        lanes: '0,
        byte_mask: '0,
        second_ppn: '0,
        second_line: '0,
        tag_read: 1'b0,
        way_known: 1'b0,
        kept: 1'b0
    };
    return op;
  endfunction

  function automatic logic translating(xlate_ctx_t ctx);
    return ctx.priv != PRIV_MACHINE && ctx.mode != SATP_BARE;
  endfunction

  function automatic logic same_bits(logic [63:0] value, int low);
    logic first;
    first = value[low];
    for (int bit_index = low; bit_index < 64; bit_index++) begin
      if (value[bit_index] != first) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int access_bytes(mem_size_e size);
    return 1 << int'(size);
  endfunction

  function automatic byte_mask_t access_mask(mem_size_e size, logic [2:0] offset);
    byte_mask_t mask;
    mask = '0;
    for (int byte_index = 0; byte_index < access_bytes(size); byte_index++) begin
      if (int'(offset) + byte_index < 8) mask[int'(offset)+byte_index] = 1'b1;
    end
    return mask;
  endfunction

  // VA outside the range of the translation mode, or above the physical range when bare
  function automatic logic out_of_range(logic [63:0] vaddr, xlate_ctx_t ctx);
    if (!translating(ctx)) return vaddr[63:40] != '0;
    if (ctx.mode == SATP_SV48) return !same_bits(vaddr, 47);
    return !same_bits(vaddr, 38);
  endfunction

  // Address checks, from the privileged architecture rules
  function automatic void address_checks(logic [63:0] vaddr, mem_size_e size, logic store,
                                         mem_op_e op, xlate_ctx_t ctx, output logic fault,
                                         output exc_cause_e cause);
    logic misaligned;
    logic range;
    logic atomic;
    // Loads and stores that cross a doubleword are split. Atomics must be naturally aligned.
    atomic = !store && (op == MEM_LR || op == MEM_SC || op == MEM_AMO);
    misaligned = 1'b0;
    if (atomic) begin
      misaligned = (int'(vaddr[2:0]) % access_bytes(size)) != 0;
      store = op != MEM_LR;
    end
    range = out_of_range(vaddr, ctx);
    fault = misaligned || range;
    if (misaligned) cause = store ? CAUSE_STORE_MISALIGNED : CAUSE_LOAD_MISALIGNED;
    else if (translating(ctx)) cause = store ? CAUSE_STORE_PAGE : CAUSE_LOAD_PAGE;
    else cause = store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
  endfunction

  // Pick the accessed bytes out of a doubleword and extend them
  function automatic data_t load_value(data_t lanes, logic [2:0] offset, mem_size_e size,
                                       logic is_unsigned);
    data_t value;
    int count;
    count = access_bytes(size);
    value = '0;
    for (int byte_index = 0; byte_index < count; byte_index++) begin
      value[byte_index*8+:8] = lanes[(int'(offset)+byte_index)*8+:8];
    end
    if (!is_unsigned && value[count*8-1]) begin
      for (int bit_index = count * 8; bit_index < 64; bit_index++) value[bit_index] = 1'b1;
    end
    return value;
  endfunction

  function automatic logic crosses(logic [63:0] vaddr, mem_size_e size);
    return int'(vaddr[2:0]) + access_bytes(size) > 8;
  endfunction

  // Second part of a split access: the rest of the bytes, from the next doubleword
  // The second part may start on the next page, where the range check applies again, with the
  // translation context of its own AG cycle
  function automatic void second_range(inout model_op_t op);
    if (!translating(s_ctx)) begin
      op.exception = op.vaddr[63:40] != '0;
      op.cause = op.kind == KIND_STORE ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
    end else begin
      op.exception = !same_bits(op.vaddr, s_ctx.mode == SATP_SV48 ? 47 : 38);
      op.cause = op.kind == KIND_STORE ? CAUSE_STORE_PAGE : CAUSE_LOAD_PAGE;
    end
  endfunction

  function automatic model_op_t second_part(model_op_t first);
    model_op_t op;
    op = first;
    op.part = 1'b1;
    op.vaddr = {first.vaddr[63:3] + 61'd1, 3'd0};
    second_range(op);
    op.mask = '0;
    for (int byte_index = 0; byte_index < access_bytes(first.size); byte_index++) begin
      if (int'(first.offset) + byte_index >= 8) op.mask[int'(first.offset)+byte_index-8] = 1'b1;
    end
    return op;
  endfunction

  function automatic logic lq_flushed(logic [QUEUE_PTR_WIDTH-1:0] index);
    return s_flush_valid && !lq_ptr_older(lq_ptr_t'(index), s_flush.lq_index);
  endfunction

  function automatic logic sq_flushed(logic [QUEUE_PTR_WIDTH-1:0] index);
    return s_flush_valid && !sq_ptr_older(sq_ptr_t'(index), s_flush.sq_index);
  endfunction

  // No store older than the boundary has an unknown address. A store one full SQ back shares
  // the boundary's index with the other wrap bit and counts as older.
  function automatic logic older_stores_known(sq_ptr_t boundary);
    return !s_unknown_valid ||
        !(sq_ptr_older(s_unknown, boundary) ||
          (s_unknown.index == boundary.index && s_unknown.wrap != boundary.wrap));
  endfunction

  function automatic logic op_flushed(model_op_t op);
    if (op.kind == KIND_LOAD) return lq_flushed(op.index);
    if (op.kind == KIND_STORE) return sq_flushed(op.index);
    return 1'b0;
  endfunction

  function automatic logic [63:0] widen(addr_t addr);
    return translating(s_ctx) ? {{16{addr[47]}}, addr} : {16'd0, addr};
  endfunction

  // tval of an access replayed from its entry whose address is out of range
  // The entry keeps VA bits 47:0. Bits 63:48 are the inverse of bit 47 when translating and all
  // ones when bare.
  function automatic logic [63:0] kept_fault_vaddr(logic [47:0] addr);
    return translating(s_ctx) ? {{16{~addr[47]}}, addr} : {16'hffff, addr};
  endfunction

  // Misaligned atomic, from the opcode, the size and the offset kept in the entry
  function automatic logic kept_misaligned(mem_op_e op, mem_size_e size, logic [2:0] offset);
    return (op == MEM_LR || op == MEM_SC || op == MEM_AMO)
        && (int'(offset) % access_bytes(size)) != 0;
  endfunction

  localparam wait_t DRAIN_RETRY = '{kind: WAIT_RETRY, id: '0};

  // A drain waits while one in TAG or DATA holds one of its banks
  function automatic logic drain_held(logic [BANK_COUNT-1:0] banks);
    return (m_tag[0].kind == KIND_DRAIN && (m_tag[0].mask & banks) != '0)
        || (m_data[0].kind == KIND_DRAIN && (m_data[0].mask & banks) != '0);
  endfunction

  // The store buffer head follows the drain in WB unless a case asks for another entry.
  // The index is taken from the WB register, not from the result port, because the port's done and
  // wait fields depend on the head and the coverage build sees the whole structure as a loop.
  assign s_drain_head = s_head_follows ? sb_index_t'(u_dut.u_wb.wb_q[rdl_agu_pkg::DRAIN_PIPE].index) : s_head_other;

  // Compare helpers
  `define EXPECT_EQ(actual, expected,
                    what) \
    if ((actual) !== (expected)) note_error($sformatf("%s: got %h, expected %h", what, actual, expected));

  // Outcome of one part of a split access. The first part is held in WB when the second part
  // follows it, and otherwise ends as a retry. The second part reports for both: the first
  // part's fault, then its own, then the first wait, and the value from both parts' bytes. A
  // store across a page finishes only when the side table has room, taking the last free entry
  // only as the oldest unretired store, and a load across a page by the same rule on the load
  // queue's table, where the last entry goes to the oldest load-class entry.
  function automatic void split_outcome(inout model_op_t op, input model_op_t first,
                                        inout int cross_free, inout int load_cross_free);
    if (!op.part) begin
      op.hold = op.follow;
      if (!op.follow && !op.exception && op.done) begin
        op.done = 1'b0;
        op.wait_on = '{kind: WAIT_RETRY, id: '0};
        cov_split_dropped++;
      end
      return;
    end
    if (!(first.kind == op.kind && first.hold && first.index == op.index)) begin
      note_error("second part without its first part in WB");
      return;
    end
    op.byte_mask = first.mask;
    op.ordered = first.ordered && op.ordered;
    if (first.exception) begin
      op.exception = 1'b1;
      op.cause = first.cause;
      op.data = first.data;
      op.done = 1'b0;
      op.wait_on = '{kind: WAIT_NONE, id: '0};
      cov_split_fault++;
    end else if (op.exception) begin
      cov_split_fault++;
    end else if (!first.done) begin
      // A second part that retries makes the access retry at once
      if (op.done || (op.wait_on.kind != WAIT_RETRY)) begin
        op.wait_on = first.wait_on;
      end
      op.done = 1'b0;
      cov_split_wait++;
    end else if (!op.done) begin
      cov_split_wait++;
    end else if (op.kind == KIND_STORE) begin
      if (&first.paddr[11:3]) begin
        if (cross_free >= 2 || (cross_free == 1 && sq_ptr_t'(op.index) == s_retire_ptr)) begin
          cross_free--;
          cov_cross_done++;
        end else begin
          op.done = 1'b0;
          op.wait_on = '{kind: WAIT_SIDE_TABLE, id: '0};
          cov_cross_wait++;
        end
      end
      cov_split_store++;
    end else if ((&first.paddr[11:3]) && !(load_cross_free >= 2 || (load_cross_free == 1 &&
                 s_oldest_load_valid && lq_ptr_t'(op.index) == s_oldest_load))) begin
      op.done = 1'b0;
      op.wait_on = '{kind: WAIT_SIDE_TABLE, id: '0};
      cov_load_cross_wait++;
    end else begin
      data_t value;
      int count;
      if (&first.paddr[11:3]) begin
        if (load_cross_free == 1) cov_load_cross_oldest++;
        load_cross_free--;
        cov_load_cross_done++;
      end
      count = access_bytes(op.size);
      value = '0;
      for (int byte_index = 0; byte_index < count; byte_index++) begin
        int lane;
        lane = int'(op.offset) + byte_index;
        value[byte_index*8+:8] = lane < 8 ? first.lanes[lane*8+:8] : op.lanes[(lane-8)*8+:8];
      end
      if (!op.is_unsigned && value[count*8-1]) begin
        for (int bit_index = count * 8; bit_index < 64; bit_index++) value[bit_index] = 1'b1;
      end
      op.data = value;
      cov_split_done++;
    end
    op.second_ppn = op.paddr[39:12];
    op.second_line = op.paddr[39:6];
    op.paddr = first.paddr;
    op.mask = first.mask | op.mask;
  endfunction

  // One model cycle: predict every output of this cycle, compare, advance
  // Yield bits of a pipe in TAG: between two loads the younger yields, otherwise the higher pipe
  function automatic logic [PIPE_COUNT-1:0] expected_yields(int pipe);
    logic [PIPE_COUNT-1:0] yields;
    yields = '0;
    for (int other = 0; other < PIPE_COUNT; other++) begin
      if (other == pipe) continue;
      // The random traffic can give two pipes one LQ pointer, which then counts as no order
      if (m_tag[pipe].kind == KIND_LOAD && m_tag[other].kind == KIND_LOAD
          && m_tag[pipe].index != m_tag[other].index) begin
        yields[other] = lq_ptr_older(lq_ptr_t'(m_tag[other].index), lq_ptr_t'(m_tag[pipe].index));
      end else begin
        yields[other] = other < pipe;
      end
    end
    return yields;
  endfunction

  task automatic model_cycle();
    model_op_t ag_op[PIPE_COUNT];
    model_op_t tag_next[PIPE_COUNT];
    model_op_t data_next[PIPE_COUNT];
    logic [PIPE_COUNT-1:0] fresh_live;
    logic [PIPE_COUNT-1:0] fresh_fault;
    logic [PIPE_COUNT-1:0] fresh_eligible;
    logic [PIPE_COUNT-1:0] fresh_is_load;
    exc_cause_e fresh_cause[PIPE_COUNT];
    logic [63:0] fresh_vaddr[PIPE_COUNT];
    logic [PIPE_COUNT-1:0] open;
    logic [PIPE_COUNT-1:0] taken;
    logic [PIPE_COUNT-1:0] expect_lq_grant;
    int entered;
    logic [1:0] expect_idle;
    logic expect_sq_grant;
    logic expect_drain_grant;
    logic drain_in_order;
    logic [PIPE_COUNT-1:0] expect_fresh_start;
    logic drain_ready;
    logic sq_live;
    logic [CANDIDATES-1:0] lq_live;
    logic [PIPE_COUNT-1:0] bank_valid;
    dc_bank_req_t [PIPE_COUNT-1:0] bank_req;
    logic [PIPE_COUNT-1:0] bank_grant;
    logic [PIPE_COUNT-1:0] second_placed;
    model_op_t fresh_op[PIPE_COUNT];
    int sq_pipe;
    int lq_pipe[CANDIDATES];
    int cross_free;
    int load_cross_free;
    int sb_wb_pipe;

    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      ag_op[pipe] = empty_op();
      tag_next[pipe] = empty_op();
      data_next[pipe] = empty_op();
    end

    // AG: fresh operands
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      lq_info_t  linfo;
      sq_info_t  sinfo;
      mem_size_e size;
      // The load slot takes plain loads only and ignores anything else
      fresh_is_load[pipe] = (pipe == LOAD_PIPE) || (s_fresh[pipe].target == QUEUE_LQ);
      linfo = lq_info_mem[s_fresh[pipe].index[LQ_INDEX_WIDTH-1:0]];
      sinfo = (int'(s_fresh[pipe].index[SQ_INDEX_WIDTH-1:0]) < SQ_DEPTH)
          ? sq_info_mem[s_fresh[pipe].index[SQ_INDEX_WIDTH-1:0]] : '0;
      size = fresh_is_load[pipe] ? linfo.opcode.size : sinfo.opcode.size;
      fresh_vaddr[pipe] = s_fresh[pipe].base + {{52{s_fresh[pipe].offset[11]}},
                                                s_fresh[pipe].offset};
      address_checks(fresh_vaddr[pipe], size, !fresh_is_load[pipe],
                     fresh_is_load[pipe] ? linfo.opcode.op : sinfo.opcode.op, s_ctx,
                     fresh_fault[pipe], fresh_cause[pipe]);
      fresh_live[pipe] = s_fresh_valid[pipe] && !(
          fresh_is_load[pipe] ? lq_flushed(s_fresh[pipe].index) : sq_flushed(s_fresh[pipe].index));
      if (pipe == LOAD_PIPE && !(s_fresh[pipe].target == QUEUE_LQ && linfo.opcode.op == MEM_LOAD))
      begin
        if (s_fresh_valid[pipe]) cov_load_slot_ignored++;
        fresh_live[pipe] = 1'b0;
      end else if (s_fresh_valid[pipe] && !fresh_live[pipe]) begin
        cov_flush_drop++;
      end
      fresh_eligible[pipe] = !s_fence_active && (!fresh_is_load[pipe] || !s_unknown_valid ||
          !sq_ptr_older(s_unknown, linfo.sq_boundary));
      if (pipe == LOAD_PIPE) begin
        `EXPECT_EQ(agu_sq_info_index_ag[pipe], sq_ptr_t'(0), "no sq info read on the load slot")
      end
      if (fresh_is_load[pipe]) begin
        `EXPECT_EQ(agu_lq_info_index_ag[pipe], lq_ptr_t'(s_fresh[pipe].index), "lq info index")
      end else begin
        `EXPECT_EQ(agu_sq_info_index_ag[pipe], sq_ptr_t'(s_fresh[pipe].index), "sq info index")
      end
      ag_op[pipe].index = s_fresh[pipe].index;
      ag_op[pipe].rob_tag = fresh_is_load[pipe] ? linfo.rob_tag : sinfo.rob_tag;
      ag_op[pipe].size = size;
      ag_op[pipe].is_unsigned = fresh_is_load[pipe] ? linfo.opcode.is_unsigned
                                                    : sinfo.opcode.is_unsigned;
      ag_op[pipe].boundary = linfo.sq_boundary;
      ag_op[pipe].ordered = fresh_is_load[pipe] && older_stores_known(linfo.sq_boundary);
      ag_op[pipe].exception = fresh_fault[pipe];
      ag_op[pipe].cause = fresh_cause[pipe];
      ag_op[pipe].vaddr = fresh_vaddr[pipe];
      ag_op[pipe].mask = access_mask(size, fresh_vaddr[pipe][2:0]);
      ag_op[pipe].split = !fresh_fault[pipe] && crosses(fresh_vaddr[pipe], size)
          && (!fresh_is_load[pipe] || linfo.opcode.op == MEM_LOAD);
      ag_op[pipe].offset = fresh_vaddr[pipe][2:0];
    end

    // AG: replay candidates and drain
    sq_live = s_sq_valid && !sq_flushed(QUEUE_PTR_WIDTH'(s_sq.index)) && !s_fence_active;
    for (int c = 0; c < CANDIDATES; c++) begin
      lq_live[c] = s_lq_valid[c] && !lq_flushed(QUEUE_PTR_WIDTH'(s_lq[c].index));
    end
    drain_ready = s_drain_valid && !drain_held(s_drain.banks);

    // AG: slot priority, rule by rule, with the faults applied at the end
    open = '1;
    open[LOAD_PIPE] = s_load_pipe_enable;
    taken = '0;
    expect_lq_grant = '0;
    expect_sq_grant = 1'b0;
    expect_drain_grant = 1'b0;
    expect_fresh_start = '0;
    sq_pipe = -1;
    lq_pipe = '{default: -1};
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      fresh_op[pipe] = ag_op[pipe];
      fresh_op[pipe].kind = fresh_is_load[pipe] ? KIND_LOAD : KIND_STORE;
    end
    if (drain_ready && (s_drain_urgent || m_drain_wait >= DRAIN_LIMIT - 1) && !taken[0]
        && !s_block[0]) begin
      expect_drain_grant = 1'b1;
      taken[0] = 1'b1;
      if (!s_drain_urgent) cov_overdue++;
    end
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      second_placed[pipe] = 1'b0;
      if (m_second[pipe].kind != KIND_NONE && !op_flushed(m_second[pipe]) && !taken[pipe]) begin
        taken[pipe] = 1'b1;
        if (!s_block[pipe] || m_second[pipe].kind == KIND_STORE) begin
          second_placed[pipe] = 1'b1;
          ag_op[pipe] = m_second[pipe];
          second_range(ag_op[pipe]);
        end else begin
          cov_split_dropped++;
        end
      end
    end
    if (sq_live) begin
      int chosen;
      chosen = -1;
      for (int pipe = 0; pipe < ADDR_PIPE_COUNT; pipe++) begin
        if (chosen < 0 && !taken[pipe] && s_block[pipe]) chosen = pipe;
      end
      for (int pipe = 0; pipe < ADDR_PIPE_COUNT; pipe++) begin
        if (chosen < 0 && !taken[pipe]) chosen = pipe;
      end
      if (chosen >= 0) begin
        expect_sq_grant = 1'b1;
        sq_pipe = chosen;
        taken[chosen] = 1'b1;
        ag_op[chosen] = empty_op();
        ag_op[chosen].kind = KIND_STORE;
        ag_op[chosen].index = QUEUE_PTR_WIDTH'(s_sq.index);
        ag_op[chosen].rob_tag = s_sq.info.rob_tag;
        ag_op[chosen].size = s_sq.info.opcode.size;
        ag_op[chosen].is_unsigned = s_sq.info.opcode.is_unsigned;
        ag_op[chosen].kept = 1'b1;
        ag_op[chosen].exception = s_sq.addr_fault;
        ag_op[chosen].cause = translating(s_ctx) ? CAUSE_STORE_PAGE : CAUSE_STORE_ACCESS;
        ag_op[chosen].vaddr = s_sq.addr_fault ? kept_fault_vaddr(s_sq.addr) : widen(s_sq.addr);
        ag_op[chosen].mask = access_mask(s_sq.info.opcode.size, s_sq.addr[2:0]);
        ag_op[chosen].split = !s_sq.addr_fault
            && crosses(widen(s_sq.addr), s_sq.info.opcode.size);
        ag_op[chosen].offset = s_sq.addr[2:0];
      end
    end
    for (int c = 0; c < CANDIDATES; c++) begin
      int chosen;
      chosen = -1;
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        if (lq_live[c] && chosen < 0 && !taken[pipe] && !s_block[pipe] && open[pipe]
            && (pipe != LOAD_PIPE || s_lq[c].info.opcode.op == MEM_LOAD)) begin
          chosen = pipe;
        end
      end
      if (chosen >= 0) begin
        expect_lq_grant[c] = 1'b1;
        lq_pipe[c] = chosen;
        if (chosen == LOAD_PIPE) cov_load_pipe_replay++;
        taken[chosen] = 1'b1;
        ag_op[chosen] = empty_op();
        ag_op[chosen].kind = KIND_LOAD;
        ag_op[chosen].index = QUEUE_PTR_WIDTH'(s_lq[c].index);
        ag_op[chosen].rob_tag = s_lq[c].info.rob_tag;
        ag_op[chosen].size = s_lq[c].info.opcode.size;
        ag_op[chosen].is_unsigned = s_lq[c].info.opcode.is_unsigned;
        ag_op[chosen].boundary = s_lq[c].info.sq_boundary;
        ag_op[chosen].ordered = older_stores_known(s_lq[c].info.sq_boundary);
        if (s_unknown_valid && s_unknown.index == s_lq[c].info.sq_boundary.index
            && s_unknown.wrap != s_lq[c].info.sq_boundary.wrap) begin
          cov_full_lap++;
        end
        // Rank a misaligned atomic above the range fault, and rebuild the kept VA by the range rule
        begin
          mem_opcode_t opcode;
          logic misaligned;
          logic store_class;
          opcode = s_lq[c].info.opcode;
          misaligned = kept_misaligned(opcode.op, opcode.size, s_lq[c].addr[2:0]);
          store_class = opcode.op == MEM_SC || opcode.op == MEM_AMO;
          ag_op[chosen].kept = 1'b1;
          ag_op[chosen].exception = s_lq[c].addr_fault || misaligned;
          if (misaligned) begin
            ag_op[chosen].cause = store_class ? CAUSE_STORE_MISALIGNED : CAUSE_LOAD_MISALIGNED;
          end else if (translating(s_ctx)) begin
            ag_op[chosen].cause = store_class ? CAUSE_STORE_PAGE : CAUSE_LOAD_PAGE;
          end else begin
            ag_op[chosen].cause = store_class ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
          end
          ag_op[chosen].vaddr = s_lq[c].addr_fault ? kept_fault_vaddr(s_lq[c].addr)
                                                   : widen(s_lq[c].addr);
          ag_op[chosen].mask = access_mask(opcode.size, s_lq[c].addr[2:0]);
          ag_op[chosen].split = !ag_op[chosen].exception
              && crosses(widen(s_lq[c].addr), opcode.size);
          ag_op[chosen].offset = s_lq[c].addr[2:0];
        end
      end
    end
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (fresh_live[pipe] && !taken[pipe] && fresh_eligible[pipe] && open[pipe]
          && !(fresh_is_load[pipe] && s_block[pipe])) begin
        expect_fresh_start[pipe] = 1'b1;
        taken[pipe] = 1'b1;
        ag_op[pipe].kind = fresh_is_load[pipe] ? KIND_LOAD : KIND_STORE;
      end
    end
    if (drain_ready && !expect_drain_grant && !taken[0] && !s_block[0]) begin
      expect_drain_grant = 1'b1;
      taken[0] = 1'b1;
    end
    if (expect_drain_grant) begin
      ag_op[0] = empty_op();
      ag_op[0].kind = KIND_DRAIN;
      ag_op[0].index = QUEUE_PTR_WIDTH'(s_drain.index);
      ag_op[0].vaddr = {24'd0, s_drain.line_addr, 6'd0};
      ag_op[0].mask = s_drain.banks;
    end

    // A faulting fresh operand takes its own pipe from whatever was placed there, unless that
    // is the closed load pipe or a committed fence holds it
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (fresh_live[pipe] && fresh_fault[pipe] && open[pipe] && !s_fence_active) begin
        if (sq_pipe == pipe) expect_sq_grant = 1'b0;
        for (int c = 0; c < CANDIDATES; c++) begin
          if (lq_pipe[c] == pipe) expect_lq_grant[c] = 1'b0;
        end
        if (pipe == 0) expect_drain_grant = 1'b0;
        if (second_placed[pipe]) begin
          second_placed[pipe] = 1'b0;
          cov_split_dropped++;
        end
        expect_fresh_start[pipe] = 1'b1;
        taken[pipe] = 1'b1;
        ag_op[pipe] = fresh_op[pipe];
        cov_ag_fault++;
      end
    end
    if (taken == '1) cov_both_pipes++;
    if (expect_fresh_start[LOAD_PIPE]) cov_load_pipe_fresh++;
    if (fresh_live[LOAD_PIPE] && !open[LOAD_PIPE]) cov_load_pipe_closed_park++;

    // AG: port monitor, two minus the ops entering when a load is held by its color
    entered = 0;
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (ag_op[pipe].kind != KIND_NONE) entered++;
    end
    expect_idle = (s_color_held && entered < 2) ? 2'(2 - entered) : 2'd0;
    if (s_color_held) cov_monitor_entered[entered]++;
    `EXPECT_EQ(agu_mdp_idle_slots_ag, expect_idle, "idle slots")

    // AG: compare grants, parks, tag reads and lookups
    `EXPECT_EQ(agu_lq_issue_grant_ag, expect_lq_grant, "lq grant")
    `EXPECT_EQ(agu_sq_issue_grant_ag, expect_sq_grant, "sq grant")
    `EXPECT_EQ(agu_sb_drain_grant_ag, expect_drain_grant, "drain grant")
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      logic park;
      logic tag_read;
      logic lookup;
      park = fresh_live[pipe] && !expect_fresh_start[pipe];
      `EXPECT_EQ(agu_lq_park_valid_ag[pipe], park && fresh_is_load[pipe], "lq park valid")
      `EXPECT_EQ(agu_sq_park_valid_ag[pipe], park && !fresh_is_load[pipe], "sq park valid")
      if (park) begin
        park_t expected_park;
        // The entry's fault flag means out of range alone
        expected_park = '{
            index: s_fresh[pipe].index,
            addr: fresh_vaddr[pipe][47:0],
            addr_fault: out_of_range(fresh_vaddr[pipe], s_ctx)
        };
        if (fresh_is_load[pipe]) begin
          `EXPECT_EQ(agu_lq_park_ag[pipe], expected_park, "lq park")
          cov_park_load++;
        end else begin
          `EXPECT_EQ(agu_sq_park_ag[pipe], expected_park, "sq park")
          cov_park_store++;
        end
      end
      if (pipe == LOAD_PIPE) begin
        `EXPECT_EQ(agu_sq_park_ag[pipe], park_t'(0), "no sq park on the load slot")
      end
      tag_read = (ag_op[pipe].kind == KIND_LOAD && !ag_op[pipe].exception)
          || ag_op[pipe].kind == KIND_DRAIN || (ag_op[pipe].kind == KIND_STORE && !s_block[pipe]);
      ag_op[pipe].tag_read = tag_read;
      lookup = (ag_op[pipe].kind == KIND_LOAD || ag_op[pipe].kind == KIND_STORE)
          && !ag_op[pipe].exception;
      `EXPECT_EQ(agu_dc_tag_read_valid_ag[pipe], tag_read, "tag read valid")
      if (tag_read) begin
        `EXPECT_EQ(agu_dc_tag_read_set_ag[pipe], ag_op[pipe].vaddr[11:6], "tag read set")
      end
      `EXPECT_EQ(agu_tlb_lookup_valid_ag[pipe], lookup, "tlb lookup valid")
      if (lookup) begin
        `EXPECT_EQ(agu_tlb_lookup_addr_ag[pipe], ag_op[pipe].vaddr[47:0], "tlb lookup addr")
        `EXPECT_EQ(agu_tlb_lookup_store_ag[pipe], ag_op[pipe].kind == KIND_STORE, "tlb store")
      end
    end

    // AG: drain wait count
    if (drain_ready && !expect_drain_grant) begin
      if (m_drain_wait < DRAIN_LIMIT - 1) m_drain_wait++;
    end else begin
      m_drain_wait = 0;
    end

    // TAG
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      model_op_t op;
      logic live;
      logic translated;
      logic access;
      op   = m_tag[pipe];
      live = op.kind != KIND_NONE && !op_flushed(op);
      if (op.kind != KIND_NONE && !live) cov_flush_drop++;
      translated = (op.kind == KIND_LOAD || op.kind == KIND_STORE) && !op.exception;
      op.paddr   = op.vaddr[39:0];
      op.lookup  = '0;
      if ((op.kind == KIND_LOAD && !op.exception) || op.kind == KIND_DRAIN) begin
        `EXPECT_EQ(agu_dc_lookup_tag_tag[pipe], op.paddr[39:12], "lookup tag")
        op.lookup = cache_lookup(op.paddr);
      end
      // A store keeps the way of a line it finds in E or M, unless the line goes meanwhile
      if (op.kind == KIND_STORE && op.tag_read && !op.exception) op.lookup = cache_lookup(op.paddr);
      op.way_known = op.tag_read && (op.kind == KIND_STORE || op.kind == KIND_DRAIN)
          && op.lookup.hit && (op.lookup.state == MESI_E || op.lookup.state == MESI_M);
      if (op.way_known && drop_hits(op.paddr[11:6], op.lookup.way)) begin
        op.way_known = 1'b0;
        cov_way_drop_tag++;
      end
      access = live && op.kind == KIND_LOAD && !op.exception && !s_tlb_fault[pipe]
          && !s_tlb_miss[pipe];
      bank_valid[pipe] = (access && op.lookup.hit) || (op.kind == KIND_DRAIN && op.lookup.hit
          && (op.lookup.state == MESI_E || op.lookup.state == MESI_M));
      bank_req[pipe] = '{
          banks: op.kind == KIND_DRAIN ? op.mask : byte_mask_t'(1) << op.paddr[5:3],
          set: op.paddr[11:6],
          way: op.lookup.way,
          drain: op.kind == KIND_DRAIN,
          yields: expected_yields(pipe)
      };
      `EXPECT_EQ(agu_dc_bank_req_valid_tag[pipe], bank_valid[pipe], "bank request valid")
      if (bank_valid[pipe]) begin
        `EXPECT_EQ(bank_req[pipe].banks & ~agu_dc_bank_hint_tag[pipe], '0, "bank request inside the hint")
      end
      if (bank_valid[pipe]) begin
        `EXPECT_EQ(agu_dc_bank_req_tag[pipe], bank_req[pipe], "bank request")
      end
      `EXPECT_EQ(agu_fwd_valid_tag[pipe], access, "forward valid")
      if (access) begin
        `EXPECT_EQ(agu_fwd_tag[pipe], fwd_req_t'({op.boundary, op.paddr, op.mask}), "forward")
      end
      if (translated && s_tlb_fault[pipe]) begin
        op.exception = 1'b1;
        op.cause = op.kind == KIND_STORE ? CAUSE_STORE_PAGE : CAUSE_LOAD_PAGE;
        cov_tlb_fault++;
      end
      op.walk_wait  = translated && !s_tlb_fault[pipe] && s_tlb_miss[pipe];
      // A store address written back in this cycle is not yet visible, so the load retries
      op.store_race = 1'b0;
      // A split store in WB also covers its second doubleword with the lanes below its offset
      for (int other = 0; other < PIPE_COUNT; other++) begin
        sq_ptr_t store;
        byte_mask_t first_lanes;
        logic [39:3] second_dw;
        logic hit;
        store = sq_ptr_t'(m_wb[other].index);
        first_lanes = byte_mask_t'(8'hff << m_wb[other].paddr[2:0]);
        second_dw = m_wb[other].paddr[39:3] + 37'd1;
        if (m_wb[other].split && m_wb[other].part) begin
          second_dw = {m_wb[other].second_ppn, m_wb[other].paddr[11:3] + 9'd1};
        end
        hit = (m_wb[other].paddr[39:3] == op.paddr[39:3] &&
               (m_wb[other].mask & first_lanes & op.mask) != '0) ||
              (second_dw == op.paddr[39:3] && (m_wb[other].mask & ~first_lanes & op.mask) != '0);
        if (m_wb[other].kind == KIND_STORE && m_wb[other].done && (sq_ptr_older(
                store, op.boundary
            ) || (store.index == op.boundary.index && store.wrap != op.boundary.wrap)) && hit) begin
          op.store_race = 1'b1;
          if ((m_wb[other].mask & ~first_lanes) != '0) cov_race_second++;
        end
      end
      op.follow = second_placed[pipe];
      tag_next[pipe] = live ? op : empty_op();
    end
    bank_grant = bank_grants(bank_valid, bank_req, s_grant);
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      for (int other = pipe + 1; other < PIPE_COUNT; other++) begin
        if (bank_valid[pipe] && bank_valid[other] && bank_req[pipe].yields[other]
            && (bank_req[pipe].banks & bank_req[other].banks) != '0) begin
          cov_bank_age_lost++;
        end
      end
    end
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      tag_next[pipe].grant = bank_grant[pipe];
    end

    // DATA
    cross_free = int'(s_cross_free);
    load_cross_free = int'(s_load_cross_free);
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      model_op_t op;
      logic live;
      logic pmp;
      logic miss;
      logic owned;
      data_t lanes;
      fwd_resp_t sq_fwd;
      fwd_resp_t sb_fwd;
      op   = m_data[pipe];
      live = op.kind != KIND_NONE && !op_flushed(op);
      if (op.kind != KIND_NONE && !live) cov_flush_drop++;
      miss = 1'b0;
      op.done = 1'b0;
      op.wait_on = '{kind: WAIT_NONE, id: '0};
      owned = op.lookup.hit && (op.lookup.state == MESI_E || op.lookup.state == MESI_M);
      if (op.kind == KIND_DRAIN) begin
        if (owned && op.grant) begin
          op.done = 1'b1;
          cov_drain_done++;
        end else if (owned) begin
          op.wait_on.kind = WAIT_RETRY;
          cov_drain_retry++;
        end else begin
          miss = 1'b1;
          cov_drain_miss++;
        end
      end else if (op.kind != KIND_NONE) begin
        pmp = s_pmp[pipe] && !op.exception && !op.walk_wait;
        if (pmp) begin
          op.exception = 1'b1;
          op.cause = op.kind == KIND_STORE ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
          cov_pmp_fault++;
        end
        if (op.exception) begin
          op.data = op.vaddr;
        end else if (op.walk_wait) begin
          op.wait_on.kind = WAIT_WALK;
          cov_walk++;
        end else if (op.kind == KIND_STORE) begin
          op.done = 1'b1;
          op.data = '0;
          cov_store_done++;
        end else begin
          sq_fwd = sq_answer(op.boundary, op.paddr, op.mask);
          // The first part of a split load that is not ordered also retries on any store in WB
          // that writes its bytes, whatever its age
          if (op.split && !op.part && op.follow && !op.ordered && !op.store_race) begin
            for (int other = 0; other < PIPE_COUNT; other++) begin
              byte_mask_t first_lanes;
              logic [39:3] second_dw;
              first_lanes = byte_mask_t'(8'hff << m_wb[other].paddr[2:0]);
              second_dw = m_wb[other].paddr[39:3] + 37'd1;
              if (m_wb[other].split && m_wb[other].part) begin
                second_dw = {m_wb[other].second_ppn, m_wb[other].paddr[11:3] + 9'd1};
              end
              if (m_wb[other].kind == KIND_STORE && m_wb[other].done &&
                  ((m_wb[other].paddr[39:3] == op.paddr[39:3] &&
                    (m_wb[other].mask & first_lanes & op.mask) != '0) ||
                   (second_dw == op.paddr[39:3] &&
                    (m_wb[other].mask & ~first_lanes & op.mask) != '0))) begin
                op.store_race = 1'b1;
                cov_late_race++;
              end
            end
          end
          if (op.store_race) begin
            sq_fwd.overlap = 1'b1;
            sq_fwd.hit = 1'b0;
            sq_fwd.wait_on = '{kind: WAIT_RETRY, id: '0};
            cov_store_race++;
          end
          sb_fwd = sb_answer(op.paddr, op.mask);
          lanes  = memory_word(op.paddr[39:3]);
          if (sq_fwd.overlap) begin
            lanes   = sq_fwd.lanes;
            op.done = sq_fwd.hit;
            if (!sq_fwd.hit) op.wait_on = sq_fwd.wait_on;
            if (sq_fwd.hit) cov_sq_forward++;
            else cov_sq_wait++;
          end else if (sb_fwd.overlap) begin
            lanes   = sb_fwd.lanes;
            op.done = sb_fwd.hit;
            if (!sb_fwd.hit) op.wait_on = sb_fwd.wait_on;
            if (sb_fwd.hit) cov_sb_forward++;
            else cov_sb_wait++;
          end else if (op.lookup.hit && op.grant) begin
            op.done = 1'b1;
            cov_bank_hit++;
          end else if (op.lookup.hit) begin
            op.wait_on.kind = WAIT_RETRY;
            cov_retry++;
          end else begin
            miss = 1'b1;
          end
          op.lanes = lanes;
          op.data = load_value(lanes, op.paddr[2:0], op.size, op.is_unsigned);
        end
      end
      op.byte_mask = op.mask;
      if (miss) begin
        if (s_accept[pipe]) begin
          op.wait_on = '{kind: WAIT_FILL, id: WAIT_ID_WIDTH'(s_mshr_id[pipe])};
          cov_fill++;
        end else begin
          op.wait_on = '{kind: WAIT_MSHR_FREE, id: '0};
          cov_mshr_free++;
        end
      end
      `EXPECT_EQ(agu_mshr_req_valid_data[pipe], miss && live, "mshr request valid")
      if (miss && live) begin
        `EXPECT_EQ(agu_mshr_req_data[pipe].line_addr, op.paddr[39:6], "mshr line")
        `EXPECT_EQ(agu_mshr_req_data[pipe].want_m, op.kind == KIND_DRAIN, "mshr want_m")
        `EXPECT_EQ(agu_mshr_req_data[pipe].holds_shared,
                   op.kind == KIND_DRAIN && op.lookup.hit && op.lookup.state == MESI_S,
                   "mshr holds_shared")
        if (op.kind == KIND_DRAIN && op.lookup.hit) begin
          `EXPECT_EQ(agu_mshr_req_data[pipe].shared_way, op.lookup.way, "mshr shared way")
        end
      end
      if ((op.kind == KIND_LOAD || op.kind == KIND_STORE) && op.split && live) begin
        split_outcome(op, m_wb[pipe], cross_free, load_cross_free);
      end
      op.port_valid = (op.kind == KIND_LOAD || op.kind == KIND_STORE) && (op.done || op.exception)
          && !op.hold;
      if (op.way_known && drop_hits(op.paddr[11:6], op.lookup.way)) begin
        op.way_known = 1'b0;
        cov_way_drop_data++;
      end
      data_next[pipe] = live ? op : empty_op();
    end

    // Store buffer writeback on an address pipe with nothing in DATA, pipe 1 first
    sb_wb_pipe = -1;
    if (s_sb_wb_valid) begin
      for (int pipe = ADDR_PIPE_COUNT - 1; pipe >= 0; pipe--) begin
        if (sb_wb_pipe < 0 && data_next[pipe].kind == KIND_NONE) sb_wb_pipe = pipe;
      end
      for (int pipe = 0; pipe < ADDR_PIPE_COUNT; pipe++) begin
        if (data_next[pipe].kind != KIND_NONE && data_next[1-pipe].kind == KIND_NONE) begin
          cov_sb_wb_beside[pipe]++;
        end
      end
    end
    `EXPECT_EQ(agu_sb_wb_ready, sb_wb_pipe >= 0, "store buffer writeback ready")
    if (sb_wb_pipe >= 0) begin
      data_next[sb_wb_pipe].port_valid = 1'b1;
      data_next[sb_wb_pipe].rob_tag = s_sb_wb.rob_tag;
      data_next[sb_wb_pipe].exception = s_sb_wb.exception;
      data_next[sb_wb_pipe].cause = s_sb_wb.cause;
      data_next[sb_wb_pipe].data = s_sb_wb.data;
    end

    // WB
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      model_op_t op;
      op = m_wb[pipe];
      `EXPECT_EQ(agu_lq_result_valid_wb[pipe], op.kind == KIND_LOAD && !op.hold, "lq result valid")
      `EXPECT_EQ(agu_sq_result_valid_wb[pipe], op.kind == KIND_STORE && !op.hold, "sq result valid")
      `EXPECT_EQ(agu_top_wb_valid[pipe], op.port_valid, "writeback valid")
      if (pipe == LOAD_PIPE) begin
        `EXPECT_EQ(agu_sq_result_wb[pipe], sq_result_t'(0), "no sq result on the load pipe")
        `EXPECT_EQ(agu_sq_way_wb[pipe], store_way_t'(0), "no store way on the load pipe")
      end
      if (op.kind == KIND_LOAD && !op.hold) begin
        `EXPECT_EQ(agu_lq_result_wb[pipe].index, lq_ptr_t'(op.index), "lq result index")
        `EXPECT_EQ(agu_lq_result_wb[pipe].performed, op.done, "lq result performed")
        `EXPECT_EQ(agu_lq_result_wb[pipe].exception, op.exception, "lq result exception")
        `EXPECT_EQ(agu_lq_result_wb[pipe].wait_on, op.wait_on, "lq result wait")
        `EXPECT_EQ(agu_lq_result_wb[pipe].marked, 1'b0, "lq result mark without a line event")
        `EXPECT_EQ(agu_lq_result_wb[pipe].issue_color, 2'd0, "lq result issue color")
        `EXPECT_EQ(agu_lq_result_wb[pipe].ordered, op.ordered, "lq result ordered")
        `EXPECT_EQ(agu_rchk_line_valid[pipe][rdl_rchk_pkg::MARK_WB_SECOND], op.split && op.part,
                   "second line of a split load offered in WB")
        if (op.split && op.part && op.done) begin
          `EXPECT_EQ(agu_rchk_line[pipe][rdl_rchk_pkg::MARK_WB_SECOND], op.second_line,
                     "second line of a split load")
          cov_second_line++;
        end
        if (op.done && op.split) begin
          `EXPECT_EQ(agu_lq_result_wb[pipe].second_ppn, op.second_ppn, "lq result second page")
        end
        if (op.done && op.ordered) cov_ordered++;
        if (op.done && !op.ordered) cov_unordered++;
        if (op.done) begin
          `EXPECT_EQ(agu_lq_result_wb[pipe].addr, addr_t'(op.paddr), "lq result addr")
          `EXPECT_EQ(agu_lq_result_wb[pipe].byte_mask, op.byte_mask, "lq result mask")
          for (int byte_index = 0; byte_index < 8; byte_index++) begin
            if (op.mask[byte_index]) begin
              `EXPECT_EQ(agu_lq_result_wb[pipe].lanes[byte_index*8+:8],
                         op.data[((byte_index-int'(op.paddr[2:0]))&7)*8+:8], "lq result lanes")
            end
          end
        end
      end
      if (op.way_known && drop_hits(op.paddr[11:6], op.lookup.way)) begin
        op.way_known = 1'b0;
        cov_way_drop_wb++;
      end
      if (op.kind == KIND_STORE && !op.hold && op.done && !op.split) begin
        `EXPECT_EQ(agu_sq_way_wb[pipe].known, op.way_known, "sq result way known")
        if (op.way_known) begin
          `EXPECT_EQ(agu_sq_way_wb[pipe].way, op.lookup.way, "sq result way")
          cov_way_known++;
        end
      end
      // One way field cannot name two lines, so a store across a line keeps none
      if (op.kind == KIND_STORE && !op.hold && op.done && op.split && (&op.paddr[5:3])) begin
        `EXPECT_EQ(agu_sq_way_wb[pipe].known, 1'b0, "sq result way across a line")
        cov_way_cross++;
      end
      if (op.kind == KIND_DRAIN && pipe == 0) begin
        `EXPECT_EQ(agu_sb_drain_way_wb.known, op.way_known, "drain lookup way known")
        if (op.way_known) begin
          `EXPECT_EQ(agu_sb_drain_way_wb.way, op.lookup.way, "drain lookup way")
          cov_drain_way++;
        end
      end
      if (op.kind == KIND_STORE && !op.hold) begin
        `EXPECT_EQ(agu_sq_result_wb[pipe].index, sq_ptr_t'(op.index), "sq result index")
        `EXPECT_EQ(agu_sq_result_wb[pipe].done, op.done, "sq result done")
        `EXPECT_EQ(agu_sq_result_wb[pipe].exception, op.exception, "sq result exception")
        `EXPECT_EQ(agu_sq_result_wb[pipe].wait_on, op.wait_on, "sq result wait")
        if (op.done) begin
          `EXPECT_EQ(agu_sq_result_wb[pipe].addr, addr_t'(op.paddr), "sq result addr")
          `EXPECT_EQ(agu_sq_result_wb[pipe].byte_mask, op.mask, "sq result mask")
          if (op.split) begin
            `EXPECT_EQ(agu_sq_result_wb[pipe].second_ppn, op.second_ppn, "sq result second page")
          end
        end
      end
      if (op.port_valid) begin
        `EXPECT_EQ(agu_top_wb[pipe].rob_tag, op.rob_tag, "writeback rob tag")
        `EXPECT_EQ(agu_top_wb[pipe].exception, op.exception, "writeback exception")
        if (op.exception) begin
          `EXPECT_EQ(agu_top_wb[pipe].cause, op.cause, "writeback cause")
        end
        `EXPECT_EQ(agu_top_wb[pipe].data, op.data, "writeback data")
      end
    end
    // A drain writes only while its entry is the head, and otherwise ends as a retry
    drain_in_order = sb_index_t'(m_wb[0].index) == s_drain_head;
    `EXPECT_EQ(agu_sb_drain_result_valid_wb, m_wb[0].kind == KIND_DRAIN, "drain result valid")
    `EXPECT_EQ(agu_dc_drain_write_valid_wb, m_wb[0].kind == KIND_DRAIN && m_wb[0].done
               && drain_in_order, "drain write valid")
    if (m_wb[0].kind == KIND_DRAIN) begin
      `EXPECT_EQ(agu_sb_drain_result_wb.index, sb_index_t'(m_wb[0].index), "drain index")
      `EXPECT_EQ(agu_sb_drain_result_wb.done, m_wb[0].done && drain_in_order, "drain done")
      `EXPECT_EQ(agu_sb_drain_result_wb.wait_on, drain_in_order ? m_wb[0].wait_on : DRAIN_RETRY,
                "drain wait")
      if (!drain_in_order) cov_drain_behind++;
      if (m_wb[0].done && drain_in_order) begin
        `EXPECT_EQ(agu_dc_drain_write_wb, dc_drain_write_t'({
                   m_wb[0].paddr[11:6], m_wb[0].lookup.way, m_wb[0].mask}), "drain write")
      end
    end

    // Advance
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      m_wb[pipe]   = data_next[pipe];
      m_data[pipe] = tag_next[pipe];
      m_tag[pipe]  = ag_op[pipe];
      m_second[pipe] = ((ag_op[pipe].kind == KIND_LOAD || ag_op[pipe].kind == KIND_STORE)
          && ag_op[pipe].split && !ag_op[pipe].part) ? second_part(ag_op[pipe]) : empty_op();
    end
  endtask

  // The model runs once a cycle, between the settled stimulus and the next edge
  always @(negedge clk_i) begin
    if (rst_ni) begin
      model_cycle();
    end
  end

  task automatic model_reset();
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      m_tag[pipe]  = empty_op();
      m_data[pipe] = empty_op();
      m_wb[pipe]   = empty_op();
      m_second[pipe] = empty_op();
    end
    m_drain_wait = 0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------------------------

  function automatic logic chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  task automatic clear_stimulus();
    s_fresh_valid = '0;
    s_fresh = '0;
    s_flush_valid = 1'b0;
    s_flush = '0;
    s_lq_valid = '0;
    s_lq = '0;
    s_sq_valid = 1'b0;
    s_sq = '0;
    s_unknown_valid = 1'b0;
    s_unknown = '0;
    s_cross_free = 2'd2;
    s_retire_ptr = '0;
    s_load_cross_free = 2'd2;
    s_oldest_load_valid = 1'b0;
    s_oldest_load = '0;
    s_drain_valid = 1'b0;
    s_drain_urgent = 1'b0;
    s_drain = '0;
    s_head_follows = 1'b1;
    s_head_other = '0;
    s_block = '0;
    dc_way_drop = '0;
    s_tlb_fault = '0;
    s_tlb_miss = '0;
    s_grant = '1;
    s_pmp = '0;
    s_accept = '1;
    s_mshr_id = '0;
    s_sb_wb_valid = 1'b0;
    s_sb_wb = '0;
    s_load_pipe_enable = 1'b1;
    s_color_held = 1'b0;
    s_fence_active = 1'b0;
    t_lookup_valid = '0;
    t_lookup_addr = '0;
    t_lookup_store = '0;
  endtask

  function automatic mem_opcode_t opcode_of(mem_op_e op, mem_size_e size, logic is_unsigned);
    mem_opcode_t opcode;
    opcode = '0;
    opcode.op = op;
    opcode.size = size;
    opcode.is_unsigned = is_unsigned;
    return opcode;
  endfunction

  // Live pointers sit in one queue window, so their order is well defined
  function automatic lq_ptr_t random_lq_ptr();
    return lq_ptr_add(lq_window_head, (LQ_INDEX_WIDTH + 1)'($urandom_range(LQ_DEPTH - 1)));
  endfunction

  function automatic sq_ptr_t random_sq_ptr();
    return sq_ptr_add(sq_window_head, (SQ_INDEX_WIDTH + 1)'($urandom_range(SQ_DEPTH - 1)));
  endfunction

  // A flush pointer one full lap ahead of the head reads as older than the head, so it is left out
  function automatic flush_t random_flush();
    return
    '{
        lq_index: lq_ptr_add(lq_window_head, (LQ_INDEX_WIDTH + 1)'($urandom_range(LQ_DEPTH - 1))),
        sq_index: sq_ptr_add(sq_window_head, (SQ_INDEX_WIDTH + 1)'($urandom_range(SQ_DEPTH - 1)))
    }
    ;
  endfunction

  function automatic mem_size_e random_size();
    return mem_size_e'($urandom_range(3));
  endfunction

  // An aligned-fitting VA in one of the pool lines
  function automatic logic [63:0] pool_vaddr(mem_size_e size);
    logic [63:0] vaddr;
    logic [ 2:0] offset;
    logic [ 2:0] dw;
    dw = chance(50) ? 3'd0 : 3'($urandom);
    offset = 3'($urandom) & ~3'((1 << int'(size)) - 1);
    vaddr = {24'd0, pool[$urandom_range(POOL_LINES-1)], dw, offset};
    return vaddr;
  endfunction

  function automatic addr_t pool_addr(mem_size_e size);
    return addr_t'(pool_vaddr(size));
  endfunction

  function automatic logic [63:0] random_vaddr(mem_size_e size);
    int pick;
    pick = $urandom_range(99);
    if (pick < 84) return pool_vaddr(size);
    if (pick < 90) return pool_vaddr(size) | 64'(3'($urandom));
    if (pick < 92) return {$urandom, $urandom};
    if (pick < 94) return pool_vaddr(size) | 64'hff8 | 64'(3'($urandom));
    if (pick < 98) return {24'd0, pool[POOL_LINES-2], 3'd7, 3'($urandom)};
    return pool_vaddr(size) | {1'b1, 63'd0};
  endfunction

  function automatic addr_issue_t issue_for(queue_e target, logic [QUEUE_PTR_WIDTH-1:0] index,
                                            logic [63:0] vaddr);
    addr_issue_t issue;
    logic [11:0] offset;
    offset = 12'($urandom);
    issue.target = target;
    issue.index = index;
    issue.offset = offset;
    issue.base = vaddr - {{52{offset[11]}}, offset};
    return issue;
  endfunction

  task automatic randomize_tables();
    data_salt = {$urandom, $urandom};
    lq_window_head = '{wrap: 1'($urandom), index: LQ_INDEX_WIDTH'($urandom_range(LQ_DEPTH - 1))};
    sq_window_head = '{wrap: 1'($urandom), index: SQ_INDEX_WIDTH'($urandom_range(SQ_DEPTH - 1))};
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      lq_info_mem[entry] = '{
          rob_tag: rob_tag_t'($urandom),
          opcode: opcode_of(MEM_LOAD, random_size(), 1'($urandom)),
          sq_boundary: random_sq_ptr(),
          mdp_index: mdp_index_t'($urandom)
      };
    end
    for (int entry = 0; entry < SQ_DEPTH; entry++) begin
      sq_info_mem[entry] = '{
          rob_tag: rob_tag_t'($urandom),
          opcode: opcode_of(MEM_STORE, random_size(), 1'b0),
          mdp_index: mdp_index_t'($urandom)
      };
    end
    for (int set = 0; set < SET_COUNT; set++) begin
      for (int way = 0; way < WAY_COUNT; way++) begin
        cache_state[set][way] = MESI_I;
        cache_tag[set][way]   = cache_tag_t'($urandom);
      end
    end
    for (int line = 0; line < POOL_LINES; line++) begin
      pool[line] = {cache_tag_t'($urandom), SET_INDEX_WIDTH'(line * 5)};
      // The last two pool lines end one page and start the next, for accesses across a page
      if (line == POOL_LINES - 2) pool[line][5:0] = '1;
      if (line == POOL_LINES - 1) pool[line] = {pool[line-1][33:6] + 28'd1, 6'd0};
      if (chance(70) || line >= POOL_LINES - 2) begin
        int way;
        way = $urandom_range(WAY_COUNT - 1);
        cache_tag[pool[line][5:0]][way] = pool[line][33:6];
        cache_state[pool[line][5:0]][way] = mesi_e'($urandom_range(1, 3));
      end
    end
    randomize_stores();
  endtask

  task automatic randomize_stores();
    for (int entry = 0; entry < SQ_STORES; entry++) begin
      sq_stores[entry] = '{
          valid: chance(60),
          ptr: random_sq_ptr(),
          dw: DW_ADDR_WIDTH'(pool_vaddr(SIZE_BYTE) >> 3),
          mask: byte_mask_t'($urandom_range(1, 255)),
          data: {$urandom, $urandom},
          data_valid: chance(70)
      };
    end
    for (int entry = 0; entry < SB_DEPTH; entry++) begin
      sb_stores[entry] = '{
          valid: chance(50),
          dw: DW_ADDR_WIDTH'(pool_vaddr(SIZE_BYTE) >> 3),
          mask: chance(50) ? 8'hFF : byte_mask_t'($urandom_range(1, 255)),
          data: {$urandom, $urandom}
      };
    end
  endtask

  task automatic clear_stores();
    for (int entry = 0; entry < SQ_STORES; entry++) sq_stores[entry].valid = 1'b0;
    for (int entry = 0; entry < SB_DEPTH; entry++) sb_stores[entry].valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Cycle control
  // ---------------------------------------------------------------------------------------------

  task automatic settle();
    #1;
  endtask

  task automatic finish_cycle();
    @(posedge clk_i);
    #1;
    cycle++;
  endtask

  task automatic step();
    settle();
    finish_cycle();
  endtask

  task automatic apply_reset(int cycles);
    rst_ni = 1'b0;
    clear_stimulus();
    model_reset();
    repeat (cycles) begin
      settle();
      if (agu_top_wb_valid != '0 || agu_lq_result_valid_wb != '0 || agu_sb_drain_result_valid_wb)
      begin
        note_error("result valid during reset");
      end
      finish_cycle();
    end
    rst_ni = 1'b1;
  endtask

  task automatic start_case(string name);
    errors = 0;
    first_error = "";
    cycle = 0;
    $display("agu.%s: start", name);
    clear_stimulus();
    s_ctx = '{priv: PRIV_MACHINE, mode: SATP_BARE, asid: '0, sum: 1'b0, mxr: 1'b0};
    randomize_tables();
    apply_reset(3);
  endtask

  task automatic end_case(string name, string extra_failure);
    // Let the pipes drain so the model sees every result
    clear_stimulus();
    repeat (6) step();
    if (extra_failure != "" && errors == 0) begin
      errors = 1;
      first_error = extra_failure;
    end
    if (errors == 0) begin
      $display("TEST agu.%s PASS", name);
    end else begin
      $display("TEST agu.%s FAIL %0d mismatches, first at %s", name, errors, first_error);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------------------------

  // A line placed in the cache in state M, way 3
  function automatic logic [63:0] owned_line_vaddr();
    return {24'd0, pool[0], 6'd0};
  endfunction

  task automatic place_line(line_addr_t line, mesi_e state, int way);
    for (int other = 0; other < WAY_COUNT; other++) begin
      if (cache_tag[line[5:0]][other] == line[33:6]) cache_state[line[5:0]][other] = MESI_I;
    end
    cache_tag[line[5:0]][way]   = line[33:6];
    cache_state[line[5:0]][way] = state;
  endtask

  task automatic case_load_to_use();
    string failure;
    int checked;
    failure = "";
    checked = 0;
    start_case("load_to_use");
    clear_stores();
    place_line(pool[0], MESI_M, 3);
    for (int size_index = 0; size_index < 4; size_index++) begin
      for (int offset = 0; offset < 8; offset += (1 << size_index)) begin
        for (int zero_extend = 0; zero_extend < 2; zero_extend++) begin
          int pipe;
          int slot;
          logic [63:0] vaddr;
          data_t expected;
          data_t word;
          pipe = (offset / (1 << size_index) + zero_extend) % PIPE_COUNT;
          slot = 4 + 2 * size_index + zero_extend;
          vaddr = owned_line_vaddr() | 64'(offset) | 64'(8 * zero_extend);
          lq_info_mem[slot].opcode = opcode_of(MEM_LOAD, mem_size_e'(size_index), 1'(zero_extend));
          // Expected value straight from the memory word, byte by byte
          word = memory_word(vaddr[39:3]);
          expected = '0;
          for (int byte_index = 0; byte_index < (1 << size_index); byte_index++) begin
            expected[byte_index*8+:8] = word[(offset+byte_index)*8+:8];
          end
          if (zero_extend == 0 && size_index < 3 && expected[(8<<size_index)-1]) begin
            expected = expected | (~64'd0 << (8 << size_index));
          end
          // Cycle t+1 = AG
          clear_stimulus();
          s_fresh_valid[pipe] = 1'b1;
          s_fresh[pipe] = issue_for(QUEUE_LQ, QUEUE_PTR_WIDTH'(slot), vaddr);
          for (int stage = 0; stage < 4; stage++) begin
            settle();
            if (stage < 3 && agu_top_wb_valid[pipe]) failure = "writeback before t+4";
            if (stage == 3) begin
              checked++;
              if (!agu_top_wb_valid[pipe]) failure = "no writeback in t+4";
              else if (agu_top_wb[pipe].data !== expected)
                failure = $sformatf(
                    "size %0d offset %0d data %h expected %h",
                    size_index,
                    offset,
                    agu_top_wb[pipe].data,
                    expected
                );
              else if (agu_top_wb[pipe].rob_tag !== lq_info_mem[slot].rob_tag)
                failure = "wrong rob tag";
            end
            finish_cycle();
            clear_stimulus();
          end
        end
      end
    end
    $display("agu.load_to_use: %0d loads checked", checked);
    end_case("load_to_use", failure);
  endtask

  task automatic case_faults();
    string failure;
    logic [63:0] vaddr;
    failure = "";
    start_case("faults");
    lq_info_mem[1].opcode = opcode_of(MEM_LOAD, SIZE_WORD, 1'b0);
    sq_info_mem[2] = '{
        rob_tag: 7'h22,
        opcode: opcode_of(MEM_STORE, SIZE_DOUBLE, 1'b0),
        mdp_index: '0
    };
    // Bare access fault beats replays and the urgent drain
    for (int scenario = 0; scenario < 5; scenario++) begin
      logic [63:0] expected_tval;
      exc_cause_e expected_cause;
      int pipe;
      clear_stimulus();
      pipe = scenario % 2;
      case (scenario)
        0: begin
          vaddr = 64'hFFFF_FFFF_FFFF_FFF8;
          expected_cause = CAUSE_LOAD_ACCESS;
        end
        1: begin
          vaddr = 64'h0000_0100_0000_0010;
          expected_cause = CAUSE_LOAD_ACCESS;
        end
        2: begin
          vaddr = owned_line_vaddr() | 64'd6;
          expected_cause = CAUSE_LOAD_MISALIGNED;
          lq_info_mem[1].opcode = opcode_of(MEM_LR, SIZE_WORD, 1'b0);
        end
        3: begin
          s_ctx = '{priv: PRIV_SUPERVISOR, mode: SATP_SV39, asid: '0, sum: 1'b0, mxr: 1'b0};
          vaddr = 64'h0000_0040_0000_0000;
          expected_cause = CAUSE_LOAD_PAGE;
        end
        default: begin
          s_ctx = '{priv: PRIV_SUPERVISOR, mode: SATP_SV48, asid: '0, sum: 1'b0, mxr: 1'b0};
          vaddr = 64'hFFFF_0000_0000_0000;
          expected_cause = CAUSE_LOAD_PAGE;
        end
      endcase
      expected_tval = vaddr;
      // Keep the replays on the address pipes, so the fault must take one from them
      s_load_pipe_enable = 1'b0;
      s_fresh_valid[pipe] = 1'b1;
      s_fresh[pipe] = issue_for(QUEUE_LQ, 6'd1, vaddr);
      s_sq_valid = 1'b1;
      s_sq = '{
          index: 6'd3,
          info: sq_info_mem[3],
          addr: pool_addr(SIZE_DOUBLE),
          addr_fault: 1'b0,
          translated: 1'b0
      };
      s_lq_valid = 3'b011;
      s_lq[0] = '{
          index: 6'd8,
          info: lq_info_mem[8],
          addr: pool_addr(SIZE_DOUBLE),
          addr_fault: 0,
          translated: 0,
          part: '0
      };
      s_lq[1] = '{
          index: 6'd9,
          info: lq_info_mem[9],
          addr: pool_addr(SIZE_DOUBLE),
          addr_fault: 0,
          translated: 0,
          part: '0
      };
      s_lq[0].info.opcode.size = SIZE_DOUBLE;
      s_lq[1].info.opcode.size = SIZE_DOUBLE;
      s_drain_valid = pipe == 0;
      s_drain_urgent = 1'b1;
      s_drain = '{index: 2'd1, line_addr: pool[1], banks: 8'h01};
      settle();
      if (agu_lq_park_valid_ag[pipe]) failure = "faulting load parked";
      if (pipe == 0 && agu_sb_drain_grant_ag) failure = "drain beat a faulting load";
      if (agu_lq_issue_grant_ag[1]) failure = "two replays granted next to a fault";
      finish_cycle();
      clear_stimulus();
      step();
      step();
      settle();
      if (!agu_top_wb_valid[pipe] || !agu_top_wb[pipe].exception) failure = "no exception";
      else if (agu_top_wb[pipe].cause !== expected_cause)
        failure = $sformatf("cause %0d expected %0d", agu_top_wb[pipe].cause, expected_cause);
      else if (agu_top_wb[pipe].data !== expected_tval)
        failure = $sformatf("tval %h expected %h", agu_top_wb[pipe].data, expected_tval);
      finish_cycle();
      s_ctx = '{priv: PRIV_MACHINE, mode: SATP_BARE, asid: '0, sum: 1'b0, mxr: 1'b0};
      lq_info_mem[1].opcode = opcode_of(MEM_LOAD, SIZE_WORD, 1'b0);
    end
    // A store whose doubleword is crossed splits and writes back once, in t+4, without a fault
    clear_stimulus();
    vaddr = owned_line_vaddr() | 64'd4;
    s_fresh_valid[1] = 1'b1;
    s_fresh[1] = issue_for(QUEUE_SQ, 6'd2, vaddr);
    step();
    clear_stimulus();
    step();
    step();
    settle();
    if (agu_top_wb_valid[1] || agu_sq_result_valid_wb[1]) failure = "split store reported its first part";
    finish_cycle();
    settle();
    if (!agu_top_wb_valid[1] || agu_top_wb[1].exception || agu_top_wb[1].data !== '0
        || agu_top_wb[1].rob_tag !== 7'h22 || !agu_sq_result_valid_wb[1]
        || !agu_sq_result_wb[1].done || agu_sq_result_wb[1].byte_mask !== 8'hff
        || agu_sq_result_wb[1].addr !== addr_t'(vaddr)) begin
      failure = "split store writeback";
    end
    finish_cycle();
    end_case("faults", failure);
  endtask

  task automatic case_split_load();
    string failure;
    int checked;
    failure = "";
    checked = 0;
    start_case("split_load");
    clear_stores();
    place_line(pool[0], MESI_M, 3);
    place_line(pool[0] + 1'b1, MESI_M, 4);
    for (int size_index = 1; size_index < 4; size_index++) begin
      for (int offset = 1; offset < 8; offset++) begin
        for (int dw = 0; dw < 8; dw += 7) begin
          int pipe;
          int slot;
          logic [63:0] vaddr;
          data_t expected;
          if (offset + (1 << size_index) <= 8) continue;
          pipe = (offset + dw) % PIPE_COUNT;
          slot = 4 + 2 * size_index + (dw / 7);
          vaddr = owned_line_vaddr() + 64'(8 * dw + offset);
          lq_info_mem[slot].opcode = opcode_of(MEM_LOAD, mem_size_e'(size_index), 1'b0);
          lq_info_mem[slot + 1].opcode = opcode_of(MEM_LOAD, SIZE_DOUBLE, 1'b0);
          // Expected value byte by byte from the memory words of both doublewords
          expected = '0;
          for (int byte_index = 0; byte_index < (1 << size_index); byte_index++) begin
            logic [63:0] byte_addr;
            data_t word;
            byte_addr = vaddr + 64'(byte_index);
            word = memory_word(byte_addr[39:3]);
            expected[byte_index*8+:8] = word[byte_addr[2:0]*8+:8];
          end
          if (size_index < 3 && expected[(8<<size_index)-1]) begin
            expected = expected | (~64'd0 << (8 << size_index));
          end
          // Cycle t+1 = AG of the first part, t+2 = AG of the second part
          clear_stimulus();
          s_fresh_valid[pipe] = 1'b1;
          s_fresh[pipe] = issue_for(QUEUE_LQ, QUEUE_PTR_WIDTH'(slot), vaddr);
          for (int stage = 0; stage < 5; stage++) begin
            settle();
            if (stage == 1 && !agu_lq_park_valid_ag[pipe]) begin
              failure = "a fresh load beside the second part was not parked";
            end
            if (stage < 4 && agu_top_wb_valid[pipe]) failure = "split load wrote back before t+5";
            if (stage == 4) begin
              checked++;
              if (!agu_top_wb_valid[pipe]) failure = "no split load writeback in t+5";
              else if (agu_top_wb[pipe].data !== expected)
                failure = $sformatf(
                    "size %0d address %h data %h expected %h",
                    size_index,
                    vaddr,
                    agu_top_wb[pipe].data,
                    expected
                );
            end
            finish_cycle();
            clear_stimulus();
            if (stage == 0) begin
              s_fresh_valid[pipe] = 1'b1;
              s_fresh[pipe] = issue_for(QUEUE_LQ, QUEUE_PTR_WIDTH'(slot + 1), owned_line_vaddr());
            end
          end
        end
      end
    end
    $display("agu.split_load: %0d split loads checked", checked);

    // Loads across a page boundary, and a second part beyond the Bare range
    place_line({pool[0][33:6], 6'h3F}, MESI_M, 5);
    place_line({pool[0][33:6] + 1'b1, 6'h00}, MESI_M, 6);
    for (int scenario = 0; scenario < 4; scenario++) begin
      logic [63:0] vaddr;
      data_t expected;
      mem_size_e size;
      size = scenario == 3 ? SIZE_WORD : mem_size_e'(scenario + 1);
      vaddr = scenario == 3 ? 64'h0000_00FF_FFFF_FFFE : {24'd0, pool[0][33:6], 6'h3F, 6'h3F};
      lq_info_mem[21].opcode = opcode_of(MEM_LOAD, size, 1'b1);
      expected = '0;
      for (int byte_index = 0; byte_index < access_bytes(size); byte_index++) begin
        logic [63:0] byte_addr;
        data_t word;
        byte_addr = vaddr + 64'(byte_index);
        word = memory_word(byte_addr[39:3]);
        expected[byte_index*8+:8] = word[byte_addr[2:0]*8+:8];
      end
      clear_stimulus();
      s_fresh_valid[1] = 1'b1;
      s_fresh[1] = issue_for(QUEUE_LQ, 6'd21, vaddr);
      for (int stage = 0; stage < 5; stage++) begin
        settle();
        if (stage == 4) begin
          checked++;
          if (!agu_top_wb_valid[1]) failure = "no page-crossing writeback in t+5";
          else if (scenario == 3 && (!agu_top_wb[1].exception
                   || agu_top_wb[1].cause !== CAUSE_LOAD_ACCESS
                   || agu_top_wb[1].data !== 64'h0000_0100_0000_0000))
            failure = "second part beyond the Bare range did not fault with its own tval";
          else if (scenario != 3 && agu_top_wb[1].data !== expected)
            failure = $sformatf("page-crossing load %h data %h expected %h", vaddr,
                                agu_top_wb[1].data, expected);
        end
        finish_cycle();
        clear_stimulus();
      end
    end
    lq_info_mem[21].opcode = opcode_of(MEM_LOAD, SIZE_WORD, 1'b0);

    // A store in WB meets the first part of a split load in DATA. The load passed TAG a cycle
    // before the store's address was written, so it must retry unless it is ordered. The load
    // comes as an LQ replay, which the pipe takes whatever the older store addresses.
    for (int scenario = 0; scenario < 2; scenario++) begin
      logic ordered;
      logic retried;
      ordered = scenario == 1;
      retried = 1'b0;
      lq_info_mem[22].opcode = opcode_of(MEM_LOAD, SIZE_DOUBLE, 1'b0);
      lq_info_mem[22].sq_boundary = 6'd10;
      sq_info_mem[3].opcode = opcode_of(MEM_STORE, SIZE_BYTE, 1'b0);
      for (int stage = 0; stage < 7; stage++) begin
        clear_stimulus();
        s_unknown_valid = !ordered;
        s_unknown = 6'd5;
        if (stage == 0) begin
          s_fresh_valid[0] = 1'b1;
          s_fresh[0] = issue_for(QUEUE_SQ, 6'd3, owned_line_vaddr() + 64'd6);
        end
        if (stage == 1) begin
          s_lq_valid[0] = 1'b1;
          s_lq[0] = '{
              index: lq_ptr_t'(6'd22),
              info: lq_info_mem[22],
              addr: addr_t'(owned_line_vaddr() + 64'd5),
              addr_fault: 1'b0,
              translated: 1'b0,
              part: '0
          };
        end
        settle();
        if (stage == 5) begin
          checked++;
          if (!agu_lq_result_valid_wb[0]) begin
            failure = "no result of the split load beside the store";
          end else begin
            retried = !agu_lq_result_wb[0].performed &&
                (agu_lq_result_wb[0].wait_on.kind == WAIT_RETRY);
            if (retried == ordered) begin
              failure = $sformatf("split load beside a store in WB, ordered %0b, retried %0b",
                                  ordered, retried);
            end
          end
        end
        finish_cycle();
      end
      $display("agu.split_load: first part meets a store in WB, ordered %0b, retried %0b",
               ordered, retried);
    end
    clear_stimulus();

    // Misaligned atomics
    for (int scenario = 0; scenario < 3; scenario++) begin
      logic [63:0] vaddr;
      exc_cause_e expected_cause;
      mem_op_e op;
      op = scenario == 0 ? MEM_LR : (scenario == 1 ? MEM_SC : MEM_AMO);
      expected_cause = scenario == 0 ? CAUSE_LOAD_MISALIGNED : CAUSE_STORE_MISALIGNED;
      vaddr = owned_line_vaddr() | (scenario == 1 ? 64'd6 : 64'(2 + scenario));
      lq_info_mem[20].opcode = opcode_of(op, scenario == 2 ? SIZE_DOUBLE : SIZE_WORD, 1'b0);
      clear_stimulus();
      s_fresh_valid[0] = 1'b1;
      s_fresh[0] = issue_for(QUEUE_LQ, 6'd20, vaddr);
      for (int stage = 0; stage < 4; stage++) begin
        settle();
        if (stage == 3) begin
          if (!agu_top_wb_valid[0] || !agu_top_wb[0].exception) failure = "atomic did not fault";
          else if (agu_top_wb[0].cause !== expected_cause || agu_top_wb[0].data !== vaddr)
            failure = $sformatf("atomic cause %0d tval %h", agu_top_wb[0].cause, agu_top_wb[0].data);
        end
        finish_cycle();
        clear_stimulus();
      end
    end
    lq_info_mem[20].opcode = opcode_of(MEM_LOAD, SIZE_WORD, 1'b0);
    end_case("split_load", failure);
  endtask

  // Translated loads at the edges of the canonical range, each reached from a base on the other
  // side of the edge, so that the carry into the upper bits and the offset sign differ
  task automatic case_range_edges();
    string failure;
    int checked;
    logic [63:0] edges[6];
    logic [11:0] offsets[4];
    failure = "";
    checked = 0;
    start_case("range_edges");
    lq_info_mem[1].opcode = opcode_of(MEM_LOAD, SIZE_BYTE, 1'b0);
    offsets = '{12'h7F0, 12'h010, 12'hFF0, 12'h810};
    for (int mode = 0; mode < 2; mode++) begin
      int top;
      top = (mode == 0) ? 38 : 47;
      edges = '{
          (64'd1 << top) - 64'd1,
          64'd1 << top,
          -(64'd1 << top),
          -(64'd1 << top) - 64'd1,
          64'hFFFF_FFFF_FFFF_FFF8,
          64'd8
      };
      foreach (edges[e]) begin
        foreach (offsets[o]) begin
          int pipe;
          logic range_fault;
          pipe = (e + o) % PIPE_COUNT;
          range_fault = !same_bits(edges[e], top);

          // Issue the load with the chosen offset, base on the far side of the edge
          clear_stimulus();
          s_ctx = '{priv: PRIV_SUPERVISOR, mode: (mode == 0) ? SATP_SV39 : SATP_SV48, asid: '0,
                    sum: 1'b0, mxr: 1'b0};
          s_fresh_valid[pipe] = 1'b1;
          s_fresh[pipe] = '{
              target: QUEUE_LQ,
              index: 6'd1,
              offset: offsets[o],
              base: edges[e] - {{52{offsets[o][11]}}, offsets[o]}
          };
          settle();
          finish_cycle();
          clear_stimulus();
          step();
          step();

          // Expect a page fault with the VA in tval exactly outside the range
          settle();
          checked++;
          if (range_fault && (!agu_top_wb_valid[pipe] || !agu_top_wb[pipe].exception
                              || agu_top_wb[pipe].cause !== CAUSE_LOAD_PAGE
                              || agu_top_wb[pipe].data !== edges[e]))
            failure = $sformatf("no page fault for %h with offset %h", edges[e], offsets[o]);
          if (!range_fault && agu_top_wb_valid[pipe] && agu_top_wb[pipe].exception)
            failure = $sformatf("page fault for canonical %h with offset %h", edges[e], offsets[o]);
          finish_cycle();
          clear_stimulus();
          repeat (4) step();
        end
      end
    end
    s_ctx = '{priv: PRIV_MACHINE, mode: SATP_BARE, asid: '0, sum: 1'b0, mxr: 1'b0};
    lq_info_mem[1].opcode = opcode_of(MEM_LOAD, SIZE_WORD, 1'b0);
    $display("agu.range_edges: %0d loads checked", checked);
    end_case("range_edges", failure);
  endtask

  task automatic case_priority();
    string failure;
    failure = "";
    start_case("priority");
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      lq_info_mem[entry].opcode.size = SIZE_DOUBLE;
    end
    for (int entry = 0; entry < SQ_DEPTH; entry++) begin
      sq_info_mem[entry].opcode.size = SIZE_DOUBLE;
    end

    // Urgent drain, store replay, two load replays and two fresh loads, with the load pipe off
    // so that the address pipes alone are arbitrated
    clear_stimulus();
    s_load_pipe_enable = 1'b0;
    s_drain_valid = 1'b1;
    s_drain_urgent = 1'b1;
    s_drain = '{index: 2'd2, line_addr: pool[2], banks: 8'h0F};
    s_sq_valid = 1'b1;
    s_sq = '{index: 6'd5, info: sq_info_mem[5], addr: pool_addr(SIZE_DOUBLE), addr_fault: 1'b0, translated: 1'b0};
    s_lq_valid = 3'b011;
    s_lq[0] = '{index: 6'd3, info: lq_info_mem[3], addr: pool_addr(SIZE_DOUBLE), addr_fault: 0, translated: 0, part: '0};
    s_lq[1] = '{index: 6'd4, info: lq_info_mem[4], addr: pool_addr(SIZE_DOUBLE), addr_fault: 0, translated: 0, part: '0};
    s_fresh_valid = 3'b011;
    s_fresh[0] = issue_for(QUEUE_LQ, 6'd10, pool_vaddr(SIZE_DOUBLE));
    s_fresh[1] = issue_for(QUEUE_LQ, 6'd11, pool_vaddr(SIZE_DOUBLE));
    settle();
    if (!agu_sb_drain_grant_ag || !agu_sq_issue_grant_ag || agu_lq_issue_grant_ag != 3'b000
        || agu_lq_park_valid_ag != 3'b011) begin
      failure = "drain then store replay expected";
    end
    finish_cycle();

    // No drain: store replay and the oldest load replay, fresh loads parked
    s_drain_valid = 1'b0;
    settle();
    if (!agu_sq_issue_grant_ag || agu_lq_issue_grant_ag != 3'b001 || agu_lq_park_valid_ag != 3'b011)
    begin
      failure = "store and oldest load replay expected";
    end
    finish_cycle();

    // Pipe 1 tag port blocked: the store replay takes it, the load replay takes pipe 0
    s_block = 3'b010;
    settle();
    if (!agu_sq_issue_grant_ag || agu_lq_issue_grant_ag != 3'b001
        || agu_dc_tag_read_valid_ag != 3'b001 || agu_tlb_lookup_store_ag != 3'b010) begin
      failure = "store replay should move to the blocked pipe";
    end
    finish_cycle();

    // Load replays only: fresh loads lose both pipes
    s_block = 3'b000;
    s_sq_valid = 1'b0;
    settle();
    if (agu_lq_issue_grant_ag != 3'b011 || agu_lq_park_valid_ag != 3'b011) begin
      failure = "both load replays expected";
    end
    finish_cycle();

    // One replay: fresh slot 1 keeps its pipe, fresh slot 0 parks
    s_lq_valid = 3'b001;
    settle();
    if (agu_lq_issue_grant_ag != 3'b001 || agu_lq_park_valid_ag != 3'b001) begin
      failure = "fresh slot 1 should start";
    end
    finish_cycle();

    // Both tag ports blocked: loads wait, a fresh store still starts
    s_block = 3'b011;
    s_fresh[1] = issue_for(QUEUE_SQ, 6'd7, pool_vaddr(SIZE_DOUBLE));
    settle();
    if (agu_lq_issue_grant_ag != 3'b000 || agu_lq_park_valid_ag != 3'b001
        || agu_sq_park_valid_ag != 3'b000 || agu_tlb_lookup_valid_ag != 3'b010) begin
      failure = "blocked tag ports mishandled";
    end
    finish_cycle();

    // Ineligible fresh load parks with its VA on an idle pipe
    clear_stimulus();
    s_load_pipe_enable = 1'b0;
    lq_info_mem[12].sq_boundary = '{wrap: 1'b0, index: 5'd10};
    s_unknown_valid = 1'b1;
    s_unknown = '{wrap: 1'b0, index: 5'd9};
    s_fresh_valid = 3'b001;
    s_fresh[0] = issue_for(QUEUE_LQ, 6'd12, pool_vaddr(SIZE_DOUBLE));
    settle();
    if (!agu_lq_park_valid_ag[0] || agu_dc_tag_read_valid_ag[0]
        || agu_lq_park_ag[0].addr != 48'(s_fresh[0].base + {{52{s_fresh[0].offset[11]}},
                                                            s_fresh[0].offset})) begin
      failure = "ineligible load should park with its VA";
    end
    finish_cycle();

    // The same load is eligible once the unknown store is not older than its boundary
    s_unknown = '{wrap: 1'b0, index: 5'd10};
    settle();
    if (agu_lq_park_valid_ag[0] || !agu_dc_tag_read_valid_ag[0]) begin
      failure = "eligible load should start";
    end
    finish_cycle();
    end_case("priority", failure);
  endtask

  task automatic case_flush();
    string failure;
    int seen[int];
    failure = "";
    start_case("flush");
    clear_stores();
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      lq_info_mem[entry].opcode.size = SIZE_DOUBLE;
    end
    // Loads 0..7 enter two per cycle, then a flush at load 4 with more loads arriving
    for (int pair = 0; pair < 4; pair++) begin
      clear_stimulus();
      s_fresh_valid = 3'b011;
      s_fresh[0] = issue_for(QUEUE_LQ, QUEUE_PTR_WIDTH'(2 * pair), pool_vaddr(SIZE_DOUBLE));
      s_fresh[1] = issue_for(QUEUE_LQ, QUEUE_PTR_WIDTH'(2 * pair + 1), pool_vaddr(SIZE_DOUBLE));
      if (pair == 3) begin
        s_flush_valid = 1'b1;
        s_flush = '{
            lq_index: '{wrap: 1'b0, index: 5'd4},
            sq_index: '{wrap: 1'b0, index: 5'd0}
        };
        s_lq_valid = 3'b011;
        s_lq[0] = '{
            index: 6'd2,
            info: lq_info_mem[2],
            addr: pool_addr(SIZE_DOUBLE),
            addr_fault: 0,
            translated: 0,
            part: '0
        };
        s_lq[1] = '{
            index: 6'd5,
            info: lq_info_mem[5],
            addr: pool_addr(SIZE_DOUBLE),
            addr_fault: 0,
            translated: 0,
            part: '0
        };
        s_drain_valid = 1'b1;
        s_drain_urgent = 1'b1;
        s_drain = '{index: 2'd0, line_addr: pool[3], banks: 8'h01};
      end
      settle();
      if (pair == 3) begin
        if (agu_lq_park_valid_ag != 3'b000) failure = "flushed fresh load parked";
        if (agu_lq_issue_grant_ag[1]) failure = "flushed replay granted";
        if (!agu_lq_issue_grant_ag[0]) failure = "older replay not granted in the flush cycle";
        if (!agu_sb_drain_grant_ag) failure = "drain not granted in the flush cycle";
      end
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        if (agu_lq_result_valid_wb[pipe]) seen[int'(agu_lq_result_wb[pipe].index)] = 1;
      end
      finish_cycle();
    end
    clear_stimulus();
    for (int wait_cycle = 0; wait_cycle < 6; wait_cycle++) begin
      settle();
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        if (agu_lq_result_valid_wb[pipe]) seen[int'(agu_lq_result_wb[pipe].index)] = 1;
      end
      finish_cycle();
    end
    // Loads 0 and 1 were in WB at the flush, 2 and 3 in DATA; 2 also replayed
    for (int index = 0; index < 8; index++) begin
      if ((index < 4) != seen.exists(index)) begin
        failure = $sformatf("load %0d %s", index, seen.exists(index) ? "survived" : "was lost");
      end
    end
    end_case("flush", failure);
  endtask

  task automatic case_drain_fairness();
    string failure;
    int losses;
    int worst;
    int grants;
    failure = "";
    losses  = 0;
    worst   = 0;
    grants  = 0;
    start_case("drain_fairness");
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      lq_info_mem[entry].opcode.size = SIZE_DOUBLE;
    end
    for (int entry = 0; entry < SQ_DEPTH; entry++) begin
      sq_info_mem[entry].opcode.size = SIZE_DOUBLE;
    end
    for (int count = 0; count < 2000; count++) begin
      clear_stimulus();
      // Replays and fresh loads keep both pipes busy every cycle
      s_sq_valid = chance(50);
      s_sq = '{
          index: random_sq_ptr(),
          info: sq_info_mem[3],
          addr: pool_addr(SIZE_DOUBLE),
          addr_fault: 1'b0,
          translated: 1'b0
      };
      s_lq_valid = 3'b011;
      s_lq[0] = '{
          index: 6'd1,
          info: lq_info_mem[1],
          addr: pool_addr(SIZE_DOUBLE),
          addr_fault: 0,
          translated: 0,
          part: '0
      };
      s_lq[1] = '{
          index: 6'd2,
          info: lq_info_mem[2],
          addr: pool_addr(SIZE_DOUBLE),
          addr_fault: 0,
          translated: 0,
          part: '0
      };
      s_fresh_valid = 3'b011;
      s_fresh[0] = issue_for(QUEUE_LQ, 6'd3, pool_vaddr(SIZE_DOUBLE));
      s_fresh[1] = issue_for(QUEUE_LQ, 6'd4, pool_vaddr(SIZE_DOUBLE));
      s_drain_valid = 1'b1;
      s_drain = '{index: 2'd1, line_addr: pool[$urandom_range(POOL_LINES-1)], banks: 8'h03};
      s_grant = 3'($urandom);
      settle();
      if (!drain_held(s_drain.banks)) begin
        if (agu_sb_drain_grant_ag) begin
          grants++;
          losses = 0;
        end else begin
          losses++;
          if (losses > worst) worst = losses;
        end
      end
      finish_cycle();
    end
    $display("agu.drain_fairness: %0d drains granted, longest wait %0d cycles", grants, worst);
    if (worst >= DRAIN_LIMIT) failure = $sformatf("drain waited %0d cycles", worst);
    if (grants == 0) failure = "no drain granted";
    end_case("drain_fairness", failure);
  endtask

  task automatic case_tlb_bare();
    string failure;
    addr_t [PIPE_COUNT-1:0] last;
    logic [PIPE_COUNT-1:0] seen;
    failure = "";
    seen = '0;
    start_case("tlb_bare");
    for (int count = 0; count < 1000; count++) begin
      clear_stimulus();
      t_lookup_valid = 3'($urandom);
      t_lookup_addr  = 144'({$urandom, $urandom, $urandom, $urandom, $urandom});
      // The load pipe never looks up a store
      t_lookup_store = 3'($urandom) & {1'b0, {ADDR_PIPE_COUNT{1'b1}}};
      settle();
      // The address of a lookup shows in the cycle after it only
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        if (seen[pipe] && t_paddr[pipe] !== last[pipe][PADDR_WIDTH-1:0]) begin
          failure = $sformatf("paddr %h expected %h", t_paddr[pipe], last[pipe][39:0]);
        end
        if (t_fault[pipe] || t_miss[pipe] || t_pmp[pipe]) failure = "fault in Bare mode";
      end
      if (t_walk_valid) failure = "walk requested in Bare mode";
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        seen[pipe] = t_lookup_valid[pipe];
        last[pipe] = t_lookup_addr[pipe];
      end
      finish_cycle();
    end
    end_case("tlb_bare", failure);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------------------------

  function automatic writeback_t random_writeback();
    writeback_t offer;
    offer.rob_tag = rob_tag_t'($urandom);
    offer.exception = chance(20);
    offer.cause = offer.exception ? CAUSE_STORE_ACCESS : exc_cause_e'(0);
    offer.data = {$urandom, $urandom};
    return offer;
  endfunction

  // Store buffer writebacks offered while loads and stores hold one pipe, both or neither
  task automatic case_store_writeback();
    string failure;
    writeback_t offer;
    int accepted;
    failure  = "";
    accepted = 0;
    start_case("store_writeback");
    clear_stores();
    place_line(pool[0], MESI_M, 3);
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) cov_sb_wb_beside[pipe] = 0;
    for (int slot = 4; slot < 8; slot++) begin
      lq_info_mem[slot].opcode = opcode_of(MEM_LOAD, SIZE_DOUBLE, 1'b0);
      sq_info_mem[slot].opcode = opcode_of(MEM_STORE, SIZE_DOUBLE, 1'b0);
    end
    offer = random_writeback();
    for (int round = 0; round < 400; round++) begin
      int busy;
      busy = int'($urandom_range(3));
      clear_stimulus();

      // Issue a load or store on each busy pipe
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        if (busy[pipe]) begin
          int slot;
          logic [63:0] vaddr;
          slot = 4 + 2 * pipe + int'($urandom_range(1));
          vaddr = owned_line_vaddr() | {58'd0, 6'(8 * (slot - 4))};
          s_fresh_valid[pipe] = 1'b1;
          s_fresh[pipe] =
              issue_for(chance(50) ? QUEUE_LQ : QUEUE_SQ, QUEUE_PTR_WIDTH'(slot), vaddr);
        end
      end

      // Offer the writeback, keeping it until taken
      s_sb_wb_valid = chance(80);
      s_sb_wb = offer;
      settle();
      if (s_sb_wb_valid && agu_sb_wb_ready) begin
        accepted++;
        offer = random_writeback();
      end
      finish_cycle();
    end
    $display(
        "agu.store_writeback: %0d writebacks taken, %0d offers beside pipe 0, %0d beside pipe 1",
        accepted, cov_sb_wb_beside[0], cov_sb_wb_beside[1]);
    if (cov_sb_wb_beside[0] == 0 || cov_sb_wb_beside[1] == 0) begin
      failure = "no writeback offered while exactly one pipe held a load or store in DATA";
    end
    end_case("store_writeback", failure);
  endtask

  task automatic case_random(string name, int cycles);
    string failure;
    logic drain_pending;
    logic drain_busy_tb;
    int resets;
    failure = "";
    drain_pending = 1'b0;
    drain_busy_tb = 1'b0;
    resets = 0;
    start_case(name);
    for (int count = 0; count < cycles; count++) begin
      // Reset in the middle of traffic
      if (count > 100 && chance(1) && chance(20)) begin
        apply_reset(1 + $urandom_range(2));
        randomize_tables();
        drain_pending = 1'b0;
        drain_busy_tb = 1'b0;
        resets++;
      end
      if (count % 97 == 0) randomize_stores();
      if (count % 61 == 0) begin
        lq_window_head = lq_ptr_add(lq_window_head, 6'($urandom_range(8)));
        sq_window_head = sq_ptr_add(sq_window_head, 6'($urandom_range(6)));
      end
      if (count % 500 == 0) begin
        case ($urandom_range(
            3
        ))
          0: s_ctx = '{priv: PRIV_SUPERVISOR, mode: SATP_SV39, asid: '0, sum: 1'b0, mxr: 1'b0};
          1: s_ctx = '{priv: PRIV_SUPERVISOR, mode: SATP_SV48, asid: '0, sum: 1'b0, mxr: 1'b0};
          2: s_ctx = '{priv: PRIV_USER, mode: SATP_BARE, asid: '0, sum: 1'b0, mxr: 1'b0};
          default:
          s_ctx = '{priv: PRIV_MACHINE, mode: SATP_SV39, asid: '0, sum: 1'b0, mxr: 1'b0};
        endcase
      end
      s_fresh_valid = '0;
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        queue_e target;
        logic [QUEUE_PTR_WIDTH-1:0] index;
        mem_size_e size;
        target = chance(60) ? QUEUE_LQ : QUEUE_SQ;
        // The load slot carries loads, with a rare store as a protocol error to be ignored
        if (pipe == LOAD_PIPE) target = chance(97) ? QUEUE_LQ : QUEUE_SQ;
        index = target == QUEUE_LQ ? QUEUE_PTR_WIDTH'(random_lq_ptr())
                                   : QUEUE_PTR_WIDTH'(random_sq_ptr());
        size = target == QUEUE_LQ ? lq_info_mem[index[4:0]].opcode.size
                                  : sq_info_mem[int'(index[4:0]) % SQ_DEPTH].opcode.size;
        s_fresh_valid[pipe] = chance(55);
        s_fresh[pipe] = issue_for(target, index, random_vaddr(size));
      end
      s_lq_valid = '0;
      if (chance(35)) begin
        lq_ptr_t first;
        first = lq_ptr_add(lq_window_head, 6'($urandom_range(LQ_DEPTH - 13)));
        s_lq_valid[0] = 1'b1;
        s_lq[0] = '{
            index: first,
            info: lq_info_mem[first.index],
            addr: pool_addr(lq_info_mem[first.index].opcode.size),
            addr_fault: 1'b0,
            translated: 1'b0,
            part: '0
        };
        if (chance(50)) begin
          lq_ptr_t second;
          second = lq_ptr_add(first, 6'($urandom_range(1, 8)));
          s_lq_valid[1] = 1'b1;
          s_lq[1] = '{
              index: second,
              info: lq_info_mem[second.index],
              addr: pool_addr(lq_info_mem[second.index].opcode.size),
              addr_fault: 1'b0,
              translated: 1'b0,
              part: '0
          };
          if (chance(40)) begin
            lq_ptr_t third;
            third = lq_ptr_add(second, 6'($urandom_range(1, 4)));
            s_lq_valid[2] = 1'b1;
            s_lq[2] = '{
                index: third,
                info: lq_info_mem[third.index],
                addr: pool_addr(lq_info_mem[third.index].opcode.size),
                addr_fault: 1'b0,
                translated: 1'b0,
                part: '0
            };
          end
        end
      end
      s_sq_valid = chance(25);
      begin
        sq_ptr_t ptr;
        ptr = random_sq_ptr();
        s_sq = '{
            index: ptr,
            info: sq_info_mem[ptr.index],
            addr: pool_addr(sq_info_mem[ptr.index].opcode.size),
            addr_fault: 1'b0,
            translated: 1'b0
        };
      end
      s_unknown_valid = chance(40);
      s_unknown = random_sq_ptr();
      // Turn the load pipe off and on now and then, and hold loads by color
      if (chance(3)) s_load_pipe_enable = !s_load_pipe_enable;
      s_color_held = chance(30);
      s_cross_free = 2'($urandom_range(0, 2));
      s_retire_ptr = (s_sq_valid && chance(50)) ? s_sq.index : random_sq_ptr();
      s_load_cross_free = 2'($urandom_range(0, 2));
      s_oldest_load_valid = chance(90);
      s_oldest_load = lq_ptr_t'($urandom);
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        if (m_data[pipe].kind == KIND_LOAD && chance(50)) s_oldest_load = lq_ptr_t'(m_data[pipe].index);
      end
      // Put the unknown store one full SQ before the first replay's boundary now and then
      if (s_lq_valid[0] && chance(10)) begin
        s_unknown_valid = 1'b1;
        s_unknown = sq_ptr_add(s_lq[0].info.sq_boundary, (SQ_INDEX_WIDTH + 1)'(SQ_DEPTH));
      end
      // Store buffer: present until granted, sometimes again while in flight
      if (!drain_pending && !drain_busy_tb && chance(15)) begin
        drain_pending = 1'b1;
        s_drain = '{
            index: sb_index_t'($urandom),
            line_addr: pool[$urandom_range(POOL_LINES-1)],
            banks: byte_mask_t'($urandom_range(1, 255))
        };
      end
      s_drain_valid = drain_pending || (drain_busy_tb && chance(50));
      s_head_follows = chance(80);
      s_head_other = sb_index_t'($urandom);
      s_drain_urgent = s_drain_valid && chance(20);
      s_block = {1'(chance(10)), 1'(chance(10)), 1'(chance(10))};
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        int pick;
        pick = $urandom_range(99);
        s_tlb_fault[pipe] = pick < 3;
        s_tlb_miss[pipe] = pick >= 3 && pick < 6;
        s_grant[pipe] = chance(80);
        s_pmp[pipe] = chance(3);
        s_accept[pipe] = chance(70);
        s_mshr_id[pipe] = mshr_id_t'($urandom);
      end
      s_flush_valid = chance(4);
      s_flush = random_flush();
      // Drops draw from their own random stream, so the rest of the traffic is unchanged
      dc_way_drop = '0;
      if (drop_draw(100) < drop_percent) begin
        model_op_t target;
        dc_lookup_t found;
        int stage;
        int pipe;
        stage = drop_draw(3);
        pipe = drop_draw(PIPE_COUNT);
        target = stage == 0 ? m_tag[pipe] : (stage == 1 ? m_data[pipe] : m_wb[pipe]);
        dc_way_drop = '{valid: 1'b1, set: set_index_t'(drop_draw(SET_COUNT)),
                        way: way_index_t'(drop_draw(WAY_COUNT))};
        if (target.kind != KIND_NONE) begin
          dc_way_drop.set = target.vaddr[11:6];
          found = cache_lookup(target.vaddr[39:0]);
          dc_way_drop.way = stage == 0 ? found.way : target.lookup.way;
        end
      end
      settle();
      if (agu_sb_drain_grant_ag) begin
        drain_pending = 1'b0;
        drain_busy_tb = 1'b1;
      end
      if (agu_sb_drain_result_valid_wb) begin
        drain_busy_tb = 1'b0;
      end
      finish_cycle();
    end
    $display("agu.%s: %0d cycles, %0d resets", name, cycles, resets);
    $display(
        "agu.%s: bank %0d sq_fwd %0d sb_fwd %0d sq_wait %0d sb_wait %0d retry %0d fill %0d mshr_free %0d",
        name, cov_bank_hit, cov_sq_forward, cov_sb_forward, cov_sq_wait, cov_sb_wait, cov_retry,
        cov_fill, cov_mshr_free);
    $display(
        "agu.%s: ag_fault %0d tlb_fault %0d pmp %0d walk %0d store %0d drain %0d/%0d/%0d park %0d/%0d flush %0d both %0d overdue %0d",
        name, cov_ag_fault, cov_tlb_fault, cov_pmp_fault, cov_walk, cov_store_done, cov_drain_done,
        cov_drain_retry, cov_drain_miss, cov_park_load, cov_park_store, cov_flush_drop,
        cov_both_pipes, cov_overdue);
    $display("agu.%s: drains ended as retries behind a failed head %0d", name, cov_drain_behind);
    $display("agu.%s: performed loads ordered %0d unordered %0d, replays a full SQ past %0d", name,
             cov_ordered, cov_unordered, cov_full_lap);
    $display("agu.%s: split loads done %0d waiting %0d faulted %0d second part dropped %0d", name,
             cov_split_done, cov_split_wait, cov_split_fault, cov_split_dropped);
    $display("agu.%s: split stores %0d, across a page done %0d waiting for the side table %0d, races on a second doubleword %0d",
             name, cov_split_store, cov_cross_done, cov_cross_wait, cov_race_second);
    $display("agu.%s: split loads across a page done %0d (last entry %0d) waiting for the side table %0d, first parts retried on a store in WB %0d, second lines offered %0d",
             name, cov_load_cross_done, cov_load_cross_oldest, cov_load_cross_wait, cov_late_race,
             cov_second_line);
    $display("agu.%s: load pipe fresh %0d replays %0d parked while off %0d ignored on its slot %0d, loads that lost a bank by age %0d",
             name, cov_load_pipe_fresh, cov_load_pipe_replay, cov_load_pipe_closed_park,
             cov_load_slot_ignored, cov_bank_age_lost);
    $display("agu.%s: color-held cycles with 0, 1, 2 and 3 ops entering %0d %0d %0d %0d", name,
             cov_monitor_entered[0], cov_monitor_entered[1], cov_monitor_entered[2],
             cov_monitor_entered[3]);
    if (resets == 0) failure = "no reset in mid-traffic";
    if (cov_load_pipe_fresh == 0 || cov_load_pipe_replay == 0 || cov_load_pipe_closed_park == 0
        || cov_load_slot_ignored == 0 || cov_bank_age_lost == 0 || cov_monitor_entered[0] == 0
        || cov_monitor_entered[1] == 0 || cov_monitor_entered[2] == 0
        || cov_monitor_entered[3] == 0) begin
      failure = "a load pipe outcome was never exercised";
    end
    if (cov_bank_hit == 0 || cov_sq_forward == 0 || cov_sb_forward == 0 || cov_sq_wait == 0
        || cov_sb_wait == 0 || cov_retry == 0 || cov_fill == 0 || cov_mshr_free == 0
        || cov_ag_fault == 0 || cov_tlb_fault == 0 || cov_pmp_fault == 0 || cov_walk == 0
        || cov_store_done == 0 || cov_drain_done == 0 || cov_drain_retry == 0
        || cov_drain_miss == 0 || cov_drain_behind == 0 || cov_park_load == 0
        || cov_park_store == 0
        || cov_flush_drop == 0 || cov_both_pipes == 0 || cov_overdue == 0
        || cov_ordered == 0 || cov_unordered == 0 || cov_full_lap == 0
        || cov_split_done == 0 || cov_split_wait == 0 || cov_split_fault == 0
        || cov_split_dropped == 0 || cov_split_store == 0 || cov_cross_done == 0
        || cov_cross_wait == 0 || cov_load_cross_done == 0 || cov_load_cross_oldest == 0
        || cov_load_cross_wait == 0 || cov_second_line == 0 || cov_way_known == 0
        || cov_way_cross == 0 || cov_drain_way == 0) begin
      failure = "an outcome was never exercised";
    end
    $display("agu.%s: stores with a known way %0d, across a line %0d, drain lookups with a way %0d, ways dropped in TAG %0d DATA %0d WB %0d",
             name, cov_way_known, cov_way_cross, cov_drain_way, cov_way_drop_tag,
             cov_way_drop_data, cov_way_drop_wb);
    if (drop_percent >= 30 && (cov_way_drop_tag == 0 || cov_way_drop_data == 0
                               || cov_way_drop_wb == 0)) begin
      failure = "no way dropped in one of TAG, DATA and WB";
    end
    end_case(name, failure);
  endtask


  // An LQ replay candidate for a directed case, with the entry's own fields
  function automatic lq_issue_t replay_of(int entry, logic [63:0] vaddr);
    return '{
        index: lq_ptr_t'(entry),
        info: lq_info_mem[entry],
        addr: vaddr[47:0],
        addr_fault: 1'b0,
        translated: 1'b0,
        part: '0
    };
  endfunction

  task automatic check_bits(inout string failure, input logic [PIPE_COUNT-1:0] actual,
                            input logic [PIPE_COUNT-1:0] expected, input string what);
    if (actual !== expected && failure == "") begin
      failure = $sformatf("%s: got %b, expected %b", what, actual, expected);
    end
  endtask

  task automatic case_load_pipe();
    string failure;
    logic [63:0] vaddr[PIPE_COUNT];
    logic [63:0] replay_vaddr[CANDIDATES];
    failure = "";
    start_case("load_pipe");
    clear_stores();
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      lq_info_mem[entry].opcode = opcode_of(MEM_LOAD, SIZE_DOUBLE, 1'b0);
    end
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) vaddr[pipe] = pool_vaddr(SIZE_DOUBLE);
    for (int c = 0; c < CANDIDATES; c++) replay_vaddr[c] = pool_vaddr(SIZE_DOUBLE);

    // Replay before the slot 2 operand: the address pipes are blocked, so the replay takes pipe 2
    $display("agu.load_pipe: replay ahead of the slot 2 operand");
    clear_stimulus();
    s_block = 3'b011;
    s_fresh_valid = 3'b111;
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      s_fresh[pipe] = issue_for(QUEUE_LQ, QUEUE_PTR_WIDTH'(10 + pipe), vaddr[pipe]);
    end
    s_lq_valid = 3'b001;
    s_lq[0] = replay_of(3, replay_vaddr[0]);
    settle();
    check_bits(failure, agu_lq_issue_grant_ag, 3'b001, "replay grant on pipe 2");
    check_bits(failure, agu_lq_park_valid_ag, 3'b111, "parks beside the replay");
    check_bits(failure, agu_tlb_lookup_valid_ag, 3'b100, "lookup of the replay");
    if (agu_tlb_lookup_addr_ag[2] !== replay_vaddr[0][47:0] && failure == "") begin
      failure = "pipe 2 should look up the replay";
    end
    finish_cycle();

    // Without the replay the slot 2 operand takes pipe 2
    s_lq_valid = '0;
    settle();
    check_bits(failure, agu_lq_park_valid_ag, 3'b011, "slot 2 operand should start");
    if (agu_tlb_lookup_addr_ag[2] !== vaddr[2][47:0] && failure == "") begin
      failure = "pipe 2 should look up the slot 2 operand";
    end
    finish_cycle();

    // The load pipe off: the slot 2 operand parks, and only two replays are placed
    $display("agu.load_pipe: load pipe off");
    s_load_pipe_enable = 1'b0;
    settle();
    check_bits(failure, agu_lq_park_valid_ag, 3'b111, "slot 2 operand parks while off");
    check_bits(failure, agu_tlb_lookup_valid_ag, 3'b000, "no lookup while off and blocked");
    if (agu_lq_park_ag[2].addr !== vaddr[2][47:0] && failure == "") failure = "parked VA";
    finish_cycle();
    s_block = '0;
    s_fresh_valid = '0;
    s_lq_valid = 3'b111;
    for (int c = 0; c < CANDIDATES; c++) s_lq[c] = replay_of(3 + c, replay_vaddr[c]);
    settle();
    check_bits(failure, agu_lq_issue_grant_ag, 3'b011, "two replays while off");
    check_bits(failure, agu_tlb_lookup_valid_ag, 3'b011, "no lookup on pipe 2 while off");
    finish_cycle();

    // A faulting slot 2 operand parks with its fault while off, and takes pipe 2 while on
    clear_stimulus();
    s_load_pipe_enable = 1'b0;
    s_fresh_valid = 3'b100;
    s_fresh[2] = issue_for(QUEUE_LQ, 6'd14, 64'h0000_0100_0000_0010);
    settle();
    check_bits(failure, agu_lq_park_valid_ag, 3'b100, "faulting operand parks while off");
    if (!agu_lq_park_ag[2].addr_fault && failure == "") failure = "parked fault not marked";
    finish_cycle();
    s_load_pipe_enable = 1'b1;
    settle();
    check_bits(failure, agu_lq_park_valid_ag, 3'b000, "faulting operand takes pipe 2 while on");
    finish_cycle();

    // Candidates go oldest first to the lowest free pipe
    $display("agu.load_pipe: replay placement");
    clear_stimulus();
    s_block = 3'b001;
    s_lq_valid = 3'b011;
    s_lq[0] = replay_of(5, replay_vaddr[0]);
    s_lq[1] = replay_of(6, replay_vaddr[1]);
    settle();
    check_bits(failure, agu_lq_issue_grant_ag, 3'b011, "two replays beside a blocked pipe 0");
    if ((agu_tlb_lookup_addr_ag[1] !== replay_vaddr[0][47:0]
         || agu_tlb_lookup_addr_ag[2] !== replay_vaddr[1][47:0]) && failure == "") begin
      failure = "the older replay should take pipe 1 and the younger pipe 2";
    end
    finish_cycle();

    // An LR candidate never takes pipe 2, and a younger plain load may
    lq_info_mem[7].opcode = opcode_of(MEM_LR, SIZE_DOUBLE, 1'b0);
    s_block = 3'b011;
    s_lq[0] = replay_of(7, replay_vaddr[0]);
    s_lq[1] = replay_of(8, replay_vaddr[1]);
    settle();
    check_bits(failure, agu_lq_issue_grant_ag, 3'b010, "LR kept off pipe 2");
    if (agu_tlb_lookup_addr_ag[2] !== replay_vaddr[1][47:0] && failure == "") begin
      failure = "the plain load should take pipe 2";
    end
    finish_cycle();

    // A split load on pipe 2 keeps it for its second part, also once the pipe is turned off
    $display("agu.load_pipe: second part on pipe 2");
    clear_stimulus();
    place_line(pool[1], MESI_E, 2);
    s_fresh_valid = 3'b100;
    s_fresh[2] = issue_for(QUEUE_LQ, 6'd15, {24'd0, pool[1], 6'd4});
    settle();
    check_bits(failure, agu_lq_park_valid_ag, 3'b000, "split load starts on pipe 2");
    finish_cycle();
    s_load_pipe_enable = 1'b0;
    s_fresh[2] = issue_for(QUEUE_LQ, 6'd16, vaddr[2]);
    settle();
    check_bits(failure, agu_lq_park_valid_ag, 3'b100, "slot 2 parks beside the second part");
    check_bits(failure, agu_tlb_lookup_valid_ag, 3'b100, "second part looks up on pipe 2");
    finish_cycle();
    s_load_pipe_enable = 1'b1;
    s_fresh_valid = '0;

    // Slot 2 ignores a store and an LR: neither parked nor started
    $display("agu.load_pipe: protocol errors on slot 2");
    clear_stimulus();
    s_fresh_valid = 3'b100;
    s_fresh[2] = issue_for(QUEUE_SQ, 6'd2, vaddr[2]);
    settle();
    check_bits(failure, agu_lq_park_valid_ag | agu_sq_park_valid_ag | agu_tlb_lookup_valid_ag,
               3'b000, "store on slot 2 ignored");
    finish_cycle();
    s_fresh[2] = issue_for(QUEUE_LQ, 6'd7, vaddr[2]);
    settle();
    check_bits(failure, agu_lq_park_valid_ag | agu_sq_park_valid_ag | agu_tlb_lookup_valid_ag,
               3'b000, "LR on slot 2 ignored");
    finish_cycle();
    end_case("load_pipe", failure);
  endtask

  // One access parked in its entry and replayed from it
  typedef struct {
    string name;
    satp_mode_e mode;
    int slot;
    logic store;
    mem_op_e op;
    mem_size_e size;
    logic pipe_off;
    logic [63:0] vaddr;
    logic [63:0] tval;
    exc_cause_e cause;
  } kept_access_t;

  // Copy the lookups of the pipes into the translation unit, so that a lookup there shows as a walk
  task automatic follow_lookups();
    t_lookup_valid = agu_tlb_lookup_valid_ag;
    t_lookup_addr = agu_tlb_lookup_addr_ag;
    t_lookup_store = agu_tlb_lookup_store_ag;
  endtask

  task automatic run_kept_access(inout string failure, input kept_access_t access);
    localparam int unsigned ENTRY = 12;
    logic range;
    logic split;
    logic [35:0] first_page;
    logic parked;
    park_t park;
    logic reported;
    writeback_t result;
    string what;
    what = access.name;
    $display("agu.kept_range: %s", what);

    // Start from an empty translation unit in the access's mode
    apply_reset(2);
    s_ctx = '{priv: PRIV_MACHINE, mode: SATP_BARE, asid: '0, sum: 1'b0, mxr: 1'b0};
    if (access.mode != SATP_BARE) begin
      s_ctx = '{priv: PRIV_SUPERVISOR, mode: access.mode, asid: ASID_WIDTH'(1), sum: 1'b0, mxr: 1'b0};
    end
    range = out_of_range(access.vaddr, s_ctx);
    split = !range && crosses(access.vaddr, access.size);
    first_page = access.vaddr[47:12];
    if (access.store) begin
      sq_info_mem[ENTRY] = '{
          rob_tag: 7'h51,
          opcode: opcode_of(MEM_STORE, access.size, 1'b0),
          mdp_index: '0
      };
    end else begin
      lq_info_mem[ENTRY].rob_tag = 7'h52;
      lq_info_mem[ENTRY].opcode = opcode_of(access.op, access.size, 1'b0);
    end

    // Park the operand behind a committed fence, or on slot 2 while the load pipe is off
    if (access.pipe_off) s_load_pipe_enable = 1'b0;
    else s_fence_active = 1'b1;
    s_fresh_valid[access.slot] = 1'b1;
    s_fresh[access.slot] = issue_for(access.store ? QUEUE_SQ : QUEUE_LQ, QUEUE_PTR_WIDTH'(ENTRY),
                                     access.vaddr);
    settle();
    parked = access.store ? agu_sq_park_valid_ag[access.slot] : agu_lq_park_valid_ag[access.slot];
    park = access.store ? agu_sq_park_ag[access.slot] : agu_lq_park_ag[access.slot];
    if (!parked && failure == "") failure = {what, ": not parked"};
    if (park.addr !== access.vaddr[47:0] && failure == "") failure = {what, ": parked VA"};
    if (park.addr_fault !== range && failure == "") failure = {what, ": parked range flag"};
    if (agu_tlb_lookup_valid_ag !== '0 && failure == "") failure = {what, ": lookup while parked"};
    finish_cycle();

    // Replay it from what the entry keeps
    clear_stimulus();
    if (access.store) begin
      s_sq_valid = 1'b1;
      s_sq = '{
          index: sq_ptr_t'(ENTRY),
          info: sq_info_mem[ENTRY],
          addr: park.addr,
          addr_fault: park.addr_fault,
          translated: 1'b0
      };
    end else begin
      s_lq_valid = 3'b001;
      s_lq[0] = '{
          index: lq_ptr_t'(ENTRY),
          info: lq_info_mem[ENTRY],
          addr: park.addr,
          addr_fault: park.addr_fault,
          translated: 1'b0,
          part: '0
      };
    end
    settle();
    if ((access.store ? !agu_sq_issue_grant_ag : !agu_lq_issue_grant_ag[0]) && failure == "") begin
      failure = {what, ": replay not granted"};
    end
    if (!split) begin
      check_bits(failure, agu_tlb_lookup_valid_ag, 3'b000, {what, ": lookup of the faulting replay"});
      if (!access.store) begin
        check_bits(failure, agu_dc_tag_read_valid_ag, 3'b000, {what, ": tag read of the replay"});
      end
    end
    follow_lookups();
    finish_cycle();

    // Wait for the writeback, watching lookups and walks
    clear_stimulus();
    reported = 1'b0;
    result = '0;
    for (int wait_cycle = 0; wait_cycle < 8; wait_cycle++) begin
      settle();
      check_bits(failure, agu_tlb_lookup_valid_ag, 3'b000, {what, ": lookup after the replay"});
      if (t_walk_valid && (!split || t_walk.vpn != first_page) && failure == "") begin
        failure = $sformatf("%s: walk for page %h", what, t_walk.vpn);
      end
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        if (agu_top_wb_valid[pipe]) begin
          if (reported && failure == "") failure = {what, ": two writebacks"};
          reported = 1'b1;
          result = agu_top_wb[pipe];
        end
      end
      follow_lookups();
      finish_cycle();
    end

    // Expect the fault with the tval of the rule
    if (!reported || !result.exception) begin
      if (failure == "") failure = {what, ": no exception"};
    end else if (result.cause !== access.cause) begin
      if (failure == "") failure = $sformatf("%s: cause %0d, expected %0d", what, result.cause,
                                             access.cause);
    end else if (result.data !== access.tval) begin
      if (failure == "") failure = $sformatf("%s: tval %h, expected %h", what, result.data,
                                             access.tval);
    end
  endtask

  // Operands parked in their entries and replayed with an address out of range
  // The entry keeps VA bits 47:0, so tval carries those bits under bits 63:48 that are the inverse
  // of bit 47 when translating and all ones when bare. The expected values below follow that rule
  // by hand, and the model checks every cycle by its own copy of it.
  task automatic case_kept_range();
    string failure;
    kept_access_t accesses[$];
    failure = "";
    start_case("kept_range");
    clear_stores();

    // Add loads and stores on every slot, translated and bare
    accesses.push_back('{"sv48 load, bit 47 set", SATP_SV48, 0, 1'b0, MEM_LOAD, SIZE_DOUBLE, 1'b0,
                         64'h0000_8000_6999_b8f0, 64'h0000_8000_6999_b8f0, CAUSE_LOAD_PAGE});
    accesses.push_back('{"sv48 store, high bits", SATP_SV48, 1, 1'b1, MEM_STORE, SIZE_DOUBLE, 1'b0,
                         64'h1234_0000_0000_0100, 64'hffff_0000_0000_0100, CAUSE_STORE_PAGE});
    accesses.push_back('{"sv48 load on slot 2, pipe off", SATP_SV48, 2, 1'b0, MEM_LOAD, SIZE_WORD,
                         1'b1, 64'h8000_ffff_1234_5678, 64'h0000_ffff_1234_5678, CAUSE_LOAD_PAGE});
    accesses.push_back('{"sv39 store", SATP_SV39, 0, 1'b1, MEM_STORE, SIZE_WORD, 1'b0,
                         64'h0000_0040_0000_0010, 64'hffff_0040_0000_0010, CAUSE_STORE_PAGE});
    accesses.push_back('{"sv39 load on slot 2", SATP_SV39, 2, 1'b0, MEM_LOAD, SIZE_HALF, 1'b0,
                         64'hffff_ff80_0000_0002, 64'h0000_ff80_0000_0002, CAUSE_LOAD_PAGE});
    accesses.push_back('{"bare load", SATP_BARE, 1, 1'b0, MEM_LOAD, SIZE_DOUBLE, 1'b0,
                         64'hcf27_0000_8000_0be0, 64'hffff_0000_8000_0be0, CAUSE_LOAD_ACCESS});
    accesses.push_back('{"bare store", SATP_BARE, 1, 1'b1, MEM_STORE, SIZE_HALF, 1'b0,
                         64'h0001_0000_0000_0040, 64'hffff_0000_0000_0040, CAUSE_STORE_ACCESS});
    accesses.push_back('{"bare load on slot 0", SATP_BARE, 0, 1'b0, MEM_LOAD, SIZE_BYTE, 1'b0,
                         64'h0000_0100_0000_0003, 64'hffff_0100_0000_0003, CAUSE_LOAD_ACCESS});
    accesses.push_back('{"bare load on slot 2, pipe off", SATP_BARE, 2, 1'b0, MEM_LOAD, SIZE_WORD,
                         1'b1, 64'h8000_0000_0000_1000, 64'hffff_0000_0000_1000, CAUSE_LOAD_ACCESS});

    // Add atomics, where a misaligned one ranks first and its tval still follows the range rule
    accesses.push_back('{"misaligned LR out of range", SATP_SV48, 0, 1'b0, MEM_LR, SIZE_DOUBLE,
                         1'b0, 64'h0000_8000_0000_0004, 64'h0000_8000_0000_0004,
                         CAUSE_LOAD_MISALIGNED});
    accesses.push_back('{"misaligned AMO in range", SATP_BARE, 1, 1'b0, MEM_AMO, SIZE_WORD, 1'b0,
                         64'h0000_0000_8000_0102, 64'h0000_0000_8000_0102,
                         CAUSE_STORE_MISALIGNED});
    accesses.push_back('{"aligned AMO out of range", SATP_SV39, 1, 1'b0, MEM_AMO, SIZE_DOUBLE,
                         1'b0, 64'hff00_0000_0000_0008, 64'hffff_0000_0000_0008,
                         CAUSE_STORE_PAGE});
    accesses.push_back('{"SC out of range", SATP_BARE, 0, 1'b0, MEM_SC, SIZE_WORD, 1'b0,
                         64'h0000_4000_0000_0010, 64'hffff_4000_0000_0010, CAUSE_STORE_ACCESS});

    // Add split accesses in range whose second part leaves the range and reports its exact VA
    accesses.push_back('{"bare split load", SATP_BARE, 0, 1'b0, MEM_LOAD, SIZE_DOUBLE, 1'b0,
                         64'h0000_00ff_ffff_fffc, 64'h0000_0100_0000_0000, CAUSE_LOAD_ACCESS});
    accesses.push_back('{"sv39 split store", SATP_SV39, 1, 1'b1, MEM_STORE, SIZE_DOUBLE, 1'b0,
                         64'h0000_003f_ffff_fffa, 64'h0000_0040_0000_0000, CAUSE_STORE_PAGE});
    accesses.push_back('{"sv48 split load on slot 2", SATP_SV48, 2, 1'b0, MEM_LOAD, SIZE_WORD,
                         1'b1, 64'h0000_7fff_ffff_fffe, 64'h0000_8000_0000_0000,
                         CAUSE_LOAD_PAGE});

    foreach (accesses[index]) run_kept_access(failure, accesses[index]);

    // Check that a split load that was not parked still reports the exact VA of its second part
    $display("agu.kept_range: fresh split load");
    apply_reset(2);
    s_ctx = '{priv: PRIV_SUPERVISOR, mode: SATP_SV39, asid: ASID_WIDTH'(1), sum: 1'b0, mxr: 1'b0};
    lq_info_mem[13].rob_tag = 7'h53;
    lq_info_mem[13].opcode = opcode_of(MEM_LOAD, SIZE_DOUBLE, 1'b0);
    s_fresh_valid[0] = 1'b1;
    s_fresh[0] = issue_for(QUEUE_LQ, 6'd13, 64'h0000_003f_ffff_fffc);
    step();
    clear_stimulus();
    repeat (3) step();
    settle();
    if (!agu_top_wb_valid[0] || !agu_top_wb[0].exception
        || agu_top_wb[0].data !== 64'h0000_0040_0000_0000) begin
      if (failure == "") failure = $sformatf("fresh split load: tval %h", agu_top_wb[0].data);
    end
    finish_cycle();
    s_ctx = '{priv: PRIV_MACHINE, mode: SATP_BARE, asid: '0, sum: 1'b0, mxr: 1'b0};
    end_case("kept_range", failure);
  endtask

  // Two and three loads on one bank in every age order across the pipes
  task automatic case_bank_age();
    string failure;
    int orders[6][3];
    int checked;
    lq_ptr_t base;
    failure = "";
    checked = 0;
    orders = '{'{0, 1, 2}, '{0, 2, 1}, '{1, 0, 2}, '{1, 2, 0}, '{2, 0, 1}, '{2, 1, 0}};
    start_case("bank_age");
    clear_stores();
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) place_line(pool[pipe], MESI_E, pipe + 1);
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      lq_info_mem[entry].opcode = opcode_of(MEM_LOAD, SIZE_DOUBLE, 1'b0);
    end
    // Use every set of pipes with two or three loads
    for (int loads = 3; loads <= 7; loads++) begin
      logic [PIPE_COUNT-1:0] present;
      logic [1:0] pair_seen;
      present = PIPE_COUNT'(loads);
      pair_seen = '0;
      if (!(present inside {3'b011, 3'b101, 3'b110, 3'b111})) continue;
      for (int order = 0; order < 6; order++) begin
        int rank[PIPE_COUNT];
        int oldest;
        logic [5:3] bank;
        logic [PIPE_COUNT-1:0] expected_grant;
        // Take each relative order of a two-load set once
        if (present != 3'b111) begin
          int low;
          int high;
          low = present[0] ? 0 : 1;
          high = present[2] ? 2 : 1;
          if (pair_seen[orders[order][low] < orders[order][high]]) continue;
          pair_seen[orders[order][low] < orders[order][high]] = 1'b1;
        end
        base = lq_ptr_add(lq_window_head, 6'($urandom_range(LQ_DEPTH - 4)));
        bank = 3'($urandom);
        clear_stimulus();
        oldest = -1;
        for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
          rank[pipe] = orders[order][pipe];
          s_fresh_valid[pipe] = present[pipe];
          s_fresh[pipe] = issue_for(QUEUE_LQ, QUEUE_PTR_WIDTH'(lq_ptr_add(base, 6'(rank[pipe]))),
                                    {24'd0, pool[pipe], bank, 3'd0});
          if (present[pipe] && (oldest < 0 || rank[pipe] < rank[oldest])) oldest = pipe;
        end
        step();
        clear_stimulus();
        settle();
        expected_grant = '0;
        expected_grant[oldest] = 1'b1;
        check_bits(failure, agu_dc_bank_req_valid_tag, present, "bank requests");
        check_bits(failure, dc_agu_bank_grant_tag, expected_grant, "oldest load wins the bank");
        for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
          logic [PIPE_COUNT-1:0] expected_yields;
          if (!present[pipe]) continue;
          expected_yields = '0;
          for (int other = 0; other < PIPE_COUNT; other++) begin
            if (other == pipe) continue;
            expected_yields[other] = present[other] ? rank[other] < rank[pipe] : other < pipe;
          end
          check_bits(failure, agu_dc_bank_req_tag[pipe].yields, expected_yields,
                     $sformatf("yields of pipe %0d with ages %0d %0d %0d", pipe, rank[0], rank[1],
                               rank[2]));
        end
        checked++;
        finish_cycle();
        repeat (3) step();
      end
    end
    $display("agu.bank_age: %0d load sets checked", checked);
    if (checked != 12 && failure == "") failure = $sformatf("%0d load sets checked", checked);
    end_case("bank_age", failure);
  endtask

  // Port monitor count with zero to three ops entering
  task automatic case_monitor();
    string failure;
    failure = "";
    start_case("monitor");
    clear_stores();
    for (int entry = 0; entry < LQ_DEPTH; entry++) begin
      lq_info_mem[entry].opcode = opcode_of(MEM_LOAD, SIZE_DOUBLE, 1'b0);
    end
    for (int held = 0; held < 2; held++) begin
      for (int ops = 0; ops <= PIPE_COUNT; ops++) begin
        for (int replays = 0; replays < 2; replays++) begin
          logic [1:0] expected;
          clear_stimulus();
          s_color_held = 1'(held);
          for (int op = 0; op < ops; op++) begin
            if (replays == 1) begin
              s_lq_valid[op] = 1'b1;
              s_lq[op] = replay_of(20 + op, pool_vaddr(SIZE_DOUBLE));
            end else begin
              s_fresh_valid[op] = 1'b1;
              s_fresh[op] = issue_for(QUEUE_LQ, QUEUE_PTR_WIDTH'(10 + op), pool_vaddr(SIZE_DOUBLE));
            end
          end
          expected = (held == 1 && ops < 2) ? 2'(2 - ops) : 2'd0;
          settle();
          if (agu_mdp_idle_slots_ag !== expected && failure == "") begin
            failure = $sformatf("held %0d, %0d ops entering: count %0d, expected %0d", held, ops,
                                agu_mdp_idle_slots_ag, expected);
          end
          $display("agu.monitor: held %0d, %0d %s entering, count %0d", held, ops,
                   replays == 1 ? "replays" : "fresh loads", agu_mdp_idle_slots_ag);
          finish_cycle();
        end
      end
    end

    // Three loads offered with the load pipe off: two enter, so nothing is counted
    clear_stimulus();
    s_color_held = 1'b1;
    s_load_pipe_enable = 1'b0;
    s_fresh_valid = 3'b111;
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      s_fresh[pipe] = issue_for(QUEUE_LQ, QUEUE_PTR_WIDTH'(10 + pipe), pool_vaddr(SIZE_DOUBLE));
    end
    settle();
    if (agu_mdp_idle_slots_ag !== 2'd0 && failure == "") failure = "count with the load pipe off";
    finish_cycle();
    end_case("monitor", failure);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------------------------

  initial begin
    string name;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("case=%s", name)) name = "random";
    void'($urandom(seed));
    drop_seed = 977 * seed + 13;
    $display("agu: case %s, seed %0d", name, seed);
    case (name)
      "load_to_use": case_load_to_use();
      "faults": case_faults();
      "split_load": case_split_load();
      "priority": case_priority();
      "flush": case_flush();
      "drain_fairness": case_drain_fairness();
      "tlb_bare": case_tlb_bare();
      "range_edges": case_range_edges();
      "store_writeback": case_store_writeback();
      "load_pipe": case_load_pipe();
      "kept_range": case_kept_range();
      "bank_age": case_bank_age();
      "monitor": case_monitor();
      "random": begin
        drop_percent = 5;
        case_random($sformatf("random_seed%0d", seed), 20000);
      end
      "way_drop": begin
        drop_percent = 40;
        case_random("way_drop", 20000);
      end
      default: $display("TEST agu.%s FAIL unknown case", name);
    endcase
    $finish;
  end

endmodule
